`verilator_config
// The package holds parameters for every unit; each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*/ith_pkg.sv"
// ith_bpc takes only the interval stage of the coder from this package.
lint_off -rule UNUSEDPARAM -file "*/ith_mqc_pkg.sv"
// Assertions read the reset through disable iff, which Verilator sees as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
