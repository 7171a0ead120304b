[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
!MUTANT_TABLE=table.tsv python3 mutants.py apply M06 ith_ingest_stats.sv ith_ingest_stats_mutant.sv
!sed -e 's/^module ith_ingest_port\b/module ith_ingest_port_mutant/' -e 's/^\( *\)ith_ingest_stats #(/\1ith_ingest_stats_mutant #(/' ith_ingest_port.sv >ith_ingest_port_mutant.sv
!grep -q '^ *ith_ingest_stats_mutant #(' ith_ingest_port_mutant.sv
read_slang -DSYNTHESIS -DFORMAL -DITH_RAM_WORDS=ith_mutant_m06_formal.ram_word ith_pkg.sv ith_ingest_pkg.sv ith_formal_ram_key.sv ith_ram_1r1w.sv ith_fifo.sv ith_fifo_ram.sv ith_ingest_errq.sv ith_ingest_stats.sv ith_ingest_stats_mutant.sv ith_ingest_frame.sv ith_ingest_port.sv ith_ingest_port_mutant.sv ith_mutant_m06_formal.sv --top ith_mutant_m06_formal
prep -top ith_mutant_m06_formal

[files]
../../../scripts/mutants.py
../../../dv/mutants/table.tsv
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_ingest_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_fifo_ram.sv
../../../rtl/ith_ingest_errq.sv
../../../rtl/ith_ingest_stats.sv
../../../rtl/ith_ingest_frame.sv
../../../rtl/ith_ingest_port.sv
../ram_model/ith_formal_ram_key.sv
../ram_model/ith_ram_1r1w.sv
ith_mutant_m06_formal.sv
