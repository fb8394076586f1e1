# Cell ownership of the allocator and the reference counts against the ghost owners of
# formal_bqm_own. The prove task is unbounded, 1-induction at four cells. The bmc task checks
# eight cells for 22 steps only, and the cover task runs at four cells.

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 27
bmc: mode bmc
bmc: depth 22

[engines]
smtbmc yices

[script]
prove: read_slang -I . -G N=4 --top formal_bqm_own icn_ram_sp.v icn_ram_1r1w.v icn_bqm_rr.v icn_bqm_pick.v icn_bqm_sel.v icn_bqm_alloc.v icn_bqm_qm_refs.v formal_bqm_own.sv
cover: read_slang -I . -G N=4 --top formal_bqm_own icn_ram_sp.v icn_ram_1r1w.v icn_bqm_rr.v icn_bqm_pick.v icn_bqm_sel.v icn_bqm_alloc.v icn_bqm_qm_refs.v formal_bqm_own.sv
bmc: read_slang -I . -G N=8 --top formal_bqm_own icn_ram_sp.v icn_ram_1r1w.v icn_bqm_rr.v icn_bqm_pick.v icn_bqm_sel.v icn_bqm_alloc.v icn_bqm_qm_refs.v formal_bqm_own.sv
prep -top formal_bqm_own

[files]
rtl/include/icn_params.vh
rtl/common/icn_ram_sp.v
rtl/common/icn_ram_1r1w.v
rtl/bqm/icn_bqm_rr.v
rtl/bqm/icn_bqm_pick.v
rtl/bqm/icn_bqm_sel.v
rtl/bqm/icn_bqm_alloc.v
rtl/bqm/icn_bqm_qm_refs.v
dv/formal/formal_bqm_own.sv
