"""Seeded test cubes: endmember mixtures with sensor defects."""

import numpy as np

from . import transform


def smooth_spectrum(rng, bands, knots=6):
    # random knots joined by a cosine-smoothed curve
    positions = np.linspace(0.0, 1.0, knots)
    values = rng.uniform(0.1, 1.0, knots)
    grid = np.linspace(0.0, 1.0, bands) if bands > 1 else np.zeros(1)
    return np.interp(grid, positions, values)


def smooth_field(rng, lines, width, terms=3):
    rows = np.arange(lines)[:, None] / 64.0
    cols = np.arange(width)[None, :] / max(width, 8)
    field = np.zeros((lines, width))
    for _ in range(terms):
        fy, fx = rng.uniform(0.2, 3.0, 2)
        py, px = rng.uniform(0.0, 2 * np.pi, 2)
        field += rng.uniform(0.3, 1.0) * np.cos(2 * np.pi * fy * rows + py) * np.cos(
            2 * np.pi * fx * cols + px)
    return field


def generate(seed, lines, width, bands, endmembers=4, level=(2000, 30000), noise=8.0,
             stuck_band_columns=1, stuck_all_columns=1, saturated=4, zero=False):
    """Return a uint16 cube [lines, width, bands]."""
    rng = np.random.default_rng(seed)
    if zero or lines == 0:
        return np.zeros((lines, width, bands), dtype=np.uint16)

    spectra = np.stack([smooth_spectrum(rng, bands) for _ in range(endmembers)])
    logits = np.stack([smooth_field(rng, lines, width) for _ in range(endmembers)])
    weights = np.exp(2.0 * logits)
    weights /= weights.sum(axis=0, keepdims=True)

    low, high = level
    cube = np.einsum('elw,eb->lwb', weights, spectra)
    cube = low + (high - low) * cube
    cube += rng.normal(0.0, noise, cube.shape)
    cube = np.clip(np.rint(cube), 1, 65535).astype(np.uint16)

    # stuck columns, in one band or in every band
    for _ in range(stuck_band_columns):
        column = rng.integers(width)
        band = rng.integers(bands)
        cube[:, column, band] = cube[0, column, band]
    for _ in range(stuck_all_columns):
        column = rng.integers(width)
        cube[:, column, :] = cube[0, column, :]

    # saturated pixels in every band
    for _ in range(saturated):
        cube[rng.integers(lines), rng.integers(width), :] = 65535
    return cube


def full_scale(lines, width, bands, seed=0):
    """Alternating 0 and 65535 samples, the largest coefficient magnitudes."""
    rng = np.random.default_rng(seed)
    y, x, b = np.meshgrid(np.arange(lines), np.arange(width), np.arange(bands), indexing='ij')
    cube = np.where((x + y + b) % 2 == 0, 65535, 0)
    flip = rng.random((lines, width, bands)) < 0.1
    cube = np.where(flip, 65535 - cube, cube)
    return cube.astype(np.uint16)


def _analysis_rows(filter_name, length, levels):
    """Analysis matrix [coefficient, sample] of `levels` Mallat levels on `length`
    samples, edges reflected as in the transform."""
    if filter_name == '53':
        kernel = transform.forward_53_float
    else:
        def kernel(x):
            return transform.forward_97_float(x, transform.FIXED_LIFTING,
                                              transform.FIXED_SCALING)
    out = np.eye(length)
    extent = length
    for _ in range(levels):
        out[:, :extent] = kernel(out[:, :extent])
        extent = (extent + 1) // 2
    return out.T


def _strongest(rows, start, stop):
    norms = np.abs(rows[start:stop]).sum(axis=1)
    best = int(np.argmax(norms))
    return float(norms[best]), rows[start + best]


def _spatial_filters(filter_name, length, lxy):
    """Per 2D subband label, the strongest equivalent filter of each level along one
    axis: {(level, 'L' or 'H'): (norm, row)}."""
    filters = {}
    for level in range(1, lxy + 1):
        rows = _analysis_rows(filter_name, length, level)
        sizes = transform.band_lengths(length, level)
        filters[(level, 'L')] = _strongest(rows, 0, sizes[0])
        filters[(level, 'H')] = _strongest(rows, sizes[0], sizes[0] + sizes[1])
    return filters


def worst_case(width, bands, ls, lxy, filter_name, lines=64):
    """Cube whose largest coefficient reaches the largest 3D gain of this geometry.

    The equivalent analysis filters are separable, so we take the strongest filter
    of each axis and set every sample to full scale with the sign of the product of
    the three taps. Returns the cube [lines, W, NB] and the gain, the largest
    coefficient magnitude in units of full scale.
    """
    if ls:
        spectral = _strongest(_analysis_rows(filter_name, bands, ls), 0, bands)
    else:
        spectral = (1.0, np.eye(bands)[0])
    rows_y = transform.coded_rows(lines)
    best = (1.0, np.eye(width)[0], np.eye(rows_y)[0])
    if lxy:
        across = _spatial_filters(filter_name, width, lxy)
        down = _spatial_filters(filter_name, rows_y, lxy)
        for level in range(1, lxy + 1):
            pairs = [('H', 'L'), ('L', 'H'), ('H', 'H')]
            if level == lxy:
                pairs.append(('L', 'L'))
            for x_band, y_band in pairs:
                gain = across[(level, x_band)][0] * down[(level, y_band)][0]
                if gain > best[0]:
                    best = (gain, across[(level, x_band)][1], down[(level, y_band)][1])
    gain, row_x, row_y = best
    sign_b = np.where(spectral[1] < 0, -1, 1)
    sign_x = np.where(row_x < 0, -1, 1)
    sign_y = np.where(row_y[:lines] < 0, -1, 1)
    sign = sign_y[:, None, None] * sign_x[None, :, None] * sign_b[None, None, :]
    cube = np.where(sign > 0, 65535, 0).astype(np.uint16)
    return cube, gain * spectral[0]
