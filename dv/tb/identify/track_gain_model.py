#!/usr/bin/env python3
"""Drift tracking of track_drift in the reference model, with the tracking
pass writing gamma e as specified and with the loop gain left out (e alone).

The drift tests are meant to catch the second. The script runs both on the
PA gains of track_drift and track_drift_gain2, applies the tests' own pass
rule to the closed-loop NMSE, and fails unless the rule passes the specified
pass and refuses the faulty one at a PA gain of 2."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from ozk_model import adapt, gmp, metrics, plant, waveform  # noqa: E402
from score_identify import branch_taps, coeff_map  # noqa: E402

CASES = os.path.join(HERE, "..", "..", "tests", "cases")

# identification and drift of track_drift
ITERATIONS = 6
REPETITIONS = 8
DRIFT_GAIN_DB = -0.2
DRIFT_PHASE_DEG = 1.0
TRACK_MU = 1.0
MARGIN_DB = 1.0
ROUNDS = 4
RESTORE_DB = 3.0
DEGRADE_DB = 6.0
LOADING = 1e-5


def read_gains(name):
    for line in open(os.path.join(CASES, "identify_gains.txt")):
        fields = line.split()
        if fields[0] == name and fields[1] == "1":
            return float(fields[2]), float(fields[4])
    raise KeyError(f"no gains for {name}")


class Loop:
    """PA of the plant with a static output rotation for the drift, and the
    ORx noise of a given SNR on the normalized observation."""

    def __init__(self, pa_gain, snr_db, seed):
        self.pa = plant.PowerAmplifier()
        self.pa.gain = pa_gain
        self.drift = 1.0
        self.noise_rms = 0.2 / np.sqrt(10 ** (snr_db / 10))
        self.random = np.random.default_rng(seed)

    def output(self, u):
        # two periods, the second in steady state
        return self.drift * self.pa.process(np.concatenate([u, u]))[u.size:]

    def observe(self, u, repetitions=1):
        noise = self.random.standard_normal((2, u.size)) * self.noise_rms / np.sqrt(2 * repetitions)
        return self.output(u) + noise[0] + 1j * noise[1]


def fit(h, target):
    gram = h.conj().T @ h
    return gmp.solve_cholesky(gram, h.conj().T @ target, loading=LOADING).theta


def run(pa_gain, snr_db, loop_gain, seed):
    i, q = waveform.read_pairs(os.path.join(CASES, "identify_nr_2048.hex"))
    yd = (i + 1j * q) / 32768.0
    small_gain, j_max = read_gains("identify_nr_2048")
    gamma = 1.0 / (j_max * pa_gain)
    loop = Loop(pa_gain, snr_db, seed)
    delay, lag = branch_taps()
    entries = [entry for entry in coeff_map() if entry.enable]
    h = gmp.basis(yd, delay, lag, entries)

    cfg = adapt.IlcConfig(iterations=ITERATIONS, gamma=gamma, gavg=small_gain * pa_gain)
    result = adapt.run_ilc(lambda u: loop.observe(u, REPETITIONS), yd, cfg)
    theta = fit(h, result.u)

    def true_db(coefficients):
        return metrics.nmse_db(loop.output(h @ coefficients), yd)

    before = true_db(theta)
    loop.drift = 10 ** (DRIFT_GAIN_DB / 20) * np.exp(1j * np.deg2rad(DRIFT_PHASE_DEG))
    drifted = true_db(theta)

    # each round scores the live set and the candidate on its own live shot
    history = []
    step = gamma if loop_gain else 1.0
    margin = 10 ** (MARGIN_DB / 10)
    for _ in range(ROUNDS):
        live_error = yd - loop.observe(h @ theta)
        candidate = theta + TRACK_MU * fit(h, step * live_error)
        cand_error = yd - loop.observe(h @ candidate)
        if np.sum(np.abs(cand_error) ** 2) * margin <= np.sum(np.abs(live_error) ** 2):
            theta = candidate
        history.append(true_db(theta))
        if history[-1] <= before + RESTORE_DB:
            break
    restored = drifted >= before + DEGRADE_DB and history[-1] <= before + RESTORE_DB
    return before, drifted, history, restored


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    failures = []
    for pa_gain in (1.0, 2.0):
        for snr_db in (60.0, 40.0):
            for loop_gain in (True, False):
                before, drifted, history, restored = run(pa_gain, snr_db, loop_gain, args.seed)
                rounds = " ".join(f"{value:.1f}" for value in history)
                kind = "gamma e" if loop_gain else "e alone"
                verdict = "passes" if restored else "fails"
                print(f"PA gain {pa_gain:.0f}, ORx SNR {snr_db:.0f} dB, pass writes {kind}: "
                      f"{before:.1f} dB, drift {drifted:.1f} dB, rounds {rounds} dB, rule {verdict}")
                if snr_db == 60.0 and loop_gain and not restored:
                    failures.append(f"PA gain {pa_gain:.0f}: the specified pass misses the rule")
                if snr_db == 60.0 and pa_gain == 2.0 and not loop_gain and restored:
                    failures.append("PA gain 2: the rule passes a pass that writes e alone")
    for failure in failures:
        print(f"error: {failure}")
    print(f"{'FAIL' if failures else 'PASS'} track_gain_model")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
