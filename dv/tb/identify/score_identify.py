#!/usr/bin/env python3
"""Scores an identification test run against the reference model."""
import os
import struct
import sys

import numpy as np
from scipy import optimize

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import actuator, adapt, gmp, metrics, plant  # noqa: E402
from ozk_model.constants import ACT_LATENCY, SEL_BANK0  # noqa: E402

SAMPLE_RATE = 614.4e6
OCCUPIED_HZ = 98.28e6
CHANNEL_SPACING_HZ = 100e6
ORX_FULL_SCALE = 8192
PHASE_CAPTURE = 4
PHASE_UPDATE = 6
PHASE_BASELINE = 10
PHASE_TRIAL = 11
ERR_DIVERGED = 8
BRANCHES = 12
PEAK_LIMIT = 32767
LIMITER_OFFSET = 20
GUARD_OFFSET = 25

# tolerances and targets
CAND_TOLERANCE_DB = 0.1
BASELINE_TOLERANCE_DB = 0.5
CLOSED_LOOP_TARGET_DB = -40.0
ACTUATOR_TARGET_DB = -60.0
TRAFFIC_RETURN_PAIRS = 8

# A divergence must be flagged by the iteration in which the error has
# doubled over its smallest value since iteration 2. After a halving the
# last error may lie at most SETTLED_DB above the smallest since.
DOUBLED = 2.0
SETTLED_DB = 1.0
CAPTURE_MARGIN = 64

# The playback index is taken at the actuator input stage, one clock after
# the chain port, so it leads the DAC output by one clock less than the latency.
INDEX_LEAD = ACT_LATENCY - 1


class Run:
    def __init__(self, folder):
        self.folder = folder
        self.info = {}
        self.failures = []
        for line in open(os.path.join(folder, "info.txt")):
            key, _, value = line.strip().partition(" ")
            self.info.setdefault(key, []).append(value)

    def value(self, key, kind=str):
        if key not in self.info:
            raise KeyError(f"info.txt has no {key}")
        return kind(self.info[key][0])

    def check(self, condition, message):
        if not condition:
            self.failures.append(message)
        return condition

    def verdict(self, name, figures):
        self.check(self.value("tb_errors", int) == 0, "testbench errors")
        for failure in self.failures:
            print(f"error: {failure}")
        print(f"{'FAIL' if self.failures else 'PASS'} {name}: {figures}")
        return 1 if self.failures else 0

    def path(self, name):
        return os.path.join(self.folder, name)


def fp32(word):
    return struct.unpack(">f", bytes.fromhex(word))[0]


def norm_pair(text):
    err, ref = text.split()
    return fp32(err), fp32(ref)


def ratio_db(err, ref):
    if err <= 0 or ref <= 0:
        return float("nan")
    return 10 * np.log10(err / ref)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pair_lanes(word):
    """pair_t word to two complex integer samples, lane 0 first."""
    lanes = []
    for lane in range(2):
        part = (word >> (32 * lane)) & 0xFFFFFFFF
        lanes.append(complex(signed(part >> 16, 16), signed(part, 16)))
    return lanes


def read_trace(run):
    rows = [line.split() for line in open(run.path("trace.txt"))]
    count = len(rows)
    trace = {
        "cycle": np.array([int(r[0]) for r in rows], np.int64),
        "tx_valid": np.array([int(r[1]) for r in rows], bool),
        "tx_word": [int(r[2], 16) for r in rows],
        "dac_valid": np.array([int(r[3]) for r in rows], bool),
        "dac_word": [int(r[4], 16) for r in rows],
        "pa": np.array([[complex(float(r[5]), float(r[6])), complex(float(r[7]), float(r[8]))]
                        for r in rows]),
        "orx_valid": np.array([int(r[9]) for r in rows], bool),
        "orx_over": np.array([int(r[11]) for r in rows], np.int64),
    }
    trace["tx"] = np.array([pair_lanes(w) for w in trace["tx_word"]])
    trace["dac"] = np.array([pair_lanes(w) for w in trace["dac_word"]])
    orx = np.zeros((count, 2), complex)
    for n, r in enumerate(rows):
        word = int(r[10], 16)
        for lane in range(2):
            part = word >> (28 * lane)
            orx[n, lane] = complex(signed(part >> 14, 14), signed(part, 14))
    trace["orx"] = orx
    return trace


def rows_between(trace, first, last):
    """Rows of the cycles from first to last, which must all be in the trace."""
    cycles = trace["cycle"]
    rows = np.nonzero((cycles >= first) & (cycles <= last))[0]
    if len(rows) == 0 or np.any(np.diff(cycles[rows]) != 1):
        raise ValueError(f"trace misses cycles between {first} and {last}")
    return rows


def read_samples(path):
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return data[:, 1] + 1j * data[:, 2]


def read_phases(run):
    events = []
    for line in open(run.path("phases.txt")):
        fields = line.split()
        events.append((fields[0], [int(v) for v in fields[1:]]))
    return events


def committed_obs(run, prefix=""):
    """The bank holding all L repetitions has the larger sum."""
    banks = [read_samples(run.path(f"{prefix}obs{b}.txt")) for b in (0, 1)]
    energy = [np.sum(np.abs(b) ** 2) for b in banks]
    return banks[int(np.argmax(energy))]


def normalized_obs(run, obs, log2_l, delay):
    c = complex(run.value("c_re", float), run.value("c_im", float))
    frac = run.value("frac", float)
    shifted, _ = adapt.fractional_advance(obs / ORX_FULL_SCALE, delay + frac, adapt.DESIGN_FARROW)
    return c * shifted / (1 << log2_l)


def capture_nmse_db(run, obs, ref, log2_l, delay):
    y = normalized_obs(run, obs, log2_l, delay)
    yd = ref / 32768.0
    return metrics.nmse_db(y, yd)


def coeff_map():
    entries = []
    for j in range(32):
        if j < 12:
            entries.append(gmp.CoeffMap(j // 3, j % 3))
        elif j < 28:
            entries.append(gmp.CoeffMap(4 + (j - 12) // 2, 1 + (j - 12) % 2))
        else:
            entries.append(gmp.CoeffMap(0, 0, False))
    return entries


def branch_taps():
    return [k % 4 for k in range(BRANCHES)], [k // 4 for k in range(BRANCHES)]


def read_lut(run, name="lut.txt"):
    lut = np.zeros((BRANCHES, 64, 2), np.int64)
    for line in open(run.path(name)):
        k, node, value_i, value_q = (int(v) for v in line.split())
        lut[k, node] = (signed(value_i, 16), signed(value_q, 16))
    return lut


def read_theta(run, bank):
    theta = np.zeros(32, np.complex64)
    for line in open(run.path(f"theta{bank}.txt")):
        j, re, im = line.split()
        theta[int(j)] = complex(fp32(re), fp32(im))
    return theta


def actuator_outputs(lut, pairs):
    """Bit-exact and double-precision outputs of bank 0 holding lut, per input pair."""
    writes = BRANCHES * 64
    clocks = writes + len(pairs)
    delay, lag = branch_taps()
    stim = actuator.Stimulus(clocks=clocks, branches=BRANCHES)
    stim.delay[:] = delay
    stim.lag[:] = lag
    for n in range(writes):
        k, node = divmod(n, 64)
        stim.wr_valid[n] = 1
        stim.wr_bank[n] = 0
        stim.wr_branch[n] = k
        stim.wr_node[n] = node
        stim.wr_i[n], stim.wr_q[n] = lut[k, node]
    stim.valid[writes:] = 1
    stim.pair[writes:, :, 0] = pairs.real.astype(np.int64)
    stim.pair[writes:, :, 1] = pairs.imag.astype(np.int64)
    expected = actuator.simulate(stim, force=SEL_BANK0)
    limit = np.full(clocks, PEAK_LIMIT, np.int64)
    out, _, _ = actuator.finish(expected, limit, LIMITER_OFFSET, GUARD_OFFSET)
    exact = out[writes:, :, 0] + 1j * out[writes:, :, 1]
    double = actuator.finish_float(expected, PEAK_LIMIT)[writes:]
    return exact, double


def baseline_pa_nmse(run, trace, ref):
    """True NMSE at the PA output while the baseline plays yd in bypass."""
    events = read_phases(run)
    start = next((e[1][0] for e in events if e[0] == "phase" and e[1][1] == PHASE_BASELINE), None)
    stop = next((e[1][0] for e in events if e[0] == "phase" and e[1][1] >= PHASE_TRIAL), None)
    if start is None or stop is None:
        return None, 0
    rows = rows_between(trace, start, stop)
    keys = {(complex(ref[2 * p]), complex(ref[2 * p + 1])): 2 * p for p in range(len(ref) // 2)}
    used = []
    last = None
    run_length = 0
    for r in rows[:-1]:
        index = keys.get((trace["dac"][r, 0], trace["dac"][r, 1])) if trace["dac_valid"][r] else None
        if index is not None and last is not None and index == (last + 2) % len(ref):
            run_length += 1
            if run_length > 4:
                used.append(r)
        else:
            run_length = 0
        last = index
    if not used:
        return None, 0
    used = np.array(used)
    desired = trace["dac"][used] / 32768.0
    measured = trace["pa"][used + 1]
    return metrics.nmse_db(measured.reshape(-1), desired.reshape(-1)), 2 * len(used)


def closed_loop(trace, first, last):
    """PA output against the chain input at the plant's true delay, the forward latency."""
    rows = rows_between(trace, first + 64, last - ACT_LATENCY - 8)
    x = trace["tx"][rows].reshape(-1) / 32768.0
    y = trace["pa"][rows + ACT_LATENCY + 1].reshape(-1)
    nmse = metrics.nmse_db(y, x)
    whole_x = trace["tx"].reshape(-1) / 32768.0
    whole_y = trace["pa"].reshape(-1)
    begin = 2 * rows[0]
    count = 2 * len(rows)
    shift = 2 * (ACT_LATENCY + 1)

    def error(lag):
        segment = whole_y[begin + shift + lag:begin + shift + lag + count]
        return np.sum(np.abs(segment - whole_x[begin:begin + count]) ** 2)

    best = min(range(-6, 7), key=error)
    aclr = metrics.aclr_db(y, SAMPLE_RATE, OCCUPIED_HZ, CHANNEL_SPACING_HZ, segment=1024)
    return nmse, best, aclr


def steady_pa(u):
    pa = plant.PowerAmplifier()
    return pa.process(np.concatenate([u, u]))[len(u):]


def fit_figures(run, ref):
    """Where the loss is: the ILC result u* and theta, each through the PA model."""
    iterations = run.value("iterations", int)
    u_star = read_samples(run.path(f"play{iterations % 2}.txt")) / 65536.0
    yd = ref / 32768.0
    delay, lag = branch_taps()
    entries = coeff_map()
    h = gmp.basis(yd, delay, lag, entries, wrap=False)
    used = [j for j, entry in enumerate(entries) if entry.enable]
    solution = gmp.solve_cholesky(h.conj().T @ h, h.conj().T @ u_star, loading=1e-5)
    theta = np.zeros(32, complex)
    theta[used] = solution.theta
    hardware = read_theta(run, 0).astype(complex)
    full = gmp.basis(yd, delay, lag, entries)
    return (f"u* through the PA model {metrics.nmse_db(steady_pa(u_star), yd):.2f} dB, "
            f"model fit of u* {metrics.nmse_db(steady_pa(full @ theta[used]), yd):.2f} dB "
            f"(norm {np.sum(np.abs(theta) ** 2):.2f}), committed theta "
            f"{metrics.nmse_db(steady_pa(full @ hardware[used]), yd):.2f} dB "
            f"(norm {np.sum(np.abs(hardware) ** 2):.2f})")


def score_identify(run, law):
    trace = read_trace(run)
    ref = read_samples(run.path("ref.txt"))
    obs = committed_obs(run)
    log2_l = run.value("log2_l", int)
    delay = run.value("delay", int)
    run.check(run.value("result", int) == 0, f"IDENTIFY ended with code {run.value('result')}")

    cand_err, cand_ref = norm_pair(run.value("nmse_cand"))
    live_err, live_ref = norm_pair(run.value("nmse_live"))
    cand_db = ratio_db(cand_err, cand_ref)
    live_db = ratio_db(live_err, live_ref)
    model_db = capture_nmse_db(run, obs, ref, log2_l, delay)
    run.check(abs(cand_db - model_db) <= CAND_TOLERANCE_DB,
              f"candidate NMSE register {cand_db:.2f} dB, model of the same capture {model_db:.2f} dB")
    baseline_db, used = baseline_pa_nmse(run, trace, ref)
    if run.check(baseline_db is not None, "baseline playback not found in the trace"):
        run.check(abs(live_db - baseline_db) <= BASELINE_TOLERANCE_DB,
                  f"live NMSE register {live_db:.2f} dB, PA output during the baseline {baseline_db:.2f} dB")

    nmse, lag, aclr = closed_loop(trace, run.value("traffic_first", int), run.value("traffic_last", int))
    run.check(nmse <= CLOSED_LOOP_TARGET_DB, f"closed-loop NMSE {nmse:.2f} dB above {CLOSED_LOOP_TARGET_DB} dB")
    run.check(lag == 0, f"PA output best aligned at {lag} samples from the true delay")
    baseline = f"{baseline_db:.2f}" if baseline_db is not None else "none"
    print(f"fit: {fit_figures(run, ref)}")
    return (f"{law} law, ORx SNR {run.value('orx_snr_db', float):.0f} dB, L = {1 << log2_l}, "
            f"K = {run.value('iterations')}: NMSE registers live {live_db:.2f} dB (PA {baseline} dB), "
            f"candidate {cand_db:.2f} dB (model {model_db:.2f} dB); closed loop {nmse:.2f} dB "
            f"(target {CLOSED_LOOP_TARGET_DB:.0f} dB), ACLR {aclr:.1f} dB")


def score_bitexact(run):
    trace = read_trace(run)
    lut = read_lut(run)
    theta = read_theta(run, 0)
    expected_lut, saturated = gmp.lut_generator(theta, coeff_map(), BRANCHES)
    lut_errors = int(np.count_nonzero(np.any(lut != expected_lut, axis=-1)))
    run.check(lut_errors == 0, f"{lut_errors} of 768 LUT entries differ from the model's LUT generator")

    first = run.value("traffic_first", int)
    last = run.value("traffic_last", int)
    rows = rows_between(trace, first - 64, last - ACT_LATENCY - 1)
    exact, double = actuator_outputs(lut, trace["tx"][rows])
    keep = np.arange(len(rows)) >= 64
    measured = trace["dac"][rows + ACT_LATENCY][keep]
    mismatches = int(np.count_nonzero(np.any(measured != exact[keep], axis=1)))
    run.check(mismatches == 0, f"{mismatches} of {keep.sum()} DAC pairs differ from the bit-exact model")
    nmse = metrics.nmse_db(measured.reshape(-1), double[keep].reshape(-1))
    run.check(nmse <= ACTUATOR_TARGET_DB, f"actuator NMSE {nmse:.2f} dB above {ACTUATOR_TARGET_DB} dB")
    return (f"{768 - lut_errors} of 768 LUT entries equal to the model's generator ({saturated} saturated), "
            f"{keep.sum()} traffic pairs "
            f"{'exact' if mismatches == 0 else f'with {mismatches} mismatches'}, actuator NMSE "
            f"{nmse:.2f} dB against double precision (target {ACTUATOR_TARGET_DB:.0f} dB)")


def cyclic_outputs(lut, yd):
    """Bit-exact output of lut for each pair of the cyclic playback of yd."""
    pairs = len(yd)
    exact, _ = actuator_outputs(lut, np.concatenate([yd, yd, yd]))
    return exact[pairs:2 * pairs]


def score_abort_armed(run):
    """The live LUTs are the model's LUT generator on the committed theta of bank 0."""
    trace = read_trace(run)
    live_lut, saturated = gmp.lut_generator(read_theta(run, 0), coeff_map(), BRANCHES)
    figures = [f"live LUTs from the committed theta ({saturated} saturated)"]

    for job in ("track", "identify"):
        prefix = f"armed_{job}"
        read = run.value(f"{prefix}_read", int)
        abort = run.value(f"{prefix}_abort", int)
        irq = run.value(f"{prefix}_irq", int)
        last = run.value(f"{prefix}_traffic_last", int)
        cand_lut = read_lut(run, f"{prefix}_cand_lut.txt")

        # TRACK runs on traffic throughout. IDENTIFY plays yd until it ends,
        # and the actuator memory needs a few pairs of traffic after that.
        first = abort if job == "track" else irq + TRAFFIC_RETURN_PAIRS
        rows = rows_between(trace, first - 64, last - ACT_LATENCY - 1)
        live, _ = actuator_outputs(live_lut, trace["tx"][rows])
        cand, _ = actuator_outputs(cand_lut, trace["tx"][rows])
        keep = np.arange(len(rows)) >= 64
        out_rows = rows[keep] + ACT_LATENCY
        measured = trace["dac"][out_rows]
        valid = trace["dac_valid"][out_rows]
        run.check(valid.all(), f"{job}: {np.count_nonzero(~valid)} DAC clocks without a pair after the ABORT")
        mismatches = int(np.count_nonzero(np.any(measured != live[keep], axis=1)))
        run.check(mismatches == 0, f"{job}: {mismatches} of {keep.sum()} traffic pairs after the ABORT differ "
                                   f"from the model on the live LUT")
        differ = np.any(cand[keep] != live[keep], axis=1)
        run.check(differ.any(), f"{job}: the candidate gives the live output on every traffic pair, "
                                f"so a candidate pair cannot be told apart")
        figures.append(f"{job}: {keep.sum()} traffic pairs after the ABORT "
                       f"{'exact' if mismatches == 0 else f'with {mismatches} mismatches'} "
                       f"({np.count_nonzero(differ)} differ on the candidate)")
        if job == "track":
            continue

        # Playback from the armed status read to the return to traffic. A
        # withdrawn trial leaves no pair of the candidate at the output.
        yd = read_samples(run.path(f"{prefix}_ref.txt"))
        yd = yd.reshape(len(yd) // 2, 2)
        live_yd = cyclic_outputs(live_lut, yd)
        cand_yd = cyclic_outputs(cand_lut, yd)
        live_keys = {(complex(a), complex(b)): p for p, (a, b) in enumerate(live_yd)}
        cand_keys = {(complex(a), complex(b)) for a, b in cand_yd} - set(live_keys)
        run.check(len(cand_keys) > 0, "identify: the candidate gives the live output on every yd pair")
        window = rows_between(trace, read, irq + TRAFFIC_RETURN_PAIRS + ACT_LATENCY)
        seen_live = 0
        seen_cand = 0
        last_position = None
        for r in window:
            if not trace["dac_valid"][r]:
                continue
            key = (complex(trace["dac"][r, 0]), complex(trace["dac"][r, 1]))
            if key in cand_keys:
                seen_cand += 1
            elif key in live_keys:
                seen_live += 1
                if trace["cycle"][r] <= abort + ACT_LATENCY:
                    last_position = (trace["cycle"][r], live_keys[key])
        run.check(seen_cand == 0, f"identify: {seen_cand} pairs of the candidate left the actuator, "
                                  f"the trial was applied before the ABORT")
        run.check(seen_live > 0, "identify: no playback pair on the live set seen around the ABORT")
        if last_position is None:
            due = "not found"
        else:
            cycle, position = last_position
            due = f"{cycle + len(yd) - position - ACT_LATENCY - abort} clocks after the ABORT"
        figures.append(f"playback {seen_live} pairs on the live set and {seen_cand} of the candidate "
                       f"({len(cand_keys)} of {len(yd)} candidate pairs distinct), "
                       f"next repetition start due {due}")
    return "; ".join(figures)


def score_selection(run):
    trace = read_trace(run)
    lut = read_lut(run)
    ref = read_samples(run.path("ref.txt"))
    pairs = len(ref) // 2
    yd = ref.reshape(pairs, 2)

    # candidate output of the cyclic yd, middle period of three
    exact, _ = actuator_outputs(lut, np.concatenate([yd, yd, yd]))
    cand = exact[pairs:2 * pairs]
    bypass_keys = {(complex(a), complex(b)): p for p, (a, b) in enumerate(yd)}
    cand_keys = {(complex(a), complex(b)): p for p, (a, b) in enumerate(cand)}
    lane_keys = {}
    for p in range(pairs):
        lane_keys.setdefault((0, "B", complex(yd[p, 0])), set()).add(p)
        lane_keys.setdefault((1, "B", complex(yd[p, 1])), set()).add(p)
        lane_keys.setdefault((0, "C", complex(cand[p, 0])), set()).add(p)
        lane_keys.setdefault((1, "C", complex(cand[p, 1])), set()).add(p)

    events = read_phases(run)
    baseline = next((e[1][0] for e in events if e[0] == "phase" and e[1][1] == PHASE_BASELINE), None)
    end = next((e[1][0] for e in events if e[0] == "end"), None)
    if not run.check(baseline is not None and end is not None, "no baseline phase or job end in the trace"):
        return "not scored"

    classes = []
    mixed = 0
    for r in range(len(trace["cycle"])):
        if not trace["dac_valid"][r]:
            classes.append("-")
            continue
        key = (trace["dac"][r, 0], trace["dac"][r, 1])
        if key in bypass_keys:
            classes.append("B")
        elif key in cand_keys:
            classes.append("C")
        else:
            classes.append("U")
            for first, second in (("B", "C"), ("C", "B")):
                if lane_keys.get((0, first, key[0]), set()) & lane_keys.get((1, second, key[1]), set()):
                    mixed += 1
    classes = np.array(classes)
    run.check(mixed == 0, f"{mixed} output pairs mix bypass and the candidate")

    job_start = next(e[1][0] for e in events if e[0] == "start")
    before = rows_between(trace, 0, job_start)
    before_classes = classes[before]
    stray = int(np.count_nonzero(~np.isin(before_classes, ["B", "-"])))
    run.check(stray == 0, f"{stray} traffic pairs before the job are not bypass")
    cycles = trace["cycle"]
    start_row = int(np.searchsorted(cycles, baseline))
    tail = classes[start_row:]
    first_b = next((n for n, c in enumerate(tail) if c == "B"), None)
    if not run.check(first_b is not None, "no bypass pair after the baseline started"):
        return "not scored"
    tail = tail[first_b:]
    first_c = next((n for n, c in enumerate(tail) if c == "C"), None)
    if not run.check(first_c is not None, "the candidate never reached the output"):
        return "not scored"
    run.check(np.all(np.isin(tail[:first_c], ["B", "-"])),
              f"{np.count_nonzero(~np.isin(tail[:first_c], ['B', '-']))} pairs in the baseline are not bypass")
    after = tail[first_c:]
    stray_b = int(np.count_nonzero(after == "B"))
    unknown = int(np.count_nonzero(after == "U"))
    run.check(stray_b == 0, f"{stray_b} bypass pairs after the candidate went live")
    run.check(unknown <= TRAFFIC_RETURN_PAIRS,
              f"{unknown} pairs from neither selection after the flip (return to traffic allows {TRAFFIC_RETURN_PAIRS})")
    flip_row = start_row + first_b + first_c
    flip_index = cand_keys[(trace["dac"][flip_row, 0], trace["dac"][flip_row, 1])]
    run.check(flip_index == 0, f"the candidate starts at yd pair {flip_index}, not at a repetition start")
    return (f"{len(before)} traffic clocks before the job, baseline {first_c} bypass pairs, flip at yd pair "
            f"{flip_index}, {len(after)} candidate pairs after it with {stray_b} bypass, {unknown} unknown "
            f"and {mixed} mixed pairs")


def repetition_model(trace, rows, index, log2_l, samples, start_row):
    """OBS sums of the first L clean repetitions from start_row at the capture cadence."""
    stride = samples // 2 + 16
    total = np.zeros(samples, complex)
    accepted = []
    rejected = []
    r = 0
    while len(accepted) < (1 << log2_l) and r < 40:
        window = rows[start_row + r * stride:start_row + r * stride + samples // 2]
        if len(window) < samples // 2:
            return None, accepted, rejected
        clean = np.all(trace["orx_valid"][window]) and not np.any(trace["orx_over"][window])
        if clean:
            positions = index[start_row + r * stride:start_row + r * stride + samples // 2]
            total[positions] += trace["orx"][window, 0]
            total[(positions + 1) % samples] += trace["orx"][window, 1]
            accepted.append(r)
        else:
            rejected.append(r)
        r += 1
    return total, accepted, rejected


def score_average(run):
    trace = read_trace(run)
    samples = run.value("samples", int)
    log2_l = run.value("log2_l", int)
    figures = []
    for n in (0, 1):
        prefix = f"run{n}_"
        ref = read_samples(run.path(f"{prefix}ref.txt"))
        obs = committed_obs(run, prefix)
        delay = run.value(f"{prefix}delay", int)
        rows = rows_between(trace, run.value(f"{prefix}first", int), run.value(f"{prefix}last", int))

        # playback index of every clock from the DAC, which shows yd in bypass
        keys = {(complex(ref[2 * p]), complex(ref[2 * p + 1])): 2 * p for p in range(samples // 2)}
        dac_index = np.array([keys.get((trace["dac"][r, 0], trace["dac"][r, 1]), -1)
                              if trace["dac_valid"][r] else -1 for r in rows])
        play_index = np.full(len(rows), -1)
        play_index[:len(rows) - INDEX_LEAD] = dac_index[INDEX_LEAD:]
        runs = np.split(np.arange(len(rows)), np.nonzero(
            (play_index[1:] != (play_index[:-1] + 2) % samples) | (play_index[1:] < 0))[0] + 1)
        longest = max(runs, key=len)
        if not run.check(len(longest) > samples, f"run {n}: no yd playback longer than one period"):
            continue
        anchor = longest[0]
        index = (play_index[anchor] + 2 * (np.arange(len(rows)) - anchor)) % samples

        match = None
        for start in longest[:samples]:
            if index[start] % 8:
                continue
            total, accepted, rejected = repetition_model(trace, rows, index, log2_l, samples, start)
            if total is not None and np.array_equal(total, obs):
                match = (start, accepted, rejected)
                break
        if not run.check(match is not None, f"run {n}: OBS matches no set of {1 << log2_l} repetitions "
                         f"at the {samples // 2 + 16}-clock cadence"):
            continue
        start, accepted, rejected = match
        stride = samples // 2 + 16
        where = ""
        inject = run.value(f"inject_cycle", int) if n == 1 and "inject_cycle" in run.info else 0
        if n == 1:
            hit = [r for r in rows if trace["orx_over"][r]]
            run.check(len(hit) > 0, "run 1: no overrange reached the ORx port")
            for r in hit:
                offset = (int(np.searchsorted(rows, r)) - start) % stride
                repetition = (int(np.searchsorted(rows, r)) - start) // stride
                where = f"overrange on pair {offset} of repetition {repetition}"
                run.check(offset == samples // 2 - 1, f"run 1: {where}, not the last pair")
                run.check(repetition in rejected, f"run 1: {where} was accepted")

        live_err, live_ref = norm_pair(run.value(f"{prefix}nmse_live"))
        live_db = ratio_db(live_err, live_ref)
        model_db = capture_nmse_db(run, obs, ref, log2_l, delay)
        run.check(abs(live_db - model_db) <= CAND_TOLERANCE_DB,
                  f"run {n}: baseline NMSE register {live_db:.2f} dB, model {model_db:.2f} dB at D = {delay}")
        found = adapt.search_delay(obs / ORX_FULL_SCALE, ref / 32768.0, delay - 8, 16)
        figures.append(f"D = {delay}: {samples} OBS sums exact over repetitions {accepted}"
                       f"{f' with {rejected} rejected' if rejected else ''}"
                       f"{f' ({where})' if where else ''}, NMSE register {live_db:.2f} dB against model "
                       f"{model_db:.2f} dB, model delay search {found.delay + found.frac:.3f}")
    return "; ".join(figures)


def aligned_nmse_db(y, yd):
    """NMSE of one period against yd with the best complex gain and circular fractional delay."""
    frequency = np.fft.fftfreq(len(yd))
    spectrum = np.fft.fft(y)
    desired = np.fft.fft(yd)
    lag = int(np.argmax(np.abs(np.fft.ifft(spectrum * np.conj(desired)))))

    def error(delay):
        shifted = desired * np.exp(-2j * np.pi * frequency * delay)
        gain = np.vdot(shifted, spectrum) / np.vdot(shifted, shifted)
        return np.sum(np.abs(spectrum - gain * shifted) ** 2) / np.sum(np.abs(gain * shifted) ** 2)

    best = optimize.minimize_scalar(error, bounds=(lag - 1, lag + 1), method="bounded",
                                    options={"xatol": 1e-6})
    return 10 * np.log10(best.fun)


def first_doubling(scores, start):
    """First iteration after start + 1 whose error exceeds twice the smallest since start."""
    for k in range(start + 1, len(scores) + 1):
        if scores[k - 1] - min(scores[start - 1:k - 1]) > 10 * np.log10(DOUBLED):
            return k
    return None


def score_diverge_slow(run, trace):
    """NMSE of every played u(k) at the PA output, against the divergence flags of the job."""
    figures = []
    samples = run.value("samples", int)

    # yd is one period of the chain input, which repeats every N samples
    pairs = samples // 2
    if not np.all(trace["tx_valid"][:2 * pairs]):
        raise ValueError("the chain input is not valid on every clock of its first two periods")
    if not np.array_equal(trace["tx"][:pairs], trace["tx"][pairs:2 * pairs]):
        raise ValueError(f"the chain input does not repeat after {samples} samples")
    yd = trace["tx"][:pairs].reshape(-1) / 32768.0
    jmin, jmax = (int(v) for v in run.value("loop_gain").split())
    step = run.value("step", int)
    init_gain = run.value("init_gain", int)
    result = run.value("result", int)
    reruns, first_rerun = (int(v) for v in run.value("reruns").split())
    iterations = run.value("iterations", int)
    run.check(adapt.step_exceeds_bound(step, jmax, init_gain),
              f"step 0x{step:04X} with Jmax 0x{jmax:04X} and init gain 0x{init_gain:04X} is not above 2/Jmax")
    figures.append(f"Jmin {jmin / 4096:.4f}, Jmax {jmax / 4096:.4f}, step {step / 8192:.4f} "
                   f"= {step * jmax / 8192 / 4096:.3f}/Jmax")

    # end of the capture of each iteration, from the phase log
    start = run.value("job_start", int)
    events = [e[1] for e in read_phases(run) if e[0] == "phase" and e[1][0] >= start]
    capture_end = {}
    last_update = 0
    for n, (cycle, phase, iteration) in enumerate(events):
        if phase == PHASE_CAPTURE and iteration >= 1 and n + 1 < len(events):
            capture_end[iteration] = events[n + 1][0]
        if phase == PHASE_UPDATE:
            last_update = iteration
    aborted = result == ERR_DIVERGED
    reached = last_update if aborted else iterations
    scores = []
    for k in range(1, reached + 1):
        if k not in capture_end:
            raise ValueError(f"no capture of iteration {k} in the phase log")
        last = capture_end[k] - CAPTURE_MARGIN
        rows = rows_between(trace, last - samples // 2 + 1, last)
        scores.append(aligned_nmse_db(trace["pa"][rows].reshape(-1), yd))
    figures.append("NMSE of u(k) at the PA output " + " ".join(f"{v:.1f}" for v in scores) + " dB")
    figures.append(f"code {result}, {reruns} update reruns (iteration {first_rerun})")

    # flagged by the iteration in which the error has doubled
    flagged = first_rerun if reruns else (last_update if aborted else None)
    doubled = first_doubling(scores, 2)
    if doubled is not None:
        run.check(flagged is not None and flagged <= doubled,
                  f"the error of iteration {doubled} is {scores[doubled - 1]:.1f} dB, more than twice the "
                  f"smallest since iteration 2 ({min(scores[1:doubled - 1]):.1f} dB), and the divergence "
                  f"was {'first flagged in iteration %d' % flagged if flagged else 'never flagged'}")

    # after a halving the error settles, or the job ends with ERR_DIVERGED
    if reruns and first_rerun < len(scores):
        again = first_doubling(scores, first_rerun + 1)
        if again is not None:
            run.check(aborted and last_update <= again,
                      f"after the halving in iteration {first_rerun} the error doubled again by iteration "
                      f"{again}, and the job ended with code {result} after iteration {last_update}")
        if not aborted:
            after = scores[first_rerun:]
            run.check(after[-1] - min(after) <= SETTLED_DB,
                      f"after the halving in iteration {first_rerun} the error grows from "
                      f"{min(after):.1f} dB to {after[-1]:.1f} dB")
    return "; ".join(figures)


def finished(folder, name):
    path = os.path.join(folder, "sim.log")
    lines = open(path).read().splitlines() if os.path.exists(path) else []
    return any(line.startswith(f"DONE {name}:") for line in lines) and not any(
        line.startswith("FAIL") for line in lines)


def score_main(test, name, folder, scorers):
    """Scores a run that ended cleanly with the scorer of its test and prints the verdict."""
    if not finished(folder, name):
        print(f"FAIL {name}: the simulation did not finish cleanly, see {os.path.join(folder, 'sim.log')}")
        return 1
    if test not in scorers:
        print(f"FAIL {name}: no scoring for this test")
        return 1
    run = Run(folder)
    try:
        figures = scorers[test](run)
    except (OSError, KeyError, ValueError, IndexError, StopIteration) as error:
        print(f"FAIL {name}: scoring could not run: {error}")
        return 1
    return run.verdict(name, figures)


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return score_main(test, f"identify_{test}", folder, {
        "linear": lambda run: score_identify(run, "linear"),
        "gain": lambda run: score_identify(run, "gain"),
        "bitexact": score_bitexact,
        "selection": score_selection,
        "average": score_average,
        "abort_armed": score_abort_armed,
        "diverge_slow": lambda run: score_diverge_slow(run, read_trace(run)),
    })


if __name__ == "__main__":
    sys.exit(main())
