import numpy as np
import pytest

from ith_model import cube, packet as pk, segment as S, transform as T
from ith_model.tree import group_tree, legal_levels


def round_trip(data, config):
    encoded = S.encode_segment(data, config)
    header, mallat, decoded = S.decode_packet(encoded.packet)
    return encoded, header, mallat, decoded


@pytest.mark.parametrize('bands', [1, 3, 8, 31, 200, 242])
def test_lossless_every_level(bands):
    # The cubes of 200 and 242 bands take two lines, folded to eight coded
    # rows, because at eight lines their quality-progression codewords took
    # 164 s. The smaller cubes cover every level pair at eight lines.
    width, lines = (16, 8) if bands < 100 else (8, 2)
    data = cube.generate(bands, lines, width, bands, noise=2.0)
    for ls in range(legal_levels(bands) + 1):
        for lxy in range(4):
            progression = 'resolution' if (ls + lxy) % 2 == 0 else 'quality'
            config = pk.Config(width=width, bands=bands, ls=ls, lxy=lxy,
                               progression=progression, layers=1 + lxy)
            encoded, header, _, decoded = round_trip(data, config)
            assert not encoded.header.flags & pk.FLAG_TRUNCATED, 'coded area full'
            assert np.array_equal(decoded, data), (ls, lxy, progression)
            assert len(encoded.packet) == header.packet_bytes


@pytest.mark.parametrize('lines', list(range(0, 9)) + [63])
def test_partial_segments(lines):
    data = cube.generate(40 + lines, lines, 16, 5)
    config = pk.Config(width=16, bands=5, ls=2, lxy=3)
    encoded, header, _, decoded = round_trip(data, config)
    assert header.lines == lines
    assert header.flags & pk.FLAG_PARTIAL
    if lines == 0:
        assert len(encoded.packet) == 32 and header.table_bytes == 0
        assert header.packet_bytes == 32 and decoded is None
    else:
        assert np.array_equal(decoded, data)


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_all_zero_cube(progression):
    data = cube.generate(1, 64, 16, 7, zero=True)
    config = pk.Config(width=16, bands=7, ls=2, lxy=2, progression=progression, layers=2)
    _, _, _, decoded = round_trip(data, config)
    assert np.array_equal(decoded, data)


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_all_zero_coefficients(progression):
    """Samples at 32768 give all-zero groups: a 5-bit table entry each and no portion."""
    data = np.full((64, 16, 7), 32768, dtype=np.uint16)
    config = pk.Config(width=16, bands=7, ls=2, lxy=2, progression=progression, layers=2)
    encoded, header, _, decoded = round_trip(data, config)
    groups = 8 * 2
    assert all(code.empty for code in encoded.codes)
    assert header.table_bytes == (5 * groups + 7) // 8
    assert header.packet_bytes == 32 + header.table_bytes == len(encoded.packet)
    assert np.array_equal(decoded, data)


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_full_scale_cube(progression):
    data = cube.full_scale(16, 16, 8)
    config = pk.Config(width=16, bands=8, ls=3, lxy=3, progression=progression)
    encoded, _, _, decoded = round_trip(data, config)
    assert max(code.top for code in encoded.codes) >= 17
    assert not encoded.header.flags & pk.FLAG_TRUNCATED, 'coded area full'
    assert np.array_equal(decoded, data)


def test_header_fields():
    data = cube.generate(2, 64, 24, 12)
    data[:, :, 3] = 65535
    config = pk.Config(width=24, bands=12, ls=3, lxy=2, filter='97', lossless=False,
                       progression='quality', layers=3, budget=5000, bin_cap=0x0A8,
                       roi=(1, 2, 3, 5), sat_level=60000, stuck_band=3, context=2)
    encoded = S.encode_segment(data, config, number=77)
    packet = encoded.packet
    assert packet[:2] == b'\x49\x48'
    header = pk.unpack_header(packet)
    assert (header.segment, header.context, header.width, header.bands) == (77, 2, 24, 12)
    assert (header.ls, header.lxy, header.filter, header.lossless) == (3, 2, '97', False)
    assert (header.progression, header.layers, header.roi) == ('quality', 3, (1, 2, 3, 5))
    assert header.saturated == int(np.count_nonzero(data >= 60000))
    assert header.stuck == 24 and header.bin_cap == 0x0A8 and header.lines == 64
    assert header.flags == 0
    assert header.packet_bytes == len(packet) <= 5000
    assert pk.pack_header(header) == packet[:32]


def test_budget_below_headers_gives_stub():
    data = cube.generate(3, 64, 16, 4)
    config = pk.Config(width=16, bands=4, ls=2, lxy=3, budget=8)
    encoded = S.encode_segment(data, config, number=5)
    assert len(encoded.packet) == 8
    header = pk.unpack_header(encoded.packet)
    assert header.flags & pk.FLAG_STUB and header.lines == 64 and header.segment == 5

    # the smallest budget that is not a stub codes no portion
    fixed = encoded.fixed_table_bits
    config.budget = 32 + (fixed + 7 + 7) // 8
    encoded = S.encode_segment(data, config)
    assert encoded.available >= 0 and len(encoded.packet) <= config.budget
    assert not encoded.header.flags & pk.FLAG_STUB
    config.budget -= 1
    assert S.encode_segment(data, config).header.flags & pk.FLAG_STUB


def test_packet_too_large_for_ring():
    data = cube.generate(4, 16, 16, 4)
    config = pk.Config(width=16, bands=4, ls=2, lxy=3)
    size = len(S.encode_segment(data, config).packet)
    config.ring_size = -(-size // 32) * 32 + 32
    assert len(S.encode_segment(data, config).packet) == size
    config.ring_size -= 32
    encoded = S.encode_segment(data, config)
    assert len(encoded.packet) == 8
    assert encoded.header.flags & pk.FLAG_STUB and encoded.header.flags & pk.FLAG_TRUNCATED


def test_fill_samples_counted_neither_saturated_nor_stuck():
    data = cube.generate(5, 8, 16, 4)
    data[:, 3, 1] = 0x8000
    fill = np.zeros(data.shape, dtype=bool)
    fill[2, 3:, :] = True
    data[fill] = 0x8000
    config = pk.Config(width=16, bands=4, ls=2, lxy=1, sat_level=0x8000, stuck_band=1)
    plain = S.encode_segment(data, config).header
    header = S.encode_segment(data, config, fill=fill).header
    assert header.saturated == plain.saturated - int(np.count_nonzero(data[fill] >= 0x8000))
    assert plain.stuck >= 1 and header.stuck == plain.stuck - 1


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_truncation_at_every_cutoff(progression):
    """Every group cut at every cutoff decodes to the state the encoder had there."""
    data = cube.generate(8, 8, 8, 6)
    config = pk.Config(width=8, bands=6, ls=2, lxy=2, filter='97', lossless=False,
                       progression=progression, bin_cap=0x060)
    encoded = S.encode_segment(data, config)
    tree = group_tree(6, 2, 2)
    code = encoded.codes[0]
    words = T.groups(encoded.words, 2).reshape(-1, tree.size)[0]
    _, magnitude = T.sign_magnitude(words, '97')
    energy = int(np.sum(magnitude.astype(object) ** 2))
    from ith_model.coder import GroupDecoder
    for k in range(len(code.chunks)):
        lengths = code.lengths[k]
        parts = [cw[:n] for cw, n in zip(code.codewords, lengths)]
        decoder = GroupDecoder(tree, code.top, parts, config.resolution, k)
        error = int(np.sum((magnitude.astype(object) - decoder.magnitudes()) ** 2))
        assert error == energy - code.distortion[k], k


def portion_end(encoded, tree, predicate):
    """Packet prefix that holds the portions for which predicate(group, codeword, end) holds,
    in packet order, stopping at the first one that does not."""
    header, _, tops, _, lengths, _ = S.parse(encoded.packet)
    config = header.config()
    end = 32 + header.table_bytes
    for g, cw, first, last in pk.portion_plan(tree, config, lengths):
        if not predicate(g, cw, last):
            break
        end += last - first
    return end


def test_resolution_prefix_reduced_resolution():
    data = cube.generate(11, 16, 32, 8)
    config = pk.Config(width=32, bands=8, ls=2, lxy=3)
    encoded, header, full, _ = round_trip(data, config)
    tree = group_tree(8, 2, 3)
    for spatial in range(4):
        last_class = (spatial + 1) * 3 - 1
        end = portion_end(encoded, tree, lambda g, cw, last: cw <= last_class)
        _, mallat, _ = S.decode_packet(encoded.packet[:end], max_class=last_class)

        # the LL image at the reduced resolution matches the full one
        level = 3 - spatial
        rows, width = 16 >> level, 32 >> level
        assert np.array_equal(mallat[:rows, :width], full[:rows, :width])
        reduced = T.inverse(mallat[:rows, :width], 2, 0, '53')
        expected = T.inverse(full[:rows, :width], 2, 0, '53')
        assert np.array_equal(reduced, expected)
        if spatial < 3:
            assert end < len(encoded.packet)


def test_quality_prefix_every_layer():
    data = cube.generate(12, 32, 32, 8)
    config = pk.Config(width=32, bands=8, ls=3, lxy=3, filter='97', lossless=False,
                       progression='quality', layers=4, budget=32 * 32 * 8 * 2 // 8)
    encoded = S.encode_segment(data, config)
    tree = group_tree(8, 3, 3)
    header, _, tops, _, lengths, _ = S.parse(encoded.packet)
    errors = []
    for layer in range(4):
        end = 32 + header.table_bytes + sum(
            lengths[g][layer] for g in range(len(tops)) if lengths[g] is not None)
        _, _, decoded = S.decode_packet(encoded.packet[:end], layer=layer)
        errors.append(float(np.mean((decoded.astype(float) - data) ** 2)))
    assert end == len(encoded.packet)
    assert all(a > b for a, b in zip(errors, errors[1:])), errors


def test_roi_tier_first():
    data = cube.generate(13, 32, 32, 4)
    config = pk.Config(width=32, bands=4, ls=2, lxy=3, roi=(1, 2, 1, 2))
    encoded, header, full, decoded = round_trip(data, config)
    assert np.array_equal(decoded, data)
    tree = group_tree(4, 2, 3)
    inside = [g for g in range(16) if pk.in_roi(config, g)]
    assert inside == [5, 6, 9, 10]
    end = portion_end(encoded, tree, lambda g, cw, last: g in inside)
    _, mallat, _ = S.decode_packet(encoded.packet[:end])
    grouped = T.groups(mallat, 3)
    expected = T.groups(full, 3)
    for g in range(16):
        if g in inside:
            assert np.array_equal(grouped[g], expected[g])
        else:
            assert not grouped[g].any()


def test_table_round_trip():
    data = cube.generate(14, 16, 16, 9)
    for progression in ('resolution', 'quality'):
        config = pk.Config(width=16, bands=9, ls=3, lxy=1, filter='97', lossless=False,
                           progression=progression, layers=2, budget=900)
        encoded = S.encode_segment(data, config)
        _, tree, tops, kept, lengths, received = S.parse(encoded.packet)
        assert tops == [c.table_top for c in encoded.codes]
        for g, code in enumerate(encoded.codes):
            expected = None if code.empty else [k + 1 for k in encoded.cuts[g]]
            assert kept[g] == expected
        for g, code in enumerate(encoded.codes):
            for cw, part in enumerate(received[g]):
                assert code.codewords[cw].startswith(bytes(part))


def test_lossy_resolution_prefix():
    """A lossy group decoded at reduced resolution leaves out only its cut chunk, whose
    bin count it cannot know."""
    data = cube.generate(15, 16, 32, 8)
    config = pk.Config(width=32, bands=8, ls=2, lxy=3, filter='97', lossless=False,
                       budget=32 * 16 * 8 * 2 // 8, bin_cap=0x060)
    encoded, _, full, _ = round_trip(data, config)
    tree = group_tree(8, 2, 3)
    expected = T.groups(full, 3).reshape(-1, tree.size)
    for last_class in (2, 5, 8):
        end = portion_end(encoded, tree, lambda g, cw, last: cw <= last_class)
        _, mallat, _ = S.decode_packet(encoded.packet[:end], max_class=last_class)
        reduced = T.groups(mallat, 3).reshape(-1, tree.size)
        for g, code in enumerate(encoded.codes):
            cut = encoded.cuts[g][-1]
            left_out = code.chunks[cut][0] if cut >= 0 else -1
            same = (tree.klass <= last_class) & (tree.klass != left_out)
            assert np.array_equal(reduced[g][same], expected[g][same]), (last_class, g)
            assert not reduced[g][tree.klass > last_class].any()
