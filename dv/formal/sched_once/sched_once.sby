[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_fifo.sv ith_sched_pkg.sv ith_sched_mul.sv ith_sched_share.sv ith_sched_pick.sv ith_sched_drain.sv ith_sched_seg.sv ith_sched_estimate.sv ith_sched_dispatch.sv ith_sched_room.sv ith_sched.sv ith_sched_once_formal.sv --top ith_sched_once_formal
prep -top ith_sched_once_formal

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_sched_pkg.sv
../../../rtl/ith_sched_mul.sv
../../../rtl/ith_sched_share.sv
../../../rtl/ith_sched_pick.sv
../../../rtl/ith_sched_drain.sv
../../../rtl/ith_sched_seg.sv
../../../rtl/ith_sched_estimate.sv
../../../rtl/ith_sched_dispatch.sv
../../../rtl/ith_sched_room.sv
../../../rtl/ith_sched.sv
ith_sched_once_formal.sv
