#!/usr/bin/env python3
"""Vectors for the hdwt line engine bench: coefficient beats per context and the
expected segment buffer image of every segment."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import segbuf  # noqa: E402

NUM_CTX = 4
H_LIST = [0, 1, 2, 3, 5, 8, 9, 63, 64]


def beats_of(ctx, slot, filt, coefs, seg_idx):
    """Beats of one segment, column block by column block, then the marker."""
    h, w, nb = coefs.shape
    out = []
    for y in range(h):
        for cb in range(w // 8):
            for c in range(cb * 8, cb * 8 + 8):
                for b in range(0, nb, 2):
                    two = 1 if b + 1 < nb else 0
                    last = 1 if b + 2 >= nb else 0
                    c1 = int(coefs[y, c, b + 1]) if two else 0
                    c0 = int(coefs[y, c, b])
                    blk_end = 1 if (last and c == cb * 8 + 7) else 0
                    out.append((ctx, slot, filt, 0, y, c, b, two, last,
                                c1 & 0xFFFFFFFF, c0 & 0xFFFFFFFF, blk_end, seg_idx))
    out.append((ctx, slot, filt, 1, 0, 0, 0, 0, 0, 0, 0, 1, seg_idx))
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # (W, NB, Lxy, segments, H cap) per context and run; None is an idle context
    runs = [
        [(8, 13, 1, 3, 64), (24, 3, 2, 3, 64), (16, 1, 0, 3, 64), (64, 8, 3, 2, 64)],
        [(64, 2, 1, 3, 64), (8, 1, 3, 3, 64), (24, 13, 0, 2, 64), (16, 8, 2, 3, 64)],
        [(520, 3, 1, 2, 9), (40, 2, 2, 2, 64), (16, 13, 3, 2, 64), None],
        [(64, 8, 2, 1, 64), None, None, None],
        [(8, 1, 1, 1, 64), None, None, None],
        [(24, 3, 2, 1, 64), None, None, None],
        [(2048, 2, 1, 1, 64), None, None, None],
        # every band block open at once, in one context and then in four
        [(32, 256, 1, 1, 64), None, None, None],
        [(8, 256, 1, 1, 64), (8, 256, 2, 1, 64), (16, 250, 3, 1, 64), (8, 241, 1, 1, 64)],
    ]

    # one run of geometries drawn from the seed
    runs.insert(3, [(8 * int(rng.integers(1, 21)), int(rng.integers(1, 17)), int(rng.integers(0, 4)),
                     2, 64) for _ in range(NUM_CTX)])

    # Rows of fewer than 8 bands, and of 8 bands with NB 5 to 7, at odd and even
    # W8, played only by the bench's segbuf_layout test, which names the last
    # runs of the file
    layout_runs = [
        [(8, 2, 1, 3, 64), (24, 3, 1, 3, 64), (40, 2, 0, 2, 64), (16, 3, 0, 2, 64)],
        [(24, 2, 3, 3, 64), (8, 3, 2, 3, 64), (16, 1, 1, 2, 64), (32, 4, 1, 2, 64)],
        [(16, 6, 1, 2, 64), (8, 5, 0, 2, 64), (24, 7, 3, 2, 64), None],
    ]
    runs += layout_runs

    with open(os.path.join(args.out, "runs.txt"), "w") as f:
        f.write(f"{len(runs)} {len(layout_runs)}\n")

    # every line count meets both filters over the first runs
    sched = 0
    for r, run in enumerate(runs):
        cfg_lines = []
        exp_lines = []
        for ctx in range(NUM_CTX):
            spec = run[ctx]
            beats = []
            if spec is None:
                cfg_lines.append(f"{ctx} 0 0 0 0")
            else:
                w, nb, lxy, nseg, hcap = spec
                cfg_lines.append(f"{ctx} {w // 8 - 1} {nb - 1} {lxy} {nseg}")
                for k in range(nseg):
                    slot = k % 2
                    h = min(H_LIST[sched % len(H_LIST)], hcap)
                    filt = sched % 2
                    sched += 1
                    if r == 3:
                        h = int(rng.integers(0, 65))
                        filt = int(rng.integers(0, 2))
                    elif r >= len(runs) - len(layout_runs):
                        h = H_LIST[(sched + ctx) % len(H_LIST)] if k == 1 else 64
                    elif r >= 4:
                        h = 64
                        filt = 1
                    mag = (1 << 22) if filt else (1 << 18)
                    coefs = rng.integers(-mag, mag, size=(h, w, nb), dtype=np.int64)
                    if k == 0 and r == 0:
                        coefs[:, :, :] = mag - 1
                    beats += beats_of(ctx, slot, filt, coefs, k)
                    words = segbuf.image(coefs, lxy, filt)
                    exp_lines.append(f"S {ctx} {k} {slot} {h} {len(words)}")
                    for off in sorted(words):
                        exp_lines.append(f"{off:x} {words[off]:08x}")
            with open(os.path.join(args.out, f"run{r}_ctx{ctx}.beats"), "w") as f:
                f.write(f"{len(beats)}\n")
                for bt in beats:
                    f.write(" ".join(f"{v:x}" for v in bt) + "\n")
        with open(os.path.join(args.out, f"run{r}.cfg"), "w") as f:
            f.write("\n".join(cfg_lines) + "\n")
        with open(os.path.join(args.out, f"run{r}.exp"), "w") as f:
            f.write("\n".join(exp_lines) + "\nE\n")


if __name__ == "__main__":
    main()
