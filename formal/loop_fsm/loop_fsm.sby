[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_loop_pkg.sv mls_loop_fsm.sv mls_loop_fsm_prove.sv --top mls_loop_fsm_prove
prep -top mls_loop_fsm_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/track/mls_loop_pkg.sv
../../rtl/track/mls_loop_fsm.sv
mls_loop_fsm_prove.sv
