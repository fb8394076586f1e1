# Elaboration check: no latch, combinational loop, undriven or multiply driven net.
# Run from the repository root as yosys -c syn/elab.tcl, for the full and layout sizes.

set file_list rtl/icn_switch.f
set top icn_switch
set macro_models {rtl/macros/fakeram7_2048x39.v rtl/macros/fakeregfile_128x64.v}
set latch_cells {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*}

# layout build parameters, one name and value a line
set layout_overrides {}
set params [open syn/layout_params]
foreach line [split [read $params] "\n"] {
    set words [regexp -inline -all {\S+} [lindex [split $line "#"] 0]]
    if {[llength $words] == 2} {
        lappend layout_overrides -G [join $words =]
    }
}
close $params

set configs [list full {} layout $layout_overrides]

foreach {name overrides} $configs {
    yosys log "Elaborating $top, $name configuration"
    yosys design -reset

    # RAM macros are black boxes, their models only give the pin directions
    yosys read_verilog -lib {*}$macro_models
    yosys read_slang -f $file_list --top $top {*}$overrides
    yosys hierarchy -check -top $top
    yosys proc

    # loops and drivers are checked across unit boundaries
    yosys flatten
    yosys select -assert-none {*}$latch_cells
    yosys check -assert
}

yosys log "Elaboration clean"
