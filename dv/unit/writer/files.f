+incdir+rtl/include
rtl/bqm/icn_bqm_writer.v
dv/sva/icn_bqm_writer_sva.sv
dv/unit/writer/tb_writer.sv
