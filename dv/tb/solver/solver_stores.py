#!/usr/bin/env python3
"""Condition estimate and coefficient norms of the solves recorded in top-level test runs."""
import argparse
import glob
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "scripts"))
from ozk_model import fp32 as fp  # noqa: E402
from ozk_model import solver as ref  # noqa: E402
import regmap  # noqa: E402

F32 = np.float32
OPEN_LIMIT = F32(3.0e38)


def reset_value(name):
    for _, register, _, fields in regmap.G:
        if register == name:
            return fp.from_bits(int(fields[0][4], 16))
    raise KeyError(name)


def complex_word(word):
    return fp.complex_f32(fp.from_bits(word >> 32), fp.from_bits(word & 0xFFFFFFFF))


def read_solve(path):
    solve = dict(shifts=[0] * ref.N, store=[None] * (ref.TRIANGLE + ref.N), live=[], end=None)
    for line in open(path):
        fields = line.split()
        if fields[0] == "mode":
            solve["mode"] = int(fields[1])
        elif fields[0] == "cfg":
            word = int(fields[1], 16)
            solve["cfg"] = tuple(fp.from_bits((word >> (96 - 32 * k)) & 0xFFFFFFFF) for k in range(4))
        elif fields[0] == "shift":
            shift = int(fields[2])
            if not -128 <= shift <= 127:
                raise ValueError(f"{path}: exponent {shift} of coefficient {fields[1]} is not an 8-bit value")
            solve["shifts"][int(fields[1])] = shift
        elif fields[0] == "store":
            solve["store"][int(fields[1])] = complex_word(int(fields[2], 16))
        elif fields[0] == "live":
            solve["live"].append(complex_word(int(fields[1], 16)))
        elif fields[0] == "end":
            solve["end"] = (int(fields[2]), fp.from_bits(int(fields[3], 16)), fp.from_bits(int(fields[4], 16)))
    if solve["end"] is None or any(word is None for word in solve["store"]):
        raise ValueError(f"{path} is incomplete")
    return solve


def figures(solve, loading):
    """Model solve with open limits: estimate, norm in actuator units and in the balanced basis."""
    cfg = (F32(loading), OPEN_LIMIT, OPEN_LIMIT, solve["cfg"][3])
    live = solve["live"] if solve["mode"] == 1 else None
    err, cond, norm, theta = ref.solve(solve["store"], cfg, solve["shifts"], solve["mode"], live)
    if theta is None:
        return err, float(cond), float("nan"), float("nan")
    values = np.array([complex(v) for v in theta])
    return err, float(cond), float(np.sum(np.abs(values) ** 2)), float(norm)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()
    reset_loading = reset_value("SOLVER_LOADING")
    reset_cond = float(reset_value("SOLVER_COND_LIMIT"))
    reset_norm = float(reset_value("SOLVER_NORM_LIMIT"))
    problems = 0
    print(f"{'run':28s} {'mode':>4s} {'s_j':>7s} {'loading':>8s} {'code':>4s} {'estimate':>9s} "
          f"{'||theta||^2':>11s} {'||w||^2':>9s} {'est. at reset loading':>21s}")
    for folder in args.folders:
        paths = sorted(glob.glob(os.path.join(folder, "solver_store_*.txt")),
                       key=lambda path: int(re.findall(r"(\d+)\.txt$", path)[0]))
        if not paths:
            print(f"{folder}: no recorded solve")
            problems += 1
        for path in paths:
            solve = read_solve(path)
            code, cond, norm = ref.solve(solve["store"], solve["cfg"], solve["shifts"], solve["mode"],
                                         solve["live"] if solve["mode"] == 1 else None)[:3]
            if (code, cond, norm) != solve["end"]:
                print(f"{path}: recorded outcome {solve['end']} differs from the model's {(code, cond, norm)}")
                problems += 1
            _, estimate, actuator, balanced = figures(solve, solve["cfg"][0])
            _, at_reset, _, _ = figures(solve, reset_loading)
            name = f"{os.path.basename(os.path.normpath(folder))} {os.path.basename(path)[13:-4]}"
            shifts = f"{min(solve['shifts'])}..{max(solve['shifts'])}"
            print(f"{name:28s} {solve['mode']:4d} {shifts:>7s} {float(solve['cfg'][0]):8.0e} {code:4d} "
                  f"{estimate:9.3e} {actuator:11.4g} {balanced:9.4g} {at_reset:21.3e}")
    print(f"reset values: loading {float(reset_loading):g}, condition limit {reset_cond:g}, "
          f"norm limit {reset_norm:g}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
