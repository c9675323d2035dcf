#!/usr/bin/env python3
"""Delay and complex gain of the testbench PA, the truth for the alignment tests."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import plant, waveform  # noqa: E402

STEP_ONE = 8192


def cross_spectrum(y, yd):
    return np.fft.fft(y) * np.conj(np.fft.fft(yd))


def correlation_at(cross, tau):
    # band-limited correlation sum y(n + tau) conj(yd(n)), evaluated exactly by DFT
    frequency = np.fft.fftfreq(cross.size)
    return np.sum(cross * np.exp(2j * np.pi * frequency * tau)) / cross.size


def best_delay(cross):
    grid = np.linspace(-2.0, 2.0, 4001)
    power = [abs(correlation_at(cross, tau)) for tau in grid]
    low, high = grid[int(np.argmax(power))] - 0.002, grid[int(np.argmax(power))] + 0.002
    for _ in range(60):
        left = low + (high - low) / 3
        right = high - (high - low) / 3
        if abs(correlation_at(cross, left)) < abs(correlation_at(cross, right)):
            low = left
        else:
            high = right
    return 0.5 * (low + high)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    gains = {}
    for line in open(os.path.join(args.out, "identify_gains.txt")):
        name, memory, small, _, _ = line.split()
        gains[(name, int(memory))] = float(small)

    # u1 = yd * INIT_GAIN as the testbench programs it, through the PA in steady state
    lines = []
    for (name, memory), small in sorted(gains.items()):
        i, q = waveform.read_pairs(os.path.join(args.out, f"{name}.hex"))
        yd = (i + 1j * q) / 32768.0
        init_gain = np.floor(STEP_ONE / small + 0.5) / STEP_ONE
        u = np.round(yd * init_gain * 32768.0) / 32768.0
        y = plant.amplifier(memory).process(np.concatenate([u, u]))[u.size:]
        cross = cross_spectrum(y, yd)
        tau = best_delay(cross)
        gain = correlation_at(cross, tau) / np.sum(np.abs(yd) ** 2)
        lines.append(f"{name} {memory} {tau:.9f} {gain.real:.9f} {gain.imag:.9f}")

    with open(os.path.join(args.out, "align_truth.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
