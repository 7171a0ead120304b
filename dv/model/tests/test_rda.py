import random

import pytest

from ith_model import rda


def test_lq():
    assert rda.lq(1) == 0
    assert rda.lq(12) == 28
    assert rda.lq(2) == 8 and rda.lq(3) == 12
    assert rda.lq(255) == 8 * 7 + 7


def test_slope_bin_clamps():
    assert rda.slope_bin(1, 1) == 64
    assert rda.slope_bin(1 << 30, 1) == 0
    assert rda.slope_bin(1, 1 << 60) == 511
    assert rda.slope_bin(0, 5) == 511


def random_curve(rng, count):
    rates, distortions = [], []
    rate = distortion = 0
    for _ in range(count):
        rate += rng.choice([0, 0, 8, 9, 16, 40, 100])
        distortion += rng.choice([0, 1, 10, 1000, 10 ** 6])
        rates.append(rate)
        distortions.append(distortion)
    return rates, distortions


@pytest.mark.parametrize('seed', range(20))
def test_hull_bins_fall(seed):
    rng = random.Random(seed)
    rates, distortions = random_curve(rng, rng.randint(0, 60))
    points = rda.hull(rates, distortions)
    bins = [p.bin for p in points]
    assert all(a > b for a, b in zip(bins, bins[1:]))
    previous_rate = previous_distortion = 0
    for point in points:
        assert point.distortion > previous_distortion
        assert point.rate >= previous_rate
        assert point.step == point.rate - previous_rate
        assert point.bin == rda.slope_bin(point.step, point.distortion - previous_distortion)
        previous_rate, previous_distortion = point.rate, point.distortion
    chunks = [p.chunk for p in points]
    assert chunks == sorted(chunks)


def test_hull_drops_flat_and_pops_same_rate():
    points = rda.hull([8, 8, 16, 16, 24], [100, 200, 200, 300, 301])
    assert [p.chunk for p in points] == [1, 3, 4]


def test_threshold_and_fill():
    rng = random.Random(3)
    hulls = [rda.hull(*random_curve(rng, 40)) for _ in range(30)]
    total = sum(p.step for h in hulls for p in h)
    for available in (0, 50, total // 3, total // 2, total, total + 10):
        chosen, used, level = rda.allocate(hulls, available)
        assert used <= available
        assert used == sum(h[i].rate if i >= 0 else 0 for h, i in zip(hulls, chosen))
        for h, i in zip(hulls, chosen):
            assert all(p.bin >= level - 3 for p in h[:i + 1])
        if available >= total:
            assert used == total


def test_fill_walks_groups_in_order():
    # bin b*-1 steps of 30, 50 and 20 bits with 60 bits left: groups 0 and 2 fill
    def point(chunk, rate, slope):
        return rda.HullPoint(chunk, rate, 1, slope, rate)
    hulls = [[point(0, 30, 511)], [point(0, 50, 511)], [point(0, 20, 511)]]
    chosen, used, level = rda.allocate(hulls, 60)
    assert level == 512 and chosen == [0, -1, 0] and used == 50
    hulls = [[point(0, 30, 99)], [point(0, 50, 99)], [point(0, 20, 99)], [point(0, 5, 101)]]
    chosen, used, level = rda.allocate(hulls, 60)
    assert level == 100
    assert chosen == [0, -1, 0, 0] and used == 55


def test_fill_bins_below_threshold():
    # the example of the specification: 900 bits left; group 0 takes its steps of
    # b* - 1 and b* - 2 and stops at b* - 4, group 1's b* - 2 step of 250 bits does
    # not fit, group 2 takes its b* - 3 step; group 3 holds the bin b* - 1 rate
    # that keeps b* at 100
    def point(chunk, rate, slope, step):
        return rda.HullPoint(chunk, rate, 1, slope, step)
    top = [point(0, 1000, 100, 1000)]
    hulls = [top + [point(1, 1300, 99, 300), point(2, 1700, 98, 400),
                    point(3, 1750, 96, 50)],
             top + [point(1, 1250, 98, 250)],
             top + [point(1, 1150, 97, 150)],
             [point(0, 1000, 99, 1000)]]
    chosen, used, level = rda.allocate(hulls, 3900)
    assert level == 100
    assert chosen == [2, 0, 1, -1] and used == 3850
    # a step that does not fit ends the group's fill, also before a smaller one
    hulls = [top + [point(1, 1500, 99, 500), point(2, 1510, 98, 10)],
             [point(0, 3000, 100, 3000)]]
    chosen, used, level = rda.allocate(hulls, 4100)
    assert level == 100 and chosen == [0, 0] and used == 4000


def test_layers_nested():
    rng = random.Random(4)
    hulls = [rda.hull(*random_curve(rng, 40)) for _ in range(20)]
    total = sum(p.step for h in hulls for p in h)
    cuts = rda.allocate_layers(hulls, total // 2, 4)
    for earlier, later in zip(cuts, cuts[1:]):
        assert all(a <= b for a, b in zip(earlier, later))
    assert rda.layer_budgets(1000, 4) == [125, 250, 500, 1000]
    assert rda.layer_budgets(1000, 2) == [500, 1000]
