# Clock-crossing FIFO at PTR_W 2 with free clocks, resets and flushes on the global formal clock.
# The prove, episodes and normal tasks are unbounded, by abc pdr. The prove task takes the order
# properties and the episodes task the reset properties, which abc pdr proves faster apart. The
# normal task lets a reset or flush start only while both halves run. With the flushes held low,
# the short task checks to the depth of the counterexample the earlier handshake had. The cover
# task searches 80 steps.

[tasks]
prove
episodes
normal
short
cover

[options]
multiclock on
prove: mode prove
episodes: mode prove
normal: mode prove
short: mode bmc
short: depth 51
cover: mode cover
cover: depth 80

[engines]
prove: abc pdr
episodes: abc pdr
normal: abc pdr
short: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal formal_step.v
prove: read_slang -G EPISODES=0 --top formal_cdc_fifo icn_sync.v icn_reset_sync.v icn_cdc_fifo.v formal_cdc_fifo.sv
episodes: read_slang -G ORDER=0 --top formal_cdc_fifo icn_sync.v icn_reset_sync.v icn_cdc_fifo.v formal_cdc_fifo.sv
normal: read_slang -G NORMAL=1 --top formal_cdc_fifo icn_sync.v icn_reset_sync.v icn_cdc_fifo.v formal_cdc_fifo.sv
short: read_slang -G FLUSH=0 --top formal_cdc_fifo icn_sync.v icn_reset_sync.v icn_cdc_fifo.v formal_cdc_fifo.sv
cover: read_slang --top formal_cdc_fifo icn_sync.v icn_reset_sync.v icn_cdc_fifo.v formal_cdc_fifo.sv
prep -top formal_cdc_fifo

[files]
rtl/common/icn_sync.v
rtl/common/icn_reset_sync.v
rtl/common/icn_cdc_fifo.v
dv/formal/formal_step.v
dv/formal/formal_cdc_fifo.sv
