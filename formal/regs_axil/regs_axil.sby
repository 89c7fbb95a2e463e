[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_axi_pkg.sv mls_regs_axil.sv mls_regs_axil_prove.sv --top mls_regs_axil_prove
prep -top mls_regs_axil_prove

[files]
../../rtl/pkg/mls_axi_pkg.sv
../../rtl/host/mls_regs_axil.sv
mls_regs_axil_prove.sv
