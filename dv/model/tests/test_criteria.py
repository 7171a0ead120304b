import numpy as np

from ith_model import criteria


def test_identical():
    data = np.random.default_rng(1).integers(1, 1000, (4, 8, 5))
    values = criteria.all_criteria(data, data)
    assert values == {'MAD': 0.0, 'MAE': 0.0, 'RRMSE': 0.0, 'F_lambda': 1.0, 'Q_xy': 1.0}


def test_hand_example():
    original = np.array([[[100, 200]], [[300, 400]]])        # 2 lines, 1 pixel, 2 bands
    decoded = np.array([[[110, 200]], [[300, 380]]])
    assert criteria.mad(original, decoded) == 20
    assert criteria.mae(original, decoded) == 30 / 4
    assert np.isclose(criteria.rrmse(original, decoded),
                      np.sqrt(((10 / 100) ** 2 + (20 / 400) ** 2) / 4))
    # pixel spectra (100, 200) and (300, 400)
    f = [1 - 100 / (100 ** 2 + 200 ** 2), 1 - 400 / (300 ** 2 + 400 ** 2)]
    assert np.isclose(criteria.f_lambda(original, decoded), min(f))


def test_q_index():
    u = np.array([1.0, 2.0, 3.0, 4.0])
    assert np.isclose(criteria.q_index(u, u), 1.0)
    assert np.isclose(criteria.q_index(u, 2 * u),
                      (2 * 2.5 * 5.0 / (2.5 ** 2 + 5.0 ** 2)) *
                      (2 * np.std(u) * np.std(2 * u) / (np.var(u) + np.var(2 * u))))
    assert criteria.q_index(np.ones(4), np.ones(4)) == 1.0
    original = np.stack([u.reshape(2, 2), u.reshape(2, 2)[::-1]], axis=2)
    decoded = original.copy()
    decoded[:, :, 1] += 1
    assert criteria.q_xy(original, decoded) == min(
        criteria.q_index(original[:, :, b], decoded[:, :, b]) for b in range(2))


def test_rrmse_skips_zero_samples():
    original = np.array([[[0, 10]]])
    decoded = np.array([[[5, 11]]])
    assert np.isclose(criteria.rrmse(original, decoded), 0.1)
