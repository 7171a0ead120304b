#!/usr/bin/env python3
"""Vectors for the bpc testbench: groups, expected coder ops, cutoffs and store."""

import argparse
import os

import numpy as np

LT_CHUNKS_PER_CLASS = 26
NUM_LANES = 8
QUALITY_LAYERS = 4


def clog2(n):
    return int(n - 1).bit_length() if n > 1 else 0


def nbits(x):
    return int(x).bit_length()


def band_sizes(nb, ls):
    low = nb
    high = []
    for _ in range(ls):
        h = low // 2
        low -= h
        high.append(h)
    sizes = [low] + [high[ls - j] for j in range(1, ls + 1)]
    offsets = [0]
    for n in sizes[:-1]:
        offsets.append(offsets[-1] + n)
    return sizes, offsets


def spatial_class(y, x, lxy):
    m = 8 >> lxy
    if y < m and x < m:
        return 0, 0
    for lev in range(1, lxy + 1):
        ml = 8 >> lev
        if y < 2 * ml and x < 2 * ml:
            level = lev
    return lxy + 1 - level, level


class Group:
    """One coding group and its tree, built from the specification."""

    def __init__(self, nb, ls, lxy, mags, signs):
        self.nb, self.ls, self.lxy = nb, ls, lxy
        self.sizes, self.offsets = band_sizes(nb, ls)
        n = 64 * nb
        self.n = n
        self.mag = [int(v) for v in mags]
        self.sign = [int(v) for v in signs]
        band_of = []
        for b, size in enumerate(self.sizes):
            band_of += [b] * size
        self.cls = [0] * n
        self.children = [[] for _ in range(n)]
        self.parent = [-1] * n
        m = 8 >> lxy
        for k in range(nb):
            b = band_of[k]
            i = k - self.offsets[b]
            for y in range(8):
                for x in range(8):
                    a = 64 * k + 8 * y + x
                    q, level = spatial_class(y, x, lxy)
                    self.cls[a] = q * (ls + 1) + b
                    kids = []
                    if q == 0:
                        if lxy >= 1:
                            kids += [(k, y, x + m), (k, y + m, x), (k, y + m, x + m)]
                        if b == 0 and ls >= 1:
                            if i < self.sizes[1]:
                                kids.append((self.offsets[1] + i, y, x))
                        elif 1 <= b < ls:
                            nn = self.sizes[b + 1]
                            idx = [j for j in (2 * i, 2 * i + 1) if j < nn]
                            if i == self.sizes[b] - 1 and nn == 2 * self.sizes[b] + 1:
                                idx.append(2 * i + 2)
                            kids += [(self.offsets[b + 1] + j, y, x) for j in idx]
                    elif level >= 2:
                        kids += [(k, 2 * y, 2 * x), (k, 2 * y, 2 * x + 1),
                                 (k, 2 * y + 1, 2 * x), (k, 2 * y + 1, 2 * x + 1)]
                    for (kk, yy, xx) in kids:
                        c = 64 * kk + 8 * yy + xx
                        assert self.parent[c] == -1
                        self.parent[c] = a
                        self.children[a].append(c)
        self.root = [False] * n
        for a in range(n):
            self.root[a] = self.cls[a] == 0
            if not self.root[a]:
                assert self.parent[a] >= 0, "orphan node"
                assert self.cls[self.parent[a]] < self.cls[a]
        self.R = (ls + 1) * (lxy + 1)
        self.dmax = [0] * n
        self.gmax = [0] * n
        for a in sorted(range(n), key=lambda a: -self.cls[a]):
            d = 0
            g = 0
            for c in self.children[a]:
                d = max(d, self.mag[c], self.dmax[c])
                g = max(g, self.dmax[c])
            self.dmax[a] = d
            self.gmax[a] = g
        self.has_gc = [any(self.children[c] for c in self.children[a]) for a in range(n)]
        self.class_nodes = [[] for _ in range(self.R)]
        for a in range(n):
            self.class_nodes[self.cls[a]].append(a)
        top = max(self.mag) if n else 0
        self.top = 31 if top == 0 else nbits(top) - 1

    def class_size(self, r):
        return len(self.class_nodes[r])


def decrement(kind, t, mag, bit):
    if t == 0:
        return 1 if kind == "sig" else 1 - bit
    u = mag % (1 << t)
    if kind == "sig":
        return 3 * (1 << (2 * t - 2)) + 3 * (1 << t) * u
    if bit:
        return (1 << t) * u - (1 << (2 * t - 2))
    return 3 * (1 << (2 * t - 2)) - (1 << t) * u


QE = [0x5601, 0x3401, 0x1801, 0x0AC1, 0x0521, 0x0221, 0x5601, 0x5401, 0x4801, 0x3801,
      0x3001, 0x2401, 0x1C01, 0x1601, 0x5601, 0x5401, 0x5101, 0x4801, 0x3801, 0x3401,
      0x3001, 0x2801, 0x2401, 0x2201, 0x1C01, 0x1801, 0x1601, 0x1401, 0x1201, 0x1101,
      0x0AC1, 0x09C1, 0x08A1, 0x0521, 0x0441, 0x02A1, 0x0221, 0x0141, 0x0111, 0x0085,
      0x0049, 0x0025, 0x0015, 0x0009, 0x0005, 0x0001, 0x5601]
NMPS = [1, 2, 3, 4, 5, 38, 7, 8, 9, 10, 11, 12, 13, 29, 15, 16, 17, 18, 19, 20, 21, 22,
        23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42,
        43, 44, 45, 45, 46]
NLPS = [1, 6, 9, 12, 29, 33, 6, 14, 14, 14, 17, 18, 20, 21, 14, 14, 15, 16, 17, 18, 19,
        19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38,
        39, 40, 41, 42, 43, 46]


class Interval:
    """Interval registers of the group's codewords, counting the renormalization
    shifts: the coded bits that the rate cap compares."""

    def __init__(self):
        self.a = {}
        self.states = {}
        self.shifts = 0

    def code(self, cw, cx, bit):
        a = self.a.get(cw, 0x8000)
        index, mps = self.states.get((cw, cx), (0, 0))
        q = QE[index]
        a -= q
        if bit == mps:
            if a & 0x8000:
                self.a[cw] = a
                return
            if a < q:
                a = q
            index = NMPS[index]
        else:
            if a >= q:
                a = q
            if index in (0, 6, 14):
                mps = 1 - mps
            index = NLPS[index]
        while not a & 0x8000:
            a <<= 1
            self.shifts += 1
        self.a[cw] = a
        self.states[(cw, cx)] = (index, mps)


def code_group(grp, lossless, cap, prog):
    """Bins, cuts and per-chunk distortion of one group, as the spec defines, and
    whether the group is hollow (stopped by the cap inside chunk 0)."""
    ops = []
    cuts = []
    if grp.top == 31:
        return ops, cuts, False
    ops.append((0, 0, 0, 0, 0))
    R = grp.R
    count = 0
    dist = 0
    stop = (not lossless) and cap == 0
    capped = False
    interval = Interval()
    last = (grp.top + 1) * R - 1
    for t in range(grp.top, -1, -1):
        B = 1 << t
        for r in range(R):
            k = (grp.top - t) * R + r
            cw = r if prog == 0 else 0
            q = r // (grp.ls + 1)
            s = r % (grp.ls + 1)
            for a in ([] if stop else grp.class_nodes[r]):
                p = grp.parent[a]
                if not (grp.root[a] or grp.dmax[p] >= B):
                    continue
                act = grp.root[a] or grp.gmax[p] >= B
                mag = grp.mag[a]
                bins = []
                if mag >= 2 * B:
                    bit = (mag >> t) & 1
                    bins.append((9 if mag < 4 * B else 10, bit, ("ref", bit)))
                else:
                    bit = 1 if mag >= B else 0
                    bins.append((2 * min(q, 3) + (1 if s else 0), bit, ("sig", bit)))
                    if bit:
                        bins.append((8, grp.sign[a], None))
                if grp.children[a] and act and grp.dmax[a] < 2 * B:
                    bins.append((11 + min(q, 3), 1 if grp.dmax[a] >= B else 0, None))
                if grp.has_gc[a] and grp.dmax[a] >= B and grp.gmax[a] < 2 * B:
                    bins.append((15 + min(q, 3), 1 if grp.gmax[a] >= B else 0, None))
                for (cx, bit, dk) in bins:
                    ops.append((1, cw, cx, bit, 0))
                    interval.code(cw, cx, bit)
                    if dk is not None:
                        kind, b = dk
                        if kind == "sig" and b:
                            dist += decrement("sig", t, mag, 1)
                        elif kind == "ref":
                            dist += decrement("ref", t, mag, b)
                    count += 1
                    if not lossless and count == 2 * cap:
                        capped = True
                        break
                if capped:
                    break
            # the chunk that holds the cap's last bin gets no cutoff
            if capped:
                break
            ops.append((2, cw, 0, 0, k))
            cuts.append((k, cw, dist))
            # the chunk whose coded bits reach the cap is the last
            if not lossless and k != last and interval.shifts >= cap:
                stop = True
            if stop:
                break
        if stop or capped:
            break
    hollow = not cuts
    if hollow:
        cuts = [(0, 0, 0)]
    ops.append((3, 0, 0, 0, k))
    return ops, cuts, hollow


def stub_lengths(ops, cuts):
    """Deterministic stand-in lengths (the mqc stub replays them)."""
    bins = {}
    lens = []
    for op in ops:
        if op[0] == 1:
            bins[op[1]] = bins.get(op[1], 0) + 1
        elif op[0] == 2:
            cw = op[1]
            n = bins.get(cw, 0)
            lens.append((cw, op[4], (n * 3 + 63) // 64))
    return lens


def rates(grp, cuts, lens, prog):
    out = []
    if prog == 1:
        w = clog2(64 * grp.nb) + 8
        for (k, cw, d), (_, _, ln) in zip(cuts, lens):
            out.append(8 * ln + (QUALITY_LAYERS * w if ln > 0 else 0))
        return out
    cur = {}
    for (k, cw, d), (_, _, ln) in zip(cuts, lens):
        cur[cw] = ln
        total = 0
        for c, l in cur.items():
            total += 8 * l
            if l > 0:
                total += clog2(grp.class_size(c)) + 8
        out.append(total)
    return out


def make_mags(rng, nb, ls, lxy, profile):
    n = 64 * nb
    sizes, offsets = band_sizes(nb, ls)
    if profile == "zero":
        return np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64)
    if profile == "noise":
        mags = rng.integers(1 << 25, 1 << 26, n)
    elif profile == "full":
        mags = rng.integers(0, 1 << 26, n)
        mags[rng.integers(0, n)] = (1 << 26) - 1
        mags[rng.random(n) < 0.3] = 0
    elif profile == "single":
        mags = np.zeros(n, dtype=np.int64)
        mags[rng.integers(0, n)] = int(rng.integers(1, 1 << 12))
    elif profile == "sparse":
        mags = np.zeros(n, dtype=np.int64)
        hits = rng.random(n) < 0.05
        mags[hits] = rng.integers(1, 1 << 10, int(hits.sum()))
    else:
        mags = np.zeros(n, dtype=np.int64)
        top = int(rng.integers(6, 16))
        for k in range(nb):
            b = max(j for j in range(len(sizes)) if offsets[j] <= k)
            for p in range(64):
                q, _ = spatial_class(p >> 3, p & 7, lxy)
                scale = top - 1.3 * b - 1.7 * q
                if scale < 0:
                    scale = 0
                v = rng.exponential(2.0 ** scale)
                if rng.random() < 0.25:
                    v = 0
                mags[64 * k + p] = min(int(v), (1 << 26) - 1)
    signs = rng.integers(0, 2, n)
    signs[mags == 0] = 0
    return mags.astype(np.int64), signs.astype(np.int64)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    # MaxBands of the build (ITH_MAX_BANDS)
    ap.add_argument("--max-bands", type=int, default=256)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    cases = []
    # directed corners
    cases.append(dict(nb=1, ls=0, lxy=0, lossless=1, prog=0, profile="wavelet"))
    cases.append(dict(nb=1, ls=0, lxy=3, lossless=1, prog=0, profile="wavelet"))
    cases.append(dict(nb=3, ls=1, lxy=2, lossless=1, prog=0, profile="wavelet"))
    cases.append(dict(nb=200, ls=5, lxy=3, lossless=1, prog=0, profile="wavelet"))
    cases.append(dict(nb=242, ls=5, lxy=1, lossless=0, prog=0, profile="wavelet", capf=3.0))
    cases.append(dict(nb=8, ls=3, lxy=3, lossless=1, prog=1, profile="zero"))
    cases.append(dict(nb=5, ls=2, lxy=2, lossless=1, prog=0, profile="full"))
    cases.append(dict(nb=2, ls=1, lxy=0, lossless=1, prog=1, profile="single"))
    cases.append(dict(nb=7, ls=2, lxy=1, lossless=0, prog=0, profile="wavelet", capf=0.0))
    cases.append(dict(nb=16, ls=4, lxy=3, lossless=0, prog=1, profile="sparse", capf=1.0))
    # caps of 2 and 4 bins, which stop inside chunk 0
    cases.append(dict(nb=1, ls=0, lxy=3, lossless=0, prog=1, profile="wavelet", capf=0.02))
    cases.append(dict(nb=4, ls=2, lxy=2, lossless=0, prog=0, profile="wavelet", capf=0.01))
    # every level pair, small band counts
    sweep_nb = [1, 3, 5, 11, 17, 35]
    for ls in range(6):
        for lxy in range(4):
            cases.append(dict(nb=sweep_nb[ls], ls=ls, lxy=lxy, lossless=(ls + lxy) % 2,
                              prog=int((ls * 4 + lxy) % 3 == 0), profile="wavelet",
                              capf=float(rng.uniform(0.5, 3.0))))
    cases.append(dict(nb=200, ls=5, lxy=2, lossless=0, prog=1, profile="wavelet", capf=1.5))
    cases.append(dict(nb=242, ls=5, lxy=3, lossless=1, prog=0, profile="sparse"))
    cases.append(dict(nb=3, ls=1, lxy=3, lossless=0, prog=0, profile="wavelet", capf=2.0))
    cases.append(dict(nb=1, ls=0, lxy=1, lossless=0, prog=1, profile="full", capf=6.0))
    # incompressible groups, which fill a codeword area with a real coder
    cases.append(dict(nb=2, ls=0, lxy=3, lossless=1, prog=0, profile="noise"))
    cases.append(dict(nb=4, ls=2, lxy=1, lossless=1, prog=1, profile="noise"))
    # random
    for _ in range(22):
        nb = int(rng.choice([1, 2, 3, 4, 5, 6, 9, 12, 17, 24, 31, 33, 48, 64]))
        ls = int(rng.integers(0, min(5, nb.bit_length() - 1) + 1))
        lxy = int(rng.integers(0, 4))
        lossless = int(rng.random() < 0.5)
        prog = int(rng.random() < 0.3)
        profile = str(rng.choice(["wavelet", "wavelet", "wavelet", "sparse", "full", "zero"]))
        cases.append(dict(nb=nb, ls=ls, lxy=lxy, lossless=lossless, prog=prog,
                          profile=profile, capf=float(rng.uniform(0.2, 4.0))))
    # one full-size group
    cases.append(dict(nb=256, ls=5, lxy=3, lossless=0, prog=0, profile="wavelet", capf=2.5))
    # groups that the last phase codes back to back on one lane, at a cap of
    # 2.0 bins a coefficient (this bench has no rate model)
    stream_first = len(cases)
    for nb, count in ((1, 5), (8, 4), (32, 3)):
        for _ in range(count):
            cases.append(dict(nb=nb, ls=min(3, nb.bit_length() - 1), lxy=3, lossless=0, prog=0,
                              profile="wavelet", capf=2.0))
    if args.max_bands < 256:
        # A smaller build takes the groups up to its band count, and one at it
        # for every Ls, where a group fills the whole bank.
        top = args.max_bands
        head = [c for c in cases[:stream_first] if c["nb"] <= top]
        for ls in range(min(5, top.bit_length() - 1) + 1):
            head.append(dict(nb=top, ls=ls, lxy=ls % 4, lossless=ls % 2, prog=ls % 2,
                             profile="wavelet", capf=2.0))
        stream = []
        for nb, count in ((1, 5), (8, 4), (min(32, top), 3)):
            for _ in range(count):
                stream.append(dict(nb=nb, ls=min(3, nb.bit_length() - 1), lxy=3, lossless=0,
                                   prog=0, profile="wavelet", capf=2.0))
        stream_first = len(head)
        cases = head + stream

    stim = open(os.path.join(args.out, "stim.txt"), "w")
    exp_ops = open(os.path.join(args.out, "ops.txt"), "w")
    exp_cut = open(os.path.join(args.out, "cuts.txt"), "w")
    stim.write(f"{len(cases)}\n")
    total_bins = 0
    for idx, c in enumerate(cases):
        nb, ls, lxy = c["nb"], c["ls"], c["lxy"]
        mags, signs = make_mags(rng, nb, ls, lxy, c["profile"])
        grp = Group(nb, ls, lxy, mags, signs)
        cap = 0 if c["lossless"] else int(c.get("capf", 2.0) * 64 * nb)
        cap = min(cap, (1 << 24) - 1)
        ops, cuts, hollow = code_group(grp, c["lossless"], cap, c["prog"])
        lens = [(0, 0, 0)] if hollow else stub_lengths(ops, cuts)
        rt = rates(grp, cuts, lens, c["prog"])
        lane = int(rng.integers(0, NUM_LANES))
        group = (idx * 37 + args.seed) % 2048
        slot = int(rng.integers(0, 2))
        ctx = int(rng.integers(0, 8))
        epoch = int(rng.integers(0, 16))
        filt = int(rng.integers(0, 2))
        R = grp.R
        lt = -(-4 * (LT_CHUNKS_PER_CLASS * R + 1) // 256) * 256
        stim.write(f"{lane} {group} {slot} {ctx} {epoch} {nb - 1} {ls} {lxy} {c['lossless']} "
                   f"{c['prog']} {cap} {grp.top} {filt} {lt}\n")
        for a in range(64 * nb):
            stim.write(f"{grp.sign[a]} {grp.mag[a]:x} {nbits(grp.dmax[a])} {nbits(grp.gmax[a])}\n")
        # class sizes and area bases, for the store check
        sizes = [grp.class_size(r) for r in range(R)]
        stim.write(" ".join(str(v) for v in sizes) + "\n")
        exp_ops.write(f"{len(ops)}\n")
        for op in ops:
            exp_ops.write(f"{op[0]} {op[1]} {op[2]} {op[3]} {op[4]}\n")
            total_bins += op[0] == 1
        exp_cut.write(f"{max(len(cuts), 1)} {int(hollow)}\n")
        if not cuts:
            exp_cut.write("0 0 0 0 0 1\n")
        for j, ((k, cw, d), (lcw, lk, ln), r) in enumerate(zip(cuts, lens, rt)):
            last = 1 if j == len(cuts) - 1 else 0
            exp_cut.write(f"{k} {cw} {ln} {r} {d:x} {last}\n")
    stim.close()
    exp_ops.close()
    exp_cut.close()
    with open(os.path.join(args.out, "stream.txt"), "w") as f:
        f.write(f"{stream_first}\n")
    print(f"gen: {len(cases)} groups, {total_bins} bins")


if __name__ == "__main__":
    main()
