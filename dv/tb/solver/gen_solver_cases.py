#!/usr/bin/env python3
"""Writes the solver test cases: Gram store, settings and NumPy expected results."""
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ozk_model import fp32 as fp  # noqa: E402
from ozk_model import solver as ref  # noqa: E402

F32 = np.float32
DEFAULT = (F32(1.0e-6), F32(2.25e6), F32(64.0), F32(0.5))


def hermitian_indefinite(rng):
    m = rng.standard_normal((ref.N, ref.N)) + 1j * rng.standard_normal((ref.N, ref.N))
    a = m.conj().T @ m / ref.N
    a[3, 3] = -0.5
    b = rng.standard_normal(ref.N) + 1j * rng.standard_normal(ref.N)
    return a, b


def build_cases(rng):
    cases = []

    def add(name, a, b, shifts, cfg=DEFAULT, mode=0, kind="check", h=None, target=None, expect=None):
        cases.append(dict(name=name, store=ref.pack(a, b), shifts=[int(s) for s in shifts],
                          cfg=cfg, mode=mode, kind=kind, h=h, target=target, expect=expect))

    a, b, shifts, h, target = ref.gram(rng)
    add("random", a, b, shifts, h=h, target=target)
    add("random_track", a, b, shifts, mode=1, h=h, target=target)
    a, b, shifts, h, target = ref.gram(rng, peak_db=0.0)
    add("random_full", a, b, shifts, cfg=(F32(1.0e-3), DEFAULT[1], DEFAULT[2], DEFAULT[3]),
        h=h, target=target)
    a, b, shifts, h, target = ref.gram(rng, narrowband=True)
    add("narrowband", a, b, shifts, cfg=(DEFAULT[0], F32(1.0e12), DEFAULT[2], DEFAULT[3]),
        kind="report", h=h, target=target)
    add("narrowband_limit", a, b, shifts, cfg=(DEFAULT[0], F32(1.0e5), DEFAULT[2], DEFAULT[3]),
        kind="report", h=h, target=target, expect=ref.ERR_CONDITION)
    a, b, shifts, h, target = ref.gram(rng, rms=0.03)
    add("low_drive", a, b, shifts, h=h, target=target, expect=ref.ERR_NONE)
    a, b, shifts, h, target = ref.gram(rng)
    add("norm_limit", a, b, shifts, cfg=(DEFAULT[0], DEFAULT[1], F32(1.0e-3), DEFAULT[3]),
        expect=ref.ERR_NORM)
    a, b = hermitian_indefinite(rng)
    add("indefinite", a, b, [0] * ref.N, cfg=(F32(0.0), DEFAULT[1], DEFAULT[2], DEFAULT[3]))
    a, b, shifts, h, target = ref.gram(rng)
    a[:, 7] = 0
    a[7, :] = 0
    add("zero_column", a, b, shifts, cfg=(F32(0.0), DEFAULT[1], DEFAULT[2], DEFAULT[3]))
    a, b, shifts, h, target = ref.gram(rng)
    a[:, 9] = a[:, 8]
    a[9, :] = a[8, :]
    b[9] = b[8]
    add("duplicate_loaded", a, b, shifts, cfg=(F32(1.0e-4), F32(1.0e9), DEFAULT[2], DEFAULT[3]),
        kind="loaded")
    # exponents up to 44 at 30 dB below full scale
    a, b, shifts, h, target = ref.gram(rng, peak_db=-1.0)
    add("peak_rule", a, b, shifts, h=h, target=target)
    a, b, shifts, h, target = ref.gram(rng, peak_db=-30.0, noise=1e-6, balanced=True)
    add("peak_rule_balanced", a, b, shifts, h=h, target=target, expect=ref.ERR_NONE)
    a, b, shifts, h, target = ref.gram(rng, peak_db=-30.0, noise=3e-6)
    add("peak_rule_30db", a, b, shifts, kind="report", h=h, target=target, expect=ref.ERR_NONE)
    a, b, shifts, h, target = ref.gram(rng, peak_db=-20.0, noise=1e-5)
    add("peak_rule_20db", a, b, shifts, h=h, target=target, expect=ref.ERR_NONE)
    a, b, shifts, h, target = ref.gram(rng, tone=True, peak_db=-1.0)
    add("tone", a, b, shifts, kind="report", h=h, target=target)
    # noise fitted along the weak directions of a narrowband basis, at full drive and backed off
    for peak_db in (-1.0, -20.0):
        a, b, shifts, h, target = ref.gram(rng, narrowband=True, peak_db=peak_db, noise=0.1)
        add(f"blown_up_{-peak_db:.0f}db", a, b, shifts, cfg=(DEFAULT[0], F32(1.0e12), DEFAULT[2], DEFAULT[3]),
            kind="report", h=h, target=target, expect=ref.ERR_NORM)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    cases = build_cases(rng)
    summary = []
    for number, case in enumerate(cases):
        theta_live = [fp.complex_f32(F32(rng.normal(0, 0.3)), F32(rng.normal(0, 0.3)))
                      for _ in range(ref.N)]
        err, cond, norm, theta = ref.solve(case["store"], case["cfg"], case["shifts"],
                                           case["mode"], theta_live)
        if case["expect"] is not None and err != case["expect"]:
            sys.exit(f"case {case['name']}: the model gives code {err}, the case needs {case['expect']}")
        loading, cond_limit, norm_limit, mu = case["cfg"]
        words = [(case["mode"] << 32) | err,
                 (fp.bits(loading) << 32) | fp.bits(cond_limit),
                 (fp.bits(norm_limit) << 32) | fp.bits(mu),
                 (fp.bits(cond) << 32) | fp.bits(norm)]
        words += [shift & (2 ** 64 - 1) for shift in case["shifts"]]
        words += [fp.cbits(value) for value in case["store"]]
        words += [fp.cbits(value) for value in theta_live]
        words += [fp.cbits(value) for value in (theta if theta is not None else [ref.ZERO] * ref.N)]
        with open(os.path.join(args.out, f"case_{number:02d}.hex"), "w") as handle:
            handle.write("\n".join(f"{word:016x}" for word in words) + "\n")
        entry = dict(name=case["name"], kind=case["kind"], err=err, mode=case["mode"],
                     cond=float(cond), norm=float(norm))
        try:
            x64, true_cond = ref.reference(case["store"], loading, case["shifts"])
        except np.linalg.LinAlgError:
            x64, true_cond = None, float("inf")
        entry["true_cond"] = float(true_cond)
        if err == ref.ERR_NONE:
            if case["mode"] == 1:
                x64 = np.array([complex(v) for v in theta_live]) + float(mu) * x64
            entry["reference"] = [[float(v.real), float(v.imag)] for v in x64]
            if case["h"] is not None and case["mode"] == 0:
                # on the scaled basis, so that the SVD cut-off keeps the weak columns
                weights = 2.0 ** np.asarray(case["shifts"], np.float64)
                lstsq = np.linalg.lstsq(case["h"] * weights, case["target"], rcond=None)[0] * weights
                entry["lstsq"] = [[float(v.real), float(v.imag)] for v in lstsq]
                entry["loading"] = float(loading)
        summary.append(entry)
        print(f"case {number:2d} {case['name']:18s} expected err {err:2d} cond estimate "
              f"{float(cond):.3e} true {entry.get('true_cond', 0.0):.3e} norm {float(norm):.3e}")
    with open(os.path.join(args.out, "cases.json"), "w") as handle:
        json.dump(summary, handle)
    with open(os.path.join(args.out, "cases.vh"), "w") as handle:
        handle.write(f"`define CASES {len(cases)}\n")


if __name__ == "__main__":
    main()
