#!/usr/bin/env python3
"""Stimulus, register setup and expected packets of every top-level test."""

import argparse
import dataclasses
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', '..', 'model'))

import numpy as np  # noqa: E402

from ith_model import cli, cube, layout, packet as pk, rate_cap, segment  # noqa: E402
from ith_model.layout import work_needed  # noqa: E402
from ith_model.tree import legal_levels  # noqa: E402

import gen_control  # noqa: E402
import gen_random  # noqa: E402

WORK_BASE = 0x01_0000_0000
WORK_STRIDE = 0x00_4000_0000
RING_BASE = 0x40_0000_0000
RING_STRIDE = 0x00_0100_0000
RING_SIZE = 0x40000
LINE_TIMEOUT = 4000
REG_CTRL = 0x00C


def slot_settings(config, order, ctx, work):
    """Work base of a context and both slots of each store, by the IDs that reach it."""
    settings = {'work_base_%d' % ctx: work, 'work_size_%d' % ctx: work_needed(config, order)}
    for store, (first, second, size) in layout.slots(config, order).items():
        for burst_id in layout.STORE_IDS[store]:
            settings.update({'slot0_%d_%d' % (burst_id, ctx): work + first,
                             'slot1_%d_%d' % (burst_id, ctx): work + second,
                             'slot_size_%d_%d' % (burst_id, ctx): size})
    return settings


def register_writes(config, order='bip'):
    writes = cli.register_writes(config)
    if order == 'bil':
        writes = [(offset, value | (1 << 24) if offset == cli.REG_GEOMETRY else value)
                  for offset, value in writes]
    return writes


def bil_beats(data, tail=0, short=()):
    """(tuser, tdata) of every beat in BIL order, each line NB band rows of W pixels.

    short holds (line, beats) pairs: that line stops after its first beats and
    the next start of line cuts it. tail is as in cli.sensor_beats.
    """
    lines, width, bands = data.shape
    rows = data.transpose(0, 2, 1).reshape(lines, width * bands).astype(np.uint32)
    words = rows[:, 0::2] | (rows[:, 1::2] << 16)
    stops = dict(short)
    beats = []
    for line in range(lines):
        for i, word in enumerate(words[line][:stops.get(line, len(words[line]))]):
            tuser = 0
            if i == 0:
                tuser = 1 | (2 if line % 64 == 0 else 0)
            beats.append((tuser, int(word)))
    if tail:
        if tail >= width * bands // 2:
            raise ValueError('a tail of %d beats is a whole line' % tail)
        beats.append((1 | (2 if lines % 64 == 0 else 0), cli.TAIL_WORD))
        beats += [(0, cli.TAIL_WORD)] * (tail - 1)
    return beats


def stream_beats(spec, data):
    if spec.get('order') == 'bil':
        return bil_beats(data)
    return beats_of(data)


def fill_short_lines(data, short):
    """The cube as the block codes it: a short BIL line keeps its first beats and
    holds 0x8000 at every later position, in the rest of its band row and in the
    band rows after it."""
    data = data.copy()
    _, width, bands = data.shape
    for line, beats in short:
        rows = data[line].T.copy().reshape(-1)
        rows[2 * beats:] = 0x8000
        data[line] = rows.reshape(bands, width).T
    return data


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
    # lossy prefixes are checked against the decode of the whole packet
    'lossy_prefix_w16_nb8': dict(lines=64, width=16, bands=8, lossless=False, filter='97',
                                 ls=2, lxy=2, bpppb=2.0, bin_cap=0x01F,
                                 checks=('resolution_prefix',)),
    'lossy_prefix_roi': dict(lines=64, width=32, bands=8, lossless=False, filter='97', ls=2,
                             lxy=2, bpppb=2.0, bin_cap=0x01F, roi=(1, 2, 2, 5),
                             checks=('resolution_prefix',)),
    'lossy_prefix_w24_nb13': dict(lines=64, width=24, bands=13, lossless=False, filter='97',
                                  ls=3, lxy=3, bpppb=0.5, bin_cap=0x008,
                                  checks=('resolution_prefix',)),
    # a cap of 0.1875 bins a coefficient stops every group in its top three bitplanes
    'lossy_prefix_h37_small_cap': dict(lines=37, width=16, bands=7, lossless=False,
                                       filter='97', ls=2, lxy=2, bpppb=2.0, bin_cap=0x003,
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
    # Order 'bil' sends the cube in BIL order and expects the model's packets for
    # it; short lists (line, beats) of BIL lines cut by the next start of line. A
    # gap of 50% offers one sample a clock, the block's rate, because one BIL port
    # at two samples a clock may overrun its staging slots.
    'bil_53_nb8': dict(lines=64, width=32, bands=8, lossless=True, gap=50, order='bil'),
    'bil_97_nb8': dict(lines=64, width=32, bands=8, lossless=False, filter='97', bpppb=2.0,
                       gap=50, order='bil'),
    'bil_53_nb13': dict(lines=64, width=32, bands=13, lossless=True, gap=50, order='bil'),
    'bil_97_nb13': dict(lines=64, width=32, bands=13, lossless=False, filter='97',
                        bpppb=2.0, gap=50, order='bil'),
    'bip_97_nb13': dict(lines=64, width=32, bands=13, lossless=False, filter='97',
                        bpppb=2.0),
    'bil_53_w24_nb13': dict(lines=64, width=24, bands=13, lossless=True, gap=50,
                            order='bil'),
    'bip_53_w24_nb13': dict(lines=64, width=24, bands=13, lossless=True),
    'bil_dropout_mid_row': dict(lines=21, width=32, bands=8, lossless=True, tail=53,
                                gap=50, order='bil'),
    'bil_short_lines': dict(lines=40, width=32, bands=8, lossless=True, gap=50, order='bil',
                            short=((9, 53), (20, 5), (36, 36))),
    'bil_53_nb8_full_rate': dict(lines=64, width=32, bands=8, lossless=True, order='bil'),
    # W 24: lines that stop inside the last tile, which holds 8 pixels
    'bil_w24_short_dropout': dict(lines=30, width=24, bands=13, lossless=True, gap=50,
                                  order='bil', short=((7, 70), (12, 3)), tail=70),
    # the smallest geometry at full rate from reset, for the first cutoff
    'first_cutoff_w8_nb1': dict(lines=64, width=8, bands=1, lossless=True, ls=0, lxy=0),
}


# Error responses. One 64-line segment of W 16, NB 4, Ls 1, Lxy 1, 5/3 lossless
# at a beat every 4 clocks, and the memory answers bursts err_first to
# err_first + err_count - 1 of ID err_id (writes when err_write is 1) with
# SLVERR. The segment's packet must carry the error flag, as the header-only
# packet with the partial and error flags when the errored burst came while the
# segment was being received (err_kind 1), as a packet of the whole segment
# after it (2), or either (0).
def error_test(err_id, write, kind, count=1, order='bip'):
    return dict(lines=64, width=16, bands=4, lossless=True, ls=1, lxy=1, order=order,
                settings=dict(err_id=err_id, err_write=int(write), err_first=1,
                              err_count=count, err_kind=kind, rate=65536 // 4,
                              err_wait=400_000))


# The same with DECERR or SLVERR (err_resp), memory latencies drawn from 2 to
# 115 clocks, and a second segment: after the checks the context is RESET and
# segment 1 must be the model's packet. Memory never written reads as data of
# its own (err_stale), so the refused burst leaves other data where it was
# headed. err_exact also holds the flags of the flagged packet to those the
# specification allows for the error alone.
RESP_SLVERR = 2
RESP_DECERR = 3


def error_reset_test(err_id, write, kind, resp):
    spec = error_test(err_id, write, kind)
    spec['lines'] = 128
    spec['settings'].update(err_resp=resp, err_reset=1, err_exact=1, err_stale=1,
                            segment_beats=64 * spec['width'] * spec['bands'] // 2,
                            mem_latency_low=2, mem_latency_high=115)
    return spec


ERROR_TESTS = {
    'axi_error_coef_read_1': error_test(3, False, 2, 1),
    'axi_error_coef_read_2': error_test(3, False, 2, 2),
    'axi_error_coef_read_3': error_test(3, False, 2, 3),
    'axi_error_coef_read_4': error_test(3, False, 2, 4),
    'axi_error_vdwt_read': error_test(1, False, 0),
    'axi_error_vdwt_write': error_test(2, True, 0),
    'axi_error_lane_write': error_test(4, True, 2),
    'axi_error_rd_write': error_test(5, True, 2),
    'axi_error_hdwt_write': error_test(0, True, 1),
    'axi_error_staging_write': error_test(8, True, 1, order='bil'),
    'axi_error_rd_write_decerr': error_reset_test(5, True, 2, RESP_DECERR),
    'axi_error_rd_write_slverr_unwritten': error_reset_test(5, True, 2, RESP_SLVERR),
}
TESTS.update(ERROR_TESTS)


# Fill (target 3). One segment of W 16, NB 32, Ls 3, Lxy 3, 9/7, a mixture of
# three smooth spectra with noise of 64, at the table's cap for its budget.
# Every segment in which the allocation cut at least one group must fill at
# least FILL_TARGET of its budget; the bench checks it on the RTL's packets.
FILL_TARGET = 0.97
FILL_CUBE = dict(endmembers=3, noise=64.0)


def fill_test(bpppb):
    return dict(lines=64, width=16, bands=32, lossless=False, filter='97', ls=3, lxy=3,
                bpppb=bpppb, bin_cap=rate_cap.rule_cap(bpppb), cube_args=FILL_CUBE,
                checks=('fill',), watchdog=2_000_000)


def cut_groups(encoded):
    """Groups whose kept chunks stop before the last point of their hull."""
    if not encoded.hulls:
        return 0
    return sum(1 for points, cut in zip(encoded.hulls, encoded.cuts)
               if points and cut[-1] != points[-1].chunk)


def fill_settings(data, config):
    """fill_cut: bit k set when the model's allocation of segment k cut a group;
    fill_floor: the smallest packet length that fills FILL_TARGET of the budget."""
    mask = 0
    for number, part in enumerate(segment.split_segments(data)):
        if part.shape[0] == 64 and cut_groups(segment.encode_segment(part, config, number)):
            mask |= 1 << number
    return dict(fill_cut=mask, bin_cap=config.bin_cap, fill_floor=-(-int(FILL_TARGET * 1000) * config.budget // 1000))


FILL_TESTS = {
    'fill_w16_nb32_0p5bpppb': fill_test(0.5),
    'fill_w16_nb32_1bpppb': fill_test(1.0),
    'fill_w16_nb32_2bpppb': fill_test(2.0),
    # a cube whose cut segment a fill of bin b* - 1 alone leaves at 96.4%
    'fill_w16_nb11_0p5bpppb': dict(fill_test(0.5), bands=11, cube_seed=2),
}
TESTS.update(FILL_TESTS)


# Three endmembers with sine spectra, mixed by abundances that vary smoothly over
# the scene: (amplitude, period in bands, phase, then x and y frequency and phase
# of the abundance).
MIXTURE_BASE = 6774
MIXTURE_ENDMEMBERS = ((11678, 115.072, 4.6875, 0.075, 5.74, 0.2325, 4.50),
                      (11329, 133.12, 2.90625, 0.23, 1.06, 0.135, 0.91),
                      (9772, 121.024, 3.8875, 0.155, 4.38, 0.2275, 0.68))
MIXTURE_NOISE = 8
MIXTURE_SATURATED = 3


def mixture_cube(seed, lines, width, bands):
    """The mixture with uniform noise in [-8, 8], one column of one band stuck at
    a constant and three pixels at 65535 in every band, placed from the seed."""
    rng = np.random.default_rng(seed)
    y, x, b = np.meshgrid(np.arange(lines), np.arange(width), np.arange(bands), indexing='ij')
    abundances = [1.2 + np.sin(fx * x + px) * np.cos(fy * y + py)
                  for _, _, _, fx, px, fy, py in MIXTURE_ENDMEMBERS]
    total = sum(abundances)
    data = np.full(y.shape, float(MIXTURE_BASE))
    for a, (amp, period, phase, *_) in zip(abundances, MIXTURE_ENDMEMBERS):
        data += a / total * amp * (1 + np.sin(2 * np.pi * b / period + phase))
    data += rng.integers(-MIXTURE_NOISE, MIXTURE_NOISE + 1, data.shape)
    data = np.clip(np.rint(data), 0, 65535).astype(np.uint16)

    column, band = rng.integers(width), rng.integers(bands)
    data[:, column, band] = rng.integers(MIXTURE_BASE, 65535)
    for _ in range(MIXTURE_SATURATED):
        data[rng.integers(lines), rng.integers(width), :] = 65535
    return data


# Fill on the mixture, at the table's cap for the budget. These segments stop on
# their caps without a group cut by the allocation, so the fill is checked on
# every segment whose whole code, at the largest cap, is above its budget.
def mixture_fill_test(width, bands, bpppb):
    return dict(fill_test(bpppb), width=width, bands=bands, cube='mixture', fill_rule='over')


def over_budget(data, config):
    """Bit k set when segment k coded at the largest cap exceeds the budget."""
    whole = dataclasses.replace(config, bin_cap=rate_cap.LARGEST_CAP, budget=1 << 24,
                                ring_size=None)
    mask = 0
    for number, part in enumerate(segment.split_segments(data)):
        if len(segment.encode_segment(part, whole, number).packet) > config.budget:
            mask |= 1 << number
    return mask


# The W 8 runs take the first cube seed whose segment misses 97% in the model,
# because at seed 1 both fill more than 98%.
MIXTURE_FILL_TESTS = {
    'fill_mixture_w16_nb32_2bpppb': mixture_fill_test(16, 32, 2.0),
    'fill_mixture_w16_nb32_1bpppb': mixture_fill_test(16, 32, 1.0),
    'fill_mixture_w8_nb16_0p5bpppb': dict(mixture_fill_test(8, 16, 0.5), cube_seed=4),
    'fill_mixture_w8_nb24_1bpppb': dict(mixture_fill_test(8, 24, 1.0), cube_seed=7),
}
TESTS.update(MIXTURE_FILL_TESTS)


# target 4 again at the bin cap the rule gives for 1.0 bpppb
def rule_cap_accuracy_tests():
    cap = rate_cap.rule_cap(1.0)
    return {name + '_rule_cap': dict(TESTS[name], bin_cap=cap)
            for name in ('accuracy_seed7', 'accuracy_seed8', 'accuracy_w64_seed7',
                         'accuracy_w64_seed8')}


TESTS.update(rule_cap_accuracy_tests())


# Segment buffer rows of PB = 4 or 8 bands with padding bands (NB 3, 5, 6, 7)
# and a second band block of one or two bands (NB 9, 10), at W 8, 24 and 40, each
# with a partial last segment closed by the line timeout. BIL ports are offered
# a little below W / (W + 8) samples a clock, the staging rate at odd multiples of
# 8 (W 8 at a quarter beat a clock).
BIL_GAPS = {8: 78, 24: 65, 40: 62}
STRIP_CASES = (
    # NB, W, Lxy, order, lines, lossy
    (3, 8, 1, 'bip', 69, False),
    (3, 24, 2, 'bil', 77, True),
    (3, 40, 3, 'bip', 101, False),
    (5, 8, 2, 'bil', 65, False),
    (5, 24, 3, 'bip', 127, True),
    (5, 40, 1, 'bil', 84, False),
    (6, 8, 3, 'bip', 73, True),
    (6, 24, 1, 'bil', 94, False),
    (6, 40, 2, 'bip', 66, False),
    (7, 8, 1, 'bil', 108, True),
    (7, 24, 2, 'bip', 71, False),
    (7, 40, 3, 'bil', 79, False),
    (9, 8, 2, 'bip', 3, False),
    (9, 24, 3, 'bil', 114, False),
    (9, 40, 1, 'bip', 75, True),
    (10, 8, 3, 'bil', 89, False),
    (10, 24, 1, 'bip', 70, False),
    (10, 40, 2, 'bil', 97, True),
    (3, 8, 2, 'bil', 66, True),
    (3, 24, 3, 'bip', 90, False),
    (3, 40, 1, 'bil', 72, False),
    (5, 8, 3, 'bip', 123, False),
    (5, 24, 1, 'bil', 68, False),
    (5, 40, 2, 'bip', 80, True),
    (6, 8, 1, 'bil', 100, False),
    (6, 24, 2, 'bip', 65, True),
    (6, 40, 3, 'bil', 119, False),
    (7, 8, 2, 'bip', 86, False),
    (7, 24, 3, 'bil', 74, True),
    (7, 40, 1, 'bip', 67, False),
    (9, 8, 3, 'bil', 111, True),
    (9, 24, 1, 'bip', 83, False),
    (9, 40, 2, 'bil', 70, False),
    (10, 8, 1, 'bip', 112, True),
    (10, 24, 2, 'bil', 76, False),
    (10, 40, 3, 'bip', 5, False),
)


def strip_test(bands, width, lxy, order, lines, lossy):
    spec = dict(lines=lines, width=width, bands=bands, lxy=lxy, lossless=not lossy,
                order=order)
    if lossy:
        spec.update(filter='97', bpppb=2.0)
    if order == 'bil':
        spec['gap'] = BIL_GAPS[width]
    return spec


TESTS.update({'strip_nb%d_w%d_lxy%d_%s' % case[:4]: strip_test(*case) for case in STRIP_CASES})

# Three whole segments and a partial one at one sample a clock (BIP) or just under
# the staging rate (BIL), 9/7 at 2.0 bpppb and the table's BIN_CAP, so that every
# segment after the first two must find a slot freed in time.
STRIP_RATE_CASES = (
    (3, 40, 3, 'bip', 242),
    (5, 24, 3, 'bip', 213),
    (9, 24, 1, 'bil', 232),
    (10, 40, 2, 'bip', 201),
)
TESTS.update({
    'strip_rate_nb%d_w%d_lxy%d_%s' % case[:4]: dict(
        strip_test(*case, True), bin_cap=0x020, gap=50 if case[3] == 'bip' else BIL_GAPS[case[1]])
    for case in STRIP_RATE_CASES})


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
                     bin_cap=spec.get('bin_cap') or (0x100 if spec['lossless'] else 0x080),
                     sat_level=65535,
                     stuck_band=0, context=0, ring_size=RING_SIZE)


def stimulus_cube(spec, seed):
    config = make_config(spec)
    if spec.get('cube') == 'mixture':
        return mixture_cube(spec.get('cube_seed', seed), spec['lines'], spec['width'],
                            spec['bands'])
    if spec.get('cube') == 'worst':
        data, _ = cube.worst_case(config.width, config.bands, config.ls, config.lxy,
                                  config.filter, spec['lines'])
        return data
    data = cube.generate(spec.get('cube_seed', seed), spec['lines'], spec['width'],
                         spec['bands'], zero=spec.get('zero', False),
                         **spec.get('cube_args', {}))
    if spec.get('short'):
        data = fill_short_lines(data, spec['short'])
    return data


def write_test(out, name, spec, seed):
    os.makedirs(out, exist_ok=True)
    config = make_config(spec)
    data = stimulus_cube(spec, seed)
    results = cli.encode_cube(data, config, partial_flags=pk.FLAG_DROPOUT,
                              tail=spec.get('tail', 0))
    samples = data.size

    order = spec.get('order', 'bip')
    for number in sorted({line // 64 for line, _ in spec.get('short', ())}):
        part = segment.split_segments(data)[number]
        flags = pk.FLAG_SHORT_LINE | (pk.FLAG_DROPOUT if part.shape[0] < 64 else 0)
        results[number] = segment.encode_segment(part, config, number, flags)

    if order == 'bil':
        beats = bil_beats(data, spec.get('tail', 0), spec.get('short', ()))
    else:
        beats = cli.sensor_beats(data, spec.get('tail', 0))
    with open(os.path.join(out, 'sensor_0.hex'), 'w') as handle:
        for tuser, tdata in beats:
            handle.write('%x %08x\n' % (tuser, tdata))
    with open(os.path.join(out, 'packets_0.hex'), 'w') as handle:
        for result in results:
            cli.write_packet_hex(handle, result.packet)

    # work region and ring first, then the model's setup, which enables last
    base = 0x100
    work = WORK_BASE
    ring = RING_BASE
    writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32),
              (0x18, work_needed(config, order)),
              (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, RING_SIZE)]
    writes += register_writes(config, order)
    with open(os.path.join(out, 'regs_0.txt'), 'w') as handle:
        if 'lanes' in spec:
            handle.write('%04x %08x\n' % (REG_CTRL, spec['lanes'] << 8))
        for offset, value in writes:
            handle.write('%04x %08x\n' % (base + offset, value))

    # one line per key: the bench reads them with %s %h
    settings = dict(packets=len(results), beats=samples // 2, samples=samples,
                    budget=config.budget, work_needed=work_needed(config, order),
                    ring_base_lo=ring & 0xFFFFFFFF, ring_base_hi=ring >> 32,
                    ring_size=RING_SIZE, line_timeout=spec.get('line_timeout', LINE_TIMEOUT),
                    gap=spec.get('gap', 0), reset=int(spec.get('reset', False)),
                    watchdog=spec.get('watchdog', 1_200_000 if spec.get('reset') else 600_000))
    settings.update(slot_settings(config, order, 0, work))
    settings.update(spec.get('settings', {}))
    if 'fill' in spec.get('checks', ()):
        settings.update(fill_settings(data, config))
        if spec.get('fill_rule') == 'over':
            settings.update(fill_cut=over_budget(data, config), fill_over=1)
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    sizes = ' '.join(str(len(r.packet)) for r in results)
    return '%-20s %3d lines  W %d NB %2d  budget %6d  packets %s%s' % (
        name, spec['lines'], spec['width'], spec['bands'], config.budget, sizes,
        '  (BIL)' if order == 'bil' else '')


# Four-stream tests. Each stream is one port's shape and mode; a test offers all
# four at once, at rates in proportion to their samples that add up to its load
# in samples per clock, and compares every packet with the model.
def shape(width, bands, segments=4, lossless=False, bpppb=2.0, weight=1):
    return dict(width=width, bands=bands, segments=segments, lossless=lossless,
                filter='53' if lossless else '97', bpppb=None if lossless else bpppb,
                weight=weight)


def target_streams(lossless, thermal_bands=3):
    # context camera, thermal, two spectrometers, scaled down for CI; weights in
    # proportion to the samples, and more for the camera, whose single band costs
    # vdwt twice the cycles a sample
    return [shape(64, 1, lossless=lossless, weight=6),
            shape(32, thermal_bands, lossless=lossless, weight=8),
            shape(16, 32, lossless=lossless, weight=32),
            shape(32, 16, lossless=lossless, weight=32)]


# the fault-free streams every fault test is measured against; eight segments a
# stream let a lasting fault reach its steady state, and let a full ring back the
# thermal stream up into its input
FAULT_SEGMENTS = 8
FAULT_STREAMS = [shape(32, 1, segments=FAULT_SEGMENTS, weight=1),
                 shape(16, 3, segments=FAULT_SEGMENTS, weight=4),
                 shape(16, 16, segments=FAULT_SEGMENTS, weight=8),
                 shape(16, 16, segments=FAULT_SEGMENTS, lossless=True, weight=8)]

# two segments a stream are transformed with the lanes off, so that every
# context has 256 groups waiting when they start
FAIR_STREAMS = [shape(128, 8, segments=2, weight=4),
                shape(128, 8, segments=2, weight=2),
                shape(128, 8, segments=2, weight=1),
                shape(128, 8, segments=2, lossless=True, weight=1)]

def bil(spec):
    return dict(spec, order='bil')


# The target mix in strict share, with BIN_CAP set for 2.0 bpppb instead of 8
# bins a coefficient and weights in proportion to the samples. With seed 1 the
# model's packets fill 99.1% or more of every budget at 2.0 bins a coefficient and
# less than 80% at 1.5. The generator stops on a cap whose packets fall below 97%.
RATE_CAP = 0x020
RATE_FILL = 0.97
RATE_STREAMS = [dict(shape(64, 1, segments=6, weight=4), bin_cap=RATE_CAP),
                dict(shape(32, 4, segments=6, weight=8), bin_cap=RATE_CAP),
                dict(shape(16, 32, segments=6, weight=32), bin_cap=RATE_CAP),
                dict(shape(32, 16, segments=6, weight=32), bin_cap=RATE_CAP)]

# ports 2 and 3 of the target mix in BIL, and ports 1 and 2 of the lossless mix
BIL_TARGET_STREAMS = [bil(spec) if c in (2, 3) else spec
                      for c, spec in enumerate(target_streams(False, thermal_bands=4))]
BIL_LOSSLESS_STREAMS = [bil(spec) if c in (1, 2) else spec
                        for c, spec in enumerate(target_streams(True))]

FAULT_KINDS = {'saturated': 1, 'noise': 2, 'dropout': 3, 'unread_ring': 4, 'reset': 5,
               'line_segments': 6}

# The throughput tests run in lending mode, where an idle lane or vdwt serves any
# context; the fault tests and the share run keep the strict-share reset value.
STREAM_TESTS = {
    'streams_97_2bpppb': dict(streams=target_streams(False, thermal_bands=4), load=1.0,
                              lending=True),
    'streams_97_2bpppb_nb3': dict(streams=target_streams(False), load=1.0, lending=True),
    'streams_53_lossless': dict(streams=target_streams(True), load=0.5, lending=True),
    'streams_fair_share': dict(streams=FAIR_STREAMS, load=1.0, backlog=2),
    # the fault-free run alone, whose latencies the fault tests can take in place of their own
    'streams_fault_free': dict(streams=FAULT_STREAMS, load=0.5),
    'streams_fault_saturated': dict(streams=FAULT_STREAMS, load=0.5,
                                    fault=dict(ctx=2, kind='saturated')),
    'streams_fault_noise': dict(streams=FAULT_STREAMS, load=0.5,
                                fault=dict(ctx=2, kind='noise')),
    'streams_fault_dropout': dict(streams=FAULT_STREAMS, load=0.5,
                                  fault=dict(ctx=2, kind='dropout', segment=1, line=20)),
    'streams_fault_unread_ring': dict(streams=FAULT_STREAMS, load=0.5,
                                      fault=dict(ctx=1, kind='unread_ring')),
    'streams_fault_reset': dict(streams=FAULT_STREAMS, load=0.5,
                                fault=dict(ctx=2, kind='reset', segment=2, line=4)),
    'streams_fault_line_segments': dict(streams=FAULT_STREAMS, load=0.5,
                                        fault=dict(ctx=2, kind='line_segments')),
    'streams_97_2bpppb_bil': dict(streams=BIL_TARGET_STREAMS, load=1.0, lending=True),
    'streams_53_lossless_bil': dict(streams=BIL_LOSSLESS_STREAMS, load=0.5, lending=True),
    # Weights 4:8:32:32 are not the rule's 12:17:63:64 (lane cycles a clock of
    # 0.158, 0.237, 0.855 and 0.868), so port 0 may fall behind its input and drop
    # segments whole for want of a slot. Which ones depends on timing, so the bench
    # allows any drop of it from segment 2 on. The twin at the rule's weights must
    # drop nothing.
    'streams_97_2bpppb_rate_cap': dict(streams=RATE_STREAMS, load=1.0, may_drop=(0,)),
    'streams_97_2bpppb_rate_cap_rule': dict(streams=RATE_STREAMS, load=1.0, rule_weights=True),
    'streams_97_2bpppb_rate_cap_lending': dict(streams=RATE_STREAMS, load=1.0, lending=True),
}


# Slot runs: legal rates and weights at which no segment may be dropped. They
# check drops and packets, not the fill, so the fill gate is off.
SLOT_CAP = 0x01F
SLOT_MEMORY = (100, 115)
STREAM_TESTS.update({
    'streams_w16_nb2_full_rate': dict(
        streams=[dict(shape(16, 2, segments=5), ls=1, lxy=3, bin_cap=SLOT_CAP, rate=1.0)],
        load=1.0, memory=SLOT_MEMORY),
    'streams_w8_beside_w64': dict(
        streams=[dict(shape(64, 8, segments=2, weight=64), ls=2, lxy=3, bin_cap=SLOT_CAP,
                      rate=0.875),
                 dict(shape(8, 1, segments=18, weight=13), ls=0, lxy=3, bin_cap=SLOT_CAP,
                      rate=0.125)],
        load=1.0, memory=SLOT_MEMORY, fill_gate=False),
})

# Use case 3 on four equal streams of W 16 and NB 2 at an eighth of a sample a
# clock each, strict share, memory at a fixed 100 clocks. Port 2 cuts its input
# into segments of three lines, or port 1 is RESET after beat 500 of its
# segment 0, about 8,000 clocks after its first beat.
ISOLATION_STREAMS = [dict(shape(16, 2, segments=2), ls=1, lxy=2, bin_cap=SLOT_CAP)] * 4
STREAM_TESTS.update({
    'streams_isolation_free': dict(streams=ISOLATION_STREAMS, load=0.5, memory=(100, 100)),
    'streams_isolation_three_line_segments': dict(
        streams=ISOLATION_STREAMS, load=0.5, memory=(100, 100),
        fault=dict(ctx=2, kind='line_segments', lines=3)),
    'streams_isolation_reset': dict(
        streams=ISOLATION_STREAMS, load=0.5, memory=(100, 100),
        fault=dict(ctx=1, kind='reset', segment=0, beat=500)),
    'streams_isolation_three_line_ctx1': dict(
        streams=ISOLATION_STREAMS, load=0.5, memory=(100, 100),
        fault=dict(ctx=1, kind='line_segments', lines=3)),
})


# Sustained runs: four streams of NB 1, 4, 16 and 32 that send for twelve
# segments each at their share of the load, lossy ones at the bin cap of the
# rule for their budget and every weight by the weight rule. The bench checks
# that each stream's packets keep pace with its input after the first segments.
SUSTAINED_SEGMENTS = 12
SUSTAINED_SHAPES = ((32, 1), (16, 4), (8, 16), (8, 32))
SUSTAINED_WEIGHT_TOP = 64

# the large run reaches W 256 and NB 64 and is not part of make test
LARGE_SUSTAINED_SHAPES = ((256, 1), (128, 4), (32, 16), (16, 64))


def sustained_streams(lossless, bpppb=2.0, shapes=SUSTAINED_SHAPES):
    cap = None if lossless else rate_cap.rule_cap(bpppb)
    return [dict(shape(width, bands, segments=SUSTAINED_SEGMENTS, lossless=lossless,
                       bpppb=bpppb), bin_cap=cap)
            for width, bands in shapes]


SUSTAINED_TESTS = {
    'streams_sustained': dict(streams=sustained_streams(False), load=1.0, sustained=True),
    'streams_sustained_lending': dict(streams=sustained_streams(False), load=1.0, lending=True,
                                      sustained=True),
    'streams_sustained_lossless': dict(streams=sustained_streams(True), load=0.5,
                                       sustained=True),
    'streams_97_large': dict(streams=sustained_streams(False, shapes=LARGE_SUSTAINED_SHAPES),
                             load=1.0, sustained=True),
}
STREAM_TESTS.update(SUSTAINED_TESTS)


def rule_weights(test, seed):
    """Weights in proportion to each stream's lane cycles a second at its rate, the
    lane cycles of a sample taken from the model's bins on the stream's first segment."""
    cubes = stream_cubes(test, seed)
    total = sum(data.size for data in cubes)
    demand = []
    for c, (spec, data) in enumerate(zip(test['streams'], cubes)):
        config = stream_config(spec, c, None)
        demand.append(data.size / total * rate_cap.lane_cycles_a_sample(data[:64], config))
    return [max(1, round(SUSTAINED_WEIGHT_TOP * d / max(demand))) for d in demand], demand


def write_rule_weight_test(out, name, test, seed):
    weights, demand = rule_weights(test, seed)
    test = dict(test, streams=[dict(spec, weight=weight)
                               for spec, weight in zip(test['streams'], weights)])
    text = write_stream_test(out, name, test, seed)
    if test.get('sustained'):
        with open(os.path.join(out, 'settings.txt'), 'a') as handle:
            handle.write('sustained %x\n' % SUSTAINED_SEGMENTS)
    return '%s\n  weights by the rule %s, from %s lane cycles a clock at the offered rates' % (
        text, ':'.join(map(str, weights)), ' '.join('%.3f' % (test['load'] * d)
                                                    for d in demand))


def stream_config(spec, ctx, ring_size):
    width, bands = spec['width'], spec['bands']
    if spec['lossless']:
        budget = 4 * 64 * width * bands
    else:
        budget = int(spec['bpppb'] * 64 * width * bands / 8)
    return pk.Config(width=width, bands=bands, ls=spec.get('ls', min(3, legal_levels(bands))),
                     lxy=spec.get('lxy', 3), filter=spec['filter'], lossless=spec['lossless'],
                     budget=budget,
                     bin_cap=spec.get('bin_cap') or (0x100 if spec['lossless'] else 0x080),
                     sat_level=65535, stuck_band=0, context=ctx, ring_size=ring_size)


def beats_of(data, segment_lines=0):
    beats = cli.sensor_beats(data)
    if segment_lines:
        # a start of segment every segment_lines lines and on no other line
        per_segment = segment_lines * data.shape[1] * data.shape[2] // 2
        beats = [(3 if i % per_segment == 0 else tuser & 1, tdata)
                 for i, (tuser, tdata) in enumerate(beats)]
    return beats


def write_beats(path, beats):
    with open(path, 'w') as handle:
        for tuser, tdata in beats:
            handle.write('%x %08x\n' % (tuser, tdata))


def write_packets(path, packets):
    with open(path, 'w') as handle:
        for data in packets:
            cli.write_packet_hex(handle, data)


def padded(size):
    return -(-size // 32) * 32


def ring_holds(size, budget, packets, slack):
    used, held = 0, 0
    for data in packets:
        free = size - slack - used
        if (used and free < budget + 32) or padded(len(data)) > size - 32 - used:
            break
        used += padded(len(data))
        held += 1
    return held


def unread_ring(budget, packets):
    """Smallest ring that holds exactly two packets and refuses the third
    allocation, whether or not the room rule counts the ring's last 32 bytes."""
    for size in range(512, 1 << 24, 256):
        if ring_holds(size, budget, packets, 32) == ring_holds(size, budget, packets, 0) == 2:
            return size, 2
    raise ValueError('no ring size holds two packets')


def fault_stream(kind, fault, data, config, seed):
    """Beats and expected packets of the faulty stream, the beat where the sensor
    pauses (or -1) and whether its packets are matched loosely."""
    lines, width, bands = data.shape
    per_line = width * bands // 2
    pause = -1
    loose = False
    if kind == 'saturated':
        data = np.full(data.shape, 65535, dtype=np.uint16)
    elif kind == 'noise':
        rng = np.random.default_rng(seed + 1000)
        data = rng.integers(0, 65536, data.shape, dtype=np.uint16)
        loose = True
    if kind in ('saturated', 'noise', 'unread_ring'):
        packets = [r.packet for r in cli.encode_cube(data, config)]
        return beats_of(data), packets, pause, loose
    if kind == 'line_segments':
        step = fault.get('lines', 1)
        packets = [segment.encode_segment(data[y:y + step], config, y // step,
                                          pk.FLAG_DROPOUT).packet
                   for y in range(0, lines, step)]
        return beats_of(data, segment_lines=step), packets, pause, True

    # dropout and reset: the rest of one segment never arrives
    first = 64 * fault['segment']
    pause = first * per_line + (fault['beat'] if 'beat' in fault else fault['line'] * per_line)
    beats = beats_of(data)
    beats = beats[:pause] + beats[(first + 64) * per_line:]
    packets = []
    for number, part in enumerate(segment.split_segments(data)):
        if number == fault['segment']:
            if kind == 'dropout':
                part = part[:fault['line']]
                flags = pk.FLAG_DROPOUT
            else:
                part = part[:0]
                flags = pk.FLAG_RESET
            packets.append(segment.encode_segment(part, config, number, flags).packet)
        else:
            packets.append(segment.encode_segment(part, config, number).packet)
    return beats, packets, pause, loose


def worst_cost(config):
    """W_c of the lane dispatch rule, in lane cycles."""
    full = 4096 * config.bands
    cost = full if config.lossless else min(full, 8 * config.bin_cap * config.bands)
    return max(256, cost)


def stream_cubes(test, seed):
    return [cube.generate(seed + 17 * c, 64 * spec['segments'], spec['width'], spec['bands'])
            for c, spec in enumerate(test['streams'])]


def write_stream_test(out, name, test, seed):
    os.makedirs(out, exist_ok=True)
    streams = test['streams']
    fault = test.get('fault')
    kind = fault['kind'] if fault else None
    load = test['load']
    settings = dict(streams=4, load=int(load * 65536), line_timeout=LINE_TIMEOUT,
                    fault=FAULT_KINDS.get(kind, 0), fault_ctx=fault['ctx'] if fault else 0,
                    backlog=test.get('backlog', 0), gap=0, reset=0,
                    lending=int(test.get('lending', False)))
    if test.get('backlog'):
        settings['backlog_groups'] = test['backlog'] * 8 * streams[0]['width'] // 8
        settings['backlog_settle'] = 70_000
    if test.get('memory'):
        settings['mem_latency_low'], settings['mem_latency_high'] = test['memory']
    for c in range(len(streams), 4):
        settings['active_%d' % c] = 0
    cubes = stream_cubes(test, seed)
    total = sum(data.size for data in cubes)
    longest = 0
    text = []
    for c, (spec, data) in enumerate(zip(streams, cubes)):
        config = stream_config(spec, c, None)
        results = cli.encode_cube(data, config)
        largest = max(len(r.packet) for r in results)
        ring_size = max(RING_SIZE, -(-4 * (max(largest, config.budget) + 64) // 4096) * 4096)
        faulty = fault is not None and fault['ctx'] == c
        held = 0
        if kind == 'unread_ring' and faulty:
            ring_size, held = unread_ring(config.budget, [r.packet for r in results])
        config.ring_size = ring_size
        results = cli.encode_cube(data, config)
        packets = [r.packet for r in results]
        write_beats(os.path.join(out, 'sensor_%d.hex' % c), stream_beats(spec, data))
        write_packets(os.path.join(out, 'packets_%d.hex' % c), packets)
        fill = min(len(p) for p in packets) / config.budget
        if spec.get('bin_cap') and test.get('fill_gate', True) and fill < RATE_FILL:
            sys.exit('%s port %d: BIN_CAP %03x fills %.2f%% of the budget, below %.0f%%' % (
                name, c, config.bin_cap, 100 * fill, 100 * RATE_FILL))

        pause, loose = -1, False
        if faulty:
            beats, fault_packets, pause, loose = fault_stream(kind, fault, data, config, seed)
            if kind == 'unread_ring':
                fault_packets = fault_packets[:held]
            write_beats(os.path.join(out, 'fault_sensor_%d.hex' % c), beats)
            write_packets(os.path.join(out, 'fault_packets_%d.hex' % c), fault_packets)

        work = WORK_BASE + c * WORK_STRIDE
        ring = RING_BASE + c * RING_STRIDE
        order = spec.get('order', 'bip')
        writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32),
                  (0x18, work_needed(config, order)),
                  (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, ring_size)]
        for offset, value in register_writes(config, order):
            writes.append((offset, spec['weight'] if offset == cli.REG_WEIGHT else value))
        with open(os.path.join(out, 'regs_%d.txt' % c), 'w') as handle:
            for offset, value in writes:
                handle.write('%04x %08x\n' % (0x100 * (c + 1) + offset, value))

        rate = spec['rate'] / 2 if 'rate' in spec else load * data.size / total / 2
        longest = max(longest, data.size / 2 / rate)
        settings.update({
            'rate_%d' % c: int(rate * 65536), 'samples_%d' % c: data.size,
            'packets_%d' % c: len(packets), 'budget_%d' % c: config.budget,
            'work_needed_%d' % c: work_needed(config, order),
            'ring_base_lo_%d' % c: ring & 0xFFFFFFFF,
            'ring_base_hi_%d' % c: ring >> 32, 'ring_size_%d' % c: ring_size,
            'weight_%d' % c: spec['weight'], 'pause_beat_%d' % c: pause & 0xFFFFFFFF,
            'pause_cycles_%d' % c: LINE_TIMEOUT + 2000, 'loose_%d' % c: int(loose),
            'held_%d' % c: held, 'width_%d' % c: spec['width'],
            'bands_%d' % c: spec['bands'], 'worst_cost_%d' % c: worst_cost(config),
            'may_drop_%d' % c: int(c in test.get('may_drop', ()))})
        settings.update(slot_settings(config, order, c, work))
        text.append('  port %d: W %d NB %d%s %s, %d segments, weight %d, %.4f samples per clock,'
                    ' packets %s' % (c, spec['width'], spec['bands'],
                                     ' BIL' if order == 'bil' else '',
                                     '5/3 lossless' if spec['lossless'] else
                                     '9/7 %.1f bpppb' % spec['bpppb'], spec['segments'],
                                     spec['weight'], 2 * rate,
                                     ' '.join(str(len(p)) for p in packets)))
        if spec.get('bin_cap'):
            text.append('    BIN_CAP %03x (%.2f bins a coefficient), smallest packet %.2f%% of'
                        ' the %d-byte budget' % (config.bin_cap, config.bin_cap / 16,
                                                 100 * fill, config.budget))
    phases = 2 if fault else 1
    # coding may end well after the input when the lanes fall behind it
    tail = 3 * longest if test.get('lending') or test.get('sustained') else 400_000
    settings['watchdog'] = int(phases * (1.5 * longest + tail))
    if test.get('backlog'):
        # the lanes start after the input, and then code every group
        settings['watchdog'] += 2_500_000
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    return '%s: %d streams at %.2f samples per clock%s\n%s' % (
        name, len(streams), load, ', fault %s on port %d' % (kind, fault['ctx']) if fault else '',
        '\n'.join(text))


# Runs built like the random ones, with every setting fixed. In the first, a BIL
# port of W 32 and NB 8 sends its last segment at one beat a clock, so the
# segment closes part-way by an overrun, and its flagged packet is written to
# the ring after its OVERRUN entry is logged. Memory leaves half of its W, R and
# B cycles empty, because without stalls the staging keeps up with the port.
def draw_overrun_last_segment(seed):
    config = pk.Config(width=32, bands=8, ls=3, lxy=3, filter='53', lossless=True,
                       budget=4 * 64 * 32 * 8, progression='resolution', layers=1,
                       bin_cap=0x100, sat_level=65535, stuck_band=0, context=1)
    port = dict(config=config, order='bil', segments=2, tail_lines=0, tail_beats=0,
                budget_kind='large', event=None, short=[], paced=True, reader_delay=0,
                skew=1.0, ring='large', weight_factor=1.0, burst=1)
    port['sets'], port['changes'] = [config] * 2, []
    return dict(active=[1], lending=False, load=0.4,
                memory=dict(aw=0, w=50, ar=0, r=50, b=50), line_timeout=4000,
                ports={1: port}, controls=0)


gen_random.DIRECTED['bil_overrun_last_segment'] = draw_overrun_last_segment


# A context RESET or a disable swept across a start of segment on port 0, one
# offset a segment, while port 1 streams. Port 0 sends whole segments of W 8 and
# NB 1, and between two of them the first beat of a segment on its own, which
# meets the request. The segment numbers depend on which of those beats opened
# a segment, so the bench numbers the packets itself and compares the rest of
# each with the model's packet listed here. In reset_at_segment_start the
# offset is counted from the clock the RESET write is taken, not from the
# context's state.
RACE_OFFSETS = (-6, 6)
RACE_TESTS = {'open_race_reset': 'reset', 'open_race_disable': 'disable',
              'reset_at_segment_start': 'reset_write'}


def write_race_test(out, name, seed):
    os.makedirs(out, exist_ok=True)
    races = RACE_OFFSETS[1] - RACE_OFFSETS[0] + 1
    config = make_config(dict(width=8, bands=1, lossless=True))
    data = cube.generate(seed, 64 * (races + 1), 8, 1)
    whole = [r.packet for r in cli.encode_cube(data, config)]
    drained = segment.encode_segment(data[:0], config, 0, pk.FLAG_RESET).packet
    beats = []
    for number, start in enumerate(range(0, data.shape[0], 64)):
        segment_beats = cli.sensor_beats(data[start:start + 64])
        beats += segment_beats
        if number < races:
            beats.append(segment_beats[0])
    write_beats(os.path.join(out, 'sensor_0.hex'), beats)
    write_packets(os.path.join(out, 'packets_0.hex'), whole + [drained])

    other = stream_config(shape(8, 4, segments=6, lossless=True), 1, RING_SIZE)
    other_data = cube.generate(seed + 17, 64 * 6, 8, 4)
    other_packets = [r.packet for r in cli.encode_cube(other_data, other)]
    write_beats(os.path.join(out, 'sensor_1.hex'), cli.sensor_beats(other_data))
    write_packets(os.path.join(out, 'packets_1.hex'), other_packets)

    settings = dict(race=1, race_disable=int(RACE_TESTS[name] == 'disable'),
                    race_write=int(RACE_TESTS[name] == 'reset_write'),
                    race_first=RACE_OFFSETS[0] & 0xFFFFFFFF, race_count=races,
                    race_beats=64 * 4, line_timeout=LINE_TIMEOUT, gap=85,
                    watchdog=6_000_000)
    for c, (port_config, port_data) in enumerate(((config, data), (other, other_data))):
        work = WORK_BASE + c * WORK_STRIDE
        ring = RING_BASE + c * RING_STRIDE
        writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32),
                  (0x18, work_needed(port_config)),
                  (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, RING_SIZE)]
        writes += register_writes(port_config)
        with open(os.path.join(out, 'regs_%d.txt' % c), 'w') as handle:
            for offset, value in writes:
                handle.write('%04x %08x\n' % (0x100 * (c + 1) + offset, value))
        settings.update({'work_needed_%d' % c: work_needed(port_config),
                         'ring_base_lo_%d' % c: ring & 0xFFFFFFFF,
                         'ring_base_hi_%d' % c: ring >> 32, 'ring_size_%d' % c: RING_SIZE})
        settings.update(slot_settings(port_config, 'bip', c, work))
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    return '%s: port 0 W 8 NB 1, %d segments with a %s at offsets %d to %d around the next ' \
        'start of segment; port 1 W 8 NB 4, 6 segments, packets %s' % (
            name, races + 1, RACE_TESTS[name], RACE_OFFSETS[0], RACE_OFFSETS[1],
            ' '.join(str(len(p)) for p in other_packets))


# Bounded drains. Port 0 (W 8, NB 1, 5/3 lossless, a budget of 4 bytes a sample)
# writes segment 0 into its empty ring, and its software never reads the ring.
# Segment 1 is then coded but waits for ring room for its whole budget, and a
# RESET comes halfway through segment 2, so the drain has packet 1 and the
# header-only packet of segment 2 to write. The ring is sized from the model's
# packets: unread leaves less room than packet 1 needs, header_room leaves
# exactly 32 bytes for the header-only packet, and short leaves none. RING_SIZE
# counts in 256 bytes, so the cube seed is the first from the run's seed whose
# packets give a legal size. Port 1 streams as in the open race tests.
DRAIN_TESTS = {'drain_ring_unread': 'unread', 'drain_ring_header_room': 'header_room',
               'drain_ring_short': 'short'}
DRAIN_SEGMENTS = 3
DRAIN_UNREAD_RING = 1024


def drain_ring(kind, lengths):
    """RING_SIZE of a drain test for these packet lengths, or None."""
    first, second = padded(lengths[0]), padded(lengths[1])
    if kind == 'unread':
        size = DRAIN_UNREAD_RING
        fits = first <= size - 32 and second > size - 32 - first
        return size if fits else None
    size = 32 + first + second + (32 if kind == 'header_room' else 0)
    return size if size % 256 == 0 and size >= 512 else None


def write_drain_test(out, name, seed):
    os.makedirs(out, exist_ok=True)
    kind = DRAIN_TESTS[name]
    config = make_config(dict(width=8, bands=1, lossless=True))
    for cube_seed in range(seed, seed + 256):
        data = cube.generate(cube_seed, 64 * DRAIN_SEGMENTS, 8, 1)
        whole = [r.packet for r in cli.encode_cube(data, config)]
        ring_size = drain_ring(kind, [len(p) for p in whole])
        if ring_size:
            break
    else:
        sys.exit('%s: no cube seed from %d gives a legal ring size' % (name, seed))
    if ring_size - 32 - padded(len(whole[0])) >= config.budget + 32:
        sys.exit('%s: a ring of %d bytes has room for the budget after packet 0' % (
            name, ring_size))
    drained = segment.encode_segment(data[:0], config, 2, pk.FLAG_RESET).packet
    write_beats(os.path.join(out, 'sensor_0.hex'), cli.sensor_beats(data))
    write_packets(os.path.join(out, 'packets_0.hex'), whole[:2] + [drained])

    other = stream_config(shape(8, 4, segments=6, lossless=True), 1, RING_SIZE)
    other_data = cube.generate(seed + 17, 64 * 6, 8, 4)
    other_packets = [r.packet for r in cli.encode_cube(other_data, other)]
    write_beats(os.path.join(out, 'sensor_1.hex'), cli.sensor_beats(other_data))
    write_packets(os.path.join(out, 'packets_1.hex'), other_packets)

    settings = dict(drain=1, drain_kind=list(DRAIN_TESTS.values()).index(kind),
                    drain_beats=64 * 4, line_timeout=LINE_TIMEOUT, gap=85, watchdog=3_000_000,
                    cube_seed=cube_seed)
    for c, (port_config, size) in enumerate(((config, ring_size), (other, RING_SIZE))):
        work = WORK_BASE + c * WORK_STRIDE
        ring = RING_BASE + c * RING_STRIDE
        writes = [(0x10, work & 0xFFFFFFFF), (0x14, work >> 32),
                  (0x18, work_needed(port_config)),
                  (0x1C, ring & 0xFFFFFFFF), (0x20, ring >> 32), (0x24, size)]
        writes += register_writes(port_config)
        with open(os.path.join(out, 'regs_%d.txt' % c), 'w') as handle:
            for offset, value in writes:
                handle.write('%04x %08x\n' % (0x100 * (c + 1) + offset, value))
        settings.update({'work_needed_%d' % c: work_needed(port_config),
                         'ring_base_lo_%d' % c: ring & 0xFFFFFFFF,
                         'ring_base_hi_%d' % c: ring >> 32, 'ring_size_%d' % c: size})
        settings.update(slot_settings(port_config, 'bip', c, work))
    with open(os.path.join(out, 'settings.txt'), 'w') as handle:
        for key, value in settings.items():
            handle.write('%s %x\n' % (key, value))
    return '%s: port 0 W 8 NB 1, cube seed %d, packets %s, ring %d bytes, RESET in segment 2; ' \
        'port 1 W 8 NB 4, 6 segments, packets %s' % (
            name, cube_seed, ' '.join(str(len(p)) for p in whole), ring_size,
            ' '.join(str(len(p)) for p in other_packets))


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
    for name, test in STREAM_TESTS.items():
        # the large run is generated only when asked for by name
        if (wanted and name not in wanted) or (not wanted and name == 'streams_97_large'):
            continue
        write = write_rule_weight_test if test.get('rule_weights') or test.get('sustained') \
            else write_stream_test
        print(write(os.path.join(args.out, name), name, test, args.seed))
    for name in RACE_TESTS:
        if not wanted or name in wanted:
            print(write_race_test(os.path.join(args.out, name), name, args.seed))
    for name in DRAIN_TESTS:
        if not wanted or name in wanted:
            print(write_drain_test(os.path.join(args.out, name), name, args.seed))
    for name in gen_control.CONTROL_TESTS:
        if not wanted or name in wanted:
            print(gen_control.write_control_test(os.path.join(args.out, name), name, args.seed))
    # the random run draws its settings from the seed, and is generated only when asked for
    for name in wanted:
        if name == 'random' or name in gen_random.DIRECTED:
            print(gen_random.write_random_test(os.path.join(args.out, name), name, args.seed))


if __name__ == '__main__':
    main()
