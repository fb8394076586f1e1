+incdir+rtl/include
rtl/macros/fakeram7_2048x39.v
rtl/common/icn_ram_sp.v
rtl/common/icn_sync_fifo.v
rtl/hdr/icn_fwd_vlan.v
rtl/hdr/icn_fwd_regs.v
rtl/hdr/icn_fwd_fdb.v
rtl/hdr/icn_fwd.v
dv/unit/fdb/tb_fdb.sv
dv/sva/icn_fwd_sva.sv
