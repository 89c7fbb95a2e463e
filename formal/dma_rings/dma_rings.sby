[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS mls_pkg.sv mls_axi_pkg.sv mls_ram_1r1w.sv mls_dma_stage.sv mls_dma_events.sv mls_dma_rings.sv mls_dma_rings_prove.sv --top mls_dma_rings_prove
prep -top mls_dma_rings_prove

[files]
../../rtl/pkg/mls_pkg.sv
../../rtl/pkg/mls_axi_pkg.sv
../../rtl/common/mls_ram_1r1w.sv
../../rtl/host/mls_dma_stage.sv
../../rtl/host/mls_dma_events.sv
../../rtl/host/mls_dma_rings.sv
mls_dma_rings_prove.sv
