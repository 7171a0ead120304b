[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_fifo.sv ith_ram_1r1w.sv ith_fifo_ram.sv ith_pack_pkg.sv ith_pack_setup.sv ith_pack_lengths.sv ith_pack_walk.sv ith_pack_fetch.sv ith_pack_table.sv ith_pack_bits.sv ith_pack_keep.sv ith_pack_plan.sv ith_pack_align.sv ith_pack_ring.sv ith_pack_read.sv ith_pack_stream.sv ith_pack.sv ith_ring_forward_formal.sv --top ith_ring_forward_formal
hierarchy -top ith_ring_forward_formal
cutpoint w:u_dut.setup_done w:u_dut.table_done w:u_dut.table_bits w:u_dut.fixed_bits w:u_dut.portion_bytes w:u_dut.beat_valid w:u_dut.align_idle
prep -top ith_ring_forward_formal

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_ram_1r1w.sv
../../../rtl/ith_fifo_ram.sv
../../../rtl/ith_pack_pkg.sv
../../../rtl/ith_pack_setup.sv
../../../rtl/ith_pack_lengths.sv
../../../rtl/ith_pack_walk.sv
../../../rtl/ith_pack_fetch.sv
../../../rtl/ith_pack_table.sv
../../../rtl/ith_pack_bits.sv
../../../rtl/ith_pack_keep.sv
../../../rtl/ith_pack_plan.sv
../../../rtl/ith_pack_align.sv
../../../rtl/ith_pack_ring.sv
../../../rtl/ith_pack_read.sv
../../../rtl/ith_pack_stream.sv
../../../rtl/ith_pack.sv
ith_ring_forward_formal.sv
