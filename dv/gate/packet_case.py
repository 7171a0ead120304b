#!/usr/bin/env python3
"""Stimulus, registers and expected packet of the gate-level packet test."""

import argparse
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', 'unit', 'top'))

import gen  # noqa: E402

# one partial segment of eight lines, closed by the line timeout
CASES = {
    'gate_w16_nb8_h8_53': dict(lines=8, width=16, bands=8, lossless=True),
    'gate_w16_nb4_h8_97': dict(lines=8, width=16, bands=4, lossless=False, filter='97',
                               bpppb=2.0),
}

# the bench reads these in this order, one hexadecimal number a line
BENCH_KEYS = ('packets', 'beats', 'work_base', 'work_needed', 'ring_base', 'ring_size',
              'line_timeout', 'watchdog')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--case', default='gate_w16_nb8_h8_53', choices=sorted(CASES))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--line-timeout', type=int, default=1000)
    parser.add_argument('--watchdog', type=int, default=200_000)
    args = parser.parse_args()

    print(gen.write_test(args.out, args.case, CASES[args.case], args.seed))
    settings = {}
    for line in open(os.path.join(args.out, 'settings.txt')):
        key, value = line.split()
        settings[key] = int(value, 16)
    values = dict(packets=settings['packets'], beats=settings['beats'],
                  work_base=gen.WORK_BASE, work_needed=settings['work_needed'],
                  ring_base=gen.RING_BASE, ring_size=settings['ring_size'],
                  line_timeout=args.line_timeout, watchdog=args.watchdog)
    with open(os.path.join(args.out, 'bench.txt'), 'w') as handle:
        for key in BENCH_KEYS:
            handle.write('%x\n' % values[key])


if __name__ == '__main__':
    main()
