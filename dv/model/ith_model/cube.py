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


# (amp, per, ph, fx, px, fy, py) of the three endmembers of the reference
# sine mixture
SINE_BASE = 6774
SINE_ENDMEMBERS = (
    (11678, 115.072, 4.6875, 0.075, 5.74, 0.2325, 4.50),
    (11329, 133.12, 2.90625, 0.23, 1.06, 0.135, 0.91),
    (9772, 121.024, 3.8875, 0.155, 4.38, 0.2275, 0.68),
)


def sine_constants(variant):
    """Base and endmember constants: the reference set for variant 0, and a
    seeded draw around it for any other."""
    if variant == 0:
        return SINE_BASE, SINE_ENDMEMBERS
    rng = np.random.default_rng([variant, 7])
    base = int(rng.integers(2000, 12000))
    endmembers = tuple(
        (int(rng.integers(6000, 14000)), float(rng.uniform(60.0, 160.0)),
         float(rng.uniform(0.0, 2 * np.pi)), float(rng.uniform(0.05, 0.25)),
         float(rng.uniform(0.0, 2 * np.pi)), float(rng.uniform(0.05, 0.25)),
         float(rng.uniform(0.0, 2 * np.pi)))
        for _ in range(3))
    return base, endmembers


def sine_mixture(seed, lines, width, bands, variant=0, noise=8, defects=True, first_line=0):
    """Mixture of three sinusoidal spectra with smoothly varying abundances,
    uniform integer noise in [-noise, noise], then one stuck column in one band
    and three saturated pixels. The constants come from sine_constants(variant),
    the noise and defect positions from seed."""
    base, endmembers = sine_constants(variant)
    rng = np.random.default_rng([seed, variant])
    y = np.arange(first_line, first_line + lines, dtype=np.float64)[:, None, None]
    x = np.arange(width, dtype=np.float64)[None, :, None]
    b = np.arange(bands, dtype=np.float64)[None, None, :]
    abundance = [1.2 + np.sin(fx * x + px) * np.cos(fy * y + py)
                 for _, _, _, fx, px, fy, py in endmembers]
    total = sum(abundance)
    cube = np.full((lines, width, bands), float(base))
    for a, (amp, per, ph, _, _, _, _) in zip(abundance, endmembers):
        cube = cube + a / total * amp * (1 + np.sin(2 * np.pi * b / per + ph))
    cube = np.floor(cube) + rng.integers(-noise, noise + 1, cube.shape)
    cube = np.clip(cube, 0, 65535).astype(np.uint16)
    if defects and lines:
        cube[:, rng.integers(width), rng.integers(bands)] = rng.integers(0, 65536)
        for _ in range(3):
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
