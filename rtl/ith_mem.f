ith_pkg.sv
ith_fifo.sv
ith_mem_window.sv
ith_mem_front.sv
ith_mem_arb.sv
ith_mem_addr.sv
ith_mem_rd.sv
ith_mem_wr.sv
ith_mem.sv
