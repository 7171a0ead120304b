"""Word growth of the filter cascades and the fixed-point 9/7 error."""

import functools

import numpy as np

from . import cube, transform

LENGTH = 1024


def _matrix(kernel, levels, length=LENGTH):
    """Analysis matrix [coefficient, sample] of `levels` Mallat levels."""
    out = np.eye(length)
    extent = length
    for _ in range(levels):
        out[:, :extent] = kernel(out[:, :extent])
        extent = (extent + 1) // 2
    return out.T


def _kernel(filter_name):
    if filter_name == '53':
        return transform.forward_53_float
    return lambda x: transform.forward_97_float(x, transform.FIXED_LIFTING,
                                                transform.FIXED_SCALING)


def band_norms(filter_name, levels):
    """L1 norm of the equivalent filter of every band after `levels` levels.

    Returns {name: norm}, names L<levels> and H1..H<levels>, taken at the middle
    coefficient of each band, away from the edges.
    """
    matrix = _matrix(_kernel(filter_name), levels)
    sizes = transform.band_lengths(LENGTH, levels)
    offsets = np.cumsum([0] + sizes[:-1])
    names = ['L%d' % levels] + ['H%d' % l for l in range(levels, 0, -1)]
    return {name: float(np.abs(matrix[offset + size // 2]).sum())
            for name, offset, size in zip(names, offsets, sizes)}


def word_growth(filter_name, spectral_levels=5, spatial_levels=3):
    spectral = band_norms(filter_name, spectral_levels)
    per_level = {l: band_norms(filter_name, l) for l in range(1, spatial_levels + 1)}
    spatial = per_level[spatial_levels]

    # 2D subbands: LL at the last level, three detail bands at every level
    planar = {}
    last = per_level[spatial_levels]['L%d' % spatial_levels]
    planar['LL%d' % spatial_levels] = last * last
    for level in range(1, spatial_levels + 1):
        low = per_level[level]['L%d' % level]
        high = per_level[level]['H%d' % level]
        planar['HL%d' % level] = low * high
        planar['HH%d' % level] = high * high
    spectral_name = max(spectral, key=spectral.get)
    spatial_name = max(spatial, key=spatial.get)
    planar_name = max(planar, key=planar.get)
    worst = spectral[spectral_name] * planar[planar_name]
    return {
        'spectral': (spectral_name, spectral[spectral_name]),
        'spatial': (spatial_name, spatial[spatial_name]),
        'planar': (planar_name, planar[planar_name]),
        'worst': worst,
        'bound_bits': int(np.ceil(np.log2(32768 * worst))),
    }


def bounds_report():
    lines = ['filter  spectral (worst band)  spatial, per direction  worst 2D subband'
             '  worst 3D gain  magnitude']
    for filter_name, label in (('53', '5/3'), ('97', '9/7')):
        growth = word_growth(filter_name)
        lines.append('%-7s %-22s %-23s %-17s %-14s below 2^%d' % (
            label, '%.2f (%s)' % (growth['spectral'][1], growth['spectral'][0]),
            '%.2f (%s)' % (growth['spatial'][1], growth['spatial'][0]),
            '%.2f (%s)' % (growth['planar'][1], growth['planar'][0]),
            '%.1f' % growth['worst'], growth['bound_bits']))
    return '\n'.join(lines)


def fixed_point_error(seeds=(1, 2, 3), lines=64, width=64, bands=64, ls=5, lxy=3):
    """Per-coefficient difference, in sample units, of the fixed-point 9/7
    against float64 with the real constants and with the fixed-point constants."""
    rows = []
    for seed in seeds:
        segment = cube.generate(seed, lines, width, bands)
        fixed = transform.forward(segment, ls, lxy, '97') / float(1 << transform.FRAC_BITS)
        real = transform.forward(segment, ls, lxy, '97', 'float')
        quantized = transform.forward(segment, ls, lxy, '97', 'quantized')
        rows.append((seed, np.abs(fixed - real).max(), np.sqrt(np.mean((fixed - real) ** 2)),
                     np.abs(fixed - quantized).max(),
                     np.sqrt(np.mean((fixed - quantized) ** 2)), np.abs(real).max()))
    return rows


def error_report(**kwargs):
    lines = ['seed  against real 9/7: max  rms     rounding only: max  rms      '
             'largest coefficient']
    for seed, real_max, real_rms, round_max, round_rms, peak in fixed_point_error(**kwargs):
        lines.append('%-5d %-12.3f %-10.4f %-12.4f %-12.5f %.0f' % (
            seed, real_max, real_rms, round_max, round_rms, peak))
    return '\n'.join(lines)


ACCURACY_SEEDS = (7, 8, 9, 10, 11)
ACCURACY_CAP = 0x080


@functools.lru_cache(maxsize=None)
def accuracy(seed, rate=1.0, width=64, bands=32, lines=64):
    """Criteria of the fixed-point path and of the float64 model at the same budget.

    The float64 model runs the same coder and allocation on the float64 9/7
    transform (real lifting constants) rounded to transport words the same way,
    and decodes with the real constants.
    """
    from . import criteria, segment
    from .packet import Config
    from .tree import legal_levels
    data = cube.generate(seed, lines, width, bands)
    config = Config(width=width, bands=bands, ls=min(4, legal_levels(bands)), lxy=3,
                    filter='97', lossless=False, budget=int(rate * lines * width * bands / 8),
                    layers=2, bin_cap=ACCURACY_CAP)
    fixed = segment.encode_segment(data, config)
    model = segment.encode_segment(data, config, mode='float')
    _, _, fixed_decoded = segment.decode_packet(fixed.packet)
    _, _, model_decoded = segment.decode_packet(model.packet, mode='float')
    return (criteria.all_criteria(data, fixed_decoded),
            criteria.all_criteria(data, model_decoded))


def accuracy_report(seeds=ACCURACY_SEEDS, width=64, bands=32):
    lines = ['seed  RRMSE fixed  RRMSE float  ratio     MAD fixed  MAD float  ratio']
    for seed in seeds:
        fixed, model = accuracy(seed, width=width, bands=bands)
        lines.append('%-5d %-12.6f %-12.6f %-9.4f %-10.1f %-10.1f %.4f' % (
            seed, fixed['RRMSE'], model['RRMSE'], fixed['RRMSE'] / model['RRMSE'],
            fixed['MAD'], model['MAD'], fixed['MAD'] / model['MAD']))
    return '\n'.join(lines)
