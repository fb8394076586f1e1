+incdir+rtl/include
rtl/common/icn_arb_rr.v
rtl/common/icn_sync_fifo.v
rtl/fe/icn_fe.v
dv/unit/fe/tb_fe.sv
dv/sva/icn_fe_sva.sv
