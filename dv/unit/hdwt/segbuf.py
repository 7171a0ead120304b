"""Segment buffer layout of doc/interface.rst (Work region, Segment buffer)."""

import dwt_ref


def row_bands(nb):
    """PB: NB rounded up to a power of two below 8, else 8."""
    if nb >= 8:
        return 8
    return 1 << (nb - 1).bit_length()


def stored_bands(nb):
    """Bands written to every row block, the zero ones past NB included."""
    pb = row_bands(nb)
    return pb if pb < 8 else 8 * ((nb + 7) // 8)


def slot_bytes(w, nb):
    return 64 * ((nb + 7) // 8) * (w // 8) * 32 * row_bands(nb)


def offset(w, nb, lxy, y, c, b):
    """Byte offset of line y, output column c (Mallat order after H1, image
    order at Lxy 0) and band b."""
    pb = row_bands(nb)
    half = w // 2
    if lxy == 0:
        g, pos = c // 8, c % 8
    elif c < half:
        g, pos = c // 4, c % 4
    else:
        g, pos = (c - half) // 4, 4 + (c - half) % 4
    row = ((b // 8) * (w // 8) + g) * 64 + y
    return row * 32 * pb + (pos * pb + b % 8) * 4


def image(coefs, lxy, filt):
    """Words {byte offset: value} of a segment of coefs[y, x, band]."""
    h, w, nb = coefs.shape
    words = {}
    for y in range(h):
        for b in range(stored_bands(nb)):
            if b < nb:
                row = [int(v) for v in coefs[y, :, b]]
                out = dwt_ref.lift(row, filt) if lxy > 0 else row
            else:
                out = [0] * w
            for c in range(w):
                words[offset(w, nb, lxy, y, c, b)] = out[c] & 0xFFFFFFFF
    return words
