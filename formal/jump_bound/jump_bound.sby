[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 440

[engines]
prove: smtbmc yices
cover: btor btormc

[script]
prove: read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_ram_1p.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_lfsr_jump.sv mls_lfsr_jump_prove.sv --top mls_lfsr_jump_prove
cover: read_slang -DFORMAL -DPROOF_COVER -DSYNTHESIS mls_pkg.sv mls_ram_1p.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mls_lfsr_jump.sv mls_lfsr_jump_prove.sv --top mls_lfsr_jump_prove
prep -flatten -top mls_lfsr_jump_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/common/mls_ram_1p.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/common/mls_lfsr_jump.sv
mls_lfsr_jump_prove.sv
