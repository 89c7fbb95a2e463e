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
mls_snapshot_prove_tb.sv
