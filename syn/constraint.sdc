# icn_switch timing constraints, times in ps

# The flow reads the core period from the first line that sets clk_period.
set clk_period 2500
set mii_period 400000
set gmii_period 8000

# Core clock and APB
create_clock -name clk_core -period $clk_period [get_ports clk_core]

set core_inputs [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb*}]
set core_outputs [get_ports {apb_prdata* apb_pready apb_pslverr irq ptp_*}]

# The APB master and the time bus users get 30% of the cycle outside the block.
set_input_delay -clock clk_core -max 750 $core_inputs
set_input_delay -clock clk_core -min 50 $core_inputs
set_output_delay -clock clk_core -max 750 $core_outputs
set_output_delay -clock clk_core -min 0 $core_outputs

# Line clocks
# Every spur and trunk has its own receive and transmit clock, so each port bit gets its
# own clock. The netlist writes a one-bit bus as a plain port (gmii_rx_clk rather than
# gmii_rx_clk[0] in the layout build), so ports are looked up through line_port.
proc line_port {name index} {
  set port [get_ports -quiet "$name\[$index\]"]
  if {[llength $port] == 0} {
    set port [get_ports $name]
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
  create_clock -name $clock -period $mii_period [line_port mii_rx_clk $index]
  set inputs [concat [line_bits mii_rxd 4 $index] [line_port mii_rx_dv $index] \
                [line_port mii_rx_er $index]]
  set_input_delay -clock $clock -max [expr {$mii_period - 10000}] $inputs
  set_input_delay -clock $clock -min 10000 $inputs
  set_input_delay -clock $clock -max 10000 [line_port rst_spur_rx_n $index]
  set_input_delay -clock $clock -min 0 [line_port rst_spur_rx_n $index]
  lappend line_groups $clock
}

foreach index [line_indices mii_tx_clk] {
  set clock mii_tx_clk_$index
  create_clock -name $clock -period $mii_period [line_port mii_tx_clk $index]
  set outputs [concat [line_bits mii_txd 4 $index] [line_port mii_tx_en $index] \
                 [line_port mii_tx_er $index]]
  set_output_delay -clock $clock -max [expr {$mii_period - 25000}] $outputs
  set_output_delay -clock $clock -min 0 $outputs
  set_input_delay -clock $clock -max 10000 [line_port rst_spur_tx_n $index]
  set_input_delay -clock $clock -min 0 [line_port rst_spur_tx_n $index]
  lappend line_groups $clock
}

# GMII: receive data is set up 2.0 ns before and held 0 ns after gmii_rx_clk. Transmit data
# leaves with gmii_gtx_clk, the forwarded gmii_tx_clk, and must be set up 2.5 ns before and
# held 0.5 ns after it.
foreach index [line_indices gmii_rx_clk] {
  set clock gmii_rx_clk_$index
  create_clock -name $clock -period $gmii_period [line_port gmii_rx_clk $index]
  set inputs [concat [line_bits gmii_rxd 8 $index] [line_port gmii_rx_dv $index] \
                [line_port gmii_rx_er $index]]
  set_input_delay -clock $clock -max [expr {$gmii_period - 2000}] $inputs
  set_input_delay -clock $clock -min 0 $inputs
  set_input_delay -clock $clock -max 1000 [line_port rst_trunk_rx_n $index]
  set_input_delay -clock $clock -min 0 [line_port rst_trunk_rx_n $index]
  lappend line_groups $clock
}

foreach index [line_indices gmii_tx_clk] {
  set clock gmii_tx_clk_$index
  set forwarded gmii_gtx_clk_$index
  set source [line_port gmii_tx_clk $index]
  create_clock -name $clock -period $gmii_period $source
  create_generated_clock -name $forwarded -source $source -divide_by 1 \
    [line_port gmii_gtx_clk $index]
  set outputs [concat [line_bits gmii_txd 8 $index] [line_port gmii_tx_en $index] \
                 [line_port gmii_tx_er $index]]
  set_output_delay -clock $forwarded -max 2500 $outputs
  set_output_delay -clock $forwarded -min -500 $outputs
  set_input_delay -clock $clock -max 1000 [line_port rst_trunk_tx_n $index]
  set_input_delay -clock $clock -min 0 [line_port rst_trunk_tx_n $index]
  lappend line_groups [list $clock $forwarded]
}

# Reset inputs
set_input_delay -clock clk_core -max 1000 [get_ports rst_core_n]
set_input_delay -clock clk_core -min 0 [get_ports rst_core_n]

# Every reset port is asynchronous and reaches only the clear pins of icn_reset_sync, whose
# release is retimed to its own clock, so recovery and removal from the port are not timed.
set_false_path -from [get_ports {rst_core_n rst_spur_rx_n* rst_spur_tx_n*}]
set_false_path -from [get_ports {rst_trunk_rx_n* rst_trunk_tx_n*}]

# Clock domain crossings
# Every clock is asynchronous to every other. Data crosses only through the gray-coded
# pointers and handshake bits of icn_cdc_fifo, each caught by an icn_sync flop chain, and
# the FIFO storage is read only after its pointer has been synchronized.
set clock_groups [list -group clk_core]
foreach group $line_groups {
  lappend clock_groups -group $group
}
set_clock_groups -asynchronous -name line_clocks {*}$clock_groups

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.9 [all_outputs]
