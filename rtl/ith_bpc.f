ith_pkg.sv
ith_fifo.sv
ith_ram_1p.sv
ith_ram_1r1w.sv
ith_mqc_pkg.sv
ith_mqc_table.sv
ith_mqc_interval.sv
ith_bpc_pkg.sv
ith_bpc_arb.sv
ith_bpc_walk.sv
ith_bpc_emit.sv
ith_bpc_dist.sv
ith_bpc_classes.sv
ith_bpc_report.sv
ith_bpc_store.sv
ith_bpc_banks.sv
ith_bpc_burst.sv
ith_bpc_close.sv
ith_bpc_rate.sv
ith_bpc_lane.sv
ith_bpc.sv
