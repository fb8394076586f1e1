# Routed nets, the slack of every corner and of the bounded clock crossings, after the flow's
# final extraction

set block [ord::get_db_block]
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] != "NULL"} {
    incr routed
  }
}

set out [open $::env(REPORTS_DIR)/6_layout_summary.rpt w]
puts $out "nets $nets routed $routed"
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup_ws %.3f setup_tns %.3f hold_ws %.3f" $corner \
    [sta::worst_slack -max -corner $corner] \
    [sta::total_negative_slack -max -corner $corner] \
    [sta::worst_slack -min -corner $corner]]
}

# Unclocked flops, unconstrained endpoints, ports without delays and loops
# The forwarded transmit clock is an output without a delay, as at the top.
foreach error [sta::check_timing_cmd 1 1 1 1 1 1 1] {
  set objects [lrange $error 1 end]
  if {[llength $objects] == 0} {
    puts $out "untimed [lindex $error 0]"
  }
  set message [lindex $error 0]
  foreach object $objects {
    if {![string match gmii_gtx_clk* $object] ||
        !([string match -nocase *output_delay* $message] ||
          [string match -nocase *unconstrained* $message])} {
      puts $out "untimed $message $object"
    }
  }
}

# A unit without line clocks writes no crossing line. syn/pnr_report.py checks that each unit
# with clock-crossing FIFOs wrote every group.
source [file join [file dirname [info script]] crossings.tcl]
set groups [crossing_groups]
foreach corner $::env(CORNERS) {
  foreach {name pairs} $groups {
    lassign [crossing_slack $pairs $corner] ends unbounded worst
    if {$ends > 0} {
      puts $out [format "crossing %s %s ends %d unbounded %d ws %.3f" $corner $name $ends \
                   $unbounded $worst]
    }
  }
}
close $out
