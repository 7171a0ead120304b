[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_ingest_pkg.sv ith_ram_1r1w.sv ith_fifo.sv ith_fifo_ram.sv ith_ingest_errq.sv ith_ingest_stats.sv ith_ingest_frame.sv ith_ingest_port.sv ith_mutant_m06_port_formal.sv --top ith_mutant_m06_port_formal
prep -top ith_mutant_m06_port_formal

[files]
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_ingest_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_fifo_ram.sv
../../../rtl/ith_ingest_errq.sv
../../../rtl/ith_ingest_stats.sv
../../../rtl/ith_ingest_frame.sv
../../../rtl/ith_ingest_port.sv
../../../rtl/ith_ram_1r1w.sv
ith_mutant_m06_port_formal.sv
