"""Fixed-point and float64 3D wavelet transform of one segment."""

import math

import numpy as np

from . import layout

FRAC_BITS = 5
SAMPLE_OFFSET = 32768

CONST_BITS = 16
K97 = 1.230174105
ALPHA, BETA, GAMMA, DELTA = -103949, -3472, 57862, 29066
ZETA_L, ZETA_H = 75340, 57007
REAL_LIFTING = (-1.586134342, -0.052980118, 0.882911075, 0.443506852)
REAL_SCALING = (math.sqrt(2.0) / K97, K97 / math.sqrt(2.0))
FIXED_LIFTING = tuple(c / float(1 << CONST_BITS) for c in (ALPHA, BETA, GAMMA, DELTA))
FIXED_SCALING = (ZETA_L / float(1 << CONST_BITS), ZETA_H / float(1 << CONST_BITS))


# neighbours with whole-sample reflection

def _right_even(even, odd_count):
    if even.shape[-1] > odd_count:
        return even[..., 1:]
    return np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)


def _odd_neighbours(odd, even_count):
    left = np.concatenate([odd[..., :1], odd[..., :even_count - 1]], axis=-1)
    if odd.shape[-1] < even_count:
        right = np.concatenate([odd, odd[..., -1:]], axis=-1)
    else:
        right = odd[..., :even_count]
    return left, right


# one-dimensional lifting along the last axis, low half first

def forward_53(x):
    even, odd = x[..., 0::2], x[..., 1::2]
    odd_count, even_count = odd.shape[-1], even.shape[-1]
    d = odd - ((even[..., :odd_count] + _right_even(even, odd_count)) >> 1)
    left, right = _odd_neighbours(d, even_count)
    s = even + ((left + right + 2) >> 2)
    return np.concatenate([s, d], axis=-1)


def inverse_53(y):
    n = y.shape[-1]
    even_count = (n + 1) // 2
    s, d = y[..., :even_count], y[..., even_count:]
    left, right = _odd_neighbours(d, even_count)
    even = s - ((left + right + 2) >> 2)
    odd = d + ((even[..., :d.shape[-1]] + _right_even(even, d.shape[-1])) >> 1)
    x = np.empty_like(y)
    x[..., 0::2] = even
    x[..., 1::2] = odd
    return x


def _step_fixed(c, a, b):
    return (c * (a + b) + (1 << (CONST_BITS - 1))) >> CONST_BITS


def forward_97(x):
    even, odd = x[..., 0::2].copy(), x[..., 1::2].copy()
    odd_count, even_count = odd.shape[-1], even.shape[-1]
    for odd_c, even_c in ((ALPHA, BETA), (GAMMA, DELTA)):
        odd += _step_fixed(odd_c, even[..., :odd_count], _right_even(even, odd_count))
        left, right = _odd_neighbours(odd, even_count)
        even += _step_fixed(even_c, left, right)
    low = (ZETA_L * even + (1 << (CONST_BITS - 1))) >> CONST_BITS
    high = (ZETA_H * odd + (1 << (CONST_BITS - 1))) >> CONST_BITS
    return np.concatenate([low, high], axis=-1)


def forward_97_float(x, lifting=REAL_LIFTING, scaling=REAL_SCALING):
    even, odd = x[..., 0::2].astype(np.float64), x[..., 1::2].astype(np.float64)
    odd_count, even_count = odd.shape[-1], even.shape[-1]
    alpha, beta, gamma, delta = lifting
    for odd_c, even_c in ((alpha, beta), (gamma, delta)):
        odd = odd + odd_c * (even[..., :odd_count] + _right_even(even, odd_count))
        left, right = _odd_neighbours(odd, even_count)
        even = even + even_c * (left + right)
    return np.concatenate([scaling[0] * even, scaling[1] * odd], axis=-1)


def inverse_97_float(y, lifting=REAL_LIFTING, scaling=REAL_SCALING):
    n = y.shape[-1]
    even_count = (n + 1) // 2
    even = y[..., :even_count] / scaling[0]
    odd = y[..., even_count:] / scaling[1]
    odd_count = odd.shape[-1]
    alpha, beta, gamma, delta = lifting
    for odd_c, even_c in ((gamma, delta), (alpha, beta)):
        left, right = _odd_neighbours(odd, even_count)
        even = even - even_c * (left + right)
        odd = odd - odd_c * (even[..., :odd_count] + _right_even(even, odd_count))
    x = np.empty(y.shape, dtype=np.float64)
    x[..., 0::2] = even
    x[..., 1::2] = odd
    return x


def forward_53_float(x):
    even, odd = x[..., 0::2].astype(np.float64), x[..., 1::2].astype(np.float64)
    odd_count, even_count = odd.shape[-1], even.shape[-1]
    d = odd - 0.5 * (even[..., :odd_count] + _right_even(even, odd_count))
    left, right = _odd_neighbours(d, even_count)
    return np.concatenate([even + 0.25 * (left + right), d], axis=-1)


# multilevel application on the low part of one axis

def _apply(array, axis, function, extent):
    """Run function on array[..., :extent, ...] along axis, in place."""
    moved = np.moveaxis(array, axis, -1)
    moved[..., :extent] = function(moved[..., :extent])


def _forward_97_quantized(x):
    return forward_97_float(x, FIXED_LIFTING, FIXED_SCALING)


def _kernels(filter_name, mode):
    """mode 'fixed', 'float' (real constants) or 'quantized' (float64 with the
    fixed-point constants, which isolates the rounding error)."""
    if mode == 'fixed':
        return forward_53 if filter_name == '53' else forward_97
    if filter_name == '53':
        return forward_53_float
    return _forward_97_quantized if mode == 'quantized' else forward_97_float


def band_lengths(n, levels):
    lows = n
    highs = []
    for _ in range(levels):
        highs.append(lows // 2)
        lows = (lows + 1) // 2
    return [lows] + highs[::-1]


def fold_rows(lines, coded_rows):
    """Source row of every coded row of a partial segment."""
    if lines == 1:
        return np.zeros(coded_rows, dtype=np.int64)
    rows = np.arange(coded_rows)
    period = 2 * (lines - 1)
    m = rows % period
    return np.where(m < lines, m, period - m)


def coded_rows(lines):
    return 8 * ((lines + 7) // 8)


def level_shift(segment, filter_name, mode='fixed'):
    x = segment.astype(np.int64) - SAMPLE_OFFSET
    if mode != 'fixed':
        return x.astype(np.float64)
    return x << FRAC_BITS if filter_name == '97' else x


def spectral(words, ls, filter_name, mode='fixed'):
    kernel = _kernels(filter_name, mode)
    out = words.copy()
    extent = out.shape[-1]
    for _ in range(ls):
        _apply(out, out.ndim - 1, kernel, extent)
        extent = (extent + 1) // 2
    return out


def horizontal(words, level, filter_name, mode='fixed'):
    """Level `level` horizontal step on the LL region of words [rows, W, NB]."""
    out = words.copy()
    rows, width = out.shape[0] >> (level - 1), out.shape[1] >> (level - 1)
    region = out[:rows]
    _apply(region, 1, _kernels(filter_name, mode), width)
    return out


def vertical(words, level, filter_name, mode='fixed'):
    out = words.copy()
    rows, width = out.shape[0] >> (level - 1), out.shape[1] >> (level - 1)
    region = out[:, :width]
    _apply(region, 0, _kernels(filter_name, mode), rows)
    return out


def after_h1(segment, ls, lxy, filter_name, mode='fixed'):
    """Spectral levels and H1 of the true lines [H, W, NB]."""
    words = spectral(level_shift(segment, filter_name, mode), ls, filter_name, mode)
    if lxy >= 1:
        words = horizontal(words, 1, filter_name, mode)
    return words


def forward(segment, ls, lxy, filter_name, mode='fixed'):
    """Mallat image [Hc, W, NB] of a segment [H, W, NB], H >= 1.

    mode 'fixed' gives transport words (5 fraction bits for 9/7), mode 'float'
    gives float64 coefficients in sample units.
    """
    lines = segment.shape[0]
    words = after_h1(segment, ls, lxy, filter_name, mode)
    words = words[fold_rows(lines, coded_rows(lines))]
    for level in range(1, lxy + 1):
        if level > 1:
            words = horizontal(words, level, filter_name, mode)
        words = vertical(words, level, filter_name, mode)
    return words


def inverse(coefficients, ls, lxy, filter_name, scaling='fixed'):
    """Inverse of the Mallat image; exact integers for 5/3, float64 for 9/7.

    For 9/7 the input is in sample units and the lifting constants are the
    fixed-point ones (scaling 'fixed') or the real ones (scaling 'float').
    """
    if filter_name == '53':
        out = np.array(coefficients, dtype=np.int64)
        kernel = inverse_53
    else:
        out = np.array(coefficients, dtype=np.float64)
        if scaling == 'fixed':
            def kernel(y):
                return inverse_97_float(y, FIXED_LIFTING, FIXED_SCALING)
        else:
            kernel = inverse_97_float

    for level in range(lxy, 0, -1):
        rows, width = out.shape[0] >> (level - 1), out.shape[1] >> (level - 1)
        _apply(out[:, :width], 0, kernel, rows)
        _apply(out[:rows], 1, kernel, width)

    extents = []
    extent = out.shape[-1]
    for _ in range(ls):
        extents.append(extent)
        extent = (extent + 1) // 2
    for extent in reversed(extents):
        _apply(out, out.ndim - 1, kernel, extent)
    return out


def to_samples(values, filter_name):
    """Inverse output back to uint16 samples."""
    if filter_name == '53' and values.dtype.kind == 'i':
        return np.clip(values + SAMPLE_OFFSET, 0, 65535).astype(np.uint16)
    return np.clip(np.rint(values + SAMPLE_OFFSET), 0, 65535).astype(np.uint16)


# group layout

def local_to_mallat(lxy, coded, width):
    """Row and column of every local group position, for group (0, 0) and strides.

    Returns (row_base, row_step, col_base, col_step), each [8, 8], so that the
    global row of group row gr is row_base + gr * row_step.
    """
    row_base = np.zeros((8, 8), dtype=np.int64)
    row_step = np.zeros((8, 8), dtype=np.int64)
    col_base = np.zeros((8, 8), dtype=np.int64)
    col_step = np.zeros((8, 8), dtype=np.int64)
    for y in range(8):
        for x in range(8):
            level = position_level(max(y, x), lxy)
            m = 8 >> level
            row_step[y, x] = m
            col_step[y, x] = m
            row_base[y, x] = (y % m) + (0 if y < m else coded >> level)
            col_base[y, x] = (x % m) + (0 if x < m else width >> level)
    return row_base, row_step, col_base, col_step


def position_level(v, lxy):
    """Spatial level of a local coordinate; lxy for the LL block."""
    if v < (8 >> lxy):
        return lxy
    level = 1
    while v < (8 >> level):
        level += 1
    return level


def groups(mallat, lxy):
    """Group-major view [G, NB, 8, 8] of a Mallat image [Hc, W, NB]."""
    coded, width, bands = mallat.shape
    row_base, row_step, col_base, col_step = local_to_mallat(lxy, coded, width)
    group_rows, group_cols = coded // 8, width // 8
    gr = np.arange(group_rows)[:, None, None, None]
    gc = np.arange(group_cols)[None, :, None, None]
    rows = row_base[None, None] + gr * row_step[None, None]
    cols = col_base[None, None] + gc * col_step[None, None]
    rows, cols = np.broadcast_arrays(rows, cols)
    picked = mallat[rows, cols]               # [GR, GC, 8, 8, NB]
    picked = picked.reshape(group_rows * group_cols, 8, 8, bands)
    return np.moveaxis(picked, 3, 1).copy()


def ungroup(group_array, lxy, coded, width):
    """Inverse of groups()."""
    bands = group_array.shape[1]
    row_base, row_step, col_base, col_step = local_to_mallat(lxy, coded, width)
    group_rows, group_cols = coded // 8, width // 8
    gr = np.arange(group_rows)[:, None, None, None]
    gc = np.arange(group_cols)[None, :, None, None]
    rows = row_base[None, None] + gr * row_step[None, None]
    cols = col_base[None, None] + gc * col_step[None, None]
    rows, cols = np.broadcast_arrays(rows, cols)
    mallat = np.zeros((coded, width, bands), dtype=group_array.dtype)
    values = np.moveaxis(group_array, 1, 3).reshape(group_rows, group_cols, 8, 8, bands)
    mallat[rows, cols] = values
    return mallat


def sign_magnitude(words, filter_name):
    words = np.asarray(words, dtype=np.int64)
    magnitude = np.abs(words)
    if filter_name == '97':
        magnitude = (magnitude + 16) >> 5
    return words < 0, magnitude


def float_to_words(coefficients):
    """Float64 coefficients in sample units to transport words (nearest)."""
    return np.floor(coefficients * (1 << FRAC_BITS) + 0.5).astype(np.int64)


# memory images

def _u32(words):
    return np.asarray(words, dtype=np.int64).astype(np.uint32)


def segment_buffer_image(h1_words, lxy, lines_in_slot=64):
    """Bytes of the segment buffer slot, strip by strip; lines past H are left zero.

    A row of group column g keeps the H1 low outputs 4g to 4g + 3 and then the
    high outputs of the same indices, or at Lxy 0 its eight columns in order.
    """
    lines, width, bands = h1_words.shape
    w8, nbb, row = width // 8, (bands + 7) // 8, layout.row_bands(bands)
    if lxy >= 1:
        low = np.arange(width // 2).reshape(w8, 4)
        columns = np.concatenate([low, low + width // 2], axis=1).reshape(-1)
    else:
        columns = np.arange(width)
    padded = np.zeros((lines, width, nbb * row), dtype=np.int64)
    padded[:, :, :bands] = h1_words[:, columns]
    blocks = padded.reshape(lines, w8, 8, nbb, row)         # y, g, c, bb, j
    image = np.zeros((nbb, w8, lines_in_slot, 8, row), dtype=np.uint32)
    image[:, :, :lines] = _u32(np.transpose(blocks, (3, 1, 0, 2, 4)))
    return image.astype('<u4').tobytes()


def coefficient_store_image(mallat_words, lxy):
    """Bytes of the coefficient store: group g at g * 256 * NB, word 64k + 8y + x."""
    return _u32(groups(mallat_words, lxy)).astype('<u4').tobytes()
