ith_pkg.sv
ith_fifo.sv
ith_sched_pkg.sv
ith_sched_mul.sv
ith_sched_share.sv
ith_sched_pick.sv
ith_sched_drain.sv
ith_sched_seg.sv
ith_sched_estimate.sv
ith_sched_dispatch.sv
ith_sched_room.sv
ith_sched.sv
