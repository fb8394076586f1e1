# Reassembly unit at two ports against its ghost model. The kind task is an unbounded proof,
# k-induction of length 4. The cover task searches 12 steps.

[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 12

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . --top formal_reassembly icn_crc32.v icn_arb_rr.v icn_reassembly_port.v icn_mac_mib_queue.v icn_reassembly.v icn_reassembly_ghost.sv formal_reassembly.sv
prep -top formal_reassembly

[files]
rtl/include/icn_drop_reasons.vh
rtl/include/icn_mib_map.vh
rtl/include/icn_params.vh
rtl/common/icn_crc32.v
rtl/common/icn_arb_rr.v
rtl/reasm/icn_reassembly_port.v
rtl/mac/icn_mac_mib_queue.v
rtl/reasm/icn_reassembly.v
dv/sva/icn_reassembly_ghost.sv
dv/formal/formal_reassembly.sv
