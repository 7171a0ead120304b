# Hold across a unit boundary at BC against the port budgets of constraint.sdc
# Usage: sta -exit syn/port_hold.tcl

set syn_dir [file dirname [file normalize [info script]]]
set flow [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
read_liberty $flow/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib

# Earliest and latest flop clock of the BC tree
set launch_clock 190
set capture_clock 236

proc hold_slack {from to} {
  set path [lindex [find_timing_paths -path_delay min -from $from -to $to] 0]
  if {$path eq ""} {
    puts "port_hold: FAILED, no path"
    exit 1
  }
  return [expr {[sta::format_time [$path slack] 3]}]
}

# The flops have no reset pin for the reset cut to name
set ::env(ITH_TIME_RESET) 1

proc unit {module latency} {
  read_verilog $::syn_dir/port_hold.v
  link_design $module
  read_sdc $::syn_dir/constraint.sdc
  set_clock_latency $latency [get_clocks core_clock]
}

# Each unit alone
unit port_hold_out $launch_clock
set output_slack [hold_slack [get_pins u_flop/CLK] [get_ports data_o]]
unit port_hold_in $capture_clock
set input_slack [hold_slack [get_ports data_i] [get_pins u_flop/D]]

# Both joined, without the port budgets
read_verilog $syn_dir/port_hold.v
link_design port_hold_joined
create_clock -name core_clock -period 1739 [get_ports clk_i]
set_clock_latency $launch_clock [get_pins u_launch/CLK]
set_clock_latency $capture_clock [get_pins u_capture/CLK]
set joined_slack [hold_slack [get_pins u_launch/CLK] [get_pins u_capture/D]]

# A repair that brings each unit to zero slack must leave the joined path met
set sum [expr {$output_slack + $input_slack}]
puts [format "output %.1f ps, input %.1f ps, sum %.1f ps, joined %.1f ps" \
  $output_slack $input_slack $sum $joined_slack]
if {$joined_slack < $sum} {
  puts "port_hold: FAILED, the joined path has less hold slack than both units together"
  exit 1
}
puts "port_hold: passed"
