# Clock-crossing paths that the SDC bounds, grouped for the timing reports

# Each group is a name and a list of from and to pairs. The other clock reaches only the first
# stage of a synchronizer, so the whole flop chain can stand as the end.
proc crossing_groups {} {
  set core [get_clocks -quiet clk_core]
  set line {}
  foreach clock [all_clocks] {
    if {[get_name $clock] ne "clk_core"} {
      lappend line $clock
    }
  }
  if {[llength $core] == 0 || [llength $line] == 0} {
    return {}
  }

  foreach {name pattern} {
    rx_write_sync   *u_rx_fifo.u_rd_ptr_sync.*
    rx_read_sync    *u_rx_fifo.u_wr_ptr_sync.*
    rx_core_ctl     *u_rx_fifo.u_rd_ctl_sync.*
    rx_line_ctl     *u_rx_fifo.u_wr_ctl_sync.*
    rx_storage      *u_rx_fifo.fifo_mem_q*
    tx_write_sync   *u_tx_fifo.u_rd_ptr_sync.*
    tx_read_sync    *u_tx_fifo.u_wr_ptr_sync.*
    tx_line_ctl     *u_tx_fifo.u_rd_ctl_sync.*
    tx_core_ctl     *u_tx_fifo.u_wr_ctl_sync.*
    tx_storage      *u_tx_fifo.fifo_mem_q*
  } {
    set cells($name) [get_cells -quiet -hierarchical $pattern]
  }

  return [list \
    rx_stamp_pointer [list [list $line $cells(rx_write_sync)]] \
    tx_stamp_pointer [list [list $line $cells(tx_read_sync)]] \
    rx_read_pointer  [list [list $core $cells(rx_read_sync)]] \
    tx_write_pointer [list [list $core $cells(tx_write_sync)]] \
    handshake        [list [list $line $cells(rx_core_ctl)] [list $core $cells(rx_line_ctl)] \
                           [list $core $cells(tx_line_ctl)] [list $line $cells(tx_core_ctl)]] \
    rx_storage       [list [list $cells(rx_storage) $core]] \
    tx_storage       [list [list $cells(tx_storage) $line]] \
    all              [list [list $line $core] [list $core $line]]]
}

# Endpoints of a group, those not timed against a max delay, and the worst setup slack
proc crossing_slack {pairs {corner ""}} {
  set ends 0
  set unbounded 0
  set worst ""
  foreach pair $pairs {
    lassign $pair from to
    if {[llength $from] == 0 || [llength $to] == 0} {
      continue
    }
    set options [list -path_delay max -from $from -to $to -group_path_count 1000000 \
                   -endpoint_path_count 1]
    if {$corner ne ""} {
      lappend options -corner $corner
    }
    foreach end [find_timing_paths {*}$options] {
      incr ends
      if {![$end is_path_delay]} {
        incr unbounded
      }
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return [list $ends $unbounded $worst]
}
