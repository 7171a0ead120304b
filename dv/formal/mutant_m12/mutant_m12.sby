[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
!MUTANT_TABLE=table.tsv python3 mutants.py apply M12 ith_mqc_cut.sv ith_mqc_cut_mutant.sv
read_slang -DSYNTHESIS -DFORMAL ith_pkg.sv ith_mqc_pkg.sv ith_fifo.sv ith_mqc_cut.sv ith_mqc_cut_mutant.sv ith_mutant_m12_formal.sv --top ith_mutant_m12_formal
prep -top ith_mutant_m12_formal

[files]
../../../scripts/mutants.py
../../../dv/mutants/table.tsv
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_mqc_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_mqc_cut.sv
ith_mutant_m12_formal.sv
