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
and the coverage figures from one run), elab, formal and mutants.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` |
| `make test` | every bench of `dv/tests.list`, the model's tests and the register header check; with `COVERAGE=1` it is `make coverage` |
| `make coverage` | the same suite built with line and cover-point coverage, then lines and branches per unit against 90% (`dv/coverage/` holds the exclusions and their reasons) |
| `make elab` | Yosys reads both tops and fails on a latch, a loop, or an undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal/` |
| `make mutants` | the mutant rows of units whose benches pass, each against its bench |
| `make test-unit-NAME SEED=N` | one bench (top-level tests take `SIM_ARGS=+test=NAME scripts/run_unit.sh top 1`) |
| `make test-model` | the model's tests alone |
| `make test-streams-large` | the four-stream throughput test at W up to 256 and NB up to 64, outside CI |
| `make synth` | ASAP7 synthesis and slow-corner timing of every unit, outside CI (`syn/README.md`) |

## Features

All twelve units are built and wired in `ith_core`. Streams go end to end
through the payload top, one at a time and four at once, in BIP and BIL:
samples in on the sensor ports, packets out in the rings, byte for byte equal
to the reference model's packets, and decoded again by the model. The archive
top runs jobs from eight queues end to end in the same way, with job buffers
and completion records equal to the model's.

| unit | what works today |
| --- | --- |
| ith_ingest | four ports, per-port FIFO, framing, short and long lines, dropout and overrun closure, saturation and stuck-column counts, merge by column block, BIL input through a staging store in memory (two line slots per context, tiles read back in BIP order); a dropped segment keeps its number; in the archive variant, ports fed under tready by the job queues |
| ith_specdwt | 5/3 and 9/7 spectral lifting for NB 1 to 256 and Ls 0 to 5, one beat a cycle |
| ith_hdwt | level-1 line engine with per-band state, write combining into 256-byte bursts, strip engine for H2 and H3 |
| ith_vdwt | V1 to V3 over column strips, partial segments by row fold, group rows written as soon as they are complete, contexts interleaved strip by strip and served by weight from token buckets (strict share or lending) |
| ith_mem | AXI4 master with IDs per unit, firewall, per-context quota, weighted arbitration, 32 bursts in flight per direction, BIL staging clients, and in the archive variant the job-queue clients with their input window and descriptor ring |
| ith_treeprep | group loading, rounding, descendant and grand-descendant maps at two nodes a cycle |
| ith_bpc | eight list-free set-partitioning lanes with subtree skipping, a walker up to four chunks ahead of the coder, distortion, length tables, cutoff reports from a report stage that overlaps the next group, the coded-store area stop |
| ith_mqc | arithmetic coder, one bin a cycle, terminated lengths resolved after the cutoff |
| ith_rda | hull pipelined at up to one cutoff a clock, slope histogram, threshold, fill in group order, quality layers |
| ith_pack | header, group table, resolution and quality order, ROI tier, stub, ring writes; job-buffer output in the archive variant (no wrap, no wait, the stub for want of space) |
| ith_sched | segment lifecycle, group dispatch by deficit-weighted round robin with strict-share token buckets (the default) or lending, estimate and correction, lane-enable mask, drains with epochs, a context's next allocation overlapped with its previous packet when the ring has room for both |
| ith_csr | register map, shadow set with commit, layout at enable, error log, interrupt; in the archive variant eight contexts, the queue registers, ABORT, and the latch of each job's geometry, settings and job buffer |
| ith_jobq | archive variant only: descriptor fetch and checks, the cube read from memory into ingest, completion records, abort and halt with the skip of pending entries |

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
| four streams, 9/7 at 2.0 bpppb, W/NB 64/1, 32/4, 16/32, 32/16, four segments each, lending mode | 311,296 samples in 311,374 cycles (1.000 a clock), no beat dropped, every packet equal to the model's; 0.585 samples a clock from the first beat to the last packet (0.588 with NB 3) | one sample a clock, no drop (target 1) | `make test`, bench `top` (`streams_97_2bpppb`, and `_nb3` with NB 3) |
| four streams, 9/7 at 2.0 bpppb, W up to 256 and NB up to 64, two segments each, lending mode | 2,752,512 samples in 2,753,130 cycles (1.000 a clock), no beat dropped, every packet equal to the model's; 0.553 end to end | one sample a clock, no drop (target 1) | `make test-streams-large`, run before rda took a cutoff a clock |
| four streams, 5/3 lossless, the same shapes with NB 3 | 0.500 samples a clock taken, no beat dropped; 0.383 end to end | half a sample a clock (target 1) | `make test`, bench `top` (`streams_53_lossless`) |
| four streams, 9/7 at 2.0 bpppb, BIN_CAP 2.0 bins a coefficient, weights in proportion to the rates, six segments each, lending mode | 1.000 samples a clock taken, every packet equal to the model's; 0.767 samples a clock from the first beat to the last packet; in strict share one segment of the NB 1 stream is dropped for want of a slot | one sample a clock, no drop (target 1) | `make test`, bench `top` (`streams_97_2bpppb_rate_cap_lending`, `streams_97_2bpppb_rate_cap`) |
| four streams, two of them BIL, 9/7 at 2.0 bpppb | 1.000 samples a clock taken, no beat dropped, every packet equal to the model's, 0.575 end to end; staging adds 2.0 B written and 2.0 B read per BIL sample | target 1; 4 B a sample by the specification (NB a multiple of 8) | `make test`, bench `top` (`streams_97_2bpppb_bil`) |
| one BIL stream against BIP (5/3 and 9/7, NB 8 and 13, W 24 and 32, dropouts and short lines that stop inside a band row) | 8 of 8 packets equal to the model's BIP packets at one sample a clock | all | `make test`, bench `top` (`bil_*`) |
| fair share of lane cycles at the top, strict share, weights 4:2:1:1, one lossless stream, every window of 256 dispatches | worst 0.7%, 1.8%, 2.6% and 2.4% from the weight shares | 5% (target 2) | `make test`, bench `top` (`streams_fair_share`) |
| fair share of lane cycles, modelled lanes, strict share, the same weights | worst 3.9% (seeds 1 and 2); a context without work leaves its share idle, lending gives one context 0.999 of the lanes | 5% (target 2) | `make test`, bench `sched` |
| longest wait for a lane in strict share | 12,638 cycles at the top (weight 1, bound 135,272 from the largest dispatch-to-result time seen); 4,104 against a bound of 19,368 to 26,628 with modelled lanes | the bound of `doc/interface.rst` | `make test`, benches `top` (`streams_fair_share`) and `sched` |
| share of vdwt cycles, weights 4:2:1:1, strict and lending, and with one context sending H = 1 segments | worst 0.7% from the weight shares; a lone context at a share of 0.5 draws 0.4995 (strict) and 0.966 (lending) | 5% | `make test`, bench `vdwt` |
| other streams' segment latency under a fault, four streams | all-saturated 1.125, unread ring 1.187, noise 1.310, dropout 1.336, context reset 1.372 times the fault-free run; one stream closing a segment after every line 1.446 | at most 1.10 (use case 3) | `make test`, bench `top` (`streams_fault_*`) |
| archive variant, use case 6: eight queues, 19 jobs (5/3 lossless, 9/7 at 1.0 and 2.0 bpppb, BIP and BIL, W 8 to 32, NB 1 to 16, quality order, ROI, 1 to 3 segments with partial last segments) | every job buffer and completion record equal to the model's; with queue 5 aborted mid-job the other 15 entries byte-identical, an ABORTED record, Q_HEAD at the old Q_TAIL, 2 entries skipped, and the next entry DONE | use case 6 | `make test`, bench `archive` (`use_case_6`) |
| archive variant, faults on one queue | job buffers too small (stubs, TRUNCATED), twelve refused descriptors (every check, with its entry and word 13) and a cube read answered with an error (ERROR record, context halted until RESUME): records equal to the model's, the other queues byte-identical | all | `make test`, bench `archive` (`truncated`, `refused`, `axi_error`) |
| fair share of lane cycles, archive, eight queues weighted 1:1:1:1:2:2:3:3 | worst 22.0% to 26.8% (weight 1), 10.2% and 11.0% (weight 2), 9.2% and 9.8% (weight 3) | 5% (target 2) | `make test`, bench `archive` (`fair_share`) |
| archive cube source | one queue 0.656 beats a clock (1.31 samples), four queues 4.92 samples a clock | one sample a clock in aggregate | `make test`, bench `jobq` |
| RTL coverage over the suite, lines and branches | 98.7% and 98.5% (8,235 of 8,340 lines, 9,827 of 9,979 branches; every unit above 92%, the shared modules at 64%); 29 of 29 cover points; 11 exclusions, each with its reason in `dv/coverage/exclusions.list` | 90% and every cover point | `make coverage` |
| spectral transform rate | 2.0 samples a cycle for even NB, one beat a cycle always | 2 | `make test`, bench `specdwt` |
| level-1 horizontal rate | 2.000 coefficients a cycle for even NB (NB 8 and 256), 1.998 with four contexts at NB 241 to 256 | 2 | `make test`, bench `hdwt` |
| vertical transform rate, end to end | 1.996, 1.989 and 1.967 (9/7, Lxy 1, 2 and 3), 1.996, 1.993 and 1.988 (5/3) coefficients a cycle for one context at W 256; 1.992 to 1.999 with four contexts; reads at 2.006 | 2 | `make test`, bench `vdwt` |
| arithmetic coder rate | 1.000 bins a cycle, back to back | 1 | `make test`, bench `mqc` |
| lane cost | 1.014 cycles a bin; a group capped at 2.0 bpppb holds its bank for at most 229, 1,369 and 4,768 cycles at NB 1, 8 and 32, and one lane codes 4.63, 0.80 and 0.22 such groups per 1,000 clocks back to back | within the lane's share of one sample a clock (480, 3,840 and 15,360 cycles) | `make test`, benches `bpc` and `lane` |
| rda cutoff acceptance, the model's 9/7 cutoffs back to back | 0.995 and 0.987 a clock (seeds 1 and 2); 0.960 in `back_to_back` | one a clock | `make test`, bench `rda` |
| memory channels at 115 cycles of latency | 1.0 read and 1.0 write beat a cycle, 32 bursts in flight | 32 bursts | `make test`, bench `mem` |
| word growth, worst 3D gain | 21.3 (5/3), 100.4 (9/7) | fits the 32-bit word | `python3 -m ith_model bounds` in `dv/model` |
| fixed-point 9/7 against float64, per coefficient | rounding alone: max 0.41, RMS 0.048; with the constants: max 406, RMS 7.0 on coefficients up to 1.1e6 | stated in the algorithm specification | `python3 -m ith_model error` in `dv/model` |
| proofs | mem_quota (depth 24), mem_window (23) and sched_once (20) bounded; sched_wait (wait bound) and ring_forward (RING_WRITE only forward) unbounded; mutants M06, M12 and M14 proved equivalent, unbounded | proved invariants | `make formal` |
| mutants | 25 killed, 3 proved equivalent (M06, M12, M14), 2 waived as equivalent (M03, M09) | all killed or waived | `make mutants` |
| worst setup slack at the slow corner after synthesis, ideal clock, no wires | csr +471, ingest +170, mem +294, mqc +453, specdwt +535, treeprep +286, sched +280, rda +236, pack +118, hdwt +237, vdwt +194, bpc +42, jobq +70 ps | 0 at 1,739 ps | `make synth-UNIT` (`syn/README.md`) |

We read target 4 as "at most 2% worse than the float64 model": the fixed-point
path lands below the float64 MAD in most seeds, which a two-sided reading would
count as misses.

## Known issues

Each line is a missed target, a feature not built yet, a test that fails, or a
weakness found by reading or by a probe.

- Target 1 holds only as long as the block's buffering lasts. Over four
  segments per stream no beat is dropped at one sample a clock, but the block
  finishes at 0.585 samples a clock from the first beat to the last packet with
  a bin cap of 8.0 bins a coefficient (`streams_97_2bpppb`), 0.767 with 2.0 in
  lending mode, and 0.553 in the larger run (`make test-streams-large`, not
  rerun since rda takes a cutoff a clock). The NB 1 stream still costs about
  12.5 lane cycles a sample, mostly because at Ls 0 each chunk waits about six
  clocks for the previous one to leave the walker's read stage.
- In strict-share mode the four-stream mix at BIN_CAP 2.0 and six segments
  (`streams_97_2bpppb_rate_cap`) drops segment 3 of the NB 1 stream for want
  of a slot. The drop is numbered, logged and counted as the specification
  requires, and every packet written equals the model's. The lending twin
  passes.
- Use case 3 misses its latency limit for every fault: another stream's
  segment latency rises 12.5% (all-saturated), 18.7% (unread ring), 31.0%
  (noise), 33.6% (dropout), 37.2% (context reset) and 44.6% (one-line
  segments) against 10% (`streams_fault_*`), while every packet of the other
  streams is byte-identical to the fault-free run. The healthy stream's lane cycles stay
  within 1%, so the delay is elsewhere; the shared treeprep loader (not
  charged to the share), rda's walk over 512 bins a segment with one memory
  round trip per group, and the order of pack between contexts are the
  candidates, none confirmed. The ratios also move by several points with the
  bench's own register traffic.
- Target 2 is missed in the archive variant: with eight strict-share queues
  weighted 1:1:1:1:2:2:3:3 the weight-1 queues are 22.0% to 26.8% off their
  share, the others 9.2% to 11.0% (`archive` `fair_share`). The four-stream
  payload case passes.
- Target 4 on MAD is missed for seed 7, in the model and on the RTL's packets
  (1.627 at W 64, NB 32 and 1.150 at W 64, NB 8), while RRMSE stays within
  1%. The fill of the allocation, taken from the specification, moves one
  bitplane of one group when a slope bin differs by one, and MAD follows that
  group (`dv/model/README.md`, accuracy).
- rda takes the model's cutoffs at 0.960 to 0.995 a clock back to back, not one
  a clock: a pop whose next point is not among the bins worked out ahead costs
  two more clocks (`rda.1.back_to_back`). A lane holds one group in its report
  stage, so while rda is slow an NB 1 lane is limited by its report (262
  against 233 clocks a group).
- A start of segment that arrives within about three clocks of the previous
  one, while that segment's open record is still on its way to sched, is
  dropped as if no slot were free, because the port sees only sched's
  registered slot offer (`ingest.1.open_window`).
- With one context vdwt reaches 1.967 coefficients a cycle at Lxy 3 with 9/7,
  because a context holds one job and the job's last group rows finish before
  the next starts. Four contexts reach 1.992 or more.
- One BIL port sent faster than about 1.0 to 1.3 samples a clock overruns its
  two staging slots (W 32, NB 8: the segment closes at line 30 at 2.0 samples
  a clock, and is whole at 0.99), where BIP takes 2.0
  (`bil_53_nb8_full_rate`). Staging writes are single beats, and a change of
  input order at re-enable before the staged lines have drained is not
  guarded.
- RAM is above the plan: 1.24 Mbit in ith_hdwt (four contexts by two fronts by
  32 open units need 512 kbit alone), 2.65 Mbit in ith_vdwt (four group
  columns per context, of which 9/7 at Lxy 3 fills 28 of 32 group rows), 1.52
  Mbit per lane in ith_bpc (the chunk memories hold two groups for the report
  stage), 0.41 Mbit in ith_rda (two hull banks), and about 0.28 Mbit of BIL
  staging in ith_ingest (`syn/README.md`, RAM inventory). The job queues' word
  FIFOs are 257 bits wide and take 48 macros in the archive variant.
- Timing: ith_bpc (+41.8 ps), ith_jobq (+70.1 ps), ith_pack (+118.2 ps) and
  ith_ingest (+170.4 ps) pass inside the 10% margin that wires will take
  (`syn/README.md`). Neither top has been synthesized whole: two runs of
  `ith_payload_top` reached Yosys's fine passes after about 35 minutes and
  were stopped at about 8 GB when the machine ran short of memory beside other
  work (the slang front end gives every instance its own module, so
  hierarchical synthesis does not share the eight lanes). Layout (`make pnr`) and the gate-level check have not been run.
- Archive variant: check 6 (work size) is reported only for a descriptor that
  passes every other check, because csr answers at job start; a completion
  record waits 32 cycles for the job's error entries, so an entry held up
  longer is missing from word 8; one cube read error can log two AXI_RESPONSE
  entries; disabling a context in mid-job writes no record, a case the specification does not
  settle. No proof covers the input window or the descriptor ring firewall.
- Coverage makes the suite slow: CI's test step, built with coverage, took
  2,737 s on a machine shared with another run, and most of it is the top
  bench. Lines of `ith_lift_step` (71 points) and the flush of `ith_fifo_ram`
  are never reached, which leaves the shared modules at 64%.
- sched_once, mem_quota and mem_window are bounded proofs; sched_wait proves
  the dispatch choice of ith_sched_pick with the buckets as free inputs;
  ring_forward proves ith_pack with its other stages free; the M06 proof
  covers the payload port only (`Archive = 0`).
