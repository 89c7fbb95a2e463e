[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_lane_pkg.sv mls_code_gen.sv mls_lfsr_jump.sv mls_ram_1p.sv mls_ram_1r1w.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_lane.sv mls_lane_acc.sv mls_lane_apply.sv mls_lane_arms.sv mls_lane_codemem.sv mls_lane_fifo.sv mls_lane_nco.sv mls_lane_pending.sv mls_lane_recount.sv mls_lane_jump.sv mls_lane_writeback.sv mls_lane_back.sv mls_lane_control.sv mls_snapshot.sv mls_snapshot_prove.sv --top mls_snapshot_prove
prep -top mls_snapshot_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/track/mls_lane_pkg.sv
../../rtl/common/mls_code_gen.sv
../../rtl/common/mls_lfsr_jump.sv
../../rtl/common/mls_ram_1p.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/track/mls_lane.sv
../../rtl/track/mls_lane_acc.sv
../../rtl/track/mls_lane_apply.sv
../../rtl/track/mls_lane_arms.sv
../../rtl/track/mls_lane_codemem.sv
../../rtl/track/mls_lane_fifo.sv
../../rtl/track/mls_lane_nco.sv
../../rtl/track/mls_lane_pending.sv
../../rtl/track/mls_lane_recount.sv
../../rtl/track/mls_lane_jump.sv
../../rtl/track/mls_lane_writeback.sv
../../rtl/track/mls_lane_back.sv
../../rtl/track/mls_lane_control.sv
../../rtl/fe/mls_snapshot.sv
mls_snapshot_prove.sv
