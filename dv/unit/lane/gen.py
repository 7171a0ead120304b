#!/usr/bin/env python3
"""Groups and expected results for the lane bench, and the decode check of its coded store."""

import argparse
import bisect
import os
import pickle
import sys

import numpy as np

MODEL = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model')
sys.path.insert(0, os.path.normpath(MODEL))

from ith_model import cube, mq, transform  # noqa: E402
from ith_model import group as model_group  # noqa: E402
from ith_model.coder import GroupDecoder  # noqa: E402
from ith_model.tree import group_tree, legal_levels  # noqa: E402

WIDTH = 16
CONTEXTS = 4
SLOTS = 2
OP_BIN = 1
OP_CUT = 2
# decode steps per group for the reconstruction check (two decodes per cutoff)
DECODE_BUDGET = 600_000


class Case:

    def __init__(self, name, bands, ls, lxy, filt='53', lossless=True, progression='resolution',
                 layers=1, cap=0x010, rows=8, source='segment', batch=1, rate=None, stop=None):
        self.name, self.bands, self.ls, self.lxy = name, bands, ls, lxy
        self.rate, self.stop = rate, stop
        self.filter, self.lossless = filt, lossless
        self.progression, self.layers = progression, layers
        self.cap_register, self.rows = cap, rows
        self.source, self.batch = source, batch

    @property
    def resolution(self):
        return self.progression == 'resolution'


def case_list(rng):
    # Lossless jobs carry a cap of one bin per coefficient, which the lane must
    # ignore. Random 26-bit magnitudes code at about 3.3 bytes per coefficient
    # against the 4 bytes of an area, so only the 'area' groups fill one.
    cases = [
        Case('nb1_lossless', 1, 0, 3, batch=0),
        Case('nb3_quality', 3, 1, 2, '97', False, 'quality', 2, 0x020, batch=0),
        Case('nb200_lossless', 200, 5, 3, batch=0),
        Case('nb242_quality', 242, 5, 2, '97', False, 'quality', 4, 0x030, batch=0),
        Case('all_zero', 8, 3, 3, source='zero', batch=0),
        Case('full_scale', 4, 2, 1, source='full_scale', batch=0),
    ]

    # every level pair
    caps = [0x010, 0x030, 0x060, 0x0a0]
    for ls in range(6):
        for lxy in range(4):
            low = 1 << ls
            bands = int(rng.integers(low, max(low, 40) + 1))
            lossless = (ls + lxy) % 2 == 0
            quality = rng.random() < 0.4
            cases.append(Case('levels_%d_%d' % (ls, lxy), bands, ls, lxy,
                              '53' if lossless else '97', lossless,
                              'quality' if quality else 'resolution',
                              int(rng.integers(1, 5)) if quality else 1,
                              int(rng.choice(caps)),
                              source='segment' if (ls + lxy) % 3 else 'synthetic'))

    cases += [
        Case('nb200_capped', 200, 5, 1, '97', False, 'resolution', 1, 0x010),
        Case('nb242_lossless', 242, 5, 3, progression='quality', layers=3),
        Case('nb3_rows3', 3, 0, 3, '97', False, 'resolution', 1, 0x020, rows=3),
        Case('nb5_rows1', 5, 2, 2, '97', False, 'quality', 2, 0x018, rows=1),
        Case('nb12_rows5', 12, 3, 2, '97', False, 'resolution', 1, 0x010, rows=5,
             source='synthetic'),
        Case('cap_zero', 16, 4, 3, '97', False, 'resolution', 1, 0x000),
        Case('rounds_to_zero', 6, 2, 3, '97', False, 'resolution', 1, 0x020, source='tiny'),
        Case('full_scale_97', 2, 1, 3, '97', False, 'quality', 1, 0x200, source='full_scale'),
        Case('nb1_lossy', 1, 0, 0, '97', False, 'quality', 1, 0x040),
        Case('nb3_lossless', 3, 1, 1, progression='quality', layers=4),
    ]

    # Lane time at the lossy rate: each group has the rate cap of 2.0 bits a
    # sample and is coded alone (batch 2), so its cycles are the lane's.
    for bands in (1, 8, 32):
        for index in range(3):
            cases.append(Case('rate2_nb%d_%d' % (bands, index), bands, min(3, legal_levels(bands)),
                              3, '97', False, batch=2, rate=2.0))

    # bin caps that stop inside chunk 0, on its last bin, and on the last bin of a
    # later chunk, which is dropped too
    for stop in ('chunk0_middle', 'chunk0_end', 'chunk_end'):
        source = 'cheap' if stop == 'chunk_end' else 'segment'
        cases += [
            Case('cap_%s_res' % stop, 8, 3, 2, '97', False, 'resolution', 1, stop=stop,
                 source=source),
            Case('cap_%s_quality' % stop, 8, 3, 2, '97', False, 'quality', 2, stop=stop,
                 source=source),
        ]

    # groups that fill the area of a level-3 detail codeword
    cases += [
        Case('area_full_res', 64, 0, 3, source='area'),
        Case('area_full_capped', 64, 0, 3, '53', False, 'resolution', 1, 0xfff, source='area'),
    ]

    # the same kind of group queued back to back on one lane, with rda taking
    # a cutoff every clock (batch 3) and one clock in eight (batch 4)
    for batch, name in ((3, 'stream'), (4, 'shared')):
        for bands, count in ((1, 5), (8, 4), (32, 3)):
            for index in range(count):
                cases.append(Case('%s_nb%d_%d' % (name, bands, index), bands,
                                  min(3, legal_levels(bands)), 3, '97', False, batch=batch,
                                  rate=2.0))
    return cases


def rate_cap(case):
    """The group's cap at a rate cap of the case's bits per sample."""
    return model_group.bin_cap(int(16 * case.rate), case.rows, case.bands)


def stop_cap(case, tree, negative, magnitude):
    """A cap whose bins end in the middle of chunk 0, on its last bin, or on the
    last bin of a chunk of the last bitplane, or None when the group has no such
    chunk. The bins allowed are twice the cap, so the chunk must end on an even
    bin."""
    full = model_group.code_group(tree, negative, magnitude, case.resolution, True)
    ends = [int(end) for end in np.cumsum(full.chunk_bins)]
    if full.empty or ends[0] < 4:
        return None
    if case.stop == 'chunk0_middle':
        return ends[0] // 4
    if case.stop == 'chunk0_end':
        return ends[0] // 2 if ends[0] % 2 == 0 else None
    last_plane = range(len(ends) - tree.classes, len(ends) - 1)
    for k in last_plane:
        if full.chunk_bins[k] and ends[k] % 2 == 0 and ends[k] > ends[0]:
            return ends[k] // 2
    return None


def segment_group(case, seed, rng):
    """Transport words of one group of a generated segment [64 NB]."""
    if case.rows == 8:
        lines = 64
    else:
        lines = 8 * int(rng.integers(0, 8)) + case.rows
    samples = cube.generate(seed, lines, WIDTH, case.bands)
    words = transform.forward(samples, case.ls, case.lxy, case.filter)
    groups = transform.groups(words, case.lxy).reshape(-1, 64 * case.bands)
    per_row = WIDTH // 8
    first = per_row * ((lines - 1) // 8) if case.rows < 8 else 0
    count = per_row if case.rows < 8 else len(groups)
    return groups[first + int(rng.integers(0, count))].astype(np.int64)


def synthetic_group(case, rng):
    """Words falling off with spectral band and spatial class, as a wavelet group does."""
    tree = group_tree(case.bands, case.ls, case.lxy)
    scale = 14.0 - 1.1 * tree.s - 1.6 * tree.q
    magnitude = rng.exponential(np.exp2(np.maximum(scale, 0.0)))
    magnitude[rng.random(tree.size) < 0.2] = 0
    words = magnitude.astype(np.int64) * np.where(rng.random(tree.size) < 0.5, -1, 1)
    if case.filter == '97':
        words = words * 32 + rng.integers(-16, 16, tree.size)
    return words


def area_group(case, rng):
    """Words whose level-3 detail codeword outgrows its area.

    Every level-3 node carries 26 bitplanes of noise, and one child and one
    grandchild at random bitplanes, so its descendant and grand-descendant bins
    run for many bitplanes: about 5 bytes a node against the area's 4.
    """
    tree = group_tree(case.bands, case.ls, case.lxy)
    magnitude = np.zeros(tree.size, dtype=np.int64)
    children = [[] for _ in range(tree.size)]
    for node in range(tree.size):
        if tree.parent[node] >= 0:
            children[tree.parent[node]].append(node)

    def noise(top):
        return (1 << top) | int(rng.integers(0, 1 << top)) if top > 0 else 1

    for root in np.nonzero(tree.is_root)[0]:
        magnitude[root] = noise(25)
        for index, node in enumerate(children[root]):
            magnitude[node] = noise(25)
            # one child per root at the top keeps its siblings set-active
            below = 25 if index == 0 else int(rng.integers(0, 25))
            grand = int(rng.integers(0, below + 1))
            if not children[node]:
                continue
            child = children[node][int(rng.integers(0, len(children[node])))]
            magnitude[child] = noise(below)
            if children[child]:
                magnitude[children[child][int(rng.integers(0, len(children[child])))]] = noise(grand)
    sign = np.where(rng.random(tree.size) < 0.5, -1, 1)
    return magnitude * sign


def cheap_group(case):
    """Magnitudes of 1 under one large root, all positive. The last bitplane
    costs far less than half a bit a bin, so the bin cap stops the group before
    its rate cap."""
    magnitude = np.ones(64 * case.bands, dtype=np.int64)
    magnitude[0] = 1 << 12
    return magnitude * 32 if case.filter == '97' else magnitude


def group_words(case, seed, rng):
    size = 64 * case.bands
    if case.source == 'area':
        return area_group(case, rng)
    if case.source == 'cheap':
        return cheap_group(case)
    if case.source == 'segment':
        return segment_group(case, seed, rng)
    if case.source == 'zero':
        return np.zeros(size, dtype=np.int64)
    if case.source == 'tiny':
        return rng.integers(-15, 16, size).astype(np.int64)
    words = synthetic_group(case, rng)
    if case.source == 'full_scale':
        # the datapath's top for 5/3, the largest legal word for 9/7
        peak = (1 << 26) - 1 if case.filter == '53' else ((1 << 22) - 1) << 5
        words[int(rng.integers(0, size))] = -peak
    return words


def place(cases, rng):
    """Context, slot and group index of every job, with no two jobs sharing store bytes."""
    used = {}
    placed = []
    for case in cases:
        tree = group_tree(case.bands, case.ls, case.lxy)
        stride = model_group.coded_stride(case.bands, tree.classes)
        coef = 256 * case.bands
        for _ in range(1000):
            space = (int(rng.integers(0, CONTEXTS)), int(rng.integers(0, SLOTS)))
            index = int(rng.integers(0, 64))
            spans = [(index * coef, (index + 1) * coef), (index * stride, (index + 1) * stride)]
            taken = used.setdefault(space, [[], []])
            if all(hi <= a or b <= lo for kind in range(2) for a, b in taken[kind]
                   for lo, hi in [spans[kind]]):
                taken[0].append(spans[0])
                taken[1].append(spans[1])
                placed.append((space[0], space[1], index))
                break
        else:
            raise RuntimeError('no room for job %s' % case.name)
    return placed


def op_word(kind, cw, context, value, chunk):
    return (kind << 21) | (cw << 16) | (context << 11) | (value << 10) | chunk


def generate(out, seed):
    rng = np.random.default_rng(seed)
    cases = case_list(rng)
    placement = place(cases, rng)
    jobs, coef_lines, cut_lines, byte_lines, op_lines = [], [], [], [], []
    saved = []
    for index, (case, (ctx, slot, gindex)) in enumerate(zip(cases, placement)):
        tree = group_tree(case.bands, case.ls, case.lxy)
        words = group_words(case, seed * 1000 + index, rng)
        negative, magnitude = transform.sign_magnitude(words, case.filter)
        cap = model_group.bin_cap(case.cap_register, case.rows, case.bands)
        if case.rate is not None:
            cap = rate_cap(case)
        if case.stop is not None:
            # draw groups until one has the chunk that the stop needs
            cap = stop_cap(case, tree, negative, magnitude)
            while cap is None:
                words = group_words(case, seed * 1000 + index, rng)
                negative, magnitude = transform.sign_magnitude(words, case.filter)
                cap = stop_cap(case, tree, negative, magnitude)
        layers = case.layers if not case.resolution else 1
        code = model_group.code_group(tree, negative, magnitude, case.resolution, case.lossless,
                                      cap, layers, events=True)
        count = tree.classes if case.resolution else 1
        areas = model_group.coded_areas(tree, case.resolution)
        bases = [int(v) for v in np.cumsum([0] + areas[:-1])]
        final = code.lengths[-1] if not code.empty else [0] * count
        stride = model_group.coded_stride(case.bands, tree.classes)
        table = stride - model_group.length_table_bytes(tree.classes)
        top_word = len(code.length_table(tree.classes)) - 1
        epoch = int(rng.integers(0, 16))
        ops = [op_word(OP_BIN if e[0] == 'bin' else OP_CUT, e[1], e[2], e[3], e[4])
               for e in code.events if e[0] in ('bin', 'cut')]

        jobs.append(' '.join(str(v) for v in [
            case.name, case.batch, ctx, epoch, slot, gindex, case.rows, cap,
            int(case.lossless), int(case.filter == '97'), case.bands, case.ls, case.lxy,
            int(not case.resolution), layers - 1, code.table_top, tree.classes, stride, table,
            top_word, max(len(code.chunks), 1), code.bins, int(code.area_full), len(ops), count]))
        jobs.append(' '.join(str(v) for v in bases))
        jobs.append(' '.join(str(v) for v in final))
        jobs.append(' '.join(str(len(c)) for c in code.codewords) if not code.empty else
                    ' '.join('0' for _ in range(count)))

        image = np.asarray(words, dtype=np.int64).astype(np.uint32)
        for beat in range(8 * case.bands):
            chunk = image[8 * beat:8 * beat + 8]
            coef_lines.append(''.join('%08x' % int(w) for w in chunk[::-1]))

        if code.empty:
            cut_lines.append('0 0 0 1 0 0')
        for k, (r, t, cw) in enumerate(code.chunks):
            last = int(k == len(code.chunks) - 1)
            cut_lines.append('%d %d %x %d %d %d' % (k, code.rate[k], code.distortion[k], last,
                                                    code.chunk_length[k], cw))
        for data in code.codewords:
            byte_lines.append(' '.join('%02x' % b for b in data))
        op_lines.append('\n'.join('%x' % w for w in ops))

        saved.append(dict(name=case.name, bands=case.bands, ls=case.ls, lxy=case.lxy,
                          resolution=case.resolution, lossless=case.lossless, cap=cap,
                          filter=case.filter, negative=negative, magnitude=magnitude,
                          code=code, bases=bases, table=table, stride=stride))

    with open(os.path.join(out, 'jobs.txt'), 'w') as f:
        f.write('%d\n%s\n' % (len(cases), '\n'.join(jobs)))
    for name, lines in (('coef.hex', coef_lines), ('cuts.txt', cut_lines),
                        ('bytes.txt', byte_lines), ('ops.txt', op_lines)):
        with open(os.path.join(out, name), 'w') as f:
            f.write('\n'.join(line for line in lines if line) + '\n')
    with open(os.path.join(out, 'checker.txt'), 'w') as f:
        f.write(os.path.abspath(__file__) + '\n')
    with open(os.path.join(out, 'expected.pkl'), 'wb') as f:
        pickle.dump(saved, f)
    total = sum(s['code'].bins for s in saved)
    print('gen: %d groups, %d bins' % (len(cases), total))


# decode check of the coded store the bench wrote out

def read_store(path):
    """Per job: its group bytes as a list (None where nothing was written)."""
    images = {}
    with open(path) as f:
        tokens = f.read().split()
    position = 0
    while position < len(tokens):
        assert tokens[position] == 'job'
        job, size = int(tokens[position + 1]), int(tokens[position + 2])
        position += 3
        raw = tokens[position:position + size]
        position += size
        images[job] = [None if t == '--' else int(t, 16) for t in raw]
    return images


def prefix_bits(data, lengths):
    """Bit strings of the first n bytes, read as specified, for every n in lengths.

    A byte after 0xFF with its top bit set carries into the bits before it, so a
    prefix is not always the start of the whole codeword's bit string.
    """
    wanted = sorted(set(lengths))
    out = {}
    bits = bytearray()
    previous = None
    index = 0
    for n in range(len(data) + 1):
        while index < len(wanted) and wanted[index] == n:
            out[n] = bits.decode()
            index += 1
        if n == len(data):
            break
        byte = data[n]
        width = 7 if previous == 0xFF else 8
        if width == 7 and byte & 0x80:
            position = len(bits) - 1
            while position >= 0 and bits[position] == ord('1'):
                bits[position] = ord('0')
                position -= 1
            if position >= 0:
                bits[position] = ord('1')
        bits += format(byte & ((1 << width) - 1), '0%db' % width).encode()
        previous = byte
    return out


def new_decoder(bits, position=None, a=0x8000, x=0):
    decoder = mq.Decoder.__new__(mq.Decoder)
    decoder.bits, decoder.position, decoder.a, decoder.x = bits, 0, a, x
    if position is None:
        for _ in range(15):
            decoder.x = (decoder.x << 1) | decoder._next()
    else:
        decoder.position = position
    return decoder


def truncation_check(data, bins, cuts):
    """Decode the bins of one codeword before each cutoff from its terminated prefix.

    bins is the codeword's (context, value) list, cuts a list of (chunk, length, count)
    with count the bins before the cutoff. Decoding a prefix agrees with decoding the
    whole codeword until the decoder reads the first bit where the two differ, so
    every prefix resumes from the latest snapshot taken before that bit.
    """
    errors = []
    lengths = [length for _, length, _ in cuts if length <= len(data)]
    strings = prefix_bits(data, lengths + [len(data)])
    full = new_decoder(strings[len(data)])
    states = mq.new_contexts()
    snapshots = []
    for index, (context, _) in enumerate(bins):
        if index % 32 == 0:
            snapshots.append((full.position, index, full.a, full.x,
                              [list(s) for s in states]))
        full.decode(states[context])
    positions = [s[0] for s in snapshots]
    for chunk, length, count in cuts:
        if length > len(data):
            errors.append('chunk %d: length %d past the %d bytes' % (chunk, length, len(data)))
            continue
        bits = strings[length]
        same = len(bits)
        if full.bits[:same] != bits:
            same = next(i for i, (u, v) in enumerate(zip(full.bits, bits)) if u != v)
        pick = bisect.bisect_right(positions, same) - 1
        if pick < 0:
            decoder, start, contexts = new_decoder(bits), 0, mq.new_contexts()
        else:
            position, start, a, x, saved = snapshots[pick]
            decoder = new_decoder(bits, position, a, x)
            contexts = [list(s) for s in saved]
        for index in range(start, count):
            context, value = bins[index]
            seen = decoder.decode(contexts[context])
            if seen != value:
                errors.append('chunk %d, prefix of %d bytes: bin %d of the codeword decodes '
                              'as %d, coded %d' % (chunk, length, index, seen, value))
                break
    return errors


def check_image(saved, images, label, references):
    """Decode check of one image; returns (cutoffs, reconstructions, failing groups)."""
    failures = 0
    cutoffs = 0
    rebuilt = 0
    for job, expected in enumerate(saved):
        name = 'job %d (%s)' % (job, expected['name'])
        code = expected['code']
        if job not in images:
            print('O1 %s, %s: skipped, the group never completed' % (label, name))
            continue
        if code.empty:
            continue
        image = images[job]
        tree = group_tree(expected['bands'], expected['ls'], expected['lxy'])
        count = tree.classes if expected['resolution'] else 1
        problems = []

        # lengths from the table; the mqc gives none for a hollow group, whose
        # only word the report stage writes
        lengths = []
        for k in range(len(code.chunks)):
            if code.hollow and label == 'coder stream':
                lengths.append(0)
                continue
            raw = image[expected['table'] + 4 * k:expected['table'] + 4 * k + 4]
            if None in raw:
                problems.append('length table word %d missing' % k)
                lengths.append(None)
            else:
                lengths.append(int.from_bytes(bytes(raw), 'little') & 0xFFFFF)
        if problems:
            failures += 1
            print('O1 %s, %s: FAIL, %s' % (label, name, problems[0]))
            continue

        # codewords up to their longest length
        stored = []
        for cw in range(count):
            longest = max([lengths[k] for k, c in enumerate(code.chunks) if c[2] == cw] + [0])
            raw = image[expected['bases'][cw]:expected['bases'][cw] + longest]
            missing = [i for i, v in enumerate(raw) if v is None]
            if missing:
                problems.append('codeword %d byte %d missing (length %d)' %
                                (cw, missing[0], longest))
            stored.append(bytes(v or 0 for v in raw))

        # every cutoff, at the level of the arithmetic coder
        bins = [[] for _ in range(count)]
        cuts = [[] for _ in range(count)]
        for event in code.events:
            if event[0] == 'bin':
                bins[event[1]].append((event[2], event[3]))
            elif event[0] == 'cut':
                cuts[event[1]].append((event[4], lengths[event[4]], len(bins[event[1]])))
        for cw in range(count):
            problems += ['codeword %d %s' % (cw, e)
                         for e in truncation_check(stored[cw], bins[cw], cuts[cw])]
            cutoffs += len(cuts[cw])

        # reconstruction from the prefixes at a spread of cutoffs
        total = len(code.chunks)
        picks = max(1, min(total, DECODE_BUDGET // max(1, 2 * code.bins)))
        chosen = sorted({total - 1} | {int(round(i * (total - 1) / picks)) for i in range(picks)})
        for k in chosen:
            current = [0] * count
            for j in range(k + 1):
                current[code.chunks[j][2]] = lengths[j]
            prefixes = [stored[cw][:current[cw]] for cw in range(count)]
            # a hollow group's chunk 0 holds nothing, so it decodes as no chunk
            last = -1 if code.hollow else k
            seen = GroupDecoder(tree, code.top, prefixes, expected['resolution'], last).values()
            if (job, k) not in references:
                references[job, k] = GroupDecoder(tree, code.top, code.codewords,
                                                  expected['resolution'], last).values()
            model = references[job, k]
            rebuilt += 1
            if not np.array_equal(seen, model):
                where = int(np.nonzero(seen != model)[0][0])
                problems.append('cutoff %d: coefficient %d decodes as %d, model %d' %
                                (k, where, seen[where], model[where]))
                break
            if k == total - 1 and expected['lossless'] and not code.area_full:
                truth = np.where(expected['negative'], -expected['magnitude'],
                                 expected['magnitude'])
                if not np.array_equal(seen, truth):
                    problems.append('last cutoff of a lossless group is not exact')
        if problems:
            failures += 1
            print('O1 %s, %s: FAIL, %s%s' % (label, name, problems[0],
                                             ' (and %d more)' % (len(problems) - 1)
                                             if len(problems) > 1 else ''))
    print('O1 %s: %d cutoffs decoded from their prefixes, %d reconstructions, '
          '%d groups failing' % (label, cutoffs, rebuilt, failures))
    return failures


def check(out):
    with open(os.path.join(out, 'expected.pkl'), 'rb') as f:
        saved = pickle.load(f)
    references = {}
    failures = 0
    for label, name in (('coded store', 'store.txt'), ('coder stream', 'coder.txt')):
        failures += check_image(saved, read_store(os.path.join(out, name)), label, references)
    sys.stdout.flush()
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--check', action='store_true')
    args = parser.parse_args()
    if args.check:
        sys.exit(check(args.out))
    generate(args.out, args.seed)


if __name__ == '__main__':
    main()
