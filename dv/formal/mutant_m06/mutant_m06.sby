[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
!MUTANT_TABLE=table.tsv python3 mutants.py apply M06 ith_ingest_stats.sv ith_ingest_stats_mutant.sv
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_ingest_pkg.sv ith_mutant_m06_bank.sv ith_ram_1r1w.sv ith_ingest_stats.sv ith_ingest_stats_mutant.sv ith_mutant_m06_formal.sv --top ith_mutant_m06_formal
prep -top ith_mutant_m06_formal

[files]
../../../scripts/mutants.py
../../../dv/mutants/table.tsv
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_ingest_pkg.sv
../../../rtl/ith_ingest_stats.sv
ith_mutant_m06_bank.sv
ith_ram_1r1w.sv
ith_mutant_m06_formal.sv
