import os

import numpy as np
import pytest

from ith_model import cube, group as G, packet as pk, segment as S, transform as T
from ith_model.coder import GroupDecoder
from ith_model.tree import group_tree


def shrunk_areas(monkeypatch, fraction):
    original = G.coded_areas
    monkeypatch.setattr(G, 'coded_areas', lambda tree, resolution: [
        max(8, int(a * fraction)) for a in original(tree, resolution)])


def test_layout_sizes():
    # R = 24: K = 624, the table holds 625 words in 2560 bytes
    assert G.length_table_bytes(24) == 2560
    assert G.coded_stride(256, 24) == 65536 + 1536 + 2560
    assert G.length_table_bytes(1) == 256 and G.coded_stride(1, 1) == 256 + 64 + 256
    tree = group_tree(200, 5, 3)
    assert G.coded_areas(tree) == [4 * n + 64 for n in tree.class_count]
    assert sum(G.coded_areas(tree)) == 256 * 200 + 64 * tree.classes
    assert G.coded_areas(tree, resolution=False) == [256 * 200 + 64]


def test_length_table_words():
    data = cube.generate(5, 8, 8, 4)
    config = pk.Config(width=8, bands=4, ls=2, lxy=1)
    encoded = S.encode_segment(data, config)
    tree = group_tree(4, 2, 1)
    code = encoded.codes[0]
    words = code.length_table(tree.classes)
    assert len(words) == 26 * tree.classes + 1
    assert words[26 * tree.classes] == code.top
    assert 4 * len(words) <= G.length_table_bytes(tree.classes)
    chunks = len(code.chunks)
    assert [w >> 31 for w in words[:chunks]] == [0] * (chunks - 1) + [1]
    assert [w & 0xFFFFF for w in words[:chunks]] == code.chunk_length


@pytest.mark.parametrize('resolution', [True, False])
def test_area_full_ends_at_a_whole_chunk(monkeypatch, resolution):
    tree = group_tree(4, 2, 1)
    rng = np.random.default_rng(3)
    magnitude = rng.integers(0, 1 << 14, tree.size)
    sign = rng.integers(0, 2, tree.size)
    shrunk_areas(monkeypatch, 0.3)
    areas = G.coded_areas(tree, resolution)
    code = G.code_group(tree, sign, magnitude, resolution=resolution)
    assert code.area_full and not code.capped

    # cutoffs are the whole chunks in order, every stored length inside its area
    assert [G_k for G_k in range(len(code.chunks))] == [
        (code.top - t) * tree.classes + r for r, t, _ in code.chunks]
    for lengths in code.lengths:
        assert all(n <= a for n, a in zip(lengths, areas))

    # the last cutoff decodes to the encoder's distortion there
    k = len(code.chunks) - 1
    parts = [cw[:n] for cw, n in zip(code.codewords, code.lengths[k])]
    decoder = GroupDecoder(tree, code.top, parts, resolution, k)
    energy = int(np.sum(magnitude.astype(object) ** 2))
    error = int(np.sum((magnitude.astype(object) - decoder.magnitudes()) ** 2))
    assert error == energy - code.distortion[k]


def test_area_full_sets_truncated(monkeypatch):
    data = cube.generate(6, 16, 16, 4, noise=200.0)
    config = pk.Config(width=16, bands=4, ls=2, lxy=2)
    shrunk_areas(monkeypatch, 0.25)
    encoded = S.encode_segment(data, config)
    assert any(code.area_full for code in encoded.codes)
    assert encoded.header.flags == pk.FLAG_PARTIAL | pk.FLAG_TRUNCATED
    monkeypatch.undo()

    # the decoder needs the packet alone and stops at every group's last cutoff
    _, mallat, _ = S.decode_packet(encoded.packet)
    tree = group_tree(4, 2, 2)
    decoded = T.groups(mallat, 2).reshape(-1, tree.size)
    words = T.groups(encoded.words, 2).reshape(-1, tree.size)
    for g, code in enumerate(encoded.codes):
        _, magnitude = T.sign_magnitude(words[g], '53')
        energy = int(np.sum(magnitude.astype(object) ** 2))
        error = int(np.sum((magnitude.astype(object) - np.abs(decoded[g]).astype(object)) ** 2))
        assert error == energy - code.distortion[encoded.cuts[g][-1]], g


@pytest.mark.parametrize('progression,layers', [('resolution', 1), ('quality', 3)])
def test_fixed_table_bits(progression, layers):
    data = cube.generate(9, 16, 16, 6)
    config = pk.Config(width=16, bands=6, ls=2, lxy=3, filter='97', lossless=False,
                       progression=progression, layers=layers, budget=1500, bin_cap=0x060)
    encoded = S.encode_segment(data, config)
    tree = group_tree(6, 2, 3)
    classes = tree.classes
    expected = 0
    for code in encoded.codes:
        expected += 5
        if not code.empty:
            width = int(np.ceil(np.log2(classes * (code.top + 1) + 1)))
            expected += width * layers + (classes if progression == 'resolution' else 1)
    assert encoded.fixed_table_bits == expected
    assert encoded.available == 8 * 1500 - 8 * 32 - expected - 7
    assert len(encoded.packet) <= 1500

    # the table holds the fixed bits and one length field per present codeword
    header, _, tops, kept, lengths, _ = S.parse(encoded.packet)
    variable = 0
    for g, top in enumerate(tops):
        if top == pk.EMPTY_TOP:
            continue
        assert kept[g] == [k + 1 for k in encoded.cuts[g]]
        if progression == 'resolution':
            variable += sum(tree.class_width[r] for r, n in enumerate(lengths[g]) if n)
        elif lengths[g][-1]:
            variable += layers * tree.quality_width
    assert header.table_bytes == (expected + variable + 7) // 8


def test_bench_area_full_entries(monkeypatch):
    # the top bench's generator and packet checker, as the random runs use them
    top = os.path.join(os.path.dirname(__file__), '..', '..', 'unit', 'top')
    monkeypatch.syspath_prepend(top)
    import check_packets
    import gen_random

    data = cube.generate(6, 16, 16, 4, noise=200.0)
    config = pk.Config(width=16, bands=4, ls=2, lxy=2)
    shrunk_areas(monkeypatch, 0.25)
    result = S.encode_segment(data, config, 3)
    full = sum(1 for code in result.codes if code.area_full)
    assert full > 1
    entries = gen_random.coded_entries(3, result, config)
    assert entries == [(gen_random.CODED_AREA_FULL, 3, full)]

    # exactly one entry with the number of stopped groups is accepted
    overrun = (gen_random.OVERRUN, 3, 16)
    area = (gen_random.CODED_AREA_FULL, 3, full)
    check_packets.check_overrun_entries(0, 3, [overrun, area], [overrun] + entries)
    for seen in ([overrun], [overrun, area, area], [overrun, (gen_random.CODED_AREA_FULL, 3, 1)]):
        with pytest.raises(check_packets.Failed):
            check_packets.check_overrun_entries(0, 3, seen, [overrun] + entries)
    # nor is an entry for a segment whose groups all fit
    with pytest.raises(check_packets.Failed):
        check_packets.check_overrun_entries(0, 3, [overrun, area], [overrun])


def test_bench_area_full_and_budget_stub(monkeypatch):
    # one segment with both entries, which the specification lets come in either order
    top = os.path.join(os.path.dirname(__file__), '..', '..', 'unit', 'top')
    monkeypatch.syspath_prepend(top)
    import check_packets
    import gen_random

    data = cube.generate(6, 16, 16, 4, noise=200.0)
    shrunk_areas(monkeypatch, 0.25)
    config = pk.Config(width=16, bands=4, ls=2, lxy=2, budget=24)
    result = S.encode_segment(data, config, 3)
    entries = gen_random.coded_entries(3, result, config)
    assert sorted(e[0] for e in entries) == [gen_random.BUDGET_STUB, gen_random.CODED_AREA_FULL]
    assert result.packet[2] & pk.FLAG_STUB and result.packet[2] & pk.FLAG_TRUNCATED
    for seen in (entries, entries[::-1]):
        check_packets.check_overrun_entries(0, 3, seen, entries)
    with pytest.raises(check_packets.Failed):
        check_packets.check_overrun_entries(0, 3, entries[:1], entries)
