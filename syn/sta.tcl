# Slow-corner setup timing of the synthesized icn_switch, grouped by unit

set platform $env(FLOW_HOME)/platforms/asap7
set reports $env(ICN_REPORTS)
set path_count 20
set violator_limit 20000
file delete -force $reports
file mkdir $reports

# Libraries
# The standard cells are read first because the first library sets the SDC units (ps),
# and the fakeram libraries are in ns.
suppress_msg 1212
foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] {
    read_liberty $lib
  }
}
foreach macro {fakeram7_2048x39 fakeregfile_128x64} {
  read_liberty $platform/lib/NLDM/$macro.lib
}

read_verilog $env(ICN_NETLIST)
link_design icn_switch
read_sdc $env(ICN_SDC)

# Fanout trees
# The synthesized netlist is not buffered yet, and nets such as the core reset reach
# thousands of pins. Every data net above max_fanout gets a tree of BUFx4 before timing,
# as the placer would build, so the slacks show the logic and not the missing buffers.
source [file join [file dirname [info script]] fanout.tcl]
set fanout_rows {}

# Clock nets are ideal at this stage and tie nets carry constants, so neither is buffered.
proc is_clock_or_tie_net {net} {
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin is_clock]} {
      return 1
    }
    if {[get_property $pin direction] eq "output"
        && [string match TIE* [get_property [get_cells -of_objects $pin] ref_name]]} {
      return 1
    }
  }
  return 0
}

# Source of a net, looking back through inverters and buffers to the register or port
proc net_driver {net} {
  for {set step 0} {$step < 8} {incr step} {
    set driver ""
    foreach pin [get_pins -of_objects $net] {
      if {[get_property $pin direction] eq "output"} {
        set driver $pin
      }
    }
    if {$driver eq ""} {
      return [string map {\\ ""} [get_full_name $net]]
    }
    set cell [get_cells -of_objects $driver]
    if {![regexp {^(INV|BUF)} [get_property $cell ref_name]]} {
      break
    }
    set net [get_nets -of_objects [get_pins -of_objects $cell -filter "direction==input"]]
  }
  return [string map {\\ ""} [get_full_name $driver]]
}

foreach net [get_nets *] {
  set fanout [expr {[llength [get_pins -of_objects $net]] - 1}]
  if {$fanout > $max_fanout && ![is_clock_or_tie_net $net]} {
    lappend fanout_rows [list $fanout [net_driver $net]]
    buffer_net $net
  }
}

set file [open $reports/high_fanout_nets.txt w]
puts $file [format "%8s  %s" fanout driver]
foreach row [lsort -integer -decreasing -index 0 $fanout_rows] {
  puts $file [format "%8d  %s" {*}$row]
}
puts $file "\n$buffer_count buffers added"
close $file

# Unit map
# The netlist is flat, but every instance name keeps its hierarchical prefix. The
# canonical RTLIL from synthesis still holds the hierarchy, so each prefix is mapped to
# the module it came from (icn_bqm_qm rather than u_bqm.u_qm).
proc base_module {name} {
  return [lindex [split [string trimleft $name \\] \$] 0]
}

set children [dict create]
set modules [dict create]
set module ""
set rtlil [open $env(ICN_RTLIL)]
while {[gets $rtlil line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
    dict set modules $name 1
  } elseif {[regexp {^  cell (\\\S+) \\(\S+)} $line -> type cell]} {
    dict lappend children $module [list $type $cell]
  }
}
close $rtlil

set unit_of [dict create]
set pending [list [list "" "\\icn_switch"]]
while {[llength $pending] > 0} {
  lassign [lindex $pending 0] prefix module
  set pending [lrange $pending 1 end]
  if {![dict exists $children $module]} {
    continue
  }
  foreach child [dict get $children $module] {
    lassign $child type cell
    if {![dict exists $modules $type]} {
      continue
    }
    set path [expr {$prefix eq "" ? $cell : "$prefix.$cell"}]
    dict set unit_of $path [base_module $type]
    lappend pending [list $path $type]
  }
}

# Longest hierarchical prefix of a flat instance name that is a known unit
proc unit_path {name} {
  global unit_of
  set instance [regsub {/[^/]*$} [string map {\\ ""} $name] ""]
  set parts [split $instance .]
  for {set last [expr {[llength $parts] - 2}]} {$last >= 0} {incr last -1} {
    set path [join [lrange $parts 0 $last] .]
    if {[dict exists $unit_of $path]} {
      return $path
    }
  }
  return ""
}

# Shortest prefix that is a unit: the child of icn_switch that holds the instance
proc top_unit_path {name} {
  global unit_of
  set parts [split [string map {\\ ""} $name] .]
  for {set last 0} {$last < [llength $parts] - 1} {incr last} {
    set path [join [lrange $parts 0 $last] .]
    if {[dict exists $unit_of $path]} {
      return $path
    }
  }
  return ""
}

proc unit_name {path} {
  global unit_of
  if {$path eq ""} {
    return icn_switch
  }
  return [dict get $unit_of $path]
}

proc pin_label {pin} {
  return [string map {\\ ""} [get_full_name $pin]]
}

# Cells between launch and capture, not counting the launching flop or macro
proc logic_depth {path_end} {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]
        && ![string match fanout_buf_* [get_full_name $pin]]} {
      incr depth
    }
  }
  return $depth
}

proc clock_label {clock} {
  if {$clock eq "NULL" || $clock eq ""} {
    return "-"
  }
  return [get_name $clock]
}

# Setup path ends that the clock period times. The clock crossings, which carry a max delay of
# their own, are left to crossing_paths.txt, because the timestamp pointers' bound of 500 ps
# would otherwise stand as the core clock's worst slack.
proc clocked_paths {args} {
  set ends {}
  foreach end [find_timing_paths -path_delay max {*}$args] {
    if {![$end is_path_delay]} {
      lappend ends $end
    }
  }
  return $ends
}

# Worst setup slack per clock
set file [open $reports/clock_slack.txt w]
puts $file [format "%-16s %12s %12s %10s" clock "WNS (ps)" "TNS (ps)" endpoints]
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach clock [lsort -dictionary $clock_names] {
  set ends [clocked_paths -to [get_clocks $clock] -group_path_count $violator_limit \
              -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach end $ends {
    set total [expr {$total + [get_property $end slack]}]
  }
  set worst ""
  foreach end [clocked_paths -to [get_clocks $clock] -group_path_count 1000 \
                 -endpoint_path_count 1] {
    set slack [get_property $end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    puts $file [format "%-16s %12s %12s %10s" $clock "unconstrained" "-" 0]
  } else {
    puts $file [format "%-16s %12.1f %12.1f %10d" $clock $worst $total [llength $ends]]
  }
}
close $file

# Worst paths over every clock, one per register
# Wide registers would otherwise fill the list with one bit after another, so only the
# worst bit of each register (or macro, or output bus) is kept.
proc register_name {pin} {
  set name [pin_label $pin]
  regsub {/[^/]*$} $name "" name
  regsub {\$_[A-Z0-9_]+$} $name "" name
  regsub {\[\d+\]$} $name "" name
  return $name
}

set candidates [clocked_paths -group_path_count $violator_limit -endpoint_path_count 1]
set candidates [lsort -command {apply {{a b} {
  expr {[get_property $a slack] < [get_property $b slack] ? -1 : 1}}}} $candidates]
set ends {}
set seen [dict create]
foreach end $candidates {
  set register [register_name [get_property $end endpoint]]
  if {![dict exists $seen $register]} {
    dict set seen $register 1
    lappend ends $end
    if {[llength $ends] == $path_count} {
      break
    }
  }
}

set file [open $reports/worst_paths.txt w]
puts $file [format "%4s %9s %6s %-20s %-20s %-14s  %s" \
              rank "slack" depth "end unit" "start unit" clock "start -> end"]
set rank 0
foreach end $ends {
  incr rank
  set start_pin [get_property $end startpoint]
  set end_pin [get_property $end endpoint]
  puts $file [format "%4d %9.1f %6d %-20s %-20s %-14s  %s -> %s" $rank \
                [get_property $end slack] [logic_depth $end] \
                [unit_name [unit_path [pin_label $end_pin]]] \
                [unit_name [unit_path [pin_label $start_pin]]] \
                [clock_label [get_property $end endpoint_clock]] \
                [pin_label $start_pin] [pin_label $end_pin]]
}
close $file

# Same paths grouped by the unit instance that captures them
set groups [dict create]
foreach end $ends {
  dict lappend groups [unit_path [pin_label [get_property $end endpoint]]] $end
}
set file [open $reports/worst_paths_by_unit.txt w]
dict for {path unit_ends} $groups {
  puts $file "[unit_name $path] ([expr {$path eq {} ? {top} : $path}])"
  foreach end $unit_ends {
    puts $file [format "  %9.1f ps  depth %3d  %s -> %s" [get_property $end slack] \
                  [logic_depth $end] [pin_label [get_property $end startpoint]] \
                  [pin_label [get_property $end endpoint]]]
  }
  puts $file ""
}
close $file

# Every failing endpoint, counted per module
set ends [clocked_paths -group_path_count $violator_limit -endpoint_path_count 1 -slack_max 0]
set counts [dict create]
foreach end $ends {
  set unit [unit_name [unit_path [pin_label [get_property $end endpoint]]]]
  set slack [get_property $end slack]
  if {![dict exists $counts $unit]} {
    dict set counts $unit [list 0 $slack]
  }
  lassign [dict get $counts $unit] count worst
  dict set counts $unit [list [incr count] [expr {min($worst, $slack)}]]
}
set file [open $reports/failing_by_module.txt w]
puts $file [format "%-22s %10s %12s" module endpoints "WNS (ps)"]
foreach unit [lsort [dict keys $counts]] {
  lassign [dict get $counts $unit] count worst
  puts $file [format "%-22s %10d %12.1f" $unit $count $worst]
}
close $file

# Cells, flops and area by unit
# Every leaf cell is summed into its unit twice: once under the child of icn_switch that holds
# it, and once under the innermost unit. The fanout buffers added above are left out.
set area_of [dict create]
set units [dict create]
set inner [dict create]
set macros [dict create]
proc add_cell {table key area flop macro} {
  upvar $table rows
  if {![dict exists $rows $key]} {
    dict set rows $key [list 0 0 0.0 0]
  }
  lassign [dict get $rows $key] cells flops total macros
  dict set rows $key [list [incr cells] [expr {$flops + $flop}] [expr {$total + $area}] \
                        [expr {$macros + $macro}]]
}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[string match fanout_buf_* $name]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![dict exists $area_of $ref]} {
    dict set area_of $ref [get_property [lindex [get_lib_cells */$ref] 0] area]
  }
  set area [dict get $area_of $ref]
  set flop [regexp {^(DFF|ASYNC_DFF|DHL|DLL|SDF)} $ref]
  set macro [string match fake* $ref]
  if {$macro} {
    add_cell macros $ref $area 0 1
  }
  add_cell units [unit_name [top_unit_path $name]] $area $flop $macro
  add_cell inner [unit_name [unit_path "$name/pin"]] $area $flop $macro
}

# Instances of each unit, counted from the unit map
set instances [dict create]
dict for {path unit} $unit_of {
  dict incr instances $unit
}
dict set instances icn_switch 1

proc write_area {file_name title rows} {
  global instances
  set file [open $file_name w]
  puts $file $title
  puts $file [format "%-24s %9s %10s %9s %12s %6s" unit instances cells flops "area um2" macros]
  set sum [list 0 0 0.0 0]
  set order {}
  dict for {key row} $rows {
    lappend order [list $key [lindex $row 2]]
  }
  foreach pair [lsort -real -decreasing -index 1 $order] {
    set key [lindex $pair 0]
    lassign [dict get $rows $key] cells flops area macros
    set count [expr {[dict exists $instances $key] ? [dict get $instances $key] : "-"}]
    puts $file [format "%-24s %9s %10d %9d %12.1f %6d" $key $count $cells $flops $area $macros]
    lassign $sum total_cells total_flops total_area total_macros
    set sum [list [expr {$total_cells + $cells}] [expr {$total_flops + $flops}] \
               [expr {$total_area + $area}] [expr {$total_macros + $macros}]]
  }
  puts $file [format "%-24s %9s %10d %9d %12.1f %6d" total "" {*}$sum]
  close $file
}
write_area $reports/area_by_unit.txt \
  "Cells by unit, every instance summed, macros included" $units
write_area $reports/area_by_module.txt \
  "Cells by innermost unit, every instance summed, macros included" $inner

set file [open $reports/macros.txt w]
puts $file [format "%-24s %6s %12s" macro count "area um2"]
dict for {ref row} $macros {
  puts $file [format "%-24s %6d %12.1f" $ref [lindex $row 0] [lindex $row 2]]
}
close $file

# Full reports
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 1 > $reports/worst_paths_full.txt
check_setup -verbose > $reports/check_setup.txt
report_clock_properties > $reports/clocks.txt

# Bounded clock crossings
# Every port has its two FIFOs, so a group without endpoints means that the SDC's bounds, or the
# names they are found by, were lost.
source [file join [file dirname [info script]] crossings.tcl]
set groups [crossing_groups]
set missing [expr {[llength $groups] == 0 ? "all" : ""}]
set file [open $reports/crossing_paths.txt w]
puts $file [format "%-18s %9s %10s %10s" group endpoints unbounded "WNS (ps)"]
foreach {name pairs} $groups {
  lassign [crossing_slack $pairs] ends unbounded worst
  if {$ends == 0 || $unbounded > 0} {
    lappend missing $name
  }
  puts $file [format "%-18s %9d %10d %10s" $name $ends $unbounded \
                [expr {$ends > 0 ? [format %.1f $worst] : "-"}]]
}
close $file
if {[llength $missing] > 0} {
  error "clock-crossing bounds missing or not applied: [join $missing]"
}
