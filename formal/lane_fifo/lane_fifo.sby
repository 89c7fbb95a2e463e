[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_ram_1r1w.sv fakeregfile_32x46.sv mls_lane_fifo.sv mls_lane_fifo_prove.sv --top mls_lane_fifo_prove
prep -top mls_lane_fifo_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/track/mls_lane_fifo.sv
mls_lane_fifo_prove.sv
