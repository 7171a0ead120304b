# Coverage

`make coverage` runs the suite of `dv/tests.list` once, with every bench built
by Verilator with `--coverage-line --coverage-user` into its own model
(`obj_cov`). Each run writes `coverage.dat` into its folder, and
`scripts/coverage.py` merges them with `verilator_coverage` into
`build/coverage/merged.dat` and `merged.info`. The test results are the same
as those of `make test`.

CI runs `make test COVERAGE=1`, which runs the long runs of `plain.list` on a
build without coverage. Coverage makes a top run about 3.5 times as long (a
unit bench's 1.6 to 2.6 times), and none of these runs reaches a point that
the rest of the suite misses. `make coverage` still runs them with coverage. A run goes into the list
only if the merged data of the other runs hits every point that it hits.

The figures count the files of `rtl/` only. Lines are the `DA` records of the
merged `.info` file and branches its `BRDA` records, the if and else arms and
case items that Verilator counts. A file belongs to the unit whose name starts
its own (`ith_ingest_port.sv` to ingest); `ith_core.sv` and `ith_payload_top.sv`
are counted as top, and files of no unit (FIFOs, RAM wrappers, packages) as
shared. Cover points are the `ITH_COVER` properties of the RTL.

The check passes when the total of lines and the total of branches are each at
least 90% and every cover point is hit. Points that are left out are listed in
`exclusions.list`, one range of lines a row with its reason, and an exclusion
that matches no point fails the check. Uncovered points are written to
`build/coverage/missed.txt`. A check that is not met fails the target unless
rows labelled `coverage` in `dv/known_failures.list` match each miss (a total
below 90% or a cover point not hit) and each row matches a miss, in which case
it is reported as a known issue.
