ith_pkg.sv
ith_ram_1r1w.sv
ith_rda_pkg.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_rda_hull.sv
ith_rda_fin.sv
ith_rda_hist.sv
ith_rda_write.sv
ith_rda_fetch.sv
ith_rda_walk.sv
ith_rda.sv
