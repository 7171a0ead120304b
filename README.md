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

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, with a `.f` file list per unit, `ith_core.f` for the core, and `ith_payload_top.f` and `ith_archive_top.f` for the two variants |
| `dv/model/` | the Python reference model (encoder, decoder, cube generator, quality criteria) and its tests |
| `dv/unit/` | unit testbenches, each with the independent Python generator of its expected values |
| `dv/common/` | testbench components shared by benches (AXI4 memory model) |
| `dv/formal/` | the SymbiYosys proofs, each with its harness |
| `dv/mutants/` | the mutant table and the list of units whose mutants run |
| `dv/coverage/` | the coverage exclusions, each with its reason |
| `doc/` | specification |
| `syn/` | synthesis and layout setup |
| `sw/` | the register header |
| `scripts/` | the scripts behind the make targets |

## Running

The machine needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, Python 3.11 with NumPy and pytest. `.ci/run` installs the
Python packages, checks that the tools are present, and runs lint, `make test
COVERAGE=1` (the test suite built with coverage, which gives the test results
and the coverage figures from one run), elab, formal and mutants. The steps run
side by side and are reported one by one, the mutants at a lower priority. In
the test step every bench is built once, as a job of its own, and the runs go
longest first in the order of `dv/tests.list` (or by the times recorded in the
build folder). The 19 long four-stream and archive share runs of
`dv/coverage/plain.list` run on a second build without coverage, because they
reach no point that the other runs miss. The five fault tests share one
fault-free run (`streams_fault_free`) instead of each running its own first
(`dv/README.md`). Benches with short runs are compiled without C++ optimisation
and the others at `-O1` (`dv/unit/*/verilator.args`).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` |
| `make test` | every bench of `dv/tests.list`, the model's tests and the register header check; with `COVERAGE=1` it is `make coverage` |
| `make coverage` | the same suite with every run built for line and cover-point coverage, the runs of `dv/coverage/plain.list` too, then lines and branches per unit against 90% (`dv/coverage/` holds the exclusions and their reasons) |
| `make elab` | Yosys reads both tops and fails on a latch, a loop, or an undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make mutants` | the mutant rows of units whose benches pass, each against its bench |
| `make test-unit-NAME SEED=N` | one bench (top-level tests take `SIM_ARGS=+test=NAME scripts/run_unit.sh top 1`) |
| `make test-model` | the model's tests alone |
| `make test-streams-large` | the four-stream throughput test at W up to 256 and NB up to 64, outside CI |
| `make synth` | ASAP7 synthesis and slow-corner timing of every unit, outside CI (`syn/README.md`) |
| `make synth-top` | `ith_payload_top` and `ith_archive_top` synthesized whole, hierarchical, one after the other, outside CI (about two hours and 9 GB each) |
| `make pnr` | layout of `ith_csr` and of one `ith_mqc` coder at 12 codewords through the stock flow, one summary line per run, outside CI (`syn/README.md`) |
| `make gate` | the reset X check of the synthesized netlists of the units that drive the top's control outputs, and the packet test of a reduced top, outside CI (`dv/gate/README.md`) |

## Features

All twelve units are built and wired in `ith_core`. Streams go end to end
through the payload top, one at a time and four at once, in BIP and BIL:
samples in on the sensor ports, packets out in the rings, byte for byte equal
to the reference model's packets, and decoded again by the model. The archive
top runs jobs from eight queues end to end in the same way, with job buffers
and completion records equal to the model's.

| unit | what works today |
| --- | --- |
| ith_ingest | four ports, per-port FIFO, framing, short and long lines, dropout and overrun closure, saturation and stuck-column counts, merge by column block, BIL input through a staging store in memory (two line slots per context, tiles read back in BIP order); a line slot released at the line's last read beat; a second segment opened in the other slot while the first open is on its way to sched; a dropped segment keeps its number; in the archive variant, ports fed under tready by the job queues |
| ith_specdwt | 5/3 and 9/7 spectral lifting for NB 1 to 256 and Ls 0 to 5, one beat a cycle |
| ith_hdwt | level-1 line engine with per-band state, write combining into 256-byte bursts, strip engine for H2 and H3 |
| ith_vdwt | V1 to V3 over column strips, partial segments by row fold, group rows written as soon as they are complete, contexts interleaved strip by strip and served by weight from token buckets (strict share or lending) |
| ith_mem | AXI4 master with IDs per unit, firewall, per-context quota, weighted arbitration, 32 bursts in flight per direction, BIL staging clients, and in the archive variant the job-queue clients with their input window and descriptor ring; one AXI_RESPONSE entry for the read errors of a context that meet |
| ith_treeprep | group loading with up to eight groups in flight and their reads issued ahead, rounding, descendant and grand-descendant maps at two nodes a cycle, a lane claimed by its group until the bank is handed over |
| ith_bpc | eight list-free set-partitioning lanes with subtree skipping, a walker up to four chunks ahead of the coder, distortion, length tables, a bank freed once the walker has read the group's last word, a close stage that finishes the flush, the lengths and the store drain while the next group is walked, cutoff reports from a report stage that overlaps the next group, the coded-store area stop |
| ith_mqc | arithmetic coder, one bin a cycle, terminated lengths resolved after the cutoff |
| ith_rda | hull at one cutoff a clock with its top six points in registers, so a run of pops costs no clock, slope histogram, threshold, fill in group order, quality layers |
| ith_pack | header, group table, resolution and quality order, ROI tier, stub, ring writes; job-buffer output in the archive variant (no wrap, no wait, the stub for want of space); the budget stub taken from rda's allocation records; a refused ring write reported with its packet |
| ith_sched | segment lifecycle, the truncated flag and one CODED_AREA_FULL entry for a segment whose codewords stopped at their coded-store area, group dispatch by deficit-weighted round robin with strict-share token buckets (the default) or lending, each group to the open lane with the least estimated work ahead, an estimate that starts at the worst case until the context's first report after reset, enable or job start and is corrected at completion, lane-enable mask, drains with epochs, a context's next allocation overlapped with its previous packet when the ring has room for both |
| ith_csr | register map, shadow set with commit, layout at enable, error log, interrupt; in the archive variant eight contexts, the queue registers, ABORT, the latch of each job's geometry, settings and job buffer, and an enable refused while Q_HEAD or Q_TAIL is outside Q_ENTRIES |
| ith_jobq | archive variant only: descriptor fetch and checks, the cube read from memory into ingest, completion records once the stub entries that the job's packets call for are in the log (both entries for a budget stub that did not fit), bytes and packets counted up to the first packet with a refused write, abort with the skip of pending entries (a disabled queue included, kept through a disable, and counted in a ring made smaller than Q_HEAD), and an ABORTED record for a job whose context is disabled or reset, also between its start and csr's answer |

The reference model in `dv/model/` encodes and decodes segments (full decode,
reduced resolution, quality layers, ROI tier) and computes MAD, MAE, RRMSE,
F-lambda and Q(x,y) as defined in "Compression des images hyperspectrales et son
impact sur la qualité des données" (E. Christophe, 2006), section 2.1. It also
builds the archive variant's descriptors, job buffers and completion records.

## Measured results

Every figure below was printed by the bench or command named beside it; `make
test` runs all of the benches. The synthesis figures are in `syn/README.md`.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| packets equal to the model, one stream | 47 of 50 tests pass: 5/3 lossless at NB 1 to 242, Ls 0 to 5, Lxy 0 to 3, H 0 to 8 and 63, 9/7 at 1.0 and 2.0 bpppb, quality order, ROI, full-scale cubes, an all-zero cube, a budget below the headers, one lane, rst_ni in mid-traffic, BIL against BIP; the 3 known failures are two target 4 misses (packets equal) and one BIL overrun | all | `make test`, bench `top` |
| lossless round trip of the RTL's packets decoded by the model | every sample exact in every passing lossless test, NB 1 to 242, Ls 0 to 5, Lxy 0 to 3, H 0 to 8 and 63 | bit exact (use case 2) | `make test`, bench `top` (`check_packets.py`) |
| 9/7 segment size, W 32, NB 8 | 4,094 of 4,096 bytes (99.95%) at 2.0 bpppb, 2,044 of 2,048 (99.80%) at 1.0 bpppb | 97% to 100% (target 3) | `make test`, bench `top` (`lossy_97_2bpppb`, `lossy_97_1bpppb`) |
| segment size against budget, model | 99.34% to 99.98% over 10 cases | 97% to 100% (target 3) | `make test-model` (`test_rate_fill`) |
| RRMSE and MAD of the RTL's packets at 1.0 bpppb against the float64 model | RRMSE ratio 0.9999 (W 32, NB 8), 1.0024 and 1.0091 (W 64, NB 8, seeds 8 and 7), 1.0010 (W 64, NB 32, seed 7); MAD ratio 1.0017, 0.9625, 1.150 and 1.627 | within 2% (target 4) | `make test`, bench `top` (`lossy_97_1bpppb`, `accuracy_*`) |
| prefixes of the RTL's packets | every class prefix decodes the coarser classes exactly; quality layers at 684, 1,115, 2,107 and 4,091 bytes give sample MSE 3,367,228, 550,160, 56,948 and 4,817; the ROI tier decodes whole from the first 1,001 of 2,044 bytes | use case 5 | `make test`, bench `top` (`resolution_prefix`, `quality_layers`, `roi_tier`, `roi_tier_quality`) |
| one lane against eight (CTRL[15:8] = 0x01) | same packets; 215,799 against 65,182 cycles from the first beat to the packet | same packets | `make test`, bench `top` (`one_lane`) |
| four streams, 9/7 at 2.0 bpppb, W/NB 64/1, 32/4, 16/32, 32/16, four segments each, lending mode | 311,296 samples in 311,374 cycles (1.000 a clock), no beat dropped, every packet equal to the model's; 0.603 samples a clock from the first beat to the last packet | one sample a clock, no drop (target 1) | `make test`, bench `top` (`streams_97_2bpppb`, and `_nb3` with NB 3) |
| four streams sent without end, 9/7 at 2.0 bpppb at the bin cap rule (BIN_CAP 0x01F), W/NB 32/1, 16/4, 8/16, 8/32, 12 segments each, strict share with the rule's weights 12:18:33:64 | 1.002 samples a clock coded at the packets' pace with 1.000 offered, no beat dropped, every packet equal to the model's, each stream's packets at its input's segment rate (0.990 to 1.005 of the input's period), latency of the last four segments 0.974 to 1.023 of segments 3 to 6; lending mode 1.009 a clock with every stream within 0.977 to 0.994 | one sample a clock sustained (target 1) | `make test`, bench `top` (`streams_sustained`, `streams_sustained_lending`) |
| the same four shapes, 5/3 lossless, half a sample a clock | 0.496 samples a clock coded with 0.500 offered, every packet equal to the model's; latency of the last four segments up to 1.151 (port 1) and 1.246 (port 2) of segments 3 to 6 | half a sample a clock sustained (target 1) | `make test`, bench `top` (`streams_sustained_lossless`) |
| bin cap for a lossy budget, model | smallest cap with every segment at least 98% of its budget over seeds 1 to 3 and NB 1, 4, 16 and 32: 0x008 at 0.5, 0x00F at 1.0, 0x01F at 2.0 and 0x03F at 4.0 bpppb (fill 98.4% to 100%) | target 3 with margin | `make test-model` (`test_rate_cap`) |
| treeprep, groups back to back to different lanes at 115 cycles of memory latency | 2.000 coefficients a clock at NB 1, 4 and 32 from a set's first node (1.69 to 1.97 from its first job, which includes the first memory round trip) | 1.9 | `make test`, bench `treeprep` |
| four streams sent without end, 9/7 at 2.0 bpppb at the bin cap rule, W/NB 256/1, 128/4, 32/16, 16/64, 12 segments each, strict share with the rule's weights 24:36:33:64 | 1,769,472 samples at one sample a clock, no beat dropped, every packet equal to the model's; 1.015 samples a clock coded at the packets' pace, each stream's packets at 0.982 to 0.987 of its input's segment period, latency of the last four segments 0.966 to 0.974 of segments 3 to 6; 0.862 samples a clock from the first beat to the last packet | one sample a clock sustained (target 1) | the test of `make test-streams-large` |
| four streams, 5/3 lossless, the same shapes with NB 3 | 0.500 samples a clock taken, no beat dropped; 0.390 end to end | half a sample a clock (target 1) | `make test`, bench `top` (`streams_53_lossless`) |
| four streams, 9/7 at 2.0 bpppb, BIN_CAP 2.0 bins a coefficient, weights in proportion to the rates, six segments each, lending mode | 1.000 samples a clock taken, every packet equal to the model's; 0.796 samples a clock from the first beat to the last packet; in strict share one segment of the NB 1 stream is dropped for want of a slot | one sample a clock, no drop (target 1) | `make test`, bench `top` (`streams_97_2bpppb_rate_cap_lending`, `streams_97_2bpppb_rate_cap`) |
| four streams, two of them BIL, 9/7 at 2.0 bpppb | 1.000 samples a clock taken, no beat dropped, every packet equal to the model's, 0.605 end to end; staging adds 2.0 B written and 2.0 B read per BIL sample | target 1; 4 B a sample by the specification (NB a multiple of 8) | `make test`, bench `top` (`streams_97_2bpppb_bil`) |
| one BIL stream against BIP (5/3 and 9/7, NB 8 and 13, W 24 and 32, dropouts and short lines that stop inside a band row) | 8 of 8 packets equal to the model's BIP packets at one sample a clock | all | `make test`, bench `top` (`bil_*`) |
| fair share of lane cycles at the top, strict share, weights 4:2:1:1, one lossless stream, every window of 256 dispatches | worst 1.1%, 1.5%, 2.0% and 2.4% from the weight shares | 5% (target 2) | `make test`, bench `top` (`streams_fair_share`) |
| fair share of lane cycles, modelled lanes, strict share, the same weights | worst 3.5% and 3.7% (seeds 1 and 2); a context without work leaves its share idle, lending gives one context 0.999 of the lanes | 5% (target 2) | `make test`, bench `sched` |
| longest wait for a lane in strict share | 6,509 cycles at the top (weight 1, bound 146,857 from the largest dispatch-to-result time seen); 4,702 against bounds of 19,368 to 26,628 with modelled lanes (weight 2, bound 24,208) | the bound of `doc/interface.rst` | `make test`, benches `top` (`streams_fair_share`) and `sched` |
| share of vdwt cycles, weights 4:2:1:1, strict and lending, and with one context sending H = 1 segments | worst 0.7% from the weight shares; a lone context at a share of 0.5 draws 0.4995 (strict) and 0.966 (lending) | 5% | `make test`, bench `vdwt` |
| other streams' segment latency under a fault, four streams, every segment of the three other streams against the fault-free run (24 segments) | worst all-saturated 1.055, dropout 1.304, context reset 1.197, one-line segments 1.203, noise 1.003, unread ring 1.035; mean 0.967 to 1.015; every packet of the other streams byte-identical | at most 1.10 (use case 3) | `make test`, bench `top` (`streams_fault_*`) |
| archive variant, use case 6: eight queues, 19 jobs (5/3 lossless, 9/7 at 1.0 and 2.0 bpppb, BIP and BIL, W 8 to 32, NB 1 to 16, quality order, ROI, 1 to 3 segments with partial last segments) | every job buffer and completion record equal to the model's; with queue 5 aborted mid-job the other 15 entries byte-identical, an ABORTED record, Q_HEAD at the old Q_TAIL, 2 entries skipped, and the next entry DONE | use case 6 | `make test`, bench `archive` (`use_case_6`) |
| archive variant, faults on one queue | job buffers too small (stubs, TRUNCATED), twelve refused descriptors (every check, with its entry and word 13) and a cube read answered with an error (ERROR record, context halted until RESUME): records equal to the model's, the other queues byte-identical | all | `make test`, bench `archive` (`truncated`, `refused`, `axi_error`) |
| fair share of lane cycles, archive, eight queues weighted 1:1:1:1:2:2:3:3, 36 windows from the first dispatch after every queue had one | worst 2.9%, 1.6%, 2.6% and 2.5% (weight 1), 2.0% and 1.4% (weight 2), 0.6% and 1.3% (weight 3) | 5% (target 2) | `make test`, bench `archive` (`fair_share`) |
| archive queue protocol: tails written while queues run on rings of 2 to 16, aborts of empty, idle, disabled and busy queues, across the wrap and twice, restart after an abort, a context disabled or reset in mid-job, a job-buffer write answered with an error, random mixes and random aborts under memory stalls | 13 of 13 runs pass, every job buffer, completion record, head pointer and error entry as the model and the specification give them; `random_mix` and `random_abort` on seeds 3 to 10, run once outside the list, pass too | use case 6 | `make test`, bench `archive` (`queue_tail`, `abort_restart`, `abort_disabled`, `queue_enable`, `write_error`, `disable_mid_job`, `reset_mid_job`, `random_mix`, `random_abort`, `tail_race`) |
| archive queues, requests forced in their exact cycle: RESET between a job start and csr's answer, ABORT in the cycle of the disable, a disable during an abort, ABORT of a disabled queue after Q_ENTRIES was rewritten, Q_TAIL in the abort cycle and in the cycle Q_HEAD moves, a stub entry raised 100 cycles after its packet, a ring and input window shrunk under a descriptor read in flight | the full jobq runs of seeds 1 and 2 and each case on its own pass; before the fixes six of the eight fail (the two Q_TAIL cases passed already); the top-level `archive` runs pass on this version | use case 6 | `make test`, bench `jobq` (`+test=` names each case) |
| archive faults found by reading: a budget stub with no room left in the job buffer whose BUDGET_STUB entry comes 100 cycles after its packet, a job-buffer write refused in the second of three packets, an ABORT of a disabled queue after Q_ENTRIES was made smaller than Q_HEAD, and an enable with Q_HEAD or Q_TAIL outside Q_ENTRIES | before the fixes each failed: the stub record was written before its entry (assertion `packet_entries_in_job` at 8.5 us), the ERROR record counted 5,312 bytes and 3 packets for 2,624 and 1, Q_SKIPPED grew by 65,535 for 1, and the context ran instead of halting; after them all pass, with the full jobq runs of seeds 1 and 2, the csr runs and the pack runs; all 21 top-level `archive` runs of `dv/tests.list` pass on this version, the new `queue_shrink` among them (the same enable and ABORT through the registers, with a RESET and a RESUME of the halted context, one CONFIG_INVALID entry with detail 0x200 and the RESET_DRAIN entry of epoch 2), and `write_error` now compares words 9 and 10 with the model (3,488 bytes, 1 packet) | use case 6 | `make test`, benches `jobq` (`unfit_stub`, `write_refused`, `abort_shrunk_ring`) and `csr` (`+test=archive`, `queue_index`) |
| seeded random runs at the top (one to four ports, BIP and BIL, 5/3 and 9/7, resolution and quality order, ROI, budgets down to the stub, memory stalls, late and stalled ring readers, pauses, resets, commits, lanes and share mode switched mid-run) | 13 of 13 seeds of `dv/tests.list` pass in `make test`, and 24 further seeds (41 to 64) were run once, of which 23 passed and seed 45 passed after a bench fix (its ring readers now get the register port during a drain) and joined the list; each BIL segment sent above the port's rate closed part-way with its packet of H lines equal to the model's and OVERRUN_BEATS within the beats of the line begun | all | `make test`, bench `top` (`random`, seeds 3, 7, 10, 12, 16, 18, 22, 26, 27, 38, 39, 40 and 45; `bil_overrun_last_segment`, the last segment of a BIL port closed by an overrun at H = 35) |
| archive cube source | one queue 0.656 beats a clock (1.31 samples), four queues 4.92 samples a clock | one sample a clock in aggregate | `make test`, bench `jobq` |
| RTL coverage over the suite, lines and branches, from the last full run, on an earlier version (not measured on this one) | 98.9% and 98.7% (8,427 of 8,521 lines, 10,066 of 10,198 branches; every unit above 92%, the shared modules at 64%); 29 of 29 cover points; 11 exclusions, each with its reason in `dv/coverage/exclusions.list` | 90% and every cover point | `make coverage` |
| spectral transform rate | 2.0 samples a cycle for even NB, one beat a cycle always | 2 | `make test`, bench `specdwt` |
| level-1 horizontal rate | 2.000 coefficients a cycle for even NB (NB 8 and 256), 1.998 with four contexts at NB 241 to 256 | 2 | `make test`, bench `hdwt` |
| vertical transform rate | V1 at 2.000 coefficients a cycle from its first operation to its last in all 12 rate runs, seeds 1 and 2 (one context with one job at W 256, four contexts with two jobs each at W 128, 5/3 and 9/7, Lxy 1 to 3); one context with two jobs back to back 1.998, 1.994 and 1.983 (9/7, Lxy 1, 2 and 3); end to end 1.996, 1.989 and 1.967 (9/7) and 1.996, 1.993 and 1.988 (5/3) for one context, 1.992 to 1.999 with four contexts; reads at 2.006 | 2 (V1) | `make test`, bench `vdwt` (`jobs_back_to_back` for two jobs) |
| arithmetic coder rate | 1.000 bins a cycle, back to back | 1 | `make test`, bench `mqc` |
| lane cost | 1.010 cycles a bin; a group capped at 2.0 bpppb holds its bank for at most 132, 1,196 and 4,601 cycles at NB 1, 8 and 32, and one lane codes 6.39, 0.82 and 0.22 such groups per 1,000 clocks back to back (bench `lane`, rda taking a cutoff every clock) | within the lane's share of one sample a clock (480, 3,840 and 15,360 cycles) | `make test`, benches `bpc` and `lane` |
| rda cutoff acceptance, cutoffs back to back | the model's 9/7 cutoffs at 1.000 a clock with no clock waited (13,387 to 13,812 records, seeds 1 to 3, and `back_to_back`, timed from the end of the histogram sweep after reset, 513 clocks); the random cutoffs at 0.749 to 0.786 a clock (seeds 1 to 3), because one segment is built to pop up to 32 hull points at once and the window is refilled one point a clock (1.000 for the random cutoffs without that segment, seeds 1 to 5) | one a clock | `make test`, bench `rda` |
| memory channels at 115 cycles of latency | 1.0 read and 1.0 write beat a cycle, 32 bursts in flight | 32 bursts | `make test`, bench `mem` |
| word growth, worst 3D gain | 21.3 (5/3), 100.4 (9/7) | fits the 32-bit word | `python3 -m ith_model bounds` in `dv/model` |
| fixed-point 9/7 against float64, per coefficient | rounding alone: max 0.41, RMS 0.048; with the constants: max 406, RMS 7.0 on coefficients up to 1.1e6 | stated in the algorithm specification | `python3 -m ith_model error` in `dv/model` |
| proofs | every proof unbounded: mem_quota (k-induction, read and write sides), mem_window and mem_io (the job queues' input window and descriptor ring), sched_once, sched_wait (wait bound), ring_forward (RING_WRITE only forward); mutants M06 and M12 proved equivalent | proved invariants | `make formal` |
| mutants | 27 killed, 2 proved equivalent (M06, M12), 2 waived as equivalent (M03, M09); M13 and M14 left the table with the old treeprep lines, and M32 and M33 were drawn in the new treeprep files | all killed or waived | `make mutants` |
| worst setup slack at the slow corner after synthesis, ideal clock, no wires | csr +602, ingest +66, mem +294, mqc +453, specdwt +597, treeprep +377, sched +141, rda +71, pack +144, hdwt +237, vdwt +194, bpc +194, jobq +393 ps | 0 at 1,739 ps | `make synth-UNIT` (`syn/README.md`) |
| ith_payload_top synthesized whole, before sizing | 2,384,164 cells with 1,629 RAM macros; worst setup slack +33.5 ps, +41.5 ps after sizing, no failing endpoint | 0 at 1,739 ps | `make synth-top` (`syn/README.md`, whole top) |

We read target 4 as "at most 2% worse than the float64 model": the fixed-point
path lands below the float64 MAD in most seeds, which a two-sided reading would
count as misses.

## Known issues

Each line is a missed target, a feature not built yet, a test that fails, or a
weakness found by reading or by a probe.

- This version is not a release. Every feature is built, and no known issue
  is data corruption or a hang, and the whole payload top meets setup before
  layout (+33.5 ps) and `make gate` passes, but a release must also be laid
  out block by block, and layout covers two units whole and pieces of five
  others (below). The archive top has not been synthesized.

- Target 1 at the top is met in steady state at the bin cap rule of the
  interface specification: with 1.94 bins a coefficient (BIN_CAP 0x01F) and
  the rule's weights, four streams of NB 1, 4, 16 and 32 sending one sample a
  clock for 12 segments each are coded at 1.002 samples a clock at the
  packets' pace, with no beat dropped and every packet equal to the model's
  (`streams_sustained`), and the larger run of `make test-streams-large` (W up
  to 256, NB up to 64) codes 1.015 a clock. The lending twin
  (`streams_sustained_lending`) now passes at 1.009 a clock, with each
  stream's last four segments at 0.977 to 0.994 of segments 3 to 6; it missed
  the band (0.949) on the version before this one. The band passes with little
  margin: in `streams_sustained` the latency of port 1 swings between about
  24,000 and 36,000 cycles from segment to segment, so a small change of
  timing anywhere can move a four-segment mean by more than 5%. In 5/3
  lossless at half a sample a clock (`streams_sustained_lossless`) the latency
  of port 1 over the last four segments is 1.151 and of port 2 1.246 of
  segments 3 to 6. The mix is not short of lane cycles. It needs 9.8 lane
  cycles a sample (the model's bins plus 1.3 to 1.5 cycles a chunk), so eight
  lanes at one bin a clock could take about 0.8 samples a clock, and over the
  run each lane codes 50% to 60% of the cycles, rda allocates 27% and pack is
  busy 40%. The latency swings instead, between about 44,000 and 89,000
  cycles, because the four streams close their segments together and a group
  goes to a lane whose second bank is free, however much that lane still has
  queued, rather than wait for a lane that will finish sooner. In 24 of the 48
  segments the group coded last waited more than 10,000 cycles in a bank. The
  last group of port 2's segment 8 goes to lane 6 just as that lane starts a
  port 3 group of 17,251 cycles, while six of the other seven lanes finish
  everything they hold within 4,600 to 10,100 cycles. It waits 16,599 cycles
  in the bank and is reported 28,559 cycles after its dispatch, for 10,556
  cycles of its own. The segment then waits for rda and pack as well, which
  take the four segments one at a time at 5,200 to 9,500 cycles a packet. The
  group trace of the top bench (`+group_trace`, `dv/README.md`) shows each
  wait. A lane choice that waits for a lane whose work ahead is within one
  estimate of the least was tried and is not in the RTL. With it the lossless
  run passes (1.028 at worst) and the all-saturated fault's worst ratio falls
  from 1.351 to 1.184, but port 3 of `streams_sustained` drops to 0.937 of
  segments 3 to 6, out of its band, because some of its last groups then wait
  for dispatch while treeprep loads its groups one at a time. A second
  form of that choice, where a group waits at most its own estimate for such a
  lane, passes the lossless run (1.022, 0.998, 0.974 and 1.029) and keeps
  `streams_sustained` (0.962 at worst), its lending twin and every fault
  figure within 0.05 of this version, but ith_sched then fails synthesis by
  1,035 ps on the chain of compares that finds the least lane work, and by
  78.1 ps with a tree and a registered wait compare. It is not in the RTL. At BIN_CAP 8.0 the lanes stay bin-bound, as the specification says,
  and `streams_97_2bpppb` finishes at 0.603 samples a clock end to end.
- In strict-share mode the four-stream mix at BIN_CAP 2.0 and six segments
  (`streams_97_2bpppb_rate_cap`) still drops a segment of the NB 1 stream for
  want of a slot. The drop is numbered, logged and counted as the
  specification requires, and every packet written equals the model's. The
  lending twin passes (0.796 end to end).
- Use case 3 misses its latency limit for three faults now that every segment
  of the other streams is compared with the fault-free run (eight segments a
  stream): the worst ratio is 1.304 (dropout), 1.197 (context reset) and 1.203
  (one-line segments), with mean ratios of 0.97 to 1.02. The all-saturated
  fault (1.055), noise (1.003) and the unread ring (1.035) pass. Every packet of the
  other streams is byte-identical to the fault-free run. The worst segments
  come from single segments whose latency swings between about 0.8 and 1.2
  times the fault-free run. In `make test` five of the fault runs start
  straight after reset and are compared with the one run of
  `streams_fault_free`, and the unread ring still runs its own fault-free run
  first. The stage figures below were read when every fault test ran its own
  fault-free run first, so its fault run followed it. The top bench prints the
  milestones of every segment in both runs (`milestones` lines). Under the
  all-saturated fault, before the bucket charge below, the
  transform of the other streams ends within 254 cycles of the fault-free run
  and the rise is in coding: in seven of its eight segments port 1's last group
  is coded 4.1k to 8.7k cycles later (segment 4: 41,929 against 33,277 cycles
  after its last beat), for the same lane cycles (222,737 against 222,836). The
  saturated stream's groups cost about a seventh of their usual lane cycles.
  We read the cause from the code and the occupancy table, not from a probe of
  treeprep: within its lane share that stream gives treeprep groups faster
  than treeprep loads them (32 NB clocks a group, one group after another for
  every lane), so it fills the job slots and claims the lanes, and the other
  streams' groups wait behind its loads (lanes idle with work queued rise from
  3.7% to 6.5% of the cycles to 5.7% to 11.5%). Under the dropout the
  transform of the other streams moves by up to 2.0k cycles either way, and
  the worst segment's rise is in the waits for rda and pack (port 1 segment 3:
  2.9k and 7.0k cycles longer, its last group coded 203 cycles later). rda and
  pack take one segment at a time, and rda starts a segment while pack still
  writes the one before, so a segment that completes then can wait for two
  packets of other streams. The bucket now charges a group at least its
  treeprep load in lane cycles (`32 NB N`), which shares treeprep by weight.
  With it the all-saturated fault's worst ratio falls from 1.351 to 1.055
  (mean 0.967), the reset fault's is 1.197, and the dropout and one-line
  faults keep 1.304 and 1.203 with the same segments. The `sched` bench now
  loads a group in 32 NB clocks at NB 2, and its fair share is 3.5% and 3.7%
  (seeds 1 and 2). Letting rda start a segment only while pack holds no other
  context's packet was tried at the top with that charge and is not in the
  RTL: the dropout fault rose to 1.325 and `streams_sustained_lending` left its
  band (ports 1 and 2 at 0.947 and 0.937). Two ways of giving rda and pack headroom were
  tried and are not in the RTL. With rda reading the first burst of each group
  up to eight groups ahead of its walk, and pack keeping every class length
  from its sizing pass, pack is busy 18.5% of the run in place of 38.9% and a
  packet takes 2,400 to 7,500 cycles. The dropout fault falls to 1.140, but the
  reset and one-line faults become 1.224 and 1.214, because the rest of their
  rise is in the transform (port 1's transform ends either about 8,000 or
  14,000 cycles after its last beat, and the fault changes which segments get
  the long one). That version of ith_rda meets timing alone by 16.3 ps. A
  second packet engine in pack removed every wait for pack but put
  `streams_sustained` and its lending twin out of their bands (0.923 and 0.921)
  and doubled pack to 190,888 cells.
- Target 2 in the archive variant passes with the weight-1 queues at up to
  2.9% (3.2% on the version before), within one group of the limit: a weight-1 queue gets about 18 of 256
  dispatches, so one group is about 5.4% of its share and another seed or
  cost mix can go over 5%. The sched bench prints a miss above 5% without
  failing.
- Target 4 on MAD is missed for seed 7, in the model and on the RTL's packets
  (1.627 at W 64, NB 32 and 1.150 at W 64, NB 8), while RRMSE stays within
  1%. The fill of the allocation, taken from the specification, moves one
  bitplane of one group when a slope bin differs by one, and MAD follows that
  group (`dv/model/README.md`, accuracy). At the bin cap rule's 1.0 bpppb cap
  the model meets target 4 on the same cubes (MAD ratios 0.992 and 0.993) but
  MAD itself is about three times larger.
- A lane's next group still waits for the previous one in two places: the mqc
  takes the next start only once the flush is resolved, and the first cutoff
  of the next group waits until the close stage has handed the previous group
  to the report stage. Detail chunks at Ls 1 and 2, and LL chunks past band 0,
  still wait for the chunk before them to leave the walker's read stage.
- With one context, V1 idles between two band block jobs of the context: 119,
  377 and 1,095 clocks at Lxy 1, 2 and 3 (9/7, W 256, NB 8), which keeps V1 at
  1.998, 1.994 and 1.983 coefficients a cycle over two jobs
  (`vdwt.1.jobs_back_to_back`). A context holds one job, sched sends the next
  one after the done of the last, and that done waits for the B response of
  the job's last burst. Letting the next job start while the last one's rows
  finish also needs the strip engine of ith_hdwt, which keeps its lifting state
  per context, to hold two jobs of a context. Four contexts keep V1 at 2.000.
- One BIL port is drained at about 1.2 samples a clock (W 32, NB 8, memory
  latency 115 cycles): every 16 samples of a band row is a single-beat write
  burst and the context's 12 write bursts in flight are full, so a port sent
  at 2.0 samples a clock overruns at line 39 (`bil_53_nb8_full_rate`). The
  specification gives one sample a clock as the BIL rate per port.
- RAM is above the plan: 1.24 Mbit in ith_hdwt, 2.65 Mbit in ith_vdwt, 1.52
  Mbit per lane in ith_bpc, 0.41 Mbit in ith_rda and about 0.28 Mbit of BIL
  staging in ith_ingest (`syn/README.md`, RAM inventory, with the reasons).
- The whole payload top meets setup before layout with little margin, and
  the archive top has not been synthesized. `make synth-top` on this version
  (its `ith_payload_top` half) gives 2,384,164 cells and +33.5 ps with no
  failing endpoint, from an ith_bpc lane into its coder, against the 10% of
  the period (174 ps) that wires will take (`syn/README.md`, whole top).
  After sizing it is +41.5 ps, in the hull of ith_rda. `ith_archive_top` was stopped by the kernel for memory
  after 1 h 51 min in the coarse passes at 9.6 GB and has not been run again.
  Four units pass alone inside that margin: ith_pack (+143.9 ps), ith_ingest
  (+66.1 ps, +440.9 ps after sizing), ith_sched (+141.2 ps) and ith_rda
  (+71.1 ps). A flat run of ith_rda on this version gave -22.9 ps at 18
  endpoints in its hull, where abc results swing by about 40 ps from run to
  run. ith_bpc was not synthesized alone after its close stage.
- Layout covers two of the thirteen units whole or at reduced sizes, and
  pieces of five others. `make pnr` lays out ith_csr whole and one ith_mqc
  coder at 12 codewords, both with every net routed, no DRC violation and
  positive setup and hold slack at both corners (WC setup +6.0 and +6.7 ps,
  BC hold +28.8 and +19.6 ps). Past them, nine runs of sub-units pass to
  the end (ith_mem's firewall limits, four stages of ith_pack, two of
  ith_rda, one of ith_treeprep and one level of ith_specdwt), one
  fails hold at BC by 6.1 ps (`ith_pack_read`), three fail before detailed
  routing (`ith_pack_walk` in clock tree synthesis with the old 2 um macro
  halo, `ith_rda_fin` and `ith_pack_plan` on setup across a boundary that
  the block joins without a register), and the others of the list stop at
  the end of global routing (`syn/README.md`, Layout). No block past ith_csr
  and ith_mqc is covered whole. ith_treeprep_map (63,068 cells), ith_rda_hull
  (48,822) and ith_vdwt_write (74,485) have no legal size under 40,000 cells
  and need their RTL split, and the logic each block keeps in its own module
  is in no run. Two limits of the setup itself came out of these runs. The
  port delays are referred to the ideal clock edge while the clock reaches
  flops 150 to 200 ps and macros up to 543 ps later, so every input into a
  flop or macro needs a chain of hold buffers (3,000 to 8,000 a unit), and
  that chain makes `rst_ni` miss recovery at WC in ith_ingest (-16.0 ps) and
  ith_jobq (-3.3 ps) after global routing. A unit split inside a block gives
  a 20% port budget to each side of a path that the block does not register.
  All runs were made from copies of the repository with the flow's targets
  in two steps, not by `make pnr` in one go.
- The gate-level check covers a reduced payload top. `make gate` passes on this
  version in one run of 57 minutes: the reduced top (two ports, two lanes, W
  up to 32, NB up to 16, small arrays in macros) synthesizes in 25 minutes to
  1,242,933 cells, both packet cases pass on its netlist in Icarus with their
  packets equal to the model's and no unknown control output after reset, and
  the reset X checks of ith_csr, ith_ingest and ith_mem pass
  (`dv/gate/README.md`). Icarus runs the netlist with each gate written as a
  primitive from its Liberty function, because the vendor cell models would
  need about 14 GB; the two agree on the three units' netlists from X.
- The drain of a context RESET can wait on software. Its header-only packet
  needs ring room for the whole budget plus 32 bytes, or an empty ring, so a
  context whose budget is larger than its free ring room completes its drain
  only once software reads the ring. The specification now says so. Random
  seed 45 (budget 4 MB, ring 24 KB) found it through the bench, which read
  no ring while it polled CTRL. A drain's packet that needed only 32 bytes
  would remove the dependence, and is not built.
- A codeword stopped at its coded-store area sets the packet's truncated
  flag and raises one CODED_AREA_FULL entry, held at the pack job so that the
  allocation keeps its timing (`sched` bench, 89 segments with stops a seed;
  `jobq` `area_stop`; `streams_sustained` 1.002 a clock and in its band). The
  specification leaves the order of a segment's CODED_AREA_FULL and
  BUDGET_STUB entries open, and word 8 of an archive record names whichever
  the log took first, but the model's archive records always put
  CODED_AREA_FULL first. No test has a job whose first two entries come from
  one such segment, so the two have not been compared there.
- No cube the random runs draw fills a coded area in the model, so their
  CODED_AREA_FULL check is never exercised at the top, and we found no legal
  stimulus that does. An area holds 32 bits a coefficient plus 64 bytes. In the
  model, uniform random 16-bit samples (the costliest data we tried, 5/3 and
  9/7 lossless, W 8 or 16, NB 1 to 16, Ls 0 to 4, Lxy 0 to 3) take 17.6 to
  18.5 bits a coefficient, and the worst codeword reaches 0.53 of its area.
  The arithmetic coder spent at most 1.25 bits a bin on the adversarial bin
  patterns we tried on one context, so about twice the bins a coefficient
  would be needed. The model's tests reach the area only with shrunken areas.
- Every proof is now unbounded, but the harnesses leave parts out
  (`dv/formal/README.md`). sched_once drives no drain, context reset or epoch,
  and it cuts the outputs that only choose a context or a lane. mem_window and
  mem_io fix the region and layout fields above bit 14, so an address carry
  past bit 20 is never exercised.
- CI aims at half an hour and misses it on this machine when other work
  shares it. A local `.ci/run` of this version (its RTL and tests, from a
  clean clone with an empty HOME) took 2,919 s beside layout runs and the
  sizing of the whole top, at a load of about 20 on eight cores. The test
  step took 2,771 s (449 runs passed, 10 failed as listed, the model's tests
  737 s), and lint, elab, formal (11 proofs) and the mutants (27 killed, 2
  proved, 2 waived) passed. Coverage was 98.9% of lines and 98.8% of
  branches with 33 of 33 cover points. The CI run of an earlier version took
  2,020 s. The same `.ci/run` on the version before, at a load near 30, took
  8,013 s.
- In the local coverage run of this version, 101 points of `ith_lift_step`
  (which now holds the carry-save tree of ith_specdwt) and 9 of the flush of
  `ith_fifo_ram` were never reached, which leaves the shared modules at 61.8%
  of lines and 64.2% of branches.
