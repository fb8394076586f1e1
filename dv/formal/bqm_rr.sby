# Round-robin pick of the buffer and of the queue manager at 3 to 6 clients with free requests.
# The keep tasks hold a pick until it is granted in an open cycle, as the release and dequeue
# picks do, and the drop tasks load a pick on a free turn and drop it if it is not granted, as
# the buffer does while its enable is low. The earlier pick let a waiting client see more than
# N - 1 grants at 5 and 6 clients. Every task but cover is unbounded, by abc pdr.

[tasks]
keep3 prove
keep4 prove
keep5 prove
keep6 prove
drop4 prove
drop6 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
keep3: read_slang -G N=3 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
keep4: read_slang -G N=4 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
keep5: read_slang -G N=5 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
keep6: read_slang -G N=6 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
drop4: read_slang -G N=4 -G KEEP=0 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
drop6: read_slang -G N=6 -G KEEP=0 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
cover: read_slang -G N=5 --top formal_bqm_rr icn_bqm_rr.v formal_bqm_rr.sv
prep -top formal_bqm_rr

[files]
rtl/bqm/icn_bqm_rr.v
dv/formal/formal_bqm_rr.sv
