#!/usr/bin/env python3
"""Scores the Small-cell identification, tracking and swap tests against the reference model."""
import sys

import numpy as np

import score_identify as common
from ozk_model import actuator, bin_fit, metrics
from ozk_model.constants import ACT_LATENCY, SEL_BANK0

PEAK_LIMIT = 32767
LIMITER_OFFSET = 20
GUARD_OFFSET = 25
LUT_NODES = 64
ERR_NONE = 0
ERR_NOT_BETTER = 12
ERR_ABORTED = 13
PHASE_FIT = 7
PHASE_BASELINE = 10
MARGIN_ONE = 4096
MU_ONE = 65536

# targets of the specification
CLOSED_LOOP_TARGET_DB = -40.0
ACTUATOR_TARGET_DB = -60.0
LATENCY_LIMIT = 32
SWAP_TRACKS = 2

# The live x of a TRACK is not read back, because the verification capture
# overwrites REF first. It is taken as the rotation of the periodic traffic
# that best matches the error in PLAY0, which needs an error that follows x,
# as a drift of gain and phase gives.
X_COHERENCE_MIN = 0.5

# lags tried when the latency is fitted from the record
LATENCY_SEARCH = range(0, 48)


def read_lut(run, name):
    lut = [None] * LUT_NODES
    for line in open(run.path(name)):
        branch, node, value_i, value_q = (int(v) for v in line.split())
        if branch == 0:
            lut[node] = (common.signed(value_i, 16), common.signed(value_q, 16))
    if any(entry is None for entry in lut):
        raise ValueError(f"{name} does not hold all {LUT_NODES} nodes of branch 0")
    return lut


def int_pairs(samples):
    return [(int(v.real), int(v.imag)) for v in samples]


def lut_errors(seen, expected):
    return [n for n in range(LUT_NODES) if tuple(seen[n]) != tuple(expected[n])]


def actuator_outputs(lut, pairs):
    """Bit-exact and double-precision outputs of a one-branch bank 0 holding lut, per input pair."""
    writes = LUT_NODES
    clocks = writes + len(pairs)
    stim = actuator.Stimulus(clocks=clocks, branches=1)
    for node in range(LUT_NODES):
        stim.wr_valid[node] = 1
        stim.wr_node[node] = node
        stim.wr_i[node], stim.wr_q[node] = lut[node]
    stim.valid[writes:] = 1
    stim.pair[writes:, :, 0] = pairs.real.astype(np.int64)
    stim.pair[writes:, :, 1] = pairs.imag.astype(np.int64)
    expected = actuator.simulate(stim, force=SEL_BANK0)
    limit = np.full(clocks, PEAK_LIMIT, np.int64)
    out, _, _ = actuator.finish(expected, limit, LIMITER_OFFSET, GUARD_OFFSET)
    exact = out[writes:, :, 0] + 1j * out[writes:, :, 1]
    double = actuator.finish_float(expected, PEAK_LIMIT)[writes:]
    return exact, double


def segment_rows(run, trace, key, margin=64):
    first = run.value(f"{key}_first", int)
    last = run.value(f"{key}_last", int)
    return common.rows_between(trace, first + margin, last - ACT_LATENCY - 8)


def fit_latency(trace, rows, expected):
    """Lags at which every valid input pair of rows leaves as expected."""
    found = []
    for lag in LATENCY_SEARCH:
        if rows[-1] + lag >= len(trace["cycle"]):
            break
        out = rows + lag
        if not np.all(trace["dac_valid"][out]):
            continue
        if np.all(trace["dac"][out] == expected):
            found.append(lag)
    return found


def identify_model(run):
    ref = common.read_samples(run.path("ref.txt"))
    iterations = run.value("iterations", int)
    u_star = common.read_samples(run.path(f"play{iterations % 2}.txt"))
    result = bin_fit.fit(bin_fit.node_sums(int_pairs(ref), int_pairs(u_star)))
    return ref, result


def decision(run, prefix):
    """Commit or not by the rule of the register description, from the norm registers."""
    cand_err, cand_ref = common.norm_pair(run.value(f"{prefix}nmse_cand"))
    live_err, live_ref = common.norm_pair(run.value(f"{prefix}nmse_live"))
    margin = run.value(f"{prefix}margin" if f"{prefix}margin" in run.info else "margin", int) / MARGIN_ONE
    commit = cand_err * live_ref * margin <= live_err * cand_ref
    return commit, common.ratio_db(live_err, live_ref), common.ratio_db(cand_err, cand_ref)


def score_identify(run, trace):
    figures = []
    run.check(run.value("ref_result", int) == ERR_NONE, f"REF_CAPTURE ended with code {run.value('ref_result')}")
    run.check(run.value("result", int) == ERR_NONE, f"IDENTIFY ended with code {run.value('result')}")

    ref, result = identify_model(run)
    lut = read_lut(run, "lut_identify.txt")
    if run.check(result is not None, "the model fit has no filled node"):
        expected, slope, saturated, source = result
        wrong = lut_errors(lut, expected)
        filled = sum(1 for n, s in enumerate(source) if s == n)
        run.check(not wrong, f"{len(wrong)} of 64 LUT entries differ from the model's bin fit, nodes {wrong[:8]}")
        for n in wrong[:4]:
            print(f"node {n}: read {lut[n]}, model {expected[n]}")
        figures.append(f"LUT {64 - len(wrong)} of 64 equal to the model's bin fit "
                       f"({filled} filled, {saturated} saturated)")

    _, live_db, cand_db = decision(run, "identify_")
    figures.append(f"NMSE registers baseline {live_db:.2f} dB, candidate {cand_db:.2f} dB")

    nmse, lag, aclr = common.closed_loop(trace, run.value("traffic_first", int), run.value("traffic_last", int))
    run.check(nmse <= CLOSED_LOOP_TARGET_DB,
              f"closed-loop NMSE {nmse:.2f} dB above the specification's {CLOSED_LOOP_TARGET_DB:.0f} dB")
    run.check(lag == 0, f"PA output best aligned at {lag} samples from the true delay")
    figures.append(f"closed loop {nmse:.2f} dB (limit {CLOSED_LOOP_TARGET_DB:.0f} dB), ACLR {aclr:.1f} dB")

    rows = segment_rows(run, trace, "traffic")
    exact, double = actuator_outputs(lut, trace["tx"][rows])
    measured = trace["dac"][rows + ACT_LATENCY]
    mismatches = int(np.count_nonzero(np.any(measured != exact, axis=1)))
    run.check(mismatches == 0, f"{mismatches} of {len(rows)} DAC pairs differ from the bit-exact model")
    actuator_db = metrics.nmse_db(measured.reshape(-1), double.reshape(-1))
    run.check(actuator_db <= ACTUATOR_TARGET_DB,
              f"actuator NMSE {actuator_db:.2f} dB against double precision, limit {ACTUATOR_TARGET_DB:.0f} dB")
    figures.append(f"{len(rows)} traffic pairs {'exact' if mismatches == 0 else f'with {mismatches} mismatches'}, "
                   f"actuator {actuator_db:.2f} dB against double precision")
    return "; ".join(figures)


def live_x(run, trace, play0):
    """The live capture's x as the rotation of one traffic period that correlates best with the error."""
    rows = segment_rows(run, trace, "drifted", margin=0)
    period = len(play0)
    signal = trace["tx"][rows[:period // 2]].reshape(-1)
    spectrum = np.fft.fft(play0) * np.conj(np.fft.fft(signal))
    correlation = np.abs(np.fft.ifft(spectrum))
    # ifft index k gives sum play0[n] conj(signal[n - k]), so x = roll(signal, k)
    correlation[1::2] = 0.0
    best = int(np.argmax(correlation))
    scale = np.sqrt(np.sum(np.abs(play0) ** 2) * np.sum(np.abs(signal) ** 2))
    return np.roll(signal, best), best, correlation[best] / max(scale, 1e-300)


def score_track(run, trace, tracks, live=None, slope=None, other=None):
    """Scores the TRACK jobs from live and its slope table, by default the identified set.

    With other, a second slope table, the model's update with it must differ
    from the one with slope, so that the check tells the two tables apart.
    """
    figures = []
    if live is None:
        live = read_lut(run, "lut_identify.txt")
    if slope is None:
        slope = bin_fit.slope_table(live)
    threshold = run.value("amp_threshold", int)
    mu = int(round(run.value("mu", float) * MU_ONE))
    before_db, _, _ = common.closed_loop(trace, run.value("drifted_first", int), run.value("drifted_last", int))
    figures.append(f"drifted {before_db:.2f} dB")
    for n in range(1, tracks + 1):
        prefix = f"track{n}_"
        code = run.value(f"{prefix}result", int)
        margin_db = 10 * np.log10(run.value(f"{prefix}margin", int) / MARGIN_ONE)
        candidate = read_lut(run, f"{prefix}lut.txt")
        play0 = common.read_samples(run.path(f"{prefix}play0.txt"))
        x, offset, coherence = live_x(run, trace, play0)
        run.check(coherence >= X_COHERENCE_MIN, f"TRACK {n}: x found at rotation {offset} with a coherence of "
                  f"only {coherence:.2f}")
        model = bin_fit.track(bin_fit.node_sums(int_pairs(x), int_pairs(play0), threshold), live, slope, mu)
        if run.check(model is not None, f"TRACK {n}: no node passes the fill limit in the model"):
            expected, saturated = model
            wrong = lut_errors(candidate, expected)
            moved = sum(1 for a, b in zip(expected, live) if a != b)
            run.check(not wrong, f"TRACK {n}: {len(wrong)} of 64 candidate entries differ from the model's "
                      f"slope-scaled update, nodes {wrong[:8]}")
            for node in wrong[:4]:
                print(f"track {n} node {node}: read {candidate[node]}, model {expected[node]}, live {live[node]}")
            lut_text = f"candidate {64 - len(wrong)} of 64 equal to the model ({moved} moved, {saturated} saturated)"
            if other is not None:
                alternative = bin_fit.track(bin_fit.node_sums(int_pairs(x), int_pairs(play0), threshold), live,
                                            other, mu)
                apart = lut_errors(expected, alternative[0]) if alternative is not None else list(range(LUT_NODES))
                run.check(len(apart) > 0, f"TRACK {n}: the two slope tables give the same update, so the test "
                          "cannot tell them apart")
                lut_text += f", {len(apart)} nodes differ with the other slope table"
        else:
            lut_text = "no model candidate"

        commit, live_db, cand_db = decision(run, prefix)
        after_db, lag, _ = common.closed_loop(trace, run.value(f"{prefix}traffic_first", int),
                                              run.value(f"{prefix}traffic_last", int))
        rows = segment_rows(run, trace, f"{prefix}traffic")
        if commit:
            run.check(code == ERR_NONE, f"TRACK {n}: registers call for a commit, job ended with code {code}")
            run.check(after_db <= before_db - margin_db, f"TRACK {n} committed but the closed-loop NMSE went "
                      f"from {before_db:.2f} dB to {after_db:.2f} dB, less than the {margin_db:.2f} dB margin")
            new_live = candidate
        else:
            run.check(code == ERR_NOT_BETTER, f"TRACK {n}: registers call for a rollback, job ended with code {code}")
            run.check(run.value(f"{prefix}not_better_logged", int) == 1,
                      f"TRACK {n}: no ERR_NOT_BETTER logged in PHASE_DECIDE")
            new_live = live
        exact, _ = actuator_outputs(new_live, trace["tx"][rows])
        mismatches = int(np.count_nonzero(np.any(trace["dac"][rows + ACT_LATENCY] != exact, axis=1)))
        run.check(mismatches == 0, f"TRACK {n}: {mismatches} of {len(rows)} traffic pairs differ from the "
                  f"{'candidate' if commit else 'kept live set'}")
        figures.append(f"TRACK {n} code {code} ({'commit' if commit else 'rollback'} by the registers at a "
                       f"{margin_db:.1f} dB margin, live "
                       f"{live_db:.2f} dB, candidate {cand_db:.2f} dB), {lut_text}, x at rotation {offset} "
                       f"(coherence {coherence:.3f}), closed loop {before_db:.2f} to {after_db:.2f} dB, "
                       f"{len(rows)} traffic pairs {'exact' if mismatches == 0 else 'wrong'}")
        live = new_live
        before_db = after_db
    return "; ".join(figures)


def read_slope(run, name):
    table = [None] * LUT_NODES
    for line in open(run.path(name)):
        node, value = (int(v) for v in line.split())
        table[node] = value
    if any(value is None for value in table):
        raise ValueError(f"{name} does not hold all {LUT_NODES} slope entries")
    return table


def score_slope(run, trace):
    figures = []
    run.check(run.value("result", int) == ERR_NONE, f"IDENTIFY ended with code {run.value('result')}")
    lut = read_lut(run, "lut_identify.txt")
    seen = read_slope(run, "slope_identify.txt")
    _, result = identify_model(run)
    if run.check(result is not None, "the model fit has no filled node"):
        expected, slope, _, _ = result
        wrong = lut_errors(lut, expected)
        run.check(not wrong, f"{len(wrong)} of 64 LUT entries differ from the model's bin fit, nodes {wrong[:8]}")
        wrong = [n for n in range(LUT_NODES) if seen[n] != slope[n]]
        run.check(not wrong, f"{len(wrong)} of 64 slope entries differ from the model's fit, nodes {wrong[:8]}")
        for n in wrong[:4]:
            print(f"slope node {n}: read {seen[n]}, model {slope[n]}")
        figures.append(f"slope table {64 - len(wrong)} of 64 equal to the model's fit")
    from_lut = bin_fit.slope_table(lut)
    wrong = [n for n in range(LUT_NODES) if seen[n] != from_lut[n]]
    run.check(not wrong, f"{len(wrong)} of 64 slope entries differ from the slope of the read LUT")
    after = read_slope(run, "slope_track.txt")
    run.check(after == seen, "the slope table changed during TRACK")

    served, refused = (int(v) for v in run.value("slope_reads").split())
    figures.append(f"{served} window reads served and {refused} refused during TRACK")

    code = run.value("track1_result", int)
    run.check(code in (ERR_NONE, ERR_NOT_BETTER), f"TRACK ended with code {code}")
    threshold = run.value("track_threshold", int)
    ilc_threshold = run.value("ilc_threshold", int)
    run.check(threshold != ilc_threshold, "the test needs two different thresholds")
    mu = int(round(run.value("mu", float) * MU_ONE))
    candidate = read_lut(run, "track1_lut.txt")
    play0 = common.read_samples(run.path("track1_play0.txt"))
    x, offset, coherence = live_x(run, trace, play0)
    run.check(coherence >= X_COHERENCE_MIN, f"x found at rotation {offset} with a coherence of only {coherence:.2f}")
    model = bin_fit.track(bin_fit.node_sums(int_pairs(x), int_pairs(play0), threshold), lut, from_lut, mu)
    other = bin_fit.track(bin_fit.node_sums(int_pairs(x), int_pairs(play0), ilc_threshold), lut, from_lut, mu)
    if run.check(model is not None and other is not None, "no node passes the fill limit in the model"):
        wrong = lut_errors(candidate, model[0])
        apart = lut_errors(model[0], other[0])
        run.check(not wrong, f"{len(wrong)} of 64 candidate entries differ from the model at TRACK_AMP_THRESHOLD "
                  f"{threshold}, nodes {wrong[:8]}")
        for node in wrong[:4]:
            print(f"node {node}: read {candidate[node]}, model {model[0][node]}, at the ILC threshold {other[0][node]}")
        run.check(len(apart) > 0, f"thresholds {threshold} and {ilc_threshold} give the same candidate, "
                  "so the test cannot tell them apart")
        figures.append(f"TRACK code {code}, candidate {64 - len(wrong)} of 64 equal to the model at threshold "
                       f"{threshold}, {len(apart)} nodes differ at the ILC threshold {ilc_threshold}")
    return "; ".join(figures)


FIT_PHASES = {"IDENTIFY": ([PHASE_BASELINE], [PHASE_BASELINE, PHASE_FIT]), "TRACK": ([PHASE_FIT],)}


def check_fit_phases(run, key, job):
    """JOB_STATUS phases read while the bin fitter ran, against the sequencer description."""
    text = run.value(key) if key in run.info else ""
    seen = [int(v) for v in text.split(",") if v]
    run.check(seen in [list(p) for p in FIT_PHASES[job]],
              f"{key}: phases {seen} while the bin fitter ran, the description allows {FIT_PHASES[job]}")
    return f"{job} {seen}"


def check_identified(run):
    """The first IDENTIFY and its LUT against the model's bin fit; returns the LUT."""
    run.check(run.value("result", int) == ERR_NONE, f"IDENTIFY ended with code {run.value('result')}")
    lut = read_lut(run, "lut_identify.txt")
    _, result = identify_model(run)
    if run.check(result is not None, "the model fit has no filled node"):
        wrong = lut_errors(lut, result[0])
        run.check(not wrong, f"{len(wrong)} of 64 LUT entries differ from the model's bin fit, nodes {wrong[:8]}")
    return lut


def slope_errors(seen, expected):
    return [n for n in range(LUT_NODES) if seen[n] != expected[n]]


def score_rollback(run, trace):
    figures = []
    live = check_identified(run)
    slope = bin_fit.slope_table(live)
    code = run.value("identify2_result", int)
    run.check(code == ERR_NOT_BETTER, f"second IDENTIFY ended with code {code}")
    rejected_lut = read_lut(run, "identify2_lut.txt")
    rejected = bin_fit.slope_table(rejected_lut)
    wrong = slope_errors(read_slope(run, "slope_live.txt"), slope)
    run.check(not wrong, f"{len(wrong)} live slopes after the rollback differ from the model, nodes {wrong[:8]}")
    wrong = slope_errors(read_slope(run, "slope_rejected.txt"), rejected)
    run.check(not wrong, f"{len(wrong)} slopes of the rejected bank differ from the model of its LUT, "
              f"nodes {wrong[:8]}")
    apart = slope_errors(rejected, slope)
    run.check(len(apart) > 0, "the rejected fit has the live slope table")
    figures.append(f"second IDENTIFY code {code}, {len(apart)} of 64 slopes apart, live table kept")
    figures.append(check_fit_phases(run, "identify2_fit_phases", "IDENTIFY"))
    figures.append(score_track(run, trace, 1, live, slope, rejected))
    return "; ".join(figures)


def score_load(run, trace):
    figures = []
    identified = check_identified(run)
    live = read_lut(run, "lut_loaded.txt")
    run.check(live == identified, "the loaded LUT is not the identified one")
    slope = read_slope(run, "slope_loaded.txt")
    wrong = slope_errors(read_slope(run, "slope_verified.txt"), slope)
    run.check(not wrong, f"{len(wrong)} slopes read back after VERIFY differ from the written ones")
    code = run.value("verify_result", int)
    run.check(code == ERR_NONE, f"VERIFY ended with code {code}")
    figures.append(f"VERIFY code {code}, 64 loaded slopes read back")
    figures.append(score_track(run, trace, 1, live, slope, bin_fit.slope_table(live)))
    return "; ".join(figures)


def score_abort(run, trace):
    figures = []
    live = check_identified(run)
    slope = bin_fit.slope_table(live)
    code = run.value("abort_result", int)
    run.check(code == ERR_ABORTED, f"aborted IDENTIFY ended with code {code}")
    wrong = slope_errors(read_slope(run, "slope_kept.txt"), slope)
    run.check(not wrong, f"{len(wrong)} live slopes after ABORT differ from the model, nodes {wrong[:8]}")
    rows = segment_rows(run, trace, "abort_traffic")
    exact, _ = actuator_outputs(live, trace["tx"][rows])
    mismatches = int(np.count_nonzero(np.any(trace["dac"][rows + ACT_LATENCY] != exact, axis=1)))
    run.check(mismatches == 0, f"{mismatches} of {len(rows)} traffic pairs after ABORT differ from the live set")
    figures.append(f"ABORT after {run.value('abort_writes')} slope writes, code {code}, live table kept, "
                   f"{len(rows)} traffic pairs exact")
    figures.append(score_track(run, trace, 1, live, slope))
    return "; ".join(figures)


def score_phases(run, trace):
    check_identified(run)
    figures = [check_fit_phases(run, "identify_fit_phases", "IDENTIFY"),
               check_fit_phases(run, "track1_fit_phases", "TRACK")]
    code = run.value("track1_result", int)
    run.check(code in (ERR_NONE, ERR_NOT_BETTER), f"TRACK ended with code {code}")
    return "phases while the bin fitter ran: " + ", ".join(figures)


def classify(trace, rows, choices):
    """Per output row: the one choice that matches the pair, '=' for several, 'M' for a lane mix, 'U' else."""
    labels = []
    mixed = 0
    for position, r in enumerate(rows):
        seen = trace["dac"][r + ACT_LATENCY]
        if not trace["dac_valid"][r + ACT_LATENCY]:
            labels.append("-")
            continue
        full = [name for name, out in choices.items() if np.all(out[position] == seen)]
        if len(full) == 1:
            labels.append(full[0])
        elif full:
            labels.append("=")
        else:
            lane0 = {name for name, out in choices.items() if out[position, 0] == seen[0]}
            lane1 = {name for name, out in choices.items() if out[position, 1] == seen[1]}
            if lane0 and lane1 and not lane0 & lane1:
                labels.append("M")
                mixed += 1
            else:
                labels.append("U")
    return labels, mixed


def score_swaps(run, trace):
    figures = []

    # bypass and DPD latency fitted from the record
    rows = segment_rows(run, trace, "bypass")
    bypass = fit_latency(trace, rows, trace["tx"][rows])
    lut = read_lut(run, "lut_identify.txt")
    dpd_rows = segment_rows(run, trace, "traffic")
    exact, _ = actuator_outputs(lut, trace["tx"][dpd_rows])
    dpd = fit_latency(trace, dpd_rows, exact)
    run.check(len(bypass) == 1, f"bypass: {len(bypass)} latencies fit the record ({bypass[:4]})")
    run.check(len(dpd) == 1, f"DPD: {len(dpd)} latencies fit the record ({dpd[:4]})")
    if bypass and dpd:
        run.check(bypass == dpd, f"latency {bypass} in bypass and {dpd} in DPD")
        run.check(max(bypass + dpd) <= LATENCY_LIMIT,
                  f"latency {max(bypass + dpd)} above the specification's {LATENCY_LIMIT} clocks")
    figures.append(f"latency {bypass} clocks in bypass over {len(rows)} pairs and {dpd} in DPD over "
                   f"{len(dpd_rows)} pairs (limit {LATENCY_LIMIT})")

    # identification trial: yd played through bypass, then through the candidate
    events = common.read_phases(run)
    starts = [e[1][0] for e in events if e[0] == "start"]
    ends = [e[1][0] for e in events if e[0] == "end"]
    ref = common.read_samples(run.path("ref.txt"))
    pairs = len(ref) // 2
    yd = ref.reshape(pairs, 2)
    candidate, _ = actuator_outputs(lut, np.concatenate([yd, yd, yd]))
    candidate = candidate[pairs:2 * pairs]
    bypass_keys = {(complex(a), complex(b)) for a, b in yd}
    candidate_keys = {(complex(a), complex(b)) for a, b in candidate}
    lane_sets = {}
    for p in range(pairs):
        for lane in (0, 1):
            lane_sets.setdefault((lane, "B", complex(yd[p, lane])), set()).add(p)
            lane_sets.setdefault((lane, "C", complex(candidate[p, lane])), set()).add(p)
    identify_rows = common.rows_between(trace, starts[1], ends[1])
    mixed = 0
    sequence = []
    for r in identify_rows:
        if not trace["dac_valid"][r]:
            continue
        key = (trace["dac"][r, 0], trace["dac"][r, 1])
        if key in bypass_keys and key in candidate_keys:
            continue
        if key in bypass_keys:
            sequence.append("B")
        elif key in candidate_keys:
            sequence.append("C")
        else:
            for first, second in (("B", "C"), ("C", "B")):
                if lane_sets.get((0, first, key[0]), set()) & lane_sets.get((1, second, key[1]), set()):
                    mixed += 1
    changes = sum(1 for a, b in zip(sequence, sequence[1:]) if a != b)
    run.check(mixed == 0, f"IDENTIFY: {mixed} output pairs mix bypass and the candidate")
    run.check("C" in sequence, "IDENTIFY: the candidate never reached the output during the job")
    run.check(changes == 1, f"IDENTIFY: the output changed between bypass and the candidate {changes} times")
    figures.append(f"IDENTIFY {sequence.count('B')} yd pairs in bypass and {sequence.count('C')} through the "
                   f"candidate, {changes} changes, {mixed} mixed")

    # tracking trials in traffic: the live set, the five flips of each TRACK, and back after a rollback
    first = starts[2]
    last = run.value(f"track{SWAP_TRACKS}_traffic_last", int) - ACT_LATENCY - 8
    rows = common.rows_between(trace, first, last)
    live = "L0"
    choices = {live: actuator_outputs(lut, trace["tx"][rows])[0]}
    expected = [live]
    codes = []
    for n in range(1, SWAP_TRACKS + 1):
        name = f"C{n}"
        candidate = read_lut(run, f"track{n}_lut.txt")
        choices[name] = actuator_outputs(candidate, trace["tx"][rows])[0]
        code = run.value(f"track{n}_result", int)
        codes.append(code)

        # pooled segments candidate, live, live, candidate, candidate, live, live, candidate
        expected += [name, live, name, live, name]
        if code == ERR_NONE:
            live = name
        else:
            expected.append(live)
    labels, mixed = classify(trace, rows, choices)
    decided = [label for label in labels if label in choices]
    seen = [label for k, label in enumerate(decided) if k == 0 or decided[k - 1] != label]
    unknown = labels.count("U")
    run.check(mixed == 0, f"TRACK: {mixed} output pairs mix two sets")
    run.check(unknown == 0, f"TRACK: {unknown} traffic pairs match none of the sets")
    run.check(seen == expected, f"TRACK codes {codes}: sets at the output {seen}, expected {expected}")
    figures.append(f"TRACK codes {codes}: sets {' '.join(seen)} over {len(decided)} pairs, {mixed} mixed, "
                   f"{unknown} from none")
    return "; ".join(figures)


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return common.score_main(test, test, folder, {
        "small_identify": lambda run: score_identify(run, common.read_trace(run)),
        "small_track": lambda run: score_track(run, common.read_trace(run), 3),
        "small_swaps": lambda run: score_swaps(run, common.read_trace(run)),
        "small_slope": lambda run: score_slope(run, common.read_trace(run)),
        "small_rollback": lambda run: score_rollback(run, common.read_trace(run)),
        "small_load": lambda run: score_load(run, common.read_trace(run)),
        "small_abort": lambda run: score_abort(run, common.read_trace(run)),
        "small_phases": lambda run: score_phases(run, common.read_trace(run)),
        "small_diverge_slow": lambda run: common.score_diverge_slow(run, common.read_trace(run)),
    })


if __name__ == "__main__":
    sys.exit(main())
