#!/usr/bin/env python3
"""Groups, coefficient-store images and expected lane nodes for the treeprep bench."""

import argparse
import numpy as np


def band_sizes(nb, ls):
    sizes = []
    low = nb
    for _ in range(ls):
        sizes.insert(0, low // 2)
        low = low - low // 2
    return [low] + sizes


def children(k, p, nb, ls, lxy, sizes, bases):
    y, x = divmod(p, 8)
    out = []
    if lxy > 0:
        size = 8 >> lxy
        if y < size and x < size:
            out += [(k, y * 8 + x + size), (k, (y + size) * 8 + x), (k, (y + size) * 8 + x + size)]
        else:
            level = max(l for l in range(1, lxy + 1) if y < (16 >> l) and x < (16 >> l))
            if level >= 2:
                out += [(k, (2 * y + dy) * 8 + 2 * x + dx) for dy in (0, 1) for dx in (0, 1)]
    ll = lxy == 0 or (y < (8 >> lxy) and x < (8 >> lxy))
    if ll and ls > 0:
        b = max(j for j in range(len(sizes)) if bases[j] <= k)
        i = k - bases[b]
        if b == 0:
            if i < sizes[1]:
                out.append((bases[1] + i, p))
        elif b < ls:
            kids = [2 * i, 2 * i + 1]
            if i == sizes[b] - 1 and sizes[b + 1] == 2 * sizes[b] + 1:
                kids.append(2 * i + 2)
            out += [(bases[b + 1] + c, p) for c in kids if c < sizes[b + 1]]
    return out


def nbits(v):
    return int(v).bit_length()


def expected_nodes(words, nb, ls, lxy, filt):
    sizes = band_sizes(nb, ls)
    bases = [sum(sizes[:j]) for j in range(len(sizes))]
    mag = np.zeros(64 * nb, dtype=np.int64)
    sign = np.zeros(64 * nb, dtype=np.int64)
    for a in range(64 * nb):
        w = int(words[a])
        m = abs(w)
        if filt == 1:
            m = (m + 16) >> 5
        mag[a] = m
        sign[a] = 1 if (w < 0 and m != 0) else 0
    kids = {a: [k * 64 + p for k, p in children(a // 64, a % 64, nb, ls, lxy, sizes, bases)]
            for a in range(64 * nb)}
    parents = {}
    for a, cs in kids.items():
        for c in cs:
            assert c not in parents, "two parents"
            parents[c] = a
    dmax = np.zeros(64 * nb, dtype=np.int64)
    gmax = np.zeros(64 * nb, dtype=np.int64)
    # descendants by recursion over the tree (children always later in a post order)
    order = []
    roots = [a for a in range(64 * nb) if a not in parents]
    stack = [(r, False) for r in roots]
    while stack:
        a, done = stack.pop()
        if done:
            order.append(a)
            continue
        stack.append((a, True))
        stack.extend((c, False) for c in kids[a])
    assert len(order) == 64 * nb
    for a in order:
        for c in kids[a]:
            dmax[a] = max(dmax[a], mag[c], dmax[c])
            gmax[a] = max(gmax[a], dmax[c])
    top = max(nbits(m) for m in mag) - 1 if mag.max() > 0 else 31
    return mag, sign, dmax, gmax, top


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = [(1, 0, 0), (1, 0, 3), (3, 1, 2), (8, 3, 3), (13, 2, 1), (5, 2, 0), (200, 5, 3),
             (242, 5, 2), (64, 4, 3), (2, 1, 3)]
    for _ in range(6):
        nb = int(rng.integers(1, 40))
        ls = int(rng.integers(0, min(5, nb.bit_length() - 1) + 1))
        cases.append((nb, ls, int(rng.integers(0, 4))))

    # back-to-back sets for the sustained rate, each job to the next lane
    stream_sets = [(1, 24), (4, 16), (32, 8)]
    sets = [0] * len(cases)
    for number, (nb, count) in enumerate(stream_sets, start=1):
        for _ in range(count):
            ls = int(rng.integers(0, min(5, nb.bit_length() - 1) + 1))
            cases.append((nb, ls, int(rng.integers(0, 4))))
            sets.append(number)

    jobs, memory, nodes = [], [], []
    base = 0
    for index, (nb, ls, lxy) in enumerate(cases):
        filt = int(rng.integers(0, 2))
        kind = index % 4
        if kind == 0:
            words = rng.integers(-(1 << 20), 1 << 20, 64 * nb)
        elif kind == 1:
            scale = rng.integers(0, 22, 64 * nb)
            words = rng.integers(-1, 2, 64 * nb) * (1 << scale) + rng.integers(-3, 4, 64 * nb)
        elif kind == 2:
            words = np.zeros(64 * nb, dtype=np.int64)
            if index % 8 == 2:
                words[int(rng.integers(0, 64 * nb))] = -((1 << 26) - 1)
        else:
            words = (rng.laplace(0, 50, 64 * nb) * (1 + (np.arange(64 * nb) % 64 < 4) * 100)).astype(np.int64)
        group = int(rng.integers(0, 20))
        lane = int(rng.integers(0, 8)) if sets[index] == 0 else index % 8
        ctx = int(rng.integers(0, 4))
        slot = int(rng.integers(0, 2))
        mag, sign, dmax, gmax, top = expected_nodes(words, nb, ls, lxy, filt)
        # The group sits in its slot at g * 256 * NB; the bench keeps one image per job.
        offset = group * 256 * nb
        jobs.append(f"{ctx} {slot} {group} {nb - 1} {ls} {lxy} {filt} {lane} {top} {base} {offset} "
                    f"{sets[index]}")
        for beat in range(8 * nb):
            value = 0
            for w in range(8):
                value |= (int(words[beat * 8 + w]) & 0xFFFFFFFF) << (32 * w)
            memory.append(f"{value:064x}")
        for a in range(64 * nb):
            nodes.append(f"{a:04x} {sign[a]} {mag[a]:07x} {nbits(dmax[a]):02x} {nbits(gmax[a]):02x}")
        base += 8 * nb

    with open(f"{args.out}/jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n" + "\n".join(jobs) + "\n")
    with open(f"{args.out}/memory.hex", "w") as f:
        f.write("\n".join(memory) + "\n")
    with open(f"{args.out}/nodes.txt", "w") as f:
        f.write("\n".join(nodes) + "\n")


if __name__ == "__main__":
    main()
