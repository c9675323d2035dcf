#!/usr/bin/env python3
"""Divergence detections of the linear law near 2/Jmax, from the model's ILC on the memoryless PA."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import adapt, plant, waveform  # noqa: E402

PA_GAIN = 1.6
ITERATIONS = 5
FACTORS = (1.9, 2.5)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    i, q = waveform.read_pairs(os.path.join(args.out, "identify_nr_2048.hex"))
    yd = (i + 1j * q) / 32768.0
    j_max = None
    for line in open(os.path.join(args.out, "identify_gains.txt")):
        name, memory, _, _, high = line.split()
        if name == "identify_nr_2048" and memory == "0":
            j_max = float(high) * PA_GAIN
    pa = plant.PowerAmplifier()
    pa.in_taps = np.array([1, 0, 0, 0], complex)
    pa.out_taps = np.array([1, 0, 0, 0], complex)
    pa.gain = PA_GAIN

    # c is programmed from the ORx alone, so the normalized output is the PA output
    def measure(u):
        return pa.process(np.concatenate([u, u]))[u.size:]

    lines = []
    for factor in FACTORS:
        config = adapt.IlcConfig(iterations=ITERATIONS, gamma=factor / j_max, rho=1.0, gavg=PA_GAIN)
        result = adapt.run_ilc(measure, yd, config)
        norms = result.error_norms
        first = next((k for k in range(2, len(norms) + 1) if norms[k - 1] > norms[k - 2]), 0)
        lines.append(f"{factor} {result.detections} {first} {int(result.aborted)}")

    with open(os.path.join(args.out, "step_bound.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
