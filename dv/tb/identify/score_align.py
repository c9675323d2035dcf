#!/usr/bin/env python3
"""Scores the identification tests that estimate their own alignment."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import score_identify as identify  # noqa: E402
from ozk_model import adapt, metrics  # noqa: E402
from ozk_model.constants import ACT_LATENCY  # noqa: E402

FRAC_ONE = 65536
FRAC_LIMIT = 0.005
REF_FULL_SCALE = 32768
STEP_LSB = 1 / 8192
GAIN_EXTREME_LSB = 1 / 4096
AMP_THRESHOLD = 1024

# Jmin and Jmax are rounded to Q4.12. The 16-bit key may choose a sample
# whose ratio lies 4.5 * 2^-16 from the extreme, and the FP32 steps add less
# than 2^-20, both relative.
KEY_ERROR = 4.5 * 2.0 ** -16
FP32_ERROR = 2.0 ** -20
CLOSED_LOOP_TARGET_DB = -40.0
LOW_SNR_MARGIN_DB = 3.0


def estimate(run, prefix=""):
    known, delay, frac, c_re, c_im, step = run.value(f"{prefix}estimate").split()
    return {"known": int(known), "delay": int(delay), "frac": float(frac),
            "c": complex(float(c_re), float(c_im)), "step": float(step)}


CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")
sys.path.insert(0, CASES)

import align_truth  # noqa: E402
from ozk_model import plant, waveform  # noqa: E402


def plant_truth(run):
    """Delay and gain of the PA as correlation with yd sees them, at the test's drive.

    A rescaled traffic file is rounded as the testbench rounds it."""
    i, q = waveform.read_pairs(os.path.join(CASES, f"{run.value('signal')}.hex"))
    if "scale" in run.info:
        scale = run.value("scale", float)
        i, q = np.floor(i * scale + 0.5), np.floor(q * scale + 0.5)
    yd = (i + 1j * q) / REF_FULL_SCALE
    memory = run.value("pa_memory", int)
    small = {1: 1.072734823, 0: 1.0}[memory]
    for line in open(os.path.join(CASES, "identify_gains.txt")):
        name, flag, gain, _, _ = line.split()
        if name == run.value("signal") and int(flag) == memory:
            small = float(gain)
    init_gain = np.floor(8192 / small + 0.5) / 8192
    u = np.round(yd * init_gain * REF_FULL_SCALE) / REF_FULL_SCALE
    pa = plant.amplifier(memory)
    if "pa_saturation" in run.info:
        pa.saturation = run.value("pa_saturation", float)
    y = pa.process(np.concatenate([u, u]))[u.size:]
    cross = align_truth.cross_spectrum(y, yd)
    tau = align_truth.best_delay(cross)
    return tau, align_truth.correlation_at(cross, tau) / np.sum(np.abs(yd) ** 2)


def carrier_delay(yd, linear, frac):
    """Delay of the ORx input behind yd on a periodic carrier: the memoryless PA
    at the initial drive, then the ORx fraction filter, from the plant model."""
    u = np.round(yd * REF_FULL_SCALE) / REF_FULL_SCALE
    pa = plant.amplifier(False)
    if linear:
        pa.saturation = 1.0e6
        pa.pm_alpha = 0.0
    y = pa.process(u)
    frequency = np.fft.fftfreq(yd.size)
    offsets = np.arange(-plant.FRAC_HALF + 1, plant.FRAC_HALF + 1)
    response = np.exp(-2j * np.pi * np.outer(frequency, offsets)) @ plant.fractional_taps(frac)
    cross = np.fft.fft(y) * response * np.conj(np.fft.fft(yd))
    low, high = frac - 0.1, frac + 0.1
    for _ in range(80):
        left = low + (high - low) / 3
        right = high - (high - low) / 3
        if abs(align_truth.correlation_at(cross, left)) < abs(align_truth.correlation_at(cross, right)):
            low = left
        else:
            high = right
    return 0.5 * (low + high)


def score_carrier(run, limit=FRAC_LIMIT):
    name = run.value("carrier").split()[0]
    i, q = waveform.read_pairs(os.path.join(CASES, f"{name}.hex"))
    yd = (i + 1j * q) / REF_FULL_SCALE
    points = run.value("points", int)
    offset = run.value("loop_offset", int)
    errors = {0: [], 1: []}
    worst = (0.0, "")
    for n in range(points):
        key = f"point{n}"
        if not run.check(key in run.info, f"no estimate logged for point {n} of {points}"):
            continue
        linear, seed, orx_delay, frac, ok, known, delay, found = run.value(key).split()
        linear, orx_delay, frac = int(linear), int(orx_delay), float(frac)
        loop = offset + orx_delay + frac
        if not run.check(int(ok) == 1 and int(known) == 1, f"loop delay {loop:.4f}: no estimate"):
            continue
        expected = offset + orx_delay + carrier_delay(yd, linear, frac)
        error = int(delay) + float(found) - expected
        errors[linear].append(error)
        label = f"{loop:.4f} ({'linear' if linear else 'compressing'} PA, seed {seed})"
        if limit is not None:
            run.check(abs(error) <= limit,
                      f"loop delay {label}: estimate {int(delay) + float(found):.5f}, plant {expected:.5f}, "
                      f"error {error:+.5f} samples (limit {limit})")
        if abs(error) >= abs(worst[0]):
            worst = (error, label)
    every = np.array(errors[0] + errors[1])
    if not run.check(every.size == points, f"{every.size} of {points} estimates scored"):
        return f"{every.size} of {points} estimates scored"
    parts = [f"{np.sum(np.abs(every) > FRAC_LIMIT)} of {points} estimates beyond {FRAC_LIMIT} samples, "
             f"worst {worst[0]:+.5f} at {worst[1]}"]
    if limit is None:
        parts[0] = f"measured only, {parts[0]}"
    for linear, label in ((0, "compressing"), (1, "linear")):
        values = np.array(errors[linear])
        parts.append(f"{label} PA rms {np.sqrt(np.mean(values ** 2)):.5f}, mean {values.mean():+.5f}")
    return "; ".join(parts)


def loop_gain(run):
    """PA gain that the estimated c makes the loop's target."""
    return plant_truth(run)[1]


def closed_loop(run):
    """Closed loop against g x(n - tau), the plant's delay and gain at the initial drive.

    Returns the NMSE there, the NMSE at zero fraction, the best integer lag,
    ACLR and tau."""
    tau, g = plant_truth(run)
    trace = identify.read_trace(run)
    trace["pa"] = trace["pa"] / g
    first, last = run.value("traffic_first", int), run.value("traffic_last", int)
    zero_nmse, lag, aclr = identify.closed_loop(trace, first, last)

    rows = identify.rows_between(trace, first + 64, last - ACT_LATENCY - 8)
    x = trace["tx"][rows].reshape(-1) / REF_FULL_SCALE
    y = trace["pa"][rows + ACT_LATENCY + 1].reshape(-1)
    period = run.value("samples", int)
    if x.size < period or np.any(x[period:] != x[:-period]):
        raise ValueError(f"the chain input in the scoring window does not repeat every {period} samples")
    desired = np.resize(adapt.periodic_delay(x[:period], tau), x.size)
    return metrics.nmse_db(y, desired), zero_nmse, lag, aclr, tau


def best_fraction(run):
    """Fractional delay of the PA output against g x over one period, measured on the run."""
    trace = identify.read_trace(run)
    rows = identify.rows_between(trace, run.value("traffic_first", int) + 64,
                                 run.value("traffic_last", int) - ACT_LATENCY - 8)
    count = run.value("samples", int)
    x = trace["tx"][rows].reshape(-1)[:count] / REF_FULL_SCALE
    y = trace["pa"][rows + ACT_LATENCY + 1].reshape(-1)[:count] / loop_gain(run)
    frequency = np.fft.fftfreq(count)
    cross = np.fft.fft(y) * np.conj(np.fft.fft(x))
    grid = np.linspace(-0.5, 0.5, 2001)
    return float(grid[int(np.argmax([abs(np.sum(cross * np.exp(2j * np.pi * frequency * t))) for t in grid]))])


def estimate_errors(run, found):
    """Delay error in samples and relative error of c against the plant."""
    tau, g = plant_truth(run)
    gain, phase = (float(v) for v in run.value("orx_gain").split())
    expected = 2 * (ACT_LATENCY - 1) + run.value("orx_delay", int) + run.value("orx_frac", float) + tau
    c = 1 / (gain * np.exp(1j * np.deg2rad(phase)) * g)
    return found["delay"] + found["frac"] - expected, abs(found["c"] - c) / abs(c)


def loop_text(run):
    found = estimate(run)
    delay_error, gain_error = estimate_errors(run, found)
    return (f"ORx SNR {run.value('orx_snr_db', float):.0f} dB, L = {1 << run.value('log2_l', int)}, "
            f"estimate {found['delay']} + {found['frac']:.4f} (error {delay_error:+.4f} "
            f"samples, c {100 * gain_error:.3f} % from the plant)")


def score_loop(run, reference=None):
    run.check(run.value("result", int) == 0, f"IDENTIFY ended with code {run.value('result')}")
    run.check(estimate(run)["known"] == 1, "KNOWN clear after the estimate")
    nmse, zero_nmse, lag, aclr, tau = closed_loop(run)
    run.check(lag == 0, f"PA output best aligned at {lag} samples from the true delay")
    text = (f"{loop_text(run)}: closed loop {nmse:.2f} dB at the plant's delay of {tau:.4f} samples, "
            f"ACLR {aclr:.1f} dB; {zero_nmse:.2f} dB at zero fraction, PA output best aligned at "
            f"{best_fraction(run):.3f} samples")
    if reference is None:
        run.check(nmse <= CLOSED_LOOP_TARGET_DB,
                  f"closed-loop NMSE {nmse:.2f} dB above {CLOSED_LOOP_TARGET_DB:.0f} dB")
        return text + f" (target {CLOSED_LOOP_TARGET_DB:.0f} dB)"

    base = identify.Run(reference)
    if not run.check(identify.finished(reference, "identify_align_loop40"), "the 40 dB reference run did not finish"):
        return text
    run.check(base.value("result", int) == 0, f"40 dB reference IDENTIFY ended with code {base.value('result')}")
    base_nmse, base_zero, _, base_aclr, _ = closed_loop(base)
    run.check(nmse <= base_nmse + LOW_SNR_MARGIN_DB,
              f"closed loop {nmse:.2f} dB is {nmse - base_nmse:.2f} dB worse than the 40 dB run "
              f"({base_nmse:.2f} dB), limit {LOW_SNR_MARGIN_DB:.0f} dB")
    return (text + f"; 40 dB run {loop_text(base)}: {base_nmse:.2f} dB ({base_zero:.2f} dB at zero "
            f"fraction), ACLR {base_aclr:.1f} dB; {nmse - base_nmse:+.2f} dB (limit +{LOW_SNR_MARGIN_DB:.0f} dB)")


def expected_step(run, prefix, found):
    """Jmin and Jmax of the gain pass on the capture the estimate ran on, at the estimated alignment."""
    log2_l = run.value("log2_l", int)
    ref = identify.read_samples(run.path(f"{prefix}ref.txt"))
    obs = identify.committed_obs(run, prefix)
    fraction = int(np.floor(found["frac"] * FRAC_ONE + 0.5))
    y_norm = adapt.condition_fixed(obs, log2_l, found["delay"], fraction)
    return adapt.pass_gain_extremes(y_norm, ref, AMP_THRESHOLD)


def read_loop_gain(run, prefix):
    low, high = (int(v) for v in run.value(f"{prefix}loop_gain").split())
    return low * GAIN_EXTREME_LSB, high * GAIN_EXTREME_LSB


def check_extreme(run, label, name, found, model):
    tolerance = GAIN_EXTREME_LSB / 2 + model * (KEY_ERROR + FP32_ERROR)
    run.check(abs(found - model) <= tolerance,
              f"{label}: CH_LOOP_GAIN {name} {found:.6f}, model {model:.6f}, tolerance {tolerance:.6f}")
    return f"{name} {found:.6f} against {model:.6f} (tolerance {tolerance:.6f})"


def score_auto_step(run):
    figures = []
    init_gain = run.value("init_gain", int) * STEP_LSB
    for n in (0, 1):
        prefix = f"run{n}_"
        found = estimate(run, prefix)
        programmed = run.value(f"{prefix}programmed", float)
        if not run.check(found["known"] == 1, f"run {n}: KNOWN clear, no estimate to score"):
            continue
        j_min, j_max = expected_step(run, prefix, found)

        # the loop gains are Jmin and Jmax over the init gain
        step = adapt.optimal_step(j_min / init_gain, j_max / init_gain)
        read_min, read_max = read_loop_gain(run, prefix)
        label = f"register {programmed:.4f}"
        figures.append(f"{label}: {check_extreme(run, label, 'Jmin', read_min, j_min)}, "
                       f"{check_extreme(run, label, 'Jmax', read_max, j_max)}")

        # Jmin and Jmax are Q4.12 and the step Q3.13 rounded down
        tolerance = step * step / (2 * init_gain) * 2 * GAIN_EXTREME_LSB + STEP_LSB
        run.check(abs(found["step"] - step) <= tolerance,
                  f"register {programmed:.4f}: CH_ALIGN_STEP {found['step']:.5f}, model 2g/(Jmin+Jmax) "
                  f"{step:.5f} (g {init_gain:.5f}, Jmin {j_min:.4f}, Jmax {j_max:.4f}), "
                  f"tolerance {tolerance:.5f}")
        figures.append(f"register {programmed:.4f}: CH_ALIGN_STEP {found['step']:.5f} against "
                       f"2 * {init_gain:.5f}/({j_min:.4f} + {j_max:.4f}) = {step:.5f} "
                       f"(tolerance {tolerance:.5f})")
    complete = estimate(run, "complete_")
    figures.append(f"a complete job (code {run.value('complete_result')}) leaves CH_ALIGN_STEP "
                   f"{complete['step']:.5f}")
    return "; ".join(figures)


def score_column(run):
    text = score_loop(run)
    saturated = run.value("corr_sat_count", int)
    run.check(saturated == 0, f"CORR_SAT_COUNT reads {saturated}, the correlator clipped a column")
    return f"peak {run.value('backoff_db', float):.0f} dB below full scale: {text}"


def main():
    test, folder = sys.argv[1], sys.argv[2]
    reference = sys.argv[3] if len(sys.argv) > 3 else None
    name = f"identify_{test}"
    run = identify.Run(folder)
    run.check(identify.finished(folder, name), f"the simulation did not finish cleanly, see {folder}/sim.log")
    try:
        if test == "auto_step":
            figures = score_auto_step(run)
        elif test in ("align_loop40", "align_loop20"):
            figures = score_loop(run, reference)
        elif test == "align_carrier":
            figures = score_carrier(run)
        elif test in ("align_narrow", "small_align_carrier"):
            # a carrier below 100 MHz or the Small-cell build, which the figure does not cover
            figures = score_carrier(run, None)
        elif test in ("peak_full", "peak_backoff"):
            figures = score_column(run)
        else:
            print(f"FAIL {name}: no scoring for this test")
            return 1
    except (OSError, KeyError, ValueError, IndexError) as error:
        print(f"FAIL {name}: scoring could not run: {error}")
        return 1
    return run.verdict(name, figures)


if __name__ == "__main__":
    sys.exit(main())
