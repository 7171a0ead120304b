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

# Summary; a hierarchical netlist counts its leaf cells, not its instances
set cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*" *]]
set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
if {$worst eq ""} {
  puts "$unit: $cells cells, no constrained setup path"
} else {
  set path [$worst path]
  puts "$unit: $cells cells, worst setup slack [sta::format_time [$worst slack] 1] ps,\
    worst path [get_full_name [[$path start_path] pin]] -> [get_full_name [$path pin]]"
}
puts "$unit: $macros RAM macros, [llength $failing] failing setup endpoints"

# At a top, the synchronized reset is one unbuffered net until placement, and
# the pins that read it as data show its load. The same figures without it:
set sync [get_cells -quiet -hierarchical u_reset_sync*sync_q*]
if {[llength $sync] > 0} {
  set_false_path -from $sync
  set failing [find_timing_paths -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
  set file [open $reports/failing_no_reset.txt w]
  foreach path_end $failing {
    puts $file [path_line $path_end]
  }
  close $file
  set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
  puts "$unit: without the reset net, worst setup slack [path_line $worst],\
    [llength $failing] failing setup endpoints"
}
