#!/usr/bin/env python3
"""Writes LUT generator cases with NumPy FP32 Horner expected values."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ozk_model import fp32 as fp  # noqa: E402

F32 = np.float32
COEFFS = 32
NODES = 64
POWERS = 8


def horner(theta, coeff_map, branch, node):
    """Documented evaluation order: highest power present down to 0."""
    square = F32(node * node / 4096.0)
    entries = [(j, m) for j, m in enumerate(coeff_map) if m[0] and m[1] == branch]
    top = max((m[2] for _, m in entries), default=None)
    acc = fp.complex_f32(F32(0.0), F32(0.0))
    if top is None:
        return acc
    for power in range(top, -1, -1):
        at_power = [j for j, m in entries if m[2] == power]
        steps = [(j, square if n == 0 else F32(1.0)) for n, j in enumerate(at_power)] or \
            [(None, square)]
        for j, multiplier in steps:
            c = theta[j] if j is not None else fp.complex_f32(F32(0.0), F32(0.0))
            acc = fp.complex_f32(fp.add(fp.mul(F32(acc.real), multiplier), F32(c.real)),
                                 fp.add(fp.mul(F32(acc.imag), multiplier), F32(c.imag)))
    return acc


def exact(theta, coeff_map, branch, node):
    r = node / 64.0
    return sum(complex(theta[j]) * r ** (2 * m[2]) for j, m in enumerate(coeff_map)
               if m[0] and m[1] == branch)


def maps(rng):
    default = []
    for j in range(COEFFS):
        if j < 5:
            default.append((1, 0, j))
        elif j < 27:
            default.append((1, 1 + (j - 5) // 2, (j - 5) % 2))
        else:
            default.append((1, j - 26, 2))
    mixed = [(int(rng.integers(0, 8) != 0), int(rng.integers(0, 16)), int(rng.integers(0, 8)))
             for _ in range(COEFFS)]
    mixed[0:4] = [(1, 0, 0), (1, 0, 0), (1, 0, 3), (1, 0, 7)]
    disabled = [(0, j % 12, j % 8) for j in range(COEFFS)]
    return [("default", default, 0.6), ("mixed", mixed, 3.0), ("disabled", disabled, 0.5)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--branches", type=int, required=True)
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + args.branches)
    os.makedirs(args.out, exist_ok=True)
    cases = maps(rng)
    for number, (name, coeff_map, scale) in enumerate(cases):
        theta = [fp.complex_f32(F32(rng.normal(0, scale)), F32(rng.normal(0, scale)))
                 for _ in range(COEFFS)]
        words = [(m[0] << 7) | (m[2] << 4) | m[1] for m in coeff_map]
        words += [fp.cbits(t) for t in theta]
        saturated = 0
        worst = 0.0
        for branch in range(args.branches):
            for node in range(NODES):
                value = horner(theta, coeff_map, branch, node)
                i, sat_i = fp.to_fixed(F32(value.real), 16, 13)
                q, sat_q = fp.to_fixed(F32(value.imag), 16, 13)
                saturated += int(sat_i or sat_q)
                words.append((branch << 40) | (node << 32) | ((i & 0xFFFF) << 16) | (q & 0xFFFF))
                if not (sat_i or sat_q):
                    ideal = exact(theta, coeff_map, branch, node) * 8192.0
                    worst = max(worst, abs(i - ideal.real), abs(q - ideal.imag))
        words.append(saturated)
        with open(os.path.join(args.out, f"lut_case_{number}.hex"), "w") as handle:
            handle.write("\n".join(f"{word:016x}" for word in words) + "\n")
        print(f"lut case {number} {name:9s}: {saturated} saturated entries, "
              f"worst error against float64 {worst:.2f} LSB")
        with open(os.path.join(args.out, f"lut_case_{number}.txt"), "w") as handle:
            handle.write(f"{name} {saturated} {worst:.3f}\n")
    with open(os.path.join(args.out, "lut_cases.vh"), "w") as handle:
        handle.write(f"`define LUT_CASES {len(cases)}\n`define TB_BRANCHES {args.branches}\n")


if __name__ == "__main__":
    main()
