# Setup timing of a synthesized netlist at the slow corner

set unit $::env(ITH_UNIT)
set reports $::env(ITH_REPORTS)

# Standard cells first, so their ps and fF set the units of the run
foreach lib $::env(ITH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ITH_NETLIST)
link_design $unit
read_sdc $::env(ITH_SDC)

# Reports
report_checks -path_delay max -group_path_count 20 -fields {fanout cap slew} \
  -digits 1 > $reports/setup_paths.rpt
report_checks -path_delay min -group_path_count 5 -digits 1 > $reports/hold_paths.rpt
report_check_types -violators -max_delay -min_delay > $reports/violators.rpt

proc path_line { path_end } {
  set path [$path_end path]
  set from [get_full_name [[$path start_path] pin]]
  set to [get_full_name [$path pin]]
  return "[sta::format_time [$path_end slack] 1] ps, $from -> $to"
}

# One line per failing endpoint, worst first
set failing [find_timing_paths -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
set file [open $reports/failing.txt w]
foreach path_end $failing {
  puts $file [path_line $path_end]
}
close $file

# Summary
set cells [llength [get_cells *]]
set macros [llength [get_cells -filter "ref_name =~ fake*" *]]
set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
if {$worst eq ""} {
  puts "$unit: $cells cells, no constrained setup path"
} else {
  set path [$worst path]
  puts "$unit: $cells cells, worst setup slack [sta::format_time [$worst slack] 1] ps,\
    worst path [get_full_name [[$path start_path] pin]] -> [get_full_name [$path pin]]"
}
puts "$unit: $macros RAM macros, [llength $failing] failing setup endpoints"
