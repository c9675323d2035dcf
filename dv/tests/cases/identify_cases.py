#!/usr/bin/env python3
"""Periodic NR signals and PA gain extremes for the identification tests."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import adapt, plant, waveform  # noqa: E402

SAMPLE_RATE = 614.4e6
OCCUPIED_HZ = 98.28e6
RMS_DBFS = -14.0
CREST_DB = 8.0
AMP_THRESHOLD = 1024 / 32768


def band_limit(x):
    # zero every bin outside the carrier, which also makes the block periodic
    frequency = np.fft.fftfreq(x.size, 1 / SAMPLE_RATE)
    spectrum = np.fft.fft(x)
    spectrum[np.abs(frequency) > OCCUPIED_HZ / 2] = 0
    return np.fft.ifft(spectrum)


def periodic_carrier(samples, seed):
    x = waveform.nr_waveform(2 * samples, ((100, 30, 0.0),), seed)[samples // 2:samples // 2 + samples]
    x = band_limit(x)
    x = waveform.clip_to_crest(x, 1.0, CREST_DB)
    x = band_limit(x)
    return x / np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (RMS_DBFS / 20)


def steady_response(u, memory):
    # two periods through the PA, keep the second so the filters are in steady state
    return plant.amplifier(memory).process(np.concatenate([u, u]))[u.size:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.dirname(os.path.abspath(__file__)))
    args = parser.parse_args()

    lines = []
    for samples, seed in ((1024, 20), (2048, 21), (8192, 22)):
        x = periodic_carrier(samples, seed)
        i, q = waveform.quantize(x)
        name = f"identify_nr_{samples}"
        waveform.write_pairs(os.path.join(args.out, f"{name}.hex"), i, q)
        yd = (i + 1j * q) / 32768.0

        print(f"{name}: {samples} samples, {20 * np.log10(np.sqrt(np.mean(np.abs(yd) ** 2))):.2f} dBFS RMS, "
              f"crest {waveform.crest_factor_db(yd):.2f} dB")

        # iteration 1 plays yd scaled by the inverse small-signal gain
        for memory in (1, 0):
            gain = abs(plant.amplifier(memory).small_signal_gain())
            u = yd / gain
            j_min, j_max = adapt.gain_extremes(u, steady_response(u, memory), yd, AMP_THRESHOLD)
            lines.append(f"{name} {memory} {gain:.9f} {j_min:.9f} {j_max:.9f}")
            print(f"  PA memory {memory}: small-signal gain {gain:.4f}, J from {j_min:.4f} to {j_max:.4f}")

    with open(os.path.join(args.out, "identify_gains.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
