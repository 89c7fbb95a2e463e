[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_regs_jobq.sv mls_regs_jobq_prove.sv --top mls_regs_jobq_prove
prep -top mls_regs_jobq_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/host/mls_regs_jobq.sv
mls_regs_jobq_prove.sv
