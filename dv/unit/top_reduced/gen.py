#!/usr/bin/env python3
"""Stimulus, register setup and expected packets of the reduced top's runs."""

import argparse
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', 'top'))

import gen  # noqa: E402
import gen_control  # noqa: E402

# The top bench's single-stream runs at the reduced sizes (W up to 32, NB up to
# 16, two ports and two lanes). reduced_w8_nb16_h1 is one line with start of
# segment at the largest band count, closed by the line timeout. The BIL runs
# send eight lines at a sixteenth of a sample a clock (rate in 1/65536 beats a
# clock) with a line timeout of 400 clocks, so no beat may overrun the input,
# and the timeout closes the segment, whose packet must come.
SIXTEENTH = 65536 // 32


def reduced(**spec):
    settings = dict(spec.pop('settings', {}), reduced=1)
    return dict(spec, settings=settings)


def bil_eighth(width, bands):
    return reduced(lines=8, width=width, bands=bands, lossless=True, ls=3, lxy=1,
                   order='bil', line_timeout=400, settings=dict(rate=SIXTEENTH))


TESTS = {
    'reduced_w8_nb16_h1': reduced(lines=1, width=8, bands=16, lossless=True, ls=3, lxy=1),
    'reduced_bil_w16_nb15': bil_eighth(16, 15),
    'reduced_bil_w8_nb12': bil_eighth(8, 12),
    'reduced_bil_w16_nb13': bil_eighth(16, 13),
    'reduced_bil_w8_nb14': bil_eighth(8, 14),
    'reduced_axi_error_rd_write': reduced(**gen.error_reset_test(5, True, 2, gen.RESP_DECERR)),
}

# the top bench's BIL rate run at the reduced input FIFO
CONTROL_TESTS = {
    'reduced_bil_rate_w16_nb4': dict(gen_control.CONTROL_TESTS['bil_rate_w16_nb4'],
                                     settings=dict(reduced=1)),
}
gen_control.CONTROL_TESTS.update(CONTROL_TESTS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    wanted = [a.split('=', 1)[1] for a in os.environ.get('SIM_ARGS', '').split()
              if a.startswith('+test=')]
    for name, spec in TESTS.items():
        if not wanted or name in wanted:
            print(gen.write_test(os.path.join(args.out, name), name, spec, args.seed))
    for name in CONTROL_TESTS:
        if not wanted or name in wanted:
            print(gen_control.write_control_test(os.path.join(args.out, name), name, args.seed))


if __name__ == '__main__':
    main()
