# Core clock pin over the middle of the core
# A unit's core clock enters on the top routing layer over the middle of its core, as a block's
# clock arrives from the tree above it, so the clock tree's root sits next to the pin. On the
# die edge the wire from the pin to the root took about 370 ps of the insertion delay of icn_bqm.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set layer [[ord::get_db_tech] findLayer M7]

# The pin is centred on the M7 track nearest the middle, because a pin between tracks leaves
# too little space to the wire on the next track.
set middle_x [expr {([$core xMin] + [$core xMax]) / 2}]
set middle_y [expr {([$core yMin] + [$core yMax]) / 2}]
set track_x ""
foreach x [[$block findTrackGrid $layer] getGridX] {
  if {$track_x eq "" || abs($x - $middle_x) < abs($track_x - $middle_x)} {
    set track_x $x
  }
}

set clock_pins [lmap name {clk_core clk} {
  expr {[$block findBTerm $name] eq "NULL" ? [continue] : $name}
}]
if {[llength $clock_pins] == 0} {
  error "no core clock pin, clk_core or clk"
}
place_pin -pin_name [lindex $clock_pins 0] -layer M7 \
  -location [list [expr {double($track_x) / $dbu}] [expr {double($middle_y) / $dbu}]] \
  -pin_size {0.032 0.4}
