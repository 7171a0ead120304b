[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_fifo.sv ith_mem_window.sv ith_mem_front.sv ith_mem_arb.sv ith_mem_addr.sv ith_mem_rd.sv ith_mem_wr.sv ith_mem.sv ith_mem_window_formal.sv --top ith_mem_window_formal -G Io=1
prep -top ith_mem_window_formal
memory_map -rom-only

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_mem_window.sv
../../../rtl/ith_mem_front.sv
../../../rtl/ith_mem_arb.sv
../../../rtl/ith_mem_addr.sv
../../../rtl/ith_mem_rd.sv
../../../rtl/ith_mem_wr.sv
../../../rtl/ith_mem.sv
../mem_window/ith_mem_window_formal.sv
