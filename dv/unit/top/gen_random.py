"""Seeded random runs of the top bench: every setting drawn from the seed, every
packet, error log entry and counter taken from the model."""

import dataclasses
import os

import numpy as np

from ith_model import cli, cube, packet as pk, segment
from ith_model.layout import work_needed
from ith_model.tree import legal_levels

FILL = 0x8000
TAIL_WORD = cli.TAIL_WORD

# error log codes
OVERRUN = 1
DROPOUT = 2
BUDGET_STUB = 6
PACKET_TOO_LARGE = 7
CODED_AREA_FULL = 8
RESET_DRAIN = 9

OVERRUN_DROPPED_WHOLE = cli.OVERRUN_DROPPED_WHOLE

# bench actions; an early start of segment needs nothing from the bench
EVENT_NONE = 0
EVENT_PAUSE = 1
EVENT_RESET = 2
ACTION_COMMIT = 3
ACTION_SHADOW = 4
ACTION_BURST = 5
REG_COMMIT = 0x4C

# A line left incomplete by an early close (early start of segment, line
# timeout, overrun or drain) is filled with 0x8000 but lies past the segment's
# H lines, and SHORT_LINES does not count it.
INCOMPLETE_LINE_IS_SHORT = False

WIDTHS = (8, 16, 24, 32, 40)
BANDS = (1, 3, 5, 6, 7, 9, 11, 12, 13, 15, 17)
MODES = (('53', True), ('97', False), ('53', False), ('97', True))
MODE_ODDS = (0.35, 0.45, 0.10, 0.10)
WORK_BASE = 0x01_0000_0000
WORK_STRIDE = 0x00_4000_0000
RING_BASE = 0x40_0000_0000
RING_STRIDE = 0x00_0100_0000


def draw_port(rng, ctx):
    """Geometry, mode and stream shape of one port."""
    width = int(rng.choice(WIDTHS))
    bands = int(rng.choice(BANDS))
    # keep a segment near 40,000 samples at most
    while 64 * width * bands > 40_000:
        width -= 8
    ls = int(rng.integers(0, legal_levels(bands) + 1))
    lxy = int(rng.integers(0, 4))
    filter_name, lossless = MODES[rng.choice(len(MODES), p=MODE_ODDS)]
    samples = 64 * width * bands
    kind = rng.choice(('rate', 'stub', 'large'), p=(0.76, 0.12, 0.12))
    if kind == 'stub':
        budget = int(rng.integers(8, 48))
    elif kind == 'large' or lossless:
        budget = int(rng.choice((4 * samples, 1 << 22)))
    else:
        budget = max(8, int(rng.uniform(0.25, 4.0) * samples / 8))
    if lossless:
        cap = 0x100
    else:
        cap = int(rng.choice((0x100, 0x080, int(rng.integers(0x010, 0x100)), 0)
                             if rng.random() < 0.05 else
                             (0x100, 0x080, int(rng.integers(0x010, 0x100)))))
    progression = str(rng.choice(('resolution', 'quality')))
    layers = int(rng.integers(1, 5))
    roi = None
    if rng.random() < 0.35:
        columns = sorted(int(v) for v in rng.integers(0, width // 8, 2))
        rows = sorted(int(v) for v in rng.integers(0, 8, 2))
        roi = (columns[0], columns[1], rows[0], rows[1])
    sat_level = 65535 if rng.random() < 0.4 else int(rng.integers(20000, 65536))
    stuck_band = int(rng.integers(0, bands))
    order = str(rng.choice(('bip', 'bil')))
    segments = int(rng.integers(1, 5))
    tail_lines = int(rng.integers(1, 64)) if rng.random() < 0.5 else 0
    tail_beats = 0
    per_line = width * bands // 2
    if rng.random() < 0.25:
        tail_beats = int(rng.integers(1, per_line)) if per_line > 1 else 0
    config = pk.Config(width=width, bands=bands, ls=ls, lxy=lxy, filter=filter_name,
                       lossless=lossless, budget=budget, progression=progression,
                       layers=layers, roi=roi, bin_cap=cap, sat_level=sat_level,
                       stuck_band=stuck_band, context=ctx)
    return dict(config=config, order=order, segments=segments, tail_lines=tail_lines,
                tail_beats=tail_beats, budget_kind=str(kind))


def draw_set(rng, config):
    """A new committed set for a later segment: mode, budget, bin cap, layers, ROI,
    saturation level and monitored band; the geometry stays as latched."""
    width, bands = config.width, config.bands
    samples = 64 * width * bands
    filter_name, lossless = MODES[rng.choice(len(MODES), p=MODE_ODDS)]
    kind = str(rng.choice(('rate', 'stub', 'large', 'edge'), p=(0.6, 0.1, 0.1, 0.2)))
    if kind == 'stub':
        budget = int(rng.integers(8, 48))
    elif kind == 'large':
        budget = int(rng.choice((4 * samples, 1 << 22)))
    elif kind == 'edge':
        # set from the fixed table bits once the segment is known
        budget = -int(rng.integers(-1, 2)) - 16
    else:
        budget = max(8, int(rng.uniform(0.1, 6.0) * samples / 8))
    cap = int(rng.choice((0x100, 0x080, 0x000, 0x001, int(rng.integers(0x002, 0x200)))))
    roi = None
    if rng.random() < 0.4:
        columns = sorted(int(v) for v in rng.integers(0, width // 8, 2))
        rows = sorted(int(v) for v in rng.integers(0, 8, 2))
        roi = (columns[0], columns[1], rows[0], rows[1])
    return dataclasses.replace(
        config, filter=filter_name, lossless=lossless, budget=budget, bin_cap=cap,
        layers=int(rng.integers(1, 5)), roi=roi,
        sat_level=int(rng.choice((65535, rng.integers(1, 65536), 0x8000))),
        stuck_band=int(rng.integers(0, bands + 2)))


def draw_sets(seed, ctx, port):
    """The committed set of every segment; a new one is committed before some
    segments, its shadow fields written during the segment before."""
    rng = np.random.default_rng(0xC0_0000 + 4 * seed + ctx)
    parts = port['segments'] + int(bool(port['tail_lines'] or port['tail_beats']))
    sets = [port['config']]
    changes = []
    often = rng.random() < 0.4
    for number in range(1, parts):
        if often and rng.random() < 0.6:
            sets.append(draw_set(rng, port['config']))
            changes.append(number)
        else:
            sets.append(sets[-1])
    return sets, changes


def draw_event(rng, port):
    """At most one event a port, inside a full segment: a pause past the line
    timeout, an early start of segment, or a context RESET."""
    config = port['config']
    per_line = config.width * config.bands // 2
    kind = rng.choice(('none', 'pause', 'early_sos', 'reset'), p=(0.4, 0.2, 0.2, 0.2))
    if kind == 'none':
        return None
    segment_index = int(rng.integers(0, port['segments']))
    line = int(rng.integers(1, 64))
    extra = int(rng.integers(0, per_line)) if rng.random() < 0.5 else 0
    return dict(kind=str(kind), segment=segment_index, line=line, extra=extra)


def draw_short(rng, port, event):
    """Lines cut short by the next start of line, away from the event and the tail."""
    config = port['config']
    per_line = config.width * config.bands // 2
    if per_line < 2 or rng.random() < 0.7:
        return []
    short = {}
    for _ in range(int(rng.integers(1, 3))):
        line = int(rng.integers(0, 64 * port['segments']))
        if event and line // 64 == event['segment']:
            continue
        if line % 64 == 63 and line // 64 == port['segments'] - 1 and not (
                port['tail_lines'] or port['tail_beats']):
            # the stream's last line needs a start of line after it to be cut
            continue
        short[line] = int(rng.integers(1, per_line))
    return sorted(short.items())


def short_lines(cut, incomplete):
    """SHORT_LINES for lines cut short by a start of line and lines left
    incomplete by an early close."""
    return cut + (incomplete if INCOMPLETE_LINE_IS_SHORT else 0)


def coded_entries(number, result, config):
    """Entries a coded segment raises: a stub for want of budget or ring, and one
    CODED_AREA_FULL line with the number of groups whose area ended."""
    entries = []
    data_bytes = result.packet
    if result.header.lines and data_bytes[2] & pk.FLAG_STUB:
        if data_bytes[2] & pk.FLAG_TRUNCATED and result.available >= 0:
            entries.append((PACKET_TOO_LARGE, number, result.header.packet_bytes))
        else:
            entries.append((BUDGET_STUB, number, config.budget))
    full = sum(1 for code in (result.codes or ()) if code.area_full)
    if full:
        entries.append((CODED_AREA_FULL, number, full))
    return entries


def line_words(data, order):
    """[lines, W NB / 2] beat words of a cube in the port's input order."""
    lines, width, bands = data.shape
    if order == 'bil':
        rows = data.transpose(0, 2, 1).reshape(lines, width * bands)
    else:
        rows = data.reshape(lines, width * bands)
    rows = rows.astype(np.uint32)
    return rows[:, 0::2] | (rows[:, 1::2] << 16)


def fill_mask(shape, order, short):
    """True at the positions a short line leaves to fill."""
    lines, width, bands = shape
    mask = np.zeros(shape, dtype=bool)
    for line, beats in short:
        if order == 'bil':
            flat = np.zeros(width * bands, dtype=bool)
            flat[2 * beats:] = True
            mask[line] = flat.reshape(bands, width).T
        else:
            flat = np.zeros(width * bands, dtype=bool)
            flat[2 * beats:] = True
            mask[line] = flat.reshape(width, bands)
    return mask


def build_stream(port, data):
    """Beats, expected packets and expected log entries of one port."""
    config = port['config']
    order = port['order']
    event, short = port['event'], port['short']
    width, bands = config.width, config.bands
    per_line = width * bands // 2
    words = line_words(data, order)
    lines = data.shape[0]
    cut = dict(short)

    beats = []
    starts = []
    pause_beat = -1
    for line in range(lines):
        first = line % 64 == 0
        if first:
            starts.append(len(beats))
        if event and line // 64 == event['segment']:
            at = line % 64
            if at > event['line'] or (at == event['line'] and not event['extra']):
                if at == event['line'] and event['kind'] in ('pause', 'reset'):
                    pause_beat = len(beats)
                continue
            if at == event['line']:
                for i, word in enumerate(words[line][:event['extra']]):
                    beats.append((3 if first and i == 0 else 1 if i == 0 else 0, int(word)))
                if event['kind'] in ('pause', 'reset'):
                    pause_beat = len(beats)
                continue
        for i, word in enumerate(words[line][:cut.get(line, per_line)]):
            beats.append((3 if first and i == 0 else 1 if i == 0 else 0, int(word)))
    if port['tail_beats']:
        if lines % 64 == 0:
            starts.append(len(beats))
        beats.append((1 | (2 if lines % 64 == 0 else 0), TAIL_WORD))
        beats += [(0, TAIL_WORD)] * (port['tail_beats'] - 1)

    # the cube as the block codes it
    mask = fill_mask(data.shape, order, short)
    coded = np.where(mask, FILL, data).astype(np.uint16)

    parts = segment.split_segments(coded)
    masks = segment.split_segments(mask)
    if port['tail_beats'] and lines % 64 == 0:
        parts.append(coded[:0])
        masks.append(mask[:0])
    packets, entries, kept = [], [], []
    short_lines_cut = 0
    dropouts = 0
    for number, (part, part_mask) in enumerate(zip(parts, masks)):
        config = port['sets'][number]
        if config.budget < 0:
            # a budget a byte below, at or above the smallest that leaves no stub
            delta = -(config.budget + 16)
            fixed = 0
            if part.shape[0]:
                fixed = segment.encode_segment(
                    part, dataclasses.replace(config, budget=1 << 22)).fixed_table_bits
            config.budget = -(-(8 * pk.HEADER_BYTES + fixed + 7) // 8) + delta
        flags = 0
        if number == port.get('burst') and 'overrun_line' in port:
            part, part_mask = part[:port['overrun_line']], part_mask[:port['overrun_line']]
            flags = pk.FLAG_OVERRUN
            entries.append((OVERRUN, number, part.shape[0]))
        elif event and number == event['segment']:
            if event['kind'] == 'reset':
                part, part_mask = part[:0], part_mask[:0]
                flags = pk.FLAG_RESET
                entries.append((RESET_DRAIN, number, 1))
            else:
                part, part_mask = part[:event['line']], part_mask[:event['line']]
                flags = pk.FLAG_DROPOUT
        elif part.shape[0] < 64:
            flags = pk.FLAG_DROPOUT
        if flags & pk.FLAG_DROPOUT:
            dropouts += 1
            entries.append((DROPOUT, number, part.shape[0]))
        in_part = [line for line, _ in short if line // 64 == number and line % 64 < part.shape[0]]
        if in_part:
            flags |= pk.FLAG_SHORT_LINE
            short_lines_cut += len(in_part)
        result = segment.encode_segment(part, config, number, flags, fill=part_mask)
        entries += coded_entries(number, result, config)
        packets.append(result.packet)
        kept.append(part)

    incomplete = int(bool(event and event['extra'])) + int(bool(port['tail_beats']))
    port['parts'] = kept
    port['starts'] = starts
    return beats, pause_beat, packets, entries, short_lines(short_lines_cut, incomplete), dropouts


def slot_settings(config, order, ctx, work):
    from gen import slot_settings as settings
    return settings(config, order, ctx, work)


def shadow_writes(config):
    return [(offset, value) for offset, value in cli.register_writes(config)
            if offset not in (cli.REG_GEOMETRY, cli.REG_WEIGHT, cli.REG_CTRL)]


def register_writes(config, order, weight):
    writes = []
    for offset, value in cli.register_writes(config):
        if offset == cli.REG_GEOMETRY and order == 'bil':
            value |= 1 << 24
        if offset == cli.REG_WEIGHT:
            value = weight
        writes.append((offset, value))
    return writes


def draw(seed):
    rng = np.random.default_rng(0x5EED_0000 + seed)
    count = int(rng.integers(1, 5))
    active = sorted(int(c) for c in rng.choice(4, count, replace=False))
    lending = bool(rng.random() < 0.5)
    load = float(rng.uniform(0.15, 0.7 if lending else 0.45))
    memory = dict(aw=int(rng.choice((0, rng.integers(0, 30)))),
                  w=int(rng.choice((0, rng.integers(0, 30)))),
                  ar=int(rng.choice((0, rng.integers(0, 30)))),
                  r=int(rng.choice((0, rng.integers(0, 40)))),
                  b=int(rng.choice((0, rng.integers(0, 40)))))
    line_timeout = int(rng.integers(3000, 6000))
    ports = {}
    for ctx in active:
        port = draw_port(rng, ctx)
        port['event'] = draw_event(rng, port)
        port['sets'], port['changes'] = draw_sets(seed, ctx, port)
        port['short'] = draw_short(rng, port, port['event'])
        port['paced'] = bool(rng.random() < 0.5)
        port['reader_delay'] = int(rng.choice((0, rng.integers(0, 20000))))
        port['skew'] = float(rng.uniform(0.6, 1.6))
        port['ring'] = str(rng.choice(('large', 'small', 'tiny'), p=(0.6, 0.3, 0.1)))
        port['weight_factor'] = float(rng.uniform(0.3, 3.0)) if lending else float(
            rng.uniform(1.0, 2.0))
        ports[ctx] = port
    # lanes switched off and on while the streams run, and the share mode too
    controls = int(rng.choice(3, p=(0.3, 0.4, 0.3)))

    # Software stops reading one port's small ring for a while, so that the port
    # waits for space and its input overruns. The port has no other event, and ten
    # short segments, more than its stores hold.
    if rng.random() < 0.4:
        ctx = int(rng.choice(active))
        port = ports[ctx]
        port.update(stall=True, ring='small', reader_delay=0, event=None, short=[],
                    tail_lines=0, tail_beats=0, segments=10)
        port['config'].width = 8
        if port['config'].roi:
            port['config'].roi = (0, 0) + port['config'].roi[2:]
        port['sets'], port['changes'] = draw_sets(seed, ctx, port)
    # One BIL port sends one of its segments at two samples a clock, above the
    # port's rate, so that the input FIFO fills and the segment closes part-way by
    # an overrun. The draw has its own generator, so the other settings of a seed
    # stay as they were.
    burst_rng = np.random.default_rng(0xB0_5700 + seed)
    candidates = [c for c in active if not ports[c].get('stall')]
    if candidates and burst_rng.random() < 0.6:
        ctx = int(burst_rng.choice(candidates))
        draw_burst(burst_rng, seed, ctx, ports[ctx])
    return dict(active=active, lending=lending, load=load, memory=memory,
                line_timeout=line_timeout, ports=ports, controls=controls)


def draw_burst(rng, seed, ctx, port):
    """A BIL geometry with at least 8,192 beats a segment, well past the 2,108 of
    the input FIFO at the staging store's drain rate, and the segment sent at
    one beat a clock."""
    config = port['config']
    shapes = [(w, b) for w in (16, 24, 32, 40) for b in BANDS if 256 <= w * b <= 625]
    config.width, config.bands = shapes[int(rng.integers(len(shapes)))]
    config.ls = min(config.ls, legal_levels(config.bands))
    config.stuck_band = min(config.stuck_band, config.bands - 1)
    if config.roi:
        last = config.width // 8 - 1
        config.roi = (min(config.roi[0], last), min(config.roi[1], last)) + config.roi[2:]
    segments = int(rng.integers(1, 4))
    port.update(order='bil', event=None, short=[], tail_lines=0, tail_beats=0,
                segments=segments, burst=int(rng.integers(segments)))
    port['sets'], port['changes'] = draw_sets(seed, ctx, port)


def describe(ctx, port, rate, weight, ring_size, packets, entries):
    config = port['config']
    mode = '%s %s' % ('5/3' if config.filter == '53' else '9/7',
                      'lossless' if config.lossless else 'lossy')
    text = ('  port %d: W %d NB %d Ls %d Lxy %d %s %s, budget %d (%s), bin cap %03x, %s '
            'order %d layers, ROI %s, SAT_LEVEL %d, STUCK_BAND %d\n'
            '    %d segments + %d lines + %d beats, short lines %s, event %s, %s at %.4f '
            'samples a clock, weight %d, ring %d bytes, reader delay %d%s\n'
            '    packets %s\n    log %s' % (
                ctx, config.width, config.bands, config.ls, config.lxy,
                port['order'].upper(), mode, config.budget, port['budget_kind'],
                config.bin_cap, config.progression, config.layers, config.roi,
                config.sat_level, config.stuck_band, port['segments'], port['tail_lines'],
                port['tail_beats'], port['short'] or 'none', port['event'],
                'paced' if port['paced'] else 'random gaps', 2 * rate, weight, ring_size,
                port['reader_delay'],
                ', ring not read for a while after the first packet' if port.get('stall') else
                ', segment %d sent at one beat a clock' % port['burst'] if 'burst' in port else '',
                ' '.join(str(len(p)) for p in packets),
                ' '.join('%d/%d/%d' % e for e in entries) or 'none'))
    for number in port.get('changes', ()):
        later = port['sets'][number]
        text += ('\n    segment %d on: %s %s, budget %d, bin cap %03x, %d layers, ROI %s, '
                 'SAT_LEVEL %d, STUCK_BAND %d' % (
                     number, '5/3' if later.filter == '53' else '9/7',
                     'lossless' if later.lossless else 'lossy', later.budget, later.bin_cap,
                     later.layers, later.roi, later.sat_level, later.stuck_band))
    return text


def draw_context_reset(seed):
    """Four ports in strict share, three segments each, and a context RESET of
    port 1 halfway through a line of its second segment."""
    rng = np.random.default_rng(0xD1_0000 + seed)
    ports = {}
    for ctx in range(4):
        port = draw_port(rng, ctx)
        port.update(segments=3, tail_lines=0, tail_beats=0, event=None, short=[], paced=True,
                    reader_delay=0, skew=1.0, ring='large', weight_factor=1.0)
        port['sets'], port['changes'] = draw_sets(seed, ctx, port)
        ports[ctx] = port
    # port 1 keeps one set, so that no COMMIT waits on the beat after the drain
    config = ports[1]['config']
    ports[1].update(sets=[config] * 3, changes=[],
                    event=dict(kind='reset', segment=1, line=20,
                               extra=config.width * config.bands // 4))
    return dict(active=[0, 1, 2, 3], lending=False, load=0.4,
                memory=dict(aw=0, w=10, ar=0, r=10, b=0), line_timeout=4000, ports=ports,
                controls=0)


def draw_overrun_first_line(seed):
    """One BIL port (W 512, NB 128) whose only segment, two lines of 32,768 beats,
    goes at one beat a clock from its first beat."""
    config = pk.Config(width=512, bands=128, ls=3, lxy=3, filter='97', lossless=False,
                       budget=64 * 512 * 128 * 2 // 8, progression='resolution', layers=1,
                       bin_cap=0x01F, sat_level=65535, stuck_band=0, context=2)
    # The FIFO starts empty and the segment has a free slot, so its first beat is
    # taken. The FIFO then fills inside line 0 unless the staging store drains it
    # at more than 0.93 beats a clock, so the segment closes with H = 0 and the
    # header-only packet, and line 1 is dropped with the rest of line 0. Lines of
    # 8,192 beats are not enough: the bench's memory lets the staging store drain
    # about 0.78 beats a clock, and such a segment closes in line 1.
    port = dict(config=config, order='bil', segments=0, tail_lines=2, tail_beats=0,
                budget_kind='rate', event=None, short=[], paced=True, reader_delay=0,
                skew=1.0, ring='large', weight_factor=1.0, burst=0, overrun_line=0)
    port['sets'], port['changes'] = [config], []
    return dict(active=[2], lending=False, load=0.4,
                memory=dict(aw=0, w=0, ar=0, r=0, b=0), line_timeout=4000,
                ports={2: port}, controls=0)


# directed runs built like the random ones, by test name
DIRECTED = {'context_reset_mid_traffic': draw_context_reset,
            'bil_overrun_first_line': draw_overrun_first_line}


def prepare(seed, name='random'):
    """The drawn settings with every port's rate, weight, ring, beats and expected
    packets and entries."""
    plan = DIRECTED[name](seed) if name in DIRECTED else draw(seed)
    for ctx, port in plan['ports'].items():
        lines = 64 * port['segments'] + port['tail_lines']
        config = port['config']
        port['cube'] = cube.generate(seed * 101 + 17 * ctx, lines, config.width, config.bands)
    demand = {ctx: port['skew'] * port['cube'].size for ctx, port in plan['ports'].items()}
    total = sum(demand.values())
    for ctx, port in plan['ports'].items():
        config = port['config']
        port['rate'] = plan['load'] * demand[ctx] / total / 2
        if port['order'] == 'bil':
            # within the specification's BIL rate, with a margin for random gaps
            limit = 1.0 if config.width % 16 == 0 else config.width / (config.width + 8)
            port['rate'] = min(port['rate'], 0.8 * limit / 2)
        port['weight'] = max(1, min(255, int(round(64 * demand[ctx] / total *
                                                   port['weight_factor']))))

        # ring: large, about one and a half of the largest packet, or too small for it
        largest = max(len(p) for p in build_stream(port, port['cube'])[2])
        ring_size = max(4096, -(-4 * (largest + 64) // 4096) * 4096)
        if port['ring'] == 'small':
            ring_size = max(512, -(-(3 * largest // 2 + 64) // 256) * 256)
        elif port['ring'] == 'tiny':
            ring_size = max(512, (largest // 2) // 256 * 256)
        for config_set in port['sets']:
            config_set.ring_size = ring_size
        (port['beats'], port['pause'], port['packets'], port['entries'], port['short_lines'],
         port['dropouts']) = build_stream(port, port['cube'])
        if port['event'] and port['event']['kind'] in ('pause', 'reset') and port['pause'] < 0:
            raise ValueError('port %d: no beat for the event' % ctx)
    return plan


def write_random_test(out, name, seed):
    os.makedirs(out, exist_ok=True)
    plan = prepare(seed, name)
    settings = dict(streams=4, random=1, load=int(plan['load'] * 65536),
                    line_timeout=plan['line_timeout'], fault=0, fault_ctx=0, backlog=0,
                    gap=0, reset=0, lending=int(plan['lending']), controls=plan['controls'],
                    incomplete_short=int(INCOMPLETE_LINE_IS_SHORT))
    for key, value in plan['memory'].items():
        settings['mem_%s' % key] = value
    text = ['%s seed %d: ports %s, %s, load %.3f samples a clock, LINE_TIMEOUT %d, memory '
            'stalls AW %d%% W %d%% AR %d%%, R gaps %d%%, B gaps %d%%, lane changes %s' % (
                name, seed, ' '.join(map(str, plan['active'])),
                'lending' if plan['lending'] else 'strict share', plan['load'],
                plan['line_timeout'], plan['memory']['aw'], plan['memory']['w'],
                plan['memory']['ar'], plan['memory']['r'], plan['memory']['b'],
                ('none', 'lanes', 'lanes and share mode')[plan['controls']])]
    longest = 0
    waits = 0
    for ctx in range(4):
        if ctx not in plan['ports']:
            settings['active_%d' % ctx] = 0
            continue
        port = plan['ports'][ctx]
        config = port['config']
        beats, packets, entries = port['beats'], port['packets'], port['entries']
        with open(os.path.join(out, 'sensor_%d.hex' % ctx), 'w') as handle:
            for tuser, tdata in beats:
                handle.write('%x %08x\n' % (tuser, tdata))
        with open(os.path.join(out, 'packets_%d.hex' % ctx), 'w') as handle:
            for data_bytes in packets:
                cli.write_packet_hex(handle, data_bytes)
        with open(os.path.join(out, 'errlog_%d.txt' % ctx), 'w') as handle:
            for code, number, detail in entries:
                handle.write('%x %x %x\n' % (code, number, detail & 0xFFFFFFFF))

        order = port['order']
        work = WORK_BASE + ctx * WORK_STRIDE
        ring = RING_BASE + ctx * RING_STRIDE
        writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32),
                  (0x18, work_needed(config, order)),
                  (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, config.ring_size)]
        writes += register_writes(config, order, port['weight'])
        with open(os.path.join(out, 'regs_%d.txt' % ctx), 'w') as handle:
            for offset, value in writes:
                handle.write('%04x %08x\n' % (0x100 * (ctx + 1) + offset, value))

        event = port['event']
        kind = EVENT_NONE
        if event and event['kind'] == 'pause':
            kind = EVENT_PAUSE
        elif event and event['kind'] == 'reset':
            kind = EVENT_RESET

        # Where the sensor stops for the bench: the event, the shadow writes of a new
        # set halfway through the segment before it, and its COMMIT before the first
        # beat of its segment.
        actions = []
        if kind != EVENT_NONE:
            actions.append((port['pause'], kind, 0))
        starts = port['starts']
        if 'burst' in port:
            end = starts[port['burst'] + 1] if port['burst'] + 1 < len(starts) else len(beats)
            actions.append((starts[port['burst']], ACTION_BURST, end - starts[port['burst']]))
        for index, number in enumerate(port['changes']):
            actions.append(((starts[number - 1] + starts[number]) // 2, ACTION_SHADOW, index))
            actions.append((starts[number], ACTION_COMMIT, index))
            with open(os.path.join(out, 'shadow_%d_%d.txt' % (ctx, index)), 'w') as handle:
                for offset, value in shadow_writes(port['sets'][number]):
                    handle.write('%04x %08x\n' % (0x100 * (ctx + 1) + offset, value))
        with open(os.path.join(out, 'commit_%d.txt' % ctx), 'w') as handle:
            handle.write('%04x %08x\n' % (0x100 * (ctx + 1) + REG_COMMIT, 1))
        with open(os.path.join(out, 'actions_%d.txt' % ctx), 'w') as handle:
            for beat, action, index in sorted(actions):
                handle.write('%x %x %x\n' % (beat, action, index))
        rate = port['rate']
        gap = 0 if port['paced'] else max(1, min(99, int(round(100 * (1 - rate)))))
        offered = rate if port['paced'] else (100 - gap) / 100
        longest = max(longest, len(beats) / offered)
        waits += port['reader_delay'] * len(packets)
        stall = 0
        if port.get('stall'):
            stall = int(8 * len(beats) / port['segments'] / offered) + 20_000
            waits += stall
        if kind != EVENT_NONE:
            waits += plan['line_timeout'] + 200_000
        settings.update({
            'active_%d' % ctx: 1, 'rate_%d' % ctx: int(rate * 65536),
            'gap_%d' % ctx: gap, 'samples_%d' % ctx: 2 * len(beats),
            'packets_%d' % ctx: len(packets), 'budget_%d' % ctx: config.budget,
            'work_needed_%d' % ctx: work_needed(config, order),
            'ring_base_lo_%d' % ctx: ring & 0xFFFFFFFF, 'ring_base_hi_%d' % ctx: ring >> 32,
            'ring_size_%d' % ctx: config.ring_size, 'weight_%d' % ctx: port['weight'],
            'event_%d' % ctx: kind, 'pause_beat_%d' % ctx: port['pause'] & 0xFFFFFFFF,
            'pause_cycles_%d' % ctx: plan['line_timeout'] + 2000, 'loose_%d' % ctx: 0,
            'held_%d' % ctx: 0, 'width_%d' % ctx: config.width,
            'bands_%d' % ctx: config.bands, 'worst_cost_%d' % ctx: 0,
            'short_lines_%d' % ctx: port['short_lines'],
            'burst_beats_%d' % ctx: sum(a[2] for a in actions if a[1] == ACTION_BURST),
            'dropouts_%d' % ctx: port['dropouts'],
            'entries_%d' % ctx: len([e for e in entries if e[0] != CODED_AREA_FULL]),
            'reader_delay_%d' % ctx: port['reader_delay'], 'reader_stall_%d' % ctx: stall})
        settings.update(slot_settings(config, order, ctx, work))
        text.append(describe(ctx, port, offered, port['weight'], config.ring_size, packets,
                             entries))
    settings['watchdog'] = int(1.5 * longest + waits + 1_500_000)
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    return '\n'.join(text)
