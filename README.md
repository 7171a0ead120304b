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
| `dv/mutants/` | the mutant table and the list of units whose mutants run |
| `doc/` | specification |
| `syn/` | synthesis and layout setup |
| `sw/` | the register header |
| `scripts/` | the scripts behind the make targets |

## Running

The machine needs Verilator 5, slang, Yosys with read_slang, Python 3.11 with
NumPy and pytest. `.ci/run` installs the Python packages and checks that the
tools are present.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/` |
| `make test` | every bench of `dv/tests.list`, the model's tests and the register header check |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, or an undriven or multiply driven net |
| `make mutants` | the mutant rows of units whose benches pass, each against its bench |
| `make test-unit-NAME SEED=N` | one bench |
| `make test-model` | the model's tests alone |

## Features

All twelve units are built and wired in `ith_core`, and one stream goes end to
end through the payload top: samples in on a sensor port, packets out in the
ring, byte for byte equal to the reference model's packets.

| unit | what works today |
| --- | --- |
| ith_ingest | four ports, per-port FIFO, framing, short and long lines, dropout and overrun closure, saturation and stuck-column counts, merge by column block |
| ith_specdwt | 5/3 and 9/7 spectral lifting for NB 1 to 256 and Ls 0 to 5, one beat a cycle |
| ith_hdwt | level-1 line engine with per-band state, write combining into 256-byte bursts, strip engine for H2 and H3 |
| ith_vdwt | V1 to V3 over column strips, partial segments by row fold, group-major writes, contexts interleaved strip by strip |
| ith_mem | AXI4 master with IDs per unit, firewall, per-context quota, weighted arbitration, 32 bursts in flight per direction |
| ith_treeprep | group loading, rounding, descendant and grand-descendant maps at two nodes a cycle |
| ith_bpc | eight list-free set-partitioning lanes with subtree skipping, distortion, length tables, cutoff reports |
| ith_mqc | arithmetic coder, one bin a cycle, terminated lengths resolved after the cutoff |
| ith_rda | hull, slope histogram, threshold, fill in group order, quality layers |
| ith_pack | header, group table, resolution and quality order, ROI tier, stub, ring writes |
| ith_sched | segment lifecycle, deficit-weighted group dispatch with estimate and correction, drains with epochs |
| ith_csr | register map, shadow set with commit, layout at enable, error log, interrupt |

The reference model in `dv/model/` encodes and decodes segments (full decode,
reduced resolution, quality layers, ROI tier) and computes MAD, MAE, RRMSE,
F-lambda and Q(x,y) as defined in "Compression des images hyperspectrales et son
impact sur la qualité des données" (E. Christophe, 2006), section 2.1.

## Measured results

Every figure below was printed by the bench or command named beside it; `make
test` runs all of the benches. None of them comes from synthesis or layout.

| figure | value | target | measured by |
| --- | --- | --- | --- |
| packets equal to the model, one stream (5/3 lossless at NB 1, 8, 13 and 200; 9/7 at 2.0 and 1.0 bpppb; H = 1, 5, 8, 63; all-zero; a budget below the headers; reset in mid-traffic) | 13 of 13 tests | all | `make test`, bench `top` |
| 9/7 segment size, W 32, NB 8 | 4,094 of 4,096 bytes (99.95%) at 2.0 bpppb, 2,044 of 2,048 (99.80%) at 1.0 bpppb | 97% to 100% (target 3) | `make test`, bench `top` (`lossy_97_2bpppb`, `lossy_97_1bpppb`) |
| segment size against budget, model | 99.34% to 99.98% over 10 cases | 97% to 100% (target 3) | `make test-model` (`test_rate_fill`) |
| RRMSE against the float64 model at 1.0 bpppb, seeds 7 to 11 | ratio 0.986 to 1.011 | within 2% (target 4) | `python3 -m ith_model accuracy` in `dv/model` |
| MAD against the float64 model at 1.0 bpppb, seeds 7 to 11 | ratio 0.94 to 0.97, and 1.63 for seed 7 | within 2% (target 4) | `python3 -m ith_model accuracy` in `dv/model` |
| fair share of lane cycles, weights 4:2:1:1, one lossless stream, every window of 256 dispatches | worst 3.8% from the weight share | 5% (target 2) | `make test`, bench `sched` (lanes are modelled) |
| spectral transform rate | 2.0 samples a cycle for even NB, one beat a cycle always | 2 | `make test`, bench `specdwt` |
| level-1 horizontal rate | 2.0 coefficients a cycle for even NB | 2 | `make test`, bench `hdwt` |
| vertical transform rate | 1.93 (Lxy 1), 1.78 (Lxy 3, one context), 1.87 (two contexts) coefficients a cycle | 2 | `make test`, bench `vdwt` |
| arithmetic coder rate | 1.000 bins a cycle, back to back | 1 | `make test`, bench `mqc` |
| lane cost | 1.07 to 1.09 cycles a bin, about 6 to 9 cycles more a chunk | about 1 a bin | `make test`, benches `bpc` and `lane` |
| memory channels at 115 cycles of latency | 1.0 read and 1.0 write beat a cycle, 32 bursts in flight | 32 bursts | `make test`, bench `mem` |
| word growth, worst 3D gain | 21.3 (5/3), 100.4 (9/7) | fits the 32-bit word | `python3 -m ith_model bounds` in `dv/model` |
| fixed-point 9/7 against float64, per coefficient | rounding alone: max 0.41, RMS 0.048; with the constants: max 406, RMS 7.0 on coefficients up to 1.1e6 | stated in the algorithm specification | `python3 -m ith_model error` in `dv/model` |
| mutants | 24 killed, 2 waived as equivalent, 4 listed below | all killed or waived | `make mutants` |
| bounded proofs: memory quota, memory window, each group dispatched once | pass at depths 24, 23 and 19 | proved invariants | `make formal` |
| worst setup slack at the slow corner after synthesis, ideal clock, no wires | csr +498, ingest +474, mem +518, mqc +431, specdwt +535, treeprep +46, rda -223 (+9 after sizing), sched -113 (before its lane results were registered), bpc -162, pack -1,517 (-205 after sizing) ps | 0 at 1,739 ps | `make synth` (`syn/README.md`) |

We read target 4 as "at most 2% worse than the float64 model": the fixed-point
path lands below the float64 MAD in four of five seeds, which a two-sided reading
would count as misses.

## Known issues

Each line is a missed target, a feature not built yet, or a test that fails.

- Strict-share mode is not built: lanes are dispatched work-conserving in both
  modes, and vdwt serves contexts round robin without weights or token buckets, so
  the isolation latency bound (use case 3) is not enforced.
- Only one stream has been run end to end. Four-stream traffic, the isolation
  cases of use case 3, the fair share at the top level, and throughput target 1
  (one sample a cycle over four segments per stream with no drop) have no test
  yet.
- Target 4 on MAD is missed for seed 7 (1.63 times the float64 MAD) in the model,
  and has not been measured on the RTL.
- vdwt reaches 1.78 coefficients a cycle for one context at Lxy 3, below 2; two
  interleaved contexts reach 1.87.
- RAM is above the plan: about 1.5 Mbit in ith_hdwt, 2.6 Mbit in ith_vdwt and
  1.44 Mbit per lane in ith_bpc.
- A lane spends about 6 to 9 cycles per chunk beyond its bins and starts its next
  group only after the previous group's report and writes, so groups with NB of 8
  or less miss the lane budget of the lossy rate.
- The bin where a full coded-store area stops a group differs between the lanes
  (the latest chunk whose lengths all fit) and the model (the last whole chunk
  before the stopping bin); no test reaches a full area.
- The ring-room gate that keeps a full ring from holding other contexts' packets
  is only exercised with one context (an empty ring always counts as room); no
  test fills one ring while another context is running.
- The archive variant and BIL input are not built; their registers and memory
  clients are reserved.
- Timing is not closed: bpc (-162 ps, byte path into the coded-store writer),
  pack (-205 ps after sizing), sched (-113 ps, measured before its lane results
  were registered), and hdwt and vdwt, whose FIFO-driven RAM addresses fan out to
  hundreds of macro pins (-5 ns and -9 ns after sizing, measured with a raised
  memory limit). Layout (`make pnr`), the whole-core synthesis and the
  gate-level check have not been run.
- Coverage collection is not set up. Two of the four invariants are not proved:
  the bound on a backlogged stream's wait for a lane, and ring pointers moving
  only forward. The three proofs that exist are bounded.
- Four mutants survive and need tests (rows M01, M06, M12 and M14 of
  `dv/mutants/table.tsv`; M14 is equivalent by reading but its proof did not
  finish).
