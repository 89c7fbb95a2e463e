../../rtl/pkg/mls_pkg.sv
../../rtl/track/mls_loop_pkg.sv
../../rtl/track/mls_loop_fsm.sv
mls_loop_fsm_prove.sv
mls_loop_fsm_prove_tb.sv
