# Mutants

`table.tsv` holds one-line RTL faults. Each row names the unit, the file and
line, whether the line is control or data logic, the bench and seed that must
kill it, the old and the new text, and a waiver reason where a survivor was shown
to be equivalent. The lines were drawn with `shuf` by `scripts/mutants.py draw`
(seeds 20261220 to 20261227), which also picked each fault
from its fixed operator list. Rows are only added by later draws; a row leaves
the table only when it no longer builds or its line is gone. M13 and M14 left
it when ith_treeprep was rebuilt as a pipeline, and M32 and M33 were drawn in
its new files (seed 20261227) to keep 30 rows.

A survivor needs a new test or a proof that it changes nothing. The waiver
column marks the rows accepted otherwise: `proved equivalent:` for a fault whose
equivalence proof is part of `make formal`, `equivalent:` for a fault shown to
change nothing by other means (two rows at most), and `known issue:` for a
survivor that still needs a test, which the README lists; `make mutants` fails
on any other survivor.

A `proved equivalent:` cell names the proof folder, its engine and the word
`unbounded`, as in `proved equivalent: dv/formal/mutant_m12 (smtbmc bitwuzla,
unbounded)`. `make mutants` accepts it only if that folder holds one job in
`mode prove`, `scripts/formal.sh` runs every job under `dv/formal`, and the job
builds its faulty copy with `scripts/mutants.py apply` and the row's id. The
proof itself runs in `make formal`, not in `make mutants`. `mutants.py apply ID
SOURCE OUT` writes the row's file with the fault in place and the module renamed
with a `_mutant` suffix, so that a miter can read both versions.

`units.list` names the units whose rows run in `make mutants`: a unit joins once
its own bench passes. Each row is applied to a copy of `rtl/` and run against its
bench; a failing bench or its cycle watchdog kills the mutant, and a build error
counts as a failure of the row, not as a kill.
