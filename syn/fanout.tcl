# Fanout trees of BUFx4 for nets above max_fanout loads, as the placer would build them

set max_fanout 24
set buffer_cell [get_lib_cells */BUFx4_ASAP7_75t_R]
set buffer_count 0

proc move_pin {pin net} {
  set old [get_nets -quiet -of_objects $pin]
  if {$old ne "" && $old ne "NULL"} {
    disconnect_pin $old $pin
  }
  connect_pin $net [get_full_name $pin]
}

proc buffer_net {net} {
  global max_fanout buffer_cell buffer_count
  set loads {}
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  while {[llength $loads] > $max_fanout} {
    set drivers {}
    for {set first 0} {$first < [llength $loads]} {incr first $max_fanout} {
      incr buffer_count
      set name fanout_buf_$buffer_count
      make_instance $name $buffer_cell
      set branch [make_net fanout_net_$buffer_count]
      foreach pin [lrange $loads $first [expr {$first + $max_fanout - 1}]] {
        move_pin $pin $branch
      }
      connect_pin $branch $name/Y
      lappend drivers [get_pins $name/A]
    }
    set loads $drivers
  }
  foreach pin $loads {
    move_pin $pin $net
  }
}
