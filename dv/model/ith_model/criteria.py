"""Quality criteria between an original cube and its decoded version.

Definitions follow "Compression des images hyperspectrales et son impact sur la
qualité des données" (E. Christophe, 2006), section 2.1. Cubes are [lines, W, NB].
"""

import numpy as np


def _pair(original, decoded):
    return np.asarray(original, dtype=np.float64), np.asarray(decoded, dtype=np.float64)


def mad(original, decoded):
    """Maximum absolute difference (L-infinity)."""
    a, b = _pair(original, decoded)
    return float(np.max(np.abs(a - b))) if a.size else 0.0


def mae(original, decoded):
    a, b = _pair(original, decoded)
    return float(np.mean(np.abs(a - b))) if a.size else 0.0


def rrmse(original, decoded):
    """Relative RMSE. Samples whose original value is 0 are left out, because the
    relative error is not defined there."""
    a, b = _pair(original, decoded)
    keep = a != 0
    if not keep.any():
        return 0.0
    return float(np.sqrt(np.mean(((a[keep] - b[keep]) / a[keep]) ** 2)))


def f_lambda(original, decoded):
    """Smallest spectral fidelity over pixels: 1 - sum (I - I')^2 / sum I^2 per spectrum.
    A spectrum that is zero everywhere counts 1 when decoded exactly and 0 otherwise."""
    a, b = _pair(original, decoded)
    error = np.sum((a - b) ** 2, axis=2)
    energy = np.sum(a ** 2, axis=2)
    fidelity = np.where(energy > 0, 1.0 - error / np.where(energy > 0, energy, 1.0),
                        np.where(error > 0, 0.0, 1.0))
    return float(np.min(fidelity))


def q_index(u, v):
    """Universal quality index Q(U, V) = 4 s_uv m_u m_v / ((s_u^2 + s_v^2)(m_u^2 + m_v^2)).
    When the denominator is 0 it counts 1 for identical sets and 0 otherwise."""
    u = np.asarray(u, dtype=np.float64).ravel()
    v = np.asarray(v, dtype=np.float64).ravel()
    mu, mv = u.mean(), v.mean()
    su, sv = u.var(), v.var()
    suv = np.mean((u - mu) * (v - mv))
    denominator = (su + sv) * (mu * mu + mv * mv)
    if denominator == 0:
        return 1.0 if np.array_equal(u, v) else 0.0
    return float(4 * suv * mu * mv / denominator)


def q_xy(original, decoded):
    """Smallest Q over bands, each band taken as a 2D image."""
    a, b = _pair(original, decoded)
    return float(min(q_index(a[:, :, band], b[:, :, band]) for band in range(a.shape[2])))


def all_criteria(original, decoded):
    return {'MAD': mad(original, decoded), 'MAE': mae(original, decoded),
            'RRMSE': rrmse(original, decoded), 'F_lambda': f_lambda(original, decoded),
            'Q_xy': q_xy(original, decoded)}
