# Mutants

`table.tsv` holds one-line RTL faults. These are deliberate test bugs, applied
to a copy of `rtl/` and never to the design itself. Each row names the unit, the
file and line, whether the line is control or data logic, the run that must kill
it (bench, seed and plusargs), the old and the new text, and a waiver reason
where a survivor was shown to be equivalent. The lines were drawn with `shuf` by
`scripts/mutants.py draw` (seeds 20261220 to 20261227), which also picked each
fault from its fixed operator list. Rows are only added by later draws; a row
leaves the table only when it no longer builds or its line is gone. M13 and M14
left it when ith_treeprep was rebuilt as a pipeline, and M32 and M33 were drawn
in its new files (seed 20261227) to keep 30 rows.

`make mutants` builds each row's copy on its own and runs exactly the row's
test, one run of one bench, so the row's time is mostly its build. The run
must pass on the RTL as it is, so a row whose run is listed in
`dv/known_failures.list` fails. The benches stop at their first failed check,
and a failing check, a failed assertion or the testbench's cycle watchdog kills
the mutant. A build error counts as a failure of the row, not as a kill. The
builds go through ccache, and one row of every bench is built before the
second row of any, so the later rows of a bench take most of their objects
from the cache. `python3 scripts/mutants.py run M29 M30` runs the named rows
alone, of any unit.

A row whose line moved is still found by its old text, compared without
regard to spacing. A text that occurs once in the file is followed wherever it
went. A text that occurs more than once, such as `if (!rst_ni) begin`, is
taken at the copy nearest the recorded line and within 200 lines of it, and a
tie between two copies counts as a gone line. The recorded line numbers are
updated by hand when a file has moved.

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
its own bench passes.

## Kill times

The times below are from `make mutants JOBS=4` with `VERILATOR_JOBS=2` at
`nice -n 10` and an empty cache, on the shared eight-core machine at a load of
22 to 40. The simulation column is the run alone, up to the first failure (or
to the end for a survivor), and the row column adds the copy and the build. The
whole step took 1,400 s (950 s user and 96 s system CPU), and the first row of
a bench took three to five times as long as the later ones.

Rows M18, M24 and M28 were run again after their lines changed with the
segment buffer layout, M24 and M28 in a local `.ci/run` and M18 alone
(`scripts/mutants.py run M18`), so their times are not those of the step above.

| row | unit | run | row (s) | simulation (s) | first failure |
| --- | --- | --- | --- | --- | --- |
| M01 | sched | `sched 1` | 90 | 1 | job sent to a lane without a free bank |
| M02 | sched | `sched 1` | 81 | 9 | too few dispatches to measure |
| M03 | sched | `sched 1` | 115 | 63 | waived, no kill expected |
| M04 | ingest | `ingest 1` | 171 | 27 | 20 errors |
| M05 | ingest | `ingest 1` | 68 | 4 | assertion close_queue_owed (ith_ingest_port.sv:420) |
| M06 | ingest | `ingest 1` | 59 | 15 | proved, no kill expected |
| M07 | mem | `mem 1` | 145 | 0 | ready or valid output high at cycle 2, in reset |
| M08 | mem | `mem 1` | 235 | 22 | drain not complete at cycle 20778 |
| M09 | mem | `mem 1` | 74 | 20 | waived, no kill expected |
| M10 | mqc | `mqc 1` | 36 | 4 | group 0 codeword 7: first byte 00, expected 9f |
| M11 | mqc | `mqc 1` | 50 | 9 | group 0 codeword 7: first byte ab, expected 9f |
| M12 | mqc | `mqc 1` | 28 | 13 | proved, no kill expected |
| M15 | rda | `rda 1` | 67 | 2 | segment 0 group 0 layer 0: cut 28, expected 14 |
| M16 | rda | `rda 1` | 52 | 3 | segment 0 group 0 layer 0: cut 29, expected 14 |
| M17 | csr | `csr 1` | 242 | 6 | assertion one_accepted_per_cycle (ith_csr_errlog.sv:152) |
| M18 | csr | `csr 1` | 18 | 1 | layout of case 1 differs from the expected one |
| M19 | specdwt | `specdwt 1` | 93 | 24 | watchdog in phase 0 (mix0), 0 of 2441 outputs |
| M20 | specdwt | `specdwt 1` | 153 | 13 | output beat 2 differs from the expected beat |
| M21 | bpc | `bpc 1` | 437 | 4 | assertion areas_fill_group (ith_bpc_classes.sv:136) |
| M22 | bpc | `bpc 1` | 425 | 3 | lane 5 group 2 (NB 3, Ls 1, Lxy 2) op 48 differs |
| M23 | bpc | `bpc 1` | 118 | 1 | assertion word_in_band (ith_bpc_walk.sv:642) |
| M24 | vdwt | `vdwt 1` | 450 | 187 | watchdog after 3000000 cycles in run 0 |
| M25 | vdwt | `vdwt 1` | 329 | 9 | ctx 0 segment 0 (W 8, NB 2, Lxy 3, 5/3): word at offset 0 differs |
| M26 | vdwt | `vdwt 1` | 92 | 1 | assertion a_words_match (ith_vdwt_v1.sv:254) |
| M28 | hdwt | `hdwt 1` | 316 | 1 | burst past the slot at 0x7fc000 (cycle 156) |
| M29 | pack | `pack 1 +test=archive` | 146 | 44 | watchdog at cycle 200001 in job 0 (pack state 2) |
| M30 | pack | `pack 1 +test=archive` | 150 | 37 | watchdog at cycle 200001 in job 0 (pack state 5) |
| M31 | hdwt | `dwt 1` | 130 | 16 | assertion count_bound (ith_vdwt.sv:432) |
| M32 | treeprep | `treeprep 1` | 99 | 3 | job 3 (NB 8, Ls 3, Lxy 3) node 200: dnb and gnb differ |
| M33 | treeprep | `treeprep 1` | 57 | 2 | assertion offset_on_band_bursts (ith_treeprep_issue.sv:158) |
| M34 | mqc | `lane 1` | 727 | 14 | assertion no_byte_at_flush_done (ith_bpc_close.sv:468) |
