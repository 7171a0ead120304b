# Hooks before clock tree synthesis

source [file join [file dirname [info script]] pnr_reset.tcl]

# Hold buffers past the resizer's default cap
# The clock reaches the flops 100 to 160 ps after clk_i, and an input port's
# minimum delay is 50 ps, so every input bit that reaches a flop through little
# logic needs several hold buffers. A small unit with wide registered inputs
# needs more of them than 20 % of its instances, which is where repair_timing
# stops with RSZ-0060. The cap is lifted for the repair that follows CTS.
rename repair_timing_helper ith_repair_timing_helper
proc repair_timing_helper { args } {
  ith_repair_timing_helper {*}$args -max_buffer_percent 100
}
