ith_pkg.sv
ith_fifo.sv
ith_sched.sv
