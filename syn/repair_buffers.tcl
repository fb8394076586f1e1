# Timing repair buffer budget
# A unit laid out alone gets its inputs 50 ps after the ideal clock edge, while its own flops sit
# 250 to 550 ps down the clock tree, so every input-to-flop path needs hold buffers. The stock
# budget of 20 % of the unit's cells ran out in the hold repair of icn_fwd, so we allow as many
# buffers as the unit has cells.
rename repair_timing_helper repair_timing_helper_stock

proc repair_timing_helper { args } {
  repair_timing_helper_stock {*}$args -max_buffer_percent 100
}
