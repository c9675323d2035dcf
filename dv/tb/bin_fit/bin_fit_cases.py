#!/usr/bin/env python3
"""Stimulus and expected results for the bin fitter unit test."""
import argparse
import os

import numpy as np

from ozk_model.bin_fit import LAST_NODE, cordic_mag, fit, node_sums, track
from ozk_model.constants import LUT_NODES as NODES

WORD_SAMPLES = 8
ERR_PIVOT = 9


def pack(samples, width):
    mask = (1 << width) - 1
    words = []
    for w in range(len(samples) // WORD_SAMPLES):
        word = 0
        for s in range(WORD_SAMPLES):
            i, q = samples[w * WORD_SAMPLES + s]
            word |= (((i & mask) << width) | (q & mask)) << (2 * width * s)
        words.append(word)
    return words


def quantize(z, scale, bits):
    top = 2 ** (bits - 1) - 1
    i = np.clip(np.round(z.real * scale), -top - 1, top).astype(np.int64)
    q = np.clip(np.round(z.imag * scale), -top - 1, top).astype(np.int64)
    return [(int(a), int(b)) for a, b in zip(i, q)]


def gain_true(r):
    gain = 1.05 * (1 + 0.25 * r**2 + 0.3 * r**4) * np.exp(0.2j * r**2)
    # the lowest bins ask for more gain than Q3.13 holds
    return np.where(r < 2.5 / 64, 4.6 * np.exp(0.1j), gain)


def fit_stimulus(rng, n, hole):
    ref = []
    while len(ref) < n:
        r = rng.uniform(0, 1.02)
        phase = rng.uniform(-np.pi, np.pi)
        i = int(np.clip(np.round(r * 32768 * np.cos(phase)), -32768, 32767))
        q = int(np.clip(np.round(r * 32768 * np.sin(phase)), -32768, 32767))
        mag = cordic_mag(i, q)
        if hole[0] < mag < hole[1]:
            continue
        ref.append((i, q))
    yd = np.array([complex(i, q) for i, q in ref]) / 32768
    noise = (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 1e-4
    play = quantize(yd * gain_true(np.abs(yd)) + noise, 65536, 18)
    return ref, play


def track_error(r):
    return 0.03 * r**2 * np.exp(0.5j) - 0.005j


def track_stimulus(rng, n):
    r = rng.uniform(0, 1.0, n)
    phase = rng.uniform(-np.pi, np.pi, n)
    ref = quantize(r * np.exp(1j * phase), 32768, 16)
    x = np.array([complex(i, q) for i, q in ref]) / 32768
    error = x * track_error(np.abs(x))
    error += (rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 1e-4
    return ref, quantize(error, 65536, 18)


def write_words(path, words, width):
    digits = (width + 3) // 4
    with open(path, "w") as f:
        for word in words:
            f.write(f"{word:0{digits}x}\n")


def write_entries(path, lut):
    with open(path, "w") as f:
        for i, q in lut:
            f.write(f"{i & 0xffff:04x}{q & 0xffff:04x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(20261)

    # fit: nodes 39 to 43 get no samples, so 41 is a tie
    fit_n = 8192
    hole = (38 * 512, 44 * 512)
    fit_ref, fit_play = fit_stimulus(rng, fit_n, hole)
    fit_lut, fit_slope, fit_sat, source = fit(node_sums(fit_ref, fit_play))
    filled_nodes = sum(1 for i, s in enumerate(source) if s == i)

    # the fit must land near the gain that made the stimulus
    nodes = np.arange(NODES) / 64
    fitted = np.array([complex(i, q) for i, q in fit_lut]) / 8192
    check = [i for i in range(4, LAST_NODE) if source[i] == i]
    model_error = np.max(np.abs(fitted[check] - gain_true(nodes[check])))
    assert model_error < 0.01, model_error
    assert [source[i] for i in range(39, 44)] == [38, 38, 38, 44, 44], source[36:46]
    assert fit_sat > 0

    # tracking from the fitted set
    track_n = 8192
    threshold = 3277
    mu_bits = 0x3F400000
    mu_fixed = 49152
    track_ref, track_play = track_stimulus(rng, track_n)
    track_sums = node_sums(track_ref, track_play, threshold)
    # two live nodes sit near full scale so that their update saturates
    live = list(fit_lut)
    for node in (50, 51):
        live[node] = (32750, live[node][1])
    track_lut, track_sat = track(track_sums, live, fit_slope, mu_fixed)
    changed = sum(1 for a, b in zip(track_lut, live) if a != b)
    assert track_sat == 2, track_sat

    # the step must follow mu * error ratio * AM/AM slope, with the slope
    # taken in floating point from the fitted set
    gain_mag = np.abs(fitted)
    segment = np.arange(1, NODES) * gain_mag[1:] - np.arange(NODES - 1) * gain_mag[:-1]
    float_slope = 1 / np.clip(np.append(segment, segment[-1]), 0.25, 4.0)
    worst = 0.0
    for node in range(10, 60):
        if node in (50, 51):
            continue
        r = node / 64
        expected = (mu_fixed / 65536) * track_error(r) * float_slope[node]
        got = (complex(*track_lut[node]) - complex(*live[node])) / 8192
        worst = max(worst, abs(got - expected) / abs(expected))
    assert worst < 0.05, worst

    # in compression the slope must shrink the step, as the paper intends
    assert float_slope[60] < 0.5 * float_slope[10], float_slope[[10, 60]]

    write_words(f"{args.out}/fit_ref.hex", pack(fit_ref, 16), 256)
    write_words(f"{args.out}/fit_play.hex", pack(fit_play, 18), 288)
    write_entries(f"{args.out}/fit_lut.hex", fit_lut)
    write_words(f"{args.out}/fit_slope.hex", fit_slope, 16)
    write_words(f"{args.out}/track_ref.hex", pack(track_ref, 16), 256)
    write_words(f"{args.out}/track_play.hex", pack(track_play, 18), 288)
    write_entries(f"{args.out}/track_live.hex", live)
    write_entries(f"{args.out}/track_lut.hex", track_lut)

    with open(f"{args.out}/bin_fit_cases.vh", "w") as f:
        f.write(f"localparam int FIT_LOG2_N = {fit_n.bit_length() - 1};\n")
        f.write(f"localparam int FIT_SAT = {fit_sat};\n")
        f.write(f"localparam int FIT_FILLED = {filled_nodes};\n")
        f.write(f"localparam int TRACK_LOG2_N = {track_n.bit_length() - 1};\n")
        f.write(f"localparam int TRACK_SAT = {track_sat};\n")
        f.write(f"localparam int TRACK_CHANGED = {changed};\n")
        f.write(f"localparam int TRACK_THRESHOLD = {threshold};\n")
        f.write(f"localparam logic [31:0] TRACK_MU = 32'h{mu_bits:08x};\n")
        f.write(f"localparam int ERR_PIVOT_CODE = {ERR_PIVOT};\n")
    print(f"model: fit {filled_nodes} filled nodes, {fit_sat} saturated, "
          f"error to stimulus gain {model_error:.2e}; track {changed} nodes changed, "
          f"{track_sat} saturated, step within {worst:.1%} of mu * ratio * slope")


if __name__ == "__main__":
    main()
