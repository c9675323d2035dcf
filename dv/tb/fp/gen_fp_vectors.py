#!/usr/bin/env python3
"""Writes the FP32 library test vectors with NumPy expected values."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ozk_model import fp32 as fp  # noqa: E402

F32 = np.float32
COUNT = 4000


def random_float(rng, low_exp=-40, high_exp=40):
    mantissa = rng.uniform(1.0, 2.0)
    sign = -1.0 if rng.random() < 0.5 else 1.0
    return F32(sign * mantissa * 2.0 ** int(rng.integers(low_exp, high_exp)))


def operand_pairs(rng):
    pairs = []
    for _ in range(COUNT):
        kind = rng.integers(0, 8)
        a = random_float(rng)
        if kind == 0:
            b = random_float(rng)
        elif kind == 1:
            b = F32(-a)
        elif kind == 2:
            b = F32(a * F32(rng.uniform(-1.001, -0.999)))
        elif kind == 3:
            b = F32(a * F32(2.0 ** int(rng.integers(-30, 30))) * F32(rng.uniform(-1, 1)))
        elif kind == 4:
            b = F32(0.0) if rng.random() < 0.5 else F32(-0.0)
        elif kind == 5:
            a = random_float(rng, 120, 127)
            b = random_float(rng, 120, 127)
        elif kind == 6:
            b = fp.from_bits(fp.bits(a) ^ int(rng.integers(1, 16)))
        else:
            b = F32(a * F32(2.0 ** int(rng.integers(-26, 26))))
        pairs.append((a, b))
    pairs += [(F32(0.0), F32(-0.0)), (F32(-0.0), F32(-0.0)), (F32(1.0), F32(-1.0)),
              (F32(1.5), F32(2.0 ** -24)), (F32(1.0), F32(2.0 ** -24)),
              (F32(1.0 + 2.0 ** -23), F32(2.0 ** -24))]
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    def write(name, lines):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return len(lines)

    pairs = operand_pairs(rng)
    counts = {}
    counts["add"] = write("add.hex", [
        f"{fp.bits(a):08x}{fp.bits(b):08x}{fp.bits(fp.add(a, b)):08x}" for a, b in pairs])
    mul_pairs = [(a, F32(b if abs(b) > 0 else b)) for a, b in pairs]
    mul_pairs += [(random_float(rng, -70, 70), random_float(rng, -70, 70)) for _ in range(COUNT)]
    counts["mul"] = write("mul.hex", [
        f"{fp.bits(a):08x}{fp.bits(b):08x}{fp.bits(fp.mul(a, b)):08x}" for a, b in mul_pairs])

    cmp_lines = []
    for a, b in pairs:
        fa, fb = fp.flush(a), fp.flush(b)
        code = 4 if fa < fb else (2 if fa == fb else 1)
        cmp_lines.append(f"{fp.bits(a):08x}{fp.bits(b):08x}{code:08x}")
    counts["cmp"] = write("cmp.hex", cmp_lines)

    # signed 48-bit to FP32 with an exponent adjust
    from_lines = []
    for index in range(COUNT):
        width = int(rng.integers(1, 48))
        value = int(rng.integers(-(2 ** (width - 1)), 2 ** (width - 1) + 1))
        value = max(min(value, 2 ** 47 - 1), -(2 ** 47))
        if index < 4:
            value = [0, -(2 ** 47), 2 ** 47 - 1, -1][index]
        scale = int(rng.integers(-40, 40))
        expected = fp.from_fixed(value, 0, scale)
        from_lines.append(f"{value & (2 ** 64 - 1):016x}{scale & 0xFF:08x}{fp.bits(expected):08x}")
    counts["from"] = write("from_fixed.hex", from_lines)

    # FP32 to Q3.13 with saturation
    to_lines = []
    for index in range(COUNT):
        kind = index % 4
        if kind == 0:
            x = F32(rng.uniform(-4.5, 4.5))
        elif kind == 1:
            x = F32((int(rng.integers(-40000, 40000)) + 0.5) / 8192.0)
        elif kind == 2:
            x = random_float(rng, -20, 8)
        else:
            x = F32(int(rng.integers(-32770, 32770)) / 8192.0)
        value, saturated = fp.to_fixed(x, 16, 13)
        to_lines.append(f"{fp.bits(x):08x}{value & 0xFFFFFFFF:08x}{int(saturated):08x}")
    counts["to"] = write("to_fixed.hex", to_lines)

    # reciprocal square root
    rsqrt_lines = []
    worst = 0.0
    for index in range(COUNT // 4):
        x = F32(abs(random_float(rng, -100, 100)))
        if index < 3:
            x = [F32(1.0), F32(4.0), F32(2.0)][index]
        y = fp.rsqrt(x)
        worst = max(worst, abs(float(y) * np.sqrt(float(x)) - 1.0))
        rsqrt_lines.append(f"{fp.bits(x):08x}{fp.bits(y):08x}")
    counts["rsqrt"] = write("rsqrt.hex", rsqrt_lines)

    # complex multiply-accumulate, chains interleaved over 8 accumulators
    chains = 8
    term_lines = []
    result_lines = []
    accumulators = [None] * chains
    remaining = [0] * chains
    for _ in range(COUNT // 8):
        for chain in range(chains):
            first = remaining[chain] == 0
            if first:
                remaining[chain] = int(rng.integers(1, 6))
            remaining[chain] -= 1
            last = remaining[chain] == 0
            a = fp.complex_f32(random_float(rng, -8, 8), random_float(rng, -8, 8))
            b = fp.complex_f32(random_float(rng, -8, 8), random_float(rng, -8, 8))
            c = fp.complex_f32(random_float(rng, -4, 12), random_float(rng, -4, 12))
            conj_a, conj_b, negate = (bool(rng.integers(0, 2)) for _ in range(3))
            base = c if first else accumulators[chain]
            accumulators[chain] = fp.cmac(a, b, base, conj_a, conj_b, negate)
            control = (int(first) << 7) | (int(last) << 6) | (chain << 3) | \
                (int(conj_a) << 2) | (int(conj_b) << 1) | int(negate)
            term_lines.append(f"{control:08x}{fp.cbits(a):016x}{fp.cbits(b):016x}{fp.cbits(c):016x}")
            if last:
                result_lines.append(f"{chain:08x}{fp.cbits(accumulators[chain]):016x}")
    counts["cmac"] = write("cmac_terms.hex", term_lines)
    counts["cmac_results"] = write("cmac_results.hex", result_lines)

    # sequential divider, 32-bit dividend, 16-bit divisor
    div_lines = []
    for index in range(200):
        dividend = int(rng.integers(0, 2 ** 32))
        divisor = int(rng.integers(1, 2 ** 16)) if index % 5 else int(rng.integers(1, 64))
        div_lines.append(f"{dividend:08x}{divisor:08x}{dividend // divisor:08x}{dividend % divisor:08x}")
    div_lines.append(f"{1234:08x}{0:08x}{0xFFFFFFFF:08x}{0:08x}")
    counts["div"] = write("div.hex", div_lines)

    with open(os.path.join(args.out, "counts.vh"), "w") as handle:
        for name, value in counts.items():
            handle.write(f"`define COUNT_{name.upper()} {value}\n")
    print(f"fp vectors: {sum(counts.values())} lines, rsqrt model worst relative error {worst:.2e}")


if __name__ == "__main__":
    main()
