import numpy as np
import pytest

from ith_model import cube, packet as pk, segment as S, transform as T
from ith_model.group import bin_cap, bin_limit
from ith_model.tree import group_tree


def lossy_config(width, bands, ls, lxy, cap, bpppb=2.0, lines=64, **options):
    return pk.Config(width=width, bands=bands, ls=ls, lxy=lxy, filter='97', lossless=False,
                     budget=int(bpppb * lines * width * bands / 8), bin_cap=cap, **options)


def class_prefix(packet, tree, config, last_class):
    """Bytes of the packet up to the end of the portions of classes 0..last_class."""
    header, _, _, _, lengths, _ = S.parse(packet)
    end = pk.HEADER_BYTES + header.table_bytes
    for _, cw, first, last in pk.portion_plan(tree, config, lengths):
        if cw > last_class:
            break
        end += last - first
    return packet[:end]


# the first case is the one in which a bin cap closing a chunk in the middle
# broke the prefixes
@pytest.mark.parametrize('seed,width,bands,ls,lxy,cap,bpppb', [
    (1, 16, 8, 2, 2, 0x01F, 2.0),
    (2, 16, 8, 2, 2, 0x01F, 2.0),
    (3, 32, 4, 2, 3, 0x00F, 1.0),
    (4, 16, 16, 3, 1, 0x008, 0.5),
    (5, 8, 11, 3, 3, 0x03F, 4.0),
    (6, 16, 5, 1, 2, 0x004, 2.0),
])
def test_every_class_prefix_decodes_as_the_whole_packet(seed, width, bands, ls, lxy, cap, bpppb):
    data = cube.generate(seed, 64, width, bands)
    config = lossy_config(width, bands, ls, lxy, cap, bpppb)
    encoded = S.encode_segment(data, config)
    assert not encoded.header.flags & (pk.FLAG_STUB | pk.FLAG_TRUNCATED)
    assert any(code.capped or code.rate_capped for code in encoded.codes)
    tree = group_tree(bands, ls, lxy)
    _, whole, _ = S.decode_packet(encoded.packet)
    whole = T.groups(whole, lxy).reshape(-1, tree.size)
    for last_class in range(tree.classes - 1):
        prefix = class_prefix(encoded.packet, tree, config, last_class)
        _, mallat, _ = S.decode_packet(prefix)
        part = T.groups(mallat, lxy).reshape(-1, tree.size)
        coarse = tree.klass <= last_class
        assert np.array_equal(part[:, coarse], whole[:, coarse]), last_class
        # A finer class whose portion is empty has arrived whole and decodes
        # from no bytes at all, so it may already be there.
        fine = part[:, ~coarse]
        assert ((fine == 0) | (fine == whole[:, ~coarse])).all()


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_capped_cut_decodes_to_its_distortion(progression):
    """Every kept chunk is whole, so each group decodes at its cut (every layer's
    cut in quality order) to the encoder's distortion there."""
    data = cube.generate(7, 64, 16, 8)
    config = lossy_config(16, 8, 2, 2, 0x01F, progression=progression, layers=3)
    encoded = S.encode_segment(data, config)
    tree = group_tree(8, 2, 2)
    words = T.groups(encoded.words, 2).reshape(-1, tree.size)
    layers = config.layer_count()
    assert any(code.capped or code.rate_capped for code in encoded.codes)
    for layer in range(layers):
        _, mallat, _ = S.decode_packet(encoded.packet, layer=layer)
        decoded = T.groups(mallat, 2).reshape(-1, tree.size)
        for g, code in enumerate(encoded.codes):
            k = encoded.cuts[g][layer]
            _, magnitude = T.sign_magnitude(words[g], '97')
            energy = int(np.sum(magnitude.astype(object) ** 2))
            reached = code.distortion[k] if k >= 0 else 0
            rounded = np.abs(decoded[g]).astype(object)
            assert int(np.sum((magnitude.astype(object) - rounded) ** 2)) == energy - reached


@pytest.mark.parametrize('progression', ['resolution', 'quality'])
def test_cap_inside_chunk_zero_keeps_nothing(progression):
    """One line of one band at a cap of 1, which allows 2 bins: every group stops
    inside chunk 0 and is left with chunk 0, empty, as its one cutoff."""
    data = cube.generate(9, 1, 16, 1)
    config = lossy_config(16, 1, 0, 3, 0x002, bpppb=256.0, lines=1, progression=progression)
    assert bin_cap(config.bin_cap, 1, 1) == 1
    encoded = S.encode_segment(data, config)
    assert not encoded.header.flags & pk.FLAG_TRUNCATED
    for code, cut in zip(encoded.codes, encoded.cuts):
        assert code.bins == bin_limit(1) and code.capped
        assert code.chunks == [(0, code.top, 0)]
        assert code.rate == [0] and code.distortion == [0]
        assert code.length_table() == [1 << 31]
        assert cut == [-1]
    _, mallat, _ = S.decode_packet(encoded.packet)
    assert not mallat.any()
