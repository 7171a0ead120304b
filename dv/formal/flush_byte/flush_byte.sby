[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_ram_1r1w.sv ith_fifo.sv ith_mqc_pkg.sv ith_mqc_table.sv ith_mqc_interval.sv ith_mqc_byte.sv ith_mqc_digits.sv ith_mqc_cut.sv ith_mqc_walk.sv ith_mqc.sv ith_flush_byte_formal.sv --top ith_flush_byte_formal
prep -top ith_flush_byte_formal
memory_map -rom-only

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_ram_1r1w.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_mqc_pkg.sv
../../../rtl/ith_mqc_table.sv
../../../rtl/ith_mqc_interval.sv
../../../rtl/ith_mqc_byte.sv
../../../rtl/ith_mqc_digits.sv
../../../rtl/ith_mqc_cut.sv
../../../rtl/ith_mqc_walk.sv
../../../rtl/ith_mqc.sv
ith_flush_byte_formal.sv
