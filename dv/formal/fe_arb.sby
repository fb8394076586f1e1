# Frame-end event arbitration at 3 and 4 writers, with the move out of stage A free. The prove
# tasks are unbounded, by abc pdr. The cover task searches 12 cycles.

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
prove3: read_slang -G N=3 -G IDX_W=2 --top formal_fe_arb icn_arb_rr.v formal_fe_arb.sv
prove4: read_slang -G N=4 -G IDX_W=2 --top formal_fe_arb icn_arb_rr.v formal_fe_arb.sv
cover: read_slang -G N=4 -G IDX_W=2 --top formal_fe_arb icn_arb_rr.v formal_fe_arb.sv
prep -top formal_fe_arb

[files]
rtl/common/icn_arb_rr.v
dv/formal/formal_fe_arb.sv
