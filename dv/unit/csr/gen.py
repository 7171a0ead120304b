#!/usr/bin/env python3
"""Register table and layout cases for the csr testbench, from the interface spec."""

import argparse
from pathlib import Path

import numpy as np

NUM_CTX = 4
NUM_LANES = 8
CTX_BLOCKS = 8  # 0x100 to 0x800 decode as contexts, the ones past NUM_CTX read zero

# (offset, name, kind, reset, fields as (lsb, width))
GLOBAL = [
    (0x000, "ID", "RO", 0x49485343, []),
    (0x004, "VERSION", "RO", 0x00010000, []),
    (0x008, "CONFIG", "RO", NUM_CTX | (NUM_LANES << 4), []),
    (0x00C, "CTRL", "RW", 0xFF00, [(0, 1), (8, 8)]),
    (0x010, "LINE_TIMEOUT", "RW", 0x00100000, [(0, 32)]),
    (0x014, "IRQ_PENDING", "W1C", 0, [(0, 4), (8, 4), (17, 1)]),
    (0x018, "IRQ_ENABLE", "RW", 0, [(0, 4), (8, 4), (16, 1), (17, 1)]),
    (0x01C, "ERRLOG_STATUS", "RO", 0, []),
    (0x020, "ERRLOG_DATA0", "RO", 0, []),
    (0x024, "ERRLOG_DATA1", "POP", 0, []),
]

CONTEXT = [
    (0x00, "CTRL", "CTRL", 0, [(0, 1)]),
    (0x04, "STATUS", "RO", 0, []),
    (0x08, "GEOMETRY", "RW", 0, [(0, 8), (8, 8), (16, 3), (20, 2), (24, 1), (25, 1)]),
    (0x0C, "WEIGHT", "RW", 0, [(0, 8)]),
    (0x10, "WORK_BASE_LO", "RW", 0, [(12, 20)]),
    (0x14, "WORK_BASE_HI", "RW", 0, [(0, 8)]),
    (0x18, "WORK_SIZE", "RW", 0, [(12, 20)]),
    (0x1C, "RING_BASE_LO", "RW", 0, [(8, 24)]),
    (0x20, "RING_BASE_HI", "RW", 0, [(0, 8)]),
    (0x24, "RING_SIZE", "RW", 0, [(8, 24)]),
    (0x28, "RING_WRITE", "RO", 0, []),
    (0x2C, "RING_READ", "RW", 0, [(0, 32)]),
    (0x30, "SEG_MODE", "RW", 0, [(0, 1), (1, 1), (2, 2), (4, 1)]),
    (0x34, "BUDGET", "BUDGET", 0, [(0, 32)]),
    (0x38, "BIN_CAP", "RW", 0, [(0, 12)]),
    (0x3C, "ROI_COLS", "RW", 0, [(0, 8), (8, 8)]),
    (0x40, "ROI_ROWS", "RW", 0, [(0, 3), (8, 3)]),
    (0x44, "SAT_LEVEL", "RW", 0, [(0, 16)]),
    (0x48, "STUCK_BAND", "RW", 0, [(0, 8)]),
    (0x4C, "COMMIT", "WO", 0, []),
    (0x50, "SEGMENTS", "RO", 0, []),
    (0x54, "PACKETS", "RO", 0, []),
    (0x58, "OVERRUN_BEATS", "RO", 0, []),
    (0x5C, "SHORT_LINES", "RO", 0, []),
    (0x60, "DROPOUTS", "RO", 0, []),
    (0x64, "ERRORS", "RO", 0, []),
    (0x68, "LAST_BYTES", "RO", 0, []),
    (0x6C, "WORK_NEEDED", "RO", 0, []),
]

KIND_CODE = {"RO": 0, "RW": 1, "W1C": 2, "WO": 3, "CTRL": 4, "BUDGET": 5, "POP": 6, "NONE": 7}

# detail bits of a CONFIG_INVALID entry (sw/include/ith_regs.h)
CFG_WIDTH, CFG_BANDS, CFG_LS, CFG_LXY, CFG_ORDER, CFG_WEIGHT, CFG_WORK, CFG_RING = range(8)


def mask_of(fields):
    m = 0
    for lsb, width in fields:
        m |= ((1 << width) - 1) << lsb
    return m


def write_regs(out):
    rows = []
    for off, name, kind, reset, fields in GLOBAL:
        rows.append((off, reset, mask_of(fields), KIND_CODE[kind], name))
    for ctx in range(CTX_BLOCKS):
        base = 0x100 * (ctx + 1)
        for off, name, kind, reset, fields in CONTEXT:
            if ctx < NUM_CTX:
                rows.append((base + off, reset, mask_of(fields), KIND_CODE[kind], f"C{ctx}_{name}"))
            else:
                rows.append((base + off, 0, 0, KIND_CODE["NONE"], f"C{ctx}_{name}"))
    # unmapped words read zero
    for off in (0x028, 0x0FC, 0x170, 0x1FC, 0x900, 0xF00, 0x1000, 0x8010):
        rows.append((off, 0, 0, KIND_CODE["NONE"], "UNMAPPED"))
    with open(out / "regs.txt", "w") as f:
        f.write(f"{len(rows)}\n")
        for off, reset, mask, kind, name in rows:
            f.write(f"{off:04x} {reset:08x} {mask:08x} {kind} {name}\n")


def ceil_div(a, b):
    return -(-a // b)


def round_page(x):
    return ceil_div(x, 4096) * 4096


def layout(w8m1, nbm1, ls, lxy, order=0):
    w8 = w8m1 + 1
    nb = nbm1 + 1
    nbb = ceil_div(nb, 8)
    groups = 8 * w8
    classes = (ls + 1) * (lxy + 1)
    chunks = 26 * classes
    lt = ceil_div(4 * (chunks + 1), 256) * 256
    rt = ceil_div(8 * (chunks + 1), 256) * 256
    # a segment buffer row keeps NB rounded up to a power of two below 8, else 8
    row_bands = 8 if nb >= 8 else 1 << (nb - 1).bit_length()
    slots = [
        64 * nbb * w8 * 32 * row_bands,
        groups * 256 * nb,
        groups * (256 * nb + 64 * classes + lt),
        groups * rt,
    ]
    slots = [round_page(s) for s in slots]
    bases = [0]
    for s in slots:
        bases.append(bases[-1] + 2 * s)
    needed = bases[4]
    if order == 1:
        # BIL staging: two slots of NL lines of ceil(W / 16) tiles of NBB
        # 256-byte units, NL = 512 / P between 1 and 16, P = W NB with each
        # rounded down to a power of two
        rounded = (1 << floor_log2(8 * w8)) * (1 << floor_log2(nb))
        lines = min(16, max(1, 512 // rounded))
        needed += 2 * round_page(lines * ceil_div(w8, 2) * nbb * 256)
    return slots, bases[:4], needed


def floor_log2(n):
    return n.bit_length() - 1


def check(w8m1, nbm1, ls, lxy, order, weight, work_size, ring_size, needed):
    err = 0
    if w8m1 > 2048 // 8 - 1:
        err |= 1 << CFG_WIDTH
    if nbm1 > 256 - 1:
        err |= 1 << CFG_BANDS
    if ls > min(5, floor_log2(nbm1 + 1)):
        err |= 1 << CFG_LS
    if lxy > 3:
        err |= 1 << CFG_LXY
    if weight == 0:
        err |= 1 << CFG_WEIGHT
    if work_size < needed:
        err |= 1 << CFG_WORK
    if ring_size < 512:
        err |= 1 << CFG_RING
    return err


def write_layouts(out, rng):
    cases = []

    def add(w8m1, nbm1, ls, lxy, order=0, prog=0, weight=1, work=None, ring=0x10000):
        slots, bases, needed = layout(w8m1, nbm1, ls, lxy, order)
        geom_ok = ls <= min(5, floor_log2(nbm1 + 1))
        if work is None:
            work = round_page(needed)
        elif work == "short":
            work = round_page(needed) - 4096
        elif work == "max":
            work = 0xFFFFF000
        err = check(w8m1, nbm1, ls, lxy, order, weight, work, ring, needed)
        geometry = w8m1 | (nbm1 << 8) | (ls << 16) | (lxy << 20) | (order << 24) | (prog << 25)
        cases.append((geometry, weight, work, ring, slots, bases, needed, int(geom_ok), err))

    # valid geometries, from the smallest to the largest
    add(0, 0, 0, 0)
    add(255, 255, 5, 3)
    add(255, 255, 0, 0, prog=1)
    add(199, 199, 5, 3)
    add(79, 223, 5, 2, prog=1)
    add(7, 241, 5, 1)
    add(1, 2, 1, 3)
    add(127, 63, 4, 0)
    add(3, 7, 3, 3, work="max")
    # NB 2 to 5, whose segment buffer rows keep 2, 4 or 8 bands
    add(2, 1, 1, 1)
    add(4, 3, 2, 2)
    add(4, 2, 1, 0)
    add(6, 4, 2, 0)
    # each invalid condition alone
    add(15, 3, 3, 1)  # Ls above log2 NB
    add(15, 255, 6, 1)  # Ls above 5
    add(15, 255, 7, 0)
    add(15, 0, 1, 0)  # NB = 1 allows no spectral level
    add(15, 31, 2, 2, order=1)  # BIL: two staging slots more
    add(6, 13, 2, 0, order=1)  # BIL, W an odd multiple of 8
    add(255, 255, 5, 3, order=1)
    add(0, 0, 0, 0, order=1, work="short")
    add(15, 31, 2, 2, weight=0)
    add(15, 31, 2, 2, work="short")
    add(15, 31, 2, 2, ring=0x100)
    add(15, 31, 2, 2, ring=0x200)  # smallest ring that is accepted
    add(15, 31, 2, 2, ring=0)
    add(63, 15, 5, 3, order=1, weight=0, work="short", ring=0)  # everything at once
    # random valid and invalid geometries
    for _ in range(12):
        nbm1 = int(rng.integers(0, 256))
        ls_max = min(5, floor_log2(nbm1 + 1))
        ls = int(rng.integers(0, ls_max + 1)) if rng.random() < 0.8 else int(rng.integers(0, 8))
        add(int(rng.integers(0, 256)), nbm1, ls, int(rng.integers(0, 4)),
            prog=int(rng.integers(0, 2)), weight=int(rng.integers(0, 256)),
            work="short" if rng.random() < 0.2 else None,
            ring=int(rng.choice([0x100, 0x200, 0x1000, 0xFFFFFF00])))

    with open(out / "layout.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for geometry, weight, work, ring, slots, bases, needed, geom_ok, err in cases:
            vals = [geometry, weight, work, ring] + slots + bases + [needed, geom_ok, err]
            f.write(" ".join(f"{v:08x}" for v in vals) + "\n")


def write_archive_jobs(out, rng):
    """Job starts of the archive instance: the job's geometry against the work
    region latched at enable, which is too small for some of them."""
    cases = []

    def add(w8m1, nbm1, ls, lxy, order=0, prog=0, short=False):
        slots, bases, needed = layout(w8m1, nbm1, ls, lxy, order)
        work = round_page(needed) - 4096 if short else round_page(needed)
        geometry = w8m1 | (nbm1 << 8) | (ls << 16) | (lxy << 20) | (order << 24) | (prog << 25)
        cases.append((geometry, work, slots, bases, needed, 0 if short else 1))

    add(3, 7, 3, 3)
    add(255, 255, 5, 3, prog=1)
    add(15, 31, 2, 2, order=1)
    add(6, 13, 2, 0, order=1)
    add(0, 0, 0, 0)
    add(15, 31, 2, 2, short=True)
    add(63, 15, 4, 1, order=1, short=True)
    for _ in range(6):
        nbm1 = int(rng.integers(0, 256))
        ls = int(rng.integers(0, min(5, floor_log2(nbm1 + 1)) + 1))
        add(int(rng.integers(0, 256)), nbm1, ls, int(rng.integers(0, 4)),
            order=int(rng.integers(0, 2)), prog=int(rng.integers(0, 2)),
            short=bool(rng.random() < 0.3))

    with open(out / "archive_jobs.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for geometry, work, slots, bases, needed, ok in cases:
            vals = [geometry, work] + slots + bases + [needed, ok]
            f.write(" ".join(f"{v:08x}" for v in vals) + "\n")


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--out", required=True, type=Path)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    write_regs(args.out)
    write_layouts(args.out, rng)
    write_archive_jobs(args.out, rng)


if __name__ == "__main__":
    main()
