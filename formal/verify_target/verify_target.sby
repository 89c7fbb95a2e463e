[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_verify_pkg.sv mls_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_verify_dispatch.sv mls_verify_target_prove.sv --top mls_verify_target_prove
prep -flatten -top mls_verify_target_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/track/mls_verify_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/track/mls_verify_dispatch.sv
mls_verify_target_prove.sv
