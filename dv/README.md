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
top N` runs seed N. The generator prints what it drew. The random weights do not follow the weight
rule, so a context in strict share can still be transforming one segment when
the next two arrive. The bench therefore accepts a segment dropped whole when,
at its first beat, two earlier segments of its context had not finished their
transform or four had no packet yet, which it reads from the milestones of the
segments. `check_packets.py` then expects the model's packets less those
segments. A packet closed by an
overrun is checked by `check_packets.py` against the model's packet of the line
count in its OVERRUN entry, together with that segment's entries, and
OVERRUN_BEATS must hold the beats sent past those lines, less at most one line
begun in each such segment. After every
context RESET the bench reads CTRL back to back until the drain is complete, and
then sends a STATUS read, a register write and the port's next beat in the same
cycle. The run prints each port's longest segment latency, from the last beat of
a segment to the interrupt that shows the RING_WRITE update covering its packet.
`+test=context_reset_mid_traffic` is a fixed run of the same kind, with a RESET of
port 1 halfway through a line while all four ports stream.
`+test=bil_overrun_last_segment` is another, in which a BIL port (W 32, NB 8)
sends the second and last of its segments at one beat a clock, with memory
leaving half of its W, R and B cycles empty. That segment closes part-way by an
overrun, and its OVERRUN entry reaches the log well before
its packet reaches the ring, so the reader must keep reading until the packet of
every segment whose entry has a line count above zero has been read.

Every top run gives the memory model both slots of each store of the contexts
it enables, placed as `model/ith_model/layout.py` places them, and the ring. A
burst must lie wholly in a slot of the store its ID reaches (the ID table of
Memory master in `doc/interface.rst`), so IDs 0 to 6 and 8 are held to their
slots and ID 7 to the ring. The memory model prints the first ten misses, each
with the slot nearest below it, and the run fails with their count. The AXI
monitor counts the bursts each context has in flight in its work region and
ring.

Every four-stream run of the top bench prints an occupancy table of the main
units and one `milestones` line per segment (`unit/top/tb_top_occupancy.sv`). With
`+group_trace` in `SIM_ARGS` it also prints one `group` line per lane group at the
end of the run, with its context, segment, group number and lane, and the cycles
of its dispatch, of the first node treeprep sends for it, of the hand-over of its
bank, of the start of its coding and of its report. A group that waits in a lane's
second bank shows as a gap between the hand-over and the start.

A segment dropped whole has an OVERRUN entry with DATA1[31] set and a line count
of 0, and no packet. A segment whose input FIFO overflowed inside its first line,
after its first beat was taken, has an entry with a line count of 0 and the bit
clear, and its header-only packet with the partial and overrun flags. The reader
takes a segment as accounted for once it has read its packet or an entry with
the bit, so it waits for the packet of every entry without it. The bench fails a
segment whose entry has the bit and whose packet was read, and one whose entry
lacks the bit and whose packet never came. A segment that the model itself
closes by an overrun must have its packet, which is compared byte for byte, and
its entries must be the model's.

`+test=bil_overrun_first_line` is the directed case. Right after enable, a BIL
port (W 512, NB 128, so 32,768 beats a line) sends a segment of two lines at one
beat a clock from its first beat. The FIFO starts empty and the segment has a
free slot, so its first beat is taken, and the FIFO (2,108 beats) then overflows
inside line 0 unless the staging store drains more than 0.93 beats a clock. The
segment must close with H = 0 and write the 32-byte header-only packet (flags
0x03). The log must hold exactly one OVERRUN entry with DATA1 0, SEGMENTS
and PACKETS must be 1, DROPOUTS and SHORT_LINES 0, and LAST_BYTES 32. Line 1 must
not open a segment, because beats are dropped until the next start of segment,
so OVERRUN_BEATS must leave between 2,108 and 32,767 of the 65,536 beats taken.
On this version it passes with 9,724 beats taken before the first drop, and the
packet is written while the rest of the segment is still being dropped. Shorter
lines do not make the case. With W 256 and NB 64 (8,192 beats a line) the same
9,724 beats are taken, because the bench's memory lets the staging store drain
about 0.78 beats a clock, and the segment closes at H = 1.

CODED_AREA_FULL. A random run expects, for each segment whose groups stop at
their coded-store area in the model, exactly one CODED_AREA_FULL entry whose DATA1
is the number of stopped groups, and no entry for any other segment. The log is
compared as a set of entries, so that entry and a BUDGET_STUB entry of the same
segment pass in either order, as the specification allows. `check_packets.py`
applies the same rule to the segments closed by an overrun. No cube the random
runs draw fills an area, and the area size follows from the geometry alone, so
no register can shrink it. `model/tests/test_store.py` shrinks the areas in the
model instead, and runs the generator's entry list and the entry check of
`check_packets.py` on a segment with several stopped groups (one entry passes,
none, two or a wrong count fail) and on a segment with a budget below its
headers, which raises both entries and must pass in both orders. At the top
these checks have only ever seen segments without entries.

`+test=open_race_reset` and `+test=open_race_disable` sweep a context RESET,
or a disable (CTRL[0] written with 0), across a start of segment on port 0
(W 8, NB 1, 5/3 lossless) while port 1 (W 8, NB 4) streams six segments. Port 0
sends a whole segment, then the first beat of the next segment on its own, and
the request lands between 6 clocks before and 6 clocks after the clock in which
the context leaves the running state, one offset per segment. The bench first
measures the clocks from the register write to that exit, with no segment
being received. A beat taken while the context runs must open a segment, which
the drain closes as the header-only packet with the partial and reset flags,
and one taken after the exit must not. At one clock either way of the exit both
are accepted. Every packet of port 0 must equal the model's packet of its
segment apart from the segment number, which must follow the opens that
SEGMENTS shows, and after a disable the numbers start again from 0. A RESET
must log exactly one RESET_DRAIN entry with the new epoch, naming the segment
that opened or else the last one opened, and a disable logs nothing.
OVERRUN_BEATS, DROPOUTS and SHORT_LINES stay 0, and every packet and counter of
port 1 is the model's. RING_WRITE is kept across a disable, so after each disable
the bench reads it and writes RING_READ to match.

`+test=reset_at_segment_start` sweeps a context RESET of port 0 across a start
of segment as `open_race_reset` does, but counts the offset at the ports: from
the clock the CTRL write is taken (address and data) to the clock the
start-of-segment beat is taken, -6 to +6, one RESET per offset. After each
RESET the bench reads CTRL back to back, and in the first clock after it reads
the drain complete it sends a STATUS read, an IRQ_ENABLE write and the first
beat of the next whole segment together. The read and the write must wait as
long as a read and a write sent together with no drain, which is 0 cycles on
this version, and the beat must be taken at once. A beat taken at or
before the write must open a segment, whose header-only packet with the reset
flag then follows, and the outcomes along the offsets may switch once, from
open to none, and must switch within the range. On this version a beat taken
up to 3 clocks after the write opens a segment and one taken 4 or more clocks
after does not. Every RESET logs one
RESET_DRAIN entry naming the segment opened or else the last one, SEGMENTS and
PACKETS must match with no gap in the numbers, and port 1's packets and
counters are the model's.

The drain tests check that a drain never waits on ring room. Port 0 (W 8,
NB 1, 5/3 lossless, a budget of 2,048 bytes) writes segment 0 into its empty
ring, and software never reads that ring. Segment 1 is then coded and waits for
room for its budget, and a RESET comes halfway through segment 2. The drain
must complete within the latency of segment 0, from its last beat to RING_WRITE
seen moving, plus 1,000 clocks, because it has no more than one segment's work
left. Each of packet 1 and the header-only packet of segment 2 must then be in
the ring whole or have its one PACKET_DROPPED entry (code 11, DATA1 the padded
length), never both, and a dropped packet counts in no counter.
`drain_ring_unread` uses a ring of 1,024 bytes. `drain_ring_header_room` sizes
the ring to 32 + the padded lengths of packets 0 and 1 + 32, so both are written,
and `drain_ring_short` to 32 + those lengths, so the header-only packet is
dropped with DATA1 32. RING_SIZE counts in 256 bytes, so `gen.py` takes the
first cube seed from the run's seed that gives a legal size. Port 1 streams
meanwhile and must match the model.

In the random runs a segment may have a PACKET_DROPPED entry in place of its
packet only when the entry was logged while its context drained, between the
RESET write and the end of that drain as the bench saw them, and DATA1 must be
the padded length of the model's packet. With `+unread_in_drain` in
`SIM_ARGS` the ring reader of a context reads nothing while the bench polls
that context's CTRL, as software that waits for the drain without reading the
ring would.

The sustained runs (`streams_sustained`, its lending twin and
`streams_sustained_lossless`) send twelve segments a stream at their share of
the load. Each port's packets must leave at most 5% slower than its input sends
segments, counted from segment 3 on, and the mean latency of its last four
segments may exceed that of segments 3 to 6 by at most 5%. A fall in latency
passes, because only a backlog makes it grow.

`streams_97_2bpppb_rate_cap` runs the target mix in strict share at BIN_CAP
0x020 with weights 4:8:32:32, which do not follow the weight rule of
`doc/interface.rst` (12:17:63:64 for these streams). Port 0 (NB 1) may then
fall behind its input, and the specification only says what such a port may
do. It may drop segments whole for want of a slot, each with one OVERRUN entry
with DATA1[31] set and no packet, but never segment 0 or 1, because both
segment slots are free at enable. It may not close a segment by an overrun.
Every packet it writes must equal the model's packet of its number, and
OVERRUN_BEATS must be the beats of its dropped segments. The other ports must
drop nothing.
`streams_97_2bpppb_rate_cap_rule` is the same run at the rule's weights and
measures target 1: no beat may be dropped on any port.

Two runs check that a segment slot is free in time at legal rates. Memory
answers every burst in 100 to 115 clocks, every stream is coded with 9/7 at
2.0 bpppb and BIN_CAP 0x01F, and no port may drop a segment or a beat. Every
segment must have its packet, equal to the model's, with no OVERRUN entry and
OVERRUN_BEATS 0. `streams_w16_nb2_full_rate` sends five segments of W 16, NB 2
(Ls 1, Lxy 3) on port 0 alone at one sample a clock, a segment every 2,048
clocks. `streams_w8_beside_w64` runs strict share with the weights of the
weight rule: port 0 sends two segments of W 64, NB 8 (Ls 2, Lxy 3) at 0.875
samples a clock with weight 64, and port 1 eighteen of W 8, NB 1 (Ls 0, Lxy 3)
at 0.125 with weight 13. Each beat is offered at the port's exact average rate.
The W 8 packets fill only about 93% of their 128-byte budget at this cap, so
the generator's fill gate of the rate-cap runs is off for this run.

The control runs of the top bench (`unit/top/tb_top_control.svh`, stimulus and
packets from `unit/top/gen_control.py`) each drive port 0 through one register
or framing rule, and every failing check prints a line with `ERROR` and the
stimulus, the expected and the seen value.

* `resume_in_halt_drain` (W 16, NB 4, 5/3 lossless) answers the first ID 3 read
  with SLVERR, polls STATUS until it reads halted and writes CTRL = 0x5 at once.
  The context must read running no later than 1,000 clocks after the packet of
  the segment received before the error reaches the ring, and the next segment
  must give the model's packet. That first packet's bytes are not compared,
  because they were coded from the refused read.
* `bil_rate_w16_nb4`, `bil_rate_w24_nb8` and `bil_rate_w128_nb8` send two BIL
  segments (9/7 at 0.5 bpppb, BIN_CAP 0x008) at exactly the BIL rate of the
  specification, one sample a clock and W / (W + 8), with memory at its fixed
  115 clocks. No beat may be dropped and both packets must be the model's.
* `line_timeout_open_segment` opens a segment with LINE_TIMEOUT 0, sends two
  lines, and writes LINE_TIMEOUT with 50 after 100 clocks without a beat. After
  `rst_ni` it sends part of a line at the reset value and writes 100 after 300
  clocks. Each segment must close as a dropout (DROPOUTS, one DROPOUT entry and
  the model's packet) within the new LINE_TIMEOUT plus 64 clocks of the write.
* `reset_drain_after_whole_drops` (W 8, NB 1) sends six one-beat segments back
  to back, then a line with start of segment and one more, and then RESETs the
  context. SEGMENTS must be 7 and the one RESET_DRAIN entry must name segment 6.
* `status_commit_pending` (W 8, NB 2) rewrites BUDGET and writes COMMIT once
  after a segment and once with a segment open. STATUS read after the COMMIT's
  B response must have bit 8 set, still set at the end of the open segment, and
  clear once the next segment's first beat is taken.
* `work_needed_nb` enables context 0 with each of 28 geometries in turn (BIP
  and BIL, W 8 and 24, NB 1, 2, 3, 4, 5, 8 and 12) and a WORK_SIZE of exactly
  the WORK_NEEDED of the layout in `model/ith_model/layout.py`. Each must read
  running and return that WORK_NEEDED, and the run prints a line per geometry.
  The NB 1 to 4 geometries are the ones whose segment buffer rows keep fewer
  than eight bands.
* `bip_read_depth` sends four BIP segments of W 16, NB 2 (Ls 1, Lxy 3, 9/7 at
  2.0 bpppb, BIN_CAP 0x01F) at one sample a clock with memory at 115 clocks.
  The most read bursts of the context in flight at the memory port must be
  above 12 and at most 24, because a BIP context has no staging and its units
  share the whole quota. The block's 32 is checked as well. The run gets a
  WORK_SIZE of 1 MiB and no slot windows, and does not compare WORK_NEEDED, so
  it measures the quota whatever the layout. Every packet is compared with the
  model's packet of the segment it names, and a segment dropped whole is
  counted from OVERRUN_BEATS and reported, not failed.

The archive run `layout_back_to_back` queues three jobs of different layouts
on queue 0 (64 entries), BIL W 16 NB 6, BIP W 8 NB 2 in quality order and BIL
W 8 NB 4, four times over, and submits all twelve at once. The memory model
draws each burst's latency from 2 to 30 clocks (`set_latency`), so every job
starts soon after its predecessor's record and its first bursts meet the new
layout at once. Every job must end DONE with the model's records and buffers,
and the error log must stay empty.

The error-response runs (`axi_error_*`, `unit/top/tb_top_errors.svh`) send one
64-line segment (W 16, NB 4, Ls 1, Lxy 1, 5/3 lossless, a beat every 4 clocks),
and the memory model answers the first bursts of one ID with SLVERR
(`add_burst_error`): one to four coefficient-store reads (ID 3), or the first
vdwt read (1), vdwt write (2), lane write (4), RD-table write (5), hdwt write
(0) or, for a BIL context, staging write (8). Exactly one packet must come, for
segment 0, with the error flag. An error on an hdwt or staging write comes while
the segment is being received, so its packet must be the 32-byte header-only
packet with flags 0x21. After a coefficient-store, lane or RD-table error the
segment was received whole, and its packet must have 64 lines, no partial flag
and a length that agrees with its table and the budget. A vdwt error may give
either. The rest of a flagged packet is not compared. The log must hold exactly
one AXI_RESPONSE entry (SLVERR, with DATA1[4] for a write), the context must be
halted, and SEGMENTS, PACKETS, ERRORS and LAST_BYTES must agree. A run whose
memory did not give the planned error responses fails.

A write that the memory model answers with an error writes nothing. With
`set_stale` on, memory that was never written reads as data of its own, fixed
per address, as a real memory would hold from earlier use. The words are a hash
of the word index and a salt taken from the model's random state when the
option is set, so they change with the seed and stay fixed within a run. The runs
`axi_error_rd_write_decerr`, `axi_error_rd_write_slverr_unwritten` and the
reduced top's `reduced_axi_error_rd_write` use it: the first RD-table write
(ID 5) is answered DECERR or SLVERR at 2 to 115 clocks of latency, so rda reads
back a table it never wrote. After the flagged packet the context is reset and
a second segment must equal the model's packet.

The fill runs `fill_mixture_*` code one segment of a three-endmember mixture
with smooth sine spectra (`mixture_cube` in `unit/top/gen.py`), with noise, a
stuck column and three saturated pixels, at the BIN_CAP of the specification's
table for their budget. Every segment whose code at the largest cap is above
its budget must fill at least 97% of it.

The fill runs (`fill_w16_nb32_0p5bpppb`, `_1bpppb` and `_2bpppb`) code one
segment of W 16, NB 32, Ls 3, Lxy 3, 9/7 from a mixture of three smooth spectra
with noise of 64, at the table's cap for each budget, and
`fill_w16_nb11_0p5bpppb` one of NB 11 at 0.5 bpppb whose cut segment a fill of
bin `b* - 1` alone leaves at 96.4%. Every packet must equal
the model's, and every segment in which the model's allocation cut at least one
group must fill at least 97% of its budget on the RTL's packet. A stimulus with
no such segment fails. `model/tests/test_fill.py` checks the same fill on the
model over four cubes and six shapes.

The `strip_*` runs send one stream of 65 to 127 lines, so that its second
segment is partial and closes by the line timeout. Two of them,
`strip_nb9_w8_lxy2_bip` and `strip_nb10_w40_lxy3_bip`, send a single segment of
three and five lines. The runs cover the rows of the segment buffer that hold
padding bands (NB 3 in rows of 4 bands, NB 5 to 7 in rows of 8) and a second
band block of one or two bands (NB 9 and 10). Each NB runs at W 8, 24 and 40
in both BIP and BIL order, with Lxy 1 to 3, 5/3 lossless or 9/7 at 2.0 bpppb.
A BIL port is offered a little less than the staging rate of `W / (W + 8)`
samples a clock. Every packet must equal the model's, and a lossless one must
decode exactly. The four `strip_rate_*` runs send three whole segments and a
partial one, 9/7 at 2.0 bpppb and BIN_CAP 0x020, at one sample a clock in BIP
order and just under the staging rate in BIL order, so that segments 2 and 3
must find a slot freed in time and no beat may be dropped.

`unit/top_reduced` builds the same bench with the sizes of the reduced top
(`gate/README.md`) in its `verilator.args`, and its `gen.py` takes the top
bench's generator. `reduced_w8_nb16_h1` sends one line of W 8 and NB 16 with
start of segment, and its packet must be the model's with no assertion fired.
The `reduced_bil_*` runs send eight BIL lines (NB 12 to 15, W 8 or 16) at a
sixteenth of a sample a clock with a line timeout of 400, so no beat may be
dropped, and the timeout closes the segment, whose packet must be the model's.
The reduced top has another CONFIG value, so these runs do not check the
identity registers.

## Running the suite

`dv/tests.list` holds one run a line: the bench, the seed and any plusargs
(`top 1 +test=streams_sustained`). `scripts/run_tests.sh`, behind `make test`,
builds each bench once as a job of its own and gives the runs to the free jobs,
longest first by the seconds each took the last time in the same build folder
(`build/durations`). A clean clone has no times, so the list is kept in that
order too. The model's tests take one job until they end. A run that fails and
is listed in `known_failures.list` is reported as a known issue only when every
failure line of its log matches the pattern of one of its rows and every row
matches a line. Any other failure of the run fails the step, as does a run
whose simulation did not end. The list's header gives the format.

The fault tests of the four-stream bench measure use case 3 on the three
other streams against a fault-free run of the same streams. A segment's
latency runs from the clock its last beat is taken to the clock the interrupt
dispatcher sees `irq_o` for the RING_WRITE update that covers its packet, and
every segment of a stream counts. For each other stream the bench prints the
ratio of each segment's latency to the same segment's in the fault-free run,
and its worst and mean segment latency with and without the fault. It fails
when any segment, the worst or the mean rises by more than 10%. Every packet
of those streams must equal the model's, which is the same in both runs.
`streams_fault_free` is that run on its own, and it writes its latencies and
settings to `reference.txt` in its run folder. A line with
`+reference=top.1.streams_fault_free` waits for that run and is given the path
of its figures, and it fails without running if that run failed. The argument
is left out of the run's label. The bench fails the comparison when any setting
the fault-free run depends on differs from its own. Without `+reference` a
fault test runs both itself, the fault-free run first. The unread ring test
does so in the suite, because its small ring on port 1 gives it a fault-free
run of its own.

The isolation runs apply the same check to four equal streams of W 16, NB 2
(Ls 1, Lxy 2, 9/7 at 2.0 bpppb, BIN_CAP 0x01F, weight 1) in strict share, two
segments each at an eighth of a sample a clock, with memory at a fixed 100
clocks. `streams_isolation_free` is their fault-free run. In
`streams_isolation_three_line_segments` port 2 starts a segment every three
lines, and in `streams_isolation_reset` port 1 is RESET after beat 500 of its
segment 0, about 8,000 clocks after its first beat.
`streams_isolation_three_line_ctx1` cuts port 1's input into three-line
segments in the same way.

With `COVERAGE=1` the runs of `coverage/plain.list` run on a second build of
their bench without coverage (`obj` beside `obj_cov`).
