import math
from dataclasses import dataclass, field

import numpy as np

from .constants import (
    ACT_LATENCY,
    CORDIC_GAIN_INV,
    CORDIC_GUARD,
    CORDIC_ITERATIONS,
    CORDIC_SHIFT,
    GUARD_SQUARE,
    LUT_FRAC_BITS,
    LUT_FRAC_W,
    LUT_NODES,
    MAG_MAX,
    MAX_TAP,
    RSQ_BITS,
    SAMPLE_MAX,
    SAMPLE_MIN,
    SEL_BANK0,
    SEL_BYPASS,
)

NODE_SPACING = 1 << LUT_FRAC_W
LAST_NODE = LUT_NODES - 1


def cordic_mag(i, q):
    x = np.abs(np.asarray(i, np.int64)) << CORDIC_GUARD
    y = np.abs(np.asarray(q, np.int64)) << CORDIC_GUARD
    for k in range(CORDIC_ITERATIONS):
        up = y >= 0
        x, y = (np.where(up, x + (y >> k), x - (y >> k)),
                np.where(up, y - (x >> k), y + (x >> k)))
    return np.minimum(MAG_MAX, (x * CORDIC_GAIN_INV) >> CORDIC_SHIFT)


def rsq_table():
    table = np.zeros(256, np.int64)
    for j in range(64, 256):
        table[j] = math.isqrt((1 << (2 * RSQ_BITS)) // (j + 1))
    return table


RSQ = rsq_table()


def clz32(value):
    value = np.asarray(value, np.int64)
    _, exponent = np.frexp(value.astype(np.float64))
    return np.where(value > 0, 32 - exponent, 32).astype(np.int64)


def sat16(value):
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX)


def trunc_scale(value, scale):
    magnitude = (np.abs(value) * scale) >> 16
    return np.where(value < 0, -magnitude, magnitude)


def peak_limit(yi, yq, lim, limg):
    """Limiter and guard. Returns z_i, z_q, over-limit flags and guard flags."""
    yi = np.asarray(yi, np.int64)
    yq = np.asarray(yq, np.int64)
    lim = np.broadcast_to(np.asarray(lim, np.int64), yi.shape)
    limg = np.broadcast_to(np.asarray(limg, np.int64), yi.shape)

    power = yi * yi + yq * yq
    over = power > lim * lim
    shift = clz32(power) // 2
    normalized = power << (2 * shift)
    j = np.where(over, normalized >> 24, 64)
    scale = ((lim * RSQ[j]) << shift) >> 16
    if np.any(scale[over] > 65535):
        raise AssertionError("limiter scale above 65535")
    zi = np.where(over, trunc_scale(yi, scale), yi)
    zq = np.where(over, trunc_scale(yq, scale), yq)

    guard = zi * zi + zq * zq > limg * limg
    bound = (limg * GUARD_SQUARE) >> 16
    zi = np.where(guard, np.clip(zi, -bound, bound), zi)
    zq = np.where(guard, np.clip(zq, -bound, bound), zq)
    return zi, zq, over, guard


def tap_sources(count, offset, start):
    """Index n - offset for every sample n, or -1 where it reaches before start."""
    source = np.arange(count, dtype=np.int64) - offset
    return np.where(source >= start, source, -1)


def gather(values, source):
    return np.where(source >= 0, values[np.maximum(source, 0)], 0)


def sum_branches(xi, xq, mag, tables, table_index, delay, lag, start):
    """Exact branch sum S per sample.

    tables is (V, B, 64, 2) Q3.13, table_index (N,) selects one table set per
    sample, delay and lag are (N, B)."""
    count = xi.shape[0]
    branches = tables.shape[1]
    sum_i = np.zeros(count, np.int64)
    sum_q = np.zeros(count, np.int64)
    for k in range(branches):
        source = tap_sources(count, delay[:, k], start)
        address = tap_sources(count, delay[:, k] + lag[:, k], start)
        branch_i = gather(xi, source)
        branch_q = gather(xq, source)
        amplitude = gather(mag, address)
        idx = amplitude >> LUT_FRAC_W
        frac = amplitude & (NODE_SPACING - 1)
        flat = idx >= LAST_NODE
        lower = np.minimum(idx, LAST_NODE)
        upper = np.minimum(idx + 1, LAST_NODE)
        gain = []
        for component in range(2):
            a = tables[table_index, k, lower, component]
            b = tables[table_index, k, upper, component]
            gain.append(np.where(flat, a, a + (((b - a) * frac) >> LUT_FRAC_W)))
        sum_i += branch_i * gain[0] - branch_q * gain[1]
        sum_q += branch_i * gain[1] + branch_q * gain[0]
    return sum_i, sum_q


def dpd_output(sum_i, sum_q):
    half = 1 << (LUT_FRAC_BITS - 1)
    return (sat16((sum_i + half) >> LUT_FRAC_BITS),
            sat16((sum_q + half) >> LUT_FRAC_BITS))


def float_branch_sum(xi, xq, tables, table_index, delay, lag, start):
    """Double-precision sum with exact |x| and real-valued interpolation."""
    count = xi.shape[0]
    x = xi.astype(np.float64) + 1j * xq.astype(np.float64)
    mag = np.abs(x)
    nodes = tables[..., 0].astype(np.float64) + 1j * tables[..., 1]
    total = np.zeros(count, np.complex128)
    for k in range(tables.shape[1]):
        source = tap_sources(count, delay[:, k], start)
        address = tap_sources(count, delay[:, k] + lag[:, k], start)
        branch = np.where(source >= 0, x[np.maximum(source, 0)], 0)
        amplitude = np.where(address >= 0, mag[np.maximum(address, 0)], 0.0)
        position = amplitude / NODE_SPACING
        idx = np.floor(position).astype(np.int64)
        flat = idx >= LAST_NODE
        lower = np.minimum(idx, LAST_NODE)
        upper = np.minimum(idx + 1, LAST_NODE)
        a = nodes[table_index, k, lower]
        b = nodes[table_index, k, upper]
        gain = np.where(flat, a, a + (b - a) * (position - idx))
        total += branch * gain
    return total / (1 << LUT_FRAC_BITS)


def float_limit(y, lim):
    magnitude = np.abs(y)
    over = magnitude > lim
    factor = np.where(over, lim / np.maximum(magnitude, 1e-300), 1.0)
    return y * factor


@dataclass
class Stimulus:
    """Per-clock drive of one actuator. Arrays have one row per clock line."""
    clocks: int
    branches: int = 12
    rst_n: np.ndarray = None
    valid: np.ndarray = None
    slot: np.ndarray = None
    pair: np.ndarray = None
    src_play: np.ndarray = None
    play_valid: np.ndarray = None
    play_first: np.ndarray = None
    play_pair: np.ndarray = None
    arm: np.ndarray = None
    arm_sel: np.ndarray = None
    arm_now: np.ndarray = None
    withdraw: np.ndarray = None
    timeout: np.ndarray = None
    limit: np.ndarray = None
    delay: np.ndarray = None
    lag: np.ndarray = None
    wr_valid: np.ndarray = None
    wr_bank: np.ndarray = None
    wr_branch: np.ndarray = None
    wr_node: np.ndarray = None
    wr_i: np.ndarray = None
    wr_q: np.ndarray = None
    rd_valid: np.ndarray = None
    rd_bank: np.ndarray = None
    rd_branch: np.ndarray = None
    rd_node: np.ndarray = None

    def __post_init__(self):
        count = self.clocks
        for name, shape, fill in (
                ("rst_n", (count,), 1),
                ("valid", (count,), 0),
                ("slot", (count,), 0),
                ("pair", (count, 2, 2), 0),
                ("src_play", (count,), 0),
                ("play_valid", (count,), 0),
                ("play_first", (count,), 0),
                ("play_pair", (count, 2, 2), 0),
                ("arm", (count,), 0),
                ("arm_sel", (count,), 0),
                ("arm_now", (count,), 0),
                ("withdraw", (count,), 0),
                ("timeout", (count,), 0),
                ("limit", (count,), 32767),
                ("delay", (count, self.branches), 0),
                ("lag", (count, self.branches), 0),
                ("wr_valid", (count,), 0),
                ("wr_bank", (count,), 0),
                ("wr_branch", (count,), 0),
                ("wr_node", (count,), 0),
                ("wr_i", (count,), 0),
                ("wr_q", (count,), 0),
                ("rd_valid", (count,), 0),
                ("rd_bank", (count,), 0),
                ("rd_branch", (count,), 0),
                ("rd_node", (count,), 0)):
            if getattr(self, name) is None:
                setattr(self, name, np.full(shape, fill, np.int64))


@dataclass
class Expected:
    """Model results per input clock line; output line t = input line t - ACT_LATENCY."""
    clocks: int
    accepted: np.ndarray
    strobe: np.ndarray
    tag: np.ndarray
    armed: np.ndarray
    flip: np.ndarray
    flip_timeout: np.ndarray
    survives: np.ndarray
    x: np.ndarray
    pre_i: np.ndarray
    pre_q: np.ndarray
    float_pre: np.ndarray
    violations: list = field(default_factory=list)


def last_reset(rst_n):
    """Latest reset line at or before every line, -1 before the first."""
    clocks = rst_n.shape[0]
    marks = np.where(rst_n == 0, np.arange(clocks), -1)
    return np.maximum.accumulate(marks)


def simulate(stim, latency=ACT_LATENCY, force=None):
    """Run the selection logic, LUT writes and the datapath up to the limiter input.

    force, when given, replaces the selection of every pair by one sel_e
    value, to see what a pair would have been under another selection."""
    clocks = stim.clocks
    rst = stim.rst_n.astype(bool)
    play = stim.src_play.astype(bool)
    valid = np.where(play, stim.play_valid, stim.valid).astype(bool)
    first = np.where(play, stim.play_first, stim.slot).astype(bool)
    accepted = valid & rst
    strobe = accepted & first
    pair = np.where(play[:, None, None], stim.play_pair, stim.pair)
    pair = np.where(accepted[:, None, None], pair, 0)

    tag = np.zeros(clocks, np.int64)
    armed_after = np.zeros(clocks, bool)
    flip = np.zeros(clocks, bool)
    flip_timeout = np.zeros(clocks, bool)
    table_index = np.zeros(clocks, np.int64)
    tables = [np.zeros((stim.branches, LUT_NODES, 2), np.int64)]
    luts = np.zeros((2, stim.branches, LUT_NODES, 2), np.int64)
    version = [0, 0]
    snapshot = {}
    last_use = [-10 * latency, -10 * latency]
    violations = []

    selection = SEL_BYPASS
    armed = False
    now = False
    target = SEL_BYPASS
    waited = 0
    for t in range(clocks):
        if not rst[t]:
            selection = SEL_BYPASS
            armed = False
            waited = 0
            tag[t] = SEL_BYPASS
            last_use = [-10 * latency, -10 * latency]
            continue

        if armed:
            waited += 1
            limit = int(stim.timeout[t])
            expired = limit != 0 and waited > limit
            if strobe[t] or expired or now:
                selection = target
                armed = False
                flip[t] = True
                flip_timeout[t] = expired
        tag[t] = selection if force is None else force
        if tag[t] != SEL_BYPASS:
            bank = tag[t] - SEL_BANK0
            key = (bank, version[bank])
            if key not in snapshot:
                snapshot[key] = len(tables)
                tables.append(luts[bank].copy())
            table_index[t] = snapshot[key]
            last_use[bank] = t

        if stim.wr_valid[t]:
            bank = int(stim.wr_bank[t])
            if force is None and t - last_use[bank] <= latency:
                violations.append((t, "write into a bank in flight"))
            luts[bank, stim.wr_branch[t], stim.wr_node[t]] = (stim.wr_i[t], stim.wr_q[t])
            version[bank] += 1

        # a withdraw loses to a flip and to a new arm in the same clock
        if stim.withdraw[t] and armed and not stim.arm[t]:
            armed = False

        # a new arm replaces a pending one and restarts its timeout
        if stim.arm[t]:
            armed = True
            now = bool(stim.arm_now[t])
            target = int(stim.arm_sel[t])
            waited = 0
        armed_after[t] = armed

    tables = np.stack(tables)

    # per-sample view, sample n = 2t + lane
    samples = 2 * clocks
    xi = pair[:, :, 0].reshape(samples)
    xq = pair[:, :, 1].reshape(samples)
    start = np.repeat(2 * (last_reset(stim.rst_n) + 1), 2)
    sample_table = np.repeat(table_index, 2)
    delay = np.repeat(stim.delay, 2, axis=0)
    lag = np.repeat(stim.lag, 2, axis=0)
    if np.any(delay + lag > MAX_TAP):
        raise ValueError("delay + lag above MAX_TAP")

    mag = cordic_mag(xi, xq)
    sum_i, sum_q = sum_branches(xi, xq, mag, tables, sample_table, delay, lag, start)
    pre_i, pre_q = dpd_output(sum_i, sum_q)
    float_pre = float_branch_sum(xi, xq, tables, sample_table, delay, lag, start)
    float_pre = np.clip(float_pre.real, SAMPLE_MIN, SAMPLE_MAX) + 1j * np.clip(
        float_pre.imag, SAMPLE_MIN, SAMPLE_MAX)
    bypass = np.repeat(tag == SEL_BYPASS, 2)
    pre_i = np.where(bypass, xi, pre_i)
    pre_q = np.where(bypass, xq, pre_q)
    float_pre = np.where(bypass, xi + 1j * xq, float_pre)

    # a pair survives to the output when no reset is sampled while it is in flight
    reset_count = np.concatenate(([0], np.cumsum(~rst)))
    survives = np.zeros(clocks, bool)
    ends = np.arange(clocks) + latency
    inside = ends < clocks
    lines = np.arange(clocks)[inside]
    survives[inside] = (reset_count[lines + latency] - reset_count[lines]) == 0
    survives &= accepted

    return Expected(clocks=clocks, accepted=accepted, strobe=strobe, tag=tag,
                    armed=armed_after, flip=flip, flip_timeout=flip_timeout,
                    survives=survives, x=pair, pre_i=pre_i, pre_q=pre_q,
                    float_pre=float_pre, violations=violations)


def pair_limits(limit, offset):
    """Limit value seen by the pair of each input line at a stage offset lines later."""
    clocks = limit.shape[0]
    return limit[np.minimum(np.arange(clocks) + offset, clocks - 1)]


def finish(expected, limit, limiter_offset, guard_offset):
    """Apply limiter and guard with the limit sampled at the two stage offsets.

    Returns per-input-line output pairs (clocks, 2, 2), the guard flag per pair
    and the over-limit flag per pair."""
    clocks = expected.clocks
    lim = np.repeat(pair_limits(limit, limiter_offset), 2)
    limg = np.repeat(pair_limits(limit, guard_offset), 2)
    zi, zq, over, guard = peak_limit(expected.pre_i, expected.pre_q, lim, limg)
    out = np.stack([zi.reshape(clocks, 2), zq.reshape(clocks, 2)], axis=2)
    out = np.where(expected.accepted[:, None, None], out, 0)
    guard_pair = guard.reshape(clocks, 2).any(axis=1) & expected.accepted
    over_pair = over.reshape(clocks, 2).any(axis=1) & expected.accepted
    return out, guard_pair, over_pair


def finish_float(expected, limit):
    """Double-precision output per input line, limit steady at the given value."""
    clocks = expected.clocks
    y = float_limit(expected.float_pre, np.repeat(np.asarray(limit, np.float64), 2)
                    if np.ndim(limit) else float(limit))
    y = y.reshape(clocks, 2)
    return np.where(expected.accepted[:, None], y, 0)


def output_lines(per_input, survives, latency=ACT_LATENCY):
    """Shift per-input-line values to output lines, zero where nothing leaves."""
    clocks = per_input.shape[0]
    out = np.zeros_like(per_input)
    mask = np.zeros(clocks, bool)
    mask[latency:] = survives[:clocks - latency]
    out[latency:] = per_input[:clocks - latency]
    shape = (clocks,) + (1,) * (per_input.ndim - 1)
    return np.where(mask.reshape(shape), out, 0), mask


def nmse_db(measured, reference):
    error = np.sum(np.abs(np.asarray(measured) - np.asarray(reference)) ** 2)
    power = np.sum(np.abs(np.asarray(reference)) ** 2)
    if power == 0:
        return float("-inf") if error == 0 else float("inf")
    if error == 0:
        return float("-inf")
    return 10 * np.log10(error / power)
