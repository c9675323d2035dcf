#!/usr/bin/env python3
"""Scores identify_modes against the bit-exact actuator model."""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from ozk_model import actuator, gmp, waveform  # noqa: E402
from ozk_model.constants import ACT_LATENCY, SEL_BANK0, SEL_BANK1, SEL_BYPASS  # noqa: E402
from score_identify import (BRANCHES, GUARD_OFFSET, LIMITER_OFFSET, branch_taps, coeff_map,  # noqa: E402
                            read_samples, read_theta, read_trace, score_main, signed)

CASES = os.path.join(HERE, "..", "..", "tests", "cases")
PERIOD_PAIRS = 1024
RESET_LIMIT = 32767
INIT_GAIN_ONE = 8192
TAP_PAIRS = 8
SELECTIONS = (SEL_BYPASS, SEL_BANK0, SEL_BANK1)
CLASS_NAME = {SEL_BYPASS: "B", SEL_BANK0: "0", SEL_BANK1: "1"}

# bypass, the rolled-back trial, bypass, the committed set, disable and
# enable in traffic, IDENTIFY (bypass, live baseline, trial, rollback) and
# the last disable
EXPECTED_CLASSES = "B0B0B0B010B"

JOB_IDENTIFY = 2


def sat(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def to_pairs(samples):
    """Complex integer samples to (pairs, 2 lanes, I/Q) int64."""
    pairs = samples.reshape(-1, 2)
    return np.stack([pairs.real, pairs.imag], axis=2).astype(np.int64)


def play_pairs(u):
    """PLAY samples in Q2.16 as the playback sends them, sat16((u + 1) >> 1)."""
    converted = sat((u.real.astype(np.int64) + 1) >> 1, 16) + 1j * sat((u.imag.astype(np.int64) + 1) >> 1, 16)
    return to_pairs(converted)


def init_pass(yd, init_gain):
    """u1 = init_gain * yd with the rounding of the linear law, e = yd in Q2.16."""
    parts = []
    for part in (yd.real, yd.imag):
        e = 2 * part.astype(np.int64)
        parts.append(sat(sat((init_gain * e + 4096) >> 13, 19), 18))
    return parts[0] + 1j * parts[1]


def read_lut_file(path):
    lut = np.zeros((BRANCHES, 64, 2), np.int64)
    for line in open(path):
        k, node, value_i, value_q = (int(v) for v in line.split())
        lut[k, node] = (signed(value_i, 16), signed(value_q, 16))
    return lut


def period_pairs():
    i, q = waveform.read_pairs(os.path.join(CASES, "identify_nr_2048.hex"))
    return to_pairs(i + 1j * q)


def init_gain_code():
    for line in open(os.path.join(CASES, "identify_gains.txt")):
        fields = line.split()
        if fields[0] == "identify_nr_2048" and fields[1] == "1":
            return int(np.floor(INIT_GAIN_ONE / float(fields[2]) + 0.5))
    raise KeyError("no small-signal gain for identify_nr_2048")


class Model:
    """The actuator datapath of the model with both banks loaded, run on a
    given input stream under each selection. The banks do not change during
    the run, so the model's own functions are applied to the window directly."""

    def __init__(self, luts, limit):
        self.luts = luts
        self.tables = np.stack([np.zeros_like(luts[0]), luts[0], luts[1]])
        self.limit = limit

    def run(self, pairs, valid, first, count):
        """Outputs per input line of pairs[first:first + count] under every
        selection, with the history before first and the register limit."""
        start = max(0, first - TAP_PAIRS - 2)
        stop = first + count
        accepted = valid[start:stop] != 0
        x = np.where(accepted[:, None, None], pairs[start:stop], 0)
        xi = x[:, :, 0].reshape(-1)
        xq = x[:, :, 1].reshape(-1)
        samples = xi.size
        magnitude = actuator.cordic_mag(xi, xq)
        delay, lag = branch_taps()
        delay = np.tile(np.asarray(delay, np.int64), (samples, 1))
        lag = np.tile(np.asarray(lag, np.int64), (samples, 1))
        lines = np.arange(start, stop)
        last = len(self.limit) - 1
        lim = np.repeat(self.limit[np.minimum(lines + LIMITER_OFFSET, last)], 2)
        limg = np.repeat(self.limit[np.minimum(lines + GUARD_OFFSET, last)], 2)
        keep = first - start
        results = {}
        for selection in SELECTIONS:
            if selection == SEL_BYPASS:
                pre_i, pre_q = xi, xq
            else:
                table = np.full(samples, selection, np.int64)
                sum_i, sum_q = actuator.sum_branches(xi, xq, magnitude, self.tables, table, delay, lag, 0)
                pre_i, pre_q = actuator.dpd_output(sum_i, sum_q)
            zi, zq, over, guard = actuator.peak_limit(pre_i, pre_q, lim, limg)
            out = np.stack([zi.reshape(-1, 2), zq.reshape(-1, 2)], axis=2)
            out = np.where(accepted[:, None, None], out, 0)
            guard_pair = guard.reshape(-1, 2).any(axis=1) & accepted
            over_pair = over.reshape(-1, 2).any(axis=1) & accepted
            results[selection] = (out[keep:], guard_pair[keep:], over_pair[keep:])
        return results


def match_lanes(out, expected):
    """Per pair, whether each lane equals the expected pair's lane."""
    return np.all(out == expected, axis=2)


def score_modes(run):
    trace = read_trace(run)
    cycles = trace["cycle"]
    if np.any(np.diff(cycles) != 1):
        raise ValueError("the trace is not contiguous")
    c0 = int(cycles[0])
    rows = len(cycles)
    lines = rows - ACT_LATENCY
    dac = to_pairs(trace["dac"].reshape(-1))
    tx = to_pairs(trace["tx"].reshape(-1))
    dac_valid = trace["dac_valid"]
    tx_valid = trace["tx_valid"]

    # register limit in every traced cycle, the new value from the cycle after the access
    limit = np.full(rows, RESET_LIMIT, np.int64)
    for text in run.info.get("limit", []):
        done, value = (int(v) for v in text.split())
        limit[max(0, done - c0):] = value
    slots = set(int(line) for line in open(run.path("slots.txt")))
    is_slot = np.array([c in slots for c in cycles])

    # playback signals of every job, from REF sample 0 and the traffic period
    period = period_pairs()
    position = {tuple(p.reshape(-1)): n for n, p in enumerate(period)}
    jobs = [[int(v) for v in text.split()] for text in run.info["job"]]
    ref0 = {int(text.split()[0]): int(text.split()[1], 16) for text in run.info["ref0"]}
    signals = {}
    windows = []
    for number, job, start, end, result in jobs:
        word = ref0[number]
        lanes = [word & 0xFFFFFFFF, word >> 32]
        key = tuple(v for lane in lanes for v in (signed(lane >> 16, 16), signed(lane, 16)))
        if not run.check(key in position, f"job {number}: REF sample 0 is not a pair of the traffic"):
            continue
        rotation = position[key]
        yd = np.roll(period, -rotation, axis=0)
        signals[number] = {"yd": yd}
        windows.append((number, job, start - c0, end - c0, result))
        if job == JOB_IDENTIFY:
            samples = yd[:, :, 0].reshape(-1) + 1j * yd[:, :, 1].reshape(-1)
            u1 = init_pass(samples, init_gain_code())
            stored = read_samples(run.path("play0.txt"))
            differ = int(np.count_nonzero(stored != u1))
            run.check(differ == 0, f"{differ} of {len(u1)} PLAY0 samples differ from the init pass rule")
            signals[number]["u1"] = play_pairs(u1)
            signals[number]["u2"] = play_pairs(read_samples(run.path("play1.txt")))

    # bank 0 holds the written set, bank 1 the IDENTIFY candidate from its theta
    written = read_lut_file(run.path("lut_written.txt"))
    theta = read_theta(run, 1)
    candidate, _ = gmp.lut_generator(theta, coeff_map(), BRANCHES)
    read_back = read_lut_file(run.path("lut1.txt"))
    wrong = int(np.count_nonzero(np.any(read_back != candidate, axis=-1)))
    run.check(wrong == 0, f"{wrong} of 768 candidate LUT nodes differ from the LUT generator on its theta")
    model = Model([written, candidate], limit)

    # input of every line: traffic where the output shows traffic, playback
    # where it shows a playback pair, the rest filled from the neighbours
    valid = dac_valid[ACT_LATENCY:].copy()
    traffic = model.run(tx, tx_valid.astype(np.int64), 0, lines)
    source = [None] * lines
    for t in range(lines):
        if not valid[t]:
            continue
        out = dac[t + ACT_LATENCY]
        if any(np.array_equal(out, traffic[s][0][t]) for s in SELECTIONS):
            source[t] = ("T", 0)
    # a playback pair can only come from the signals of the job that runs
    job_of = np.zeros(lines, np.int64)
    for number, _, start, end, _ in windows:
        job_of[max(0, start):min(lines, end)] = number
    lookups = {number: playback_lookups(number, job_signals, model) for number, job_signals in signals.items()}
    for t in range(lines):
        if not valid[t] or source[t] is not None or job_of[t] == 0:
            continue
        source[t] = lookups[job_of[t]].get(dac[t + ACT_LATENCY].tobytes())
    filled = fill_sources(source, valid, job_of > 0)
    pairs, unresolved = build_input(filled, valid, tx, signals, job_of, model, dac, lines)
    run.check(unresolved == 0, f"{unresolved} input lines could not be given a source")

    # every valid output pair against the model under each selection
    results = model.run(pairs, valid.astype(np.int64), 0, lines)
    classes = np.full(lines, -1)
    unmatched = []
    mixed = 0
    guard_pairs = 0
    for t in range(lines):
        out = dac[t + ACT_LATENCY]
        if not valid[t]:
            if np.any(out != 0):
                unmatched.append(t)
            continue
        lanes = {s: match_lanes(out[None], results[s][0][t:t + 1])[0] for s in SELECTIONS}
        whole = [s for s in SELECTIONS if lanes[s].all()]
        if whole:
            if len(whole) == 1:
                classes[t] = whole[0]
            if results[whole[0]][1][t]:
                guard_pairs += 1
            continue
        if any(lanes[a][0] and lanes[b][1] for a in SELECTIONS for b in SELECTIONS if a != b):
            mixed += 1
        unmatched.append(t)
    run.check(mixed == 0, f"{mixed} output pairs have lanes of two selections")
    for t in unmatched[:6]:
        run.failures.append(f"input cycle {t + c0}: output {dac[t + ACT_LATENCY].tolist()} matches no selection "
                            f"(bypass {results[SEL_BYPASS][0][t].tolist()}, bank 0 {results[SEL_BANK0][0][t].tolist()}, "
                            f"source {filled[t]})")
    run.check(not unmatched, f"{len(unmatched)} output pairs match no selection of the model")

    # traffic keeps its valid pattern through the pipeline
    traffic_lines = np.array([s is not None and s[0] == "T" for s in filled])
    lost = int(np.count_nonzero(traffic_lines & (tx_valid[:lines] != valid)))
    run.check(lost == 0, f"{lost} traffic pairs left with a valid bit other than they entered with")

    # selection changes only at frame strobes, in the expected order
    flips = []
    last = None
    for t in range(lines):
        if classes[t] < 0:
            continue

        # lines that match both selections leave the flip anywhere after the last decided one
        if last is not None and classes[t] != last[1]:
            strobe = any(is_frame_strobe(filled[k], is_slot[k]) for k in range(last[0] + 1, t + 1))
            flips.append((t, last[1], classes[t], strobe))
        last = (t, classes[t])
    for t, old, new, strobe in flips:
        if not strobe:
            run.failures.append(f"selection {CLASS_NAME[old]} to {CLASS_NAME[new]} at input cycle {t + c0} "
                                f"({filled[t]}), which is no frame strobe")
    order = "B" + "".join(CLASS_NAME[new] for _, _, new, _ in flips)
    run.check(order == EXPECTED_CLASSES, f"selections in the order {order}, expected {EXPECTED_CLASSES}")

    # no output magnitude above the limit in force at the guard stage
    over = 0
    limited = {"traffic": 0, "playback": 0}
    for t in range(lines):
        if not valid[t]:
            continue
        guard_limit = limit[min(rows - 1, t + GUARD_OFFSET)]
        power = np.sum(dac[t + ACT_LATENCY].astype(np.int64) ** 2, axis=1)
        over += int(np.count_nonzero(power > guard_limit ** 2))
        if classes[t] >= 0 and results[classes[t]][2][t]:
            limited["traffic" if traffic_lines[t] else "playback"] += 1
    run.check(over == 0, f"{over} output samples above the limit in force at the guard stage")
    run.check(limited["playback"] > 0, "the lowered limit never acted on a playback pair")
    run.check(limited["traffic"] > 0, "the lowered limit never acted on a traffic pair")
    run.check(guard_pairs > 0, "no lowered limit reached a pair between the limiter input and the guard")
    guard_count = run.value("guard_count", int)
    run.check(guard_count == guard_pairs, f"CH_GUARD_COUNT {guard_count}, model {guard_pairs}")

    results_text = " ".join(f"{job}:{result}" for _, job, _, _, result in windows)
    flip_text = ", ".join(f"{CLASS_NAME[o]}{CLASS_NAME[n]}@{t + c0}" for t, o, n, _ in flips)
    return (f"{int(valid.sum())} valid pairs, {len(unmatched)} unmatched, {mixed} mixed, job results {results_text}; "
            f"flips {flip_text}; limited pairs {limited['traffic']} in traffic and {limited['playback']} in playback, "
            f"{over} samples over the guard limit, guard count {guard_count} (model {guard_pairs})")


def playback_lookups(number, job_signals, model):
    """Output pair of a playback pair in bypass, and of yd in steady state
    through either bank, both at the reset limit."""
    lookups = {}
    for name, pairs in job_signals.items():
        for n, pair in enumerate(pairs):
            lookups.setdefault(pair.tobytes(), ("P", number, name, n))
        if name != "yd":
            continue
        count = len(pairs)
        repeated = np.concatenate([pairs, pairs, pairs])
        cyclic = Model(model.luts, np.full(3 * count + GUARD_OFFSET + 1, RESET_LIMIT, np.int64))
        outputs = cyclic.run(repeated, np.ones(3 * count, np.int64), count, count)
        for selection in (SEL_BANK0, SEL_BANK1):
            for n, pair in enumerate(outputs[selection][0]):
                lookups.setdefault(pair.tobytes(), ("P", number, name, n))
    return lookups


def fill_sources(source, valid, inside):
    """Candidate playback positions of lines inside a job whose output matched
    nothing (limited, or history from another source): the index carried
    on from the matched line before them and back from the one after them."""
    filled = list(source)
    lines = len(filled)
    for t in range(lines):
        if filled[t] is not None or not valid[t] or not inside[t]:
            continue
        guesses = []
        for step in (-1, 1):
            k = t + step
            while 0 <= k < lines and source[k] is None and valid[k]:
                k += step
            if 0 <= k < lines and source[k] is not None and source[k][0] == "P":
                _, number, name, n = source[k]
                guesses.append((number, n + (t - k)))
        filled[t] = ("P?", guesses)
    return filled


def build_input(filled, valid, tx, signals, job_of, model, dac, lines):
    """Actuator input per line. A line without a match takes the candidate
    that makes the outputs from it on match: traffic, or a playback signal
    at a carried index."""
    pairs = np.zeros((lines, 2, 2), np.int64)
    unresolved = 0
    for t in range(lines):
        entry = filled[t]
        if valid[t] and entry is not None and entry[0] == "P":
            signal = signals[entry[1]][entry[2]]
            pairs[t] = signal[entry[3] % len(signal)]
        elif valid[t]:
            pairs[t] = tx[t]
    for t in range(lines):
        entry = filled[t]
        if not valid[t] or entry is None or entry[0] != "P?":
            continue
        options = [tx[t]]
        for number, n in entry[1]:
            options += [signal[n % len(signal)] for signal in signals[number].values()]
        best = None
        for option in options:
            pairs[t] = option
            window = model.run(pairs, valid.astype(np.int64), t, min(TAP_PAIRS + 1, lines - t))
            good = sum(int(any(np.array_equal(dac[t + k + ACT_LATENCY], window[s][0][k]) for s in SELECTIONS))
                       for k in range(len(window[SEL_BYPASS][0])))
            if best is None or good > best[0]:
                best = (good, option)
        pairs[t] = best[1]
        if best[0] == 0:
            unresolved += 1
    return pairs, unresolved


def is_frame_strobe(entry, slot):
    if entry is None:
        return False
    if entry[0] == "T":
        return bool(slot)
    if entry[0] == "P?":
        return any(n % PERIOD_PAIRS == 0 for _, n in entry[1])
    return entry[3] % PERIOD_PAIRS == 0


def main():
    folder = sys.argv[1]
    return score_main("modes", "identify_modes", folder, {"modes": score_modes})


if __name__ == "__main__":
    sys.exit(main())
