"""Spatial transform of doc/algorithm.rst, written from the specification."""

import numpy as np

ALPHA, BETA, GAMMA, DELTA = -103949, -3472, 57862, 29066
ZETA_L, ZETA_H = 75340, 57007


def wrap32(v):
    return ((int(v) + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def reflect(i, n):
    if n == 1:
        return 0
    period = 2 * (n - 1)
    i = abs(i) % period
    return i if i < n else period - i


def step(c, a, b):
    return (c * (a + b) + 32768) >> 16


def lift53(x):
    n = len(x)
    nh = n // 2
    nl = (n + 1) // 2
    d = [wrap32(x[2 * k + 1] - ((x[2 * k] + x[reflect(2 * k + 2, n)]) >> 1)) for k in range(nh)]

    def dd(k):
        if k < 0:
            k = -k - 1
        if k >= nh:
            k = 2 * nh - 1 - k
        return d[k]

    s = [wrap32(x[2 * k] + ((dd(k - 1) + dd(k) + 2) >> 2)) for k in range(nl)]
    return s, d


def lift97(x):
    n = len(x)
    y = list(x)
    for c, parity in ((ALPHA, 1), (BETA, 0), (GAMMA, 1), (DELTA, 0)):
        prev = list(y)
        for i in range(parity, n, 2):
            y[i] = wrap32(prev[i] + step(c, prev[reflect(i - 1, n)], prev[reflect(i + 1, n)]))
    low = [wrap32(step(ZETA_L, y[i], 0)) for i in range(0, n, 2)]
    high = [wrap32(step(ZETA_H, y[i], 0)) for i in range(1, n, 2)]
    return low, high


def lift(x, filt):
    """One level on a 1D signal; returns the Mallat-ordered signal."""
    low, high = lift97(x) if filt else lift53(x)
    return low + high


def hpass(a, filt):
    """Horizontal level on every row of a 2D int array (object dtype)."""
    out = np.empty_like(a)
    for r in range(a.shape[0]):
        out[r, :] = lift([int(v) for v in a[r, :]], filt)
    return out


def vpass(a, filt):
    return hpass(a.T, filt).T


def fold(r, h):
    if h == 1:
        return 0
    m = r % (2 * (h - 1))
    return m if m < h else 2 * (h - 1) - m
