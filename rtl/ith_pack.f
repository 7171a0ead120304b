ith_pkg.sv
ith_ram_1r1w.sv
ith_fifo.sv
ith_fifo_ram.sv
ith_pack_pkg.sv
ith_pack_setup.sv
ith_pack_lengths.sv
ith_pack_walk.sv
ith_pack_fetch.sv
ith_pack_table.sv
ith_pack_bits.sv
ith_pack_keep.sv
ith_pack_plan.sv
ith_pack_align.sv
ith_pack_ring.sv
ith_pack_read.sv
ith_pack_stream.sv
ith_pack.sv
