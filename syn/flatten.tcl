# Flat copy of the hierarchical netlist of make synth, for the timing script

set platform $env(FLOW_HOME)/platforms/asap7

foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] {
    yosys read_liberty -lib $lib
  }
}
foreach macro {fakeram7_2048x39 fakeregfile_128x64} {
  yosys read_liberty -lib $platform/lib/NLDM/$macro.lib
}

yosys read_verilog $env(ICN_NETLIST_IN)
yosys hierarchy -top icn_switch

# the kept modules carry keep_hierarchy from synthesis, which flatten would honour
yosys setattr -mod -unset keep_hierarchy
yosys flatten
yosys write_verilog -noattr $env(ICN_NETLIST_OUT)
