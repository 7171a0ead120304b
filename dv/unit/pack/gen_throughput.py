"""Throughput jobs for the pack bench: whole segments of the shapes the top
streams use, each sized near the packet its budget gives."""

import os

import numpy as np

import gen

BEAT = 32

# (name, W/8, NB, Ls, Lxy, quality, layers, lossless, packet bytes aimed at)
SHAPES = [
    ('w8_nb4_lossless', 1, 4, 2, 3, 0, 1, 1, 3200),
    ('w16_nb2_97_2bpppb', 2, 2, 1, 3, 0, 1, 0, 512),
    ('w64_nb8_quality', 8, 8, 3, 3, 1, 4, 0, 8192),
]


def make_job(rng, ctx, seg_num, shape):
    name, w8, nb, ls, lxy, quality, layers, lossless, aim = shape
    lay = gen.Layout(nb, ls, lxy)
    group_count = 8 * w8
    # the largest length cap whose packet stays within the aim
    for cap in range(400, 3, -1):
        trial = np.random.default_rng(rng.integers(0, 1 << 62))
        image = np.zeros(group_count * lay.stride, dtype=np.uint8)
        groups = []
        for g in range(group_count):
            top, last = gen.make_group(trial, lay, quality, image, g * lay.stride, False, cap)
            cuts = [gen.CHUNK_NONE] * 4
            if quality:
                for layer in range(layers):
                    cuts[layer] = (last * (layer + 1)) // layers
            else:
                cuts[0] = last
            groups.append((top, cuts))
        job = dict(ctx=ctx, slot=seg_num % 2, seg_num=seg_num, lines=64, flags=0, sat=0,
                   stuck=0, w8=w8, nb=nb, ls=ls, lxy=lxy, prog=quality, filter=1 - lossless,
                   lossless=lossless, layers_m1=layers - 1, roi_en=0, budget=1 << 20,
                   bin_cap=0x80, gc0=0, gc1=0, gr0=0, gr1=0)
        packet, kind, packet_bytes = gen.expected_packet(job, lay, image, groups)
        if packet_bytes <= aim:
            break
    assert kind == 'full'
    return name, job, lay, image, groups, packet, packet_bytes


def write(out, seed):
    rng = np.random.default_rng(seed + 2000)
    records, allocs, coded_beats, expect_beats = [], [], [], []
    for index, shape in enumerate(SHAPES):
        name, job, lay, image, groups, packet, packet_bytes = make_job(rng, 0, index, shape)
        data = bytes(packet) + bytes(-len(packet) % BEAT)
        job.update(kind='full', packet_bytes=packet_bytes, groups=len(groups),
                   stride=lay.stride, table_offset=lay.table_offset,
                   image_beat=len(coded_beats), image_beats=len(image) // BEAT,
                   expect_beat=len(expect_beats), expect_beats=len(data) // BEAT,
                   alloc_first=len(allocs))
        for i in range(0, len(image), BEAT):
            coded_beats.append(bytes(image[i:i + BEAT]))
        for i in range(0, len(data), BEAT):
            expect_beats.append(data[i:i + BEAT])
        for g, (top, cuts) in enumerate(groups):
            allocs.append((0, job['slot'], g, top, cuts, int(g == len(groups) - 1), 0))
        records.append(job)
        print('gen: throughput job %s, %d groups, %d bytes' % (name, len(groups), packet_bytes))

    def beat_hex(b):
        return b[::-1].hex()

    with open(os.path.join(out, 'coded_throughput.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in coded_beats) + '\n')
    with open(os.path.join(out, 'expect_throughput.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in expect_beats) + '\n')
    with open(os.path.join(out, 'jobs_throughput.txt'), 'w') as f:
        f.write('%d %d %d\n' % (len(records), len(coded_beats), len(expect_beats)))
        for ring in gen.RING_SIZES:
            f.write('%x\n' % ring)
        for job in records:
            f.write(' '.join('%x' % job[key] for key in (
                'ctx', 'slot', 'seg_num', 'lines', 'flags', 'sat', 'stuck', 'w8', 'nb', 'ls',
                'lxy', 'prog', 'filter', 'lossless', 'layers_m1', 'roi_en', 'budget', 'bin_cap',
                'gc0', 'gc1', 'gr0', 'gr1', 'groups', 'alloc_first', 'image_beat',
                'image_beats', 'expect_beat', 'expect_beats', 'packet_bytes')) +
                ' 0 %x %x\n' % (job['stride'], job['table_offset']))
    with open(os.path.join(out, 'alloc_throughput.txt'), 'w') as f:
        f.write('%d\n' % len(allocs))
        for ctx, slot, g, top, cuts, last, stub in allocs:
            f.write('%x %x %x %x %x %x %x %x %x %x\n' % (ctx, slot, g, top, *cuts, last, stub))
