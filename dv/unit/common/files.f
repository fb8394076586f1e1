+incdir+rtl/include
-f rtl/sim_models.f
rtl/common/icn_sync.v
rtl/common/icn_reset_sync.v
rtl/common/icn_crc32.v
rtl/common/icn_arb_rr.v
rtl/common/icn_sync_fifo.v
rtl/common/icn_ram_sp.v
rtl/common/icn_ram_1r1w.v
dv/sva/icn_handshake_sva.sv
dv/sva/icn_sync_fifo_sva.sv
dv/sva/icn_arb_rr_sva.sv
dv/unit/common/ram_sp_check.sv
dv/unit/common/ram_1r1w_check.sv
dv/unit/common/tb_common.sv
