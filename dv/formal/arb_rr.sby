# Round-robin arbiter at 3 and 4 requesters with free requests and advance. The prove tasks
# are unbounded, by abc pdr. The cover task searches 12 cycles.

[tasks]
prove3 prove
prove4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -G N=3 -G IDX_W=2 --top formal_arb_rr icn_arb_rr.v formal_arb_rr.sv
prove4: read_slang -G N=4 -G IDX_W=2 --top formal_arb_rr icn_arb_rr.v formal_arb_rr.sv
cover: read_slang -G N=4 -G IDX_W=2 --top formal_arb_rr icn_arb_rr.v formal_arb_rr.sv
prep -top formal_arb_rr

[files]
rtl/common/icn_arb_rr.v
dv/formal/formal_arb_rr.sv
