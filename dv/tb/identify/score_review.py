#!/usr/bin/env python3
"""Scores the re-identification baseline test against the reference model."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from score_identify import (CAND_TOLERANCE_DB, INDEX_LEAD, PHASE_BASELINE,  # noqa: E402
                            actuator_outputs, capture_nmse_db, norm_pair, ratio_db, read_lut,
                            read_phases, read_samples, read_trace, repetition_model, rows_between,
                            score_main)
from ozk_model import metrics  # noqa: E402

# The ORx port sees a DAC pair 20 clocks later (40 samples of plant delay).
# The PA filters and the ORx interpolator reach a few samples either side,
# so every DAC pair within the guard of a captured repetition must be live.
ORX_AFTER_DAC = 20
GUARD = 16
BYPASS_SEPARATION_DB = 6.0


def classify(trace, rows, yd, live):
    """Per row: 'B' bypass of yd, 'L' live set on yd, 'U' neither, '-' no pair; and its pair index."""
    bypass_keys = {(complex(a), complex(b)): p for p, (a, b) in enumerate(yd)}
    live_keys = {(complex(a), complex(b)): p for p, (a, b) in enumerate(live)}
    kinds = []
    index = np.full(len(rows), -1)
    for n, r in enumerate(rows):
        if not trace["dac_valid"][r]:
            kinds.append("-")
            continue
        key = (trace["dac"][r, 0], trace["dac"][r, 1])
        if key in live_keys:
            kinds.append("L")
            index[n] = live_keys[key]
        elif key in bypass_keys:
            kinds.append("B")
            index[n] = bypass_keys[key]
        else:
            kinds.append("U")
    return np.array(kinds), index


def score_reidentify_baseline(run):
    trace = read_trace(run)
    samples = run.value("samples", int)
    log2_l = run.value("log2_l", int)
    delay = run.value("delay", int)
    run.check(run.value("first_result", int) == 0, "first IDENTIFY did not commit")
    ref = read_samples(run.path("ref.txt"))
    pairs = samples // 2
    yd = ref.reshape(pairs, 2)
    exact, _ = actuator_outputs(read_lut(run), np.concatenate([yd, yd, yd]))
    live = exact[pairs:2 * pairs]

    rows = rows_between(trace, run.value("second_first", int), run.value("second_last", int))
    kinds, dac_index = classify(trace, rows, yd, live)

    # playback index at the actuator input stage, from the longest run of yd pairs
    play_index = np.full(len(rows), -1)
    play_index[:len(rows) - INDEX_LEAD] = dac_index[INDEX_LEAD:]
    runs = np.split(np.arange(len(rows)), np.nonzero(
        (play_index[1:] != (play_index[:-1] + 1) % pairs) | (play_index[1:] < 0))[0] + 1)
    longest = max(runs, key=len)
    if not run.check(len(longest) > pairs, "no yd playback longer than one period"):
        return "not scored"
    anchor = longest[0]
    index = (2 * play_index[anchor] + 2 * (np.arange(len(rows)) - anchor)) % samples

    # the baseline: the OBS bank equal to L clean repetitions after PHASE_BASELINE
    events = read_phases(run)
    second_start = [e[1][0] for e in events if e[0] == "start"][-1]
    baseline = next((e[1][0] for e in events
                     if e[0] == "phase" and e[1][1] == PHASE_BASELINE and e[1][0] >= second_start), None)
    if not run.check(baseline is not None, "no PHASE_BASELINE in the second job"):
        return "not scored"
    first_row = int(np.searchsorted(trace["cycle"][rows], baseline)) - pairs
    match = None
    for bank in (0, 1):
        obs = read_samples(run.path(f"obs{bank}.txt"))
        for start in range(max(first_row, 0), len(rows)):
            if index[start] % 8:
                continue
            total, accepted, rejected = repetition_model(trace, rows, index, log2_l, samples, start)
            if total is None:
                break
            if np.array_equal(total, obs):
                match = (bank, start, accepted, rejected, obs)
                break
        if match:
            break
    if not run.check(match is not None, f"no OBS bank equals {1 << log2_l} repetitions of the ORx stream "
                     "after PHASE_BASELINE"):
        return "not scored"
    bank, start, accepted, rejected, obs = match

    # DAC pairs that fed the captured repetitions
    stride = pairs + 16
    fed = np.zeros(len(rows), bool)
    for r in accepted:
        first = start + r * stride - ORX_AFTER_DAC - GUARD
        last = start + r * stride + pairs - 1 - ORX_AFTER_DAC + GUARD
        fed[max(first, 0):last + 1] = True
    bypass = int(np.count_nonzero(fed & (kinds == "B")))
    neither = int(np.count_nonzero(fed & (kinds == "U")))
    run.check(bypass == 0, f"{bypass} bypass pairs feed the captured baseline repetitions")
    run.check(neither == 0, f"{neither} pairs of neither bypass nor the live set feed the baseline")

    # registers against the model of the same capture, and against bypass
    live_err, live_ref = norm_pair(run.value("second_nmse_live"))
    live_db = ratio_db(live_err, live_ref)
    model_db = capture_nmse_db(run, obs, ref, log2_l, delay)
    run.check(abs(live_db - model_db) <= CAND_TOLERANCE_DB,
              f"baseline NMSE register {live_db:.2f} dB, model of the captured live set {model_db:.2f} dB")
    bypass_err, bypass_ref = norm_pair(run.value("first_nmse_live"))
    bypass_db = ratio_db(bypass_err, bypass_ref)
    run.check(live_db <= bypass_db - BYPASS_SEPARATION_DB,
              f"baseline NMSE register {live_db:.2f} dB is not clear of the bypass score {bypass_db:.2f} dB")

    # noise-free figure of the live set over the same pairs
    used = np.nonzero(fed & (kinds == "L"))[0]
    used = used[rows[used] + 1 <= rows[-1]]
    desired = yd[dac_index[used]] / 32768.0
    measured = trace["pa"][rows[used] + 1]
    pa_db = metrics.nmse_db(measured.reshape(-1), desired.reshape(-1))
    return (f"baseline in OBS{bank}, repetitions {accepted}{f' with {rejected} rejected' if rejected else ''}, "
            f"{int(fed.sum())} DAC pairs feed it with {bypass} bypass and {neither} of neither kind; "
            f"NMSE register {live_db:.2f} dB against model {model_db:.2f} dB of the capture, PA output of the "
            f"live set {pa_db:.2f} dB, bypass scored {bypass_db:.2f} dB")


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return score_main(test, f"identify_{test}", folder, {"reidentify_baseline": score_reidentify_baseline})


if __name__ == "__main__":
    sys.exit(main())
