# icn_switch timing constraints, times in ps

# The flow reads the core period from the first line that sets clk_period.
set clk_period 2500
set mii_period 400000
set gmii_period 8000

# Core clock
# The same file constrains a unit laid out alone, whose core clock port is clk unless it is a
# port unit. Only the switch itself has both clk_core and the APB ports.
set icn_unit [expr {[llength [get_ports -quiet clk_core]] == 0 ||
                    [llength [get_ports -quiet apb_psel]] == 0}]
set core_clock_port [get_ports -quiet clk_core]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports -quiet clk]
}
if {[llength $core_clock_port] == 0} {
  error "no core clock port, clk_core or clk"
}
create_clock -name clk_core -period $clk_period $core_clock_port

# Ports given their own constraints below, kept out of the core port lists
set line_ports {}

# Line clocks
# Every spur and trunk has its own receive and transmit clock, so each port bit gets its
# own clock. The netlist writes a one-bit bus as a plain port (gmii_rx_clk rather than
# gmii_rx_clk[0] in the layout build), so ports are looked up through line_port.
# Inside a port unit a line reset has the unit's own name (rst_rx_n or rst_tx_n), which
# unit_name gives.
proc line_port {name index {unit_name ""}} {
  set port [get_ports -quiet "$name\[$index\]"]
  if {[llength $port] == 0} {
    set port [get_ports -quiet $name]
  }
  if {[llength $port] == 0 && $unit_name ne ""} {
    set port [get_ports -quiet $unit_name]
  }
  if {[llength $port] == 0} {
    error "no port $name\[$index\]"
  }
  return $port
}

proc line_bits {name width index} {
  set ports {}
  for {set bit 0} {$bit < $width} {incr bit} {
    lappend ports [line_port $name [expr {$width * $index + $bit}]]
  }
  return $ports
}

proc line_indices {name} {
  set indices {}
  foreach port [get_ports -quiet $name] {
    if {![regexp {\[(\d+)\]$} [get_name $port] -> index]} {
      set index 0
    }
    lappend indices $index
  }
  return [lsort -integer -unique $indices]
}

set line_groups {}

# MII at the MAC pins: receive data is set up 10 ns before and held 10 ns after the
# rising edge of mii_rx_clk, and transmit data must change 0 to 25 ns after mii_tx_clk.
foreach index [line_indices mii_rx_clk] {
  set clock mii_rx_clk_$index
  set reset [line_port rst_spur_rx_n $index rst_rx_n]
  create_clock -name $clock -period $mii_period [line_port mii_rx_clk $index]
  set inputs [concat [line_bits mii_rxd 4 $index] [line_port mii_rx_dv $index] \
                [line_port mii_rx_er $index]]
  set_input_delay -clock $clock -max [expr {$mii_period - 10000}] $inputs
  set_input_delay -clock $clock -min 10000 $inputs
  lappend line_ports {*}$inputs [line_port mii_rx_clk $index] $reset
  set_input_delay -clock $clock -max 10000 $reset
  set_input_delay -clock $clock -min 0 $reset
  lappend line_groups $clock
}

foreach index [line_indices mii_tx_clk] {
  set clock mii_tx_clk_$index
  set reset [line_port rst_spur_tx_n $index rst_tx_n]
  create_clock -name $clock -period $mii_period [line_port mii_tx_clk $index]
  set outputs [concat [line_bits mii_txd 4 $index] [line_port mii_tx_en $index] \
                 [line_port mii_tx_er $index]]
  set_output_delay -clock $clock -max [expr {$mii_period - 25000}] $outputs
  set_output_delay -clock $clock -min 0 $outputs
  lappend line_ports {*}$outputs [line_port mii_tx_clk $index] $reset
  set_input_delay -clock $clock -max 10000 $reset
  set_input_delay -clock $clock -min 0 $reset
  lappend line_groups $clock
}

# GMII: receive data is set up 2.0 ns before and held 0 ns after gmii_rx_clk. Transmit data
# leaves with gmii_gtx_clk, the forwarded gmii_tx_clk, and must be set up 2.5 ns before and
# held 0.5 ns after it.
foreach index [line_indices gmii_rx_clk] {
  set clock gmii_rx_clk_$index
  set reset [line_port rst_trunk_rx_n $index rst_rx_n]
  create_clock -name $clock -period $gmii_period [line_port gmii_rx_clk $index]
  set inputs [concat [line_bits gmii_rxd 8 $index] [line_port gmii_rx_dv $index] \
                [line_port gmii_rx_er $index]]
  set_input_delay -clock $clock -max [expr {$gmii_period - 2000}] $inputs
  set_input_delay -clock $clock -min 0 $inputs
  lappend line_ports {*}$inputs [line_port gmii_rx_clk $index] $reset
  set_input_delay -clock $clock -max 1000 $reset
  set_input_delay -clock $clock -min 0 $reset
  lappend line_groups $clock
}

foreach index [line_indices gmii_tx_clk] {
  set clock gmii_tx_clk_$index
  set reset [line_port rst_trunk_tx_n $index rst_tx_n]
  set forwarded gmii_gtx_clk_$index
  set source [line_port gmii_tx_clk $index]
  create_clock -name $clock -period $gmii_period $source
  create_generated_clock -name $forwarded -source $source -divide_by 1 \
    [line_port gmii_gtx_clk $index]
  set outputs [concat [line_bits gmii_txd 8 $index] [line_port gmii_tx_en $index] \
                 [line_port gmii_tx_er $index]]
  set_output_delay -clock $forwarded -max 2500 $outputs
  set_output_delay -clock $forwarded -min -500 $outputs
  lappend line_ports {*}$outputs $source [line_port gmii_gtx_clk $index] $reset
  set_input_delay -clock $clock -max 1000 $reset
  set_input_delay -clock $clock -min 0 $reset
  lappend line_groups [list $clock $forwarded]
}

# Core ports
# The APB master and the time bus users get 30% of the cycle outside the block. A unit laid
# out alone gives every other unit the same budget, because its neighbours launch and capture
# on flops near their ports.
set handled [list [get_full_name $core_clock_port]]
foreach port $line_ports {
  lappend handled [get_full_name $port]
}
set core_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni $handled} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] ni $handled} {
    lappend core_outputs $port
  }
}
set_input_delay -clock clk_core -max 750 $core_inputs
set_input_delay -clock clk_core -min 50 $core_inputs
set_output_delay -clock clk_core -max 750 $core_outputs
set_output_delay -clock clk_core -min 0 $core_outputs

# Reset inputs
# Every reset port of the switch is asynchronous and reaches only the clear pins of
# icn_reset_sync, whose release is retimed to its own clock, so recovery and removal from the
# port are not timed. Inside the switch the core reset of a unit comes from such a flop and is
# timed as a core input, while a port unit's line resets still go straight to icn_reset_sync.
if {$icn_unit} {
  set_false_path -from [get_ports -quiet {rst_rx_n rst_tx_n}]
} else {
  set_input_delay -clock clk_core -max 1000 [get_ports rst_core_n]
  set_input_delay -clock clk_core -min 0 [get_ports rst_core_n]
  set_false_path -from [get_ports {rst_core_n rst_spur_rx_n* rst_spur_tx_n*}]
  set_false_path -from [get_ports {rst_trunk_rx_n* rst_trunk_tx_n*}]
}

# Clock domain crossings
# Line clocks are asynchronous to each other, and no path joins two of them.
set line_clocks [concat {*}$line_groups]
foreach group $line_groups {
  set others {}
  foreach clock $line_clocks {
    if {$clock ni $group} {
      lappend others $clock
    }
  }
  if {[llength $others] > 0} {
    set_false_path -from [get_clocks $group] -to [get_clocks $others]
  }
}

# Crossings between a line clock and clk_core
# They meet only in the two icn_cdc_fifo of each port and in the transmit line half's underrun
# bit and kill. Every path between them gets one core cycle without the clock trees, so a gray
# pointer is seen whole, a handshake word is seen mixed on one edge at most, and the storage has
# settled before the reader's second stage shows the pointer. Hold is not checked across.
if {[llength $line_clocks] > 0} {
  set line [get_clocks $line_clocks]
  set_max_delay -ignore_clock_latency -from $line -to [get_clocks clk_core] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk_core] -to $line $clk_period
  set_false_path -hold -from $line -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to $line

  # Timestamp pointers
  # The receive write pointer and the transmit read pointer time the port's timestamps, which
  # take their path into the first synchronizer stage as zero. They get 500 ps with the clock
  # trees counted, out of the 0.7 ns that the timestamp budget leaves.
  set stamp_syncs [get_cells -quiet -hierarchical \
                     {*u_rx_fifo.u_rd_ptr_sync.* *u_tx_fifo.u_wr_ptr_sync.*}]
  if {[llength $stamp_syncs] > 0} {
    set_max_delay -from $line -to $stamp_syncs 500
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.9 [all_outputs]
