import numpy as np
import pytest

from ith_model import cube


@pytest.mark.parametrize('lines,width,bands', [(64, 32, 16), (7, 8, 1), (3, 16, 256), (70, 24, 3)])
def test_shape_and_type(lines, width, bands):
    data = cube.generate(1, lines, width, bands)
    assert data.shape == (lines, width, bands)
    assert data.dtype == np.uint16


def test_seeded():
    assert np.array_equal(cube.generate(4, 16, 16, 8), cube.generate(4, 16, 16, 8))
    assert not np.array_equal(cube.generate(4, 16, 16, 8), cube.generate(5, 16, 16, 8))


def test_defects_present():
    data = cube.generate(2, 64, 32, 16, stuck_band_columns=2, stuck_all_columns=1,
                         saturated=3)
    constant = (data == data[0]).all(axis=0)          # [W, NB]
    assert constant.all(axis=1).any(), 'no column stuck in every band'
    assert constant.sum() >= 16 + 1
    saturated_pixels = (data == 65535).all(axis=2)
    assert saturated_pixels.any()


def test_smooth_spectra():
    data = cube.generate(3, 8, 8, 128, noise=0.0, stuck_band_columns=0, stuck_all_columns=0,
                         saturated=0).astype(np.float64)
    step = np.abs(np.diff(data, axis=2)).mean()
    spread = data.std(axis=2).mean()
    assert step < 0.1 * spread


def test_zero_and_full_scale():
    assert not cube.generate(1, 8, 8, 4, zero=True).any()
    full = cube.full_scale(8, 8, 4)
    assert set(np.unique(full)) == {0, 65535}


@pytest.mark.parametrize('filter_name,bits', [('53', 20), ('97', 22)])
def test_worst_case_reaches_the_bound(filter_name, bits):
    from ith_model import analysis, transform
    data, gain = cube.worst_case(16, 64, 5, 3, filter_name)
    assert set(np.unique(data)) <= {0, 65535}
    words = transform.forward(data, 5, 3, filter_name)
    _, magnitude = transform.sign_magnitude(words, filter_name)
    peak = int(magnitude.max())
    # within rounding of the predicted gain, below the word growth bound, top bitplane hit
    assert abs(peak - gain * 32768) < 0.001 * peak
    assert gain < analysis.word_growth(filter_name)['worst']
    assert peak.bit_length() == bits
