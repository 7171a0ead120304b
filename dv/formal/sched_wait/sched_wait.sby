[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL ith_sched_pick.sv ith_sched_wait_formal.sv --top ith_sched_wait_formal
prep -top ith_sched_wait_formal

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_sched_pick.sv
ith_sched_wait_formal.sv
