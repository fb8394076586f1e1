+incdir+rtl/include
rtl/sw/icn_time.v
dv/sva/icn_time_sva.sv
dv/unit/time/tb_time.sv
