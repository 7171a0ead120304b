ith_pkg.sv
ith_ram_1r1w.sv
ith_rda.sv
