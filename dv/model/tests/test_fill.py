"""Target 3 on the allocation: a segment in which the allocation cut at least one
group fills at least 97% of its budget."""

import pytest

from ith_model import cube, packet as pk, rate_cap, segment
from ith_model.tree import legal_levels

# mixtures of three smooth spectra with noise of 64, at the table's caps
SHAPES = ((16, 32), (32, 16), (32, 4), (16, 11), (64, 1), (8, 24))
SEEDS = (1, 2, 3, 4)
RATES = (0.5, 1.0, 2.0)
# W, NB and rate of the sine mixture cases, and those that miss the target
MIXTURE_CASES = ((16, 32, 2.0), (16, 32, 1.0), (16, 32, 4.0), (8, 24, 1.0), (8, 16, 0.5))
MIXTURE_SEEDS = (1, 2, 3)
MIXTURE_MISS = {(8, 16, 0.5): 'seed 3 fills 472 of 512 bytes (92.2%): with eight groups the '
                              'fill of whole hull steps cannot come closer (README, known issues)'}


def cut_groups(encoded):
    """Groups whose kept chunks stop before the last point of their hull."""
    if not encoded.hulls:
        return 0
    return sum(1 for points, cut in zip(encoded.hulls, encoded.cuts)
               if points and cut[-1] != points[-1].chunk)


def fill_case(width, bands, rate, seed, mixture=False):
    if mixture:
        data = cube.sine_mixture(seed, 64, width, bands)
    else:
        data = cube.generate(seed, 64, width, bands, endmembers=3, noise=64.0)
    config = pk.Config(width=width, bands=bands, ls=min(3, legal_levels(bands)), lxy=3,
                       filter='97', lossless=False, budget=int(rate * 64 * width * bands / 8),
                       bin_cap=rate_cap.rule_cap(rate))
    encoded = segment.encode_segment(data, config)
    return len(encoded.packet), config.budget, cut_groups(encoded)


@pytest.mark.parametrize('width,bands', SHAPES)
@pytest.mark.parametrize('rate', RATES)
def test_fill_of_cut_segments(rate, width, bands):
    checked, short = 0, []
    for seed in SEEDS:
        size, budget, cut = fill_case(width, bands, rate, seed)
        assert size <= budget, (seed, size, budget)
        if not cut:
            continue
        checked += 1
        if size < rate_cap.TARGET_FILL * budget:
            short.append('seed %d: %d of %d bytes (%.1f%%), %d groups cut' % (
                seed, size, budget, 100 * size / budget, cut))
    assert not short, 'W %d NB %d at %.1f bpppb, BIN_CAP %03x: %s' % (
        width, bands, rate, rate_cap.rule_cap(rate), '; '.join(short))


def test_fill_cases_cut():
    """The cases above must include cut segments, or the fill goes unchecked."""
    cuts = sum(bool(fill_case(16, 32, rate, seed)[2]) for rate in RATES for seed in SEEDS)
    assert cuts >= len(RATES) * len(SEEDS) // 2, cuts


@pytest.mark.parametrize('width,bands,rate', MIXTURE_CASES)
def test_fill_of_sine_mixture(width, bands, rate, request):
    """The sine mixture at the table's cap: every group has more to code than the
    budget allows, so every segment must fill at least 97%."""
    if (width, bands, rate) in MIXTURE_MISS:
        request.applymarker(pytest.mark.xfail(strict=True, reason='target 3 missed: ' +
                                              MIXTURE_MISS[(width, bands, rate)]))
    short = []
    for seed in MIXTURE_SEEDS:
        size, budget, cut = fill_case(width, bands, rate, seed, mixture=True)
        assert size <= budget, (seed, size, budget)
        if size < rate_cap.TARGET_FILL * budget or not cut:
            short.append('seed %d: %d of %d bytes (%.1f%%), %d groups cut' % (
                seed, size, budget, 100 * size / budget, cut))
    assert not short, 'W %d NB %d at %.1f bpppb, BIN_CAP %03x: %s' % (
        width, bands, rate, rate_cap.rule_cap(rate), '; '.join(short))
