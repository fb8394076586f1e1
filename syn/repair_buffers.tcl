# Timing repair after clock tree synthesis and after global routing
# A unit laid out alone gets its inputs 50 ps after the ideal clock edge, while its own flops sit
# 250 to 550 ps down the clock tree, so every input-to-flop path needs hold buffers. The stock
# budget of 20 % of the unit's cells ran out in the hold repair of icn_fwd, so we allow as many
# buffers as the unit has cells.
#
# The platform's dont-use list also takes out the library's hold buffers (HB1xp67 to HB4xp67),
# so repair builds every delay from BUFx2. The hold repair of icn_ts then inserted 38,476
# buffers, which detailed placement could not fit, and with the hold buffers it inserts 5,127.
# We allow them during these repairs only.
rename repair_timing_helper repair_timing_helper_stock

proc repair_timing_helper { args } {
  set hold_cells {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}
  unset_dont_use $hold_cells
  repair_timing_helper_stock {*}$args -max_buffer_percent 100
  set_dont_use $hold_cells
}
