# Mutants

`table.tsv` holds one-line RTL faults. Each row names the unit, the file and
line, whether the line is control or data logic, the bench and seed that must
kill it, the old and the new text, and a waiver reason where a survivor was shown
to be equivalent. The lines were drawn with `shuf` by `scripts/mutants.py draw`
(seeds 20261220 to 20261226), which also picked each fault
from its fixed operator list. Rows are only added by later draws; a row leaves
the table only when it no longer builds or its line is gone.

A survivor needs a new test or a proof that it changes nothing. The waiver
column marks the rows accepted otherwise: `equivalent:` for a fault shown to
change nothing (two rows at most), and `known issue:` for a survivor that still
needs a test, which the README lists; `make mutants` fails on any other
survivor.

`units.list` names the units whose rows run in `make mutants`: a unit joins once
its own bench passes. Each row is applied to a copy of `rtl/` and run against its
bench; a failing bench or its cycle watchdog kills the mutant, and a build error
counts as a failure of the row, not as a kill.
