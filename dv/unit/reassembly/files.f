+incdir+rtl/include
rtl/common/icn_crc32.v
rtl/common/icn_arb_rr.v
rtl/reasm/icn_reassembly_port.v
rtl/mac/icn_mac_mib_queue.v
rtl/reasm/icn_reassembly.v
dv/sva/icn_handshake_sva.sv
dv/sva/icn_reassembly_ghost.sv
dv/sva/icn_reassembly_sva.sv
dv/unit/reassembly/tb_reassembly.sv
