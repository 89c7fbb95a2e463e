../../rtl/pkg/mls_axi_pkg.sv
../../rtl/host/mls_regs_axil.sv
mls_regs_axil_prove.sv
mls_regs_axil_prove_tb.sv
