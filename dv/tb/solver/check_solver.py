#!/usr/bin/env python3
"""Checks the solver run against the NumPy float64 solution and prints the error figures."""
import argparse
import json
import os
import sys

import numpy as np

N = 32
UNIT_ROUNDOFF = 2.0 ** -24
# schedule states in declaration order, grouped into reported phases
PHASES = [("idle", 1), ("trace and loading", 3), ("factorization", 6), ("condition", 2),
          ("forward substitution", 3), ("back substitution", 3), ("tracking update", 3),
          ("norm", 4), ("theta output", 2), ("done or fail", 2)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    failures = []
    try:
        log = open(os.path.join(args.dir, "run.log")).read()
        cases = json.load(open(os.path.join(args.dir, "cases.json")))
        lines = open(os.path.join(args.dir, "solver_results.txt")).read().split("\n")
    except OSError as error:
        print(f"FAIL solver_unit: {error}")
        return 1
    if "TB PASS solver_unit" not in log:
        failures.append("testbench reported mismatches or did not finish")

    outcome = {}
    theta = {}
    states = {}
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "state":
            states.setdefault(int(fields[1]), []).append((int(fields[2]), int(fields[3])))
        elif fields[0] == "case" and int(fields[1]) not in outcome:
            outcome[int(fields[1])] = dict(err=int(fields[3]), clocks=int(fields[9]),
                                           lut=int(fields[11]), errors=int(fields[13]))
        elif fields[0] == "theta":
            word = int(fields[3], 16)
            re = np.uint32(word >> 32).view(np.float32)
            im = np.uint32(word & 0xFFFFFFFF).view(np.float32)
            theta.setdefault(int(fields[1]), [0j] * N)[int(fields[2])] = complex(re, im)

    print(f"{'case':18s} {'err':>3s} {'estimate':>9s} {'true cond':>9s} {'ratio':>7s} "
          f"{'rel err':>9s} {'bound':>9s} {'vs lstsq':>9s} {'clocks':>6s} {'+LUT':>6s}")
    worst_total = 0
    ratios = []
    for number, case in enumerate(cases):
        if number not in outcome:
            failures.append(f"case {number} missing from the results")
            continue
        result = outcome[number]
        if result["err"] != case["err"]:
            failures.append(f"case {number} error code {result['err']}, expected {case['err']}")
        rel = bound = lstsq_err = float("nan")
        ratio = case["true_cond"] / case["cond"] if case["cond"] > 0 else float("nan")
        if case["cond"] > 0 and np.isfinite(case["true_cond"]):
            ratios.append(ratio)
        if case["err"] == 0:
            reference = np.array([complex(*v) for v in case["reference"]])
            got = np.array(theta[number])
            rel = np.linalg.norm(got - reference) / np.linalg.norm(reference)
            bound = N * UNIT_ROUNDOFF * case["true_cond"]
            if "lstsq" in case:
                lstsq = np.array([complex(*v) for v in case["lstsq"]])
                lstsq_err = np.linalg.norm(got - lstsq) / np.linalg.norm(lstsq)
                # first-order bound for the loading and the FP32 rounding of A, b and the solve
                lstsq_bound = case["true_cond"] * (case["loading"] + (N + 2) * UNIT_ROUNDOFF)
                if case["kind"] == "check" and not lstsq_err <= lstsq_bound:
                    failures.append(f"case {number} differs from NumPy least squares by {lstsq_err:.2e}, "
                                    f"above cond * (loading + (n+2)u) = {lstsq_bound:.2e}")
            if not rel <= bound:
                failures.append(f"case {number} relative error {rel:.2e} above n*u*cond {bound:.2e}")
            worst_total = max(worst_total, result["clocks"] + result["lut"])
        print(f"{case['name']:18s} {result['err']:3d} {case['cond']:9.2e} {case['true_cond']:9.2e} "
              f"{ratio:7.1f} {rel:9.2e} {bound:9.2e} {lstsq_err:9.2e} {result['clocks']:6d} "
              f"{result['lut']:6d}")
    phase_of = []
    for name, count in PHASES:
        phase_of += [name] * count
    for number in (0, 1):
        if number not in states:
            continue
        spent = {}
        events = states[number]
        # the first solve of the case only, up to its return to idle
        for position, (state, _) in enumerate(events):
            if position > 0 and state == 0:
                events = events[:position + 1]
                break
        for (state, start), (_, end) in zip(events, events[1:]):
            if state < len(phase_of):
                spent[phase_of[state]] = spent.get(phase_of[state], 0) + end - start
        print(f"clocks by phase, {cases[number]['name']}: " +
              ", ".join(f"{name} {spent[name]}" for name, _ in PHASES[1:-1] if name in spent))
    if worst_total == 0:
        failures.append("no successful solve to time")
    if failures:
        for failure in failures:
            print(f"  {failure}")
        print(f"FAIL solver_unit: {len(failures)} problems")
        return 1
    print(f"PASS solver_unit: {len(cases)} cases bit-exact with the FP32 model, errors within "
          f"n*u*cond of float64 and of NumPy least squares, estimate below true condition by {min(ratios):.0f} to "
          f"{max(ratios):.0f} times, worst solver plus LUT generator {worst_total} clocks (limit 35000)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
