#!/usr/bin/env python3
"""Stimulus and expected results for the bin fitter unit test."""
import argparse
import os

import numpy as np

NODES = 64
LAST_NODE = NODES - 1
FRAC_W = 9
WORD_SAMPLES = 8
FILL_MIN = 1 << 27
NUM_W = 42
DEN_W = 24
FIT_SHIFT = 13
TRACK_SHIFT = 17
FIT_LIMIT = 2**15 - 1
TRACK_LIMIT = 2**17 - 1
INV_SLOPE_MIN = 2**11
INV_SLOPE_MAX = 2**15 - 1
ERR_PIVOT = 9


def cordic_mag(i, q):
    x = abs(int(i)) << 3
    y = abs(int(q)) << 3
    for k in range(13):
        if y >= 0:
            x, y = x + (y >> k), y - (x >> k)
        else:
            x, y = x - (y >> k), y + (x >> k)
    return min(65535, (x * 39797) >> 19)


def node_sums(ref, play, threshold=None):
    """Weighted sums per node, as the actuator weights its two nodes."""
    sums = [[0, 0, 0] for _ in range(NODES)]
    for (yi, yq), (ui, uq) in zip(ref, play):
        mag = cordic_mag(yi, yq)
        if threshold is not None and mag < threshold:
            continue
        node = mag >> FRAC_W
        frac = mag & ((1 << FRAC_W) - 1)
        if node >= LAST_NODE:
            node, frac = LAST_NODE, 0
        terms = (ui * yi + uq * yq, uq * yi - ui * yq, yi * yi + yq * yq)
        for t, term in enumerate(terms):
            upper = frac * term
            sums[node][t] += (term << FRAC_W) - upper
            if node < LAST_NODE:
                sums[node + 1][t] += upper
    return sums


def ratio(value, power, shift, limit):
    """Quotient of the node solver: rounded, saturated, sign of value."""
    length = power.bit_length()
    sh = max(0, length - DEN_W)
    den = power >> sh
    num = min((abs(value) << shift) >> sh, 2**NUM_W - 1)
    rounded = (num // den + 1) >> 1
    saturated = rounded > limit
    rounded = min(rounded, limit)
    return (-rounded if value < 0 else rounded), saturated


def clamp(value, low, high):
    return max(low, min(high, value))


def fit(sums):
    values = [None] * NODES
    filled = [False] * NODES
    sat_count = 0
    for node, (re, im, power) in enumerate(sums):
        if power < FILL_MIN:
            continue
        filled[node] = True
        gi, si = ratio(re, power, FIT_SHIFT, FIT_LIMIT)
        gq, sq = ratio(im, power, FIT_SHIFT, FIT_LIMIT)
        values[node] = (gi, gq)
        sat_count += int(si or sq)
    if not any(filled):
        return None
    lut = []
    source = []
    for node in range(NODES):
        if filled[node]:
            src = node
        else:
            below = [j for j in range(node) if filled[j]]
            above = [j for j in range(node + 1, NODES) if filled[j]]
            if below and (not above or node - below[-1] <= above[0] - node):
                src = below[-1]
            else:
                src = above[0]
        source.append(src)
        lut.append(values[src])
    products = [i * cordic_mag(*lut[i]) for i in range(NODES)]
    slope = [clamp(products[i + 1] - products[i], INV_SLOPE_MIN, INV_SLOPE_MAX)
             for i in range(LAST_NODE)]
    slope.append(slope[-1])
    return lut, slope, sat_count, source


def track(sums, live, slope, mu):
    lut = []
    sat_count = 0
    updated = 0
    for node, (re, im, power) in enumerate(sums):
        if power < FILL_MIN:
            lut.append(live[node])
            continue
        updated += 1
        entry = []
        saturated = False
        for value, old in ((re, live[node][0]), (im, live[node][1])):
            r, _ = ratio(value, power, TRACK_SHIFT, TRACK_LIMIT)
            step = clamp((r * slope[node] + (1 << 12)) >> 13, -(2**17), 2**17 - 1)
            change = (step * mu + (1 << 19)) >> 20
            new = old + change
            saturated |= not -(2**15) <= new <= 2**15 - 1
            entry.append(clamp(new, -(2**15), 2**15 - 1))
        sat_count += int(saturated)
        lut.append(tuple(entry))
    return (lut, sat_count) if updated else None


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
        live[node] = (32700, live[node][1])
    track_lut, track_sat = track(track_sums, live, fit_slope, mu_fixed)
    changed = sum(1 for a, b in zip(track_lut, live) if a != b)
    assert track_sat == 2, track_sat

    # the step must follow mu * error ratio * inverse slope in floating point
    worst = 0.0
    for node in range(10, 60):
        if node in (50, 51):
            continue
        r = node / 64
        expected = (mu_fixed / 65536) * track_error(r) * fit_slope[node] / 8192
        got = (complex(*track_lut[node]) - complex(*live[node])) / 8192
        worst = max(worst, abs(got - expected) / abs(expected))
    assert worst < 0.05, worst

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
          f"{track_sat} saturated, step within {worst:.1%} of mu * ratio * inverse slope")


if __name__ == "__main__":
    main()
