ith_pkg.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_specdwt_pkg.sv
ith_lift_step.sv
ith_specdwt_step.sv
ith_specdwt_level.sv
ith_specdwt_store.sv
ith_specdwt.sv
