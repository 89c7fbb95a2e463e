../../rtl/common/mls_sync.sv
../../rtl/common/mls_cdc_fifo.sv
mls_cdc_fifo_prove.sv
mls_cdc_fifo_prove_tb.sv
