ith_pkg.sv
ith_dwt_pkg.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_hdwt_step.sv
ith_hdwt_lift.sv
ith_delay.sv
ith_vdwt_ll_queue.sv
ith_vdwt_v1.sv
ith_vdwt_v23.sv
ith_vdwt_write.sv
ith_vdwt_read.sv
ith_vdwt_share.sv
ith_vdwt.sv
