../../rtl/pkg/mls_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/track/mls_lane_fifo.sv
mls_lane_fifo_prove.sv
mls_lane_fifo_prove_tb.sv
