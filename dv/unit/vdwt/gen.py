#!/usr/bin/env python3
"""Vectors for the vdwt bench: segment buffer images (level-1 horizontal output)
and the expected coefficient store of every band block job."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "hdwt"))
import dwt_ref  # noqa: E402
import segbuf  # noqa: E402

NUM_CTX = 4
H_LIST = [1, 2, 3, 5, 8, 9, 63, 64]


def spatial(seg, lxy, filt):
    """Full spatial transform of one band: seg is H x W, coded over Hc rows."""
    h, w = seg.shape
    hc = 8 * ((h + 7) // 8)
    a = np.empty((hc, w), dtype=object)
    for r in range(hc):
        a[r, :] = [int(v) for v in seg[dwt_ref.fold(r, h), :]]
    rows, cols = hc, w
    for _ in range(lxy):
        sub = a[:rows, :cols].copy()
        sub = dwt_ref.hpass(sub, filt)
        sub = dwt_ref.vpass(sub, filt)
        a[:rows, :cols] = sub
        rows //= 2
        cols //= 2
    return a


def group_words(a, lxy, w, nb_index, gr, gc):
    """The 8 x 8 local Mallat image of one group, as a list of 64 words."""
    hc = a.shape[0]
    out = []
    for y in range(8):
        for x in range(8):
            top = 8 >> lxy
            if y < top and x < top:
                r, c = gr * top + y, gc * top + x
            else:
                r = c = None
                for lev in range(1, lxy + 1):
                    m = 8 >> lev
                    if y < 2 * m and x < 2 * m and (y >= m or x >= m):
                        r = (hc >> lev) + gr * m + (y - m) if y >= m else gr * m + y
                        c = (w >> lev) + gc * m + (x - m) if x >= m else gc * m + x
                        break
            out.append(int(a[r, c]))
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # (W, NB, Lxy, segments) per context and run; None is an idle context
    runs = [
        [(8, 13, 1, 2), (24, 3, 0, 2), (16, 1, 1, 2), (64, 2, 1, 2)],
        [(16, 8, 2, 2), (24, 3, 2, 2), (8, 1, 2, 2), (64, 13, 2, 1)],
        [(8, 2, 3, 2), (24, 13, 3, 1), (64, 1, 3, 2), (16, 3, 3, 2)],
        [(264, 3, 3, 1), (40, 2, 2, 2), (8, 8, 0, 2), (16, 2, 1, 2)],
        [(256, 8, 3, 1), None, None, None],
        [(64, 8, 1, 1), None, None, None],
        [(64, 8, 3, 1), (64, 8, 3, 1), None, None],
        [(256, 8, 3, 1), (8, 2, 1, 2), None, (16, 1, 2, 2)],
    ]

    # one run of geometries drawn from the seed
    runs.insert(4, [(8 * int(rng.integers(1, 21)), int(rng.integers(1, 17)), int(rng.integers(0, 4)), 2)
                    for _ in range(NUM_CTX)])

    # Bench checks of a run: 0 results only, 1 rate, 2 small contexts ahead of a
    # wide block, 3 shares of backlogged contexts, 4 a lone context held to its
    # share, 5 a lone context given the idle cycles, 6 the rate of one context's
    # jobs back to back, 7 the strip start of a context below its share, 8 the
    # read time of a job at the memory latency of the top, 9 the strip start
    # order after two histories, 10 the strip starts beside a context that loses
    # a segment (6 to 10 appended below). Every context with work is enabled at
    # weight 1 unless the run names weights, and a context of weight 0 is
    # disabled. A context's job k is offered no earlier than its
    # delay plus k periods into the run. The two-context rate run lends, so that
    # it measures the engine and not the strict shares.
    kinds = [0] * 5 + [1, 1, 1, 2]
    lending = [0] * 5 + [0, 0, 1, 0]
    weights = [None] * len(runs)
    share = (256, 2, 1)
    runs += [
        [share + (16, 8), share + (8, 8), share + (4, 8), share + (4, 8)],
        [share + (16, 8), share + (8, 8), share + (4, 8), share + (4, 8)],
        [share + (6, 8), None, None, None],
        [share + (6, 8), None, None, None],
        [share + (16, 8), share + (8, 8), share + (4, 8), share + (32, 1)],
    ]
    kinds += [3, 3, 4, 5, 3]
    lending += [0, 1, 0, 1, 0]
    weights += [[4, 2, 1, 1]] * 5

    # rate of full strips for each filter and Lxy, one context and four in lending
    for filt in (0, 1):
        for lxy in (1, 2, 3):
            runs.append([(256, 8, lxy, 1, 64, filt), None, None, None])
            runs.append([(128, 8, lxy, 2, 64, filt)] * NUM_CTX)
            kinds += [1, 1]
            lending += [0, 1]
            weights += [None, None]

    # 6: one context with two segments offered back to back, run only by the
    # bench's jobs_back_to_back test
    for lxy in (1, 2, 3):
        runs.append([(256, 8, lxy, 2, 64, 1), None, None, None])
        kinds.append(6)
        lending.append(0)
        weights.append(None)

    # A wide stream (2,048 cycles a strip) and a narrow one (512) at the weights
    # 64 and 13, first with the narrow one sending a job every 4,096 clocks,
    # below its share (7: its strips must start at once), then both backlogged.
    wide = (64, 8, 3)
    narrow = (8, 1, 3)
    runs += [
        [wide + (4, 64, 1), narrow + (14, 64, 1), None, None],
        [wide + (6, 64, 1), narrow + (40, 64, 1), None, None],
    ]
    kinds += [7, 3]
    lending += [0, 0]
    weights += [[64, 13, 0, 0]] * 2
    periods = [None] * (len(runs) - 2) + [[0, 4096, 0, 0], None]

    # 8: the read time of full segments of W 16 and NB 2 against memory at 100 to
    # 115 clocks, run only by the bench's segment_read_nb2 test
    runs.append([(16, 2, 3, 5, 64, 1), None, None, None])
    kinds.append(8)
    lending.append(0)
    weights.append(None)
    periods.append(None)

    # 9: the strip start order after two histories, run only by the bench's
    # order_history_free test. A strip of context 1, then in the second run of
    # context 3, is being read when contexts 2 and 0 take their jobs, in that
    # order. Both runs must start the strips of 0 and 2 in the same clocks, and
    # 0 first.
    background = (8, 8, 3, 1, 64, 1)
    late = (16, 2, 3, 1, 64, 1)
    runs += [
        [late, background, late, None],
        [late, None, late, background],
    ]
    kinds += [9, 9]
    lending += [0, 0]
    weights += [[1, 1, 1, 1]] * 2
    periods += [None, None]
    delays = [None] * (len(runs) - 2) + [[101, 0, 100, 0]] * 2

    # 10: isolation of the strip starts from another context's arrivals, run only
    # by the bench's isolation_burst test. Four contexts of W 16 and NB 2 close a
    # segment every 16,384 clocks together, as the streams of use case 3 do. In
    # the second run context 1 loses its first segment, as after a RESET, and the
    # jobs of each burst are offered highest context first. No strip of the
    # other contexts may start later than in the first run.
    burst = (16, 2, 2, 3, 64, 1)
    runs += [
        [burst] * NUM_CTX,
        [burst, burst[:3] + (2,) + burst[4:], burst, burst],
    ]
    kinds += [10, 10]
    lending += [0, 0]
    weights += [[1, 1, 1, 1]] * 2
    periods += [[16384] * NUM_CTX] * 2
    delays += [None, [0, 16384, 0, 0]]

    with open(os.path.join(args.out, "runs.txt"), "w") as f:
        f.write(f"{len(runs)}\n")

    # every line count meets both filters over the first runs
    sched = 0
    for ri, run in enumerate(runs):
        cfg = []
        jobs = []
        seg_lines = []
        exp_lines = []
        epoch = 0
        for ctx in range(NUM_CTX):
            spec = run[ctx]
            period = periods[ri][ctx] if periods[ri] else 0
            delay = delays[ri][ctx] if delays[ri] else 0
            if spec is None:
                if weights[ri] and weights[ri][ctx]:
                    cfg.append(f"{ctx} 0 0 0 {weights[ri][ctx]} 1 0 0")
                else:
                    cfg.append(f"{ctx} 0 0 0 0 0 0 0")
                continue
            w, nb, lxy, nseg = spec[:4]
            weight = weights[ri][ctx] if weights[ri] else 1
            cfg.append(f"{ctx} {w // 8 - 1} {nb - 1} {lxy} {weight} 1 {period} {delay}")
            w8 = w // 8
            nbb = (nb + 7) // 8
            for s in range(nseg):
                h = H_LIST[sched % len(H_LIST)]
                filt = (sched + sched // len(H_LIST)) % 2
                sched += 1
                if w > 64 and ri < 5:
                    h = min(h, 9)
                if ri == 4:
                    h = int(rng.integers(1, 65))
                    filt = int(rng.integers(0, 2))
                elif len(spec) == 6:
                    h, filt = spec[4], spec[5]
                elif kinds[ri] >= 3:
                    h, filt = spec[4], s % 2
                elif ri >= 5:
                    h, filt = 64, 1
                mag = (1 << 21) if filt else (1 << 17)
                raw = rng.integers(-mag, mag, size=(h, w, nb), dtype=np.int64)
                seg_slot = s % 2
                coef_slot = s % 2
                # segment buffer: level-1 horizontal output of the true lines
                words = sorted(segbuf.image(raw, lxy, filt).items())
                seg_lines.append(f"S {ctx} {s} {seg_slot} {len(words)}")
                seg_lines += [f"{o:x} {v:08x}" for o, v in words]
                trans = [spatial(raw[:, :, b], lxy, filt) for b in range(nb)]
                hc = 8 * ((h + 7) // 8)
                for bb in range(nbb):
                    jobs.append(f"J {ctx} {s} {seg_slot} {coef_slot} {bb} {int(bb == nbb - 1)} "
                                f"{h} {filt} {epoch % 16}")
                    epoch += 1
                    exp = []
                    for gr in range(hc // 8):
                        for gc in range(w8):
                            g = gr * w8 + gc
                            for k in range(bb * 8, min(nb, bb * 8 + 8)):
                                gw = group_words(trans[k], lxy, w, k, gr, gc)
                                for a, v in enumerate(gw):
                                    exp.append(((g * nb + k) * 256 + a * 4, v & 0xFFFFFFFF))
                    exp_lines.append(f"X {len(exp)}")
                    exp_lines += [f"{o:x} {v:08x}" for o, v in exp]
        with open(os.path.join(args.out, f"run{ri}.cfg"), "w") as f:
            f.write(f"{kinds[ri]} {lending[ri]}\n" + "\n".join(cfg) + "\n")
        with open(os.path.join(args.out, f"run{ri}.jobs"), "w") as f:
            f.write(f"{len(jobs)}\n" + "\n".join(jobs) + "\n")
        with open(os.path.join(args.out, f"run{ri}.seg"), "w") as f:
            f.write("\n".join(seg_lines) + "\nE\n")
        with open(os.path.join(args.out, f"run{ri}.exp"), "w") as f:
            f.write("\n".join(exp_lines) + "\nE\n")


if __name__ == "__main__":
    main()
