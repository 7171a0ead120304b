import numpy as np
import pytest

from ith_model import cube, layout as L, packet as pk, transform as T


def reflect(i, n):
    if i < 0:
        return -i
    if i > n - 1:
        return 2 * (n - 1) - i
    return i


def scalar_53(x):
    """Lifting written straight from the formulas, one sample at a time."""
    n = len(x)
    x = [int(v) for v in x]
    d = [x[2 * i + 1] - ((x[2 * i] + x[reflect(2 * i + 2, n)]) >> 1) for i in range(n // 2)]

    def dd(i):
        return d[min(max(i, 0), len(d) - 1)] if i >= 0 else d[0]
    s = [x[2 * i] + ((dd(i - 1) + dd(i) + 2) >> 2) for i in range((n + 1) // 2)]
    return s + d


def scalar_97(x):
    n = len(x)
    y = [int(v) for v in x]
    for odd_c, even_c in ((T.ALPHA, T.BETA), (T.GAMMA, T.DELTA)):
        prev = list(y)
        for i in range(1, n, 2):
            y[i] = prev[i] + ((odd_c * (prev[reflect(i - 1, n)] + prev[reflect(i + 1, n)]) + 32768)
                              >> 16)
        prev = list(y)
        for i in range(0, n, 2):
            y[i] = prev[i] + ((even_c * (prev[reflect(i - 1, n)] + prev[reflect(i + 1, n)]) + 32768)
                              >> 16)
    low = [(T.ZETA_L * y[i] + 32768) >> 16 for i in range(0, n, 2)]
    high = [(T.ZETA_H * y[i] + 32768) >> 16 for i in range(1, n, 2)]
    return low + high


@pytest.mark.parametrize('n', list(range(2, 20)) + [63, 64, 200])
def test_lifting_matches_formulas(n):
    rng = np.random.default_rng(n)
    x = rng.integers(-(1 << 20), 1 << 20, n)
    assert T.forward_53(x).tolist() == scalar_53(x)
    assert T.forward_97(x).tolist() == scalar_97(x)
    assert np.array_equal(T.inverse_53(T.forward_53(x)), x)


def test_53_even_odd_edges():
    # d[-1] = d[0], and for odd N the last s reads d[N/2 - 1] twice
    assert T.forward_53(np.array([10, 20])).tolist() == [15, 10]
    assert T.forward_53(np.array([0, 4, 8])).tolist() == [0, 8, 0]


def test_fold_and_coded_rows():
    assert T.fold_rows(3, 8)[3:].tolist() == [1, 0, 1, 2, 1]
    assert T.fold_rows(1, 8).tolist() == [0] * 8
    assert [T.coded_rows(h) for h in (1, 8, 9, 63, 64)] == [8, 8, 16, 64, 64]


def test_band_lengths():
    assert T.band_lengths(200, 5) == [7, 6, 12, 25, 50, 100]
    assert T.band_lengths(242, 5) == [8, 8, 15, 30, 60, 121]


@pytest.mark.parametrize('bands', [1, 3, 8, 31])
@pytest.mark.parametrize('lines', [1, 2, 3, 5, 8, 13, 63, 64])
def test_53_round_trip(bands, lines):
    data = cube.generate(lines + bands, lines, 16, bands)
    for ls in range(min(5, int(np.log2(bands))) + 1):
        for lxy in range(4):
            mallat = T.forward(data, ls, lxy, '53')
            assert mallat.shape == (T.coded_rows(lines), 16, bands)
            back = T.to_samples(T.inverse(mallat, ls, lxy, '53'), '53')[:lines]
            assert np.array_equal(back, data), (ls, lxy)


def test_97_fixed_against_float():
    data = cube.generate(9, 64, 32, 32)
    fixed = T.forward(data, 5, 3, '97') / 32.0
    quantized = T.forward(data, 5, 3, '97', 'quantized')
    assert np.abs(fixed - quantized).max() < 1.0
    back = T.to_samples(T.inverse(fixed, 5, 3, '97'), '97')
    assert np.abs(back.astype(int) - data).max() <= 1


def test_97_dc_gain():
    low = T.forward_97_float(np.full(64, 1.0))[:32]
    assert np.allclose(low, np.sqrt(2.0))


def test_group_layout():
    data = cube.generate(1, 16, 32, 5)
    mallat = T.forward(data, 1, 2, '53')
    grouped = T.groups(mallat, 2)
    assert grouped.shape == (2 * 4, 5, 8, 8)
    gr, gc = 1, 2
    g = gr * 4 + gc
    # LL at (0, 1), HL2 at (0, 3), LH1 at (5, 1), HH1 at (7, 7)
    assert grouped[g, 3, 0, 1] == mallat[gr * 2, gc * 2 + 1, 3]
    assert grouped[g, 3, 0, 3] == mallat[gr * 2, 32 // 4 + gc * 2 + 1, 3]
    assert grouped[g, 3, 5, 1] == mallat[16 // 2 + gr * 4 + 1, gc * 4 + 1, 3]
    assert grouped[g, 3, 7, 7] == mallat[16 // 2 + gr * 4 + 3, 32 // 2 + gc * 4 + 3, 3]
    assert np.array_equal(T.ungroup(grouped, 2, 16, 32), mallat)


def row_position(width, lxy, column):
    """Group column and position in its row of a Mallat column after H1."""
    if lxy == 0:
        return divmod(column, 8)
    if column < width // 2:
        return divmod(column, 4)
    group, position = divmod(column - width // 2, 4)
    return group, position + 4


def segment_word(width, bands, lxy, line, column, band):
    """Word index of a sample in the segment buffer, from the interface text."""
    row = 8 if bands >= 8 else {1: 1, 2: 2, 3: 4, 4: 4}.get(bands, 8)
    block, j = divmod(band, 8)
    group, position = row_position(width, lxy, column)
    return ((block * (width // 8) + group) * 64 + line) * 8 * row + position * row + j


def test_store_images():
    data = cube.generate(2, 5, 16, 11)
    h1 = T.after_h1(data, 2, 1, '97')
    image = np.frombuffer(T.segment_buffer_image(h1, 1), dtype='<u4')
    for y, column, band in ((0, 0, 0), (4, 13, 10), (2, 7, 8), (3, 9, 2)):
        word = segment_word(16, 11, 1, y, column, band)
        assert image[word] == np.uint32(h1[y, column, band] & 0xFFFFFFFF)
    assert len(image) == 64 * 2 * 2 * 64
    assert image[segment_word(16, 11, 1, 1, 3, 8) + 3] == 0      # band 11 of 16, padding

    mallat = T.forward(data, 2, 1, '97')
    store = np.frombuffer(T.coefficient_store_image(mallat, 1), dtype='<u4')
    grouped = T.groups(mallat, 1)
    g, k, y, x = 1, 9, 6, 3
    assert store[g * 64 * 11 + 64 * k + 8 * y + x] == np.uint32(grouped[g, k, y, x] & 0xFFFFFFFF)


@pytest.mark.parametrize('bands, lxy', [(1, 3), (2, 1), (3, 2), (4, 0), (5, 1), (7, 0)])
def test_segment_buffer_rows(bands, lxy):
    data = cube.generate(3, 7, 24, bands)
    h1 = T.after_h1(data, 0, lxy, '53')
    image = np.frombuffer(T.segment_buffer_image(h1, lxy), dtype='<u4')
    row = L.row_bands(bands)
    config = pk.Config(width=24, bands=bands, ls=0, lxy=lxy)
    assert len(image) * 4 == L.slot_sizes(config)['segment']
    for y in range(7):
        for column in range(24):
            word = segment_word(24, bands, lxy, y, column, 0)
            group, position = row_position(24, lxy, column)
            assert word * 4 == L.segment_row(24, bands, 0, group, y) + position * row * 4
            assert np.array_equal(image[word:word + bands], h1[y, column].astype(np.uint32))
            assert not image[word + bands:word + row].any()


def test_segment_buffer_example():
    # W 16, NB 2: 64-byte rows, and a strip of 64 rows is 16 bursts of 8 beats
    config = pk.Config(width=16, bands=2, ls=1, lxy=3)
    assert L.segment_row(16, 2, 0, 0, 1) == 64
    assert L.segment_row(16, 2, 0, 1, 0) == 16 * 256
    assert L.slot_sizes(config)['segment'] == 2 * 16 * 256
