"""Archive jobs for the pack bench: segments of several jobs per context, each
job with its own buffer, and the packets expected in each buffer under the
rules of the specification's "Output" (archive variant)."""

import os
import struct

import numpy as np

import gen

NUM_CTX = 8
CONTEXTS = (0, 5, 7)
BEAT = 32


def make_segment(rng, ctx, seg_num, slot, lines, kind_hint):
    """One segment's job fields, coded-store image and allocation; kind_hint
    'head' gives H = 0 and 'stub' a budget below the fixed bits."""
    w8, nb, ls, lxy = gen.GEOMETRIES[int(rng.integers(0, len(gen.GEOMETRIES)))]
    if nb == 200:
        lines = min(lines, 16)
    if kind_hint == 'head':
        lines = 0
    quality = int(rng.random() < 0.5)
    layers_m1 = int(rng.integers(0, 4))
    job = dict(ctx=ctx, slot=slot, seg_num=seg_num, lines=lines,
               flags=int(rng.choice([0, 0, 0, 0x02, 0x08, 0x40])),
               sat=int(rng.integers(0, 1 << 32)), stuck=int(rng.integers(0, 1 << 16)),
               w8=w8, nb=nb, ls=ls, lxy=lxy, prog=quality, filter=int(rng.integers(0, 2)),
               lossless=int(rng.integers(0, 2)), layers_m1=layers_m1,
               roi_en=int(rng.random() < 0.3), budget=int(rng.integers(1 << 16, 1 << 31)),
               bin_cap=int(rng.integers(0, 4096)),
               gc0=0, gc1=int(rng.integers(0, w8 + 1)), gr0=0, gr1=int(rng.integers(0, 8)))
    lay = gen.Layout(nb, ls, lxy)
    group_count = w8 * (-(-lines // 8))
    image = np.zeros(max(1, group_count) * lay.stride, dtype=np.uint8)
    layers = layers_m1 + 1 if quality else 1
    groups = []
    for g in range(group_count):
        top, last = gen.make_group(rng, lay, quality, image, g * lay.stride,
                                   rng.random() < 0.1)
        cuts = [gen.CHUNK_NONE] * 4
        if top != gen.TOP_EMPTY:
            if quality:
                picks = sorted(int(rng.integers(-1, last + 1)) for _ in range(layers))
                for layer in range(layers):
                    cuts[layer] = gen.CHUNK_NONE if picks[layer] < 0 else picks[layer]
            else:
                pick = last if rng.random() < 0.5 else int(rng.integers(-1, last + 1))
                cuts[0] = gen.CHUNK_NONE if pick < 0 else pick
        groups.append((top, cuts))
    if group_count and kind_hint == 'stub':
        limit = (8 * gen.HEADER_BYTES + gen.fixed_bits(lay, groups, quality, layers) + 14) // 8
        job['budget'] = limit - 1
        groups = [(top, [gen.CHUNK_NONE] * 4) for top, _ in groups]
    packet, kind, packet_bytes = gen.expected_packet(job, lay, image, groups)
    return job, lay, image, groups, group_count, packet, kind, packet_bytes


def padded_length(data):
    return -(-len(data) // BEAT) * BEAT


def write(out, seed):
    rng = np.random.default_rng(seed + 1000)
    # packets are never too large for a ring here: the job buffer decides
    saved = gen.RING_SIZES
    gen.RING_SIZES = [1 << 40] * NUM_CTX
    seg_num = [0] * NUM_CTX
    slot_of = [0] * NUM_CTX
    records, allocs, coded_beats, expect_beats = [], [], [], []

    # (context, segment kinds, how the buffer is sized)
    plan = []
    for round_index in range(4):
        for ctx in CONTEXTS:
            style = ['roomy', 'exact', 'stub_room', 'first_too_large', 'tight', 'small'][
                (round_index * len(CONTEXTS) + ctx) % 6]
            count = int(rng.integers(3, 6))
            hints = ['full'] * count
            hints[int(rng.integers(0, count))] = str(rng.choice(['head', 'stub', 'full']))
            if style == 'tight':
                # header-only and budget stubs after the buffer is full
                hints = ['full', 'full', 'head', 'stub', 'full']
            plan.append((ctx, hints, style))

    for ctx, hints, style in plan:
        segs = []
        for hint in hints:
            lines = int(rng.integers(1, 65)) if rng.random() < 0.6 else 64
            seg = make_segment(rng, ctx, seg_num[ctx], slot_of[ctx], lines, hint)
            seg_num[ctx] += 1
            slot_of[ctx] ^= 1
            segs.append(seg)
        sizes = [padded_length(s[5]) for s in segs]
        if style == 'roomy':
            size = sum(sizes) + BEAT * int(rng.integers(1, 8))
        elif style == 'exact':
            size = sum(sizes[:2])
        elif style == 'stub_room':
            # room for a stub, not for the third packet
            size = sum(sizes[:2]) + min(sizes[2] - BEAT, BEAT * int(rng.integers(1, 4)))
            size = max(size, sum(sizes[:2]) + BEAT)
        elif style == 'first_too_large':
            size = max(BEAT, sizes[0] - BEAT)
        elif style == 'tight':
            size = sum(sizes[:2])
        else:
            size = BEAT * int(rng.integers(1, 3))
        size = max(size, BEAT)
        base = (int(rng.integers(0, 1 << 24)) << 8) | (ctx << 36)

        offset = 0
        for k, (job, lay, image, groups, group_count, packet, kind, packet_bytes) in \
                enumerate(segs):
            flags = packet[2]
            budget_stub = int(kind == 'stub')
            space = size - offset
            padded = padded_length(packet)
            written = True
            if space < BEAT:
                kind, packet, written = 'large', b'', False
                flags |= gen.FLAG_STUB | gen.FLAG_TRUNCATED
            elif padded > space:
                kind = 'large'
                packet = struct.pack('<HBBI', gen.SYNC, flags | gen.FLAG_STUB | gen.FLAG_TRUNCATED,
                                     job['lines'], job['seg_num'])
                flags |= gen.FLAG_STUB | gen.FLAG_TRUNCATED
            data = bytes(packet) + bytes(-len(packet) % BEAT)
            job.update(kind=kind, packet_bytes=packet_bytes, groups=group_count,
                       stride=lay.stride, table_offset=lay.table_offset,
                       image_beat=len(coded_beats),
                       image_beats=len(image) // BEAT if group_count else 0,
                       expect_beat=len(expect_beats), expect_beats=len(data) // BEAT,
                       alloc_first=len(allocs), start=int(k == 0), size=size, base=base,
                       offset=offset, written=int(written), done_flags=flags)
            offset += len(data)
            assert offset <= size
            if group_count:
                for i in range(0, len(image), BEAT):
                    coded_beats.append(bytes(image[i:i + BEAT]))
            for i in range(0, len(data), BEAT):
                expect_beats.append(data[i:i + BEAT])
            for g, (top, cuts) in enumerate(groups):
                allocs.append((job['ctx'], job['slot'], g, top, cuts, int(g == group_count - 1),
                               budget_stub))
            records.append(job)
    gen.RING_SIZES = saved

    def beat_hex(b):
        return b[::-1].hex()

    with open(os.path.join(out, 'coded_archive.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in coded_beats) + '\n')
    with open(os.path.join(out, 'expect_archive.hex'), 'w') as f:
        f.write('\n'.join(beat_hex(b) for b in expect_beats) + '\n')
    kinds = {'full': 0, 'head': 1, 'stub': 2, 'large': 3}
    with open(os.path.join(out, 'jobs_archive.txt'), 'w') as f:
        f.write('%d %d %d\n' % (len(records), len(coded_beats), len(expect_beats)))
        for job in records:
            f.write(' '.join('%x' % job[key] for key in (
                'ctx', 'slot', 'seg_num', 'lines', 'flags', 'sat', 'stuck', 'w8', 'nb', 'ls',
                'lxy', 'prog', 'filter', 'lossless', 'layers_m1', 'roi_en', 'budget', 'bin_cap',
                'gc0', 'gc1', 'gr0', 'gr1', 'groups', 'alloc_first', 'image_beat',
                'image_beats', 'expect_beat', 'expect_beats', 'packet_bytes')) +
                ' %x %x %x' % (kinds[job['kind']], job['stride'], job['table_offset']) +
                ' %x %x %x %x %x %x\n' % (job['start'], job['size'], job['base'], job['offset'],
                                          job['written'], job['done_flags']))
    with open(os.path.join(out, 'alloc_archive.txt'), 'w') as f:
        f.write('%d\n' % len(allocs))
        for ctx, slot, g, top, cuts, last, stub in allocs:
            f.write('%x %x %x %x %x %x %x %x %x %x\n' % (ctx, slot, g, top, *cuts, last, stub))
    summary = {k: sum(1 for j in records if j['kind'] == k) for k in kinds}
    print('gen: archive run, %d jobs in %d buffers %s, %d not written' %
          (len(records), len(plan), summary, sum(1 for j in records if not j['written'])))
