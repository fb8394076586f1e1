+incdir+rtl/include
rtl/macros/fakeregfile_128x64.v
rtl/common/icn_ram_1r1w.v
rtl/common/icn_arb_rr.v
rtl/common/icn_sync_fifo.v
rtl/sw/icn_mib.v
dv/sva/icn_mib_sva.sv
dv/unit/mib/tb_mib.sv
