"""Smallest bin cap that still fills a lossy budget (target 3)."""

from concurrent.futures import ProcessPoolExecutor

from . import cube, packet as pk, segment
from .tree import legal_levels

# shapes of the four-stream mix: context camera, thermal, two spectrometers
SHAPES = ((64, 1), (32, 4), (16, 32), (32, 16))
SEEDS = (1, 2, 3)
MARGIN_FILL = 0.98
TARGET_FILL = 0.97
LARGEST_CAP = 0x100
GROUP_END = 64

# BIN_CAP (8.4) for each budget in bits a sample, from cap_table() with
# MARGIN_FILL over SHAPES and SEEDS
RULE = {0.5: 0x008, 1.0: 0x00F, 2.0: 0x01F, 4.0: 0x041}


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


def fill(width, bands, bpppb, cap, seed):
    """Coded size of one 64-line segment over its budget."""
    data = cube.generate(seed, 64, width, bands)
    config = lossy_config(width, bands, bpppb, cap)
    return len(segment.encode_segment(data, config).packet) / config.budget


def smallest_cap(width, bands, bpppb, seed, wanted=MARGIN_FILL):
    """Where one case first reaches the fill, by bisection. The fill is not
    monotonic in the cap past that knee (it wanders between about 97% and 100% as
    the allocation's last steps fall), so this only gives a start for the scan."""
    low, high = 0, LARGEST_CAP
    while high - low > 1:
        middle = (low + high) // 2
        if fill(width, bands, bpppb, middle, seed) >= wanted:
            high = middle
        else:
            low = middle
    return high


def _smallest(case):
    return case, smallest_cap(*case)


def _fill(case):
    return case, fill(*case)


def cap_table(rates=(0.5, 1.0, 2.0, 4.0), shapes=SHAPES, seeds=SEEDS, wanted=MARGIN_FILL,
              jobs=2):
    """{rate: (cap, {(width, bands, seed): fill at cap})}: the smallest cap at or above
    the median knee of the cases at which every case fills at least `wanted`."""
    table = {}
    with ProcessPoolExecutor(jobs) as pool:
        for rate in rates:
            cases = [(width, bands, rate, seed) for width, bands in shapes for seed in seeds]
            knees = sorted(dict(pool.map(_smallest, cases)).values())
            cap = knees[len(knees) // 2]
            while cap <= LARGEST_CAP:
                fills = dict(pool.map(_fill, [(w, b, r, cap, s) for w, b, r, s in cases]))
                if min(fills.values()) >= wanted:
                    break
                cap += 1
            table[rate] = (cap, {(w, b, s): f for (w, b, _, _, s), f in fills.items()})
    return table


def cap_report(jobs=2):
    lines = ['bpppb  BIN_CAP  bins  fill over the cases']
    for rate, (cap, fills) in cap_table(jobs=jobs).items():
        lines.append('%-6.1f %03x      %-5.3g %.2f%% to %.2f%%' % (
            rate, cap, cap / 16, 100 * min(fills.values()), 100 * max(fills.values())))
    return '\n'.join(lines)
