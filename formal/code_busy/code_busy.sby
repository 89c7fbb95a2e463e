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
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_axi_pkg.sv mls_host_pkg.sv mls_dma_axi_rd.sv mls_code_busy_prove.sv --top mls_code_busy_prove
prep -flatten -top mls_code_busy_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/pkg/mls_axi_pkg.sv
../../rtl/host/mls_host_pkg.sv
../../rtl/host/mls_dma_axi_rd.sv
mls_code_busy_prove.sv
