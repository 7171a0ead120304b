ith_pkg.sv
ith_csr_pkg.sv
ith_reset_sync.sv
ith_ram_1r1w.sv
ith_csr_axil.sv
ith_csr_layout.sv
ith_csr_ctx.sv
ith_csr_errlog.sv
ith_csr_queue.sv
ith_csr_stats.sv
ith_csr.sv
