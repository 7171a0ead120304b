# Clock and port constraints shared by every unit and the whole core

set clk_name core_clock
set clk_port_name clk_i
set clk_period 1739

# Port budgets in ps. The minimum delays take a neighbour's outputs to change
# no earlier than 50 ps after the edge, and promise the same of ours.
set input_max [expr {0.2 * $clk_period}]
set input_min 50
set output_max [expr {0.2 * $clk_period}]
set output_min -50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock $clk_name $data_inputs
set_input_delay -min $input_min -clock $clk_name $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# Reset recovery and removal
# The reset net stays one unbuffered net until placement, so its recovery and
# removal checks are meaningless before then and are cut here. The layout flow
# lifts the cut before clock tree synthesis (pnr_reset.tcl), and ITH_TIME_RESET=1
# leaves it out of any other run.
if {![info exists ::env(ITH_TIME_RESET)] || !$::env(ITH_TIME_RESET)} {
  set_false_path -to [all_registers -async_pins]
}
