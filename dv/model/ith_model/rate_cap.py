"""Smallest bin cap that still fills a lossy budget (target 3)."""

from concurrent.futures import ProcessPoolExecutor

from . import cube, packet as pk, segment
from .tree import legal_levels

# shapes of the four-stream mix: context camera, thermal, two spectrometers
SHAPES = ((64, 1), (32, 4), (16, 32), (32, 16))
SEEDS = (1, 2, 3)
# (family, variant, seed): the test cube generator, and the sine mixture with
# its reference constants and with three seeded sets of constants
CUBES = tuple(('generator', 0, seed) for seed in SEEDS) + \
    tuple(('mixture', 0, seed) for seed in SEEDS) + \
    tuple(('mixture', variant, 1) for variant in (1, 2, 3))
MARGIN_FILL = 0.98
TARGET_FILL = 0.97
LARGEST_CAP = 0x200
GROUP_END = 64

# BIN_CAP (8.4) for each budget in bits a sample: a rate cap of the budget
# itself, which sits above every knee of knee_table() over SHAPES and CUBES
RULE = {0.5: 0x008, 1.0: 0x010, 2.0: 0x020, 4.0: 0x040}


def rule_cap(bpppb):
    """BIN_CAP of the rule for a budget; budgets between rows take the next row up."""
    for rate in sorted(RULE):
        if bpppb <= rate:
            return RULE[rate]
    return LARGEST_CAP


def lane_cycles_a_sample(data, config):
    """Lane cycles a sample of the weight rule: the bins the model codes, plus the
    end of every group (flush, lengths and store drain) at GROUP_END cycles."""
    codes = segment.encode_segment(data, config).codes or []
    groups = len(codes)
    return (sum(code.bins for code in codes) + GROUP_END * groups) / data.size


def lossy_config(width, bands, bpppb, cap, lines=64):
    return pk.Config(width=width, bands=bands, ls=min(3, legal_levels(bands)), lxy=3,
                     filter='97', lossless=False, budget=int(bpppb * lines * width * bands / 8),
                     bin_cap=cap)


def test_cube(source, lines, width, bands):
    family, variant, seed = source
    if family == 'generator':
        return cube.generate(seed, lines, width, bands)
    return cube.sine_mixture(seed, lines, width, bands, variant)


def fill(width, bands, bpppb, cap, source):
    """Coded size of one 64-line segment over its budget."""
    data = test_cube(source, 64, width, bands)
    config = lossy_config(width, bands, bpppb, cap)
    return len(segment.encode_segment(data, config).packet) / config.budget


def smallest_cap(width, bands, bpppb, source, wanted=MARGIN_FILL):
    """Where one case first reaches the fill, by bisection. The fill is not
    monotonic in the cap past that knee (it wanders between about 97% and 100% as
    the allocation's last steps fall), so this only gives a start for the scan."""
    low, high = 0, LARGEST_CAP
    while high - low > 1:
        middle = (low + high) // 2
        if fill(width, bands, bpppb, middle, source) >= wanted:
            high = middle
        else:
            low = middle
    return high


def _smallest(case):
    return case, smallest_cap(*case)


def _fill(case):
    return case, fill(*case)


def knee_table(rates=(0.5, 1.0, 2.0, 4.0), shapes=SHAPES, cubes=CUBES, wanted=MARGIN_FILL,
               jobs=2):
    """{rate: knee}: the smallest cap at or above the median knee of the cases at
    which every case fills at least `wanted`."""
    table = {}
    with ProcessPoolExecutor(jobs) as pool:
        for rate in rates:
            cases = [(width, bands, rate, source) for width, bands in shapes for source in cubes]
            knees = sorted(dict(pool.map(_smallest, cases)).values())
            cap = knees[len(knees) // 2]
            while cap <= LARGEST_CAP:
                fills = dict(pool.map(_fill, [(w, b, r, cap, s) for w, b, r, s in cases]))
                if min(fills.values()) >= wanted:
                    break
                cap += 1
            table[rate] = cap
    return table


def rule_fills(rates=(0.5, 1.0, 2.0, 4.0), shapes=SHAPES, cubes=CUBES, jobs=2):
    """{rate: {(width, bands, cube): (fill, bins a coefficient)}} at the rule's cap."""
    table = {}
    with ProcessPoolExecutor(jobs) as pool:
        for rate in rates:
            cases = [(width, bands, rate, rule_cap(rate), source)
                     for width, bands in shapes for source in cubes]
            table[rate] = dict(pool.map(_fill_and_work, cases))
    return table


def _fill_and_work(case):
    width, bands, bpppb, cap, source = case
    data = test_cube(source, 64, width, bands)
    config = lossy_config(width, bands, bpppb, cap)
    encoded = segment.encode_segment(data, config)
    bins = sum(code.bins for code in encoded.codes) / data.size
    return (width, bands, source), (len(encoded.packet) / config.budget, bins)


def cap_report(jobs=2):
    knees = knee_table(jobs=jobs)
    lines = ['bpppb  knee  BIN_CAP  fill at BIN_CAP    bins a coefficient']
    for rate, cases in rule_fills(jobs=jobs).items():
        fills = [fill for fill, _ in cases.values()]
        work = [bins for _, bins in cases.values()]
        lines.append('%-6.1f %03x   %03x      %.2f%% to %.2f%%   %.2f to %.2f' % (
            rate, knees[rate], rule_cap(rate), 100 * min(fills), 100 * max(fills),
            min(work), max(work)))
    return '\n'.join(lines)
