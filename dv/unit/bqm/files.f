+incdir+rtl/include
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeregfile_128x64.v
rtl/common/icn_ram_sp.v
rtl/common/icn_ram_1r1w.v
rtl/common/icn_sync_fifo.v
rtl/bqm/icn_bqm_rr.v
rtl/bqm/icn_bqm_pick.v
rtl/bqm/icn_bqm_sel.v
rtl/bqm/icn_bqm_first.v
rtl/bqm/icn_bqm_ones.v
rtl/bqm/icn_bqm_buffer.v
rtl/bqm/icn_bqm_alloc.v
rtl/bqm/icn_bqm_finfo.v
rtl/bqm/icn_bqm_desc.v
rtl/bqm/icn_bqm_qm_issue.v
rtl/bqm/icn_bqm_qm_state.v
rtl/bqm/icn_bqm_qm_refs.v
rtl/bqm/icn_bqm_qm.v
rtl/bqm/icn_bqm_admit.v
rtl/bqm/icn_bqm_regs.v
rtl/bqm/icn_bqm.v
dv/sva/icn_bqm_pick_sva.sv
dv/sva/icn_bqm_sva.sv
dv/unit/bqm/tb_bqm.sv
