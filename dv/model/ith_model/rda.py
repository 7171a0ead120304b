"""Rate allocation: hulls, slope histogram, threshold, fill and layers."""

SLOPE_BINS = 512
SLOPE_OFFSET = 64
LAYER_SHIFTS = (3, 2, 1, 0)


def lq(x):
    """8 e + m: leading-one position and the three bits below it."""
    e = x.bit_length() - 1
    return 8 * e + (((x << 3) >> e) & 7)


def slope_bin(rate_step, distortion_step):
    # A step that adds distortion at no rate gets the steepest bin.
    if rate_step <= 0:
        return SLOPE_BINS - 1
    return min(max(lq(distortion_step) - lq(rate_step) + SLOPE_OFFSET, 0), SLOPE_BINS - 1)


class HullPoint:
    __slots__ = ('chunk', 'rate', 'distortion', 'bin', 'step')

    def __init__(self, chunk, rate, distortion, slope, step):
        self.chunk, self.rate, self.distortion, self.bin, self.step = (
            chunk, rate, distortion, slope, step)

    def __repr__(self):
        return 'HullPoint(k=%d, R=%d, D=%d, bin=%d)' % (
            self.chunk, self.rate, self.distortion, self.bin)


def hull(rates, distortions):
    """Upper convex hull of (R_k, D_k) preceded by (0, 0); points past the origin."""
    stack = [HullPoint(-1, 0, 0, SLOPE_BINS, 0)]
    for k, (rate, distortion) in enumerate(zip(rates, distortions)):
        if distortion <= stack[-1].distortion:
            continue
        while len(stack) > 1:
            top = stack[-1]
            slope = slope_bin(rate - top.rate, distortion - top.distortion)
            if rate == top.rate or slope >= top.bin:
                stack.pop()
            else:
                break
        top = stack[-1]
        stack.append(HullPoint(k, rate, distortion,
                               slope_bin(rate - top.rate, distortion - top.distortion),
                               rate - top.rate))
    return stack[1:]


def histogram(hulls):
    counts = [0] * SLOPE_BINS
    for points in hulls:
        for point in points:
            counts[point.bin] += point.step
    return counts


def threshold(counts, available):
    """Lowest bin whose rate at or above it fits; SLOPE_BINS when none does."""
    best = SLOPE_BINS
    running = 0
    for b in range(SLOPE_BINS - 1, -1, -1):
        running += counts[b]
        if running <= available:
            best = b
        else:
            break
    return best


def cut_at(points, level):
    """Index into points of the last step with bin >= level, or -1."""
    chosen = -1
    for i, point in enumerate(points):
        if point.bin >= level:
            chosen = i
    return chosen


# bins below the threshold b* that the fill takes
FILL_BINS = (1, 2, 3)


def allocate(hulls, available, fill=True):
    """Per group the index of its last chosen hull point (-1 for none), and the rate."""
    counts = histogram(hulls)
    level = threshold(counts, available)
    chosen = [cut_at(points, level) for points in hulls]
    used = sum(points[i].rate if i >= 0 else 0 for points, i in zip(hulls, chosen))
    if not fill:
        return chosen, used, level
    # one walk in index order, a step that does not fit ending that group's fill
    bins = {level - below for below in FILL_BINS}
    for g, points in enumerate(hulls):
        i = chosen[g] + 1
        while i < len(points) and points[i].bin in bins:
            if used + points[i].step > available:
                break
            used += points[i].step
            chosen[g] = i
            i += 1
    return chosen, used, level


def layer_budgets(available, layers):
    """A * f for the last `layers` fractions of (1/8, 1/4, 1/2, 1), rounded down."""
    return [available >> shift for shift in LAYER_SHIFTS[4 - layers:]]


def allocate_layers(hulls, available, layers):
    """Chunk index of every group's cut for each layer (-1 for none)."""
    budgets = layer_budgets(available, layers)
    cuts = []
    for number, budget in enumerate(budgets):
        chosen, _, _ = allocate(hulls, budget, fill=number == layers - 1)
        cuts.append([points[i].chunk if i >= 0 else -1 for points, i in zip(hulls, chosen)])
    return cuts


def available_rate(budget, header_bytes, fixed_table_bits):
    return 8 * budget - 8 * header_bytes - fixed_table_bits - 7
