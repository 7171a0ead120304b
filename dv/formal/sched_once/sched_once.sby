[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_fifo.sv ith_sched_pkg.sv ith_sched_mul.sv ith_sched_share.sv ith_sched_pick.sv ith_sched_drain.sv ith_sched_seg.sv ith_sched_estimate.sv ith_sched_dispatch.sv ith_sched_room.sv ith_sched.sv ith_sched_once_formal.sv --top ith_sched_once_formal
hierarchy -top ith_sched_once_formal
cutpoint w:u_dut.estimate w:u_dut.trial w:u_dut.code_ready w:u_dut.cap_next w:u_dut.error_valid w:u_dut.error_ctx w:u_dut.error w:u_dut.u_dispatch.bucket_ok w:u_dut.u_dispatch.weight_sum w:u_dut.u_dispatch.active_count w:u_dut.u_dispatch.u_pick.deficit_q w:u_dut.u_dispatch.lane_work_q
prep -top ith_sched_once_formal
memory_map -rom-only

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
