#!/usr/bin/env python3
"""Tone signal and polynomial PA of the slow-divergence test, with the model's ILC on the same loop."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import adapt, plant, waveform  # noqa: E402

SAMPLES = 1024
TONES = 12
BAND = 0.12
PEAK = 0.6
# Tone phases of seed 7, whose error at 2.2/Jmax doubles within K = 6 on the
# RTL without the step bound; most seeds grow more slowly.
SEED = 7
ORX_GAIN = 0.9
A1 = -0.18 + 0.07j
A2 = 0.04 - 0.02j
AMP_THRESHOLD = 1024 / 32768
SNR_DB = 60.0
REPETITIONS = 4
ITERATIONS = 6
STEP_JMAX = 2.2
NAME = f"diverge_tones_{SAMPLES}"


def pa(x):
    amplifier = plant.PowerAmplifier()
    amplifier.polynomial = (A1, A2, 0, 0)
    return amplifier.process(x)


def tones():
    rng = np.random.default_rng(SEED)
    bins = np.round(np.linspace(-BAND, BAND, TONES) * SAMPLES).astype(int)
    bins = np.clip(bins, -int(BAND * SAMPLES), int(BAND * SAMPLES))
    phases = rng.uniform(0.0, 2 * np.pi, TONES)
    n = np.arange(SAMPLES)
    x = np.exp(1j * (2 * np.pi * np.outer(n, bins) / SAMPLES + phases)).sum(axis=1)
    return x * PEAK / np.abs(x).max(), bins


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    x, bins = tones()
    i, q = waveform.quantize(x)
    waveform.write_pairs(os.path.join(args.out, f"{NAME}.hex"), i, q)
    yd = (i + 1j * q) / 32768.0
    rms = float(np.sqrt(np.mean(np.abs(yd) ** 2)))

    # gain extremes of the observation unit on u1 = yd
    y = pa(yd)
    g = adapt.complex_gain(y, yd)
    use = np.abs(yd) >= AMP_THRESHOLD
    ratio = np.abs(y[use]) / (np.abs(g) * np.abs(yd[use]))
    j_min, j_max = float(ratio.min()), float(ratio.max())

    # Averaged loop of the identification with the ORx noise and the 10-bit
    # quantization referred to the PA output, aligned exactly. The hardware's
    # Farrow alignment is not modeled, so these figures are for information.
    noise = (rms * abs(g)) ** 2 / 10 ** (SNR_DB / 10) + 2 * (2.0 ** -9) ** 2 / 12 / ORX_GAIN ** 2
    sigma = np.sqrt(noise / 2 / REPETITIONS)
    step = adapt.step_word(STEP_JMAX / (adapt.loop_gain_word(j_max) / 4096))
    lines = [f"{NAME} {rms:.9f} {np.abs(yd).max():.9f} {j_min:.9f} {j_max:.9f}"]
    for label, rho, jmax_word in (("old rule, rho 3.0 without the bound", 3.0, 0),
                                  ("rho 2.0 without the bound", 2.0, 0),
                                  ("rho 2.0 with the bound", 2.0, adapt.loop_gain_word(j_max))):
        rng = np.random.default_rng(SEED)
        inputs = []

        def measure(u):
            inputs.append(np.array(u))
            noise = sigma * (rng.standard_normal(SAMPLES) + 1j * rng.standard_normal(SAMPLES))
            return (pa(u) + noise) / g

        config = adapt.IlcConfig(iterations=ITERATIONS, gamma=step / 8192, rho=rho, loop_jmax=jmax_word,
                                 init_gain=8192, step=step)
        result = adapt.run_ilc(measure, yd, config)
        scored = " ".join(f"{nmse_db(pa(u), yd):.1f}" for u in inputs)
        print(f"  {label}: detections in {result.detected_at}, aborted {result.aborted}, "
              f"NMSE of u(k) at the PA output {scored} dB")

    with open(os.path.join(args.out, "diverge_tones.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{NAME}: bins {bins.min()} to {bins.max()}, peak {np.abs(yd).max():.4f}, RMS {rms:.4f}, "
          f"J from {j_min:.4f} to {j_max:.4f}, step 0x{step:04X}")


def nmse_db(y, yd):
    """NMSE against yd with the best complex gain; the loop is aligned, so no delay is fitted."""
    g = adapt.complex_gain(y, yd)
    return float(10 * np.log10(np.sum(np.abs(y - g * yd) ** 2) / np.sum(np.abs(g * yd) ** 2)))


if __name__ == "__main__":
    main()
