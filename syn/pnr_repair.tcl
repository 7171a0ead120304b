# Hold repair may insert up to 60 % of the instances as buffers, against the
# flow's 20 %. The port delays are referred to the ideal clock edge while the
# registers and macros behind a port see the clock tree's insertion delay, so
# an input that drives macro pins directly (a read data bus into a RAM FIFO)
# needs several hold buffers a bit, more than the default allows in a small unit.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent 60 {*}$args
}
