#!/usr/bin/env python3
"""Segments, coded-store images, allocation records and expected packets for the pack bench."""

import argparse
import math
import os
import struct
import sys

import numpy as np

NUM_CTX = 4
CHUNK_NONE = 0x3FF
TOP_EMPTY = 31
HEADER_BYTES = 32
STUB_BYTES = 8
SYNC = 0x4849
ERR_PACKET_TOO_LARGE = 7

FLAG_PARTIAL = 1 << 0
FLAG_STUB = 1 << 4
FLAG_TRUNCATED = 1 << 7

# ring size of each context; context 3 is small so that it wraps often and
# some packets can never fit
RING_SIZES = [1 << 18, 1 << 14, 8192, 512]

# The ring-room run: packets of two contexts, each with a budget just above its
# length; software never reads the ring of the first one until the other has
# finished.
ROOM_CTX = (2, 1)
ROOM_JOBS = 32


def clog2(n):
    return 0 if n <= 1 else (n - 1).bit_length()


def band_sizes(nb, ls):
    low, highs = nb, []
    for _ in range(ls):
        highs.append(low // 2)
        low = (low + 1) // 2
    return [low] + highs[::-1]


def class_sizes(nb, ls, lxy):
    """Coefficients of each class r = q (Ls + 1) + s in a full group."""
    bands = band_sizes(nb, ls)
    sizes = []
    for q in range(lxy + 1):
        if q == 0:
            spatial = (8 >> lxy) ** 2
        else:
            level = lxy + 1 - q
            spatial = 3 * (8 >> level) ** 2
        for s in range(ls + 1):
            sizes.append(bands[s] * spatial)
    assert sum(sizes) == 64 * nb
    return sizes


class Layout:
    def __init__(self, nb, ls, lxy):
        self.nb, self.ls, self.lxy = nb, ls, lxy
        self.classes = (ls + 1) * (lxy + 1)
        self.chunks = 26 * self.classes
        self.lt = -(-4 * (self.chunks + 1) // 256) * 256
        self.sizes = class_sizes(nb, ls, lxy)
        self.areas = [4 * n + 64 for n in self.sizes]
        self.offsets = [int(v) for v in np.cumsum([0] + self.areas[:-1])]
        self.table_offset = 256 * nb + 64 * self.classes
        self.stride = self.table_offset + self.lt
        self.widths = [clog2(n) + 8 for n in self.sizes]
        self.quality_width = clog2(64 * nb) + 8


class BitWriter:
    def __init__(self):
        self.value, self.count = 0, 0

    def put(self, value, width):
        assert 0 <= value < (1 << width), (value, width)
        self.value = (self.value << width) | value
        self.count += width

    def bytes(self):
        pad = (-self.count) % 8
        total = (self.count + pad) // 8
        return (self.value << pad).to_bytes(total, 'big') if total else b''


def make_group(rng, lay, quality, image, base, empty, cap=None):
    """Fills one group's area and length table; returns (top, last chunk)."""
    area_total = 256 * lay.nb + 64 * lay.classes
    image[base:base + area_total] = rng.integers(0, 256, area_total, dtype=np.uint8)
    words = np.zeros(lay.chunks + 1, dtype=np.uint32)
    if empty:
        words[lay.chunks] = TOP_EMPTY
        image[base + lay.table_offset:base + lay.table_offset + 4 * len(words)] = \
            np.frombuffer(words.tobytes(), dtype=np.uint8)
        return TOP_EMPTY, -1
    top = int(rng.integers(0, 12 if rng.random() < 0.8 else 26))
    count = (top + 1) * lay.classes
    last = int(rng.integers(0, count)) if rng.random() < 0.3 else count - 1
    codewords = 1 if quality else lay.classes
    limit = [min(area_total, 400) - 3] if quality else [min(a, 120) - 3 for a in lay.areas]
    if cap is not None:
        limit = [min(v, cap) for v in limit]
    level = [0] * codewords
    for k in range(last + 1):
        cw = 0 if quality else k % lay.classes
        step = int(rng.integers(0, 40 if quality else 12))
        if rng.random() < 0.25:
            step = 0
        level[cw] = min(limit[cw], level[cw] + step)
        words[k] = level[cw]
    words[last] |= 1 << 31
    words[lay.chunks] = top
    image[base + lay.table_offset:base + lay.table_offset + 4 * len(words)] = \
        np.frombuffer(words.tobytes(), dtype=np.uint8)
    return top, last


def length_at(image, base, lay, chunk):
    at = base + lay.table_offset + 4 * chunk
    return int.from_bytes(bytes(image[at:at + 4]), 'little') & 0xFFFFF


def header(job, flags, packet_bytes, table_bytes):
    roi = job['roi_en']
    gc0, gc1, gr0, gr1 = (job['gc0'], job['gc1'], job['gr0'], job['gr1']) if roi else (0, 0, 0, 0)
    levels = job['ls'] | (job['lxy'] << 3) | (job['filter'] << 5) | (job['lossless'] << 6) | \
        (job['prog'] << 7)
    mode = job['layers_m1'] | (roi << 2)
    return struct.pack('<HBBIBBBBBBBBIIIHH', SYNC, flags, job['lines'], job['seg_num'],
                       job['ctx'], job['w8'] - 1, job['nb'] - 1, levels, mode, gc0, gc1,
                       gr0 | (gr1 << 4), packet_bytes, table_bytes, job['sat'], job['stuck'],
                       job['bin_cap'])


def expected_packet(job, lay, image, groups):
    """Packet bytes, kind ('full', 'head', 'stub', 'large') and packet length."""
    flags = job['flags'] | (FLAG_PARTIAL if job['lines'] < 64 else 0)
    if job['lines'] == 0:
        return header(job, flags, HEADER_BYTES, 0), 'head', HEADER_BYTES
    quality = job['prog'] == 1
    layers = job['layers_m1'] + 1 if quality else 1
    R = lay.classes
    w8 = job['w8']

    fixed = 0
    writer = BitWriter()
    lengths = []
    for g, (top, cuts) in enumerate(groups):
        base = g * lay.stride
        fixed += 5
        writer.put(top, 5)
        if top == TOP_EMPTY:
            lengths.append(None)
            continue
        c = clog2(R * (top + 1) + 1)
        fixed += c * layers + (1 if quality else R)
        kept = [0 if cuts[l] == CHUNK_NONE else cuts[l] + 1 for l in range(layers)]
        for l in range(layers):
            writer.put(kept[l], c)
        if not quality:
            kc = cuts[0]
            vector = []
            for r in range(R):
                if kc == CHUNK_NONE or kc < r:
                    vector.append(0)
                    continue
                k = kc - ((kc - r) % R)
                vector.append(length_at(image, base, lay, k))
            for r, length in enumerate(vector):
                writer.put(int(length > 0), 1)
                if length:
                    writer.put(length, lay.widths[r])
            lengths.append(vector)
        else:
            vector = [0 if cuts[l] == CHUNK_NONE else length_at(image, base, lay, cuts[l])
                      for l in range(layers)]
            writer.put(int(vector[-1] > 0), 1)
            if vector[-1]:
                for length in vector:
                    writer.put(length, lay.quality_width)
            lengths.append(vector)
    table = writer.bytes()

    def in_roi(g):
        row, col = divmod(g, w8)
        return job['roi_en'] and job['gc0'] <= col <= job['gc1'] and \
            job['gr0'] <= row <= job['gr1']

    first = [g for g in range(len(groups)) if in_roi(g)]
    second = [g for g in range(len(groups)) if not in_roi(g)]
    body = bytearray()
    for tier in (first, second):
        if quality:
            for l in range(layers):
                for g in tier:
                    if lengths[g] is None:
                        continue
                    start = lengths[g][l - 1] if l else 0
                    end = lengths[g][l]
                    if end > start:
                        at = g * lay.stride
                        body += bytes(image[at + start:at + end])
        else:
            for r in range(R):
                for g in tier:
                    if lengths[g] is None or lengths[g][r] == 0:
                        continue
                    at = g * lay.stride + lay.offsets[r]
                    body += bytes(image[at:at + lengths[g][r]])

    packet_bytes = HEADER_BYTES + len(table) + len(body)
    stub = struct.pack('<HBBI', SYNC, flags | FLAG_STUB, job['lines'], job['seg_num'])
    if 8 * job['budget'] < 8 * HEADER_BYTES + fixed + 7:
        return stub, 'stub', packet_bytes
    padded = -(-packet_bytes // 32) * 32
    if padded > RING_SIZES[job['ctx']] - 32:
        stub = struct.pack('<HBBI', SYNC, flags | FLAG_STUB | FLAG_TRUNCATED, job['lines'],
                           job['seg_num'])
        return stub, 'large', packet_bytes
    return header(job, flags, packet_bytes, len(table)) + table + bytes(body), 'full', \
        packet_bytes


GEOMETRIES = [
    # (W/8, NB, Ls, Lxy)
    (1, 1, 0, 0), (4, 1, 0, 3), (3, 1, 0, 1), (2, 3, 1, 2), (5, 3, 0, 0), (1, 3, 1, 3),
    (2, 16, 4, 3), (3, 16, 2, 1), (1, 16, 0, 2), (1, 200, 5, 3), (1, 200, 3, 0),
    (2, 200, 1, 2), (8, 1, 0, 2), (16, 3, 1, 1),
]


def fixed_bits(lay, groups, quality, layers):
    total = 0
    for top, _ in groups:
        total += 5
        if top != TOP_EMPTY:
            total += clog2(lay.classes * (top + 1) + 1) * layers + (1 if quality else lay.classes)
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--jobs', type=int, default=48)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    jobs, allocs, coded_beats, expect_beats = [], [], [], []
    seg_num = [0] * NUM_CTX
    slot_of = [0] * NUM_CTX
    for j in range(args.jobs + ROOM_JOBS):
        room = j >= args.jobs
        special = j % 12
        ctx = int(rng.choice(NUM_CTX, p=[0.35, 0.3, 0.27, 0.08]))
        if special == 5:
            ctx = 3
        w8, nb, ls, lxy = GEOMETRIES[int(rng.integers(0, len(GEOMETRIES)))]
        if j < len(GEOMETRIES):
            w8, nb, ls, lxy = GEOMETRIES[j]
        # two large segments on the big ring to measure throughput
        perf = j in (len(GEOMETRIES), len(GEOMETRIES) + 1)
        if perf:
            ctx, special = 0, 0
            w8, nb, ls, lxy = (32, 1, 0, 3) if j == len(GEOMETRIES) else (8, 16, 4, 3)
        # The bench injects read errors into this one. At W 416 and 20 classes a
        # group row holds 1,040 length words, more than pack keeps from the
        # sizing pass, so its writing pass reads the length tables again.
        faulty = j == args.jobs // 2
        if faulty:
            ctx, special = 0, 0
            w8, nb, ls, lxy = 52, 16, 4, 3
        # a run of packets on the 8 KiB ring, so that some wait for room
        run = j >= args.jobs - 8
        if run:
            ctx, special = 2, 0
            w8, nb, ls, lxy = 4, 3, 1, 2
        if room:
            ctx, special = ROOM_CTX[int(rng.integers(0, 2))], 0
            w8, nb, ls, lxy = 2, 3, 1, 2
        lines = int(rng.integers(1, 65)) if rng.random() < 0.6 else 64
        if nb == 200:
            lines = min(lines, 16)
        if special == 3:
            lines = 0
        if run or perf:
            lines = 64
        if faulty:
            lines = 8
        if room:
            lines = int(rng.integers(8, 25))
        quality = int(rng.random() < 0.5) if not faulty else 0
        layers_m1 = int(rng.integers(0, 4))
        roi_en = int(rng.random() < 0.5)
        job = dict(ctx=ctx, slot=slot_of[ctx], seg_num=seg_num[ctx], lines=lines,
                   flags=int(rng.choice([0, 0, 0, 0x02, 0x04, 0x08, 0x20, 0x40, 0x80])),
                   sat=int(rng.integers(0, 1 << 32)), stuck=int(rng.integers(0, 1 << 16)),
                   w8=w8, nb=nb, ls=ls, lxy=lxy, prog=quality, filter=int(rng.integers(0, 2)),
                   lossless=int(rng.integers(0, 2)), layers_m1=layers_m1, roi_en=roi_en,
                   budget=int(rng.integers(1 << 16, 1 << 31)),
                   bin_cap=int(rng.integers(0, 4096)),
                   gc0=int(rng.integers(0, w8 + 1)), gc1=int(rng.integers(0, w8 + 1)),
                   gr0=int(rng.integers(0, 8)), gr1=int(rng.integers(0, 8)))
        # a coded-area stop reaches pack only as the truncated flag of the job
        if special in (1, 7):
            job['flags'] |= FLAG_TRUNCATED
        if job['gc0'] > job['gc1'] and rng.random() < 0.7:
            job['gc0'], job['gc1'] = job['gc1'], job['gc0']
        if job['gr0'] > job['gr1'] and rng.random() < 0.7:
            job['gr0'], job['gr1'] = job['gr1'], job['gr0']
        seg_num[ctx] += 1
        slot_of[ctx] ^= 1

        lay = Layout(nb, ls, lxy)
        groups = []
        group_count = w8 * (-(-lines // 8))
        image = np.zeros(max(1, group_count) * lay.stride, dtype=np.uint8)
        layers = layers_m1 + 1 if quality else 1
        for g in range(group_count):
            empty = rng.random() < 0.12
            # the NB = 1 throughput segment has about 2 bits per sample
            cap = (16 if quality else 4) if perf and nb == 1 else None
            top, last = make_group(rng, lay, quality, image, g * lay.stride, empty, cap)
            cuts = [int(rng.integers(0, CHUNK_NONE + 1)) for _ in range(4)]
            if top != TOP_EMPTY:
                if quality:
                    picks = sorted(int(rng.integers(-1, last + 1)) for _ in range(layers))
                    if rng.random() < 0.3:
                        picks = [picks[0]] * layers
                    for l in range(layers):
                        cuts[l] = CHUNK_NONE if picks[l] < 0 else picks[l]
                    if layers < 4:
                        # layers past the last one are not used
                        for l in range(layers, 4):
                            cuts[l] = int(rng.integers(0, CHUNK_NONE + 1))
                else:
                    pick = int(rng.integers(-1, last + 1))
                    if rng.random() < 0.5:
                        pick = last
                    cuts[0] = CHUNK_NONE if pick < 0 else pick
            else:
                cuts = [CHUNK_NONE] * 4
            groups.append((top, cuts))

        # a budget just below or exactly at the stub limit; for the exact case
        # groups are emptied until the limit is a whole number of bytes
        if group_count and special == 10:
            for g in range(group_count):
                if (8 * HEADER_BYTES + fixed_bits(lay, groups, quality, layers) + 7) % 8 == 0:
                    break
                trial = groups[:g] + [(TOP_EMPTY, [CHUNK_NONE] * 4)] + groups[g + 1:]
                if (8 * HEADER_BYTES + fixed_bits(lay, trial, quality, layers) + 7) % 8 == 0:
                    groups = trial
        if group_count and special in (7, 10):
            limit = (8 * HEADER_BYTES + fixed_bits(lay, groups, quality, layers) + 7 + 7) // 8
            job['budget'] = limit - 1 if special == 7 else limit
            if special == 7:
                groups = [(top, [CHUNK_NONE] * 4) for top, _ in groups]

        packet, kind, packet_bytes = expected_packet(job, lay, image, groups)
        if room:
            assert kind == 'full'
            job['budget'] = packet_bytes + int(rng.integers(1, 200))
        padded = bytes(packet) + bytes(-len(packet) % 32)
        job.update(kind=kind, packet_bytes=packet_bytes, groups=group_count, stride=lay.stride,
                   table_offset=lay.table_offset,
                   image_beat=len(coded_beats), image_beats=len(image) // 32 if group_count else 0,
                   expect_beat=len(expect_beats), expect_beats=len(padded) // 32,
                   alloc_first=len(allocs))
        if group_count:
            for i in range(0, len(image), 32):
                coded_beats.append(bytes(image[i:i + 32]))
        for i in range(0, len(padded), 32):
            expect_beats.append(padded[i:i + 32])
        # rda's stub decision travels with every allocation record
        for g, (top, cuts) in enumerate(groups):
            allocs.append((ctx, job['slot'], g, top, cuts, int(g == group_count - 1),
                           int(kind == 'stub')))
        jobs.append(job)

    def beat_hex(b):
        return b[::-1].hex()

    with open(os.path.join(args.out, 'coded.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in coded_beats) + '\n')
    with open(os.path.join(args.out, 'expect.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in expect_beats) + '\n')
    kinds = {'full': 0, 'head': 1, 'stub': 2, 'large': 3}
    for name, run_jobs in (('jobs.txt', jobs[:args.jobs]), ('jobs_room.txt', jobs[args.jobs:])):
        with open(os.path.join(args.out, name), 'w') as f:
            f.write('%d %d %d\n' % (len(run_jobs), len(coded_beats), len(expect_beats)))
            for ring in RING_SIZES:
                f.write('%x\n' % ring)
            for job in run_jobs:
                f.write(' '.join('%x' % job[key] for key in (
                    'ctx', 'slot', 'seg_num', 'lines', 'flags', 'sat', 'stuck', 'w8', 'nb', 'ls',
                    'lxy', 'prog', 'filter', 'lossless', 'layers_m1', 'roi_en', 'budget',
                    'bin_cap', 'gc0', 'gc1', 'gr0', 'gr1', 'groups', 'alloc_first', 'image_beat',
                    'image_beats', 'expect_beat', 'expect_beats', 'packet_bytes')) +
                        ' %x %x %x\n' % (kinds[job['kind']], job['stride'], job['table_offset']))
    with open(os.path.join(args.out, 'alloc.txt'), 'w') as f:
        f.write('%d\n' % len(allocs))
        for ctx, slot, g, top, cuts, last, stub in allocs:
            f.write('%x %x %x %x %x %x %x %x %x %x\n' % (ctx, slot, g, top, *cuts, last, stub))
    summary = {k: sum(1 for j in jobs[:args.jobs] if j['kind'] == k) for k in kinds}
    print('gen: %d jobs %s, %d coded beats, %d packet beats' %
          (args.jobs, summary, len(coded_beats), len(expect_beats)))
    room = jobs[args.jobs:]
    print('gen: ring-room run, %d jobs, packets of %d to %d bytes, %s per context' %
          (len(room), min(j['packet_bytes'] for j in room), max(j['packet_bytes'] for j in room),
           {c: sum(1 for j in room if j['ctx'] == c) for c in ROOM_CTX}))

    # the archive run, +test=archive
    import gen_archive
    gen_archive.write(args.out, args.seed)
    # the throughput run, +test=throughput
    import gen_throughput
    gen_throughput.write(args.out, args.seed)


if __name__ == '__main__':
    sys.exit(main())
