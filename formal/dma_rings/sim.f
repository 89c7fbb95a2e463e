../../rtl/pkg/mls_pkg.sv
../../rtl/pkg/mls_axi_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/host/mls_dma_stage.sv
../../rtl/host/mls_dma_events.sv
../../rtl/host/mls_dma_rings.sv
mls_dma_rings_prove.sv
mls_dma_rings_prove_tb.sv
