# Verification

Unit testbenches live in `unit/<name>/`. Each folder holds `tb.f` (its SystemVerilog
files, relative to the folder), `tb_<name>.sv` with the top module `tb_<name>`, and
optionally `gen.py`, which writes the stimulus and the expected values into the build
folder (`--out DIR --seed N`, Python 3 with NumPy only), and `verilator.args` with one
line of extra Verilator options. The unit's sources come from `rtl/ith_<name>.f`; a bench
that covers several units names their file lists in `unit/<name>/rtl.lists`, one per
line.

`scripts/run_unit.sh <name> <seed>` builds the bench into `build/unit/<name>/` and
runs it with `+dir=` pointing at that folder and `+seed=`. When `unit/<name>/` holds
`check_packets.py`, it runs next with `--dir` and `--seed` and appends its lines to the
run log. The top bench uses it to decode the packets it read from the ring with the
model's decoder. A run passes when it prints a line starting with `TEST PASSED` and no
`TEST FAILED`, error or failed assertion.
Every bench has a cycle watchdog and prints a short failing case (stimulus, expected,
seen) on its first mismatch. Expected values come from the reference model in
`model/` or from an independent implementation in `gen.py`, never from the RTL.

Test inputs that the project writes are kept in `tests/cases/`, files taken from
elsewhere in `tests/fixtures/`.

The top bench also has a random run, `+test=random`, whose settings all come from
the seed: one to four ports, each with its own geometry, mode, budget, input order,
progression, ROI, stream length and rate, with memory stalls, late ring reads,
pauses past the line timeout, early starts of segment, context resets, new sets
committed between segments, and lanes and share mode switched while it runs.
Some seeds also send one segment of a BIL port at two samples a clock, above the
port's rate, so that its input FIFO fills and the segment closes part-way by an
overrun. `unit/top/gen_random.py` draws them and takes every packet, error log
entry and counter from the model, and `SIM_ARGS=+test=random scripts/run_unit.sh
top N` runs seed N. The generator prints what it drew. A packet closed by an
overrun is checked by `check_packets.py` against the model's packet of the line
count in its OVERRUN entry, together with that segment's entries, and
OVERRUN_BEATS must hold exactly the beats sent past those lines. After every
context RESET the bench reads CTRL back to back until the drain is complete, and
then sends a STATUS read, a register write and the port's next beat in the same
cycle. The run prints each port's longest segment latency, from the last beat of
a segment to the interrupt that shows the RING_WRITE update covering its packet.
`+test=context_reset_mid_traffic` is a fixed run of the same kind, with a RESET of
port 1 halfway through a line while all four ports stream.
`+test=bil_overrun_last_segment` is another, in which a BIL port (W 32, NB 8)
sends the second and last of its segments at one beat a clock. That segment
closes part-way by an overrun, and its OVERRUN entry reaches the log well before
its packet reaches the ring, so the reader must keep reading until the packet of
every segment whose entry has a line count above zero has been read.

## Running the suite

`dv/tests.list` holds one run a line: the bench, the seed and any plusargs
(`top 1 +test=streams_sustained`). `scripts/run_tests.sh`, behind `make test`,
builds each bench once as a job of its own and gives the runs to the free jobs,
longest first by the seconds each took the last time in the same build folder
(`build/durations`). A clean clone has no times, so the list is kept in that
order too. The model's tests take one job until they end. A run that fails and
is listed in `known_failures.list` with its figure is reported as a known issue.

The fault tests of the four-stream bench compare every segment of the three
other streams with the same segment of a fault-free run of the same streams.
`streams_fault_free` is that run on its own, and it writes its latencies and
settings to `reference.txt` in its run folder. A line with
`+reference=top.1.streams_fault_free` waits for that run and is given the path
of its figures, and it fails without running if that run failed. The argument
is left out of the run's label. The bench fails the comparison when any setting
the fault-free run depends on differs from its own. Without `+reference` a
fault test runs both itself, the fault-free run first. The unread ring test
does so in the suite, because its small ring on port 1 gives it a fault-free
run of its own.

With `COVERAGE=1` the runs of `coverage/plain.list` run on a second build of
their bench without coverage (`obj` beside `obj_cov`).
