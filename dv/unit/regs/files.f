+incdir+rtl/include
rtl/sw/icn_regs.v
dv/sva/icn_regs_sva.sv
dv/unit/regs/tb_regs.sv
