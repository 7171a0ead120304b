import numpy as np
import pytest

from ith_model import coder, cube, transform as T
from ith_model.group import bin_cap, bin_limit, code_group
from ith_model.tree import group_tree


def group_of(bands, ls, lxy, filter_name='53', seed=1, index=0, width=16):
    data = cube.generate(seed, 16, width, bands)
    words = T.groups(T.forward(data, ls, lxy, filter_name), lxy).reshape(-1, 64 * bands)
    return T.sign_magnitude(words[index], filter_name)


def cheap_group(tree):
    """Magnitudes of 1 under one large root, all positive. Its last bitplane costs
    far less than half a bit a bin, so the bin cap stops it before the rate cap."""
    magnitude = np.ones(tree.size, dtype=np.int64)
    magnitude[0] = 1 << 12
    return np.zeros(tree.size, dtype=np.int64), magnitude


def decode(tree, code, resolution, chunk, **kwargs):
    truncated = [cw[:n] for cw, n in zip(code.codewords, code.lengths[chunk])]
    return coder.GroupDecoder(tree, code.top, truncated, resolution, chunk, **kwargs)


def squared_error(magnitude, reconstruction):
    return int(np.sum((magnitude.astype(object) - reconstruction.astype(object)) ** 2))


@pytest.mark.parametrize('resolution', [True, False])
@pytest.mark.parametrize('bands,ls,lxy', [(1, 0, 3), (5, 2, 2), (8, 3, 1), (13, 3, 3),
                                          (31, 4, 0)])
def test_lossless_group(bands, ls, lxy, resolution):
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy)
    code = code_group(tree, negative, magnitude, resolution)
    assert len(code.chunks) == (code.top + 1) * tree.classes
    decoder = decode(tree, code, resolution, len(code.chunks) - 1)
    assert np.array_equal(decoder.magnitudes(), magnitude)
    assert np.array_equal(np.array(decoder.negative)[magnitude > 0], negative[magnitude > 0])
    assert code.distortion[-1] == int(np.sum(magnitude.astype(object) ** 2))


@pytest.mark.parametrize('resolution', [True, False])
def test_every_cutoff_decodes_with_its_distortion(resolution):
    """Truncated at any cutoff, the decoder reaches the encoder's D_k exactly."""
    bands, ls, lxy = 6, 2, 2
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy, '97', seed=3)
    code = code_group(tree, negative, magnitude, resolution)
    energy = int(np.sum(magnitude.astype(object) ** 2))
    for k in range(len(code.chunks)):
        decoder = decode(tree, code, resolution, k)
        assert squared_error(magnitude, decoder.magnitudes()) == energy - code.distortion[k], k


def test_rates():
    bands, ls, lxy = 6, 2, 2
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy, '97', seed=4)
    code = code_group(tree, negative, magnitude, True)
    for k, lengths in enumerate(code.lengths):
        expected = sum(8 * n + tree.class_width[c] for c, n in enumerate(lengths) if n)
        assert code.rate[k] == expected
    quality = code_group(tree, negative, magnitude, False, layers=3)
    for k, lengths in enumerate(quality.lengths):
        assert quality.rate[k] == 8 * lengths[0] + (3 * tree.quality_width if lengths[0] else 0)
    assert all(b >= a for a, b in zip(quality.rate, quality.rate[1:]))


def holding_chunk(chunk_bins, cap):
    """Index of the chunk that holds bin number cap, counted from 1."""
    return int(np.searchsorted(np.cumsum(chunk_bins), cap))


@pytest.mark.parametrize('resolution', [True, False])
@pytest.mark.parametrize('bins', [384, 500, 700, 934, 936, 5760])
def test_bin_cap(bins, resolution):
    """The bin cap keeps the whole chunks before the one that holds its last bin."""
    bands, ls, lxy = 6, 2, 3
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = cheap_group(tree)
    cap = bins // 2
    assert bin_limit(cap) == bins
    code = code_group(tree, negative, magnitude, resolution, lossless=False, cap=cap)
    full = code_group(tree, negative, magnitude, resolution)
    if full.bins >= bins:
        assert code.bins == bins and code.capped and not code.area_full
        assert not code.rate_capped
        kept = holding_chunk(full.chunk_bins, bins)
        assert kept >= 1
    else:
        assert code.bins == full.bins and not code.capped
        kept = len(full.chunks)
    assert code.chunks == full.chunks[:kept]
    assert code.chunk_bins == full.chunk_bins[:kept]
    assert code.distortion == full.distortion[:kept]

    last = len(code.chunks) - 1
    decoder = decode(tree, code, resolution, last)
    assert decoder.bins == sum(code.chunk_bins) < bins
    energy = int(np.sum(magnitude.astype(object) ** 2))
    assert squared_error(magnitude, decoder.magnitudes()) == energy - code.distortion[-1]


@pytest.mark.parametrize('resolution', [True, False])
def test_cap_on_last_bin_of_a_chunk(resolution):
    """A cap that falls on the last bin of a chunk drops that chunk too."""
    bands, ls, lxy = 6, 2, 3
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = cheap_group(tree)
    full = code_group(tree, negative, magnitude, resolution)
    ends = np.cumsum(full.chunk_bins)
    for k in range(len(ends) - 6, len(ends) - 1):
        if full.chunk_bins[k] == 0 or ends[k] % 2:
            continue
        cap = int(ends[k]) // 2
        code = code_group(tree, negative, magnitude, resolution, lossless=False, cap=cap)
        assert code.bins == bin_limit(cap) and code.capped
        assert len(code.chunks) == holding_chunk(full.chunk_bins, bin_limit(cap)) == k
        assert code.chunk_length[-1] > 0


@pytest.mark.parametrize('resolution', [True, False])
@pytest.mark.parametrize('cap_register', [0x001, 0x010, 0x028, 0x0F0])
def test_rate_cap(cap_register, resolution):
    """The rate cap keeps the chunk at whose end the coded bits reach it, and
    codes nothing after it."""
    bands, ls, lxy = 6, 2, 3
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy, '97', seed=5)
    cap = bin_cap(cap_register, 8, bands)
    code = code_group(tree, negative, magnitude, resolution, lossless=False, cap=cap, events=True)
    full = code_group(tree, negative, magnitude, resolution)
    reached = [k for k, bits in enumerate(full.coded_bits) if bits >= cap]
    kept = reached[0] + 1 if reached and reached[0] + 1 < len(full.chunks) else len(full.chunks)
    assert code.chunks == full.chunks[:kept]
    assert code.coded_bits == full.coded_bits[:kept]
    assert code.bins == sum(full.chunk_bins[:kept])
    assert code.rate_capped == (kept < len(full.chunks))
    assert not code.capped
    assert code.events[-1 - count_of(code)][0] == 'cut'

    decoder = decode(tree, code, resolution, kept - 1)
    energy = int(np.sum(magnitude.astype(object) ** 2))
    assert squared_error(magnitude, decoder.magnitudes()) == energy - code.distortion[-1]


def count_of(code):
    return len(code.codewords)


@pytest.mark.parametrize('resolution', [True, False])
def test_cap_inside_chunk_zero(resolution):
    """A cap reached in chunk 0 leaves chunk 0 as the one cutoff, with nothing in
    it, as a cap of 0 does, although its bins were coded."""
    bands, ls, lxy = 6, 2, 3
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy, '97', seed=5)
    full = code_group(tree, negative, magnitude, resolution)
    assert full.chunk_bins[0] >= 4
    zero = code_group(tree, negative, magnitude, resolution, lossless=False, cap=0)
    for cap in (1, full.chunk_bins[0] // 2 - 1, full.chunk_bins[0] // 2):
        code = code_group(tree, negative, magnitude, resolution, lossless=False, cap=cap)
        assert code.bins == bin_limit(cap) and code.capped
        assert code.chunks == [(0, code.top, 0)] == zero.chunks
        assert code.chunk_length == [0] == zero.chunk_length
        assert code.rate == [0] == zero.rate
        assert code.distortion == [0] == zero.distortion
        assert code.length_table() == [1 << 31] == zero.length_table()
        assert len(code.codewords[0]) > 0
    assert zero.bins == 0


def test_cap_scales_with_group_lines():
    assert bin_cap(0x010, 8, 10) == 640
    assert bin_cap(0x018, 3, 10) == (0x18 * 8 * 3 * 10) >> 4


def test_full_scale_top_bitplane():
    """Magnitudes of 26 bits, the lane maximum, code and decode exactly."""
    bands, ls, lxy = 4, 2, 3
    tree = group_tree(bands, ls, lxy)
    rng = np.random.default_rng(6)
    magnitude = rng.integers(0, 1 << 25, tree.size)
    magnitude[::7] = (1 << 26) - 1
    negative = rng.integers(0, 2, tree.size)
    code = code_group(tree, negative, magnitude, False)
    assert code.top == 25
    decoder = decode(tree, code, False, len(code.chunks) - 1)
    assert np.array_equal(decoder.magnitudes(), magnitude)


def test_all_zero_group():
    tree = group_tree(3, 1, 2)
    code = code_group(tree, np.zeros(tree.size), np.zeros(tree.size), True)
    assert code.empty and code.table_top == 31 and not code.chunks


def test_events_and_contexts():
    bands, ls, lxy = 5, 2, 3
    tree = group_tree(bands, ls, lxy)
    negative, magnitude = group_of(bands, ls, lxy)
    code = code_group(tree, negative, magnitude, True, events=True)
    kinds = [e[0] for e in code.events]
    assert kinds[:tree.classes] == ['start'] * tree.classes
    assert kinds[-tree.classes:] == ['flush'] * tree.classes
    bins = [e for e in code.events if e[0] == 'bin']
    cuts = [e for e in code.events if e[0] == 'cut']
    assert len(bins) == code.bins and len(cuts) == len(code.chunks)
    assert all(0 <= e[2] < 19 for e in bins)
    assert [e[4] for e in cuts] == list(range(len(cuts)))
    # a class codeword only ever carries its own class
    for _, cw, _, _, k in bins:
        assert cw == k % tree.classes


def test_length_table_words():
    tree = group_tree(3, 1, 1)
    negative, magnitude = group_of(3, 1, 1)
    code = code_group(tree, negative, magnitude, True)
    words = code.length_table()
    assert words[-1] >> 31 == 1 and all(w >> 31 == 0 for w in words[:-1])
    assert [w & 0xFFFFF for w in words] == code.chunk_length
