#!/usr/bin/env python3
"""Writes Farrow filter cases with the taps of the documented Horner rule."""
import argparse
import os
import re
import sys

import numpy as np

PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                       "ozk_farrow_pkg.sv")
TAPS = 6
ORDER = 3
IN_W = 17
OUT_W = 18
MU_SHIFT = 13
PRODUCT_SHIFT = 6
OUT_SHIFT = 9
IMPULSE_I = 32768
IMPULSE_Q = -65536
RANDOM_WINDOWS = 2
NO_POSITION = 15

WORKED_FRACTION = 19661
WORKED_COARSE = [118, -847, 6626, 2845, -652, 102]
WORKED_FINE = [473, -3386, 26504, 11380, -2606, 407]
EXTREMES = [0, 1, 7, 8, 32767, 32768, 65528, 65535]


def fail(message):
    print(f"FAIL farrow_unit: {message}")
    sys.exit(1)


def read_table(path):
    text = open(path).read()
    constants = dict((name, int(value)) for name, value in
                     re.findall(r"localparam int (\w+) = (-?\d+);", text))
    if constants.get("FARROW_TAPS") != TAPS or constants.get("FARROW_ORDER") != ORDER \
            or constants.get("FARROW_FIRST_OFFSET") != -2 or constants.get("FARROW_COEFF_FRAC") != 16:
        fail(f"{path}: unexpected constants {constants}")
    body = text[text.index("FARROW_COEFF["):]
    rows = re.findall(r"'\{([^{}]*)\}", body)
    table = [[int(value.strip().replace("18'sd", "")) for value in row.split(",")] for row in rows]
    if len(table) != TAPS or any(len(row) != ORDER + 1 for row in table):
        fail(f"{path}: coefficient table is not {TAPS} x {ORDER + 1}")
    return table


# Horner steps, with three guard bits for the fine taps
def horner(row, mu, guard):
    value = row[ORDER] << guard
    for power in range(ORDER - 1, -1, -1):
        value = ((value * mu) >> MU_SHIFT) + (row[power] << guard)
    return value


def coarse_taps(table, fraction):
    mu = fraction >> 3
    return [(horner(row, mu, 0) + 4) >> 3 for row in table]


def fine_taps(table, fraction):
    mu = fraction >> 3
    remainder = 8
    taps = []
    for row in table:
        value = horner(row, mu, 3) + remainder
        taps.append(value >> 4)
        remainder = value % 16
    return taps


# A Q2.13 weight is held as a Q1.15 tap with its two lowest bits clear, so
# each product is shifted by 4 + 2 bits.
def filter_pair(taps, window):
    pair = []
    for lane in range(2):
        for part in range(2):
            total = sum((tap * window[lane + k][part]) >> PRODUCT_SHIFT for k, tap in enumerate(taps))
            value = (total + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT
            pair.append(min(max(value, -(1 << (OUT_W - 1))), (1 << (OUT_W - 1)) - 1))
    return pair


def record(position, window, pair):
    word = 0
    for j in range(TAPS + 1):
        for part in range(2):
            word |= (window[j][part] & ((1 << IN_W) - 1)) << (72 + IN_W * (2 * j + part))
    for index, value in enumerate(pair):
        word |= (value & ((1 << OUT_W) - 1)) << (OUT_W * index)
    word |= position << (72 + 2 * IN_W * (TAPS + 1))
    return f"{word:080x}"


def check_model(table):
    if coarse_taps(table, WORKED_FRACTION) != WORKED_COARSE:
        fail(f"coarse taps of f = {WORKED_FRACTION} are {coarse_taps(table, WORKED_FRACTION)}, "
             f"the specification gives {WORKED_COARSE}")
    if sum(WORKED_COARSE) != 8192:
        fail("the worked coarse weights do not sum to 1.0")
    if fine_taps(table, WORKED_FRACTION) != WORKED_FINE:
        fail(f"fine taps of f = {WORKED_FRACTION} are {fine_taps(table, WORKED_FRACTION)}, "
             f"the specification gives {WORKED_FINE}")
    worst_sum = 0.0
    for mu in range(1 << MU_SHIFT):
        fraction = mu << 3
        exact = sum(horner(row, mu, 3) for row in table) / 16.0
        worst_sum = max(worst_sum, abs(sum(fine_taps(table, fraction)) - exact))
        for tap in fine_taps(table, fraction) + [4 * w for w in coarse_taps(table, fraction)]:
            if not -(1 << 15) <= tap < (1 << 15):
                fail(f"tap {tap} of f = {fraction} does not fit 16 bits")
    if worst_sum > 0.5:
        fail(f"fine taps sum up to {worst_sum} LSB from the polynomial")
    return worst_sum


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=17)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    table = read_table(PACKAGE)
    worst_sum = check_model(table)

    # every 13-bit fraction once per mode, with random bits below it
    loads = [(1, fine, WORKED_FRACTION) for fine in (1, 0)]
    others = [(0, fine, fraction) for fine in (1, 0) for fraction in EXTREMES]
    others += [(0, fine, (mu << 3) | int(rng.integers(0, 8)))
               for fine in (1, 0) for mu in range(1 << MU_SHIFT)]
    loads += [others[index] for index in rng.permutation(len(others))]

    load_lines = []
    window_lines = []
    for worked, fine, fraction in loads:
        if worked:
            taps = WORKED_FINE if fine else [4 * w for w in WORKED_COARSE]
        else:
            taps = fine_taps(table, fraction) if fine else [4 * w for w in coarse_taps(table, fraction)]
        load_lines.append(f"{(worked << 17) | (fine << 16) | fraction:06x}")

        # one tap position at a time, then random full-scale windows
        for position in range(TAPS + 1):
            window = [[0, 0] for _ in range(TAPS + 1)]
            window[position] = [IMPULSE_I, IMPULSE_Q]
            pair = filter_pair(taps, window)
            shown = [taps[position - lane] if 0 <= position - lane < TAPS else 0 for lane in range(2)]
            if pair != [shown[0], -2 * shown[0], shown[1], -2 * shown[1]]:
                fail(f"impulse at {position} gives {pair}, which does not show taps {shown}")
            window_lines.append(record(position, window, pair))
        for _ in range(RANDOM_WINDOWS):
            window = [[int(v) for v in rng.integers(-(1 << (IN_W - 1)), 1 << (IN_W - 1), 2)]
                      for _ in range(TAPS + 1)]
            window_lines.append(record(NO_POSITION, window, filter_pair(taps, window)))

    with open(os.path.join(args.out, "farrow_loads.hex"), "w") as handle:
        handle.write("\n".join(load_lines + ["f" * 6]) + "\n")
    with open(os.path.join(args.out, "farrow_windows.hex"), "w") as handle:
        handle.write("\n".join(window_lines + ["f" * 80]) + "\n")
    with open(os.path.join(args.out, "farrow_cases.vh"), "w") as handle:
        handle.write(f"`define FARROW_LOADS {len(loads)}\n"
                     f"`define FARROW_WINDOWS {TAPS + 1 + RANDOM_WINDOWS}\n")
    print(f"farrow cases: {len(loads)} loads, {len(window_lines)} windows, worked example matches, "
          f"fine taps sum within {worst_sum:.4f} LSB of the polynomial")


if __name__ == "__main__":
    main()
