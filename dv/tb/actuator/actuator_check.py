import numpy as np

from ozk_model import actuator as model
from ozk_model.constants import (
    ACT_LATENCY,
    ACT_LATENCY_LIMIT,
    DRAIN_CLOCKS,
    LUT_NODES,
    SEL_BANK0,
    SEL_BANK1,
    SEL_BYPASS,
)

EVENT_WINDOW = 40
SHOWN = 4

# clocks after a pair is presented
LIMITER_CLOCK = 20
GUARD_CLOCK = 25
GUARD_PULSE_CLOCK = ACT_LATENCY
CONTROL_DELAY = 1
TAP_DELAY = 1
READ_LATENCY = 1


class Result:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.figures = {}

    def fail(self, text):
        self.failures.append(text)

    def merge(self, other):
        self.failures += [f"{other.name}: {text}" for text in other.failures]


def reset_lines(stim):
    return np.nonzero(stim.rst_n == 0)[0]


def disturbed(lines, resets, clocks, window=EVENT_WINDOW):
    """Events whose window [line, line + window] holds a reset or runs past the end."""
    if not len(lines):
        return np.zeros(0, bool)
    hit = lines + window >= clocks
    if len(resets):
        position = np.searchsorted(resets, lines)
        following = np.where(position < len(resets), resets[np.minimum(position, len(resets) - 1)],
                             clocks + window + 1)
        hit |= following <= lines + window
    return hit


def event_offset(expected_lines, observed_lines, resets, clocks, low=0, high=EVENT_WINDOW):
    """Offset k with one observed pulse at e + k for every undisturbed expected event e
    and no pulse elsewhere (disturbed events may or may not pulse)."""
    expected_lines = np.asarray(expected_lines, np.int64)
    observed = set(np.asarray(observed_lines, np.int64).tolist())
    mask = disturbed(expected_lines, resets, clocks)
    required = expected_lines[~mask]
    optional = expected_lines[mask]
    best = None
    for k in range(low, high + 1):
        need = set((required + k).tolist())
        allowed = need | set((optional + k).tolist())
        missing = len(need - observed)
        extra = len(observed - allowed)
        if best is None or missing + extra < best[1] + best[2]:
            best = (k, missing, extra)
        if missing == 0 and extra == 0:
            if not len(expected_lines) and not observed:
                return None, 0, 0
            return k, 0, 0
    return best


def events(result, label, expected_lines, pulses, resets, clocks, delay):
    """One pulse exactly delay lines after every expected event, and no other."""
    observed = np.nonzero(pulses)[0]
    _, missing, extra = event_offset(expected_lines, observed, resets, clocks, delay, delay)
    if missing or extra:
        k, _, _ = event_offset(expected_lines, observed, resets, clocks)
        result.fail(f"{label}: {missing} pulses missing and {extra} extra at delay {delay} "
                    f"(closest delay {k})")


def series_offset(expected, observed, resets, offsets, start=1):
    """Offset k for which observed[t] == expected[t - k] wherever no reset lies in [t - k, t - 2]."""
    clocks = len(observed)
    after_reset = np.zeros(clocks + 1, np.int64)
    after_reset[resets + 1] = 1
    best = None
    for k in offsets:
        lines = np.arange(max(start, k), clocks)
        near = np.zeros(len(lines), bool)
        for back in range(2, k + 1):
            near |= np.isin(lines - back, resets)
        lines = lines[~near]
        bad = lines[observed[lines] != expected[lines - k]]
        if best is None or len(bad) < len(best[1]):
            best = (k, bad)
        if not len(bad):
            return k, bad
    return best


def drain_model(expected, stim):
    """High for DRAIN_CLOCKS lines from every flip, cleared by reset."""
    clocks = stim.clocks
    count = np.concatenate(([0], np.cumsum(expected.flip.astype(np.int64))))
    lines = np.arange(clocks)
    first = np.maximum(lines - DRAIN_CLOCKS + 1, 0)
    first = np.maximum(first, model.last_reset(stim.rst_n) + 1)
    return (count[lines + 1] - count[first]) > 0


def latency_candidates(expected, stim, observed_valid):
    """Latencies for which the observed o_dac_valid equals the accepted pattern."""
    clocks = stim.clocks
    resets = np.concatenate(([0], np.cumsum(stim.rst_n == 0)))
    found = []
    for k in range(1, 2 * ACT_LATENCY_LIMIT):
        lines = np.arange(clocks - k)
        survives = expected.accepted[lines] & ((resets[lines + k] - resets[lines]) == 0)
        predicted = np.zeros(clocks, bool)
        predicted[lines + k] = survives
        if np.array_equal(predicted[1:], observed_valid[1:].astype(bool)):
            found.append(k)
    return found


def sensitive_lines(limit, clocks):
    window = np.lib.stride_tricks.sliding_window_view(
        np.concatenate((limit, np.full(ACT_LATENCY, limit[-1]))), ACT_LATENCY)[:clocks]
    return np.nonzero(window.min(axis=1) != window.max(axis=1))[0]


def limit_stage_search(expected, stim, observed_pairs, survives):
    """Limiter and guard stage offsets that explain every output near a limit change."""
    clocks = stim.clocks
    lines = sensitive_lines(stim.limit, clocks)
    lines = lines[survives[lines]]
    if not len(lines):
        return None, [], 0
    samples = np.stack([2 * lines, 2 * lines + 1], axis=1).reshape(-1)
    pre_i = expected.pre_i[samples]
    pre_q = expected.pre_q[samples]
    seen = observed_pairs[lines + ACT_LATENCY]
    best = None
    matches = []
    for first in range(ACT_LATENCY):
        lim = np.repeat(stim.limit[np.minimum(lines + first, clocks - 1)], 2)
        for second in range(first, ACT_LATENCY):
            limg = np.repeat(stim.limit[np.minimum(lines + second, clocks - 1)], 2)
            zi, zq, _, _ = model.peak_limit(pre_i, pre_q, lim, limg)
            got = np.stack([zi.reshape(-1, 2), zq.reshape(-1, 2)], axis=2)
            bad = int(np.count_nonzero(np.any(got != seen, axis=(1, 2))))
            if bad == 0:
                matches.append((first, second))
            if best is None or bad < best[1]:
                best = ((first, second), bad)
    return best[0], matches, best[1]


def lut_reads(stim):
    """Expected read data at each read line, from the writes before it."""
    luts = np.zeros((2, stim.branches, LUT_NODES, 2), np.int64)
    reads = []
    for t in range(stim.clocks):
        if stim.rd_valid[t] and stim.rst_n[t]:
            if stim.rd_branch[t] < stim.branches:
                value = luts[stim.rd_bank[t], stim.rd_branch[t], stim.rd_node[t]].copy()
            else:
                value = np.zeros(2, np.int64)
            reads.append((t, value))
        if stim.wr_valid[t] and stim.rst_n[t]:
            luts[stim.wr_bank[t], stim.wr_branch[t], stim.wr_node[t]] = (stim.wr_i[t], stim.wr_q[t])
    return reads


def describe_pair(pair):
    return "(" + ", ".join(f"{int(i)}{int(q):+d}j" for i, q in pair) + ")"


def check(name, stim, seen, check_tap=True, mixing=False, nmse=True):
    result = Result(name)
    clocks = stim.clocks
    expected = model.simulate(stim)
    resets = reset_lines(stim)
    if expected.violations:
        result.fail(f"stimulus writes a bank in flight at line {expected.violations[0][0]}")

    # latency and valid
    latencies = latency_candidates(expected, stim, seen["dac_valid"])
    result.figures["latency"] = "/".join(str(k) for k in latencies) or "none"
    if latencies != [ACT_LATENCY]:
        result.fail(f"o_dac_valid pattern fits latencies {latencies}, expected exactly {ACT_LATENCY}")
    _, out_valid = model.output_lines(expected.survives.astype(np.int64), expected.survives)
    bad = np.nonzero(seen["dac_valid"][1:] != out_valid[1:])[0] + 1
    if len(bad):
        result.fail(f"o_dac_valid differs on {len(bad)} lines, first at line {bad[0]}")

    # full output comparison
    stages = (LIMITER_CLOCK, GUARD_CLOCK)
    out, guard, over = model.finish(expected, stim.limit, *stages)
    want, _ = model.output_lines(out, expected.survives)
    got = seen["dac_pair"]
    lines = np.arange(ACT_LATENCY, clocks)
    wrong = lines[np.any(got[lines] != want[lines], axis=(1, 2))]
    compared = int(np.count_nonzero(out_valid))
    result.figures["pairs"] = compared
    if len(wrong):
        result.fail(f"{len(wrong)} of {clocks - ACT_LATENCY} output lines differ")
        best, matches, misses = limit_stage_search(expected, stim, got, expected.survives)
        if best is not None and stages not in matches:
            result.fail(f"  limit changes fit limiter/guard clocks {matches[:3] or best} "
                        f"({misses} pairs off), not {stages}")
        for line in wrong[:SHOWN]:
            source = line - ACT_LATENCY
            result.fail(f"  line {line} (input line {source}, sel {expected.tag[source]}, "
                        f"limit {stim.limit[source]}): expected {describe_pair(want[line])} "
                        f"seen {describe_pair(got[line])} valid {seen['dac_valid'][line]}")
    invalid_nonzero = np.nonzero((seen["dac_valid"][1:] == 0) & np.any(got[1:] != 0, axis=(1, 2)))[0] + 1
    if len(invalid_nonzero):
        result.fail(f"o_dac_pair not zero while o_dac_valid is low on {len(invalid_nonzero)} lines")

    # invariant, independent of the bit-exact comparison
    magnitude = got[:, :, 0] ** 2 + got[:, :, 1] ** 2
    guard_limit = np.zeros(clocks, np.int64)
    guard_limit[ACT_LATENCY:] = model.pair_limits(stim.limit, stages[1])[:clocks - ACT_LATENCY]
    above = np.nonzero(out_valid & np.any(magnitude > (guard_limit ** 2)[:, None], axis=1))[0]
    if len(above):
        result.fail(f"{len(above)} output pairs above the limit at the guard, first at line {above[0]}")
    over_count = int(np.count_nonzero(over & expected.survives))
    result.figures["pairs over limit"] = f"{over_count / max(1, int(np.count_nonzero(expected.survives))):.2%}"

    # guard pulses
    guard_lines = np.nonzero(guard & expected.survives)[0]
    result.figures["guard hits"] = len(guard_lines)
    events(result, "o_guard_hit", guard_lines, seen["guard_hit"], resets, clocks,
           GUARD_PULSE_CLOCK)

    # selection handshake
    flips = np.nonzero(expected.flip)[0]
    timeouts = np.nonzero(expected.flip_timeout)[0]
    result.figures["flips"] = len(flips)
    result.figures["timeouts"] = len(timeouts)
    events(result, "o_ack", flips, seen["ack"], resets, clocks, CONTROL_DELAY)
    events(result, "o_timeout_hit", timeouts, seen["timeout_hit"], resets, clocks, CONTROL_DELAY)

    for label, series, observed in (
            ("o_armed", expected.armed.astype(np.int64), seen["armed"]),
            ("o_live_sel", expected.tag, seen["live_sel"]),
            ("o_drain", drain_model(expected, stim).astype(np.int64), seen["drain"])):
        _, bad = series_offset(series, observed, resets, [CONTROL_DELAY])
        if len(bad):
            k, _ = series_offset(series, observed, resets, range(0, 5))
            result.fail(f"{label} differs from the model on {len(bad)} lines, first line "
                        f"{bad[0]} (closest delay {k}, expected {CONTROL_DELAY})")

    # input tap
    if check_tap:
        k = TAP_DELAY
        for label, series in (("o_tap.valid", expected.accepted.astype(np.int64)),
                              ("o_tap.slot", expected.strobe.astype(np.int64))):
            _, bad = series_offset(series, seen[label.replace("o_tap.", "tap_")], resets, [k])
            if len(bad):
                result.fail(f"{label} differs from the model on {len(bad)} lines, first {bad[0]}")
        shifted = np.zeros_like(expected.x)
        shifted[k:] = expected.x[:clocks - k]
        lines = np.arange(1, clocks)
        bad = lines[np.any(seen["tap_pair"][lines] != shifted[lines], axis=(1, 2))]
        if len(bad):
            result.fail(f"o_tap.pair differs from the selected input on {len(bad)} lines, "
                        f"first {bad[0]}")

    # LUT read port
    reads = lut_reads(stim)
    if reads:
        bad = [t for t, value in reads
               if t + READ_LATENCY >= clocks or np.any(seen["lut_rd_data"][t + READ_LATENCY] != value)]
        result.figures["lut reads"] = len(reads)

        # the read data holds until the next read
        read_lines = [t for t, _ in reads] + [clocks]
        for (t, value), following in zip(reads, read_lines[1:]):
            span = np.arange(t + READ_LATENCY, min(following + READ_LATENCY, clocks))
            if len(resets) and np.any((resets >= t) & (resets < span[-1] if len(span) else t)):
                continue
            if np.any(seen["lut_rd_data"][span] != value):
                bad.append(t)
        if bad:
            result.fail(f"o_lut_rd_data wrong for {len(bad)} of {len(reads)} reads, first read "
                        f"line {bad[0]}")

    # no pair mixes two selections
    if mixing:
        forced = {}
        for selection in (SEL_BYPASS, SEL_BANK0, SEL_BANK1):
            alternative = model.simulate(stim, force=selection)
            forced[selection], _, _ = model.finish(alternative, stim.limit, *stages)
        sources = np.arange(clocks - ACT_LATENCY)
        observed = got[sources + ACT_LATENCY]
        keep = expected.survives[sources]
        mixed = 0
        for lane_a in (SEL_BYPASS, SEL_BANK0, SEL_BANK1):
            for lane_b in (SEL_BYPASS, SEL_BANK0, SEL_BANK1):
                if lane_a == lane_b:
                    continue
                match_a = np.all(observed[:, 0] == forced[lane_a][sources, 0], axis=1)
                match_b = np.all(observed[:, 1] == forced[lane_b][sources, 1], axis=1)
                same_a = np.all(forced[lane_a][sources, 1] == forced[lane_b][sources, 1], axis=1)
                same_b = np.all(forced[lane_a][sources, 0] == forced[lane_b][sources, 0], axis=1)
                mixed += int(np.count_nonzero(keep & match_a & match_b & ~same_a & ~same_b))
        result.figures["mixed pairs"] = mixed
        if mixed:
            result.fail(f"{mixed} output pairs take their lanes from two selections")

    # double-precision comparison
    if nmse:
        dpd = expected.survives & (expected.tag != SEL_BYPASS)
        reference = model.finish_float(expected, model.pair_limits(stim.limit, stages[0]))
        measured = got[np.nonzero(dpd)[0] + ACT_LATENCY]
        measured = measured[:, :, 0] + 1j * measured[:, :, 1]
        if np.count_nonzero(dpd):
            result.figures["nmse"] = model.nmse_db(measured, reference[dpd])
    return result
