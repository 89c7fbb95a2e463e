[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_sync.sv mls_cdc_fifo.sv mls_cdc_fifo_prove.sv --top mls_cdc_fifo_prove
prep -top mls_cdc_fifo_prove

[files]
../../rtl/common/mls_sync.sv
../../rtl/common/mls_cdc_fifo.sv
mls_cdc_fifo_prove.sv
