# Ithaca-HSIC

Ithaca-HSIC is an on-board hyperspectral image compressor for four concurrent
pushbroom streams of up to 2,048 pixels by 256 bands at 16 bits. Each 64-line
segment goes through a 3D anisotropic wavelet transform, is coded group by group
(8 by 8 pixels in all bands) by a list-free set-partitioning coder and an
arithmetic coder on eight lanes, and is cut to its budget by a slope threshold
before it is written to the stream's ring in memory. The block runs in one
575 MHz clock on ASAP7 and sustains one sample per clock in aggregate.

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
| `rtl/` | the design, one module per file, with a `.f` file list per unit and `ith_payload_top.f` for the whole block |
| `dv/model/` | the Python reference model (encoder, decoder, cube generator, quality criteria) and its tests |
| `dv/unit/` | unit testbenches, each with the independent Python generator of its expected values |
| `dv/common/` | testbench components shared by benches (AXI4 memory model) |
| `dv/formal/` | the SymbiYosys proofs, each with its harness |
| `dv/mutants/` | the mutant table and the list of units whose mutants run |
| `doc/` | specification |
| `syn/` | synthesis and layout setup |
| `sw/` | the register header |
| `scripts/` | the scripts behind the make targets |

## Running

The machine needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, Python 3.11 with NumPy and pytest. `.ci/run` installs the
Python packages, checks that the tools are present, and runs lint, test, elab,
formal and mutants.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` |
| `make test` | every bench of `dv/tests.list`, the model's tests and the register header check |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, or an undriven or multiply driven net |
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
to the reference model's packets, and decoded again by the model.

| unit | what works today |
| --- | --- |
| ith_ingest | four ports, per-port FIFO, framing, short and long lines, dropout and overrun closure, saturation and stuck-column counts, merge by column block, BIL input through a staging store in memory (two line slots per context, tiles read back in BIP order) |
| ith_specdwt | 5/3 and 9/7 spectral lifting for NB 1 to 256 and Ls 0 to 5, one beat a cycle |
| ith_hdwt | level-1 line engine with per-band state, write combining into 256-byte bursts, strip engine for H2 and H3 |
| ith_vdwt | V1 to V3 over column strips, partial segments by row fold, group-major writes, contexts interleaved strip by strip and served by weight from token buckets (strict share or lending) |
| ith_mem | AXI4 master with IDs per unit, firewall, per-context quota, weighted arbitration, 32 bursts in flight per direction, BIL staging clients |
| ith_treeprep | group loading, rounding, descendant and grand-descendant maps at two nodes a cycle |
| ith_bpc | eight list-free set-partitioning lanes with subtree skipping, a walker up to four chunks ahead of the coder, distortion, length tables, cutoff reports, the coded-store area stop |
| ith_mqc | arithmetic coder, one bin a cycle, terminated lengths resolved after the cutoff |
| ith_rda | hull, slope histogram, threshold, fill in group order, quality layers |
| ith_pack | header, group table, resolution and quality order, ROI tier, stub, ring writes |
| ith_sched | segment lifecycle, group dispatch by deficit-weighted round robin with strict-share token buckets (the default) or lending, estimate and correction, lane-enable mask, drains with epochs |
| ith_csr | register map, shadow set with commit, layout at enable, error log, interrupt |

The reference model in `dv/model/` encodes and decodes segments (full decode,
reduced resolution, quality layers, ROI tier) and computes MAD, MAE, RRMSE,
F-lambda and Q(x,y) as defined in "Compression des images hyperspectrales et son
impact sur la qualité des données" (E. Christophe, 2006), section 2.1.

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
| one lane against eight (CTRL[15:8] = 0x01) | same packets; 298,299 against 85,667 cycles | same packets | `make test`, bench `top` (`one_lane`) |
| four streams, 9/7 at 2.0 bpppb, W/NB 64/1, 32/4, 16/32, 32/16, four segments each, lending mode | 311,296 samples in 311,374 cycles (1.000 a clock), no beat dropped, every packet equal to the model's; 0.448 samples a clock from the first beat to the last packet | one sample a clock, no drop (target 1) | `make test`, bench `top` (`streams_97_2bpppb`, and `_nb3` with NB 3) |
| four streams, 5/3 lossless, the same shapes with NB 3 | 0.500 samples a clock taken, no beat dropped; 0.377 end to end | half a sample a clock (target 1) | `make test`, bench `top` (`streams_53_lossless`) |
| four streams, 9/7 at 2.0 bpppb, BIN_CAP 2.0 bins a coefficient, weights in proportion to the rates, six segments each, lending mode | 1.000 samples a clock taken, every packet equal to the model's; 0.692 samples a clock from the first beat to the last packet | one sample a clock (target 1) | `make test`, bench `top` (`streams_97_2bpppb_rate_cap_lending`) |
| four streams, two of them BIL, 9/7 at 2.0 bpppb | 1.000 samples a clock taken, no beat dropped, every packet equal to the model's; staging adds 2.0 B written and 2.0 B read per BIL sample | target 1; 4 B a sample by the specification (NB a multiple of 8) | `make test`, bench `top` (`streams_97_2bpppb_bil`) |
| one BIL stream against BIP (5/3 and 9/7, NB 8 and 13, W 24 and 32, dropouts and short lines that stop inside a band row) | 8 of 8 packets equal to the model's BIP packets at one sample a clock | all | `make test`, bench `top` (`bil_*`) |
| fair share of lane cycles at the top, strict share, weights 4:2:1:1, one lossless stream, every window of 256 dispatches | worst 2.3%, 3.4%, 5.7% and 2.9% from the weight shares | 5% (target 2) | `make test`, bench `top` (`streams_fair_share`) |
| fair share of lane cycles, modelled lanes, strict share, the same weights | worst 4.9% (seeds 1 and 2); a context without work leaves its share idle, lending gives one context 0.999 of the lanes | 5% (target 2) | `make test`, bench `sched` |
| longest wait for a lane in strict share | 40,719 cycles at the top (weight 1, bound 356,504 from the largest dispatch-to-result time seen); 4,104 against a bound of 19,368 to 26,628 with modelled lanes | the bound of `doc/interface.rst` | `make test`, benches `top` (`streams_fair_share`) and `sched` |
| share of vdwt cycles, weights 4:2:1:1, strict and lending, and with one context sending H = 1 segments | worst 0.7% from the weight shares; a lone context at a share of 0.5 draws 0.4995 (strict) and 0.966 (lending) | 5% | `make test`, bench `vdwt` |
| other streams' segment latency under a fault, four streams | all-saturated 1.061, noise 1.058, unread ring 1.038, dropout 1.159, context reset 1.252 times the fault-free run; one stream closing a segment after every line 1.462 | at most 1.10 (use case 3) | `make test`, bench `top` (`streams_fault_*`) |
| spectral transform rate | 2.0 samples a cycle for even NB, one beat a cycle always | 2 | `make test`, bench `specdwt` |
| level-1 horizontal rate | 2.000 coefficients a cycle for even NB (NB 8 and 256), 1.998 with four contexts at NB 241 to 256 | 2 | `make test`, bench `hdwt` |
| vertical transform rate | 1.93 (Lxy 1), 1.77 (Lxy 3, 9/7, one context), 1.87 (two contexts) coefficients a cycle | 2 | `make test`, bench `vdwt` |
| arithmetic coder rate | 1.000 bins a cycle, back to back | 1 | `make test`, bench `mqc` |
| lane cost | 1.017 cycles a bin and 1.71 cycles a chunk beyond its bins; a group capped at 2.0 bpppb takes at most 250, 1,411 and 5,132 cycles at NB 1, 8 and 32 | within the lane's share of one sample a clock (480, 3,840 and 15,360 cycles) | `make test`, benches `bpc` and `lane` |
| memory channels at 115 cycles of latency | 1.0 read and 1.0 write beat a cycle, 32 bursts in flight | 32 bursts | `make test`, bench `mem` |
| word growth, worst 3D gain | 21.3 (5/3), 100.4 (9/7) | fits the 32-bit word | `python3 -m ith_model bounds` in `dv/model` |
| fixed-point 9/7 against float64, per coefficient | rounding alone: max 0.41, RMS 0.048; with the constants: max 406, RMS 7.0 on coefficients up to 1.1e6 | stated in the algorithm specification | `python3 -m ith_model error` in `dv/model` |
| proofs | mem_quota (depth 24), mem_window (23) and sched_once (20) bounded; sched_wait (wait bound) and ring_forward (RING_WRITE only forward) unbounded; mutants M12 and M14 proved equivalent, unbounded | proved invariants | `make formal` |
| mutants | 25 killed, 2 proved equivalent (M12, M14), 2 waived as equivalent (M03, M09), 1 known issue (M06) | all killed or waived | `make mutants` |
| worst setup slack at the slow corner after synthesis, ideal clock, no wires | csr +577, ingest +266, mem +355, mqc +431, specdwt +535, treeprep +286, sched +114, rda +19, pack +74, hdwt +237, vdwt +177, bpc -64 (-60 after sizing) ps | 0 at 1,739 ps | `make synth` (`syn/README.md`) |

We read target 4 as "at most 2% worse than the float64 model": the fixed-point
path lands below the float64 MAD in most seeds, which a two-sided reading would
count as misses.

## Known issues

Each line is a missed target, a feature not built yet, a test that fails, or a
weakness found by reading or by a probe.

- Target 1 holds only as long as the block's buffering lasts. Over four
  segments per stream no beat is dropped at one sample a clock, but with a bin
  cap of 8.0 bins a coefficient, which gives the lanes no headroom, the block
  finishes at 0.448 samples a clock from the first beat to the last packet.
  With BIN_CAP at 2.0 (every segment still at least 99.4% of its budget) and
  lending it finishes at 0.692. The NB 1 stream costs about 30 lane cycles a
  sample, because a 64-sample group still pays a lane's per-group overhead.
  The larger run (`make test-streams-large`) has no figure yet.
- In strict-share mode the four-stream mix at BIN_CAP 2.0 and six segments
  (`streams_97_2bpppb_rate_cap`) cannot keep up: contexts 0 and 1 find no free
  segment slot and drop whole input segments as overrun, as the specification
  requires. Every packet written equals the model's packet of the segment it
  holds, but the bench matches packets by position and waits for the dropped
  ones until the watchdog. Two causes were found. The NB 1 stream at weight 4
  of 76 gets exactly the vdwt cycles it needs, with nothing to spare. A lane
  reports as its cost the clocks up to the hand-off of its group, including
  the wait for rda's single cutoff input, which other contexts' groups share,
  where the specification counts the clocks the lane holds the group's bank
  (1,252 against 290 cycles a group for the NB 1 stream). The lending twin
  passes.
- A segment dropped at its start (no free slot) takes no segment number, so
  its OVERRUN entry and the next packet carry the same number. The
  specification does not say which is intended.
- One-line segments on one port raise another stream's segment latency by
  46%, against 10% (`streams_fault_line_segments`). The block no longer
  stalls on them.
- Use case 3 misses its latency limit for two faults: a line dropout raises
  another stream's segment latency by 16% and a context reset by 25%, against
  10% (`streams_fault_dropout`, `streams_fault_reset`). Every packet of the
  other streams is still byte-identical to the fault-free run.
- Target 2 at the top misses by 0.7 points: a weight-1 9/7 stream is 5.7% off
  its share in one window of 256 dispatches (`streams_fair_share`). The
  scheduler bench, with modelled lanes, passes with 4.9%.
- Target 4 on MAD is missed for seed 7, in the model and on the RTL's packets
  (1.627 at W 64, NB 32 and 1.150 at W 64, NB 8), while RRMSE stays within
  1%. The fill of the allocation, taken from the specification, moves one
  bitplane of one group when a slope bin differs by one, and MAD follows that
  group (`dv/model/README.md`, accuracy).
- vdwt reaches 1.77 coefficients a cycle at Lxy 3 with 9/7 (5/3 reaches 1.96):
  V1 waits for a group-buffer slot while V2 and V3 of the slot's previous
  column run up to three strips behind.
- One BIL port sent faster than about 1.0 to 1.3 samples a clock overruns its
  two staging slots (W 32, NB 8: the segment closes at line 30 at 2.0 samples
  a clock, and is whole at 0.99), where BIP takes 2.0
  (`bil_53_nb8_full_rate`). Staging writes are single beats, and a change of
  input order at re-enable before the staged lines have drained is not
  guarded.
- RAM is above the plan: 1.24 Mbit in ith_hdwt (four contexts by two fronts by
  32 open units need 512 kbit alone), 2.65 Mbit in ith_vdwt (four group
  columns per context), 1.44 Mbit per lane in ith_bpc, and about 0.28 Mbit of
  BIL staging in ith_ingest (`syn/README.md`, RAM inventory).
- A lane starts its next group only after the previous group's report, so the
  report and the store drain are not overlapped with coding.
- rda allocates a context's next segment only after that context's previous
  packet has been packed, so a context's allocation and packing do not
  overlap. The cost in throughput has not been measured.
- Timing is not closed in ith_bpc (-63.5 ps, the walker's significance-RAM
  address). ith_rda (+18.6 ps), ith_pack (+73.8 ps before sizing) and
  ith_sched (+114.1 ps) pass inside the 10% margin that wires will take.
  Several units changed after their last synthesis run (`syn/README.md`). The
  whole core has not been synthesized: a run was stopped after 60 minutes for
  memory. Layout (`make pnr`) and the gate-level check have not been run.
- The archive variant is not built; its registers are reserved.
- Coverage collection is not set up. sched_once, mem_quota and mem_window are
  bounded proofs; sched_wait proves the dispatch choice of ith_sched_pick with
  the buckets as free inputs; ring_forward proves ith_pack with its other
  stages free.
- Mutant M06 survives: its miter proves the close valid and the close record
  while valid, but the port's use of the record only with its valid is by
  reading.
- A probe of the ingest bench, not in the suite and not analysed in the RTL:
  three back-to-back segments of one context whose first lines never complete
  carried the third segment's samples where the second's were expected, with
  a DROPOUT entry one segment number low. It may be the probe's model of slot
  offers, or the segment numbering of dropped segments above, rather than a
  fault of the design.
