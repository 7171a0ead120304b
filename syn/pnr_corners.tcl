# Slack per corner and routing figures of the finished layout, read by
# syn/pnr_report.sh

set summary [open $::env(REPORTS_DIR)/6_summary.rpt w]

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $summary [format "slack %s setup %.1f hold %.1f" $corner $setup $hold]
}

# cells without fillers and taps
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { ![string match "CORE_SPACER*" $type] && ![string match "CORE_WELLTAP*" $type] } {
    incr cells
  }
}
puts $summary "cells $cells"

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "nets $nets unrouted $unrouted"
close $summary

# insertion delay of the tree per corner, against the virtual clock's latency
# in the SDC
report_clock_latency -scenes WC -digits 1 > $::env(REPORTS_DIR)/6_clock_latency.rpt
report_clock_latency -scenes BC -digits 1 >> $::env(REPORTS_DIR)/6_clock_latency.rpt
