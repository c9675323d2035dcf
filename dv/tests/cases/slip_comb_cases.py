#!/usr/bin/env python3
"""Writes the six-tone REF signals of the slip comb tests, slip_comb_a_1024.hex,
slip_comb_b_1024.hex and slip_comb_c_1024.hex, and prints their lag powers
and neighbour-to-centre lag ratios through the polynomial PA of the tests at
loop delay 73, summed over positions 1 to 6 of each word and over all eight
positions as the slip rule takes them."""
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

# Phases in rad. Sums over positions 1 to 6 of each word at the loop delay of
# the tests put a neighbour above lag 0 in all three sets, while the whole
# repetition and the whole-word sums of the slip rule keep lag 0 highest.
PHASES = {
    "a": (6.245124691, 5.284177384, 1.594837567, 3.134234511, 2.282031722, 3.168300144),
    "b": (4.002148, 1.695120, 0.257444, 0.103846, 5.109928, 5.735012),
    "c": (5.387230, 0.211024, 4.584560, 1.103677, 5.423513, 3.402101),
}

# a1, a2, b0, b1 of the test PA, and the ORx gain and phase
POLYNOMIAL = (-0.10 + 0.04j, 0.015 - 0.008j, 0.06 - 0.02j, -0.015 + 0.006j)
ORX_GAIN = 0.9
ORX_PHASE_DEG = 30.0
ORX_FULL_SCALE = 8192
LOOP_DELAY = 73


def comb(phases):
    n = np.arange(SAMPLES)
    return sum(amplitude * np.exp(1j * (2 * np.pi * frequency * n + phase))
               for (frequency, amplitude), phase in zip(TONES, phases))


def observation(ref):
    """ORx codes of one repetition of the periodic playback at the OBS index
    of the loop delay, OBS index j holding the response to REF sample j - D."""
    pa = plant.PowerAmplifier()
    pa.polynomial = POLYNOMIAL
    yd = ref / 32768.0
    y = pa.process(np.concatenate([yd, yd]))[SAMPLES:]
    t = ORX_GAIN * np.exp(1j * np.deg2rad(ORX_PHASE_DEG)) * y * ORX_FULL_SCALE
    return np.roll(np.floor(t.real + 0.5) + 1j * np.floor(t.imag + 0.5), LOOP_DELAY)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()
    for name, phases in PHASES.items():
        i, q = waveform.quantize(comb(phases))
        waveform.write_pairs(os.path.join(args.out, f"slip_comb_{name}_{SAMPLES}.hex"), i, q)
        ref = i + 1j * q
        obs = observation(ref)
        powers = lag_powers(obs, ref, LOOP_DELAY)
        ratios = word_rule_ratios(obs, ref, LOOP_DELAY, range(1, 7), 4)
        whole = word_rule_ratios(obs, ref, LOOP_DELAY)
        print(f"slip_comb_{name}_{SAMPLES}: peak {np.abs(ref).max() / 32768:.4f}, lags "
              f"{' : '.join(f'{p / powers[1]:.3f}' for p in powers)}, side/centre over positions 1 to 6 "
              f"{ratios.min():.3f} to {ratios.max():.3f}, above 1 at {np.count_nonzero(ratios > 1)} of "
              f"{ratios.size} start words, {whole.max():.3f} at most with the slip rule")


if __name__ == "__main__":
    main()
