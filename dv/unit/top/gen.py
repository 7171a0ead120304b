#!/usr/bin/env python3
"""Stimulus, register setup and expected packets of every top-level test."""

import argparse
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', '..', 'model'))

from ith_model import cli, cube, group, packet as pk  # noqa: E402
from ith_model.tree import group_tree, legal_levels  # noqa: E402

WORK_BASE = 0x01_0000_0000
WORK_STRIDE = 0x00_4000_0000
RING_BASE = 0x40_0000_0000
RING_STRIDE = 0x00_0100_0000
RING_SIZE = 0x40000
LINE_TIMEOUT = 4000
REG_CTRL = 0x00C


def page(size):
    return -(-size // 4096) * 4096


def work_needed(config):
    """Both slots of every store, each slot rounded up to 4 KiB."""
    w8 = config.width // 8
    nbb = -(-config.bands // 8)
    groups = 8 * w8
    classes = group_tree(config.bands, config.ls, config.lxy).classes
    chunks = 26 * classes
    rd_table = -(-8 * (chunks + 1) // 256) * 256
    slots = [64 * nbb * w8 * 256,
             groups * 256 * config.bands,
             groups * group.coded_stride(config.bands, classes),
             groups * rd_table]
    return sum(2 * page(size) for size in slots)


# cube lines, geometry, mode and sensor gap (percent) of every test
TESTS = {
    'one_stream_lossless': dict(lines=64, width=32, bands=8, lossless=True),
    'nb1_lossless': dict(lines=64, width=32, bands=1, lossless=True),
    'nb13_lossless': dict(lines=64, width=32, bands=13, lossless=True, gap=20),
    'lossy_97_2bpppb': dict(lines=64, width=32, bands=8, lossless=False, filter='97',
                            bpppb=2.0),
    'partial_h5': dict(lines=5, width=32, bands=8, lossless=True),
    'all_zero': dict(lines=64, width=32, bands=8, lossless=True, zero=True),
    'reset_mid_traffic': dict(lines=128, width=32, bands=8, lossless=True, reset=True),
    'nb200_lossless': dict(lines=64, width=8, bands=200, lossless=True, watchdog=4_000_000),
    'lossy_97_1bpppb': dict(lines=64, width=32, bands=8, lossless=False, filter='97',
                            bpppb=1.0),
    'budget_stub': dict(lines=64, width=32, bands=8, lossless=False, filter='97', budget=16),
    'partial_h1': dict(lines=1, width=32, bands=8, lossless=True),
    'partial_h8': dict(lines=8, width=32, bands=8, lossless=True),
    'partial_h63': dict(lines=63, width=32, bands=8, lossless=True),
    # further keys: ls, lxy, progression, layers, roi, tail (beats of a last line
    # left incomplete), lanes (CTRL[15:8]), cube ('worst' for full scale), cube_seed,
    # and checks, which check_packets.py runs on the packets read from the ring
    'partial_h0': dict(lines=64, width=32, bands=8, lossless=True, tail=5),
    'nb242_ls5_lxy3': dict(lines=64, width=8, bands=242, lossless=True, ls=5, lxy=3,
                           watchdog=4_000_000),
    'nb242_ls3_lxy3': dict(lines=64, width=8, bands=242, lossless=True, ls=3, lxy=3,
                           watchdog=4_000_000),
    'nb242_h5_ls5_lxy3': dict(lines=5, width=8, bands=242, lossless=True, ls=5, lxy=3),
    'nb242_h2_ls0_lxy0': dict(lines=2, width=8, bands=242, lossless=True, ls=0, lxy=0, tail=7),
    'nb242_h3_ls1_lxy1': dict(lines=3, width=8, bands=242, lossless=True, ls=1, lxy=1),
    'nb242_h4_ls2_lxy2': dict(lines=4, width=8, bands=242, lossless=True, ls=2, lxy=2,
                              tail=900),
    'nb242_h6_ls4_lxy1': dict(lines=6, width=8, bands=242, lossless=True, ls=4, lxy=1),
    'nb242_h7_ls3_lxy2': dict(lines=7, width=8, bands=242, lossless=True, ls=3, lxy=2,
                              tail=1),
    'one_lane': dict(lines=64, width=32, bands=8, lossless=True, lanes=0x01),
    'full_scale_53': dict(lines=64, width=32, bands=8, lossless=True, cube='worst'),
    'full_scale_97': dict(lines=64, width=32, bands=8, lossless=True, filter='97',
                          cube='worst'),
    'full_scale_97_ls5': dict(lines=64, width=8, bands=64, lossless=True, filter='97', ls=5,
                              cube='worst', watchdog=4_000_000),
    'full_scale_53_ls5': dict(lines=64, width=32, bands=32, lossless=True, ls=5, cube='worst',
                              watchdog=4_000_000),
    'resolution_prefix': dict(lines=64, width=32, bands=8, lossless=True,
                              checks=('resolution_prefix',)),
    'w16_ls2_lxy2_prefix': dict(lines=64, width=16, bands=8, lossless=True, ls=2, lxy=2,
                                checks=('resolution_prefix',)),
    'quality_layers': dict(lines=64, width=32, bands=8, lossless=False, filter='97',
                           bpppb=2.0, progression='quality', layers=4,
                           checks=('quality_prefix',)),
    'roi_tier': dict(lines=64, width=32, bands=8, lossless=False, filter='97', bpppb=1.0,
                     roi=(1, 2, 2, 5), checks=('roi_prefix',)),
    'roi_tier_quality': dict(lines=64, width=32, bands=8, lossless=False, filter='97',
                             bpppb=2.0, progression='quality', layers=3, roi=(0, 1, 6, 7),
                             checks=('roi_prefix', 'quality_prefix')),
    'w16_lossless': dict(lines=64, width=16, bands=8, lossless=True),
    'accuracy_seed7': dict(lines=64, width=64, bands=32, lossless=False, filter='97', ls=4,
                           bpppb=1.0, layers=2, cube_seed=7, watchdog=2_000_000),
    'accuracy_seed8': dict(lines=64, width=64, bands=32, lossless=False, filter='97', ls=4,
                           bpppb=1.0, layers=2, cube_seed=8, watchdog=2_000_000),
    'lxy2_lossless': dict(lines=64, width=32, bands=8, lossless=True, lxy=2),
    'ls2_lossless': dict(lines=64, width=32, bands=8, lossless=True, ls=2),
    'accuracy_w64_seed7': dict(lines=64, width=64, bands=8, lossless=False, filter='97',
                               bpppb=1.0, layers=2, cube_seed=7),
    'accuracy_w64_seed8': dict(lines=64, width=64, bands=8, lossless=False, filter='97',
                               bpppb=1.0, layers=2, cube_seed=8),
}


def make_config(spec):
    width, bands = spec['width'], spec['bands']
    ls = spec.get('ls', min(3, legal_levels(bands)))
    if spec.get('budget'):
        budget = spec['budget']
    elif spec.get('bpppb'):
        budget = int(spec['bpppb'] * 64 * width * bands / 8)
    else:
        budget = 4 * 64 * width * bands
    return pk.Config(width=width, bands=bands, ls=ls, lxy=spec.get('lxy', 3),
                     filter=spec.get('filter', '53'), lossless=spec['lossless'], budget=budget,
                     progression=spec.get('progression', 'resolution'),
                     layers=spec.get('layers', 1), roi=spec.get('roi'),
                     bin_cap=0x100 if spec['lossless'] else 0x080, sat_level=65535,
                     stuck_band=0, context=0, ring_size=RING_SIZE)


def stimulus_cube(spec, seed):
    config = make_config(spec)
    if spec.get('cube') == 'worst':
        data, _ = cube.worst_case(config.width, config.bands, config.ls, config.lxy,
                                  config.filter, spec['lines'])
        return data
    return cube.generate(spec.get('cube_seed', seed), spec['lines'], spec['width'],
                         spec['bands'], zero=spec.get('zero', False))


def write_test(out, name, spec, seed):
    os.makedirs(out, exist_ok=True)
    config = make_config(spec)
    data = stimulus_cube(spec, seed)
    results = cli.encode_cube(data, config, partial_flags=pk.FLAG_DROPOUT,
                              tail=spec.get('tail', 0))
    samples = data.size

    with open(os.path.join(out, 'sensor_0.hex'), 'w') as handle:
        for tuser, tdata in cli.sensor_beats(data, spec.get('tail', 0)):
            handle.write('%x %08x\n' % (tuser, tdata))
    with open(os.path.join(out, 'packets_0.hex'), 'w') as handle:
        for result in results:
            cli.write_packet_hex(handle, result.packet)

    # work region and ring first, then the model's setup, which enables last
    base = 0x100
    work = WORK_BASE
    ring = RING_BASE
    writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32), (0x18, work_needed(config)),
              (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, RING_SIZE)]
    writes += cli.register_writes(config)
    with open(os.path.join(out, 'regs_0.txt'), 'w') as handle:
        if 'lanes' in spec:
            handle.write('%04x %08x\n' % (REG_CTRL, spec['lanes'] << 8))
        for offset, value in writes:
            handle.write('%04x %08x\n' % (base + offset, value))

    # one line per key: the bench reads them with %s %h
    settings = dict(packets=len(results), beats=samples // 2, samples=samples,
                    budget=config.budget, work_needed=work_needed(config),
                    ring_base_lo=ring & 0xFFFFFFFF, ring_base_hi=ring >> 32,
                    ring_size=RING_SIZE, line_timeout=LINE_TIMEOUT,
                    gap=spec.get('gap', 0), reset=int(spec.get('reset', False)),
                    watchdog=spec.get('watchdog', 1_200_000 if spec.get('reset') else 600_000))
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    sizes = ' '.join(str(len(r.packet)) for r in results)
    return '%-20s %3d lines  W %d NB %2d  budget %6d  packets %s' % (
        name, spec['lines'], spec['width'], spec['bands'], config.budget, sizes)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    # the bench runs one test, named by +test= in SIM_ARGS; without it, all
    wanted = [a.split('=', 1)[1] for a in os.environ.get('SIM_ARGS', '').split()
              if a.startswith('+test=')]
    for name, spec in TESTS.items():
        if wanted and name not in wanted:
            continue
        print(write_test(os.path.join(args.out, name), name, spec, args.seed))


if __name__ == '__main__':
    main()
