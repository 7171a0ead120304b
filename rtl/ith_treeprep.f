ith_pkg.sv
ith_fifo.sv
ith_ram_1r1w.sv
ith_fifo_ram.sv
ith_treeprep_pkg.sv
ith_treeprep_issue.sv
ith_treeprep_map.sv
ith_treeprep.sv
