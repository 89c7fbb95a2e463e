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
read_slang -DFORMAL -DSYNTHESIS mls_loop_queue.sv mls_loop_queue_prove.sv --top mls_loop_queue_prove
prep -top mls_loop_queue_prove

[files]
../../rtl/track/mls_loop_queue.sv
mls_loop_queue_prove.sv
