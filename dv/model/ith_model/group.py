"""A whole group coded: codewords, length table, rates and distortions."""

import numpy as np

from . import mq
from .coder import chunk_bins, top_bitplane

EMPTY_TOP = 31
DIST_MAX = (1 << 64) - 1
FLUSH_BYTES = 3
AREA_MARGIN = 64
BITPLANES = 26


class GroupCode:
    """Result of coding one group.

    chunks[k] = (r, t, codeword); lengths[k] is the vector of L_c(k) over the
    codewords; rate[k] and distortion[k] are R_k and D_k; coded_bits[k] counts the
    renormalization shifts of all codewords up to cutoff k. A hollow group stopped
    before the end of chunk 0 and keeps chunk 0 with nothing in it.
    """

    def __init__(self):
        self.top = None
        self.codewords = []
        self.chunks = []
        self.chunk_length = []
        self.lengths = []
        self.rate = []
        self.distortion = []
        self.chunk_bins = []
        self.coded_bits = []
        self.bins = 0
        self.area_full = False
        self.dropped_bins = 0
        self.capped = False
        self.rate_capped = False
        self.hollow = False
        self.events = []

    @property
    def empty(self):
        return self.top is None

    @property
    def table_top(self):
        return EMPTY_TOP if self.top is None else self.top

    def length_table(self, classes=None):
        """32-bit words of the coded-store length table, one per chunk. With the
        class count, the whole table: K + 1 words, the top bitplane at word K = 26 R."""
        words = []
        for k, length in enumerate(self.chunk_length):
            last = k == len(self.chunk_length) - 1
            words.append((length & 0xFFFFF) | (int(last) << 31))
        if classes is not None:
            words += [0] * (BITPLANES * classes - len(words))
            words.append(self.table_top)
        return words


def coded_areas(tree, resolution=True):
    """Bytes of each codeword's area in the coded store."""
    if resolution:
        return [4 * n + AREA_MARGIN for n in tree.class_count]
    return [4 * tree.size + AREA_MARGIN]


def length_table_bytes(classes):
    """LT: the K + 1 words of the length table rounded up to 256 bytes."""
    return -(-4 * (BITPLANES * classes + 1) // 256) * 256


def coded_stride(bands, classes):
    """Bytes of one group in the coded store: codeword area, then length table."""
    return 256 * bands + 64 * classes + length_table_bytes(classes)


def bin_cap(cap_register, group_lines, bands):
    """Cap of a lossy group, (C * 8 * h * NB) >> 4: its rate cap in coded bits."""
    return (cap_register * 8 * group_lines * bands) >> 4


def bin_limit(cap):
    """Bins allowed to a lossy group with a cap of `cap`: twice the rate cap."""
    return 2 * cap


def code_group(tree, sign, magnitude, resolution=True, lossless=True, cap=None, layers=1,
               events=False):
    """Code one group. sign and magnitude are [64 NB] in group address order."""
    out = GroupCode()
    magnitude = np.asarray(magnitude, dtype=np.int64)
    sign = np.asarray(sign, dtype=np.int64)
    out.top = top_bitplane(magnitude)
    if out.top is None:
        return out

    classes = tree.classes
    count = classes if resolution else 1
    encoders = [mq.Encoder() for _ in range(count)]
    states = [mq.new_contexts() for _ in range(count)]
    areas = coded_areas(tree, resolution)
    dmax, gmax = tree.max_maps(magnitude)
    limit = None if lossless else bin_limit(cap)
    rate_limit = None if lossless else cap
    if events:
        out.events += [('start', cw, 0, 0, 0) for cw in range(count)]

    total = 0
    last = (out.top + 1) * classes - 1
    stop = limit is not None and limit <= 0
    decrements = []
    for t in range(out.top, -1, -1):
        for r in range(classes):
            k = (out.top - t) * classes + r
            cw = r if resolution else 0
            encoder, contexts = encoders[cw], states[cw]
            decrement = 0
            coded = 0
            whole = True
            capped = False
            if not stop:
                context, value, delta, _ = chunk_bins(tree, magnitude, sign, dmax, gmax, r, t)
                size = len(context)
                # the chunk that holds the bin reaching the cap is never kept
                if limit is not None and size and total + size >= limit:
                    size = limit - total
                    stop = True
                    whole = False
                    capped = True
                context, value = context[:size].tolist(), value[:size].tolist()
                delta = delta[:size]
                for i in range(size):
                    encoder.encode(contexts[context[i]], value[i])
                    if events:
                        out.events.append(('bin', cw, context[i], value[i], k))
                    # stop before the codeword and its flush can pass the area
                    if len(encoder.data) + FLUSH_BYTES > areas[cw]:
                        coded = i + 1
                        stop = True
                        out.area_full = True
                        whole = whole and coded == size
                        break
                else:
                    coded = size
                out.capped = out.capped or (capped and coded == size)
                decrement = int(delta[:coded].sum())
                total += coded
            if not whole:
                out.dropped_bins = coded
                break
            encoder.cut(k)
            if events:
                out.events.append(('cut', cw, 0, 0, k))
            out.chunks.append((r, t, cw))
            out.chunk_bins.append(coded)
            out.coded_bits.append(sum(coder.shifts for coder in encoders))
            decrements.append(decrement)
            # the chunk that reaches the rate cap is kept
            if (not stop and rate_limit is not None and k != last
                    and out.coded_bits[-1] >= rate_limit):
                stop = True
                out.rate_capped = True
            if stop:
                break
        if stop:
            break
    out.bins = total

    # A stop before the end of chunk 0 leaves chunk 0 as the one cutoff, with
    # nothing in it, as a cap of 0 does.
    out.hollow = not out.chunks
    if out.hollow:
        out.chunks.append((0, out.top, 0))
        out.chunk_bins.append(0)
        out.coded_bits.append(0)
        decrements.append(0)

    for cw, encoder in enumerate(encoders):
        encoder.flush()
        if events:
            out.events.append(('flush', cw, 0, 0, 0))
        out.codewords.append(bytes(encoder.data))

    # lengths, rates and distortions per cutoff
    position = [0] * count
    current = [0] * count
    distortion = 0
    widths = tree.class_width if resolution else [tree.quality_width * layers]
    for k, (r, t, cw) in enumerate(out.chunks):
        length = 0 if out.hollow else encoders[cw].cutoffs[position[cw]].length
        position[cw] += 1
        current[cw] = length
        out.chunk_length.append(length)
        out.lengths.append(list(current))
        out.rate.append(sum(8 * n + (widths[c] if n else 0) for c, n in enumerate(current)))
        distortion = min(distortion + decrements[k], DIST_MAX)
        out.distortion.append(distortion)
    return out
