rtl/bqm/icn_bqm_pick.v
dv/sva/icn_bqm_pick_sva.sv
dv/unit/bqm_pick/tb_bqm_pick.sv
