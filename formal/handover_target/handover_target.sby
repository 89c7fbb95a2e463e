[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --blackboxed-module mls_verify_pipe --blackboxed-module mls_verify_jump --blackboxed-module mls_verify_regs --blackboxed-module mls_verify_phase --blackboxed-module mls_verify_dwells --blackboxed-module mls_verify_cache --blackboxed-module mls_verify_generators --blackboxed-module mls_ram_1r1w mls_pkg.sv mls_ram_1r1w.sv mls_ram_1p.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_lfsr_jump.sv mls_code_gen.sv mls_verify_pkg.sv mls_verify_prop.sv mls_verify_jump.sv mls_verify_lfsr.sv mls_verify_place.sv mls_verify_generators.sv mls_verify_phase.sv mls_verify_decide.sv mls_verify_cache.sv mls_verify_tally.sv mls_verify_frame.sv mls_verify_dwells.sv mls_verify_setup.sv mls_verify_report.sv mls_verify_seq.sv mls_verify_task.sv mls_verify_pipe.sv mls_verify_regs.sv mls_verify_dispatch.sv mls_verify.sv mls_verify_handover_prove.sv --top mls_verify_handover_prove
cover: read_slang -DFORMAL -DPROOF_COVER -DSYNTHESIS --blackboxed-module mls_verify_dispatch --blackboxed-module mls_verify_pipe --blackboxed-module mls_verify_jump --blackboxed-module mls_verify_regs --blackboxed-module mls_verify_phase --blackboxed-module mls_verify_dwells --blackboxed-module mls_verify_cache --blackboxed-module mls_verify_generators --blackboxed-module mls_ram_1r1w mls_pkg.sv mls_ram_1r1w.sv mls_ram_1p.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_lfsr_jump.sv mls_code_gen.sv mls_verify_pkg.sv mls_verify_prop.sv mls_verify_jump.sv mls_verify_lfsr.sv mls_verify_place.sv mls_verify_generators.sv mls_verify_phase.sv mls_verify_decide.sv mls_verify_cache.sv mls_verify_tally.sv mls_verify_frame.sv mls_verify_dwells.sv mls_verify_setup.sv mls_verify_report.sv mls_verify_seq.sv mls_verify_task.sv mls_verify_pipe.sv mls_verify_regs.sv mls_verify_dispatch.sv mls_verify.sv mls_verify_handover_prove.sv --top mls_verify_handover_prove
cutpoint -blackbox
cutpoint t:$mul
cutpoint w:u_dut.g_group*.u_task.unsupported w:u_dut.g_group*.u_task.setting_bad w:u_dut.g_group*.u_task.setting_bad_r w:u_dut.g_group*.u_task.cm_like w:u_dut.g_group*.u_task.count_r w:u_dut.g_group*.u_task.composite w:u_dut.g_group*.u_task.step_done
prep -flatten -top mls_verify_handover_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/common/mls_ram_1p.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/common/mls_lfsr_jump.sv
../../rtl/common/mls_code_gen.sv
../../rtl/track/mls_verify_pkg.sv
../../rtl/track/mls_verify_prop.sv
../../rtl/track/mls_verify_jump.sv
../../rtl/track/mls_verify_lfsr.sv
../../rtl/track/mls_verify_place.sv
../../rtl/track/mls_verify_generators.sv
../../rtl/track/mls_verify_phase.sv
../../rtl/track/mls_verify_decide.sv
../../rtl/track/mls_verify_cache.sv
../../rtl/track/mls_verify_tally.sv
../../rtl/track/mls_verify_frame.sv
../../rtl/track/mls_verify_dwells.sv
../../rtl/track/mls_verify_setup.sv
../../rtl/track/mls_verify_report.sv
../../rtl/track/mls_verify_seq.sv
../../rtl/track/mls_verify_task.sv
../../rtl/track/mls_verify_pipe.sv
../../rtl/track/mls_verify_regs.sv
../../rtl/track/mls_verify_dispatch.sv
../../rtl/track/mls_verify.sv
mls_verify_handover_prove.sv
