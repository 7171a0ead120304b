# Setup timing at the slow corner after the drivers are sized for slew and
# load, still without placement or wires

set unit $::env(ITH_UNIT)
set reports $::env(ITH_REPORTS)

foreach lib $::env(ITH_LIBS) {
  read_liberty $lib
}
read_db $::env(ITH_ODB)
read_sdc $::env(ITH_SDC)

# Only sizing is expected here, since without placement there is no wire to
# buffer. Gates that drive many macro pins are the usual customers.
repair_design

report_checks -path_delay max -group_path_count 20 -fields {fanout cap slew} \
  -digits 1 > $reports/sized_setup_paths.rpt

proc path_line { path_end } {
  set path [$path_end path]
  set from [get_full_name [[$path start_path] pin]]
  set to [get_full_name [$path pin]]
  return "[sta::format_time [$path_end slack] 1] ps, $from -> $to"
}

set failing [find_timing_paths -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
set file [open $reports/sized_failing.txt w]
foreach path_end $failing {
  puts $file [path_line $path_end]
}
close $file

set worst [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
if {$worst ne ""} {
  puts "$unit: sized, worst setup slack [path_line $worst],\
    [llength $failing] failing setup endpoints"
}
