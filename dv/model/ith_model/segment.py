"""One segment: transform, group coding, allocation and its packet; and decoding."""

import dataclasses

import numpy as np

from . import packet as pk
from . import rda, transform
from .coder import GroupDecoder
from .group import EMPTY_TOP, bin_cap, code_group
from .tree import group_tree


@dataclasses.dataclass
class Encoded:
    packet: bytes
    header: pk.Header
    codes: list = None
    hulls: list = None
    cuts: list = None             # per group, the cut chunk of each layer (-1 for none)
    available: int = 0
    fixed_table_bits: int = 0
    words: np.ndarray = None


def saturation_count(segment, level, fill=None):
    saturated = segment >= level
    if fill is not None:
        saturated &= ~fill
    return int(np.count_nonzero(saturated))


def stuck_count(segment, band, fill=None):
    """Columns whose sample in band keeps one value over the segment. A filled
    sample in the band makes its column not stuck."""
    if segment.shape[0] < 2 or band >= segment.shape[2]:
        return 0
    column = segment[:, :, band]
    stuck = (column == column[0]).all(axis=0)
    if fill is not None:
        stuck &= ~fill[:, :, band].any(axis=0)
    return int(np.count_nonzero(stuck))


def group_lines(lines, groups_per_row, group):
    row = group // groups_per_row
    return min(8, lines - 8 * row)


def coefficient_words(segment, config, mode='fixed'):
    """Mallat image of transport words. Mode 'float' runs the float64 transform
    with the real constants and rounds it to the nearest transport word."""
    if mode == 'fixed':
        return transform.forward(segment, config.ls, config.lxy, config.filter)
    coefficients = transform.forward(segment, config.ls, config.lxy, config.filter, 'float')
    if config.filter == '53':
        return np.floor(coefficients + 0.5).astype(np.int64)
    return transform.float_to_words(coefficients)


def encode_segment(segment, config, number=0, flags=0, mode='fixed', events=False, fill=None):
    """Packet of one segment [H, W, NB] (H = 0 to 64). fill marks the samples that
    short lines left to the 0x8000 fill, which the two counts leave out."""
    lines = segment.shape[0]
    if lines < 64:
        flags |= pk.FLAG_PARTIAL
    header = pk.Header(flags, lines, number, config.context, config.width, config.bands,
                       config.ls, config.lxy, config.filter, config.lossless,
                       config.progression, config.layers, config.roi, pk.HEADER_BYTES, 0,
                       saturation_count(segment, config.sat_level, fill),
                       stuck_count(segment, config.stuck_band, fill), config.bin_cap)
    if lines == 0:
        return Encoded(pk.pack_header(header), header)

    tree = group_tree(config.bands, config.ls, config.lxy)
    words = coefficient_words(segment, config, mode)
    group_words = transform.groups(words, config.lxy).reshape(-1, tree.size)
    per_row = config.width // 8
    layers = config.layer_count()

    codes = []
    for g, values in enumerate(group_words):
        negative, magnitude = transform.sign_magnitude(values, config.filter)
        cap = bin_cap(config.bin_cap, group_lines(lines, per_row, g), config.bands)
        codes.append(code_group(tree, negative, magnitude, config.resolution, config.lossless,
                                cap, layers, events))

    tops = [code.table_top for code in codes]
    fixed = pk.fixed_table_bits(tree, config, tops)
    available = rda.available_rate(config.budget, pk.HEADER_BYTES, fixed)
    if any(code.area_full for code in codes):
        header.flags |= pk.FLAG_TRUNCATED
    if available < 0:
        header.flags |= pk.FLAG_STUB
        return Encoded(pk.stub(header.flags, lines, number), header, codes, None, None,
                       available, fixed, words)

    hulls = [rda.hull(code.rate, code.distortion) for code in codes]
    layer_cuts = rda.allocate_layers(hulls, available, layers)
    cuts = [[layer_cuts[layer][g] for layer in range(layers)] for g in range(len(codes))]

    kept, lengths = [], []
    for code, cut in zip(codes, cuts):
        if code.empty:
            kept.append(None)
            lengths.append(None)
            continue
        kept.append([k + 1 for k in cut])
        if config.resolution:
            k = cut[-1]
            lengths.append(code.lengths[k] if k >= 0 else [0] * tree.classes)
        else:
            lengths.append([code.lengths[k][0] if k >= 0 else 0 for k in cut])
    table = pk.write_table(tree, config, tops, kept, lengths)
    body = b''.join(codes[g].codewords[cw][start:end]
                    for g, cw, start, end in pk.portion_plan(tree, config, lengths))
    header.table_bytes = len(table)
    header.packet_bytes = pk.HEADER_BYTES + len(table) + len(body)
    if config.ring_size is not None and -(-header.packet_bytes // 32) * 32 > config.ring_size - 32:
        header.flags |= pk.FLAG_STUB | pk.FLAG_TRUNCATED
        return Encoded(pk.stub(header.flags, lines, number), header, codes, hulls, cuts,
                       available, fixed, words)
    return Encoded(pk.pack_header(header) + table + body, header, codes, hulls, cuts,
                   available, fixed, words)


def parse(data):
    """Header, group table and the received part of every codeword."""
    header = pk.unpack_header(data)
    if header.flags & pk.FLAG_STUB or header.lines == 0:
        return header, None, None, None, None, None
    config = header.config()
    tree = group_tree(config.bands, config.ls, config.lxy)
    groups = (transform.coded_rows(header.lines) // 8) * (config.width // 8)
    start = pk.HEADER_BYTES
    tops, kept, lengths = pk.read_table(tree, config,
                                        data[start:start + header.table_bytes], groups)
    count = tree.classes if config.resolution else 1
    received = [[bytearray() for _ in range(count)] for _ in range(groups)]
    position = start + header.table_bytes
    for g, cw, first, end in pk.portion_plan(tree, config, lengths):
        piece = data[position:position + end - first]
        position += end - first
        if len(received[g][cw]) == first:
            received[g][cw] += piece
    return header, tree, tops, kept, lengths, received


def received_extent(config, tree, lengths, received):
    """Finest class (resolution) or last layer (quality) whose portions arrived whole."""
    if config.resolution:
        for r in range(tree.classes):
            if len(received[r]) < lengths[r]:
                return r - 1
        return tree.classes - 1
    for layer in range(config.layers):
        if len(received[0]) < lengths[layer]:
            return layer - 1
    return config.layers - 1


def decode_packet(data, layer=None, max_class=None, mode='fixed'):
    """Decoded segment [H, W, NB] uint16 of a packet or a prefix of it.

    A group decodes only the portions that arrived whole: the classes before its
    first missing one in resolution order, the layers before its first missing one
    in quality order. layer and max_class lower these limits further. mode 'float'
    inverts a 9/7 segment with the real lifting constants.
    """
    header, tree, tops, kept, lengths, received = parse(data)
    if tree is None:
        return header, None, None
    config = header.config()
    values = np.zeros((len(tops), tree.size), dtype=np.int64)
    for g, top in enumerate(tops):
        if top == EMPTY_TOP:
            continue
        extent = received_extent(config, tree, lengths[g], received[g])
        group_layer = config.layer_count() - 1 if layer is None else layer
        group_class = None
        if config.resolution:
            limit = extent if max_class is None else min(extent, max_class)
            group_class = None if limit == tree.classes - 1 else limit
        else:
            group_layer = min(group_layer, extent)
        last = kept[g][group_layer] - 1 if group_layer >= 0 else -1
        if group_class is not None and group_class < 0:
            last = -1
        decoder = GroupDecoder(tree, top, [bytes(b) for b in received[g]], config.resolution,
                               last, group_class)
        values[g] = decoder.values()
    coded = transform.coded_rows(header.lines)
    mallat = transform.ungroup(values.reshape(-1, config.bands, 8, 8), config.lxy, coded,
                               config.width)
    return header, mallat, reconstruct(mallat, config, header.lines, mode)


def reconstruct(mallat, config, lines, mode='fixed'):
    if config.filter == '53':
        samples = transform.inverse(mallat, config.ls, config.lxy, '53')
    else:
        scaling = 'float' if mode == 'float' else 'fixed'
        samples = transform.inverse(mallat.astype(np.float64), config.ls, config.lxy, '97',
                                    scaling)
    return transform.to_samples(samples, config.filter)[:lines]


def split_segments(cube):
    """Segments of 64 lines of a cube [lines, W, NB]; the last may be partial."""
    return [cube[start:start + 64] for start in range(0, cube.shape[0], 64)]
