ith_pkg.sv
ith_fifo.sv
ith_sched_mul.sv
ith_sched_share.sv
ith_sched_pick.sv
ith_sched.sv
