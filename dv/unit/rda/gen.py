#!/usr/bin/env python3
"""Cutoff streams and expected allocations for the rda bench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

CHUNK_NONE = 0x3FF
HEADER_BYTES = 32


def lq(x):
    e = x.bit_length() - 1
    m = ((x << (63 - e)) >> 60) & 7
    return 8 * e + m


def slope_bin(d_rate, d_dist):
    if d_rate == 0:
        return 511
    return min(511, max(0, lq(d_dist) - lq(d_rate) + 64))


def hull(cuts):
    stack = [(0, 0, CHUNK_NONE, 511)]
    for rate, dist, chunk in cuts:
        if dist <= stack[-1][1]:
            continue
        while True:
            top = stack[-1]
            b = slope_bin(rate - top[0], dist - top[1])
            if len(stack) > 1 and (rate == top[0] or b >= top[3]):
                stack.pop()
                continue
            stack.append((rate, dist, chunk, b))
            break
    return stack[1:]


# fill steps taken from bins final - 1, final - 2 and final - 3, printed so that
# a run shows each at work
FILL_STEPS = [0, 0, 0]


def allocate(groups, budget, layers, classes, prog):
    def cut_width(top):
        return (classes * (top + 1)).bit_length()

    nl_cuts = 1 if prog == 0 else layers
    fixed = sum(5 + (0 if g["empty"] else cut_width(g["top"]) * nl_cuts + (classes if prog == 0 else 1))
                for g in groups)
    avail = 8 * budget - 8 * HEADER_BYTES - fixed - 7
    hist = [0] * 512
    for g in groups:
        prev = 0
        for rate, _, _, b in g["hull"]:
            hist[b] += rate - prev
            prev = rate

    def threshold(target):
        total, best = 0, 512
        for b in range(511, -1, -1):
            if total + hist[b] > target:
                break
            total += hist[b]
            best = b
        return best, total

    nl = layers if prog == 1 else 1
    cuts = [[CHUNK_NONE] * 4 for _ in groups]
    if avail < 0:
        return cuts
    final, used = threshold(avail)
    layer_bins = [threshold(avail >> (nl - 1 - l))[0] for l in range(nl - 1)]
    left = avail - used

    # position of each group's cut in its hull: the threshold cut, then the
    # fill from bins final - 1 to final - 3
    taken = [sum(1 for point in g["hull"] if point[3] >= final) for g in groups]
    for gi, g in enumerate(groups):
        points = g["hull"]
        while taken[gi] < len(points) and final - 3 <= points[taken[gi]][3] < final:
            prev = points[taken[gi] - 1][0] if taken[gi] else 0
            step = points[taken[gi]][0] - prev
            if step > left:
                break
            left -= step
            FILL_STEPS[final - 1 - points[taken[gi]][3]] += 1
            taken[gi] += 1
    for gi, g in enumerate(groups):
        for rate, _, chunk, b in g["hull"]:
            for l in range(nl - 1):
                if b >= layer_bins[l]:
                    cuts[gi][l] = chunk
        if taken[gi]:
            cuts[gi][nl - 1] = g["hull"][taken[gi] - 1][2]
    return cuts


def random_group(rng, k_max):
    kind = rng.integers(0, 6)
    if kind == 0:
        return {"empty": True, "top": 31, "cuts": []}
    k = int(rng.integers(1, k_max + 1))
    rate, dist = 0, 0
    cuts = []
    scale = float(rng.uniform(10, 40))
    for chunk in range(k):
        rate += int(rng.integers(0, 3) * 8 + rng.integers(0, 40)) if kind != 1 else int(rng.integers(1, 200))
        gain = int(2 ** max(0.0, scale - chunk * rng.uniform(0.02, 0.6)) * rng.uniform(0, 1))
        if kind == 2 and chunk % 3 == 0:
            gain = 0
        dist += gain
        cuts.append((rate, dist, chunk))
    return {"empty": False, "top": int(rng.integers(0, 26)), "cuts": cuts}


def deep_group(rng, k_max):
    """Runs of points whose slopes fall, each ended by a jump that pops most of
    the run at once, so the hull pops more points than it holds in registers."""
    rate, dist, chunk = 0, 0, 0
    cuts = []
    while chunk < k_max:
        gain = 1 << int(rng.integers(20, 30))
        for _ in range(int(rng.integers(8, 30))):
            rate += 16
            dist += gain
            gain = max(1, gain * 3 // 5)
            cuts.append((rate, dist, chunk))
            chunk += 1
        rate += 16
        dist += 1 << int(rng.integers(32, 40))
        cuts.append((rate, dist, chunk))
        chunk += 1
    return {"empty": False, "top": int(rng.integers(0, 26)), "cuts": cuts[:k_max]}


def long_group(rng, k_max):
    """Long hulls whose slopes fall a bin or two a point, so that a group's
    hull spans several RD table bursts."""
    k = int(rng.integers(32, k_max + 1))
    gain = float(2.0 ** rng.uniform(40, 50))
    factor = float(rng.uniform(0.80, 0.90))
    rate, dist, cuts = 0, 0, []
    for chunk in range(k):
        rate += int(rng.integers(8, 65))
        dist += max(1, int(gain))
        gain *= factor
        cuts.append((rate, dist, chunk))
    return {"empty": False, "top": int(rng.integers(0, 26)), "cuts": cuts}


def lq_inverse(value):
    """Smallest x with lq(x) = value, for value >= 24."""
    return (8 + value % 8) << (value // 8 - 3)


def stair_segment(ngroups, ls, lxy):
    """Equal groups whose hull bins fall exactly one a point from bin 400, and a
    budget that puts the threshold at the 29th point and leaves 292 bits to
    fill. The first group fills points 30 to 32 and stops at point 33, the
    last one its walk can reach, and every later group stops at point 30
    while its second burst is still to come."""
    step = 64
    groups = []
    for _ in range(ngroups):
        rate, dist, cuts = 0, 0, []
        for chunk in range(60):
            rate += step
            dist += lq_inverse(400 - chunk - 64 + lq(step))
            cuts.append((rate, dist, chunk))
        groups.append({"empty": False, "top": 20, "cuts": cuts})
    classes = (ls + 1) * (lxy + 1)
    fixed = ngroups * (5 + (classes * 21).bit_length() + classes)
    avail = ngroups * step * 29 + 3 * step + 100
    budget = -(-(avail + 8 * HEADER_BYTES + fixed + 7) // 8)
    return groups, budget


def model_groups(seed, width, bands, ls, lxy=3, lossless=False, bpppb=2.0, bin_cap=0x080):
    """Cutoffs of one segment as the reference model codes them, 9/7 at bpppb or
    5/3 lossless."""
    from ith_model import cube, segment, packet as pk
    data = cube.generate(seed, 64, width, bands)
    budget = 64 * width * bands * 4 if lossless else int(bpppb * 64 * width * bands / 8)
    config = pk.Config(width=width, bands=bands, ls=ls, lxy=lxy, filter='53' if lossless else '97',
                       lossless=lossless, budget=budget, bin_cap=bin_cap)
    codes = segment.encode_segment(data[:64], config).codes
    groups = []
    for code in codes:
        if code.empty:
            groups.append({"empty": True, "top": 31, "cuts": []})
        else:
            groups.append({"empty": False, "top": int(code.table_top),
                           "cuts": [(int(r), int(d), k) for k, (r, d)
                                    in enumerate(zip(code.rate, code.distortion))]})
    return groups, config.budget


# the geometries of the speed case: name, W, NB, Ls, Lxy, lossless, bpppb, BIN_CAP
PERF_SETS = [("w8_lossless", 8, 4, 1, 1, True, 0.0, 0x100),
             ("w16_2bpppb", 16, 2, 1, 3, False, 2.0, 0x01F),
             ("w64_1bpppb", 64, 8, 2, 3, False, 1.0, 0x00F)]


def hull_lines(index, groups):
    """One line per group: segment, group, point count, then chunk, bin and rate of each point."""
    return [f"{index} {gi} {len(g['hull'])} " + " ".join(f"{c} {b} {r}" for r, _, c, b in g["hull"])
            for gi, g in enumerate(groups)]


def write_set(out, suffix, segments, rng):
    """segments: (ctx, slot, ls, lxy, prog, layers_m1, groups, budget)"""
    lines_seg, lines_cut, lines_alloc, lines_hull = [], [], [], []
    for index, (ctx, slot, ls, lxy, prog, layers_m1, groups, budget) in enumerate(segments):
        classes = (ls + 1) * (lxy + 1)
        for g in groups:
            g["hull"] = hull(g["cuts"])
        cuts = allocate(groups, budget, layers_m1 + 1, classes, prog)
        lines_seg.append(f"{ctx} {slot} {len(groups)} {ls} {lxy} {prog} {layers_m1} {budget}")
        for gi in rng.permutation(len(groups)):
            g = groups[gi]
            if g["empty"]:
                lines_cut.append(f"{index} {gi} {g['top']} 1 0 0 0 1")
            for j, (rate, dist, chunk) in enumerate(g["cuts"]):
                last = 1 if j == len(g["cuts"]) - 1 else 0
                lines_cut.append(f"{index} {gi} {g['top']} 0 {chunk} {rate} {dist} {last}")
        for gi, g in enumerate(groups):
            lines_alloc.append(f"{index} {gi} {g['top']} " + " ".join(str(c) for c in cuts[gi]))
        lines_hull += hull_lines(index, groups)
    with open(f"{out}/hull{suffix}.txt", "w") as f:
        f.write("\n".join(lines_hull) + "\n")
    with open(f"{out}/segments{suffix}.txt", "w") as f:
        f.write(f"{len(lines_seg)}\n" + "\n".join(lines_seg) + "\n")
    with open(f"{out}/cuts{suffix}.txt", "w") as f:
        f.write("\n".join(lines_cut) + "\n")
    with open(f"{out}/alloc{suffix}.txt", "w") as f:
        f.write("\n".join(lines_alloc) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines_seg, lines_cut, lines_alloc, lines_hull = [], [], [], []
    segments = [(0, 0, 12, 2, 1, 1, 3, 60), (1, 1, 30, 1, 2, 0, 0, 200), (2, 0, 7, 3, 3, 1, 1, 700),
                (3, 1, 25, 0, 0, 1, 2, 40), (0, 1, 40, 2, 3, 0, 0, 30), (1, 0, 9, 1, 1, 1, 3, 90),
                (2, 1, 8, 3, 3, 0, 0, 300), (3, 0, 24, 3, 3, 1, 2, 400)]
    for index, (ctx, slot, ngroups, ls, lxy, prog, layers_m1, k_max) in enumerate(segments):
        classes = (ls + 1) * (lxy + 1)
        make = deep_group if index == 6 else random_group
        groups = [make(rng, min(k_max, 26 * classes)) for _ in range(ngroups)]
        if index == 7:
            groups = [long_group(rng, k_max) if g % 3 else random_group(rng, 60)
                      for g in range(ngroups)]
        for g in groups:
            # chunk k of a group exists only below R (T + 1)
            if not g["empty"]:
                g["top"] = max(g["top"], -(-len(g["cuts"]) // classes) - 1)
            g["hull"] = hull(g["cuts"])
        total = sum(g["hull"][-1][0] if g["hull"] else 0 for g in groups) // 8
        budget = int(total * rng.uniform(0.2, 0.9)) + 40
        if index == 3:
            budget = 8
        cuts = allocate(groups, budget, layers_m1 + 1, classes, prog)
        lines_seg.append(f"{ctx} {slot} {ngroups} {ls} {lxy} {prog} {layers_m1} {budget}")
        for gi in rng.permutation(ngroups):
            g = groups[gi]
            if g["empty"]:
                lines_cut.append(f"{index} {gi} {g['top']} 1 0 0 0 1")
            for j, (rate, dist, chunk) in enumerate(g["cuts"]):
                last = 1 if j == len(g["cuts"]) - 1 else 0
                lines_cut.append(f"{index} {gi} {g['top']} 0 {chunk} {rate} {dist} {last}")
        for gi, g in enumerate(groups):
            lines_alloc.append(f"{index} {gi} {g['top']} " + " ".join(str(c) for c in cuts[gi]))
        lines_hull += hull_lines(index, groups)

    # coded cutoffs of the model for the back-to-back pass: a camera-like band
    # and an eight-band block
    camera, camera_budget = model_groups(args.seed, 64, 1, 0)
    block, block_budget = model_groups(args.seed + 1, 32, 8, 3)
    stairs, stairs_budget = stair_segment(12, 3, 3)
    write_set(args.out, "_model", [(0, 0, 0, 3, 0, 0, camera, camera_budget),
                                   (1, 1, 3, 3, 0, 0, block, block_budget),
                                   (2, 0, 3, 3, 0, 0, stairs, stairs_budget)], rng)

    # Allocation speed: eight segments of one geometry, one per context and
    # slot, from cubes of their own
    for name, width, bands, ls, lxy, lossless, bpppb, cap in PERF_SETS:
        segments = []
        for index in range(8):
            groups, budget = model_groups(args.seed * 8 + index, width, bands, ls, lxy, lossless,
                                          bpppb, cap)
            segments.append((index // 2, index % 2, ls, lxy, 0, 0, groups, budget))
        write_set(args.out, "_" + name, segments, rng)

    with open(f"{args.out}/segments.txt", "w") as f:
        f.write(f"{len(lines_seg)}\n" + "\n".join(lines_seg) + "\n")
    with open(f"{args.out}/cuts.txt", "w") as f:
        f.write("\n".join(lines_cut) + "\n")
    with open(f"{args.out}/alloc.txt", "w") as f:
        f.write("\n".join(lines_alloc) + "\n")
    with open(f"{args.out}/hull.txt", "w") as f:
        f.write("\n".join(lines_hull) + "\n")
    print("fill steps from the three bins below the threshold: %d, %d and %d" % tuple(FILL_STEPS))


if __name__ == "__main__":
    main()
