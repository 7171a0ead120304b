# Synthesis and layout on ASAP7

Every unit, the two tops and the layout runs go through the OpenROAD flow
scripts (ORFS) on the asap7 platform. Synthesis is the flow's synth step,
with `SYNTH_HDL_FRONTEND = slang` and `SYNTH_ARGS = -noabc`, so Yosys does no
generic abc pass and the flow's own abc pass maps the logic to the RVT cells
of the slow library. OpenSTA then times the netlist at the slow corner. All
runs share `config.mk` and `constraint.sdc`, and the unit is picked by
`DESIGN_NAME`. Its file list is `rtl/<DESIGN_NAME>.f` unless `ITH_LIST` names
another.

```
make synth                    # every unit's file list in rtl/
make synth-ith_mem            # one unit
make synth-top                # ith_payload_top and ith_archive_top whole, hierarchical
make pnr PNR_RUNS=ith_sched_ctx1,ith_jobq_ctx2   # layout runs of the list in scripts/pnr.sh
```

## Constraints

The clock is `clk_i` at 1,739 ps (575 MHz). Every port is timed against a
virtual clock, `core_clock_io`, which stands for the clock as the registers
of a neighbouring unit see it. It has the same period and a source latency of
300 ps, the insertion delay that the tree of `ith_jobq_ctx2` (25,095 cells,
12 RAM macros) had at WC, 271 ps at its macros and up to 351 ps at its flops.
A path to or from a neighbour's flop then sees that flop's own clock delay,
as it does in the chip. The latency must be source latency, because the flow
propagates every clock after clock tree synthesis and a propagated clock
drops its network latency. Until the tree is built, our own clock carries the same
300 ps as ideal latency, so a port path sees the same latency at both ends in
synthesis, placement and the flow's repair before clock tree synthesis.

| item | value |
| --- | --- |
| clock | `core_clock` on `clk_i`, 1,739 ps, 300 ps ideal latency until the tree is built |
| virtual clock | `core_clock_io`, 1,739 ps, 300 ps source latency |
| input delay | max 347.8 ps (20 % of the period), min -100 ps, on every input including `rst_ni` |
| output delay | max 347.8 ps, min 100 ps |
| corners | WC: SS, 0.63 V, 100 C. BC: FF, 0.77 V, 25 C (`CORNER = WC`, `CORNERS = WC BC`) |

The minimum delays put the earliest change of an output and the earliest
arrival that an input assumes at the same time, 200 ps after the edge of
`clk_i`. A path from one unit's flop to a neighbour's flop then has at least
the hold slack of the output check plus that of the input check, so two
units that each meet hold also meet it when joined. The time is set for BC,
where the latency above, a WC figure, is too late. At BC the tree of
ith_jobq reached its flops 187 to 236 ps after `clk_i`, and a flop clocked
at 187 ps changes its output from about 200 ps. An output then needs hold
delay only behind a flop clocked earlier than that, which is every flop of a
small unit with a short tree, and an input needs it in front of a flop
clocked later than about 190 ps. OpenSTA has one latency for both corners,
so at WC, where the trees reach 270 to 350 ps, the same budgets ask an input
for up to about 150 ps of delay, and the repairs add it. `rst_ni` is
constrained like any other input, since the parent drives it from a reset
copy of its own for each unit, a flop on the same tree.

`sta -exit syn/port_hold.tcl` checks this at BC with two DFFHQNx1 flops
(`port_hold.v`) clocked at 190 and 236 ps. Alone against `constraint.sdc`,
the output of the first has +17.1 ps of hold slack and the input of the second
-45.2 ps, which that unit's hold repair must mend. Joined without port
budgets, the path has -24.3 ps, no less than the sum. The script fails when
the joined slack is below the sum.

There is one timing exception. Recovery and removal checks on the
asynchronous reset pins are cut until placement is done, because the reset is
a single unbuffered net until placement buffers it, and its delay means
nothing before then. The layout flow removes the cut before clock tree
synthesis (`pnr_reset.tcl`), and `ITH_TIME_RESET=1` removes it from any other
run. Every data pin is timed, including the few that read `rst_ni` as data.

Synthesis models no wire. Delays come from cell pin loads alone, and nets are
not buffered beyond what abc inserts, so a net that drives many macro pins
shows a slow edge that the layout flow would repair. Because a port path
carries the same latency at both ends before clock tree synthesis, its setup
slack in synthesis is the same as when the port delays were referred to the
ideal clock edge. `make synth-ith_csr` gives +602.0 ps on the same path with
either SDC.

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
| ith_hdwt | `u_hdwt.u_drain.g_bank[*]` | 768 x 32 | 32 | write-combining buffer, one bank per position bits 2 and 0 and rotated band | 6 `fakeregfile_128x64` | a ring of 96 entries per context, two words of an entry per bank |
| ith_hdwt | `u_hdwt.u_drain.u_unit_fifo` | 256 x 34 | 1 | finished segment buffer rows waiting for their write request | 2 `fakeregfile_128x64` | 256 set in the RTL |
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
| ith_rda | `u_rda.u_fetch.u_buffer` | 128 x 256 | 1 | RD table beats read ahead for the walk | 4 `fakeregfile_128x64` | 16 bursts of 8 beats |
| ith_pack | `u_pack.u_stream.u_walk.u_records` | 2,048 x 77 | 1 | group record kept from the sizing to the writing pass | 32 `fakeregfile_128x64` | one per group at W 2,048 (256 columns of 8 rows) |
| ith_pack | `u_pack.u_stream.u_walk.u_lengths.g_bank[*].u_store` | 2,048 x 20 | 4 | codeword lengths of the sizing pass, one after another, in four banks by the top address bits | 16 `fakeregfile_128x64` | four lengths per group at W 2,048 |
| ith_pack | `u_pack.u_stream.u_fetch.u_beats` | 64 x 256 | 1 | length-table beats on their way to the fetch stage | 4 `fakeregfile_64x64` | 64 beats of read credit |
| ith_pack | `u_pack.u_stream.u_read.u_data` | 128 x 256 | 1 | coded-store beats on their way to the aligner | 4 `fakeregfile_128x64` | 128 beats of read credit |
| ith_pack | `u_pack.u_stream.u_keep.u_beats` | 32 x 256 | 1 | packet table of the sizing pass, kept for the writing pass | 6 `fakeregfile_32x46` | tables of up to 32 beats |

| unit | bits | macros |
| --- | ---: | ---: |
| ith_ingest | 754,816 | 184 |
| ith_specdwt | 72,192 | 16 |
| ith_hdwt | 1,232,960 | 304 |
| ith_vdwt | 2,653,024 | 331 |
| ith_treeprep | 180,352 | 25 |
| ith_bpc | 12,181,760 | 568 |
| ith_mqc (eight) | 133,824 | 72 |
| ith_rda | 444,160 | 71 |
| ith_pack | 378,880 | 110 |
| total | 18,031,968 | 1,681 |

The macro counts agree with the unit synthesis runs below. Two kinds of array
are not in the table. The state table of `ith_mqc_table` (64 x 65, 4,160 bits
per coder) is a constant table that stays in logic. Register arrays that are
indexed only by constants or loop variables are not inferred as memories and
were not counted.

## Unit synthesis

Each unit gets a summary line, for example

```
ith_mem: 76850 cells, worst setup slack 518.1 ps, worst path wr_req_valid_i[4] -> u_wr.pending_q[23]$_DFF_PN0_/D
```

then its count of RAM macros and failing endpoints, and the slack after
`sized.tcl` has run `repair_design` on the netlist. Without placement that
resizes drivers for slew and load and inserts no buffer, so a net with
hundreds of sinks stays slow in both figures. The run fails if any unit fails
to synthesize or has a negative setup slack in either figure, once every unit
has been reported. Four units run at a time (`SYNTH_PARALLEL`). The largest,
ith_bpc, takes 42 minutes of Yosys at a peak of 7.5 GB. The flow's own files go under `build/synth/<unit>/`, next to
`setup_paths.rpt` (the 20 worst setup paths), `hold_paths.rpt`,
`violators.rpt` and `failing.txt` (one line per failing setup endpoint, worst
first), with `sized_` versions of the setup reports.

All figures are from the WC corner with an ideal clock and no wire model, on
each unit at its own default parameters, which are the payload top's. Cells
count every instance in the netlist, RAM macros and tie cells included. The
fakeram Liberty files have one characterization (0.7 V, 25 C), which is used
at both corners. Every row is from one run of plain `make synth` on a clean
copy of the repository at commit d5e0b5d, with ith_mem hierarchical and the
rest flat, except the ith_mem row. Every unit passed, and the run took 59
minutes beside layout runs. ith_mem changed after that run (its read and
write sides register the BIL flags), and its row is from `make synth-ith_mem`
at commit 77459a2.

| unit | cells | RAM macros | worst setup slack (ps) | after sizing (ps) | worst path |
| --- | ---: | ---: | ---: | ---: | --- |
| ith_csr | 34,564 | 0 | 541.7 | 541.7 | `packet_valid_i` -> `u_stats.packets_q[63]` |
| ith_ingest | 93,101 | 184 | 215.4 | 215.4 | `geom_i[81]` -> `u_stage_rd.g_bank[1]` macro `ren_in` |
| ith_mem | 121,180 | 0 | 245.0 | 245.0 | `u_wr/g_front[6].u_front/head_o[39]` -> `u_wr/issued_q[17]` |
| ith_mqc | 50,122 | 9 | 453.3 | 453.3 | `op_i[21]` -> `u_interval.fwd_wb_q` |
| ith_specdwt | 163,595 | 16 | 597.3 | 597.3 | `geom_i[58]` -> `geo_q[240]` |
| ith_treeprep | 79,828 | 25 | 377.2 | 377.2 | `u_beat_fifo.u_stage.rd_ptr_q` -> `u_map.band_buf_q[1153]` |
| ith_sched | 77,565 | 0 | 179.4 | 179.4 | `u_estimate.error_ctx_o[1]` -> `u_dispatch.u_pick.deficit_q[4]` |
| ith_rda | 91,604 | 71 | 64.5 | 64.5 | `u_hull.sel_q[29]` -> `u_hull.bin_q[58]` |
| ith_bpc | 665,113 | 600 | 155.1 | 155.1 | `gen_lane[4].u_lane.u_walk.rem_q[9]` -> `gen_lane[4].u_lane.u_walk.u_word_fifo.mem_q[0][7]` |
| ith_pack | 122,147 | 110 | 257.9 | 398.9 | `u_stream.u_walk.read_addr_q[1]` -> itself |
| ith_hdwt | 157,266 | 304 | 320.2 | 320.2 | `g_lane[1].u_lift.u_alpha.k_q[14]` -> `g_lane[1].u_lift.u_alpha.p0_q[27]` |
| ith_vdwt | 379,223 | 331 | 230.5 | 230.5 | `share_lending_i` -> `u_share.bucket_q[23]` |
| ith_jobq | 84,644 | 48 | 355.4 | 355.4 | `g_queue[0].u_queue.phase_q[0]` -> `g_queue[0].u_queue.written_q[31]` |

The ith_jobq row is the archive variant's job queue unit alone at its eight
queues. Run with `SYNTH_HIERARCHICAL=1`, as inside the whole top, ith_specdwt
had 162,251 cells and +680.3 ps on an earlier version.

ith_mem is synthesized with `SYNTH_HIERARCHICAL=1`, which `config.mk` sets
for it. Flat, abc merges ith_mem_arb with the quota flags in front of it and
the count updates behind it, which hides the grant path that the whole
payload top sees. Flat, the unit has 117,001 cells and +384.4 ps.

ith_ingest failed this check before sizing (-90.0 ps at 10 endpoints) until
each staging bank counted its own write address. The arrival count of the
staging ring drove the address pins of all its macros, and abc's unsized
inverter on that net slowed the count's compare with the tile on its way to
the bank read enables.

One lane and its coder were synthesized together, in a wrapper of the two run
with `SYNTH_HIERARCHICAL=1` as they sit in the whole top (ith_bpc_lane
driving the op port of ith_mqc, the byte and length ports back). The pair has
141,988 cells and 84 RAM macros and meets setup with +11.6 ps, also after
sizing, which leaves less than the 10 % of the period that wires will take.
That path stays in the lane, from the area check (`u_lane.careful_cw_q[1]`)
to the store's beat FIFO (`u_lane.u_close.u_store.u_beat_fifo.mem_q`). The
worst path through the op port into the coder's interval stage has +267.6 ps.
It does not start at the rate cap's coded-bit count, because the cap's
compares with that count (about 480 ps of logic) are registered beside it.
The wrapper is not kept in the repository.

ith_rda passes with less than the 10 % of the period (174 ps) that wires
will take in layout, at +64.5 ps in the hull's selection.

## Whole tops

`make synth-top` synthesizes `ith_payload_top` and `ith_archive_top`, each in
one run with `SYNTH_HIERARCHICAL=1`, so that abc maps each large module on
its own. A flat run did not finish in the memory the machine had beside other
work.

### ith_payload_top

`SYNTH_HIERARCHICAL=1 scripts/synth.sh ith_payload_top` was last run on the
RTL of commit db9649c, alone on the machine apart from simulation builds. It
fails setup at 1,739 ps. Yosys took 1 h 38 min with a peak of 9.2 GB (the
ODB step 9.9 GB), and sizing 20 minutes.

| figure | value |
| --- | --- |
| cells | 2,537,546, of which 1,713 RAM macros |
| area | 1.204 mm2 |
| worst setup slack | -168.1 ps, `u_mem/u_wr` `stage_q[6]` -> `issued_q[16]`, 708 failing endpoints |
| after sizing (`sized.tcl`, 1,522 instances resized) | -168.1 ps on the same path, 708 failing endpoints |

Of the 708 endpoints, 660 are in `u_mem/u_wr` and 20 in `u_mem/u_rd`. The
path runs from a context's staging count through the subtract and compare
of the quota parts, the eligibility of every client, the weighted arbiter
and the grant back into the counts and the fronts' next checks. The other
28 cross from each lane's rate cap (`u_rate/bits_q`, compared with the
limit) into the first stage of its arithmetic coder (`u_interval`, -125.5
ps worst). Both paths are inside one unit or cross a boundary without a
register, and the unit runs above did not show them. The rate cap now
registers its compares, and one lane joined to its coder meets setup (Unit
synthesis above). Hold is reported
(`hold_paths.rpt`) but not judged, because before clock tree synthesis it
means little.

### ith_archive_top

The last run of `SYNTH_HIERARCHICAL=1 scripts/synth.sh ith_archive_top` was
made before ith_sched registered the free bytes of the rings, and it failed
setup. Yosys and sizing together took 1 h 58 min with a peak of 12.0 GB, with
no other synthesis or layout on the machine.

| figure | value |
| --- | --- |
| cells | 2,844,151, of which 2,489 RAM macros |
| worst setup slack | -4,619.8 ps, `u_ring_room` `ring_free_o[96]` -> ith_sched `u_room/room_q[4]` |
| failing setup endpoints | 2,549 |
| after sizing (`sized.tcl`) | -689.7 ps, `u_ring_room` `ring_free_o[96]` -> ith_sched `u_room/alloc_room_q[5]`, 29 failing endpoints |

After sizing, 16 of the 29 failing endpoints were the room registers of
ith_sched (`room_q`, `alloc_room_q`), which took the free space of all eight
contexts' job buffers (`ring_free_o`) in one clock. In the archive core every
`ring_free_o` bit comes from one merged flop, so that flop drove the compares
of all eight contexts. The payload top has four contexts and meets this path.
The others are ith_sched's share adjust (-26.2 ps), the slot counters of
ith_vdwt (-19.9 ps to -11.0 ps) and ith_rda's segment table from ith_sched's
pack pointer (-8.1 ps).

ith_sched now registers `ring_free_i` (`u_room/ring_free_q`) before any
compare, takes the head's need from its registered needs, and drives
`pack_room_o` from a flop. The whole top has not been synthesized again. The
change was measured with the unit flow on ith_sched alone at eight contexts and
on a wrapper that holds ith_sched_ring (`Archive=1`) and ith_sched at eight
contexts. The wrapper is not kept in the repository.

| run | before the register stage | with it | worst path with it |
| --- | --- | --- | --- |
| ith_sched_ring and ith_sched, eight contexts | -645.4 ps after sizing | +17.3 ps | `charge_ctx_o` -> `u_share/adjust_q` |
| ith_sched alone, eight contexts | +83.4 ps | +39.3 ps | |

The wrapper passes with less than the 174 ps that wires will take in layout,
and its worst path is now the share adjust, which also failed in the whole
top.

## Layout

`make pnr` runs `scripts/pnr.sh`, which takes each run through the whole flow
(synth to finish) with `pnr.mk` and then prints one line per run from
`pnr_report.sh`. Runs go side by side, `NUM_CORES` threads each (2 by
default) and as many runs as the machine has threads for (`PNR_PARALLEL`).
Memory sets the real limit, because the detailed router of a 40,000-cell run
holds 10 to 15 GB. Each run goes to global routing with 4 GB set aside and
then through routing with the peak that its last run measured (the table in
`pnr.sh`), and a step waits until its figure fits in the memory that was
free when `make pnr` started (`PNR_MEMORY_GB`). The run's time in the report
leaves out that waiting. `PNR_RUNS` picks runs of the list by name, as in `make
pnr PNR_RUNS=ith_sched_ctx1`. A run is written `NAME:UNIT:PARAMS:LIST:DEFINES`.
The parameters go to the unit's top, the list names a file list under `rtl/`
other than the unit's own, and the defines set the package sizes that
`ith_pkg` reads (`ITH_NUM_PORTS`, `ITH_NUM_LANES`, `ITH_MAX_WIDTH`,
`ITH_MAX_BANDS`), as the reduced top of the gate-level check does.

A unit is laid out whole, with its own top logic and internal paths, at a
size that routes in about an hour and a half. Where the product's size is
too large, the run reduces the unit's parameters or the package sizes. The
RAM flop limit stays at 4,096 bits, so a smaller width or band count can turn
a macro array into flops and make the unit larger, not smaller. Only a unit
that no legal size brings to about 60,000 cells is laid out by sub-units.

`pnr.mk` includes `config.mk` and adds the floorplan and two hooks.

| setting | value |
| --- | --- |
| core utilization | 40 % (`CORE_UTILIZATION`), square core, 2 um margin, except the runs that `pnr.mk` gives a core of their own, each with its reason (ith_mem_window_ctx2, ith_bpc_banks, ith_pack_table, ith_pack_plan, ith_pack_setup, ith_vdwt_write_ctx2) |
| placement density | 0.60 |
| macro halo | 4 um left and right, 2 um above and below (`MACRO_PLACE_HALO`, in `config.mk`), placed by the flow's macro placer |
| corners | WC and BC in every step, so repair sees both |
| hold margin | 40 ps (`HOLD_SLACK_MARGIN`), 60 ps for `ith_sched_ctx1`, in the repairs after clock tree synthesis and after global routing |
| hold buffers | no cap (`pnr_hold_cap.tcl` sets `-max_buffer_percent 100` in both repairs) |
| `PRE_CTS_TCL` | `pnr_cts.tcl` runs `pnr_reset.tcl`, which removes the reset recovery and removal cut, and `pnr_hold_cap.tcl` |
| `PRE_GLOBAL_ROUTE_TCL` | `pnr_hold_cap.tcl` |
| `POST_FINAL_REPORT_TCL` | `pnr_corners.tcl` writes `6_summary.rpt` and `6_clock_latency.rpt` |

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

The hold repairs after clock tree synthesis and global routing work on
estimated wires, and the extracted layout of the final report has less hold
slack than they saw. With a margin of 20 ps, ith_treeprep_issue and
ith_specdwt_level lost 12.7 and 22.0 ps at BC between the repair after
global routing and the final report, and the second failed hold by 1.8 ps,
so both repairs aim 40 ps above zero. At 40 ps, ith_mqc_cw12 still lost
28.4 ps and ends at +11.9 ps. At outputs, ith_mem_wr_ctx2 lost at least 35.8
ps and ends at +4.2 ps, ith_csr lost at least 37.7 ps and ends at +2.3 ps, and
ith_sched_ctx1 lost at least 42.2 ps and fails by 2.2 ps.

A small unit has a short tree (43 to 52 ps at BC in ith_treeprep_issue), so
its outputs leave long before the 200 ps of the output budget and each needs
more than 100 ps of hold buffers at BC. With a 40 ps margin, ith_treeprep_issue
reached the resizer's cap of 20 % of the instances after 383 buffers and the
repair after global routing stopped the flow (`RSZ-0060`). Both repairs
therefore run without the cap.

`6_summary.rpt` is written on the extracted layout of the final report. It
holds the worst setup and hold slack of each corner, the cells without fillers
and taps, and the signal nets of two or more pins that have no wire.
`pnr_report.sh` adds the router's violation count from `5_route_drc.rpt`, the
run time and the peak memory of the run's largest process. A missing report
or line fails the run, and so does an unrouted net, a DRC violation or a
negative slack at either corner. `6_clock_latency.rpt` gives the insertion
delay of the tree at each corner.

### Runs

The list of `scripts/pnr.sh` holds one run per unit, or per sub-unit of the
units listed further below. The cells are those of the synth step of the run
(`synth_stat.txt`), macros included.

| run | unit and sizes | cells |
| --- | --- | ---: |
| `ith_csr` | ith_csr as it stands | 34,223 |
| `ith_ingest_ctx1` | ith_ingest, `NumCtx=1` (one port, 58 `fakeregfile_128x64`) | 34,528 |
| `ith_jobq_ctx2` | ith_jobq, `NumCtx=2` (two of its eight queues, 12 `fakeregfile_32x46`) | 25,095 |
| `ith_mqc_cw12` | ith_mqc, `NumCw=12` (12 of its 24 codewords) | 32,248 |
| `ith_sched_ctx1` | ith_sched, `NumCtx=1` | 27,711 |
| `ith_mem_rd_ctx2`, `ith_mem_window_ctx2`, `ith_mem_wr_ctx2` | the read side, firewall limits and write side of ith_mem at `NumCtx=2` | 32,750, 5,598, 41,173 |
| `ith_rda_hull` | hull stage of ith_rda, whole (35 `fakeregfile_128x64`) | 48,822 |
| `ith_rda_fin`, `ith_rda_hist`, `ith_rda_write`, `ith_rda_walk`, `ith_rda_fetch` | stages of ith_rda | 11,391, 4,301, 2,320, 6,519, 14,487 |
| `ith_pack_setup`, `ith_pack_ring` | the first and last stage of ith_pack | 7,112, 26,496 |
| `ith_pack_walk`, `ith_pack_fetch`, `ith_pack_table`, `ith_pack_bits`, `ith_pack_keep`, `ith_pack_plan`, `ith_pack_read`, `ith_pack_align` | the stages of ith_pack_stream | 14,712, 12,776, 2,800, 3,664, 2,487, 4,193, 4,083, 7,569 |
| `ith_treeprep_map` | map stage of ith_treeprep, whole (20 `fakeregfile_128x64`) | 63,068 |
| `ith_treeprep_issue` | stage of ith_treeprep | 1,141 |
| `ith_specdwt_level`, `ith_specdwt_store_d128` | a level engine of ith_specdwt, and its store at `Depth=128` | 12,474, 25,429 |
| `ith_hdwt_lift_d512` | lane of the line engine of ith_hdwt | 26,656 |
| `ith_hdwt_drain` | write-combining drain of ith_hdwt at the sizes ith_hdwt gives it, `NumCtx=4`, `NumEntries=384` (96 entries a context), `FifoDepth=256` | 33,154 |
| `ith_vdwt_share` | share counters of ith_vdwt, `NumCtx=4` | 2,937 |
| `ith_vdwt_read` | strip reader of ith_vdwt, `NumCtx=4` | 6,244 |
| `ith_vdwt_write_ctx2` | group buffers and writer of ith_vdwt, `NumCtx=2` (160 `fakeregfile_128x64`) | 49,656 |
| `ith_bpc_banks` | the two node banks of an ith_bpc lane (16 `fakeram7_2048x39`) | 1,340 |
| `ith_bpc_walk` | walker of an ith_bpc lane | 21,192 |
| `ith_bpc_emit` | bin emitter of an ith_bpc lane | 1,374 |
| `ith_bpc_rate` | rate cap of an ith_bpc lane | 8,654 |
| `ith_bpc_dist` | distortion sums of an ith_bpc lane | 4,647 |
| `ith_bpc_classes`, `ith_bpc_report`, `ith_bpc_store`, `ith_bpc_burst` | pieces of the close stage of an ith_bpc lane (the report 32 `fakeregfile_128x64`, the store 7 `fakeregfile_32x46`) | 7,185, 14,639, 11,461, 14,002 |

A smaller size had to be found for four units. ith_jobq at one queue has
15,635 cells, but two queues keep the arbitration between them. ith_sched has
41,490 cells at two contexts, and 36,232 at two contexts with two lanes, a
width of 512 and 64 bands, so its size is in its contexts. ith_mqc at six
codewords has 36,320 cells, more than at twelve, because its context and link
tables fall under the flop limit. ith_ingest has 43,332 cells at two ports.

ith_vdwt_write keeps two jobs at `NumCtx=2`. Its job index is then one bit wide, as
at `NumCtx=1` (49,215 cells), so each group buffer RAM holds 512 words (A) and
128 words (B) instead of 1,024 and 256, and the 64 write ports, the bank
registers and the read-out are those of the product. No parameter or package
size reduces ith_rda_hull or ith_treeprep_map, whose datapaths are set by the
rate, distortion and block widths. With the package sizes of the gate-level
top they still have 48,520 and 61,447 cells, so both are laid out whole at
the product's size. The same holds for ith_pack_stream, which has 83,048
cells at `ITH_MAX_WIDTH=512`, so it is laid out by its eight stages.

### Results

Each row is one run of `make pnr PNR_RUNS=<run> NUM_CORES=<threads>`, from a
copy of the repository at the version of this file. The rows of ith_csr,
ith_ingest, ith_mem and ith_sched were run on the RTL of commit cd4cf97, and
the ith_rda rows at commit 4136fb1, whose RTL is that of 901ebd8. The
ith_specdwt_store_d128 and ith_hdwt_lift_d512 rows were run on
the RTL of commit db9649c, the ith_bpc_rate row at commit 1c6b0e5, whose RTL is
that of b6983f5, the ith_mqc_cw12, ith_specdwt_level and
ith_treeprep_issue rows at commits bb5745e, c9b7efb and 31df779, and the
ith_vdwt_read row at commit b6983f5. The ith_bpc_emit and ith_bpc_dist rows were
run at commit dc5bb93, whose RTL is that of b6983f5. Setup
and hold are the worst slacks of `6_summary.rpt` on the extracted layout, the
DRC count is that of `5_route_drc.rpt`, and the time and peak memory are those
of the run (`seconds.txt`, `peak_kb.txt`), on a machine shared with simulation
builds and the whole-top synthesis.

Ten of these runs were not laid out again on the RTL of commit b6983f5,
because their layout input is the same there as at the commit they ran on.
They are ith_mqc_cw12, ith_specdwt_level, ith_treeprep_issue,
ith_mem_window_ctx2 (run at commit 2a313d7, whose RTL is that of cd4cf97),
the five ith_rda runs and ith_specdwt_store_d128. Each was synthesized twice
with the flow's `synth` target, called as `scripts/pnr.sh` calls it
(`DESIGN_CONFIG=syn/pnr.mk` with the run's nickname, parameters and file
list), once in a checkout of its own commit and once at b6983f5. For
ith_rda_fin, for example, in each checkout:

```
make -C /opt/orfs/flow DESIGN_CONFIG=$PWD/syn/pnr.mk DESIGN_NAME=ith_rda_fin \
  DESIGN_NICKNAME=ith_rda_fin WORK_HOME=<build> ITH_LIST=$PWD/rtl/ith_rda.f \
  VERILOG_TOP_PARAMS= VERILOG_DEFINES= synth vars
sed -E 's/\(\* src = "[^"]*" \*\) ?//g' <build>/results/asap7/ith_rda_fin/base/1_2_yosys.v
```

The two `1_2_yosys.v` are equal once the `src` attributes are removed, and
`1_synth.sdc` and `1_2_yosys.sdc` are equal as written. The settings that
`vars` writes (`objects/asap7/<run>/base/vars.sh`) are the same in both,
apart from the paths of the checkout and the build folder. After bb5745e,
c9b7efb and 31df779, `pnr.mk` gained the 25 % core of ith_mem_window_ctx2,
after 2a313d7 the 60 ps hold margin of ith_sched_ctx1 and new comments, and
it has not changed since 4136fb1. `config.mk`, `constraint.sdc`,
`filelist.sh`, the RAM wrappers and the hook scripts have not changed since
any of them. Where the RTL of these runs differs from b6983f5, the change is
in `ith_pkg.sv` and, for ith_mem_window_ctx2, in the read and write sides of
ith_mem, and none of it reaches their netlists. The ith_rda runs were
synthesized at 901ebd8, whose `rtl/`, `syn/` and `scripts/` are those of
4136fb1. The ith_mqc_cw12, ith_specdwt_level and ith_treeprep_issue netlists
are also the same at commit cd4cf97. The changes after b6983f5 (the staging write
addresses of ith_ingest, the BIL flags of ith_mem_rd and ith_mem_wr, per-run
blocks in `pnr.mk` and ith_mem's hierarchical synthesis in `config.mk`) reach
none of these runs. ith_treeprep_issue was also run again to the end on this
RTL with the new `pnr.sh` and gave the same figures.

| run | threads | cells after layout | nets unrouted | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | wall time | peak memory | result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `ith_mqc_cw12` | 4 | 37,440 | 0 of 37,286 | 0 | +91.8 | +82.6 | +592.2 | +11.9 | 30 min 13 s | 12.5 GB | passed |
| `ith_specdwt_level` | 4 | 13,325 | 0 of 13,333 | 0 | +428.8 | +74.2 | +795.8 | +19.0 | 7 min 45 s | 4.8 GB | passed |
| `ith_treeprep_issue` | 4 | 2,156 | 0 of 2,292 | 0 | +463.5 | +104.5 | +812.1 | +31.1 | 2 min 3 s | 1.8 GB | passed |
| `ith_mem_window_ctx2` | 2 | 13,332 | 0 of 13,988 | 0 | +411.3 | +66.1 | +762.7 | +18.0 | 12 min 30 s | 4.0 GB | passed |
| `ith_ingest_ctx1` | 4 | | | | | | | | 39 min 4 s | 22.5 GB | killed for memory in detailed routing |
| `ith_mem_rd_ctx2` | 4 | | | | | | | | 20 min 34 s | 10.2 GB | killed for memory in detailed routing |
| `ith_mem_rd_ctx2`, from the global routing above | 2 | 37,050 | 0 of 39,147 | 0 | +200.5 | +84.5 | +683.0 | +3.3 | 33 min 39 s from global routing | 10.6 GB | passed |
| `ith_mem_wr_ctx2` | 4 | 47,491 | 0 of 51,359 | 0 | +151.9 | +88.0 | +755.3 | +4.2 | 36 min 38 s | 14.2 GB | passed |
| `ith_sched_ctx1` | 4 | 33,600 | 0 of 33,815 | 0 | +54.9 | +76.9 | +605.9 | -2.2 | 25 min 55 s | 9.5 GB | failed, BC hold |
| `ith_sched_ctx1`, 60 ps hold margin | 2 | 36,018 | 0 of 36,233 | 0 | +56.4 | +112.0 | +579.3 | +24.0 | 30 min 47 s from placement | 9.3 GB | passed |
| `ith_csr` | 4 | 44,053 | 0 of 44,263 | 0 | +29.0 | +84.5 | +588.7 | +2.3 | 30 min 35 s | 12.9 GB | passed |
| `ith_rda_fin` | 2 | 14,904 | 0 of 15,235 | 0 | +0.4 | +70.5 | +590.0 | +10.3 | 38 min 18 s | 4.4 GB | passed |
| `ith_rda_hist` | 2 | 8,752 | 0 of 9,804 | 0 | +413.4 | +77.4 | +759.7 | +41.0 | 45 min 22 s | 7.0 GB | passed |
| `ith_rda_write` | 2 | 5,912 | 0 of 6,188 | 0 | +644.3 | +55.0 | +865.6 | +22.5 | 15 min 21 s | 2.0 GB | passed |
| `ith_rda_walk` | 2 | 7,745 | 0 of 8,045 | 0 | +346.0 | +81.4 | +832.1 | +8.2 | 15 min 45 s | 2.8 GB | passed |
| `ith_rda_fetch` | 2 | 16,230 | 0 of 16,708 | 0 | +32.9 | +60.3 | +621.1 | +7.4 | 37 min 47 s | 5.6 GB | passed |
| `ith_bpc_rate` | 2, 4 from global routing | 10,960 | 0 of 11,021 | 0 | +114.3 | +65.9 | +654.6 | +17.8 | 43 min 32 s | 4.7 GB | passed |
| `ith_specdwt_store_d128` | 2 | 24,057 | 0 of 23,936 | 0 | +431.3 | +98.0 | +787.2 | +10.5 | 75 min 31 s | 7.7 GB | passed |
| `ith_hdwt_lift_d512` | 2 | | | | | | | | 71 min 48 s | 12.4 GB | killed for memory in detailed routing |
| `ith_hdwt_drain` | 2 | | | | | | | | about 49 min to global routing | 1.6 GB | failed, BC hold after clock tree synthesis, stopped in global routing |
| `ith_vdwt_read` | 4 | 9,641 | 0 of 10,248 | 0 | +29.6 | +74.7 | +633.2 | +8.5 | 27 min 22 s | 6.5 GB | passed |
| `ith_bpc_emit` | 4 | 1,879 | 0 of 1,942 | 0 | +634.0 | +103.6 | +893.5 | +23.1 | 6 min 53 s | 1.8 GB | passed |
| `ith_bpc_walk` | 4 | | | | | | | | 78 min 48 s | 12.9 GB | killed for memory in detailed routing |
| `ith_bpc_dist` | 4 | 5,839 | 0 of 5,854 | 0 | +556.0 | +68.9 | +868.1 | +16.5 | 13 min 28 s | 3.0 GB | passed |
| `ith_vdwt_share` | 2, 4 from global routing | 3,614 | 0 of 3,671 | 0 | +243.1 | +86.9 | +695.4 | +21.8 | 17 min 14 s | 4.2 GB | passed |

Detailed routing took 20 min 56 s of the ith_mqc_cw12 run and set its peak
memory. Clock tree synthesis inserted 1,672 hold buffers for 1,781 endpoints.
Its tree reached the flops and RAM clocks 217 to 277 ps after `clk_i` at WC
and 128 to 167 ps at BC. Its worst hold path at BC is the output
`flush_done_o`, which the repair after global routing had left with at least
40 ps.

At a 20 ps hold margin, ith_specdwt_level failed hold at BC by 1.8 ps at the
output `h_o[4]`, whose flop is clocked 90.7 ps after `clk_i` at BC. Its tree
reached the flops 81 to 104 ps after `clk_i` at BC and 145 to 189 ps at WC.

At the default 40 % core, ith_mem_window_ctx2 stopped in global routing
(`GRT-0116`) with four gcells of M2 and M3 one track over, next to the output
pins. Its 640 limit outputs come from flops and missed hold by up to 61.3 ps
before the repair after clock tree synthesis, which delayed each of them by
about 100 ps and took the core from 48 % to 71 % utilization. In the 25 %
core the same repair ends at 44 %. Its tree reached the flops 118 to 155 ps
after `clk_i` at WC and 62 to 89 ps at BC, and its worst hold path at BC is
the output `limit_o[126]`.

Detailed routing took 24 min 59 s of the ith_mem_wr_ctx2 run and set its peak
memory. Its tree reached the flops 214 to 258 ps after `clk_i` at WC and 130
to 159 ps at BC. The worst setup path at WC runs from `u_addr.occupancy_q` to
`g_front[1].u_front.check_limit_q`, and the worst hold path at BC is the
output `m_axi_wvalid_o` from `u_wbeat.count_o`, which the repair after
global routing had left with at least 40 ps.

ith_sched_ctx1 fails hold at BC by 2.2 ps at the output `vdwt_job_o[16]`. Its
flop `u_seg.vdwt_job_o[16]` is clocked 112.4 ps after `clk_i` at BC and drives
the port through one hold buffer, an inverter and the output buffer. The
repair after global routing added 1,330 hold buffers and left every endpoint
with at least 40 ps on the estimated wires, so this output lost at least 42.2
ps to extraction, more than the margin. Setup is met at both corners, with
+54.9 ps at WC from the input `lane_enable_i[2]` to
`u_dispatch.least_node_q[106]`. Its tree reached the flops 175 to 214 ps after
`clk_i` at WC and 105 to 131 ps at BC. With a 60 ps hold margin, taken on
from the placement of that run, it passes, with +24.0 ps at BC at the output
`vdwt_job_o[8]`.

Detailed routing took 19 min 49 s of the ith_csr run and set its peak memory.
Its worst setup check at WC is the recovery of `words_q[1336]` from `rst_ni`
(+29.0 ps). Its worst hold path at BC is the output `layout_o[307]`, whose
flop is clocked 134.6 ps after `clk_i`, and the repair after global routing
had left it with at least 40 ps. Its tree reached the flops 211 to 255 ps
after `clk_i` at WC and 126 to 157 ps at BC.

The RTL of ith_csr, ith_mem_rd, ith_mem_wr and ith_sched has changed since
commit cd4cf97, and the rows of `ith_csr`, `ith_mem_rd_ctx2`,
`ith_mem_wr_ctx2` and `ith_sched_ctx1` above have not been repeated to the
end on the current RTL. On the RTL of commit b6983f5 the four runs reached
the end of global routing (`grt` target, two threads) with the figures
below. Taken to the end on four threads, `ith_csr` failed setup at WC by
2.5 ps on the recovery of `u_ctx.segcfg_o[175]` from `rst_ni`, through the
chain of buffers that placement builds on the reset net (44,217 cells, 0 of
44,438 nets unrouted, 0 DRC, WC hold +84.1 ps, BC setup +520.2 ps, BC hold
+6.1 ps, 12.9 GB).

| run | cells (synth step) | WC setup after global routing (ps) | worst setup path |
| --- | ---: | ---: | --- |
| `ith_csr` | 34,564 | +4.6 | recovery of `u_axil.awaddr_q[13]` from `rst_ni` |
| `ith_mem_rd_ctx2` | 32,598 | +9.4 | `bil_i[1]` -> `g_track[4].u_track.wr_ptr_q[4]` |
| `ith_mem_wr_ctx2` | 41,340 | -21.7 (54 endpoints) | `bil_i[1]` -> `g_track[6].u_track.mem_q[30][5]` |
| `ith_sched_ctx1` | 26,459 | +21.0 | `u_estimate.estimate_o[0]` -> `u_estimate.estimate_o[15]` |

Both ith_mem sides took the BIL flag straight from `bil_i` into the
eligibility of every client, so the grant path started at the input budget
instead of a flop. Each side now registers its own copy of the flag, and
ith_mem passes the compare that its own flop used to take, which keeps
ith_mem cycle-exact. The two ith_mem runs have not been made on that RTL.

ith_rda_fin meets setup at WC by only 0.4 ps, on the path from the input
`grp_i[715]`, after its 347.8 ps budget, through 26 cells of the step
arithmetic to `base_q[31]`. Its worst hold path at BC is the output
`stack_raddr_o[2]`. Clock tree synthesis inserted 1,705 hold buffers and the
repair after global routing 510 more. The tree reached the flops 151 to 183 ps after `clk_i` at
WC and 84 to 107 ps at BC. Detailed routing took 26 min 15 s and set the
peak memory.

In ith_rda_hist the worst setup path at WC runs without a register from the
input `scan_seg_i[0]` to the output `scan_count_o[1]`, and the worst hold
path at BC is internal (`hist_step_q[18]` to `hist_write_step_q[18]`).
Its tree reached the 32 macros and the flops 204 to 270 ps after `clk_i` at
WC and 125 to 176 ps at BC. Detailed routing took 36 min 6 s and set the
peak memory.

ith_rda_walk has the shortest tree of the ith_rda runs, 113 to 129 ps after
`clk_i` at WC and 62 to 72 ps at BC. Its worst hold path at BC is the
output `grp_ready_o` from `u_supply_jobs.count_o[0]` (+8.2 ps), which the
repair after global routing had left with at least 40 ps on the estimated
wires.

In ith_rda_fetch the worst setup path at WC runs from the input
`rd_data_i[205]` to the FIFO word `u_ext_work.mem_q[16][12]` (+32.9 ps), and
the worst hold path at BC is the output `arrived_o[6]` straight from its own
flop (+7.4 ps). The repair after global routing had left every endpoint
with at least 40 ps, so that output lost about 33 ps to extraction. Clock
tree synthesis inserted 1,118 hold buffers and that repair 85 more. The tree
reached the four macros and the flops 164 to 217 ps after `clk_i` at WC and
110 to 128 ps at BC. Detailed routing took 25 min 9 s and set the peak
memory.

The four macros of ith_bpc_rate hold the context table of its copy of the
coder's interval stage. Placement buffers the reset net while its recovery
is still cut, and it built a chain of eight BUFx5 buffers, each driving
about 60 flops and the next buffer, which takes 1.3 ns at WC. Global routing
then left +0.4 ps on the recovery of `u_interval.ctx_valid_q[310]` from
`rst_ni`, so the run aims its setup repairs 50 ps above zero
(`SETUP_SLACK_MARGIN` in `pnr.mk`), which rebuilds that chain. Global
routing then ended with +72.5 ps on the same check, and the extracted layout
has +114.3 ps at WC, on the recovery of `u_interval.a_q[242]` from `rst_ni`.
The run went to global routing on two threads in 15 min 39 s and on from
there on four threads in 27 min 53 s.

ith_bpc_walk, at commit b6983f5, was stopped by the kernel's out-of-memory
killer in its sixth routing iteration, with 4 violations left. Its router
held 9 to 10 GB through the first five and reached 12.9 GB in the sixth.
Global routing had ended with +13.6 ps on the recovery of
`word_flags_q[311]` from `rst_ni`, through a reset chain like that of
ith_bpc_rate. It must be started again with at least 14 GB available.

The ith_bpc runs went to global routing on two threads and on four from
there, which the threads column gives.

ith_bpc_close was first laid out whole. Its router held 15.1 GB a third of
the way through its first iteration, with 2,922 violations, and was stopped,
so the stage is laid out by its four pieces (ith_bpc_classes, _report,
_store and _burst), which have not run yet. Its global routing had ended
with +7.5 ps on a reset recovery and +11.9 ps from `back_init_i` through the
store into its beat FIFO.

The 16 macros of ith_bpc_banks are 98 % of its area. In a square core at 40
% utilization, 372 um wide, its router held 15 GB halfway through its first
iteration and was stopped. The run now has a core of 60 % with an aspect
ratio of 1.5, which holds two rows of eight macros, and its detailed routing
has not run yet. Its global routing ended with +1.4 ps of WC setup at a
macro address pin. That path runs from `fill_sel_i` through about 30 hold
buffers, which the repair after clock tree synthesis inserted when the
worst hold slack at the macros' data pins was -483 ps at BC.

At `Depth=128` both banks of ith_specdwt_store stay in flops (128 x 32 each),
so the run has no macro. Its worst setup path at WC runs from `rsel_q` to the
output `rd_w0_o[25]` (+431.3 ps), and its worst hold path at BC is the output
`rd_w1_o[25]` from the read register of bank 1 (+10.5 ps). Clock tree
synthesis inserted 13 hold buffers and the repair after global routing 99
more. The tree reached the flops 177 to 206 ps after `clk_i` at WC and 104 to
123 ps at BC. Detailed routing took 63 min 12 s and set the peak memory.

ith_hdwt_lift_d512 was stopped by the kernel's out-of-memory killer after 47
minutes of detailed routing, at 12.4 GB, in the router's second iteration
with 1,788 violations left at 80 % of it. That is about 0.47 GB per 1,000
cells of the synth step, well above the other runs on two threads. Clock
tree synthesis had inserted 5,025 hold buffers for 4,521 endpoints and the
repair after global routing 81 more, and global routing ended with +207.4 ps
of setup slack at WC. It must be started again with at least 17 GB available.

Taken again to global routing on the RTL of commit b6983f5, ith_hdwt_lift_d512
gave the same figures, and global routing used only 8.5 % of the routing
resources, with no overflow on any layer. The 20 macros stand in four rows of
columns 16.3 um apart. In four places (in `g_state[0]` and `g_state[2]` and
twice in `g_state[1]`) two macros turn their pin sides to each other, so
about 420 pins share one 8 um channel with 4 um of rows, together with tie
cells of the unused data and write mask pins (2,418 in the layout) and
the hold buffers of the macro inputs. These channels are the likely cause of
the router's memory, since nothing else in the layout is crowded, but no
routing run has checked it. A
wider halo on the pin side or a macro placement that never pairs two pin sides
should mend it, and the halo is a shared setting of `config.mk`. Neither has
been tried, and the run has not been routed since.

ith_hdwt_drain has 194 macros, which set a die of 385 um a side at the 40 %
core (macros with their halos take 119,336 of its 145,015 um2), and the
macro placer needed 17 minutes. The tree then reached flops such as
`bank_re_q[29]` 640 ps after `clk_i` at BC, of which 273 ps lie before the root of the register
tree (a long wire from the clock pin and three delay buffers that match it
to the macro tree). Each of the 1,408 inputs of the bank write ports drives
six macro pins and arrives 200 ps after `clk_i` at BC, so it needs about
500 ps of hold delay. The repair after clock tree synthesis inserted about
66,600 hold buffers (59,791 cells before it, 126,869 after) and stopped with
-478.9 ps of hold slack at `g_bank[10]` `wen_in`, with -12.7 ps of setup
slack at WC on `seg_flushed_valid_o`. The run was stopped in global routing.
A smaller die or a shorter tree is needed before the run can pass, and its
router would need far more than the 10 GB budgeted for it, so it has no
floorplan block of its own yet.

ith_vdwt_read was taken to global routing on two threads and routed on four.
Its worst setup path at WC runs from the input `lines_i[3]` through the burst
length and the room check of the data FIFO into `rd_outstanding_q[3]`
(+29.6 ps), and its worst hold path at BC is the output `data_o[80]` from the
output stage of that FIFO (+8.5 ps). Clock tree synthesis inserted 1,616 hold
buffers for 648 endpoints and the repair after global routing 433 more. The
tree reached the five macros and the flops 140 to 195 ps after `clk_i` at WC
and 86 to 117 ps at BC. Detailed routing took 18 min 38 s and set the peak
memory, 6.5 GB for 9,641 cells, far above the 0.3 GB per 1,000 cells of the
runs without macros.

ith_ingest_ctx1 and ith_mem_rd_ctx2 were stopped by the kernel's
out-of-memory killer in detailed routing, on four threads beside simulation
builds on a machine of 23 GB. The router of ith_ingest_ctx1 held 20.8 GB
after its first iteration (12,501 violations) and was killed in its third,
with 906 violations left. ith_mem_rd_ctx2 was killed at 10.2 GB during the
first. Global routing had finished in both, with hold repaired to 40 ps on
the estimated wires and a WC setup slack of +168.4 ps in ith_mem_rd_ctx2 but
only +2.7 ps in ith_ingest_ctx1, which the extracted layout may not keep. That
path runs from the input `geom_i[13]` to the read enable of a staging RAM of
`u_stage_rd`. Finished from its global routing on two threads, ith_mem_rd_ctx2 passed
(row above), and its router held 10.5 GB in its second iteration, as much as
on four. Fewer threads therefore do not help, and ith_ingest_ctx1, whose
router needs about 21 GB, must run with the machine to itself. It has not
been run again.

ith_vdwt_share ran on the RTL of commit 963cfaa, to global routing on two
threads and from there on four. Its tree reached the flops 105 to 123 ps
after `clk_i` at WC. The wall time is the sum of the flow's steps, without
the wait for memory between them.

The other new runs of the list have not passed. Their figures after global
routing, on the RTL of commit 963cfaa, are below. None has been taken to
detailed routing.

| run | figures after global routing (WC) |
| --- | --- |
| `ith_rda_hull` | setup -51.6 ps (TNS -1,192.6 ps), from `sel_q[36]` through the slope bin to `bin_q[34]`, and the reset recovery of `redo_rate_q[176]` as bad, behind a chain of 14 hold buffers on `rst_ni` and seven placement buffers in series |
| `ith_pack_walk` | setup -707.7 ps (TNS -2,386.6 ps), from a macro of `u_lengths` bank 3 through logic to the output `req_o[55]`, with 608 ps of wire after the macro in a core sized for 96 macros. BC hold -43.1 ps into a macro of the same bank |
| `ith_pack_plan`, `ith_pack_table` | setup -8.7 ps and -7.9 ps |
| `ith_pack_ring`, `ith_pack_fetch`, `ith_pack_align`, `ith_pack_bits` | setup met, +126.8, +101.3, +82.4 and +181.6 ps |

ith_pack_keep and ith_pack_read stopped in macro placement (`MPL-0040`, and
`MPL-0004` for the four macros of `u_data` in ith_pack_read), whose cores are
too small for their macro clusters at 40 %. ith_pack_setup and
ith_vdwt_write_ctx2 have not run again with their larger cores, and
ith_treeprep_map has not been run. The routers of ith_rda_hull,
ith_vdwt_write_ctx2 and ith_treeprep_map will need about 15, 18 and 19 GB.

### Units laid out by sub-unit

No legal size brings these units to about 60,000 cells, so each is laid out
by the sub-units below, each from its unit's file list at the parameters its
unit gives it. A sub-unit that is itself larger is split again. The cells are
those of one instance from the synth step of that piece alone
(`synth_stat.txt`), and only the rows with a run are in the list of
`scripts/pnr.sh`. The logic that a unit keeps in its own module belongs to no
sub-unit, so none of these units is covered whole. The table says what is left
out.

| unit | smallest size found | sub-unit and parameters | instances | cells | run |
| --- | --- | --- | ---: | ---: | --- |
| ith_mem | more than the 79,521 cells of its three sides at `NumCtx=2` | ith_mem_rd, `NumCtx=2` | 1 | 32,750 | `ith_mem_rd_ctx2` |
| | | ith_mem_window, `NumCtx=2` | 1 | 5,598 | `ith_mem_window_ctx2` |
| | | ith_mem_wr, `NumCtx=2` | 1 | 41,173 | `ith_mem_wr_ctx2` |
| | | left out: store bases, job-queue windows, port checks and the error merge | | | |
| ith_rda | 77,423 cells at `NumCtx=2`, 81,573 with the gate-level package sizes | ith_rda_hull | 1 | 48,822 | `ith_rda_hull` |
| | | ith_rda_fin | 1 | 11,391 | `ith_rda_fin` |
| | | ith_rda_hist | 1 | 4,301 | `ith_rda_hist` |
| | | ith_rda_write | 1 | 2,320 | `ith_rda_write` |
| | | ith_rda_walk | 1 | 6,519 | `ith_rda_walk` |
| | | ith_rda_fetch (4 `fakeregfile_128x64`) | 1 | 14,487 | `ith_rda_fetch` |
| | | left out: the segment table and the scan stage | | | |
| ith_pack | 93,716 cells, 113,940 with the gate-level package sizes | ith_pack_setup | 1 | 6,862 | `ith_pack_setup` |
| | | ith_pack_stream, 87,743 cells (83,048 at `ITH_MAX_WIDTH=512`), by its stages | | | |
| | | ith_pack_walk (96 `fakeregfile_128x64`) | 1 | 14,712 | `ith_pack_walk` |
| | | ith_pack_fetch (4 `fakeregfile_64x64`) | 1 | 12,776 | `ith_pack_fetch` |
| | | ith_pack_table | 1 | 2,800 | `ith_pack_table` |
| | | ith_pack_bits | 1 | 3,664 | `ith_pack_bits` |
| | | ith_pack_keep (6 `fakeregfile_32x46`) | 1 | 2,487 | `ith_pack_keep` |
| | | ith_pack_plan | 1 | 4,193 | `ith_pack_plan` |
| | | ith_pack_read (4 `fakeregfile_128x64`) | 1 | 4,083 | `ith_pack_read` |
| | | ith_pack_align | 1 | 7,569 | `ith_pack_align` |
| | | ith_pack_ring | 1 | 26,496 | `ith_pack_ring` |
| | | left out: the top's own control, and in ith_pack_stream the item queue, the two register slices and the portion FIFO | | | |
| ith_treeprep | 79,828 cells, 72,869 with the gate-level package sizes (`NumCtx` reaches only an assertion) | ith_treeprep_map | 1 | 63,068 | `ith_treeprep_map` |
| | | ith_treeprep_issue | 1 | 1,141 | `ith_treeprep_issue` |
| | | left out: the job slots, band requests and the two FIFOs | | | |
| ith_specdwt | 161,542 cells at `NumCtx=1` | ith_specdwt_level | 5 | 12,474 | `ith_specdwt_level` |
| | | ith_specdwt_store, `Depth=1024` (8 `fakeregfile_128x64`) | 1 | 929 | |
| | | ith_specdwt_store, `Depth=512` (4 `fakeregfile_128x64`) | 1 | 597 | |
| | | ith_specdwt_store, `Depth=256`, 45,979 cells, by its two banks (ith_ram_1r1w, 128 x 32 in flops) | 2 | 22,094 | |
| | | ith_specdwt_store, `Depth=128` | 1 | 25,429 | `ith_specdwt_store_d128` |
| | | ith_specdwt_store, `Depth=64` | 1 | 12,940 | |
| ith_hdwt | 155,486 cells at `NumCtx=4` (361,743 at `NumCtx=1`, where its state RAMs fall into flops) | ith_hdwt_lift, `Depth=512` (20 `fakeregfile_128x64`) | 2 | 26,656 | `ith_hdwt_lift_d512` |
| | | ith_hdwt_drain, `NumCtx=4`, `NumEntries=384`, `FifoDepth=256` (194 `fakeregfile_128x64`) | 1 | 33,154 | `ith_hdwt_drain` |
| | | ith_hdwt_strip, `NumCtx=4`, 60,018 cells, by its lanes (ith_hdwt_lift, `Depth=768`, 30 `fakeregfile_128x64`) | 2 | 27,512 | |
| ith_vdwt | 330,618 cells at `NumCtx=1` | ith_vdwt_share, `NumCtx=4` | 1 | 2,937 | `ith_vdwt_share` |
| | | ith_vdwt_read, `NumCtx=4` (5 `fakeregfile_64x64`) | 1 | 6,244 | `ith_vdwt_read` |
| | | ith_vdwt_v1, `NumCtx=4`, 114,033 cells, its lanes (ith_hdwt_lift, `Depth=32`, 54,528 cells) by their lifting steps (ith_hdwt_step) | 2 x 10 | 3,521 | |
| | | the same lanes by their state RAMs (ith_ram_1r1w, 32 x 32 in flops) | 2 x 5 | 5,537 | |
| | | ith_vdwt_v23, `NumCtx=4`, 173,035 cells, its lanes (ith_hdwt_lift, `Depth=64`, 82,689 cells) by their lifting steps | 2 x 10 | 3,521 | |
| | | the same lanes by their state RAMs (ith_ram_1r1w, 64 x 32 in flops) | 2 x 5 | 10,810 | |
| | | ith_vdwt_write, `NumCtx=2` (160 `fakeregfile_128x64`), 74,485 cells at `NumCtx=4` | 1 | 49,656 | `ith_vdwt_write_ctx2` |
| ith_bpc | 590,005 cells (`NumCtx` reaches only an assertion), one lane (ith_bpc_lane) 73,071 | ith_bpc_banks (16 `fakeram7_2048x39`) | 8 | 1,340 | `ith_bpc_banks` |
| | | ith_bpc_walk (16 `fakeregfile_128x64`) | 8 | 21,192 | `ith_bpc_walk` |
| | | ith_bpc_rate (4 `fakeregfile_128x64`) | 8 | 8,654 | `ith_bpc_rate` |
| | | ith_bpc_emit | 8 | 1,374 | `ith_bpc_emit` |
| | | ith_bpc_dist | 8 | 4,647 | `ith_bpc_dist` |
| | | ith_bpc_close, 42,860 cells, by ith_bpc_classes | 8 | 7,185 | `ith_bpc_classes` |
| | | ith_bpc_close by ith_bpc_report (32 `fakeregfile_128x64`) | 8 | 14,639 | `ith_bpc_report` |
| | | ith_bpc_close by ith_bpc_store (7 `fakeregfile_32x46`) | 8 | 11,461 | `ith_bpc_store` |
| | | ith_bpc_close by ith_bpc_burst | 8 | 14,002 | `ith_bpc_burst` |
| | | left out: each lane's group and chunk control (ith_bpc_lane outside its sub-units) and the close stage's own control, the top's fill registers, cutoff and done merges and write lock | | | |

The ith_hdwt_step row is the step at its default constants (the first predict
step of the 9/7 filter). A lane holds ten steps, six lifting and four scaling,
and the others were not measured one by one. ith_vdwt_write is laid out at
`NumCtx=2` and ith_treeprep_map whole, because neither has sub-units other
than its RAM wrappers and FIFOs. The package sizes of the gate-level top were not
tried on ith_specdwt, ith_hdwt, ith_vdwt and ith_bpc. ith_specdwt has one
level engine of 12,474 cells for each of the five levels of `MaxLs`, which
has no define, and ith_hdwt has two lanes fixed in its RTL.

### Runs on the earlier setup

The runs below were made before the port delays were referred to the virtual
clock (old SDC, port delays against the ideal edge), without the hold margin,
and with the resizer's cap on hold buffers lifted from 20 % of the instances
to 100 % (60 % for ith_vdwt_read). None of them reached the cap. Each was
taken to the flow's `grt` target from a copy of the repository and finished by
its default target later, with the same flow settings as `make pnr` (four
threads). Their figures are from `6_summary.rpt` and `5_route_drc.rpt` as
above. The RTL of ith_csr and ith_mem_window has changed since, and
`ith_csr` and `ith_mem_window_ctx2` were run again on the current setup and
the RTL of commit cd4cf97 (see Results). The RTL of ith_pack has changed as
well, and its stages have runs of their own on the current setup. The RTL of
every other run is that of this version.

| run | cells after layout | nets unrouted | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | detailed routing | peak memory |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `ith_csr` | 44,896 | 0 of 45,106 | 0 | +6.0 | +76.2 | +707.4 | +28.8 | 1 h 48 min | 14.2 GB |
| `ith_mqc_cw12` | 36,264 | 0 of 36,115 | 0 | +6.7 | +69.7 | +746.6 | +19.6 | 49 min | 12.8 GB |
| `ith_mem_window_ctx2` | 8,062 | 0 of 8,720 | 0 | +779.4 | +10.6 | +1,110.3 | +20.6 | 10 min | 3.5 GB |
| `ith_pack_bits` | 4,395 | 0 of 4,403 | 0 | +521.2 | +14.7 | +971.7 | +25.7 | 8 min | 2.8 GB |
| `ith_pack_portions` | 4,764 | 0 of 4,754 | 0 | +391.3 | +12.4 | +921.7 | +26.4 | 9 min | 3.4 GB |
| `ith_pack_read` | 6,441 | 0 of 6,994 | 0 | +616.8 | +31.5 | +889.3 | -6.1 | 24 min | 3.4 GB |
| `ith_pack_setup` | 9,426 | 0 of 9,408 | 0 | +621.9 | +12.7 | +1,033.6 | +20.1 | 21 min with finish | not recorded |
| `ith_pack_table` | 2,984 | 0 of 3,185 | 0 | +224.7 | +6.5 | +772.6 | +18.9 | 5 min | 4.2 GB |
| `ith_rda_hist` | 9,236 | 0 of 10,284 | 0 | +217.1 | +60.2 | +704.5 | +26.4 | 51 min | 8.2 GB |
| `ith_rda_write` | 4,097 | 0 of 4,374 | 0 | +779.5 | +6.2 | +1,107.8 | +21.0 | 16 min | 3.6 GB |
| `ith_specdwt_level` | 12,696 | 0 of 12,704 | 0 | +608.8 | +46.7 | +1,084.8 | +22.6 | 25 min | 5.2 GB |
| `ith_treeprep_issue` | 1,358 | 0 of 1,494 | 0 | +677.8 | +9.9 | +883.2 | +28.8 | 4 min | 1.8 GB |

The ith_csr and ith_mqc_cw12 runs used a 2 um macro halo (neither has a
macro), ith_specdwt_level and ith_treeprep_issue the default hold buffer cap.
ith_pack_table had a core of 15 % utilization, because its 1,651 ports
outnumbered the pin slots of a 40 % core. The ith_pack_bits, _portions, _read
and _table runs are stages of `ith_pack_stream`, which is laid out by its
stages on the current setup. ith_pack_read fails hold at BC by 6.1 ps, from
`u_data.wr_ptr_q` to the write address of a RAM macro of `u_data`, whose clock comes 59 ps after the
flop's through a leaf buffer that drives four macro clock pins over a long
wire. The hold margin of the current setup is meant for that case.

These runs reached the end of global routing on the earlier setup and were
not taken further there. `ith_ingest_ctx1`, `ith_sched_ctx1`, `ith_rda_fin`,
`ith_specdwt_store_d128` and `ith_vdwt_read` were run again on the current setup and later RTL
(see Results), where ith_rda_fin passes with +0.4 ps of WC setup. The failing path of ith_pack_plan
runs between ports that its block joins without a register, so the 20 %
budget at each end does not hold inside the block. ith_pack_walk, with the
2 um halo, stopped in clock tree synthesis, where detailed placement could not
place 248 of the 3,705 hold buffers among its 48 macros (`DPL-0036`).

| run | figures after global routing (WC) |
| --- | --- |
| `ith_ingest_ctx1` | setup -16.0 ps (TNS -36.1 ps) on the recovery of `u_port.u_frame.remain_q[21]` from `rst_ni`, no hold violation |
| `ith_jobq_ctx2` | setup -3.3 ps on the recovery of `u_queue.written_q[28]` from `rst_ni`, hold met |
| `ith_sched_ctx1` | setup +18.8 ps, no hold violation |
| `ith_pack_fetch`, `ith_pack_align`, `ith_pack_ring`, `ith_pack_items` | setup and hold met, worst setup slack +7.6 ps (ith_pack_fetch) and more |
| `ith_pack_plan` | setup -40.8 ps from `item_i` to `item_ready_o` |
| `ith_vdwt_read` (`NumCtx=4`) | setup +375 ps |
| `ith_hdwt_lift_d512` (`Depth=512`) | setup +206.7 ps |
| `ith_bpc_walk` | setup +2.9 ps |

The recovery failures of ith_ingest and ith_jobq came from the old reference
of `rst_ni` to the ideal edge. Its 50 ps minimum delay against flops clocked
150 to 200 ps later (and RAMs up to 543 ps later, in ith_ingest) needed a
chain of hold buffers for removal, and at WC that chain and the reset tree no
longer fit after the 348 ps maximum delay. On the current setup, global
routing of ith_ingest_ctx1 ends with +13.8 ps on its worst recovery check, at
`g_port[0].u_port.last_seg_num_o[13]`.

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
