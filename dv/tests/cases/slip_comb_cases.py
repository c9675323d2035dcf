#!/usr/bin/env python3
"""Writes the six-tone REF signals of the slip comb tests, slip_comb_a_1024.hex,
slip_comb_b_1024.hex and slip_comb_c_1024.hex, and prints their lag powers
through the polynomial PA of the tests."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb", "identify"))

from ozk_model import plant, waveform  # noqa: E402
from score_slip_comb import lag_powers, word_rule_ratios  # noqa: E402

SAMPLES = 1024

# cycles per sample and full-scale amplitude of the six tones, which span
# 0.125 of the sample rate and whose amplitudes sum to 0.5
TONES = ((-0.035417309, 0.071521069), (0.008751954, 0.045437105), (-0.081667563, 0.074568868),
         (-0.018951693, 0.072337241), (0.009041272, 0.122994885), (0.043631268, 0.113140833))

# Phases in rad. Set b keeps its lag-0 maximum under the slip rule for every
# start word, and set c loses it there on positions 1 to 6 of each word while
# the whole repetition keeps it.
PHASES = {
    "a": (6.245124691, 5.284177384, 1.594837567, 3.134234511, 2.282031722, 3.168300144),
    "b": (3.052594, 5.588817, 5.868768, 2.248094, 3.591028, 2.022365),
    "c": (3.866579, 2.410717, 6.265655, 6.16277, 4.307387, 4.086956),
}

# a1, a2, b0, b1 of the test PA, and the ORx gain and phase
POLYNOMIAL = (-0.10 + 0.04j, 0.015 - 0.008j, 0.06 - 0.02j, -0.015 + 0.006j)
ORX_GAIN = 0.9
ORX_PHASE_DEG = 30.0
ORX_FULL_SCALE = 8192


def comb(phases):
    n = np.arange(SAMPLES)
    return sum(amplitude * np.exp(1j * (2 * np.pi * frequency * n + phase))
               for (frequency, amplitude), phase in zip(TONES, phases))


def observation(ref):
    """ORx codes of one repetition of the periodic playback, aligned with REF."""
    pa = plant.PowerAmplifier()
    pa.polynomial = POLYNOMIAL
    yd = ref / 32768.0
    y = pa.process(np.concatenate([yd, yd]))[SAMPLES:]
    t = ORX_GAIN * np.exp(1j * np.deg2rad(ORX_PHASE_DEG)) * y * ORX_FULL_SCALE
    return np.floor(t.real + 0.5) + 1j * np.floor(t.imag + 0.5)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()
    for name, phases in PHASES.items():
        i, q = waveform.quantize(comb(phases))
        waveform.write_pairs(os.path.join(args.out, f"slip_comb_{name}_{SAMPLES}.hex"), i, q)
        ref = i + 1j * q
        obs = observation(ref)
        powers = lag_powers(obs, ref, 0)
        ratios = word_rule_ratios(obs, ref, 0)
        print(f"slip_comb_{name}_{SAMPLES}: peak {np.abs(ref).max() / 32768:.4f}, lags "
              f"{' : '.join(f'{p / powers[1]:.3f}' for p in powers)}, slip rule worst side/centre "
              f"{ratios.max():.3f} over {ratios.size} start words")


if __name__ == "__main__":
    main()
