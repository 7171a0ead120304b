# Synthesis on ASAP7

Every unit, and the whole payload top, is synthesized by the synth step of the OpenROAD
flow scripts (ORFS) on the asap7 platform. The synthesized netlist is then timed
by OpenSTA at the slow corner. All runs share `config.mk` and `constraint.sdc`,
and the unit is picked by `DESIGN_NAME`. Its file list is `rtl/<DESIGN_NAME>.f`
unless `ITH_LIST` names another.

```
make synth                    # every unit's file list in rtl/
make synth-ith_mem            # one unit
make synth-top                # ith_payload_top and ith_archive_top whole, hierarchical
```

Each unit gets a summary line, for example

```
ith_mem: 76850 cells, worst setup slack 518.1 ps, worst path wr_req_valid_i[4] -> u_wr.pending_q[23]$_DFF_PN0_/D
```

then its count of RAM macros and failing endpoints, and the slack after sizing
(see below). The run fails if any unit fails to synthesize or has a negative
setup slack, once every unit has been reported. The flow's own files go under
`build/synth/<unit>/`, next to `setup_paths.rpt` (the 20 worst setup paths),
`hold_paths.rpt`, `violators.rpt` and `failing.txt` (one line per failing setup
endpoint, worst first), with `sized_` versions of the setup reports.

The flow runs with `SYNTH_HDL_FRONTEND = slang` and `SYNTH_ARGS = -noabc`, so
Yosys does no generic abc pass and the flow's own abc pass maps the logic to
the RVT cells of the slow library.

## Constraints

| item | value |
| --- | --- |
| clock | `clk_i`, 1,739 ps (575 MHz), ideal |
| input delay | max 347.8 ps (20 % of the period), min 50 ps |
| output delay | max 347.8 ps, min -50 ps |
| timing corner | WC: SS, 0.63 V, 100 C (`CORNER = WC`, `CORNERS = WC BC`) |

The minimum delays model a neighbouring unit whose outputs change no earlier
than 50 ps after the clock edge, and our outputs are held to the same.

There is one timing exception. Recovery and removal checks on the asynchronous
reset pins are cut, because the reset is a single unbuffered net until placement
and its delay means nothing before then. The layout flow removes the exception
before clock tree synthesis (see Layout below), and `ITH_TIME_RESET=1` removes
it from any other run. Every data pin is timed, including the few that read
`rst_ni` as data.

No wire is modelled. Delays come from cell pin loads alone, and nets are not
buffered beyond what abc inserts, so a net that drives many macro pins shows a
slow edge that the layout flow would repair.

## RAM mapping

For synthesis the RAM wrappers `rtl/ith_ram_1p.sv` and `rtl/ith_ram_1r1w.sv` are
replaced by the versions in this folder (`filelist.sh` does the swap). They have
the same ports and the same one-cycle read latency. An array of up to 4,096 bits
stays in flops, as in the simulation model. A larger array is tiled from the
platform's fakeram macros, rows by depth and columns by width, with the read
data of the row selected by a registered copy of the row address. The macro
shape is the one that covers the array in the least macro area. The limit can
be set by the define `ITH_MAX_FLOP_BITS`, which only the gate-level run uses
(see Gate-level check below). Without it the limit is 4,096 bits, and
`read_slang` gives `ith_payload_top` and `ith_mqc` the same RTLIL as before the
define was added (source attributes aside).

| wrapper | macros | example |
| --- | --- | --- |
| `ith_ram_1r1w` | `fakeregfile_32x46`, `_64x64`, `_128x64` | 1,024 x 32 is eight `fakeregfile_128x64` in one column |
| `ith_ram_1p` | `fakeram7_128x64`, `_256x32`, `_256x256`, `_2048x39` (no write mask) | 8,192 x 37 is four `fakeram7_2048x39` |

Unused data bits are tied to zero and the fakeregfile write mask to one. The
macros are blackboxes in synthesis, and the gate-level runs simulate them with
the behavioural models in `dv/gate/fakeram.v`. A read of the address being
written in the same cycle follows the macro and is not guaranteed to return
the old word. The tiling was checked in Verilator against the simulation
models for 2,112 x 35, 24 x 300, 64 x 258, 1,024 x 32 and 8,192 x 37, and
32 x 63 in flops (45,780 random reads), with plain behavioural models of the
macros. `make gate` repeats such a check on every run with the models of
`fakeram.v` and a flop limit of 64 bits (`dv/gate/tb_ram_tiling.sv`). Its 17
sizes include arrays smaller than one macro in depth, in width or in both, a
single row of several columns and several rows of one column, and two small
arrays of each wrapper stay in flops.

## RAM inventory

Every array of more than 4,096 bits in `ith_payload_top` is listed below with
its size at the payload top's parameters (four contexts, eight lanes). The list
was read from the elaborated design: `yosys` with `read_slang -DSYNTHESIS -F
rtl/ith_payload_top.f`, then `memory_collect` and the `$mem_v2` cells, all of
which come from `ith_ram_1p` and `ith_ram_1r1w`, directly or inside
`ith_fifo_ram`. Instances are named from `u_core`, and the macros are those of
one instance under the tiling rule above. The ith_ingest and ith_bpc rows were read
the same way from each unit's own file list at its default parameters, which
are the payload top's, and their macro counts agree with the unit runs.

| unit | instance | depth x width | count | holds | macros each | size |
| --- | --- | --- | ---: | --- | --- | --- |
| ith_ingest | `u_ingest.g_port[*].u_port.u_in_fifo` | 2,112 x 35 | 4 | sensor words of a port with their framing bits, waiting for the merge | 17 `fakeregfile_128x64` | two blocks of eight columns at NB 256, two samples a word, plus 64 |
| ith_ingest | `u_ingest.g_port[*].u_port.u_stats.g_bank[*]` | 1,024 x 22 | 8 | stuck-band record per column (line-0 value and last matching line), even and odd columns | 8 `fakeregfile_128x64` | half of W 2,048 per bank |
| ith_ingest | `u_ingest.g_bil[*].u_bil_fifo` | 1,056 x 35 | 4 | BIL samples of a context in BIP order, two a word | 9 `fakeregfile_128x64` | one block of eight columns at NB 256 plus 32 |
| ith_ingest | `u_ingest.u_stage_rd.g_bank[*]` | 256 x 256 | 2 | staging ring of read beats, even and odd bands | 8 `fakeregfile_128x64` | a ring of 512 beats |
| ith_specdwt | `u_specdwt.g_store[0].u_store.g_bank[*]` | 512 x 32 | 2 | word ring of spectral level 0, even and odd words | 4 `fakeregfile_128x64` | larger than needed: three pixels of 256 words (768) rounded up to 1,024 |
| ith_specdwt | `u_specdwt.g_store[1].u_store.g_bank[*]` | 256 x 32 | 2 | word ring of level 1 | 2 `fakeregfile_128x64` | larger than needed: three pixels of 128 words (384) rounded up to 512 |
| ith_specdwt | `u_specdwt.u_desc_fifo` | 256 x 90 | 1 | one descriptor per pixel or marker in the stores | 4 `fakeregfile_128x64` | not derived in the RTL |
| ith_hdwt | `u_hdwt.g_lane[*].u_lift.g_state[*]` | 512 x 32 | 10 | lifting state of the line engine, five words per signal, two lanes | 4 `fakeregfile_128x64` | four contexts of 256 bands, half of them per lane |
| ith_hdwt | `u_hdwt.u_drain.g_bank[*]` | 768 x 32 | 32 | write-combining buffer, one bank per high/low front, band and column parity | 6 `fakeregfile_128x64` | a ring of 48 entries per context, four words of an entry per bank |
| ith_hdwt | `u_hdwt.u_drain.u_low_fifo`, `u_high_fifo` | 256 x 35 | 2 | finished units waiting for their write request | 2 `fakeregfile_128x64` | 256 set in the RTL, above the buffer's 192 entries |
| ith_hdwt | `u_hdwt.u_strip.g_lane[*].u_lift.g_state[*]` | 768 x 32 | 10 | lifting state of the strip engine (H2, H3) per context, level, row and band, two lanes | 6 `fakeregfile_128x64` | 192 words per context, the LL1 rows then the LL2 rows |
| ith_hdwt | `u_hdwt.u_strip.g_level[*].u_rec_fifo` | 48 x 294 | 2 | H2 and H3 output records towards vdwt | 5 `fakeregfile_64x64` | records in flight in the lifting pipeline, 48 set in the RTL |
| ith_vdwt | `u_vdwt.u_read.u_data_fifo` | 64 x 258 | 1 | read beats of the strip reader with their tags | 5 `fakeregfile_64x64` | eight 8-beat bursts in flight |
| ith_vdwt | `u_vdwt.u_v1.u_ll1.u_fifo` | 48 x 158 | 1 | LL1 records towards H2 | 3 `fakeregfile_64x64` | 48 set in the RTL |
| ith_vdwt | `u_vdwt.u_v23.u_ll2.u_fifo` | 48 x 156 | 1 | LL2 records towards H3 | 3 `fakeregfile_64x64` | 48 set in the RTL |
| ith_vdwt | `u_vdwt.u_write.g_bank[*].u_a` | 1,024 x 64 | 32 | group buffer A (V1 output), a ring of four group columns per job whose group rows leave as they complete, two lane banks a word | 8 `fakeregfile_128x64` | four jobs of four group columns, because at Lxy 3 with 9/7 a context holds up to 28 of its 32 group rows (`vdwt` bench) while a column's last rows wait for V3 of the strip three columns later |
| ith_vdwt | `u_vdwt.u_write.g_bank[*].u_b` | 256 x 64 | 32 | group buffer B, the LL1 square of V2 and V3, two lane banks a word | 2 `fakeregfile_128x64` | four jobs of four group columns, on the slots of buffer A, because a column's square fills during the next three strips at Lxy 3 |
| ith_treeprep | `u_treeprep.u_beat_fifo` | 64 x 258 | 1 | coefficient beats read from the coefficient store | 5 `fakeregfile_64x64` | 64 beats of read credit |
| ith_treeprep | `u_treeprep.u_band_table` | 256 x 640 | 1 | per band, the map words of the 64 positions | 20 `fakeregfile_128x64` | one row per band at NB 256 |
| ith_bpc | `u_bpc.gen_lane[*].u_lane.u_banks.gen_bank[*].gen_half[*].u_ram` | 8,192 x 37 | 32 | tree nodes of a group, two banks per lane, each split into even and odd addresses | 4 `fakeram7_2048x39` | half of a group's 16,384 coefficients |
| ith_bpc | `u_bpc.gen_lane[*].u_lane.u_walk.u_sig_ram` | 1,024 x 128 | 8 | significance words of the walker, two bits per position | 16 `fakeregfile_128x64` | set in the RTL |
| ith_bpc | `u_bpc.gen_lane[*].u_lane.u_report.u_len_ram` | 2,048 x 20 | 8 | codeword length of each chunk | 16 `fakeregfile_128x64` | two chunk tables |
| ith_bpc | `u_bpc.gen_lane[*].u_lane.u_report.u_dist_ram` | 2,048 x 64 | 8 | distortion reduction of each chunk | 16 `fakeregfile_128x64` | two chunk tables |
| ith_bpc | `u_bpc.gen_lane[*].u_lane.u_store.u_partial_ram` | 24 x 300 | 8 | partial coded-store beat of each codeword | 7 `fakeregfile_32x46` | one per class (24) |
| ith_mqc | `g_mqc[*].u_mqc.u_interval.u_ctx_ram` | 456 x 23 | 8 | coder contexts, 19 per codeword | 4 `fakeregfile_128x64` | 24 codewords of 19 contexts |
| ith_mqc | `g_mqc[*].u_mqc.u_walk.u_links` | 624 x 10 | 8 | lists of pending cutoffs, linked by chunk number | 5 `fakeregfile_128x64` | one link per chunk (26 x 24) |
| ith_rda | `u_rda.u_hull.g_bank[*].u_stack` | 1,024 x 128 | 2 | hull stacks with the name of each kept cutoff, one built while the other is finalized | 16 `fakeregfile_128x64` | larger than needed: at most 624 points (one per chunk) |
| ith_rda | `u_rda.u_hull.u_queue` | 128 x 142 | 1 | kept cutoffs between the drop and the hull decision | 3 `fakeregfile_128x64` | 128 set in the RTL |
| ith_rda | `u_rda.u_hist.g_hist[*].u_bank` | 512 x 32 | 8 | slope histogram of a segment, one bank per context and slot | 4 `fakeregfile_128x64` | 512 slope bins |
| ith_pack | `u_pack.u_stream.u_walk.u_records` | 2,048 x 64 | 1 | group record kept from the sizing to the writing pass | 16 `fakeregfile_128x64` | one per group at W 2,048 (256 columns of 8 rows) |
| ith_pack | `u_pack.u_stream.u_walk.u_lengths` | 2,048 x 80 | 1 | up to four codeword lengths per group kept from the sizing pass | 32 `fakeregfile_128x64` | one per group |
| ith_pack | `u_pack.u_stream.u_fetch.u_beats` | 32 x 256 | 1 | length-table beats on their way to the fetch stage | 6 `fakeregfile_32x46` | four 8-beat bursts in flight |
| ith_pack | `u_pack.u_stream.u_read.u_data` | 32 x 256 | 1 | coded-store beats on their way to the aligner | 6 `fakeregfile_32x46` | four 8-beat bursts in flight |

| unit | bits | macros |
| --- | ---: | ---: |
| ith_ingest | 754,816 | 184 |
| ith_specdwt | 72,192 | 16 |
| ith_hdwt | 1,242,176 | 306 |
| ith_vdwt | 2,653,024 | 331 |
| ith_treeprep | 180,352 | 25 |
| ith_bpc | 12,181,760 | 568 |
| ith_mqc (eight) | 133,824 | 72 |
| ith_rda | 411,392 | 67 |
| ith_pack | 311,296 | 60 |
| total | 17,940,832 | 1,629 |

The macro counts agree with the unit synthesis runs below. Two kinds of array
are not in the table. The state table of `ith_mqc_table` (64 x 65, 4,160 bits
per coder) is a constant table that stays in logic. Register arrays that are
indexed only by constants or loop variables are not inferred as memories and
were not counted.

## Results

All figures are from the WC corner (SS, 0.63 V, 100 C, RVT) with an ideal
clock and no wire model. Cells count every instance in the netlist, RAM macros
and tie cells included. The sized slack is the same netlist after
`repair_design` has resized drivers for slew and load. Without placement it
inserts no buffer, so a net with hundreds of sinks stays slow in both columns.
The fakeram Liberty files have one characterization (0.7 V, 25 C), which is
used at both corners. Every unit below was synthesized at the flow's default
memory limit (4,096 bits), and the flow accepts each of them.

| unit | cells | RAM macros | worst setup slack (ps) | after sizing (ps) | worst path |
| --- | ---: | ---: | ---: | ---: | --- |
| ith_csr | 34,011 | 0 | 602.0 | 602.0 | `ingest_evt_i[10]` -> `u_stats.overruns_q[95]` |
| ith_ingest | 72,908 | 184 | 66.1 | 440.9 | `u_stage_rd.arrived_q[5]` -> `u_stage_rd.g_bank[1]` macro `raddr_in` |
| ith_mem | 108,808 | 0 | 293.5 | 293.5 | `queue_cfg_i[7]` -> `g_io[0].room_q[0]` |
| ith_mqc | 50,122 | 9 | 453.3 | 453.3 | `op_i[21]` -> `u_interval.fwd_wb_q` |
| ith_specdwt | 163,595 | 16 | 597.3 | 597.3 | `geom_i[58]` -> `geo_q[240]` |
| ith_treeprep | 79,828 | 25 | 377.2 | 377.2 | `u_beat_fifo.u_stage.rd_ptr_q` -> `u_map.band_buf_q[1153]` |
| ith_sched | 72,926 | 0 | 141.2 | 141.2 | `u_estimate.estimate_o[26]` -> `u_estimate.estimate_o[31]` |
| ith_rda | 82,605 | 67 | 71.1 | 71.1 | `u_hull.sel_q[38]` -> `u_hull.bin_q[64]` |
| ith_bpc | 590,005 | 568 | 194.4 | 197.1 | `gen_lane[4].u_lane.u_report.issue_k_q[4]` -> itself |
| ith_pack | 93,716 | 60 | 143.9 | 420.9 | `u_walk.item_o[38]` -> `u_walk.base_q[18]` |
| ith_hdwt | 155,486 | 306 | 237.0 | 237.0 | `in_i[94]` -> `d_q[82]` |
| ith_vdwt | 379,956 | 331 | 194.2 | 295.0 | `vop_valid_q[21]` -> `u_read.u_data_fifo.ram_count_q[4]` |
| ith_jobq | 84,206 | 48 | 392.8 | 392.8 | `g_queue[5].u_queue.abort_tail_q[1]` -> `g_queue[5].u_queue.skipped_q[26]` |

Each row was measured by `scripts/synth.sh UNIT` (`make synth-UNIT`) on the
unit as it stood after its own last timing change. The register `vop_valid_q` of the ith_vdwt row is now
`u_vop.valid_q` of the shared delay line, which an equivalence check showed to
be the same logic. The ith_vdwt row is from
the run after the change to group rows, and its path after sizing is
`weight_i[1]` -> `bucket_q[95]`. The ith_rda row comes from the hull with its six-point window (a first
version that matched candidate names in the decision failed by 256.4 ps at 226
endpoints), and the ith_sched row from the run after a group's charge came to cover its treeprep load (the split scheduler before it had 65,910 cells and +174.6 ps). The ith_csr,
ith_ingest, ith_mem, ith_mqc, ith_pack and ith_jobq rows were measured on the
design with the archive variant in (each unit with its own defaults, which are
the payload's), and the ith_jobq row is the archive variant's job queue unit
alone. The ith_specdwt row is the run after the carry-save tree of a lifting
step moved into `ith_lift_step`. Run with `SYNTH_HIERARCHICAL=1`, as inside the
whole top, the unit has 162,251 cells and +680.3 ps, on the predict step into
its carry input, where the version before failed by 514.6 ps at 100 endpoints.
In the whole top of this version the specdwt stages no longer fail (Whole top below).

The ith_bpc row is the run after the walker loads a detail chunk at Ls 0 while
the chunk before it is in flight, with the coded store's area offsets and beat
offsets registered off the byte queue's read paths and tree encoders in the
walker's scan (30,769 cells more than the run before, which had +41.8 ps). It
predates the close stage that frees a lane's bank once the walker is done,
which has not been synthesized. The ith_ingest row is the run after the port
split and the tready register, the ith_treeprep row the pipelined loader with
eight job slots, the ith_jobq row the run after the job-queue fixes, and the ith_csr row
the run after its register port took its readies from a flop.

The ith_pack row is the run after the head of the item queue moved into a
register. Just before that change the same run gave 92,925 cells and +62.5 ps
on the walker's advance, and with `SYNTH_HIERARCHICAL=1` the unit failed by
19.2 ps at 2 endpoints (98,437 cells), from the queue's read pointer through
the planner's pop to the queue's count. It now passes that run with +85.4 ps
(99,100 cells).

The ith_bpc row predates the lane's flush reading the class tables' busy flop
without their start, which took the distortion stage's busy out of the path
to the coder's op valid. We checked that change with `SYNTH_HIERARCHICAL=1` at
two lanes (`VERILOG_DEFINES=-DITH_NUM_LANES=2`). ith_bpc alone met timing
before and after (164,190 and 164,354 cells, +88.7 and +18.3 ps), both times
in a walker's load loop whose RTL did not change. The drop is abc's, which
mapped the second lane's walker to 164 more cells in the second run. The latest
`mq_op_valid_o` moved from 813.6 to 524.7 ps after the clock. With two ith_mqc
behind it, in a wrapper that is not kept in the project (268,300 cells), the
worst path into the coders' interval stage went from -87.4 ps (5 endpoints,
from `u_dist/m6_q`) to +163.2 ps.

## Failing paths

No unit fails. The walker of ith_bpc used to compute its significance-RAM
address in the same cycle from the word FIFO's head and the chunk tables. The
scan stage now computes it and queues it with the word, so the RAM address
comes from the FIFO head through one multiplexer.

Three units pass with less than the 10% of the period (174 ps) that wires
will take in layout before sizing: ith_pack (+143.9 ps, the walk's advance),
ith_ingest (+66.1 ps, the BIL staging read address from `arrived_q`, +440.9 ps
after sizing) and ith_sched (+141.2 ps, in the estimate's own accumulation).

## Whole top

`make synth-top` synthesizes `ith_payload_top` in one run with
`SYNTH_HIERARCHICAL=1`, so that abc maps each large module on its own; a flat
run did not finish in the memory the machine had beside other work. On this
version its payload half (`SYNTH_HIERARCHICAL=1 scripts/synth.sh
ith_payload_top`) meets setup with no failing endpoint. Yosys took 2 h 46 min
(abc 62 minutes of it) with a peak of 8.6 GB, from a copy of the repository,
on a machine shared with layout runs, simulation builds and a CI run.

| figure | value |
| --- | --- |
| cells | 2,384,164, of which 1,629 RAM macros |
| area | 1.159 mm2 |
| worst setup slack | +33.5 ps, ith_bpc lane 0 `careful_cw_q[1]` -> its coder's `u_interval/s1_ctx_valid_q` |
| failing setup endpoints | 0 |
| after sizing (`sized.tcl`, 1,426 instances resized) | +41.5 ps, ith_rda hull `sel_q[4]` -> `bin_q[50]`, 0 failing endpoints |

The worst path leaves a lane, crosses into its ith_mqc and ends in the
interval stage, as the two-lane unit run of ith_bpc showed (+163.2 ps there).
The margin is well under the 10% of the period (174 ps) that wires will take,
so this path is the first to watch in a layout of the top. After sizing the
worst path is in the hull of ith_rda, whose unit run also passes by little.
Sizing took about an hour at 8.5 GB. Hold timing is reported (`hold_paths.rpt`) but not judged, because
before clock tree synthesis it means little. `ith_archive_top` has still not
been synthesized (see below).

### Earlier runs

The first run of the whole top (2,318,620 cells) failed setup at 8,220
endpoints without the reset net, worst -2,316 ps from treeprep's drain index
to its node pair, with the ring pointers into sched's allocation room at about
-1,000 ps. The registered node pair with its per-lane copies and the
registered ring pointers took those rows out. The second run (2,396,608
cells, the version just before the coded-area stop) failed at 315 endpoints.

| from | to | worst (ps) | endpoints | change since |
| --- | --- | ---: | ---: | --- |
| `u_reset_sync` copy of ith_csr | ith_csr AXI4-Lite registers and the three AXI4-Lite ready outputs | -954,956.6 | 70 | the readies come from a flop set one clock after the synchronized reset, and the port stays idle for three cycles after `rst_ni` rises |
| ith_specdwt predict stage | its lifting carry input, levels 1 to 5 | -563.2 | 60 | the carry-save tree of a lifting step sits inside `ith_lift_step` |
| ith_bpc distortion stage `m7_q` | the mqc context stage of its lane | -205.8 | 21 | the lane's flush and empty close read the class tables' busy flop |
| ith_specdwt delta stage output | the next stage's carry | -200.2 | 150 | as the predict stage |
| ith_pack item queue read pointer | its count | -100.2 | 9 | the head of the queue is a register |
| ith_specdwt gamma stage output | the delta stage's carry | -6.1 | 5 | as the predict stage |

`ith_archive_top` was started beside that run and was stopped by the kernel
for memory after 1 h 51 min in Yosys's coarse passes, at 9.6 GB. It needs a
run on a machine with nothing else on it.

## Layout

`make pnr` runs `scripts/pnr.sh`, which takes each run through the whole flow
(synth to finish) with `pnr.mk`, one run at a time with `NUM_CORES=4`
(`PNR_PARALLEL` and `NUM_CORES` change both), and then prints one line per run
from `pnr_report.sh`. Detailed routing takes 12.8 to 14.2 GB a run on four
threads, so two runs at once do not fit in 24 GB. A unit under 40,000
cells is laid out whole. A larger one is laid out at reduced sizes, given as
parameters of its top (`scripts/pnr.sh NAME:UNIT:KEY=VALUE,...`). A block that
no size brings under 40,000 cells is laid out by its sub-units (see Blocks
laid out by sub-unit below). A sub-unit has no file list of its own, so its
run names the block's list as a fourth field, as in
`ith_specdwt_level:ith_specdwt_level::ith_specdwt.f`.

| run | unit and parameters | why |
| --- | --- | --- |
| `ith_csr` | ith_csr as it stands | 34,011 cells |
| `ith_mqc_cw12` | ith_mqc, `NumCw=12` | one coder at 12 of its 24 codewords, 32,248 cells against 50,122 |
| `ith_ingest_ctx1` | ith_ingest, `NumCtx=1` | one port, 28,126 cells with 58 `fakeregfile_128x64` against 72,908 with 184 (two ports have 43,332) |
| `ith_jobq_ctx2` | ith_jobq, `NumCtx=2` | two of the eight job queues, 25,095 cells with 12 `fakeregfile_32x46` against 84,206 |
| `ith_mem_rd_ctx2` | ith_mem_rd, `NumCtx=2`, `Weight=2171204` | read side of ith_mem, 28,485 cells |
| `ith_mem_window_ctx2` | ith_mem_window, `NumCtx=2` | firewall limits of ith_mem, 5,582 cells |
| `ith_mem_wr_ctx2` | ith_mem_wr, `NumCtx=2`, `Weight=17962052` | write side of ith_mem, 36,255 cells |
| `ith_sched_ctx1` | ith_sched, `NumCtx=1` | 24,986 cells against 72,926 (two contexts have 41,490) |
| `ith_pack_align` | ith_pack_align from `ith_pack.f` | stage of ith_pack, 7,569 cells |
| `ith_pack_bits` | ith_pack_bits from `ith_pack.f` | stage of ith_pack, 3,664 cells |
| `ith_pack_fetch` | ith_pack_fetch from `ith_pack.f` | stage of ith_pack, 7,707 cells and 6 macros |
| `ith_pack_items` | ith_fifo from `ith_pack.f`, `Width=104`, `Depth=32` | item queue of ith_pack (`u_items`), 17,243 cells |
| `ith_pack_plan` | ith_pack_plan from `ith_pack.f` | stage of ith_pack, 3,496 cells |
| `ith_pack_portions` | ith_fifo from `ith_pack.f`, `Width=26`, `Depth=33` | portion queue of ith_pack (`u_portions`), 4,886 cells |
| `ith_pack_read` | ith_pack_read from `ith_pack.f` | stage of ith_pack, 3,155 cells and 6 macros |
| `ith_pack_ring` | ith_pack_ring from `ith_pack.f` | stage of ith_pack, 26,496 cells |
| `ith_pack_setup` | ith_pack_setup from `ith_pack.f` | stage of ith_pack, 6,862 cells |
| `ith_pack_table` | ith_pack_table from `ith_pack.f` | stage of ith_pack, 2,465 cells |
| `ith_pack_walk` | ith_pack_walk from `ith_pack.f` | stage of ith_pack, 10,025 cells and 48 macros |
| `ith_rda_fin` | ith_rda_fin from `ith_rda.f` | stage of ith_rda, 11,391 cells |
| `ith_rda_hist` | ith_rda_hist from `ith_rda.f` | stage of ith_rda at four contexts, 4,301 cells and 32 macros |
| `ith_rda_write` | ith_rda_write from `ith_rda.f` | stage of ith_rda at four contexts, 2,320 cells |
| `ith_treeprep_issue` | ith_treeprep_issue from `ith_treeprep.f` | stage of ith_treeprep, 1,141 cells |
| `ith_specdwt_level` | ith_specdwt_level from `ith_specdwt.f` | one of the five level engines of ith_specdwt, 12,474 cells |

ith_mem is laid out unit by unit, because most of its size is in the
fronts of its thirteen clients and not in its contexts: at `NumCtx=2` it still
has 74,937 cells. The three runs take its sub-units from `ith_mem.f` with the
weights that ith_mem gives them (`RdWeight` 24'h212144 and `WrWeight`
28'h1121444, written in decimal because the flow's shell lines break on a
quote). The logic of ith_mem itself, about 4,600 cells of store bases,
job-queue windows, port checks and the error merge, is not laid out.

ith_treeprep, ith_rda and ith_pack cannot be brought under 40,000 cells
through their parameters, so they are laid out by sub-unit, each from its
block's file list and at the parameters its block gives it. In ith_treeprep,
`NumCtx` reaches only an assertion and `FifoBeats` only the depth of the beat
FIFO. ith_rda has 77,423 cells at two contexts, and ith_pack's group side
(`ith_pack_stream`) alone has 58,608. The ith_pack runs cover the block. They
are the two stages of the top, the seven stages of `ith_pack_stream` and the
stream's two deep queues, laid out as `ith_fifo` at their instance sizes.
Together they hold 93,568 of the block's 93,716 cells, and only the
stream's two-entry register slices and the tops' own control are left out.

ith_treeprep and ith_rda are not covered. Each has one module past 40,000
cells with no parameter that sizes it, `ith_treeprep_map` (63,068 cells, which
builds the spatial maps of all four Lxy side by side) and `ith_rda_hull`
(48,822 cells). The logic in their tops (the job slots and band requests of
ith_treeprep, the segment table and walk stage of ith_rda) is in no sub-unit.
These two blocks need their RTL split further before they can be laid out
under 40,000 cells.

`pnr.mk` includes `config.mk` and adds the floorplan and two hooks.

| setting | value |
| --- | --- |
| core utilization | 40 % (`CORE_UTILIZATION`), square core, 2 um margin, except 15 % for ith_pack_table and 25 % for ith_pack_plan |
| placement density | 0.60 |
| macro halo | 4 um left and right, 2 um above and below (`MACRO_PLACE_HALO`, in `config.mk`), placed by the flow's macro placer |
| corners | WC (SS) and BC (FF) in every step, so repair sees both |
| `PRE_CTS_TCL` | `pnr_cts.tcl` runs `pnr_reset.tcl`, which removes the reset recovery and removal cut, and `pnr_repair.tcl` |
| `PRE_GLOBAL_ROUTE_TCL` | `pnr_repair.tcl` lets hold repair insert up to 100 % of the instances as buffers, against the flow's 20 % |
| `POST_FINAL_REPORT_TCL` | `pnr_corners.tcl` writes `6_summary.rpt` |

Every fakeram has all its pins, the clocks included, on one of its long sides,
and the platform stops the standard-cell rows 2 um short of a macro. With a
2 um halo the macro placer packed the RAMs into columns 4 um apart, with no
row between them, so the buffers that drive the macro pins had to sit outside
the array. The 4 um halo across the pin sides leaves 4 um of rows in every
channel.

The reset cut of `constraint.sdc` holds through floorplan and placement, where
`repair_design` buffers the reset net. From clock tree synthesis on, recovery
and removal are timed like any other path, so the repair after CTS, global
routing and the final report all see them. The hook prints the worst recovery
endpoint into the CTS log.

ith_pack_table and ith_pack_plan have 1,651 and 1,489 ports on 291 and 365
um2 of cells. At 40 % the die edge of ith_pack_table has 1,228 pin slots, and
pin placement stopped (`PPL-0024`). The pin slots grow with the die edge, so
both units get a larger core, and their pins were placed.

In these runs the clock reaches the flops 150 to 200 ps after `clk_i` at WC,
while an input may change 50 ps after it. Every input bit that reaches a flop through little
logic therefore needs about 100 ps of hold buffers, and so does every RAM
input, whose Liberty hold is 50 ps. A small sub-unit consists mostly of such
paths, and its repair after CTS needs more buffers than the resizer's default
cap of 20 % of the instances, where it stops with `RSZ-0060` (ith_rda_write,
for example, took 875 hold buffers on 2,320 cells and ith_pack_read 2,235 on
3,155).

The port delays of `constraint.sdc` are referred to the ideal clock edge,
while the registers and macros behind a port see the insertion delay of the
clock tree, so an input that drives a macro pin directly fails hold at BC by
about that delay until repair buffers it. ith_vdwt_read is such a unit. Its
read data bus goes straight into the RAM of its data FIFO (five
`fakeregfile_64x64`), whose pins failed hold by up to 187 ps after clock tree
synthesis. Repair stopped at the flow's cap of 20 % with `RSZ-0060`, and with
a cap of 60 % it met hold with 3,266 buffers for 432 endpoints, about 44 % of
the unit's 7,478 instances. ORFS has no variable for the cap, so
`pnr_repair.tcl` wraps the flow's `repair_timing_helper` and sets it to 100 %
for the repairs after clock tree synthesis and global routing. The runs of
the tables were made with a cap of 100 % after CTS only (the ith_pack and
ith_rda runs), 60 % in both repairs (ith_vdwt_read) or the default (the
others), and none of them reached the cap it had, so each would run the same
with the merged setting. Reaching the cap
stops the flow, and neither ith_csr nor ith_mqc_cw12 reached it, so the change
should leave both as they were. They were not run again.

`6_summary.rpt` is written on the extracted layout of the final report. It
holds the worst setup and hold slack of each corner, the cells without fillers
and taps, and the signal nets of two or more pins that have no wire.
`pnr_report.sh` adds the router's violation count from `5_route_drc.rpt`. A
missing report or line fails the run, and so does an unrouted net, a DRC
violation or a negative slack at either corner.

### Results

The runs were not made by `make pnr` itself but with the same flow settings,
from copies of the repository:
each was taken to the flow's `grt` target and finished by its default target
later, when memory allowed, on a
machine shared with simulation builds and a CI run. Setup and hold are the
worst slacks of `6_summary.rpt` on the extracted layout, and the DRC count is
that of `5_route_drc.rpt`.

| run | cells after layout | nets unrouted | DRC violations | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | detailed routing | peak memory |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `ith_csr` | 44,896 | 0 of 45,106 | 0 | +6.0 | +76.2 | +707.4 | +28.8 | 1 h 48 min | 14.2 GB |
| `ith_mqc_cw12` | 36,264 | 0 of 36,115 | 0 | +6.7 | +69.7 | +746.6 | +19.6 | 49 min | 12.8 GB |
| `ith_mem_window_ctx2` | 8,062 | 0 of 8,720 | 0 | +779.4 | +10.6 | +1,110.3 | +20.6 | 10 min | 3.5 GB |
| `ith_pack_bits` | 4,395 | 0 of 4,403 | 0 | +521.2 | +14.7 | +971.7 | +25.7 | 8 min | 2.8 GB |
| `ith_pack_portions` | 4,764 | 0 of 4,754 | 0 | +391.3 | +12.4 | +921.7 | +26.4 | 9 min | 3.4 GB |
| `ith_pack_read` | 6,441 | 0 of 6,994 | 0 | +616.8 | +31.5 | +889.3 | -6.1 | 24 min | 3.4 GB |
| `ith_pack_table` | 2,984 | 0 of 3,185 | 0 | +224.7 | +6.5 | +772.6 | +18.9 | 5 min | 4.2 GB |
| `ith_rda_hist` | 9,236 | 0 of 10,284 | 0 | +217.1 | +60.2 | +704.5 | +26.4 | 51 min | 8.2 GB |
| `ith_rda_write` | 4,097 | 0 of 4,374 | 0 | +779.5 | +6.2 | +1,107.8 | +21.0 | 16 min | 3.6 GB |
| `ith_treeprep_issue` | 1,358 | 0 of 1,494 | 0 | +677.8 | +9.9 | +883.2 | +28.8 | 4 min | 1.8 GB |
| `ith_pack_setup` | 9,426 | 0 of 9,408 | 0 | +621.9 | +12.7 | +1,033.6 | +20.1 | 21 min with finish | not recorded |
| `ith_specdwt_level` | 12,696 | 0 of 12,704 | 0 | +608.8 | +46.7 | +1,084.8 | +22.6 | 25 min | 5.2 GB |

The cell count leaves out fillers and taps and includes the buffers that
placement, clock tree synthesis and repair added. The
ith_csr run is of the register port with its readies from a flop, and took
33 minutes to the end of global routing on two threads and 2 h 38 min in all,
of which 14 minutes waiting for memory. The ith_mqc run reused the global
routing of an earlier attempt on the same RTL (39 minutes). Both routers
needed five optimization iterations and then the stubborn-tile iterations to
reach zero violations.

The ith_csr and ith_mqc_cw12 runs used the 2 um macro halo, and ith_mqc_cw12
has not been laid out again with the 4 um one. The ith_mem_window run is
the only other run that has been taken to the end. The others of the list
reached the following points, each from the `grt` target as above.

| run | reached | figures after global routing (WC) |
| --- | --- | --- |
| `ith_ingest_ctx1` | global routing, detailed routing not run | setup -16.0 ps (TNS -36.1 ps) on the recovery of `u_port.u_frame.remain_q[21]` from `rst_ni`, no hold violation |
| `ith_jobq_ctx2` | global routing, detailed routing not run | setup -3.3 ps on the recovery of `u_queue.written_q[28]` from `rst_ni`, hold met |
| `ith_sched_ctx1` | global routing, detailed routing not run | setup +18.8 ps, no hold violation |
| `ith_mem_rd_ctx2`, `ith_mem_wr_ctx2` | synthesis only | |

ith_ingest at two contexts (`NumCtx=2`, 43,332 cells with 100
`fakeregfile_128x64`) failed in clock tree synthesis with the 2 um halo.
Repair found 5,108 endpoints with hold violations, about the number of timed
input pins of its 100 RAMs, and detailed placement could not legalize the
hold buffers it put at those pins (`DPL-0036`), because no row lay within
its reach of 500 sites and 100 rows. With the 4 um halo, the one-context
run legalized all 3,730 hold buffers that repair inserted after clock tree
synthesis for 3,573 endpoints, below the resizer's cap. Its clock reaches
the RAMs up to 543 ps after `clk_i` at WC, so an input port that writes a
RAM directly (the staging read data) started 476 ps short of hold. The same
delay is why `rst_ni` fails recovery in ith_ingest and ith_jobq. Its 50 ps
minimum delay needs a chain of hold buffers for removal, and at WC that
chain and the reset tree no longer fit after the 348 ps maximum delay. The first ith_jobq run
stopped in clock tree synthesis with `RSZ-0060`, because hold repair reached
the resizer's cap of 20 % of the instances. Its figures above were made with
the cap lifted for the repair after clock tree synthesis, as `pnr.mk` now
does. ith_rda at two contexts still has 77,423 cells, so it
was not laid out.

The rows above pass `pnr_report.sh`, except ith_pack_read. ith_treeprep_issue
was laid out before the hold buffer cap was lifted, and its repair stayed
under the old cap. The other sub-unit runs had the cap lifted. The 32 RAM macros of ith_rda_hist spread its 4,301 cells over a
large die, so its 235 mm of wire took the router longer than the cell count
suggests. The ith_pack runs are of the RTL of this version.
ith_specdwt_level was laid out with the 2 um halo and the default cap, and
stayed under it.

ith_pack_read fails hold at BC by 6.1 ps, from `u_data.wr_ptr_q` to the
write address of a RAM macro of `u_data`. The clock reaches that macro 59 ps
after the flop, through a leaf buffer that drives four macro clock pins over
a long wire (184 ps slew at BC). The hold repair after CTS and after global
routing saw hold met on estimated wires, and the extracted wires of the final
report are slower. A hold margin in that repair (`HOLD_SLACK_MARGIN`) would
cover it, but it has not been tried.

Three more runs fail. ith_pack_walk, laid out with the 2 um halo, stopped in
clock tree synthesis with the same failure as ith_ingest at two contexts above. Repair found 2,544 endpoints with hold
violations (the worst at flops loaded from its inputs, `param_q`, and at the
inputs of the length RAM), and detailed placement could not place 248 cells
after it had inserted 3,705 hold buffers among the 48 macros (`DPL-0036`).
ith_rda_fin and ith_pack_plan fail setup at the end of global routing, by
239.3 ps from `grp_q` through the step subtraction to `add_step_o`, and by
40.8 ps from `item_i` to `item_ready_o`. Both paths run between flops or
ports that ith_rda and ith_pack_stream join without a register, so the 20 %
port budgets at each end do not hold inside the block. They were not taken
through detailed routing.

Of the other five ith_pack runs, ith_pack_setup was taken from its global
routing through detailed routing later and passes. The other four reached
the end of global routing with setup and hold met, with worst setup slack
from +7.6 ps (ith_pack_fetch) upwards. The runs
`ith_vdwt_read` (`NumCtx=4`), `ith_specdwt_store_d128` (`Depth=128`),
`ith_hdwt_lift` (`Depth=512`) and `ith_bpc_walk` reached the end of global
routing too, with setup met (+375, +563.8, +206.7 and +2.9 ps), and are not
in the default list yet. None of these eight has been taken through detailed
routing to its end.

Earlier attempts failed for want of memory and time. The first two stopped in
clock tree synthesis and global routing under a load near 50, with hold
failures after CTS that the hold repair of the second attempt cleared. The
third and fourth reached the end of global routing with setup and hold met,
and detailed routing was stopped for memory beside the whole-top synthesis,
on one thread at 8.3 GB by 30 % of its first iteration.

### Blocks laid out by sub-unit

ith_specdwt, ith_hdwt, ith_vdwt and ith_bpc stay far above 40,000 cells at
every legal context count, because their lanes, levels and arrays are package
constants. Fewer contexts even make ith_hdwt larger, because each lifting
state RAM of its line engine drops to 128 x 32 and is kept in flops. The
counts are from the synth step of the flow (`synth_stat.txt`).

| block | cells at `NumCtx=4` | cells at `NumCtx=1` |
| --- | ---: | ---: |
| ith_specdwt | 163,595 | 161,542 |
| ith_hdwt | 155,486 | 361,743 |
| ith_vdwt | 379,956 | 330,618 |
| ith_bpc | 590,005 | not run, because `NumCtx` only reaches an assertion |

Each of these blocks is therefore covered by its sub-units. A sub-unit keeps
the parameters its block gives it at four contexts, and one that is still
above 40,000 cells is split again into its own sub-units. The table lists
each block down to pieces under 40,000 cells, with the cells of one instance
from the synth step of that piece alone. Only the rows with a run were laid
out. The logic that a block keeps in its own module (admission, readers,
arbiters, FIFOs) belongs to no sub-unit, so no block is covered whole.

| block | sub-unit and parameters | instances | cells | run |
| --- | --- | ---: | ---: | --- |
| ith_specdwt | ith_specdwt_level | 5 | 12,474 | `ith_specdwt_level` |
| | ith_specdwt_store, `Depth=1024` (8 `fakeregfile_128x64`) | 1 | 929 | |
| | ith_specdwt_store, `Depth=512` (4 `fakeregfile_128x64`) | 1 | 597 | |
| | ith_specdwt_store, `Depth=256`, 45,979 cells, by its two banks (ith_ram_1r1w, 128 x 32 in flops) | 2 | 22,094 | |
| | ith_specdwt_store, `Depth=128` | 1 | 25,429 | |
| | ith_specdwt_store, `Depth=64` | 1 | 12,940 | |
| ith_hdwt | ith_hdwt_lift, `Depth=512` (20 `fakeregfile_128x64`) | 2 | 26,656 | |
| | ith_hdwt_drain, `NumCtx=4`, `NumEntries=192`, `FifoDepth=256` (196 `fakeregfile_128x64`) | 1 | 26,934 | |
| | ith_hdwt_strip, `NumCtx=4`, 60,018 cells, by its lanes (ith_hdwt_lift, `Depth=768`, 30 `fakeregfile_128x64`) | 2 | 27,512 | |
| ith_vdwt | ith_vdwt_share, `NumCtx=4` | 1 | 2,937 | |
| | ith_vdwt_read, `NumCtx=4` (5 `fakeregfile_64x64`) | 1 | 6,500 | |
| | ith_vdwt_v1, `NumCtx=4`, 114,033 cells, and its lanes (ith_hdwt_lift, `Depth=32`, 54,528 cells) by their lifting steps (ith_hdwt_step) | 2 x 10 | 3,521 | |
| | the same lanes by their state RAMs (ith_ram_1r1w, 32 x 32 in flops) | 2 x 5 | 5,537 | |
| | ith_vdwt_v23, `NumCtx=4`, 173,035 cells, and its lanes (ith_hdwt_lift, `Depth=64`, 82,689 cells) by their lifting steps (ith_hdwt_step) | 2 x 10 | 3,521 | |
| | the same lanes by their state RAMs (ith_ram_1r1w, 64 x 32 in flops) | 2 x 5 | 10,810 | |
| | ith_vdwt_write, `NumCtx=4` (320 `fakeregfile_128x64`) | 1 | 74,485 | none, see below |
| ith_bpc | ith_bpc_banks (16 `fakeram7_2048x39`) | 8 | 1,340 | |
| | ith_bpc_walk (16 `fakeregfile_128x64`) | 8 | 21,192 | |
| | ith_bpc_emit | 8 | 1,374 | |
| | ith_bpc_dist | 8 | 4,647 | |
| | ith_bpc_close, 42,703 cells, by ith_bpc_classes | 8 | 7,185 | |
| | ith_bpc_close by ith_bpc_report (32 `fakeregfile_128x64`) | 8 | 14,639 | |
| | ith_bpc_close by ith_bpc_store (7 `fakeregfile_32x46`) | 8 | 11,461 | |
| | ith_bpc_close by ith_bpc_burst | 8 | 14,002 | |

The ith_hdwt_step row is the one at its default constants (the first predict
step of the 9/7 filter). A lane holds ten steps, six lifting and four scaling,
and the sizes of the others were not measured one by one. ith_vdwt_write has
49,656 cells at two contexts and 49,215 at one (160 macros each), so no size
brings it under 40,000 cells. Its sub-units are the RAM wrappers of its group
buffers and five FIFOs, and it was not split further. One lane of ith_bpc
(ith_bpc_lane) has 73,071 cells.

## Gate-level check

`make gate` (`dv/gate/README.md`) simulates the synth step's netlists of
ith_csr (34,011 cells), ith_ingest (72,486 cells, 184 macros) and ith_mem
(106,649 cells) from X through reset in Icarus. Every control output that the
payload top takes from them was known on each of the 32 clocks after reset.
The packet test runs on a reduced payload top, the same RTL with the sizes of
`ith_pkg` set by defines (`VERILOG_DEFINES` in the synth step). It is
synthesized with `gate.mk`, which includes `config.mk` and adds
`SYNTH_HIERARCHICAL=1` (as for the whole top), `ABC_AREA=1`,
`SYNTH_REPEATABLE_BUILD=1` and `ITH_MAX_FLOP_BITS=0`, so the product's settings
stay in `config.mk` alone. The last puts every array behind a RAM wrapper into
macros (655 of them). Yosys took 41 min 43 s with a peak of 3.73 GB, and the
whole synth step 42 min 53 s with a peak of 4.81 GB when OpenROAD read the
netlist. The netlist has 1,322,563 cells. Icarus simulates it with each gate
written as a primitive from its Liberty function, because the vendor cell
models would need about 14 GB. In both packet cases its packet equals the
model's, with no unknown control output after reset. On the current RTL,
`make gate` ran from start to end in 57 minutes and passed, with a reduced top
of 1,242,933 cells synthesized in 25 minutes.
