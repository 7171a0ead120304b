# Hold repair without the resizer's cap of 20 % of the instances

# A small unit with many ports has a short tree, so its outputs leave long
# before the 200 ps of the output budget and need more hold buffers than the
# cap allows (ith_treeprep_issue stopped at 383 buffers, its cap).
if {[info commands ith_capped_repair_timing_helper] eq ""} {
  rename repair_timing_helper ith_capped_repair_timing_helper
  proc repair_timing_helper {args} {
    ith_capped_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
