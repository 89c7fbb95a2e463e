+define+SYNTHESIS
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
mls_verify_handover_prove_tb.sv
