#!/usr/bin/env python3
"""Vectors for the bench of ith_hdwt and ith_vdwt together: coefficient beats
per context in, expected coefficient store of every band block job out."""

import argparse
import importlib.util
import os
import sys

import numpy as np

sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "hdwt"))


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


# beats from the hdwt generator, transform and group images from the vdwt one
hgen = load("hgen", os.path.join(HERE, "..", "hdwt", "gen.py"))
vgen = load("vgen", os.path.join(HERE, "..", "vdwt", "gen.py"))

NUM_CTX = 4


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # (W, NB, Lxy, [(H, filter), ...]) per context
    ctxs = [
        (16, 13, 3, [(64, 1), (9, 0), (3, 1)]),
        (24, 3, 2, [(63, 0), (1, 1), (8, 0)]),
        (8, 2, 1, [(5, 1), (64, 0), (2, 1)]),
        (40, 8, 0, [(9, 0), (8, 1)]),
    ]
    cfg, jobs, exp_lines = [], [], []
    for ctx, (w, nb, lxy, segs) in enumerate(ctxs):
        cfg.append(f"{ctx} {w // 8 - 1} {nb - 1} {lxy} {len(segs)}")
        beats = []
        nbb = (nb + 7) // 8
        w8 = w // 8
        for s, (h, filt) in enumerate(segs):
            mag = (1 << 21) if filt else (1 << 17)
            raw = rng.integers(-mag, mag, size=(h, w, nb), dtype=np.int64)
            beats += hgen.beats_of(ctx, s % 2, filt, raw, s)
            trans = [vgen.spatial(raw[:, :, b], lxy, filt) for b in range(nb)]
            hc = 8 * ((h + 7) // 8)
            for bb in range(nbb):
                jobs.append(f"J {ctx} {s} {s % 2} {s % 2} {bb} {int(bb == nbb - 1)} {h} {filt} {s}")
                exp = []
                for gr in range(hc // 8):
                    for gc in range(w8):
                        g = gr * w8 + gc
                        for k in range(bb * 8, min(nb, bb * 8 + 8)):
                            gw = vgen.group_words(trans[k], lxy, w, k, gr, gc)
                            exp += [((g * nb + k) * 256 + a * 4, v & 0xFFFFFFFF)
                                    for a, v in enumerate(gw)]
                exp_lines.append(f"X {len(exp)}")
                exp_lines += [f"{o:x} {v:08x}" for o, v in exp]
        with open(os.path.join(args.out, f"ctx{ctx}.beats"), "w") as f:
            f.write(f"{len(beats)}\n")
            for bt in beats:
                f.write(" ".join(f"{v:x}" for v in bt) + "\n")
    with open(os.path.join(args.out, "dwt.cfg"), "w") as f:
        f.write("\n".join(cfg) + "\n")
    with open(os.path.join(args.out, "dwt.jobs"), "w") as f:
        f.write(f"{len(jobs)}\n" + "\n".join(jobs) + "\n")
    with open(os.path.join(args.out, "dwt.exp"), "w") as f:
        f.write("\n".join(exp_lines) + "\nE\n")


if __name__ == "__main__":
    main()
