"""Lossy resolution-order prefixes decode the classes they hold as the whole packet does."""

import numpy as np
import pytest

from ith_model import cube
from ith_model import packet as pk
from ith_model import segment as S
from ith_model import transform as T
from ith_model.rate_cap import RULE
from ith_model.tree import group_tree, legal_levels

# The cut is taken from the packet alone, as a ground station would: header and
# group table as they are, then the portions in the order of the specification
# (ROI tier, then class, then group index), each L_r bytes from the table.


def portion_sizes(packet):
    """(tier, class, bytes) of every portion in packet order."""
    header = pk.unpack_header(packet)
    config = header.config()
    tree = group_tree(config.bands, config.ls, config.lxy)
    groups = (T.coded_rows(header.lines) // 8) * (config.width // 8)
    table = packet[pk.HEADER_BYTES:pk.HEADER_BYTES + header.table_bytes]
    _, _, lengths = pk.read_table(tree, config, table, groups)
    inside = [g for g in range(groups) if pk.in_roi(config, g)]
    outside = [g for g in range(groups) if not pk.in_roi(config, g)]
    sizes = []
    for tier, members in enumerate(m for m in (inside, outside) if m):
        for r in range(tree.classes):
            for g in members:
                if lengths[g] is not None:
                    sizes.append((tier, r, lengths[g][r]))
    return header, config, tree, groups, sizes


def prefix_differences(packet):
    """For every tier t and class r, decode the prefix that ends after the portions
    of classes 0..r of tier t and count the coefficients it decodes otherwise than
    the whole packet: classes 0..r of tier t and every class of the earlier tiers.
    Also counts coefficients of the other classes that are neither absent nor equal
    to the whole decode. Returns a list of (tier, r, bytes, differ, stray)."""
    header, config, tree, groups, sizes = portion_sizes(packet)
    start = pk.HEADER_BYTES + header.table_bytes
    assert start + sum(size for _, _, size in sizes) == len(packet)
    _, whole, _ = S.decode_packet(packet)
    want = T.groups(whole, config.lxy).reshape(groups, -1)
    inside = np.array([pk.in_roi(config, g) for g in range(groups)])
    tier_of = np.where(inside, 0, 1 if inside.any() else 0)
    results = []
    for tier in sorted({t for t, _, _ in sizes}):
        for r in range(tree.classes):
            end = start + sum(size for t, k, size in sizes if t < tier or (t == tier and k <= r))
            _, mallat, _ = S.decode_packet(packet[:end])
            got = T.groups(mallat, config.lxy).reshape(groups, -1)
            held = (tier_of[:, None] < tier) | ((tier_of[:, None] == tier) &
                                                (tree.klass[None, :] <= r))
            differ = int(np.count_nonzero(held & (got != want)))
            stray = int(np.count_nonzero(~held & (got != 0) & (got != want)))
            results.append((tier, r, end, differ, stray))
    return results


def lossy(width, bands, ls, lxy, bpppb, cap, lines=64, roi=None):
    return pk.Config(width=width, bands=bands, ls=ls, lxy=lxy, filter='97', lossless=False,
                     budget=int(bpppb * lines * width * bands / 8), bin_cap=cap, roi=roi)


def check(seed, lines, config):
    data = cube.generate(seed, lines, config.width, config.bands)
    packet = S.encode_segment(data, config).packet
    assert not pk.unpack_header(packet).flags & pk.FLAG_STUB
    results = prefix_differences(packet)
    wrong = [(tier, r, end, differ, stray) for tier, r, end, differ, stray in results
             if differ or stray]
    assert not wrong, 'of %d bytes, prefixes (tier, last class, bytes, coefficients of the ' \
        'held classes that differ, stray finer coefficients): %s' % (len(packet), wrong)


# the case of the report: W 16, NB 8, Ls 2, Lxy 2, 2.0 bpppb, BIN_CAP 0x01F, 64 lines
@pytest.mark.parametrize('seed', [1, 2, 3])
def test_w16_nb8_ls2_lxy2(seed):
    check(seed, 64, lossy(16, 8, 2, 2, 2.0, 0x01F))


# every BIN_CAP of the table at its own budget and at the budgets next to it
@pytest.mark.parametrize('bpppb', sorted(RULE))
@pytest.mark.parametrize('cap', sorted(RULE.values()))
def test_table_caps(bpppb, cap):
    check(4, 64, lossy(16, 8, 2, 2, bpppb, cap))


# caps small enough that the cap closes chunk 0 or a chunk of its first bitplane
@pytest.mark.parametrize('cap', [0x000, 0x001, 0x002, 0x003, 0x005])
@pytest.mark.parametrize('bpppb', [0.5, 2.0, 8.0])
def test_small_caps(cap, bpppb):
    check(5, 64, lossy(16, 8, 2, 2, bpppb, cap))


# level counts from 0 to their largest, odd band counts that are not powers of two
@pytest.mark.parametrize('bands', [1, 3, 5, 7, 13])
@pytest.mark.parametrize('lxy', [0, 1, 2, 3])
def test_levels(bands, lxy):
    for ls in range(legal_levels(bands) + 1):
        check(6 + ls, 64, lossy(8, bands, ls, lxy, 2.0, 0x01F))


@pytest.mark.parametrize('bands, ls', [(33, 5), (37, 4)])
def test_many_bands(bands, ls):
    check(7, 16, lossy(8, bands, ls, 3, 1.0, 0x00F, 16))


@pytest.mark.parametrize('width', [8, 24, 40, 64])
@pytest.mark.parametrize('bpppb, cap', [(0.5, 0x008), (1.0, 0x00F), (4.0, 0x03F)])
def test_widths(width, bpppb, cap):
    check(8, 32, lossy(width, 5, 1, 3, bpppb, cap, 32))


# partial segments, with a last group row of fewer than 8 lines
@pytest.mark.parametrize('lines', [1, 5, 20, 37, 63])
def test_partial_segments(lines):
    check(9, lines, lossy(16, 11, 3, 2, 2.0, 0x01F, lines))


# ROI tiers: a prefix holds the whole first tier and classes 0..r of the second
def test_roi_tiers():
    check(10, 64, lossy(32, 8, 2, 2, 2.0, 0x01F, roi=(1, 2, 2, 5)))
