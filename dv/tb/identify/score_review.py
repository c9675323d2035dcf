#!/usr/bin/env python3
"""Scores the second design-review tests against the reference model."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from score_identify import (CAND_TOLERANCE_DB, INDEX_LEAD, PHASE_BASELINE,  # noqa: E402
                            actuator_outputs, capture_nmse_db, fp32, norm_pair, ratio_db, read_lut,
                            read_phases, read_samples, read_trace, repetition_model, rows_between,
                            score_main)
from ozk_model import adapt, metrics, waveform  # noqa: E402

# The ORx port sees a DAC pair 20 clocks later (40 samples of plant delay).
# The PA filters and the ORx interpolator reach a few samples either side,
# so every DAC pair within the guard of a captured repetition must be live.
ORX_AFTER_DAC = 20
GUARD = 16
BYPASS_SEPARATION_DB = 6.0
ERR_NONE = 0
ERR_NOT_BETTER = 12
ERR_LOW_DRIVE = 18
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")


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


def bank_peaks(run, prefix):
    return [int(v) for v in run.value(f"{prefix}bank_peaks").split()]


def score_low_drive(run):
    """Verified peaks of both jobs against the peak of the REF each one played."""
    live = run.value("live_bank", int)
    tolerance = run.value("peak_tolerance", int)
    full_peak = metrics.verified_peak(read_samples(run.path("full_ref.txt")))
    low_peak = metrics.verified_peak(read_samples(run.path("low_ref.txt")))
    floor = metrics.peak_floor(full_peak, tolerance)
    kept = bank_peaks(run, "full_")[live]
    run.check(kept == full_peak, f"CH_PEAK_BANK{live} {kept} after the full-drive commit, "
              f"model peak of its REF {full_peak}")
    kept_after = bank_peaks(run, "low_")[live]
    run.check(kept_after == full_peak, f"CH_PEAK_BANK{live} {kept_after} after the low-drive job, "
              f"expected the full-drive peak {full_peak} to stay")
    result = run.value("low_result", int)
    run.check(result != ERR_NONE, "the low-drive IDENTIFY committed")
    if result == ERR_LOW_DRIVE:
        run.check(low_peak < floor, f"ERR_LOW_DRIVE with a verified peak of {low_peak}, not below "
                  f"the floor {floor}")
    elif result != ERR_NOT_BETTER:
        run.check(False, f"the low-drive IDENTIFY ended with code {result}")
    return (f"full-drive peak {kept} kept for bank {live} (model {full_peak}), low-drive peak {low_peak} "
            f"against the floor {floor} of PEAK_TOLERANCE {tolerance:#06x}, low-drive job code {result}, "
            f"bank {live} still keeps {kept_after}")


# The ORx adds Gaussian noise of sigma = rms / sqrt(2 * 10^(SNR/10)) per
# component and rounds to the code, so the conditioned stream y_norm = c F(y)
# carries the noise energy v = |c|^2 (2 sigma^2 + 2 LSB^2 / 12) sum w^2 per
# sample, with w the Farrow weights at the programmed fraction. The estimate
# eta = (E_1 - E_L) L / ((L - 1) N) has the mean v. Its variance, from the
# noise energies of the two captures and their cross terms with the
# distortion energy D of the capture, is
#   (L / ((L - 1) N))^2 (N v0^2 R (1 + 1/L^2) + 2 D v0 G (1 + 1/L))
# with v0 = v / sum w^2, R the sum of the squared autocorrelation of w and G
# the largest power gain (sum |w|)^2 of the filter. D is taken as twice the
# distortion of the committed set that the testbench measures at the PA
# output, to cover the observation path's own error. The check allows four
# standard deviations.
NOISE_SIGMAS = 4.0
DISTORTION_ALLOWANCE = 2.0


def expected_noise(run):
    snr_db = run.value("orx_snr_db", float)
    rms = run.value("orx_signal_rms", float)
    lsb = 1.0 / (1 << (run.value("orx_width", int) - 1))
    c = complex(run.value("c_re", float), run.value("c_im", float))
    weights = adapt.DESIGN_FARROW.weights(int(np.floor(run.value("frac", float) * 65536 + 0.5)) & 0xFFFF)
    sigma2 = rms ** 2 / (2 * 10 ** (snr_db / 10))
    v0 = abs(c) ** 2 * (2 * sigma2 + 2 * lsb ** 2 / 12)
    v = v0 * np.sum(weights ** 2)

    count = 1 << run.value("log2_n", int)
    repetitions = 1 << run.value("log2_l", int)
    i, q = waveform.read_pairs(os.path.join(CASES, f"{run.value('signal')}.hex"))
    yd_power = np.mean((i ** 2 + q ** 2) / 32768.0 ** 2)
    distortion = DISTORTION_ALLOWANCE * count * yd_power * 10 ** (run.value("identify_true_db", float) / 10)
    autocorrelation = np.correlate(weights, weights, "full")
    variance = (repetitions / ((repetitions - 1) * count)) ** 2 * (
        count * v0 ** 2 * np.sum(autocorrelation ** 2) * (1 + 1 / repetitions ** 2)
        + 2 * distortion * v0 * np.sum(np.abs(weights)) ** 2 * (1 + 1 / repetitions))
    return v, np.sqrt(variance)


def score_track_noisy(run):
    expected, deviation = expected_noise(run)
    found = fp32(run.value("identify_noise_energy"))
    run.check(abs(found - expected) <= NOISE_SIGMAS * deviation,
              f"CH_NOISE_ENERGY {found:.4e} after the IDENTIFY, expected {expected:.4e} from the ORx "
              f"noise, limit {NOISE_SIGMAS:.0f} x {deviation:.2e}")
    after = run.value("track_noise_energy")
    run.check(after == run.value("identify_noise_energy"),
              f"CH_NOISE_ENERGY changed from {run.value('identify_noise_energy')} to {after} in the TRACK")
    result, switched, live_db, cand_db = run.value("track").split()
    live_true, after_true = run.value("live_true_db", float), run.value("after_true_db", float)
    return (f"noise energy {found:.4e} from the IDENTIFY at {run.value('orx_snr_db', float):.0f} dB ORx SNR "
            f"against {expected:.4e} ({(found - expected) / deviation:+.2f} standard deviations of "
            f"{deviation:.2e}), unchanged by the TRACK; TRACK code {result} with registers live {live_db} dB and "
            f"candidate {cand_db} dB, live set {live_true:.2f} dB true, {after_true:.2f} dB true after it")


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return score_main(test, f"identify_{test}", folder, {
        "reidentify_baseline": score_reidentify_baseline,
        "low_drive": score_low_drive,
        "track_noisy": score_track_noisy,
    })


if __name__ == "__main__":
    sys.exit(main())
