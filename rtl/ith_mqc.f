ith_pkg.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_mqc_pkg.sv
ith_mqc_table.sv
ith_mqc_interval.sv
ith_mqc_byte.sv
ith_mqc_digits.sv
ith_mqc_cut.sv
ith_mqc_walk.sv
ith_mqc.sv
