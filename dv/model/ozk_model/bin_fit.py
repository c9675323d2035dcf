"""Integer model of the Small-cell bin fitter: node sums, fit, slope table and tracking."""
from ozk_model.actuator import cordic_mag as cordic_mag_array
from ozk_model.constants import LUT_FRAC_BITS, LUT_FRAC_W, LUT_NODES

LAST_NODE = LUT_NODES - 1
FILL_MIN = 1 << 27
NUM_W = 42
DEN_W = 24
FIT_SHIFT = LUT_FRAC_BITS
TRACK_SHIFT = 17
FIT_LIMIT = 2**15 - 1
TRACK_LIMIT = 2**17 - 1
ENTRY_MIN = -(2**15)
ENTRY_MAX = 2**15 - 1
STEP_MIN = -(2**17)
STEP_MAX = 2**17 - 1

# segment of |u*| over one node spacing of |yd|, Q3.13, clamped to 0.25 to 4
SEGMENT_MIN = 2**11
SEGMENT_MAX = 2**15 - 1
# the slope is 1 / segment, rounded, so it spans the same range
SLOPE_DIVIDEND = 1 << (2 * LUT_FRAC_BITS + 1)
SLOPE_MAX = 2**15 - 1


def cordic_mag(i, q):
    return int(cordic_mag_array(i, q))


def clamp(value, low, high):
    return max(low, min(high, value))


def node_sums(ref, play, threshold=None):
    """Weighted sums [A.re, A.im, B] per node, as the actuator weights its two nodes."""
    sums = [[0, 0, 0] for _ in range(LUT_NODES)]
    for (yi, yq), (ui, uq) in zip(ref, play):
        mag = cordic_mag(yi, yq)
        if threshold is not None and mag < threshold:
            continue
        node = mag >> LUT_FRAC_W
        frac = mag & ((1 << LUT_FRAC_W) - 1)
        if node >= LAST_NODE:
            node, frac = LAST_NODE, 0
        terms = (ui * yi + uq * yq, uq * yi - ui * yq, yi * yi + yq * yq)
        for t, term in enumerate(terms):
            upper = frac * term
            sums[node][t] += (term << LUT_FRAC_W) - upper
            if node < LAST_NODE:
                sums[node + 1][t] += upper
    return sums


def ratio(value, power, shift, limit):
    """Quotient of the node solver: rounded, saturated, sign of value."""
    sh = max(0, power.bit_length() - DEN_W)
    den = power >> sh
    num = min((abs(value) << shift) >> sh, 2**NUM_W - 1)
    rounded = (num // den + 1) >> 1
    saturated = rounded > limit
    rounded = min(rounded, limit)
    return (-rounded if value < 0 else rounded), saturated


def slope_table(lut):
    """AM/AM slope d|yd|/d|u*| per node in Q3.13, from the written LUT."""
    products = [i * cordic_mag(*lut[i]) for i in range(LUT_NODES)]
    segments = [clamp(products[i + 1] - products[i], SEGMENT_MIN, SEGMENT_MAX)
                for i in range(LAST_NODE)]
    segments.append(segments[-1])
    return [min(SLOPE_MAX, (SLOPE_DIVIDEND // s + 1) >> 1) for s in segments]


def fit(sums):
    """Returns (lut, slope, saturated nodes, source node per entry), or None with no filled node."""
    values = [None] * LUT_NODES
    filled = [False] * LUT_NODES
    sat_count = 0
    for node, (re, im, power) in enumerate(sums):
        if power < FILL_MIN:
            continue
        filled[node] = True
        gi, si = ratio(re, power, FIT_SHIFT, FIT_LIMIT)
        gq, sq = ratio(im, power, FIT_SHIFT, FIT_LIMIT)
        values[node] = (gi, gq)
        sat_count += int(si or sq)
    if not any(filled):
        return None
    lut = []
    source = []
    for node in range(LUT_NODES):
        if filled[node]:
            src = node
        else:
            below = [j for j in range(node) if filled[j]]
            above = [j for j in range(node + 1, LUT_NODES) if filled[j]]
            if below and (not above or node - below[-1] <= above[0] - node):
                src = below[-1]
            else:
                src = above[0]
        source.append(src)
        lut.append(values[src])
    return lut, slope_table(lut), sat_count, source


def track(sums, live, slope, mu):
    """Slope-scaled update of every node that passes the fill limit.

    mu is Q2.16. Returns (lut, saturated nodes), or None when no node passes.
    """
    lut = []
    sat_count = 0
    updated = 0
    for node, (re, im, power) in enumerate(sums):
        if power < FILL_MIN:
            lut.append(live[node])
            continue
        updated += 1
        entry = []
        saturated = False
        for value, old in ((re, live[node][0]), (im, live[node][1])):
            r, _ = ratio(value, power, TRACK_SHIFT, TRACK_LIMIT)
            step = clamp((r * slope[node] + (1 << 12)) >> 13, STEP_MIN, STEP_MAX)
            new = old + ((step * mu + (1 << 19)) >> 20)
            saturated |= not ENTRY_MIN <= new <= ENTRY_MAX
            entry.append(clamp(new, ENTRY_MIN, ENTRY_MAX))
        sat_count += int(saturated)
        lut.append(tuple(entry))
    return (lut, sat_count) if updated else None
