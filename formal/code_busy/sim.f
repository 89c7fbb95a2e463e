../../rtl/pkg/mls_pkg.sv
../../rtl/pkg/mls_axi_pkg.sv
../../rtl/host/mls_host_pkg.sv
../../rtl/host/mls_dma_axi_rd.sv
mls_code_busy_prove.sv
mls_code_busy_prove_tb.sv
