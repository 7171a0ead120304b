# Hold buffers past the resizer's default cap
# The port delays are referred to the ideal clock edge, while the flops and
# macros behind a port see the clock tree's insertion delay (100 to 200 ps at
# flops, up to about 540 ps at macros, WC). An input bit that reaches a flop or
# a macro pin through little logic therefore needs several hold buffers, and a
# small unit with wide registered inputs needs more of them than 20 % of its
# instances, where repair_timing stops with RSZ-0060. The repairs after clock
# tree synthesis and global routing may insert up to 100 %.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
