# Ithaca-HSIC

Ithaca-HSIC is an on-board hyperspectral image compressor for four concurrent
pushbroom streams of up to 2,048 pixels by 256 bands at 16 bits. Each 64-line
segment goes through a 3D anisotropic wavelet transform, is coded group by group
(8 by 8 pixels in all bands) by a list-free set-partitioning coder and an
arithmetic coder on eight lanes, and is cut to its budget by a slope threshold
before it is written to the stream's ring in memory. The block runs in one
575 MHz clock on ASAP7 and takes one sample per clock in aggregate. The same
core also comes as an archive variant, `ith_archive_top`, which recompresses
cubes from memory to memory for eight descriptor job queues.

```
 sensor ports (4 x AXI4-Stream)                         AXI4-Lite    irq
        |                                                    |        ^
   +----v-----+   +---------+   +----------+            +----v----+   |
   | ingest   |-->| specdwt |-->| hdwt     |            |  csr    |---+
   | framing, |   | spectral|   | line eng.|            +----+----+
   | flags    |   | lifting |   | strip eng|<--+             |
   +----+-----+   +---------+   +----+-----+   |        +----v----+
        |                            |         |        |  sched  | lifecycle,
        |                  segment   |    +----+----+   +----+----+ dispatch
        |                  buffer    |    |  vdwt   |        |
        |                            |    +----+----+        |
        |                            |  coefficient store    |
        |                            |         |             |
        |                       +----v---------v----+   +----v-----+
        |                       |       mem         |<--| treeprep |
        +---------------------->| AXI4 master 256b  |   +----+-----+
                                | regions, firewall |        | nodes
                                | quota, arbitration|   +----v-----+   +-----+
                                +--^-----^-----^----+   | bpc x 8  |<->| mqc |x8
                                   |     |     |        +----+-----+   +-----+
                                   |     |  +--+--+          | cutoffs
                                   |     |  | rda |<---------+
                                   |     |  +--+--+
                                   |   +-+-----v+
                                   +---|  pack  |  rings
                                       +--------+
```

The specification is in `doc/`: `interface.rst` (ports, registers, packets,
memory layout, errors and resets), `algorithm.rst` (transform, tree, coder,
arithmetic coder, allocation) and `design_review.rst` (the review findings and
what covers them). Software sees the block through `sw/include/ith_regs.h`.

## Features

Both tops are built on one core, `ith_core`, with the thirteen units below.
The payload top uses twelve of them and the archive top adds ith_jobq.
Streams go end to end through the payload top, one at a time and four at once,
in BIP and BIL. The packets in the rings equal the reference model's byte for
byte, and the model decodes them again. The archive top runs jobs from eight
queues in the same way, and its job buffers and completion records equal the
model's.

| unit | function |
| --- | --- |
| ith_ingest | four sensor ports with their FIFOs, framing, short and long lines, dropout and overrun closure, saturation and stuck-column counts, BIL input through a staging store in memory; in the archive variant the ports are fed by the job queues |
| ith_specdwt | 5/3 and 9/7 spectral lifting for NB 1 to 256 and Ls 0 to 5, one beat a cycle |
| ith_hdwt | level-1 line engine with per-band state and write combining into one burst a segment buffer row, strip engine for H2 and H3 |
| ith_vdwt | V1 to V3 over column strips, partial segments by row fold, contexts interleaved strip by strip and served by weight |
| ith_mem | AXI4 master with IDs per unit, firewall, per-context quota, weighted arbitration, 32 bursts in flight per direction |
| ith_treeprep | group loading with up to eight groups in flight, rounding, descendant and grand-descendant maps at two nodes a cycle |
| ith_bpc | eight list-free set-partitioning lanes with subtree skipping, distortion and length tables, cutoff reports, the coded-store area stop |
| ith_mqc | arithmetic coder, one bin a cycle, terminated lengths resolved after the cutoff |
| ith_rda | rate-distortion hull at one cutoff a clock, slope histogram, threshold, fill in group order, quality layers |
| ith_pack | header, group table, resolution and quality order, ROI tier, stubs, ring writes; job-buffer output in the archive variant |
| ith_sched | segment lifecycle, group dispatch by deficit-weighted round robin with strict-share token buckets (the default) or lending, drains with epochs |
| ith_csr | register map, shadow set with COMMIT, layout at enable, error log, interrupt; queue registers and ABORT in the archive variant |
| ith_jobq | archive variant only: descriptor fetch and checks, cube reads into ingest, completion records, abort with the skip of pending entries |

The reference model in `dv/model/` encodes and decodes segments (full decode,
reduced resolution, quality layers, ROI tier) and computes MAD, MAE, RRMSE,
F-lambda and Q(x,y) as defined in "Compression des images hyperspectrales et son
impact sur la qualité des données" (E. Christophe, 2006), section 2.1. It also
builds the archive variant's descriptors, job buffers and completion records.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, with a `.f` file list per unit, `ith_core.f` for the core, and `ith_payload_top.f` and `ith_archive_top.f` for the two variants |
| `dv/model/` | the Python reference model (encoder, decoder, cube generator, quality criteria) and its tests |
| `dv/unit/` | unit testbenches, each with the independent Python generator of its expected values |
| `dv/common/` | testbench components shared by benches (AXI4 memory model) |
| `dv/formal/` | the SymbiYosys proofs, each with its harness |
| `dv/gate/` | the gate-level checks |
| `dv/mutants/` | the mutant table and the list of units whose mutants run |
| `dv/coverage/` | the coverage exclusions, each with its reason |
| `doc/` | specification |
| `syn/` | synthesis and layout setup |
| `sw/` | the register header |
| `scripts/` | the scripts behind the make targets |

## Running

The checks need Verilator 5, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, and Python 3.11 with NumPy and pytest. Synthesis and
layout also need the OpenROAD flow scripts with the asap7 platform
(`FLOW_HOME`), and `make gate` needs Icarus Verilog.

CI calls `.ci/run`. It installs the Python packages, checks that the tools are
present, and runs lint, `make test COVERAGE=1` (the test suite built with
coverage, which gives the test results and the coverage figures from one run),
elab, formal and mutants side by side, the mutants at a lower priority. In
the test step every bench is built once, and the runs of `dv/tests.list` go
longest first. The long four-stream and archive share runs of
`dv/coverage/plain.list` run on a second build without coverage, because they
reach no point that the other runs miss. A failing run listed in
`dv/known_failures.list` is reported as a known issue only when every failure
line of its log matches a row of that run and every row matches a line. Any
other failure fails the step.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` |
| `make test` | every run of `dv/tests.list`, the model's tests and the register header check; with `COVERAGE=1` the same suite with coverage, as CI runs it |
| `make coverage` | the same suite with every run built for line and cover-point coverage, the runs of `dv/coverage/plain.list` too; the totals of lines and branches must reach 90% and every cover point must be hit |
| `make elab` | Yosys reads both tops and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make mutants` | the rows of `dv/mutants/table.tsv` for the units of `dv/mutants/units.list`, each against its bench |
| `make test-unit-NAME SEED=N` | one bench at one seed (a named test runs as `SIM_ARGS=+test=TEST scripts/run_unit.sh NAME SEED`) |
| `make test-model` | the model's tests alone |
| `make test-regs` | the register header check alone |
| `make test-streams-large` | the four-stream throughput test at W up to 256 and NB up to 64, outside CI |
| `make synth`, `make synth-ith_UNIT` | ASAP7 synthesis and slow-corner timing of every unit or of one, outside CI (`syn/README.md`) |
| `make synth-top` | `ith_payload_top` and `ith_archive_top` synthesized whole, hierarchical, one after the other, outside CI (about two hours and 9 GB each) |
| `make pnr` | layout runs of the list in `scripts/pnr.sh`, one per unit or sub-unit, `PNR_RUNS` for a subset, outside CI (`syn/README.md`) |
| `make gate` | the reset X check of the synthesized units that drive the top's control outputs, and the packet test of a reduced top, outside CI (`dv/gate/README.md`) |

Every four-stream run of the top bench prints an occupancy table and the
stage times of every segment. With `+group_trace` in `SIM_ARGS` it also prints
the dispatch, load, bank hand-over, coding and report cycles of every lane
group (`dv/README.md`).

## Measured results

Each figure was printed by the run or target named beside it. A run is given
as in `dv/tests.list` (bench, seed, `+test=` name), and every such run is part
of `make test`. A local run was made once, by hand, and is not repeated by any
target. Targets and use cases are numbered as in the project's requirements.
The synthesis and layout figures are detailed in `syn/README.md`.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| packets equal to the model, one stream | every single-stream run of bench `top` passes apart from the runs of Known issues | all | `make test`, the single-stream runs of bench `top` |
| lossless round trip of the RTL's packets decoded by the model | every sample exact in every passing lossless test, NB 1 to 242, Ls 0 to 5, Lxy 0 to 3, H 0 to 8 and 63 | bit exact (use case 2) | `make test`, bench `top` (`check_packets.py`) |
| 9/7 segment size, W 32, NB 8 | 4,095 of 4,096 bytes (99.98%) at 2.0 bpppb, 2,047 of 2,048 (99.95%) at 1.0 bpppb | 97% to 100% (target 3) | `top 1 +test=lossy_97_2bpppb`, `top 1 +test=lossy_97_1bpppb` |
| segment size against budget, model | 99.34% to 99.98% over 10 cases | 97% to 100% (target 3) | `make test-model` (`test_rate_fill`) |
| segment size against budget at the table's caps, RTL | the three-endmember mixture with a stuck column and saturated pixels: W 16, NB 32, Ls 3, Lxy 3 8,179 of 8,192 bytes (99.8%) at 2.0 and 4,096 of 4,096 at 1.0 bpppb; W 8, NB 16 at 0.5 bpppb 510 of 512 (99.6%); W 8, NB 24 at 1.0 bpppb 1,529 of 1,536 (99.5%) | 97% to 100% (target 3) | `top 1 +test=fill_mixture_w16_nb32_2bpppb`, `fill_mixture_w16_nb32_1bpppb`, `fill_mixture_w8_nb16_0p5bpppb`, `fill_mixture_w8_nb24_1bpppb` (local runs of these four on the final RTL), with `fill_w16_nb32_*` and `fill_w16_nb11_0p5bpppb` in `make test`; the model over six shapes and four cubes in `make test-model` (`test_fill`) |
| RRMSE ratio to the float64 model at 1.0 bpppb | 1.0046 (W 32, NB 8), 0.9977 and 1.0032 (W 64, NB 8, seeds 8 and 7), 0.9869 and 0.9995 (W 64, NB 32, seeds 8 and 7) | within 2% (target 4) | `top 1 +test=lossy_97_1bpppb`, `accuracy_w64_seed8`, `accuracy_w64_seed7`, `accuracy_seed8`, `accuracy_seed7` |
| MAD ratio to the float64 model, the same runs | 1.0047, 0.9479, 1.150, 0.870 and 1.671 | within 2% (target 4) | as above |
| prefixes of the RTL's packets | every class prefix of the lossless runs and of four lossy runs at the bin cap (W 16 NB 8, W 24 NB 13, H 37 at a small cap, and ROI tiers) decodes the coarser classes exactly; quality layers at 684, 1,115, 2,107 and 4,091 bytes give sample MSE 3,367,228, 550,160, 56,948 and 4,817; the ROI tier decodes whole from the first 1,001 of 2,044 bytes | use case 5 | `top 1 +test=resolution_prefix`, `w16_ls2_lxy2_prefix`, `lossy_prefix_*` (4 runs), `quality_layers`, `roi_tier`, `roi_tier_quality`; the model over 74 cases in `make test-model` (`test_prefix`, `test_bin_cap`) |
| one lane against eight (CTRL[15:8] = 0x01) | same packets; 215,799 against 65,182 cycles from the first beat to the packet | same packets | `top 1 +test=one_lane` |
| four streams, 9/7 at 2.0 bpppb, W/NB 64/1, 32/4, 16/32, 32/16, lending | 311,296 samples in 311,374 cycles (1.000 a clock), no beat dropped, every packet equal; 0.650 samples a clock end to end | one sample a clock, no drop (target 1) | `top 1 +test=streams_97_2bpppb`, `streams_97_2bpppb_nb3` |
| four streams sent without end, 9/7 at 2.0 bpppb at the cap rule (BIN_CAP 0x020), W/NB 32/1, 16/4, 8/16, 8/32, strict share 11:17:32:64 | 1.001 samples a clock coded with 1.000 offered, no beat dropped, every packet equal, packets of ports 1 to 3 at 0.998 to 0.999 of the input's segment period, their latency of the last four segments 0.996 to 0.998 of segments 3 to 6; lending 0.994 a clock with those figures within 0.996 to 1.026 | one sample a clock sustained (target 1) | `top 1 +test=streams_sustained`, `streams_sustained_lending` |
| the same shapes, 5/3 lossless at half a sample a clock | 0.500 samples a clock coded with 0.500 offered, every packet equal; latency of the last four segments 1.028, 0.998 and 1.013 of segments 3 to 6 on ports 1 to 3 | half a sample a clock sustained (target 1) | `top 1 +test=streams_sustained_lossless` |
| four streams sent without end, 9/7 at 2.0 bpppb, W/NB 256/1, 128/4, 32/16, 16/64, on the RTL of commit 2224111, at the bin cap rule of that version with strict share 24:36:33:64 from the lane cost of that version; not run since the caps rule replaced it | 1,769,472 samples at one sample a clock, no beat dropped, every packet equal; 1.015 samples a clock coded, packets at 0.982 to 0.987 of the input's segment period, latency 0.966 to 0.974; 0.862 end to end | one sample a clock sustained (target 1) | `make test-streams-large` |
| four streams, 5/3 lossless, the same shapes with NB 3 | 0.500 samples a clock taken, no beat dropped; 0.390 end to end | half a sample a clock (target 1) | `top 1 +test=streams_53_lossless` |
| four streams, 9/7 at 2.0 bpppb, BIN_CAP 0x020, lending | 1.000 samples a clock taken, every packet equal; 0.796 end to end | one sample a clock, no drop (target 1) | `top 1 +test=streams_97_2bpppb_rate_cap_lending` |
| four streams at BIN_CAP 0x020 in strict share with weights 4:8:32:32, outside the weight rule | 1.000 samples a clock taken, no segment dropped on any port, every packet equal; 0.809 end to end | port 0 may drop segments whole from segment 2 on, the other ports nothing | `top 1 +test=streams_97_2bpppb_rate_cap` |
| four streams, two of them BIL, 9/7 at 2.0 bpppb | 1.000 samples a clock taken, no beat dropped, every packet equal, 0.605 end to end; staging adds 2.0 B written and 2.0 B read per BIL sample | target 1; 4 B a sample (NB a multiple of 8) | `top 1 +test=streams_97_2bpppb_bil` |
| one BIL stream against BIP | 8 of 8 packets equal to the model's BIP packets at one sample a clock | all | `top 1 +test=bil_53_nb8`, `bil_97_nb8`, `bil_53_nb13`, `bil_97_nb13`, `bil_53_w24_nb13`, `bil_dropout_mid_row`, `bil_short_lines`, `bil_w24_short_dropout` |
| segment buffer rows with padding bands and a partial second band block | 40 of 40 runs pass at NB 3, 5, 6, 7, 9 and 10, W 8, 24 and 40, Lxy 1 to 3, BIP and BIL, each with a partial segment, every packet equal to the model's and every lossless one exact; three whole segments and a partial one at 0.99 samples a clock (BIP) and 0.70 (BIL, W 24) drop nothing, at 99.7% to 99.95% of the budget | all, and target 1 | `top 1 +test=strip_*` (36 runs), `strip_rate_*` (4 runs) |
| BIL rate at the specification's figure, memory at a fixed 115 clocks | W 16, NB 4 and W 128, NB 8 at one sample a clock and W 24, NB 8 at W / (W + 8) with no beat dropped and packets equal; staging alone drains W 16 NB 4 at 1.651, W 24 NB 8 at 1.256 and W 32 NB 8 at 1.668 samples a clock; beside the other units at their full quota, a staging write and an 8-beat read every 16 clocks are taken as they come, with 8 of the staging's own 12 bursts in flight each way | one sample a clock for W a multiple of 16 | `top 1 +test=bil_rate_w16_nb4`, `bil_rate_w24_nb8`, `bil_rate_w128_nb8`, `ingest 1 +test=bil_rate`, `mem 1 +test=stage_rate` |
| error responses and refused bursts | the packet of the segment whose burst was answered SLVERR carries the error flag for IDs 0 to 5 and 8, one AXI_RESPONSE entry, the context halts; with unwritten memory reading as stale data, an RD-table write answered DECERR or SLVERR gives the flagged packet and, after a RESET, the next segment equal to the model's; a RESUME written during the halt's drain returns the context to running 55 cycles after the drain's packet | every packet of a damaged segment flagged | `top 1 +test=axi_error_*` (12 runs), `resume_in_halt_drain` |
| caps for a lossy budget, model | every segment at 98% of its budget or more at the table's caps, 0x008 at 0.5, 0x010 at 1.0, 0x020 at 2.0 and 0x040 at 4.0 bpppb (rate cap equal to the budget); fill 98.63% to 100%, 99.17% to 100%, 99.35% to 100% and 99.37% to 100% over 36 segments of the generator and the sine mixture; 98.3% or more over 896 segments of widths 16 to 64 | target 3 with margin | `make test-model` (`test_rate_cap`, `test_fill`); `python3 -m ith_model caps` and a local run of the model over the wider set |
| fair share of lane cycles at the top, strict share, weights 4:2:1:1 | worst 0.9%, 1.6%, 2.1% and 2.5% | 5% (target 2) | `top 1 +test=streams_fair_share` |
| fair share of lane cycles, modelled lanes, the same weights | worst 3.6% and 3.3% (seeds 1 and 2); lending gives one context 0.999 of the lanes | 5% (target 2) | `sched 1`, `sched 2` |
| longest wait for a lane in strict share | 6,911 cycles at the top (weight 2, bound 137,794); 4,721 with modelled lanes against bounds of 19,368 to 26,628 (weight 1, bound 26,628) | the bound of `doc/interface.rst` | `top 1 +test=streams_fair_share`, `sched 1`, `sched 2` |
| share of vdwt cycles, weights 4:2:1:1 | worst 1.0% in strict share and 2.6% in lending mode; a lone context at a share of 0.5 draws 0.4979 (strict) and 0.962 (lending); at weights 64 and 13 a narrow context sending below its share starts each strip within 1,848 cycles (bound 2,064), and backlogged the two draw 0.8247 and 0.1753 against 0.8312 and 0.1688 | 5% | `vdwt 1`, `vdwt 2` |
| vdwt strip starts of three contexts of W 16, NB 2 beside a fourth that loses its first segment, each burst of jobs offered in reverse order | no strip starts later than in the run without the loss, and every strip after the lost segment starts in the same clock | at most 16 clocks later | `vdwt 1 +test=isolation_burst` |
| other streams' segment latency under a fault, each of 24 segments against the same segment of the fault-free run | largest segment ratio dropout 1.049, saturated pixels 1.057, context reset 1.159, one-line segments 1.059, noise 1.016, unread ring 1.012; at W 16, NB 2 with three-line segments 0.994, after a RESET of port 1 0.989 and beside three-line segments on port 1 0.994; every packet of the other streams byte-identical | each segment, and each stream's worst and mean, at most 1.10 (use case 3) | `top 1 +test=streams_fault_*`, `streams_isolation_*` |
| archive, eight queues, 19 jobs | every job buffer and completion record equal to the model's; with queue 5 aborted mid-job the other 15 entries byte-identical, 2 entries skipped | use case 6 | `archive 1 +test=use_case_6` |
| archive faults on one queue | records equal to the model's, the other queues byte-identical | all | `archive 1 +test=truncated`, `refused`, `axi_error` |
| archive queue protocol | 13 of 13 runs pass; `random_mix` and `random_abort` on seeds 3 to 10 pass in local runs | use case 6 | `archive 1 +test=queue_tail`, `abort_restart`, `abort_disabled`, `queue_enable`, `write_error`, `disable_mid_job`, `reset_mid_job`, `random_mix`, `random_abort`, `tail_race` (seeds 1 and 2 for the last three) |
| archive requests forced in their exact cycle, and faults found by reading | every case passes; `write_error` records 3,488 bytes and 1 packet as the model; all 23 `archive` runs pass, among them three job layouts back to back at 2 to 30 cycles of memory latency with every job DONE and no firewall entry | use case 6 | `jobq 1`, `jobq 2` and every `jobq 1 +test=` run; `csr 1 +test=archive`; `archive 1 +test=queue_shrink`, `archive 2 +test=layout_back_to_back`, `archive 3 +test=layout_back_to_back` |
| fair share of lane cycles, archive, weights 1:1:1:1:2:2:3:3 | worst 2.9%, 1.6%, 2.6% and 2.5% (weight 1), 2.0% and 1.4% (weight 2), 0.6% and 1.3% (weight 3) | 5% (target 2) | `archive 1 +test=fair_share` |
| archive cube source | one queue 0.656 beats a clock (1.31 samples), four queues 4.92 samples a clock | one sample a clock in aggregate | `jobq 1`, `jobq 2` |
| seeded random runs at the top | 14 of 14 listed runs pass, `top 45 +test=random +unread_in_drain` among them; seeds 41 to 64 were run once locally on an earlier version, 23 passed and seed 45 passed after a bench fix and joined the list; seeds 65 to 89 were run once on this version, 24 passed, and seed 67 passed after a bench fix and joined the list | all | `top N +test=random` (14 seeds and the unread-ring run), `top 1 +test=bil_overrun_last_segment` |
| register and framing rules at the ports | LINE_TIMEOUT written while a segment is open closes it 5 cycles after the write in both cases; RESET_DRAIN names segment 6 after five whole drops; STATUS[8] set from COMMIT until a segment's first beat; the reduced top runs W 8 NB 16 and BIL NB 12 to 15 at its own FIFO depths with packets equal | all | `top 1 +test=line_timeout_open_segment`, `reset_drain_after_whole_drops`, `status_commit_pending`, `top_reduced 1 +test=reduced_*` (5 runs) |
| spectral transform rate | 2.0 samples a cycle for even NB, one beat a cycle always | 2 | `specdwt 1`, `specdwt 2` |
| level-1 horizontal rate | 2.000 coefficients a cycle for even NB (NB 8 and 256), 1.998 with four contexts at NB 241 to 256 | 2 | `hdwt 1` |
| vertical transform rate | V1 at 2.000 coefficients a cycle in all 12 rate runs; one context with two jobs back to back 1.998, 1.994 and 1.983 (Lxy 1, 2, 3); end to end 1.996, 1.989 and 1.967 (9/7) and 1.996, 1.993 and 1.988 (5/3) for one context, 1.992 to 1.999 with four; reads at 2.008 | 2 (V1) | `vdwt 1`, `vdwt 2`, `vdwt 1 +test=jobs_back_to_back` |
| arithmetic coder rate | 1.000 bins a cycle, back to back | 1 | `mqc 1`, `mqc 2` |
| lane cost | 1.010 cycles a bin; a group capped at 2.0 bpppb holds its bank for at most 132, 1,196 and 4,601 cycles at NB 1, 8 and 32; one lane codes 6.39, 0.82 and 0.22 such groups per 1,000 clocks | within the lane's share of one sample a clock (480, 3,840 and 15,360 cycles) | `bpc 1`, `bpc 2`, `lane 1`, `lane 2` |
| treeprep, groups back to back at 115 cycles of memory latency | 2.000 coefficients a clock at NB 1, 4 and 32 from a set's first node (1.69 to 1.97 from its first job) | 1.9 | `treeprep 1`, `treeprep 2` |
| rda cutoff acceptance and allocation time | the model's 9/7 cutoffs at 1.000 a clock with no clock waited (13,387 to 13,812 records, seeds 1 to 3), random cutoffs at 0.749 to 0.786 a clock (seeds 1 to 3); 559, 556 and 928 cycles a segment from the allocation's start to its last record at W 8 NB 4, W 16 NB 2 and W 64 NB 8 with memory at 100 to 115 cycles | one a clock | `rda 1`, `rda 2`, `rda 1 +test=back_to_back`, `rda 1 +test=alloc_speed` |
| rda on RD tables left unwritten by failed writes | about half the groups of three segments spoiled (stale tables, random bits, counts above the real ones, bins that do not fall, chunks past the group), every record of those segments in range, the other five segments and the eight after them equal to gen.py's, the last record 2,025 and 2,884 clocks after the last cutoff against a bound of 84,032 (seeds 1 and 2) | no assertion, records in range, at most two clocks per table entry | `rda 1 +test=table_garbage`, `rda 2 +test=table_garbage` |
| memory channels at 115 cycles of latency | 1.0 read and 1.0 write beat a cycle, 32 bursts in flight | 32 bursts | `mem 1`, `mem 2` |
| quota of a lone BIP context, memory at 115 cycles | its units keep 24 read and 24 write bursts in flight, 397 two-beat read bursts returning a 2,048-clock period, and 12 of each when laid out as BIL again under load | 24 bursts | `mem 1 +test=bip_quota` |
| word growth, worst 3D gain | 21.3 (5/3), 100.4 (9/7) | fits the 32-bit word | `python3 -m ith_model bounds` in `dv/model` |
| fixed-point 9/7 against float64, per coefficient | rounding alone max 0.41, RMS 0.048; with the constants max 406, RMS 7.0 on coefficients up to 1.1e6 | stated in `doc/algorithm.rst` | `python3 -m ith_model error` in `dv/model` |
| WORK_NEEDED and the memory quota of a BIP context | WORK_NEEDED as the specification's layout for 28 geometries (NB 1 to 12, BIP and BIL); a lone BIP context of W 16, NB 2 at one sample a clock has 24 read bursts in flight, no segment dropped; every burst of the top runs inside its store's slots | the specification | `top 1 +test=work_needed_nb`, `top 1 +test=bip_read_depth`, `mem 1 +test=bip_quota` |
| line and branch coverage, cover points | 99.0% of lines, 98.8% of branches, 54 of 54 cover points | 90% and every cover point | `make test COVERAGE=1` (local `.ci/run`) |
| proofs | 11 proofs, every one unbounded, pass | proved invariants | `make formal` |
| mutants | 29 killed, 2 proved equivalent (M06, M12), 2 waived as equivalent (M03, M09) | all killed or waived | `make mutants` |
| worst setup slack per unit, slow corner, ideal clock, no wires | csr +542, ingest +215, mem +245 (hierarchical, from `make synth-ith_mem` after its BIL flags were registered), mqc +453, specdwt +597, treeprep +377, sched +179, rda +65, pack +258, hdwt +320, vdwt +231, bpc +155, jobq +355 ps, the same or more after sizing; one run of plain `make synth` in 59 minutes, and ith_mem again alone after its last change | 0 at 1,739 ps | `make synth` |
| ith_payload_top synthesized whole, RTL of db9649c (`syn/README.md`) | 2,537,546 cells with 1,713 RAM macros, 1.204 mm2; worst setup slack -168.1 ps before and after sizing, 708 failing endpoints, 680 of them in ith_mem's quota and grant loop and 28 from the eight lanes' rate caps into their arithmetic coders | 0 at 1,739 ps | `make synth-top` (its `ith_payload_top` half) |
| layout of every unit (`make pnr`, 42 runs) | not passed. 15 runs pass on this RTL: ith_vdwt_read, ith_vdwt_share, ith_bpc_emit, ith_bpc_dist and ith_bpc_rate ran to the end, and ten earlier results stand because their synthesized netlists, SDC and flow settings equal those of this RTL. 9 runs fail and 18 have not run to the end (Known issues) | every net routed, no router DRC violation, setup and hold met at WC and BC in every run | `make pnr PNR_RUNS=<run>` (`syn/README.md`, Results) |
| gate-level check | reduced top of 1,242,933 cells synthesized in 25 minutes, both packet cases equal to the model's, reset X checks of ith_csr, ith_ingest and ith_mem pass; 57 minutes in all | pass | `make gate` |
| CI time | 5,382 s wall for a local `.ci/run` on a clean clone, with two layout runs beside it on the same machine (3,555 s with one on the previous version) | half an hour | local `.ci/run` on a clean clone |

We read target 4 as "at most 2% worse than the float64 model". The fixed-point
path lands below the float64 MAD in most seeds, which a two-sided reading would
count as misses.

## Known issues

Each row is a missed target, a failing run of `dv/known_failures.list`, a
feature not built, or a weakness found by reading or by a probe.

| issue | figure | reason | measured by |
| --- | --- | --- | --- |
| CI above the half hour it aims at | 5,382 s for a local `.ci/run` on a clean clone beside two layout runs | the test step holds the long path: the top model's build with coverage (38 minutes in that run) and then its longest four-stream and archive runs, with the mutants beside it | local `.ci/run` on a clean clone |
| four streams end to end at BIN_CAP 8.0 | 0.650 samples a clock from the first beat to the last packet (`streams_97_2bpppb`) | the lanes are bin-bound at that cap, as the specification allows | `make test` |
| target 2 in the archive variant passes within one group of the limit | weight-1 queues at up to 2.9% | a weight-1 queue gets about 18 of 256 dispatches, so one group is about 5.4% of its share and another seed or cost mix can go over 5%. The sched bench prints a miss above 5% without failing | `make test` |
| `top 1 +test=accuracy_seed7` (target 4 on MAD) | MAD ratio 1.671 (264 against 158) at W 64, NB 32, RRMSE ratio 0.9995 | the fill of the allocation, taken from the specification, moves one bitplane of one group when a slope bin differs by one, and MAD follows that group. At the rule's cap the model meets target 4 on the same cubes (MAD ratios 0.992 and 0.993, `top 1 +test=accuracy_seed7_rule_cap` and `accuracy_w64_seed7_rule_cap`) with MAD about three times larger | `make test` |
| `top 1 +test=accuracy_w64_seed7` (target 4 on MAD) | MAD ratio 1.150 (1834 against 1595) at W 64, NB 8, RRMSE ratio 1.0032 | as above | `make test` |
| `vdwt 1 +test=jobs_back_to_back` | V1 at 1.998, 1.994 and 1.983 at Lxy 1, 2 and 3 (119, 377 and 1,095 idle clocks), while four contexts keep 2.000 | a context holds one job and gets the next only after the B response of the last burst, and the strip engine of ith_hdwt keeps one job's lifting state per context | `make test` |
| a lane's next group waits for the previous one | not measured on its own | the mqc takes the next start only once the flush is resolved, and the next group's first cutoff waits for the close stage. Detail chunks at Ls 1 and 2 and LL chunks past band 0 wait for the chunk before them to leave the walker's read stage | read from the RTL |
| on-chip RAM above the planned sizes | 1.23 Mbit in ith_hdwt, 2.65 Mbit in ith_vdwt, 1.52 Mbit per lane in ith_bpc, 0.44 Mbit in ith_rda, about 0.28 Mbit of BIL staging in ith_ingest | the arrays are sized for the largest geometry at four contexts and eight lanes, each with its reason in `syn/README.md` (RAM inventory) | local Yosys elaboration (`syn/README.md`, RAM inventory) |
| the whole payload top fails setup | -168.1 ps after sizing with 708 failing endpoints on the RTL of db9649c: 680 in ith_mem (a context's staging count through the quota compares, the arbiter and the grant back into the counts) and 28 from the eight lanes' rate cap compares into the first stage of their arithmetic coders | each path is in one unit or crosses a boundary without a register, and the unit runs did not show it. The rate cap now registers its compares, and one lane joined to its coder meets setup with +11.6 ps, +267.6 ps through the op port (`syn/README.md`, Unit synthesis). ith_mem now registers its quota flags and its BIL flags, and meets setup alone with +245.0 ps when synthesized hierarchically as in the top. The whole top has not been synthesized again | `make synth-top` |
| ith_rda passes synthesis inside the wire margin | +64.5 ps in the hull's selection, before and after sizing | the margin is less than the 10% of the period (174 ps) that wires will take, and flat abc results of ith_rda have swung by about 40 ps between versions. Its sub-units pass layout | `make synth` |
| `ith_archive_top` failed setup on the last run | -689.7 ps after sizing with 29 failing endpoints (-4,619.8 ps and 2,549 before), 2,844,151 cells | the room compare of ith_sched took the free space of all eight contexts' job buffers in one clock. ith_sched now registers them, and ith_sched_ring with ith_sched at eight contexts went from -645.4 ps to +17.3 ps, but the whole top has not been synthesized again (`syn/README.md`) | `make synth-top`, unit synthesis of ith_sched_ring and ith_sched |
| `top 1 +test=streams_w16_nb2_full_rate` (target 1) | one stream W 16, NB 2, Lxy 3 at one sample a clock drops segment 4 of five whole for want of a segment slot; a segment holds its coding slot from its transform to its packet for 5,381 to 6,860 cycles against the 4,096 that two slots allow | even without contention a segment needs about 5,050 cycles in its coding slot: vdwt 1,550, treeprep 1,180 (one group every 65 clocks), the last group's coding and close about 750, the rda tail about 350 and pack about 1,210. The lanes' close stage takes a median 309 cycles for its store drain and 223 for its report while vdwt writes beside it, and the next group's bytes wait for it. Holding the coefficient-store part of the slot only until treeprep's last read, with the coded store and RD table held from the first dispatch to the packet, would let the next transform overlap, but that changes the slot rule of the specification and was not built | `make test`, and the group trace of a local run on db9649c |
| use case 3 after a context RESET | `streams_fault_reset` 1.159 (port 1's segment 7, the others at most 1.0) against 1.10 | after the RESET of port 2, the transform of port 1's last segment ends 4,016 cycles later than without the fault, in vdwt's order between port 1 and the other contexts' strips | `make test` |
| the error flag of a staging error is conservative | every segment of the context that has opened and is not yet in the segment buffer is flagged, and every segment opened after it until the drain starts | staging lines carry no segment number, so an error on a staging burst (ID 8) cannot be tied to one segment. The specification states the rule | read from the RTL and the specification |
| the mem_window proof leaves out a layout change with bursts in flight | the proof holds the configuration constant and lets the hold window run free | a burst of the old layout still in flight when a job start changes the layout is kept out by the job sequencing, which no proof covers | `make formal`, and a reading of the harness |
| target 3 at width 8 in the model | 7 of 224 segments of width 8 fill less than 97% at the table's caps, the worst the sine mixture of seed 3 at W 8, NB 16 and 0.5 bpppb with 472 of 512 bytes (92.2%) | a segment of width 8 has eight groups, and the fill takes whole hull steps, none of which is small enough. A fill that may stop at any chunk end after a group's cut reaches 99.6% on every case tried, but needs the RD table to hold the cutoffs between hull points | `make test-model` (`test_fill_of_sine_mixture[8-16-0.5]`, an expected failure) |
| `pack 1 +test=throughput`, `pack 2 +test=throughput` | 631, 666 and 1,461 cycles for packets whose write beats and four round trips take 536, 481 and 714 (seed 1) | the walker and the planner take a portion a cycle and the table beats are kept from the sizing pass, but the sizing pass takes its length words one a cycle and the portion reads wait for the ring decision. Job 1 reads 110 beats for 21 written, and job 2 reads 524 beats (256 of lengths), more than its bound less two round trips at one beat a cycle. In the top the reads also share the context's bursts in flight with its other units | `make test` |
| layout runs that fail | ith_csr -2.5 ps WC setup on the extracted layout (recovery of `u_ctx.segcfg_o[175]` through the chain of buffers that placement builds on `rst_ni`). After global routing: ith_rda_hull -51.6 ps (`sel_q[36]` to `bin_q[34]`, and a reset recovery of the same size), ith_pack_walk -707.7 ps (a length-store macro to the output `req_o[55]` with no register), ith_pack_plan -8.7 ps, ith_pack_table -7.9 ps. ith_hdwt_drain -478.9 ps BC hold after clock tree synthesis (its 194 macros give a 385 um die and a clock 640 ps late at BC, and 66,600 hold buffers did not mend it). ith_pack_keep and ith_pack_read stop in macro placement. The router of ith_bpc_walk was killed for memory at 12.9 GB in its sixth iteration with 4 violations left | the reset chains, the pack_walk output path and the drain's clock need changes that were not made. ith_mem_wr_ctx2 failed -21.7 ps after global routing from `bil_i`, which ith_mem_rd and ith_mem_wr now register, and it has not been laid out again | `make pnr PNR_RUNS=<run>` |
| layout runs not taken to the end on this RTL | ith_ingest_ctx1, ith_jobq_ctx2, ith_sched_ctx1, ith_mem_rd_ctx2, ith_mem_wr_ctx2, ith_hdwt_lift_d512, ith_treeprep_map, ith_vdwt_write_ctx2, ith_bpc_banks, the four pieces of ith_bpc_close, and ith_pack_setup, _ring, _fetch, _align and _bits. Their figures after global routing, where they got that far, are in `syn/README.md` | the machine has 23 GB, and routers need 10 to 21 GB (about 1.2 to 2.2 MB for each violation left after the first iteration), so the runs queued for memory behind one another. The routers of ith_ingest_ctx1 (21 GB), ith_treeprep_map, ith_vdwt_write_ctx2 and ith_hdwt_lift_d512 (17 to 19 GB by estimate) are expected to need the machine alone | `make pnr PNR_RUNS=<run>` |
| layout leaves out the top logic of units laid out by sub-unit | ith_mem, ith_rda, ith_pack, ith_treeprep, ith_specdwt, ith_hdwt, ith_vdwt and ith_bpc are laid out by sub-unit, and the logic each keeps in its own module is in no run (`syn/README.md`, Units laid out by sub-unit) | no legal size brings these units to a router that fits the machine | `syn/README.md` |
| BC hold margin of the layouts | ith_csr ends at +6.1 ps, ith_vdwt_read at +8.5 ps, and earlier ith_mem_rd_ctx2 at +3.3 ps and ith_mem_wr_ctx2 at +4.2 ps after repairs that aimed at 40 ps, and ith_sched_ctx1 needed 60 ps | the extracted layout has 13 to more than 42 ps less hold slack than the repair after global routing saw | `make pnr` |
| gate-level check on a reduced top only | `make gate` passes with two ports, two lanes, W up to 32 and NB up to 16 | the full-size netlist has not been simulated, and even the reduced one runs with each gate as a primitive from its Liberty function, because the vendor cell models would need about 14 GB | `make gate` |
| order of CODED_AREA_FULL and BUDGET_STUB in an archive record not compared | no test has a job whose first two entries come from one such segment | the specification leaves the order open and the model's records always put CODED_AREA_FULL first | read from the specification and the model |
| the CODED_AREA_FULL check is never exercised at the top | the costliest cubes tried take 17.6 to 18.5 bits a coefficient, the worst codeword 0.53 of its area | an area holds 32 bits a coefficient plus 64 bytes and no legal stimulus was found that fills it. The model's tests reach it only with shrunken areas | local runs of the model |
| proof harnesses leave parts out | every proof unbounded | sched_once drives no drain, context reset or epoch and cuts the outputs that only choose a context or a lane. mem_window and mem_io fix the region and layout fields above bit 14, so an address carry past bit 20 is never exercised (`dv/formal/README.md`) | `make formal`, and a reading of the harnesses |
| shared modules below 90% coverage | 61.8% of lines and 64.2% of branches | no run reaches 101 points of `ith_lift_step` (which holds the carry-save tree of ith_specdwt) and 9 of the flush of `ith_fifo_ram`, while the totals still meet 90% | `make test COVERAGE=1` (local `.ci/run`) |
