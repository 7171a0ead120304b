# Clock and port constraints shared by every unit and the whole core

set clk_name core_clock
set clk_port_name clk_i
set clk_period 1739

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port delays are referred to a virtual clock that stands for the clock at a
# neighbouring unit's registers, so a path to or from a neighbour's flop sees
# that flop's clock delay as it does in the chip. Its latency is the insertion
# delay that a unit of about 25,000 cells showed at WC (270 to 350 ps). It is
# source latency because the flow propagates every clock after clock tree
# synthesis and a propagated clock drops its other latency. Until the tree is
# built our own clock carries the same latency.
set tree_latency 300
set io_clk_name core_clock_io
create_clock -name $io_clk_name -period $clk_period
set_clock_latency -source $tree_latency [get_clocks $io_clk_name]
set_clock_latency $tree_latency [get_clocks $clk_name]

# Port budgets in ps. The maximum delays leave 80 % of the period to the
# unit. The minimum delays meet at 200 ps after the edge, where an output may
# change at the earliest and an input is assumed to change at the earliest,
# so a path between two units keeps the hold slack of both checks. The latency
# above is a WC figure. At BC both trees reach their flops 187 to 236 ps after
# clk_i, and a flop clocked at 187 ps changes its output from about 200 ps.
set input_max [expr {0.2 * $clk_period}]
set input_min -100
set output_max [expr {0.2 * $clk_period}]
set output_min 100

# rst_ni comes from the parent's reset copy for this unit, a flop on the
# same tree, and is constrained as any other input
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock $io_clk_name $data_inputs
set_input_delay -min $input_min -clock $io_clk_name $data_inputs
set_output_delay -max $output_max -clock $io_clk_name [all_outputs]
set_output_delay -min $output_min -clock $io_clk_name [all_outputs]

# Reset recovery and removal
# The reset net stays one unbuffered net until placement, so its recovery and
# removal checks are meaningless before then and are cut here. The layout flow
# lifts the cut before clock tree synthesis (pnr_reset.tcl), and ITH_TIME_RESET=1
# leaves it out of any other run.
if {![info exists ::env(ITH_TIME_RESET)] || !$::env(ITH_TIME_RESET)} {
  set_false_path -to [all_registers -async_pins]
}
