"""Packet format: header, group table, portions, stub; writer and parser."""

import dataclasses
import struct

from .tree import clog2

SYNC = 0x4849
HEADER_BYTES = 32
STUB_BYTES = 8
EMPTY_TOP = 31

FLAG_PARTIAL = 1 << 0
FLAG_OVERRUN = 1 << 1
FLAG_DROPOUT = 1 << 2
FLAG_RESET = 1 << 3
FLAG_STUB = 1 << 4
FLAG_ERROR = 1 << 5
FLAG_SHORT_LINE = 1 << 6
FLAG_TRUNCATED = 1 << 7


@dataclasses.dataclass
class Config:
    width: int = 16
    bands: int = 8
    ls: int = 1
    lxy: int = 1
    filter: str = '53'            # '53' or '97'
    lossless: bool = True
    progression: str = 'resolution'   # or 'quality'
    layers: int = 1
    budget: int = 1 << 24
    bin_cap: int = 0x100          # 8.4 fixed point, 16.0 bins per coefficient
    roi: tuple = None             # (first column, last column, first row, last row)
    sat_level: int = 65535
    stuck_band: int = 0
    context: int = 0
    ring_size: int = None         # bytes; None leaves out the ring check

    @property
    def resolution(self):
        return self.progression == 'resolution'

    def layer_count(self):
        return 1 if self.resolution else self.layers


@dataclasses.dataclass
class Header:
    flags: int
    lines: int
    segment: int
    context: int
    width: int
    bands: int
    ls: int
    lxy: int
    filter: str
    lossless: bool
    progression: str
    layers: int
    roi: tuple
    packet_bytes: int
    table_bytes: int
    saturated: int
    stuck: int
    bin_cap: int

    def config(self):
        return Config(width=self.width, bands=self.bands, ls=self.ls, lxy=self.lxy,
                      filter=self.filter, lossless=self.lossless,
                      progression=self.progression, layers=self.layers,
                      bin_cap=self.bin_cap, roi=self.roi, context=self.context)


def pack_header(header):
    roi = header.roi
    roi_en = roi is not None
    gc0, gc1, gr0, gr1 = roi if roi_en else (0, 0, 0, 0)
    levels = (header.ls | (header.lxy << 3) | (int(header.filter == '97') << 5) |
              (int(header.lossless) << 6) | (int(header.progression == 'quality') << 7))
    mode = (header.layers - 1) | (int(roi_en) << 2)
    return struct.pack('<HBBIBBBBBBBBIIIHH', SYNC, header.flags, header.lines,
                       header.segment & 0xFFFFFFFF, header.context, header.width // 8 - 1,
                       header.bands - 1, levels, mode, gc0, gc1, gr0 | (gr1 << 4),
                       header.packet_bytes, header.table_bytes, header.saturated,
                       header.stuck, header.bin_cap)


def unpack_header(data):
    if len(data) < STUB_BYTES:
        raise ValueError('packet shorter than the stub')
    sync, flags, lines, segment = struct.unpack_from('<HBBI', data)
    if sync != SYNC:
        raise ValueError('bad sync 0x%04x' % sync)
    if flags & FLAG_STUB:
        return Header(flags, lines, segment, 0, 8, 1, 0, 0, '53', False, 'resolution', 1,
                      None, STUB_BYTES, 0, 0, 0, 0)
    (_, _, _, _, context, w8, nb, levels, mode, gc0, gc1, rows, packet_bytes, table_bytes,
     saturated, stuck, cap) = struct.unpack_from('<HBBIBBBBBBBBIIIHH', data)
    roi = (gc0, gc1, rows & 7, (rows >> 4) & 7) if mode & 4 else None
    return Header(flags, lines, segment, context, 8 * (w8 + 1), nb + 1, levels & 7,
                  (levels >> 3) & 3, '97' if levels & 32 else '53', bool(levels & 64),
                  'quality' if levels & 128 else 'resolution', (mode & 3) + 1, roi,
                  packet_bytes, table_bytes, saturated, stuck, cap)


def stub(flags, lines, segment):
    return struct.pack('<HBBI', SYNC, flags | FLAG_STUB, lines, segment & 0xFFFFFFFF)


class BitWriter:
    def __init__(self):
        self.value = 0
        self.count = 0

    def put(self, value, width):
        assert 0 <= value < (1 << width), (value, width)
        self.value = (self.value << width) | value
        self.count += width

    def bytes(self):
        pad = (-self.count) % 8
        total = (self.count + pad) // 8
        return (self.value << pad).to_bytes(total, 'big') if total else b''


class BitReader:
    def __init__(self, data):
        self.value = int.from_bytes(data, 'big')
        self.count = 8 * len(data)
        self.position = 0

    def get(self, width):
        if self.position + width > self.count:
            raise ValueError('group table overrun')
        self.position += width
        return (self.value >> (self.count - self.position)) & ((1 << width) - 1)


def in_roi(config, group):
    if config.roi is None:
        return False
    gc0, gc1, gr0, gr1 = config.roi
    row, column = divmod(group, config.width // 8)
    return gc0 <= column <= gc1 and gr0 <= row <= gr1


def tiers(config, count):
    first = [g for g in range(count) if in_roi(config, g)]
    second = [g for g in range(count) if not in_roi(config, g)]
    return [first, second] if first else [second]


def cut_width(classes, top):
    """Bits of a cut field: chunks kept, 0 to R (T + 1)."""
    return clog2(classes * (top + 1) + 1)


def fixed_table_bits(tree, config, tops):
    """Table bits that do not depend on the allocation: top, cut fields, presence."""
    total = 0
    for top in tops:
        total += 5
        if top != EMPTY_TOP:
            total += config.layer_count() * cut_width(tree.classes, top)
            total += tree.classes if config.resolution else 1
    return total


def write_table(tree, config, tops, kept, lengths):
    """Group table bytes. kept[g] holds the chunks kept, once in resolution order and
    per layer in quality order; lengths[g] is the per-class vector (resolution) or the
    cumulative layer lengths (quality)."""
    writer = BitWriter()
    for top, group_kept, group_lengths in zip(tops, kept, lengths):
        writer.put(top, 5)
        if top == EMPTY_TOP:
            continue
        for count in group_kept:
            writer.put(count, cut_width(tree.classes, top))
        if config.resolution:
            for r, length in enumerate(group_lengths):
                writer.put(int(length > 0), 1)
                if length:
                    writer.put(length, tree.class_width[r])
        else:
            present = group_lengths[-1] > 0
            writer.put(int(present), 1)
            if present:
                for length in group_lengths:
                    writer.put(length, tree.quality_width)
    return writer.bytes()


def read_table(tree, config, data, groups):
    reader = BitReader(data)
    tops, kept, lengths = [], [], []
    for _ in range(groups):
        top = reader.get(5)
        tops.append(top)
        if top == EMPTY_TOP:
            kept.append(None)
            lengths.append(None)
            continue
        kept.append([reader.get(cut_width(tree.classes, top))
                     for _ in range(config.layer_count())])
        if config.resolution:
            vector = []
            for r in range(tree.classes):
                vector.append(reader.get(tree.class_width[r]) if reader.get(1) else 0)
            lengths.append(vector)
        else:
            if reader.get(1):
                lengths.append([reader.get(tree.quality_width) for _ in range(config.layers)])
            else:
                lengths.append([0] * config.layers)
    return tops, kept, lengths


def portion_plan(tree, config, lengths):
    """Portions in packet order: (group, codeword, first byte, end byte)."""
    plan = []
    for tier in tiers(config, len(lengths)):
        if config.resolution:
            for r in range(tree.classes):
                for g in tier:
                    if lengths[g] is not None and lengths[g][r]:
                        plan.append((g, r, 0, lengths[g][r]))
        else:
            for layer in range(config.layers):
                for g in tier:
                    if lengths[g] is None:
                        continue
                    start = lengths[g][layer - 1] if layer else 0
                    if lengths[g][layer] > start:
                        plan.append((g, 0, start, lengths[g][layer]))
    return plan
