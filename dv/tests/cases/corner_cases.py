#!/usr/bin/env python3
"""Narrowband test signals of the corner-case tests, their PA gains and the expected solver outcome."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import adapt, conditioning, corr, gmp, plant, waveform  # noqa: E402

SAMPLE_RATE = 614.4e6
SAMPLES = 2048
TONE_BIN = 32
TONE_AMPLITUDE = 0.25
AMP_THRESHOLD = 1024 / 32768
BRANCHES = 12

# five tones (cycles per sample, full-scale amplitude, phase in rad) on which
# a one-sample slip at a loop fraction near one half leaves little lag-0 power
TONES = ((-0.031220964, 0.1275, 1.4505), (-0.117220709, 0.1155, 5.0233), (-0.025580243, 0.0766, 5.7872),
         (0.117982849, 0.1575, 5.6656), (-0.035590694, 0.0729, 3.0996))
TONE_SAMPLES = 4096

# SOLVER_LOADING and SOLVER_COND_LIMIT at their reset values
LOADING = 1.0e-6
COND_LIMIT = 2.25e6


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


def gain_line(name, yd, memory):
    gain = abs(plant.amplifier(memory).small_signal_gain())
    u = yd / gain
    response = plant.amplifier(memory).process(np.concatenate([u, u]))[yd.size:]
    j_min, j_max = adapt.gain_extremes(u, response, yd, AMP_THRESHOLD)
    return f"{name} {memory} {gain:.9f} {j_min:.9f} {j_max:.9f}"


def write_tones(out):
    # The tones do not fit a whole number of periods, so the file wraps with
    # a step. Every pair of the file is distinct, which the slip tests need
    # to find the playback index from the DAC.
    n = np.arange(TONE_SAMPLES)
    x = sum(amplitude * np.exp(1j * (2 * np.pi * frequency * n + phase)) for frequency, amplitude, phase in TONES)
    i, q = waveform.quantize(x)
    name = f"corner_tones_{TONE_SAMPLES}"
    words = waveform.pack_pairs(i, q)
    if len(set(words)) != len(words):
        raise SystemExit(f"{name}: repeated pairs")
    waveform.write_pairs(os.path.join(out, f"{name}.hex"), i, q)
    yd = (i + 1j * q) / 32768.0
    lines = [gain_line(name, yd, memory) for memory in (1, 0)]
    with open(os.path.join(out, "corner_tones.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{name}: five tones, peak {np.abs(yd).max():.4f}, RMS {np.sqrt(np.mean(np.abs(yd) ** 2)):.4f}")
    for line in lines:
        print(f"  {line}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    # one tone on a whole number of periods, so the playback wraps without a step
    n = np.arange(SAMPLES)
    x = TONE_AMPLITUDE * np.exp(2j * np.pi * TONE_BIN * n / SAMPLES)
    i, q = waveform.quantize(x)
    name = f"corner_tone_{SAMPLES}"
    waveform.write_pairs(os.path.join(args.out, f"{name}.hex"), i, q)
    yd = (i + 1j * q) / 32768.0

    pa = plant.PowerAmplifier()
    gain = abs(pa.small_signal_gain())
    u = yd / gain
    response = plant.PowerAmplifier().process(np.concatenate([u, u]))[SAMPLES:]
    j_min, j_max = adapt.gain_extremes(u, response, yd, AMP_THRESHOLD)

    delay = [k % 4 for k in range(BRANCHES)]
    lag = [k // 4 for k in range(BRANCHES)]
    # column exponents from the reference peak, as the correlator takes them
    table = corr.power_shifts(corr.reference_peak(i, q))
    entries = coeff_map()
    shifts = [table[entry.power] for entry in entries]
    gram = conditioning.gram_matrix(yd, delay, lag, entries, shifts)
    estimate = conditioning.condition_estimate(gram, LOADING)
    outcome = "fail" if estimate > COND_LIMIT else "pass"

    with open(os.path.join(args.out, "corner_tone.txt"), "w") as handle:
        handle.write(f"{name} 1 {gain:.9f} {j_min:.9f} {j_max:.9f}\n")
        handle.write(f"condition {min(estimate, 1e30):.6e} {COND_LIMIT:.6e} {outcome}\n")
    print(f"{name}: tone at {TONE_BIN * SAMPLE_RATE / SAMPLES / 1e6:.2f} MHz, amplitude {TONE_AMPLITUDE}, "
          f"small-signal gain {gain:.4f}, J from {j_min:.4f} to {j_max:.4f}")
    print(f"  condition estimate {estimate:.3e} at loading {LOADING:g}, limit {COND_LIMIT:g}: {outcome}")
    write_tones(args.out)


if __name__ == "__main__":
    main()
