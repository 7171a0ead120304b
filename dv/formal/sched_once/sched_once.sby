[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_fifo.sv ith_sched.sv ith_sched_once_formal.sv --top ith_sched_once_formal
prep -top ith_sched_once_formal

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_sched.sv
ith_sched_once_formal.sv
