../../rtl/track/mls_loop_queue.sv
mls_loop_queue_prove.sv
mls_loop_queue_prove_tb.sv
