#!/usr/bin/env python3
"""Scores the baseline captures of the overrange and slip tests."""
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from score_identify import (CAND_TOLERANCE_DB, INDEX_LEAD,  # noqa: E402
                            capture_nmse_db, score_main, committed_obs, norm_pair, ratio_db, read_samples,
                            read_trace, rows_between)

REPETITION_GAP = 16
SETTLE = 256
EVENT_SLIP = 2


def playback_index(trace, rows, ref, samples):
    """Playback index of every clock, from the DAC, which shows yd in bypass."""
    keys = {(complex(ref[2 * p]), complex(ref[2 * p + 1])): 2 * p for p in range(samples // 2)}
    dac_index = np.array([keys.get((trace["dac"][r, 0], trace["dac"][r, 1]), -1)
                          if trace["dac_valid"][r] else -1 for r in rows])
    play_index = np.full(len(rows), -1)
    play_index[:len(rows) - INDEX_LEAD] = dac_index[INDEX_LEAD:]
    runs = np.split(np.arange(len(rows)), np.nonzero(
        (play_index[1:] != (play_index[:-1] + 2) % samples) | (play_index[1:] < 0))[0] + 1)
    longest = max(runs, key=len)
    if len(longest) <= samples:
        return None, None
    anchor = longest[0]
    return (play_index[anchor] + 2 * (np.arange(len(rows)) - anchor)) % samples, longest


def repetition_sum(trace, rows, index, samples, count, start, rejected):
    """ORx sum of the first count repetitions from start that are not in rejected."""
    stride = samples // 2 + REPETITION_GAP
    total = np.zeros(samples, complex)
    accepted = []
    r = 0
    while len(accepted) < count:
        first = start + r * stride
        if first + samples // 2 > len(rows):
            return None, accepted
        if r not in rejected:
            window = rows[first:first + samples // 2]
            positions = index[first:first + samples // 2]
            total[positions] += trace["orx"][window, 0]
            total[(positions + 1) % samples] += trace["orx"][window, 1]
            accepted.append(r)
        r += 1
    return total, accepted


def match_capture(trace, rows, index, starts, samples, count, obs, rejected):
    for start in starts:
        if index[start] % 8:
            continue
        total, accepted = repetition_sum(trace, rows, index, samples, count, start, rejected)
        if total is not None and np.array_equal(total, obs):
            return start, accepted
    return None, None


def score_baseline(run):
    trace = read_trace(run)
    samples = run.value("samples", int)
    log2_l = run.value("log2_l", int)
    count = 1 << log2_l
    stride = samples // 2 + REPETITION_GAP
    ref = read_samples(run.path("ref.txt"))
    obs = committed_obs(run)
    rows = rows_between(trace, run.value("first", int), run.value("last", int))
    index, longest = playback_index(trace, rows, ref, samples)
    if not run.check(index is not None, "no yd playback longer than one period"):
        return "not scored"

    plan = [tuple(int(v) for v in text.split()) for text in run.info.get("plan", [])]
    planned = sorted({repetition for repetition, _, _ in plan})
    start, accepted = match_capture(trace, rows, index, longest[:samples], samples, count, obs, set(planned))
    if start is None:
        # which repetitions the capture did take, for the report
        seen = "none of up to three rejections among the first eight repetitions"
        for size in range(4):
            for rejected in itertools.combinations(range(8), size):
                other, taken = match_capture(trace, rows, index, longest[:samples], samples, count, obs,
                                             set(rejected))
                if other is not None:
                    seen = f"repetitions {taken} (rejected {list(rejected)})"
                    break
            else:
                continue
            break
        run.check(False, f"OBS is not the sum of the {count} repetitions left after rejecting {planned}; "
                  f"it matches {seen}")
        return "not scored"

    # every planned event on its repetition and pair
    where = []
    for repetition, pair, kind in plan:
        if kind == EVENT_SLIP:
            continue
        first = start + repetition * stride + pair
        run.check(trace["orx_over"][rows[first]] != 0,
                  f"no overrange on pair {pair} of repetition {repetition}")
        where.append(f"overrange on pair {pair} of repetition {repetition}")
    hits = [int(np.searchsorted(rows, r)) for r in rows if trace["orx_over"][r]]
    stray = [h for h in hits if (h - start) // stride not in planned and (h - start) % stride < samples // 2
             and 0 <= h - start < (max(accepted) + 1) * stride]
    run.check(not stray, f"{len(stray)} unplanned overrange pairs inside the capture")
    for text in run.info.get("event", []):
        at, kind = (int(v) for v in text.split())
        if abs(kind) != EVENT_SLIP:
            continue
        offset = (int(np.searchsorted(trace["cycle"][rows], at)) - start) % stride
        run.check(offset >= samples // 2, f"ORx delay step at clock {at} falls on pair {offset} of a repetition")
        where.append(f"ORx delay {'+1' if kind > 0 else '-1'} at gap clock {offset - samples // 2}")

    # an estimating job scores the baseline with the alignment it measured
    if "estimated_delay" in run.info:
        for key in ("delay", "frac", "c_re", "c_im"):
            run.info[key] = run.info[f"estimated_{key}"]
    live_err, live_ref = norm_pair(run.value("nmse_live"))
    live_db = ratio_db(live_err, live_ref)
    delay = run.value("delay", int)
    model_db = capture_nmse_db(run, obs, ref, log2_l, delay)
    run.check(abs(live_db - model_db) <= CAND_TOLERANCE_DB,
              f"baseline NMSE register {live_db:.2f} dB, model of the same capture {model_db:.2f} dB")
    estimate = ""
    if "estimated_delay" in run.info:
        estimate = (f", estimated delay {delay + run.value('frac', float):.4f} at loop fraction "
                    f"{run.value('loop_frac', float):.2f}")
    return (f"{samples} OBS sums exact over repetitions {accepted} with {planned} rejected "
            f"({', '.join(where)}), baseline NMSE register {live_db:.2f} dB against model {model_db:.2f} dB{estimate}")


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return score_main(test, f"identify_{test}", folder,
                      {name: score_baseline for name in ("overrange", "slip", "slip_half48", "slip_half50", "slip_tone")})


if __name__ == "__main__":
    sys.exit(main())
