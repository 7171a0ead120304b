# Reference model

The model is a transaction-level Python version of the compressor, written from
the algorithm and interface specifications alone. It takes a cube of 16-bit
samples, cuts it into 64-line segments and produces the same packets the block
writes to its ring, byte for byte. It also decodes packets, so every test can
close the loop from samples to samples. It needs Python 3.11 with NumPy, and
pytest for its own tests.

| module | contents |
| --- | --- |
| `cube.py` | seeded test cubes: endmember mixtures with smooth spectra, noise, stuck columns, saturated pixels, and the sine mixture of three endmembers |
| `transform.py` | level shift, 5/3 and 9/7 lifting (fixed point and float64), row fold, Mallat order, group layout, segment buffer and coefficient store images |
| `tree.py` | band sizes, resolution classes, parents and children, dmax and gmax maps, lane node records |
| `coder.py` | bins of a chunk (context, bin, distortion decrement) and the group decoder |
| `mq.py` | arithmetic encoder with exact interval tops and terminated lengths, and the decoder |
| `group.py` | one group coded: codewords, length table, rates R_k, distortions D_k, bin events; coded-store areas and stride |
| `rda.py` | hull, slope histogram, threshold, fill, quality layers |
| `packet.py` | header, group table, portion order, stub |
| `segment.py` | a segment encoded to its packet, and a packet (or a prefix of it) decoded |
| `criteria.py` | MAD, MAE, RRMSE, F-lambda and Q(x,y) |
| `analysis.py` | word growth of the filter cascades, fixed-point 9/7 error |

## Running

The tests run from this folder with `python3 -m pytest -q tests` (or `make
test-model` at the top) in about a minute and a half on one core. Everything else goes through
the command line, also run from this folder.

| command | what it does |
| --- | --- |
| `python3 -m ith_model generate --out cube.npy --seed 1 --lines 64 --width 32 --bands 16` | writes a test cube `[lines, W, NB]` as uint16 (`--mixture 0` for the sine mixture with its reference constants) |
| `python3 -m ith_model encode --cube cube.npy --out packets.hex [config]` | one packet per 64-line segment |
| `python3 -m ith_model decode --packets packets.hex --out decoded.npy --cube cube.npy` | decodes and prints the five criteria against the original |
| `python3 -m ith_model testbench --out DIR --ports 4 --lines 130 [config]` | sensor stimulus and expected packets for the top-level testbench |
| `python3 -m ith_model bounds` | word growth of the cascaded analysis filters |
| `python3 -m ith_model error` | fixed-point 9/7 against float64 on generated cubes |
| `python3 -m ith_model accuracy [--seeds 7 8] [--width 64 --bands 32]` | target 4: RRMSE and MAD of the fixed-point path and of the float64 model, seeds 7 to 11 and 64 by 64 by 32 cubes by default |

The configuration options are `--width --bands --ls --lxy --filter 53|97
--lossless --progression resolution|quality --layers --budget BYTES` (or
`--bpppb RATE` for a 64-line segment) `--bin-cap 0x080 --roi c0,c1,r0,r1
--sat-level --stuck-band --context`. Ls defaults to the largest legal value,
Lxy to 3 and the bin cap to 16 bins per coefficient. `--float-model` on encode
and decode runs the float64 model described below.

From Python, `segment.encode_segment(samples, Config(...))` returns the packet
together with every group's codewords, cutoffs and hull, and
`segment.decode_packet(packet)` returns the header, the decoded Mallat image and
the samples. Unit benches can take their expected values from
`transform.segment_buffer_image`, `transform.coefficient_store_image`,
`GroupTree.node_records`, `GroupCode.length_table(R)`, `group.coded_areas`,
`group.coded_stride` and `group.code_group(..., events=True)`, whose event
list holds `('start', cw)`, `('bin', cw, context, bin, chunk)`, `('cut', cw,
chunk)` and `('flush', cw)` in coding order, as the lane hands them to the mqc.

A segment with short lines is coded with the 0x8000 fill in place. The fill is
never counted as saturated and makes its column not stuck, so
`encode_segment(..., fill=mask)` takes the filled positions as a boolean mask of
the segment's shape and leaves them out of both header counts.

A context numbers its segments in the order they open, and a segment dropped
whole for want of a free slot takes its number too. `cli.encode_stream(cube,
config, dropped=(...))` gives what the context shows for a cube when the listed
segments are dropped: the packets with their segment numbers (a gap at each
dropped one), the OVERRUN entries, the beats counted in OVERRUN_BEATS and the
SEGMENTS count. The top bench matches packets to the model by that number.

## Decoding

The decoder needs the packet alone. The group table gives each group its top
bitplane, the number of chunks it keeps (per layer in quality order) and its
portion lengths, so the decoder walks exactly the kept chunks. Every kept chunk
is whole, because the rate cap stops a group at the end of a chunk and neither
the bin cap nor a full coded area keeps the chunk it stops in, so the decoder
never counts bins.

Prefixes decode without extra arguments. A group decodes the classes before its
first incomplete portion in resolution order, and the layers before its first
incomplete layer in quality order, so a resolution-order prefix gives a reduced
resolution and an ROI-tier prefix gives the ROI groups in full. The coarser
classes of a prefix decode exactly as in the whole packet, lossy or not.

## Testbench files

`testbench` writes, for every port `p`, a cube from seed `seed + p` and these
files. Values are hexadecimal without a prefix and tokens are separated by white
space, so the testbench can read them with `$fscanf` and `%h`.

| file | contents |
| --- | --- |
| `sensor_p.hex` | one beat per line: `tuser tdata`, one digit and eight digits; bit 0 of tuser starts a line and bit 1 a segment, the earlier sample is in tdata[15:0], BIP order |
| `packets_p.hex` | for every packet in order: its length in bytes (eight digits) on one line, then its bytes, 32 per line; ring padding is not included |
| `regs_p.txt` | register writes `offset value` that configure context `p` and enable it last; work region and ring registers are left to the testbench |
| `cube_p.npy` | the original samples |

For example `3 80218034` is the first beat of a segment carrying samples 0x8034
and 0x8021. The packet files use the same format as `encode`. The stream ends
inside its last segment when the line count is not a multiple of 64, so that
segment is expected to be closed by the line timeout, with the partial and
dropout flags.

## Float64 model

Target 4 compares the fixed-point path with a float64 model at the same rate.
The float64 model runs the 9/7 transform in float64 with the real lifting
constants (ALPHA = -1.586134342 and so on, scaling sqrt(2)/K and K/sqrt(2)),
rounds every coefficient to the nearest transport word, and then runs exactly
the same rounding to magnitudes, coder and allocation. It decodes with the real
constants, while the fixed-point path decodes with the float64 inverse of the
16-bit constants.

## Measured results

Word growth from `bounds`, L1 norms of the equivalent analysis filters at 5
spectral and 3 spatial levels:

| filter | spectral, worst band | spatial, per direction | worst 2D subband | worst 3D gain | magnitude |
| --- | --- | --- | --- | --- | --- |
| 5/3 | 2.82 (H5) | 2.75 (H3) | 7.56 (HH3) | 21.3 | below 2^20 |
| 9/7 | 7.35 (L5) | 3.70 (L3) | 13.66 (LL3) | 100.4 (100.5 with the real constants) | below 2^22 |

Fixed-point 9/7 error from `error`, per coefficient in sample units, on three
64 by 64 by 64 cubes at Ls = 5 and Lxy = 3 (largest coefficient about 10^6):

| reference | max | RMS |
| --- | --- | --- |
| float64, real constants | 321 to 406 | 6.2 to 7.0 |
| float64, the 16-bit constants (rounding only) | 0.39 to 0.41 | 0.048 |

The rounding error is far below one coder step. The rest comes from the
constants, whose error grows with the signal.

Caps and fill (`caps`, the BIN_CAP table of the interface specification). A
lossy group stops after the chunk whose coded bits reach its rate cap of BIN_CAP
bits a coefficient (or on twice as many bins), and the table sets BIN_CAP to the
budget in bits a sample. For each budget we bisected every case (W x NB 64 x 1,
32 x 4, 16 x 32 and 32 x 16, each on the generator with seeds 1 to 3, the sine
mixture with seeds 1 to 3, and mixture variants 1 to 3 with seed 1) for the cap
where it first fills 98%, then scanned up from the median one step of 1/16 bin at
a time to the knee, where all 36 cases fill 98%. The fill past the knee moves
between about 98% and 100% as the allocation's last steps fall.

| bpppb | knee | BIN_CAP | fill over the 36 cases at BIN_CAP | bins a coefficient |
| --- | --- | --- | --- | --- |
| 0.5 | 0x007 | 0x008 | 98.63% to 100.00% | 0.49 to 0.62 |
| 1.0 | 0x00E | 0x010 | 99.17% to 100.00% | 0.99 to 1.21 |
| 2.0 | 0x01D | 0x020 | 99.35% to 100.00% | 2.01 to 2.33 |
| 4.0 | 0x03C | 0x040 | 99.37% to 100.00% | 3.98 to 4.42 |

A wider set of 896 segments at the table's caps (shapes 8 x 16, 8 x 24,
16 x 11, 16 x 32, 32 x 4, 32 x 16 and 64 x 1 at 0.5 to 4.0 bpppb; the generator,
the `test_fill` mixtures of three spectra with noise 64, and the sine mixture
with its reference and twelve seeded sets of constants) fills 98.3% or more at
every width from 16 up. No group stopped on the bin cap: bins cost 0.68 bits or
more on every cube tried. At width 8 the segment has eight groups and 7 of the
224 such cases fill less than 97%, the worst 92.2%. The allocation's fill takes
whole hull steps, and with eight groups none of them is small enough. A fill
that may stop at any chunk end after the group's cut fills 99.6% or more in every
case, but the RD table holds only hull points.

The rate cap also gives the allocation room to move rate between groups, which
a cap on bins alone took away: at 1.0 bpppb on the 64 x 64 x 32 accuracy cube of
seed 7 MAD is 772 at the table's 0x010 against 853 when groups stopped at 0.94
bins a coefficient, and target 4 holds against the float64 model at the same cap
(MAD 772 against 774, seed 8 726 against 731, W 64 NB 8 seed 7 3,086 against
3,083). At 0x080 the figures are those of the accuracy table below.

Accuracy (target 4) from `accuracy`, 64 x 64 x 32 cubes, Ls = 4, Lxy = 3,
1.0 bpppb, resolution order, fixed point against the float64 model:

| cube seed | RRMSE ratio | MAD fixed / float | MAD ratio |
| --- | --- | --- | --- |
| 7 | 1.0010 | 275 / 169 | 1.627 (missed) |
| 8 | 0.9857 | 260 / 269 | 0.967 |
| 9 | 1.0108 | 218 / 225 | 0.969 |
| 10 | 0.9986 | 255 / 272 | 0.938 |
| 11 | 0.9935 | 193 / 201 | 0.960 |

RRMSE is tested two-sided within 2% on seeds 7 to 9. MAD is tested one-sided
(fixed point at most 2% above the float64 model), because MAD is the error of a
single sample and the fixed-point path often lands several percent below.

Seed 7 misses MAD because of the allocation, not the arithmetic. We checked the
model's fixed-point 9/7 steps, the level shift, the rounding to magnitudes, the
reconstruction at the middle of the interval, the hull, the threshold and the fill
against the algorithm specification, and found no departure. The fixed-point
coefficients themselves stay within 0.41 of the same filter in float64 (see
`error` above). Both runs land on threshold bin 145 with 128,633 bits available.
Near the threshold, group 27 has slightly different hulls in the two runs:

| run | hull steps of group 27 around the threshold (chunk, bin, bits) |
| --- | --- |
| fixed point | (241, 158, 16), then (259, 144, 552) |
| float64 | (242, 160, 368), (243, 145, 8), then (262, 144, 544) |

The fill takes steps of bin 144 whole, walking the groups in index order. The
first steps of groups 4 and 11 sit at bin 144 in the fixed-point run (288 and 256
bits) and at bins 145 and 146 in the float64 run, so the fixed-point fill spends
them before it reaches group 27. It arrives there with 460 bits left, and the
552-bit step of group 27 (its bitplane 6) does not fit. The float64 fill arrives
with 852 bits and takes it. One sample of group 27 then sets the MAD, 275 against 169, while RRMSE
differs by 0.1%. A one-bin difference in a slope quantized to an eighth of an
octave is enough to move one bitplane of one group, and MAD, being the largest
error of a single sample, follows that group. The case is kept as a strict
expected failure, and target 4 is left as it is.

## Choices where the specification is open

* The carry path of byteout clears C[27] before taking the next byte, on both
  branches, so B stays a byte.
* The bins coded after the group's last cutoff, on a full area or the bin cap,
  stay in the codeword and its flush, but no stored length reaches them. The
  flushed codeword can pass its area by a byte, while the terminated lengths stay
  inside it.
* A hull step with no rate increase gets slope bin 511.
* The layer budgets are `A >> 3`, `A >> 2` and `A >> 1`. Layers apply to quality
  order only.
* Lines past H in the segment buffer image are left zero.
* RRMSE leaves out samples whose original is 0. F-lambda and Q count 1 for an
  exact copy where their denominator is 0, and 0 otherwise.

## Known issues

`test_targets.py::test_mad_against_float_model[7]` is kept as a strict expected
failure: target 4 is missed for MAD on seed 7, for the reason given under
measured results. The same allocation effect misses MAD on other cubes too: on
64 by 64 by 8 cubes at 1.0 bpppb (Ls 3, Lxy 3) the fixed-point MAD is 1.150 times
the float64 MAD for seed 7 and 1.283 for seed 11, with RRMSE within 1.2%
(`python3 -m ith_model accuracy --bands 8`; `accuracy_w64_seed7` of the top bench
measures seed 7 on the RTL's packets).
