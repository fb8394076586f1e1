+incdir+rtl/include
dv/unit/cdc_fifo/icn_sync_jitter.sv
rtl/common/icn_reset_sync.v
rtl/common/icn_cdc_fifo.v
dv/sva/icn_cdc_fifo_sva.sv
dv/unit/cdc_fifo/cdc_fifo_harness.sv
dv/unit/cdc_fifo/tb_cdc_fifo.sv
