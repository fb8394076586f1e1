// bound checkers
dv/sva/icn_spur_port_sva.sv
dv/sva/icn_trunk_port_sva.sv
