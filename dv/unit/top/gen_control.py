"""Stimulus and expected packets of the top's directed control tests."""

import dataclasses
import os

from ith_model import cli, cube, packet as pk, segment
from ith_model.layout import work_needed
from ith_model.tree import legal_levels

import gen

# kinds the bench dispatches on, as the control setting
CONTROL_KINDS = {'resume': 1, 'bil_rate': 2, 'line_timeout': 3, 'whole_drops': 4, 'commit': 5,
                 'work_needed': 6, 'read_depth': 7}

# geometries whose WORK_NEEDED work_needed_nb reads, each enabled with exactly
# that WORK_SIZE
LAYOUT_GEOMETRIES = [(order, width, bands) for order in ('bip', 'bil') for width in (8, 24)
                     for bands in (1, 2, 3, 4, 5, 8, 12)]

# Every test runs on port 0. A rate is in 1/65536 beats a clock. BIL staging
# takes one sample a clock for W a multiple of 16 and W / (W + 8) for an odd
# multiple of 8, so the BIL runs are offered exactly that.
CONTROL_TESTS = {
    'resume_in_halt_drain': dict(kind='resume', width=16, bands=4, ls=1, lxy=1,
                                 lossless=True, lines=128, rate=65536 // 4, fault_id=3),
    'bil_rate_w16_nb4': dict(kind='bil_rate', width=16, bands=4, ls=1, lxy=1, lossless=False,
                             bpppb=0.5, bin_cap=0x008, lines=128, order='bil', rate=65536 // 2),
    'bil_rate_w24_nb8': dict(kind='bil_rate', width=24, bands=8, ls=1, lxy=1, lossless=False,
                             bpppb=0.5, bin_cap=0x008, lines=128, order='bil',
                             rate=65536 * 24 // (24 + 8) // 2),
    'bil_rate_w128_nb8': dict(kind='bil_rate', width=128, bands=8, ls=1, lxy=1, lossless=False,
                              bpppb=0.5, bin_cap=0x008, lines=128, order='bil',
                              rate=65536 // 2),
    'line_timeout_open_segment': dict(kind='line_timeout', width=8, bands=2, ls=1, lxy=1,
                                      lossless=True, lines=3, first_lines=2, part_beats=5,
                                      first_wait=100, first_timeout=50, second_wait=300,
                                      second_timeout=100),
    'reset_drain_after_whole_drops': dict(kind='whole_drops', width=8, bands=1, ls=0, lxy=0,
                                          lossless=True, lines=8, singles=6),
    'status_commit_pending': dict(kind='commit', width=8, bands=2, ls=1, lxy=1, lossless=True,
                                  lines=192),
    'work_needed_nb': dict(kind='work_needed', width=8, bands=1, ls=0, lxy=3, lossless=True,
                           lines=0),
    # a WORK_SIZE of 1 MiB and no slot windows, so that the run measures the
    # quota whatever the layout
    'bip_read_depth': dict(kind='read_depth', width=16, bands=2, ls=1, lxy=3, lossless=False,
                           bpppb=2.0, bin_cap=0x01F, lines=256, rate=65536 // 2,
                           work_size=0x10_0000),
}


def control_config(spec):
    width, bands = spec['width'], spec['bands']
    if spec['lossless']:
        budget = 4 * 64 * width * bands
    else:
        budget = int(spec['bpppb'] * 64 * width * bands / 8)
    return pk.Config(width=width, bands=bands, ls=spec['ls'], lxy=spec['lxy'],
                     filter='53' if spec['lossless'] else '97', lossless=spec['lossless'],
                     budget=budget, progression='resolution', layers=1, roi=None,
                     bin_cap=spec.get('bin_cap') or (0x100 if spec['lossless'] else 0x080),
                     sat_level=65535, stuck_band=0, context=0, ring_size=gen.RING_SIZE)


def control_stimulus(spec, config, data):
    """Beats and expected packets of port 0, and the settings of the test."""
    kind = spec['kind']
    per_line = spec['width'] * spec['bands'] // 2
    extra = {}
    if kind == 'line_timeout':
        # a segment of whole lines, then after rst_ni part of a line
        first = data[:spec['first_lines']]
        beats = cli.sensor_beats(first)
        part = cli.sensor_beats(data[spec['first_lines']:])[:spec['part_beats']]
        beats += part
        packets = [segment.encode_segment(first, config, 0, pk.FLAG_DROPOUT).packet,
                   segment.encode_segment(data[:0], config, 0, pk.FLAG_DROPOUT).packet]
        extra = dict(first_beats=spec['first_lines'] * per_line, part_beats=spec['part_beats'],
                     first_wait=spec['first_wait'], first_timeout=spec['first_timeout'],
                     second_wait=spec['second_wait'], second_timeout=spec['second_timeout'])
    elif kind == 'whole_drops':
        # one-beat segments back to back, then a whole line with start of segment
        # and one more line
        whole = cli.sensor_beats(data)
        beats = [(3, tdata) for _, tdata in whole[:spec['singles']]]
        beats += [(3 if i == 0 else tuser, tdata)
                  for i, (tuser, tdata) in enumerate(whole[per_line:3 * per_line])]
        packets = []
        extra = dict(singles=spec['singles'], named=spec['singles'])
    elif kind == 'work_needed':
        beats, packets = [], []
        extra = dict(geometries=len(LAYOUT_GEOMETRIES))
    else:
        if spec.get('order') == 'bil':
            beats = gen.bil_beats(data)
        else:
            beats = cli.sensor_beats(data)
        packets = [r.packet for r in cli.encode_cube(data, config)]
        extra = dict(segment_beats=64 * per_line)
    extra['rate'] = spec.get('rate', 65536)
    if 'fault_id' in spec:
        extra['fault_id'] = spec['fault_id']
    return beats, packets, extra


def write_control_test(out, name, seed):
    spec = CONTROL_TESTS[name]
    os.makedirs(out, exist_ok=True)
    config = control_config(spec)
    data = cube.generate(seed, spec['lines'], spec['width'], spec['bands'])
    beats, packets, extra = control_stimulus(spec, config, data)
    gen.write_beats(os.path.join(out, 'sensor_0.hex'), beats)
    gen.write_packets(os.path.join(out, 'packets_0.hex'), packets)

    order = spec.get('order', 'bip')
    work = gen.WORK_BASE
    ring = gen.RING_BASE
    work_size = spec.get('work_size', gen.work_needed(config, order))
    writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32), (0x18, work_size),
              (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, gen.RING_SIZE)]
    writes += gen.register_writes(config, order)
    with open(os.path.join(out, 'regs_0.txt'), 'w') as handle:
        for offset, value in writes:
            handle.write('%04x %08x\n' % (0x100 + offset, value))

    settings = dict(control=CONTROL_KINDS[spec['kind']], line_timeout=gen.LINE_TIMEOUT,
                    watchdog=spec.get('watchdog', 1_000_000),
                    work_needed_0=gen.work_needed(config, order),
                    ring_base_lo_0=ring & 0xFFFFFFFF, ring_base_hi_0=ring >> 32,
                    ring_size_0=gen.RING_SIZE, budget=config.budget, **extra,
                    **spec.get('settings', {}))
    if 'work_size' in spec:
        settings.update(work_base_0=work, work_size_0=work_size, layout_unchecked=1)
    else:
        settings.update(gen.slot_settings(config, order, 0, work))
    if spec['kind'] == 'work_needed':
        settings.update(write_layout_geometries(out, config))
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    return '%s: W %d NB %d%s %s, %d beats, packets %s' % (
        name, spec['width'], spec['bands'], ' BIL' if order == 'bil' else '',
        '5/3 lossless' if spec['lossless'] else '9/7 %.1f bpppb BIN_CAP %03x' % (
            spec['bpppb'], config.bin_cap),
        len(beats), ' '.join(str(len(p)) for p in packets) or 'none')


def write_layout_geometries(out, base):
    """Register setup of each geometry of work_needed_nb, and what the bench expects."""
    settings = {}
    for index, (order, width, bands) in enumerate(LAYOUT_GEOMETRIES):
        config = dataclasses.replace(base, width=width, bands=bands,
                                     ls=min(3, legal_levels(bands)))
        needed = work_needed(config, order)
        writes = [(0x10, gen.WORK_BASE & 0xFFFFFFFF), (0x14, gen.WORK_BASE >> 32),
                  (0x18, needed), (0x1C, gen.RING_BASE & 0xFFFFFFFF),
                  (0x20, gen.RING_BASE >> 32), (0x24, gen.RING_SIZE)]
        writes += gen.register_writes(config, order)
        with open(os.path.join(out, 'regs_0_%d.txt' % index), 'w') as handle:
            for offset, value in writes:
                handle.write('%04x %08x\n' % (0x100 + offset, value))
        settings.update({'layout_needed_%d' % index: needed, 'layout_width_%d' % index: width,
                         'layout_bands_%d' % index: bands,
                         'layout_bil_%d' % index: int(order == 'bil')})
    return settings
