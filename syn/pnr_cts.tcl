# Hooks before clock tree synthesis
set hook_dir [file dirname [info script]]
source $hook_dir/pnr_reset.tcl
source $hook_dir/pnr_repair.tcl
