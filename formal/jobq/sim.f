../../rtl/pkg/mls_pkg.sv
../../rtl/host/mls_regs_jobq.sv
mls_regs_jobq_prove.sv
mls_regs_jobq_prove_tb.sv
