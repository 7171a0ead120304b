ith_pkg.sv
ith_dwt_pkg.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_hdwt_pkg.sv
ith_hdwt_step.sv
ith_hdwt_lift.sv
ith_hdwt_drain.sv
ith_hdwt_strip.sv
ith_hdwt.sv
