# Registered pick of the buffer manager at 3 to 5 clients with free requests, enable and hold.
# The prove tasks are unbounded, by abc pdr. The fair5 task asks for the round-robin bound of N
# grants at 5 clients and fails. The cover task searches 20 cycles.

[tasks]
prove3 prove
prove4 prove
prove5 prove
fair5 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -G N=3 --top formal_bqm_pick icn_bqm_rr.v icn_bqm_pick.v formal_bqm_pick.sv
prove4: read_slang -G N=4 --top formal_bqm_pick icn_bqm_rr.v icn_bqm_pick.v formal_bqm_pick.sv
prove5: read_slang -G N=5 -G GRANTS=6 --top formal_bqm_pick icn_bqm_rr.v icn_bqm_pick.v formal_bqm_pick.sv
fair5: read_slang -G N=5 -G GRANTS=5 --top formal_bqm_pick icn_bqm_rr.v icn_bqm_pick.v formal_bqm_pick.sv
cover: read_slang -G N=5 -G GRANTS=6 --top formal_bqm_pick icn_bqm_rr.v icn_bqm_pick.v formal_bqm_pick.sv
prep -top formal_bqm_pick

[files]
rtl/bqm/icn_bqm_rr.v
rtl/bqm/icn_bqm_pick.v
dv/formal/formal_bqm_pick.sv
