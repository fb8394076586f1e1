# Unit-level synthesis and timing on ASAP7, run by make synth-units in Yosys and OpenSTA

set platform $env(FLOW_HOME)/platforms/asap7
set root $env(ICN_ROOT)
set step $env(ICN_UNIT_STEP)
set macros {fakeram7_2048x39 fakeregfile_128x64}

# Slow-corner RVT libraries, as the WC corner of the flow
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*]
}

# Core period, taken from the first line of the SDC that sets clk_period as the flow does
set sdc [open $root/syn/constraint.sdc]
regexp -line {^\s*set\s+clk_period\s+(\S+)} [read $sdc] -> clk_period
close $sdc

# Elaboration of the full-size switch, shared by every unit
if {$step eq "elab"} {
  cd $root
  yosys read_verilog -lib rtl/macros/fakeram7_2048x39.v rtl/macros/fakeregfile_128x64.v
  yosys read_slang -f rtl/icn_switch.f --top icn_switch -D SYNTHESIS --keep-hierarchy \
    --compat=vcs --ignore-assertions
  # init attributes are dropped to work around a yosys-slang problem, as the flow does
  yosys setattr -unset init
  yosys write_rtlil $env(ICN_UNIT_RTLIL)
  return
}

set unit $env(ICN_UNIT)
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

# Synthesis of one instance
# slang names every instance's module after its path, so the unit keeps the parameters it
# gets in icn_switch.
if {$step eq "synth"} {
  set liberty {}
  foreach lib $cell_libs {
    lappend liberty -liberty $lib
  }
  set constr [open abc.constr w]
  puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $constr "set_load 3.898"
  close $constr

  yosys read_rtlil $env(ICN_UNIT_RTLIL)
  yosys hierarchy -top "$unit\$icn_switch.$env(ICN_UNIT_PATH)"
  yosys rename "$unit\$icn_switch.$env(ICN_UNIT_PATH)" $unit
  yosys synth -flatten -top $unit
  yosys chformal -remove
  yosys delete t:\$print
  # flops take the names of the registers they drive, so the endpoints can be read
  yosys rename -wire
  yosys opt -purge

  yosys dfflibmap -liberty [lsearch -inline $cell_libs *SEQ*] {*}$dont_use
  yosys opt
  yosys setundef -zero
  yosys abc -script $env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty {*}$dont_use \
    -constr abc.constr -D $clk_period
  yosys splitnets
  yosys opt_clean -purge
  yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

  yosys write_verilog -noattr -noexpr -nohex -nodec netlist.v
  return
}

# Timing
suppress_msg 1212
foreach lib $cell_libs {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $platform/lib/NLDM/$macro.lib
}
read_verilog netlist.v
link_design $unit

# Every unit port is taken to face a flop in a neighbouring unit, which keeps 30% of the
# cycle as the SDC gives the APB and time bus ports of the top.
set io_delay [expr {0.3 * $clk_period}]
create_clock -name clk_core -period $clk_period [get_ports clk]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk_core $io_delay $data_inputs
set_output_delay -clock clk_core $io_delay [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.9 [all_outputs]

# Fanout trees
# Nets above 24 loads get BUFx4 trees as in the full-size timing, so that the reset and
# enable nets show the logic rather than the missing buffers. The clock stays ideal.
source $root/syn/fanout.tcl

set clock_net [get_nets clk]
foreach net [get_nets *] {
  if {$net ne $clock_net && [llength [get_pins -of_objects $net]] > $max_fanout + 1} {
    buffer_net $net
  }
}

# Cell count and standard-cell area, before the added buffers
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells *] {
  if {[string match fanout_buf_* [get_name $cell]]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $cell]
  if {[lsearch -exact $macros [get_name $lib_cell]] >= 0} {
    incr macro_count
  } else {
    incr cell_count
    set area [expr {$area + [get_property $lib_cell area]}]
  }
}

# Worst setup path over every path group
proc worst_path {args} {
  set worst ""
  foreach end [find_timing_paths -path_delay max -group_path_count 1 {*}$args] {
    if {$worst eq "" || [get_property $end slack] < [get_property $worst slack]} {
      set worst $end
    }
  }
  return $worst
}

proc pin_label {pin} {
  regsub {\$_[A-Z0-9_]+_/} [string map {\\ ""} [get_full_name $pin]] / name
  return $name
}

# Slack, cells between launch and capture, and the end points
proc path_fields {path {columns ""}} {
  if {$path eq ""} {
    return [format "%8s %5s %s  -" none - $columns]
  }
  set depth 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]
        && ![string match fanout_buf_* [get_full_name $pin]]} {
      incr depth
    }
  }
  return [format "%8.1f %5d %s  %s -> %s" [get_property $path slack] $depth $columns \
            [pin_label [get_property $path startpoint]] [pin_label [get_property $path endpoint]]]
}

# Register to register paths, which do not depend on the port budget
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach cell [get_cells *] {
  if {[lsearch -exact $macros [get_property $cell ref_name]] >= 0} {
    foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
      if {[get_property $pin is_clock]} {
        lappend launch $pin
      } else {
        lappend capture $pin
      }
    }
  }
}

set result [open result.txt w]
set cells [format "%7d %9.1f %3d" $cell_count $area $macro_count]
puts $result [format "%-18s %s" $unit [path_fields [worst_path] $cells]]
puts $result [format "%-18s %s" $unit [path_fields [worst_path -from $launch -to $capture]]]
close $result

# Worst 20 registers on register to register paths, one path for each
# Wide registers would fill the list bit by bit, so only the worst bit of each register (or
# macro, or output bus) is kept.
proc register_name {pin} {
  set name [pin_label $pin]
  regsub {/[^/]*$} $name "" name
  regsub {\[\d+\]$} $name "" name
  return $name
}

set ends {}
foreach end [find_timing_paths -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
               -from $launch -to $capture] {
  lappend ends [list [get_property $end slack] $end]
}
set ends [lsort -real -index 0 $ends]
set seen [dict create]
set file [open registers.txt w]
foreach entry $ends {
  set end [lindex $entry 1]
  set register [register_name [get_property $end endpoint]]
  if {![dict exists $seen $register]} {
    dict set seen $register 1
    puts $file [path_fields $end]
    if {[dict size $seen] == 20} {
      break
    }
  }
}
close $file

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > worst_paths.txt
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  -from $launch -to $capture > worst_internal_paths.txt
