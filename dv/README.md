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

Every four-stream run of the top bench prints an occupancy table of the main
units and one `milestones` line per segment (`unit/top/tb_top_occupancy.sv`). With
`+group_trace` in `SIM_ARGS` it also prints one `group` line per lane group at the
end of the run, with its context, segment, group number and lane, and the cycles
of its dispatch, of the first node treeprep sends for it, of the hand-over of its
bank, of the start of its coding and of its report. A group that waits in a lane's
second bank shows as a gap between the hand-over and the start.
