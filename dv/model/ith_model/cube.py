"""Seeded test cubes: endmember mixtures with sensor defects."""

import numpy as np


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
