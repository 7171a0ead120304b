[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
!MUTANT_TABLE=table.tsv python3 mutants.py apply M14 ith_treeprep.sv ith_treeprep_mutant.sv
read_slang -DSYNTHESIS -DFORMAL -DITH_RAM_WORDS=ith_mutant_m14_formal.ram_word ith_pkg.sv ith_formal_ram_key.sv ith_ram_1r1w.sv ith_fifo.sv ith_fifo_ram.sv ith_treeprep.sv ith_treeprep_mutant.sv ith_mutant_m14_formal.sv --top ith_mutant_m14_formal
prep -top ith_mutant_m14_formal
setundef -zero

[files]
../../../scripts/mutants.py
../../../dv/mutants/table.tsv
../../../rtl/ith_assert.svh
../../../rtl/ith_pkg.sv
../../../rtl/ith_fifo.sv
../../../rtl/ith_fifo_ram.sv
../../../rtl/ith_treeprep.sv
../ram_model/ith_formal_ram_key.sv
../ram_model/ith_ram_1r1w.sv
ith_mutant_m14_formal.sv
