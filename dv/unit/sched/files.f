+incdir+rtl/include
rtl/egress/icn_sched_pick.v
rtl/egress/icn_sched.v
dv/unit/sched/tb_sched.sv
