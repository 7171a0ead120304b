#!/usr/bin/env python3
"""Vectors for the specdwt testbench.

An independent implementation of the spectral part of doc/algorithm.rst
("Transform"): level shift, reversible 5/3 and fixed-point 9/7 lifting with
symmetric extension, Ls levels, Mallat order. It writes the input beats, the
expected output beats and a phase table into the build folder:

  phases.txt  one line per phase:
              kind n_in n_out gap_pct bp_pct reset_after win_in0 win_in1
              win_out0 win_out1 then nb_m1 ls for each of the 4 contexts, and a label
              kind 0: checked traffic, 1: reset after reset_after input beats,
              2: throughput (no gaps, no backpressure, windows measured)
  in.hex      input beats (smp_beat_t, hex), all phases in order
  exp.hex     expected output beats (coef_beat_t, hex) and, for each, the index
              of the first input beat of its pixel (for failure reports)
"""

import argparse
import os
import random

NUM_CTX = 4
MAX_LS = 5

ALPHA, BETA, GAMMA, DELTA = -103949, -3472, 57862, 29066
ZETA_L, ZETA_H = 75340, 57007

F53, F97 = 0, 1

WORD_MIN, WORD_MAX = -(1 << 31), (1 << 31) - 1


# ---------------------------------------------------------------------------
# Model
# ---------------------------------------------------------------------------

def reflect(i, n):
    """x[-i] = x[i], x[N-1+i] = x[N-1-i]"""
    if i < 0:
        return -i
    if i > n - 1:
        return 2 * (n - 1) - i
    return i


def lift53(x):
    n = len(x)
    assert n >= 2
    nh, nl = n // 2, (n + 1) // 2
    d = [x[2 * k + 1] - ((x[2 * k] + x[reflect(2 * k + 2, n)]) >> 1) for k in range(nh)]

    def dd(k):
        if k < 0:
            return d[0]
        if k >= nh:
            return d[nh - 1]
        return d[k]

    s = [x[2 * k] + ((dd(k - 1) + dd(k) + 2) >> 2) for k in range(nl)]
    return s, d


def lift97(x):
    n = len(x)
    assert n >= 2
    y = list(x)

    def step(c, a, b):
        return (c * (a + b) + 32768) >> 16

    for c, par in ((ALPHA, 1), (BETA, 0), (GAMMA, 1), (DELTA, 0)):
        for i in range(par, n, 2):
            y[i] += step(c, y[reflect(i - 1, n)], y[reflect(i + 1, n)])
    low = [(ZETA_L * y[i] + 32768) >> 16 for i in range(0, n, 2)]
    high = [(ZETA_H * y[i] + 32768) >> 16 for i in range(1, n, 2)]
    return low, high


def legal_ls(nb):
    return min(MAX_LS, nb.bit_length() - 1)


def spectral(samples, ls, filt):
    """One pixel: samples in band order to coefficients in Mallat order."""
    assert 0 <= ls <= legal_ls(len(samples))
    x = [s - 32768 for s in samples]
    if filt == F97:
        x = [v << 5 for v in x]
    highs = []
    cur = x
    for _ in range(ls):
        cur, h = (lift97 if filt == F97 else lift53)(cur)
        highs.append(h)
    out = list(cur)
    for h in reversed(highs):
        out += h
    assert len(out) == len(samples)
    for v in out:
        assert WORD_MIN <= v <= WORD_MAX, "coefficient leaves the 32-bit word"
    return out


def equivalent_rows(nb, ls, filt):
    """Linear analysis filters of every output index (float, no rounding)."""
    def lin53(x):
        n = len(x)
        nh = n // 2
        d = [x[2 * k + 1] - (x[2 * k] + x[reflect(2 * k + 2, n)]) / 2 for k in range(nh)]
        dd = lambda k: d[0] if k < 0 else (d[nh - 1] if k >= nh else d[k])
        return [x[2 * k] + (dd(k - 1) + dd(k)) / 4 for k in range((n + 1) // 2)], d

    def lin97(x):
        n = len(x)
        y = list(x)
        for c, par in ((ALPHA, 1), (BETA, 0), (GAMMA, 1), (DELTA, 0)):
            for i in range(par, n, 2):
                y[i] += c / 65536 * (y[reflect(i - 1, n)] + y[reflect(i + 1, n)])
        return ([ZETA_L / 65536 * y[i] for i in range(0, n, 2)],
                [ZETA_H / 65536 * y[i] for i in range(1, n, 2)])

    cols = []
    for i in range(nb):
        cur = [0.0] * nb
        cur[i] = 1.0
        highs = []
        for _ in range(ls):
            cur, h = (lin97 if filt == F97 else lin53)(cur)
            highs.append(h)
        for h in reversed(highs):
            cur += h
        cols.append(cur)
    return [[cols[i][k] for i in range(nb)] for k in range(nb)]


# ---------------------------------------------------------------------------
# Beats
# ---------------------------------------------------------------------------

def pack(fields):
    """fields: list of (value, width), most significant first"""
    v = 0
    for val, w in fields:
        assert 0 <= val < (1 << w), (val, w)
        v = (v << w) | val
    return v


def smp_beat(ctx, slot, filt, seg_end, line, col, band, two, pix_last, s1, s0):
    return pack([(ctx, 3), (slot, 1), (filt, 1), (seg_end, 1), (line, 6), (col, 11),
                 (band, 8), (two, 1), (pix_last, 1), (s1, 16), (s0, 16)])


def coef_beat(ctx, slot, filt, seg_end, line, col, band, two, pix_last, c1, c0):
    return pack([(ctx, 3), (slot, 1), (filt, 1), (seg_end, 1), (line, 6), (col, 11),
                 (band, 8), (two, 1), (pix_last, 1), (c1 & 0xFFFFFFFF, 32),
                 (c0 & 0xFFFFFFFF, 32)])


class Vectors:
    def __init__(self, rng):
        self.rng = rng
        self.ins = []       # input beat words
        self.exps = []      # (expected beat word, input index of its pixel)
        self.phases = []
        self.rows_cache = {}
        self.stats = {"pixels": 0, "markers": 0, "combos": set(), "max_abs": 0}

    # one pixel of ctx: inputs and expected outputs
    def pixel(self, ctx, nb, ls, filt, slot, line, col, samples):
        start = len(self.ins)
        nbeats = (nb + 1) // 2
        for k in range(nbeats):
            s0 = samples[2 * k]
            two = 1 if 2 * k + 1 < nb else 0
            s1 = samples[2 * k + 1] if two else self.rng.randrange(65536)  # junk
            self.ins.append(smp_beat(ctx, slot, filt, 0, line, col, 2 * k, two,
                                     int(k == nbeats - 1), s1, s0))
        coefs = spectral(samples, ls, filt)
        for k in range(nbeats):
            c0 = coefs[2 * k]
            two = 1 if 2 * k + 1 < nb else 0
            c1 = coefs[2 * k + 1] if two else 0
            self.exps.append((coef_beat(ctx, slot, filt, 0, line, col, 2 * k, two,
                                        int(k == nbeats - 1), c1, c0), start))
        self.stats["pixels"] += 1
        self.stats["combos"].add((nb, ls, filt))
        self.stats["max_abs"] = max(self.stats["max_abs"], max(abs(c) for c in coefs))

    def marker(self, ctx, slot, filt, line, col):
        rng = self.rng
        band, two, last = rng.randrange(256), rng.randrange(2), rng.randrange(2)
        s1, s0 = rng.randrange(65536), rng.randrange(65536)
        start = len(self.ins)
        self.ins.append(smp_beat(ctx, slot, filt, 1, line, col, band, two, last, s1, s0))
        self.exps.append((coef_beat(ctx, slot, filt, 1, line, col, band, two, last, 0, 0),
                          start))
        self.stats["markers"] += 1

    def samples(self, nb, ls, filt, kind=None):
        rng = self.rng
        kinds = ["rand", "rand", "zero", "max", "alt", "alt2", "randext", "ramp",
                 "noise", "worst"]
        kind = kind or rng.choice(kinds)
        if kind == "rand":
            return [rng.randrange(65536) for _ in range(nb)]
        if kind == "zero":
            return [0] * nb
        if kind == "max":
            return [65535] * nb
        if kind == "alt":
            return [0 if i % 2 == 0 else 65535 for i in range(nb)]
        if kind == "alt2":
            return [65535 if i % 2 == 0 else 0 for i in range(nb)]
        if kind == "randext":
            return [rng.choice((0, 65535)) for _ in range(nb)]
        if kind == "ramp":
            a, b = rng.randrange(65536), rng.randrange(65536)
            return [a + (b - a) * i // max(1, nb - 1) for i in range(nb)]
        if kind == "noise":
            m = rng.randrange(1000, 64000)
            return [min(65535, max(0, m + rng.randrange(-300, 301))) for _ in range(nb)]
        # worst: the sign pattern of one output's analysis filter, so that this
        # coefficient reaches its largest magnitude (word growth)
        key = (nb, ls, filt)
        if key not in self.rows_cache:
            self.rows_cache[key] = equivalent_rows(nb, ls, filt)
        rows = self.rows_cache[key]
        k = rng.randrange(nb)
        hi = rng.randrange(2)
        return [(65535 if (r > 0) == bool(hi) else 0) for r in rows[k]]

    def phase(self, kind, geoms, body, gap=0, bp=0, reset_after=-1, label="", windows=None):
        i0, e0 = len(self.ins), len(self.exps)
        body()
        n_in, n_out = len(self.ins) - i0, len(self.exps) - e0
        w = windows(i0, e0) if windows else (0, 0, 0, 0)
        g = []
        for c in range(NUM_CTX):
            nb, ls = geoms[c]
            g += [nb - 1, ls]
        self.phases.append([kind, n_in, n_out, gap, bp, reset_after, *w, *g, label])

    def write(self, out):
        with open(os.path.join(out, "in.hex"), "w") as f:
            for v in self.ins:
                f.write(f"{v:017x}\n")
        with open(os.path.join(out, "exp.hex"), "w") as f:
            for v, src in self.exps:
                f.write(f"{v:025x} {src:x}\n")
        with open(os.path.join(out, "phases.txt"), "w") as f:
            for p in self.phases:
                f.write(" ".join(str(x) for x in p) + "\n")


# ---------------------------------------------------------------------------
# Test plan
# ---------------------------------------------------------------------------

NB_LIST = [1, 2, 3, 5, 8, 13, 31, 64, 200, 224, 242, 256]


def traffic(v, geoms, groups_per_ctx, px_per_group=8, marker_pct=30, filt_of=None, lead=None):
    """Column blocks of the contexts, interleaved at block boundaries (one block
    of each context in lead first)."""
    rng = v.rng
    blocks = []
    for c in range(NUM_CTX):
        f0 = rng.randrange(2)
        for g in range(groups_per_ctx[c]):
            filt = filt_of(c, g) if filt_of else (f0 ^ (g & 1))
            blocks.append((c, filt))
    rng.shuffle(blocks)
    for c in reversed(lead or []):
        blocks.insert(0, (c, rng.randrange(2)))
    col = [rng.randrange(0, 2048 - 8 * 40) & ~7 for _ in range(NUM_CTX)]
    line = [rng.randrange(64) for _ in range(NUM_CTX)]
    slot = [rng.randrange(2) for _ in range(NUM_CTX)]
    for c, filt in blocks:
        nb, ls = geoms[c]
        # a register value past the legal range is clamped by the unit
        ls = min(ls, legal_ls(nb))
        for p in range(px_per_group):
            v.pixel(c, nb, ls, filt, slot[c], line[c], (col[c] + p) % 2048,
                    v.samples(nb, ls, filt))
        col[c] += px_per_group
        if rng.randrange(100) < marker_pct:
            v.marker(c, slot[c], filt, line[c], col[c] % 2048)
            slot[c] ^= 1
            line[c] = rng.randrange(64)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    v = Vectors(rng)

    # every (NB, Ls) of the list with both filters, four geometries a phase
    combos = [(nb, ls) for nb in NB_LIST for ls in range(legal_ls(nb) + 1)]
    rng.shuffle(combos)
    while len(combos) % NUM_CTX:
        combos.append(combos[rng.randrange(len(combos))])
    for i in range(0, len(combos), NUM_CTX):
        geoms = combos[i:i + NUM_CTX]
        groups = [2 if nb >= 64 else 4 for nb, _ in geoms]
        gap = rng.choice((0, 5, 20, 50))
        bp = rng.choice((0, 5, 20, 50))
        v.phase(0, geoms, lambda: traffic(v, geoms, groups), gap, bp,
                label=f"mix{i // NUM_CTX}")

    # level counts past the legal range (the unit clamps them; not a spec case)
    geoms = [(8, 7), (5, 5), (1, 3), (256, 6)]
    v.phase(0, geoms, lambda: traffic(v, geoms, [3, 3, 3, 1]), 10, 10, label="clamp")

    # reset in mid-traffic, then a checked phase on the same geometry
    for geoms in ([(256, 5), (200, 3), (13, 3), (2, 1)], [(1, 0), (3, 1), (8, 3), (242, 5)]):
        groups = [3] * NUM_CTX
        n0 = len(v.ins)
        v.phase(1, geoms, lambda: traffic(v, geoms, groups), 10, 10, label="reset")
        n_in = len(v.ins) - n0
        v.phases[-1][5] = rng.randrange(n_in // 4, 3 * n_in // 4)
        v.phase(0, geoms, lambda: traffic(v, geoms, [2] * NUM_CTX), 10, 30,
                label="after_reset")

    # throughput, no gaps and no backpressure
    def tput(geoms, px, filt_of=None, label=""):
        def body():
            traffic(v, geoms, [px // 8] + [0] * (NUM_CTX - 1), marker_pct=0, filt_of=filt_of)

        def windows(i0, e0):
            # whole pixels between a quarter and three quarters of the run
            per = (geoms[0][0] + 1) // 2
            npx = (len(v.ins) - i0) // per
            a, b = npx // 4, 3 * npx // 4
            return (a * per, b * per, a * per, b * per)
        v.phase(2, geoms, body, 0, 0, label=label, windows=windows)

    for nb, ls in [(1, 0), (2, 1), (3, 1), (5, 2), (8, 3), (13, 3), (17, 4), (31, 4), (33, 5),
                   (64, 5), (200, 5), (256, 5), (256, 0), (256, 1)]:
        beats = (nb + 1) // 2
        px = max(64, (3000 // beats) // 8 * 8)
        filt = rng.randrange(2)
        geoms = [(nb, ls)] + [(8, 3)] * (NUM_CTX - 1)
        tput(geoms, px, filt_of=lambda c, g, f=filt: f ^ (g & 1), label=f"tput_nb{nb}_ls{ls}")

    # throughput with contexts of different geometry interleaved at block
    # boundaries. Mallat order makes a pixel wait for its last input beat, so the
    # output settles at a lag of the largest pixel; a block of the largest pixels
    # comes first, and the output window starts after it.
    def mixed(label, geoms, first, groups, marker_pct):
        def body():
            traffic(v, geoms, groups, marker_pct=marker_pct, lead=[first])

        def windows(i0, e0):
            n_in, n_out = len(v.ins) - i0, len(v.exps) - e0
            first_beats = 8 * ((geoms[first][0] + 1) // 2)
            return (first_beats + 1, n_in - 1, first_beats + 1, n_out - 1)
        v.phase(2, geoms, body, 0, 0, label=label, windows=windows)

    mixed("tput_mixed", [(8, 3), (13, 2), (64, 5), (242, 4)], 3, [12, 12, 6, 2], 20)
    mixed("tput_lag", [(1, 0), (2, 1), (3, 1), (256, 5)], 3, [30, 10, 4, 0], 0)

    v.write(args.out)
    print(f"gen: {len(v.phases)} phases, {len(v.ins)} input beats, {len(v.exps)} output beats, "
          f"{v.stats['pixels']} pixels, {v.stats['markers']} markers, "
          f"{len(v.stats['combos'])} (NB, Ls, filter) combinations, "
          f"largest |coefficient| {v.stats['max_abs']} (2^{v.stats['max_abs'].bit_length()})")


if __name__ == "__main__":
    main()
