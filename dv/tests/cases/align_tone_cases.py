#!/usr/bin/env python3
"""Flat tone carriers of the fractional delay sweep, with their RMS."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import waveform  # noqa: E402

SAMPLES = 2048
TONES = 48
TONE_AMPLITUDE = 0.035

# name, lowest and highest tone in MHz, phase seed
CARRIERS = (
    ("align_tones_100", -50.0, 50.0, 31),
    ("align_tones_40", -20.5, 20.5, 32),
)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    lines = []
    for name, low, high, seed in CARRIERS:
        x = waveform.tone_comb(SAMPLES, TONES, TONE_AMPLITUDE, low, high, seed)
        i, q = waveform.quantize(x)
        waveform.write_pairs(os.path.join(args.out, f"{name}.hex"), i, q)
        codes = (i + 1j * q) / waveform.FULL_SCALE
        spectrum = np.abs(np.fft.fft(codes)) ** 2
        frequency = np.fft.fftfreq(SAMPLES)
        spread = np.sqrt(np.sum(spectrum * frequency ** 2) / np.sum(spectrum))
        rms = np.sqrt(np.mean(np.abs(codes) ** 2))
        lines.append(f"{name} {rms:.9f} {spread:.6f}")
        print(f"{name}: {rms:.4f} RMS, peak {np.abs(codes).max():.3f}, "
              f"spread {spread:.4f} of the sample rate RMS")

    with open(os.path.join(args.out, "align_tones.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
