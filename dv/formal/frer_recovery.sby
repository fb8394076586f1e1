# FRER pipeline at one function against the recovery ghost of formal_frer_recovery.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . --top formal_frer_recovery icn_ram_1r1w.v icn_frer_vector.v icn_frer_history.v icn_frer_timer.v icn_frer_latent.v icn_frer_seqgen.v icn_frer_pipe.v formal_frer_recovery.sv
prep -top formal_frer_recovery

[files]
rtl/include/icn_frer_map.vh
rtl/common/icn_ram_1r1w.v
rtl/frer/icn_frer_vector.v
rtl/frer/icn_frer_history.v
rtl/frer/icn_frer_timer.v
rtl/frer/icn_frer_latent.v
rtl/frer/icn_frer_seqgen.v
rtl/frer/icn_frer_pipe.v
dv/formal/formal_frer_recovery.sv
