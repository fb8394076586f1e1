# Registered pick of the buffer manager at 3 to 8 clients with free requests, enable and hold.
# Every task but cover is unbounded, by abc pdr. At 5 and 6 clients the earlier pick let a client
# wait 6 and 8 grants, so fair5 and fair6 keep those sizes. The cover task searches 20 cycles.

[tasks]
prove3 prove
prove4 prove
fair5 prove
fair6 prove
prove8 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -G N=3 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
prove4: read_slang -G N=4 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
fair5: read_slang -G N=5 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
fair6: read_slang -G N=6 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
prove8: read_slang -G N=8 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
cover: read_slang -G N=5 --top formal_bqm_pick icn_bqm_pick.v formal_bqm_pick.sv
prep -top formal_bqm_pick

[files]
rtl/bqm/icn_bqm_pick.v
dv/formal/formal_bqm_pick.sv
