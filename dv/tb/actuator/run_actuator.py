#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
import time
import traceback
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from actuator_check import Result, check  # noqa: E402
from actuator_io import read_outputs, write_stimulus  # noqa: E402
from actuator_scenarios import SCENARIOS  # noqa: E402
import bank_harness  # noqa: E402

NMSE_TARGET_DB = -60.0
SIM_TIMEOUT = 600

# test name: list of (run name, scenario, arguments), check options
TESTS = {
    "bitexact": ([
        ("gauss_m20", "bitexact", dict(seed=11, drive_dbfs=-20.0)),
        ("gauss_m14", "bitexact", dict(seed=12, drive_dbfs=-14.0)),
        ("gauss_m9_gaps", "bitexact", dict(seed=13, drive_dbfs=-9.0, valid_prob=0.85)),
        ("nr_m12", "bitexact", dict(seed=14, drive_dbfs=-12.0, source="nr")),
        ("random_lut_gaps", "bitexact", dict(seed=15, drive_dbfs=-14.0, luts="random",
                                             valid_prob=0.7)),
    ], dict()),
    "taps": ([("all_taps", "taps", dict(seed=21))], dict()),
    "swap": ([
        ("slot8", "swap", dict(seed=31, period=8)),
        ("slot3", "swap", dict(seed=32, period=3)),
        ("slot1", "swap", dict(seed=33, period=1)),
        ("playback", "playback", dict(seed=34)),
    ], dict(mixing=True)),
    "limit": ([("limit_moves", "limit", dict(seed=41))], dict()),
    "reset": ([
        ("inputs_during_reset", "reset", dict(seed=51, shortest=2)),
        ("one_clock_resets", "reset", dict(seed=52, quiet=True)),
        ("quiet_resets", "reset", dict(seed=53, quiet=True, shortest=2)),
        ("random_start_a", "reset", dict(seed=54, quiet=True, shortest=2, random_init=True)),
        ("random_start_b", "bitexact", dict(seed=55, drive_dbfs=-12.0, clocks=16000,
                                            random_init=True)),
    ], dict()),
    "lut_read": ([("lut_read", "lut_read", dict(seed=71))], dict()),
    "nmse": ([
        ("nr_m10", "bitexact", dict(seed=81, drive_dbfs=-10.0, source="nr")),
        ("nr_m16", "bitexact", dict(seed=82, drive_dbfs=-16.0, source="nr")),
        ("gauss_m12", "bitexact", dict(seed=83, drive_dbfs=-12.0)),
    ], dict(nmse_target=True)),
    "bank": ([("bank_manager", "bank", dict(seed=101))], dict()),
    "small": ([
        ("bitexact", "bitexact", dict(seed=91, drive_dbfs=-12.0, branches=1)),
        ("swap", "swap", dict(seed=92, branches=1)),
        ("limit", "limit", dict(seed=93, branches=1)),
        ("taps", "taps", dict(seed=94, branches=1)),
    ], dict(mixing=True)),
}


def coverage_args(coverage, run_name):
    return [f"+verilator+coverage+file+{os.path.join(coverage, run_name)}.dat"] if coverage else []


def bank_run(sim, workdir, run_name, arguments, coverage):
    started = time.time()
    result = Result(run_name)
    try:
        plan = bank_harness.scenario(**arguments)
        stim_path = os.path.join(workdir, f"{run_name}.stim")
        out_path = os.path.join(workdir, f"{run_name}.out")
        bank_harness.write(stim_path, plan)
        log_path = os.path.join(workdir, f"{run_name}.log")
        with open(log_path, "w") as log:
            code = subprocess.call([sim, f"+stim={stim_path}", f"+out={out_path}",
                                    f"+max_cycles={plan.clocks + 100}"] + coverage_args(coverage, run_name),
                                   stdout=log, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT)
        if code != 0:
            result.fail(f"simulation exited with {code}, log {log_path}")
            return result
        checked = bank_harness.check_bank(plan, bank_harness.read(out_path, plan.clocks))
        result.failures = checked.failures
        result.figures = checked.figures
    except subprocess.TimeoutExpired:
        result.fail(f"simulation timed out after {SIM_TIMEOUT} s")
    except Exception:
        result.fail("harness error\n" + traceback.format_exc())
    result.figures["seconds"] = round(time.time() - started, 1)
    return result


def one_run(sim, workdir, run_name, scenario, arguments, options, coverage):
    if scenario == "bank":
        return bank_run(sim, workdir, run_name, arguments, coverage)
    started = time.time()
    result = Result(run_name)
    try:
        arguments = dict(arguments)
        random_init = arguments.pop("random_init", False)
        stim = SCENARIOS[scenario](**arguments)
        stim_path = os.path.join(workdir, f"{run_name}.stim")
        out_path = os.path.join(workdir, f"{run_name}.out")
        write_stimulus(stim_path, stim)
        log_path = os.path.join(workdir, f"{run_name}.log")
        with open(log_path, "w") as log:
            command = [sim, f"+stim={stim_path}", f"+out={out_path}",
                       f"+max_cycles={stim.clocks + 100}"] + coverage_args(coverage, run_name)
            if random_init:
                command += ["+verilator+rand+reset+2", f"+verilator+seed+{arguments['seed']}"]
            code = subprocess.call(command,
                                   stdout=log, stderr=subprocess.STDOUT, timeout=SIM_TIMEOUT)
        if code != 0:
            result.fail(f"simulation exited with {code}, log {log_path}")
            return result
        seen = read_outputs(out_path, stim.clocks)
        checked = check(run_name, stim, seen, mixing=options.get("mixing", False))
        result.failures = checked.failures
        result.figures = checked.figures
        result.figures["clocks"] = stim.clocks
    except subprocess.TimeoutExpired:
        result.fail(f"simulation timed out after {SIM_TIMEOUT} s")
    except Exception:
        result.fail("harness error\n" + traceback.format_exc())
    result.figures["seconds"] = round(time.time() - started, 1)
    return result


def summary(test, results, options):
    failures = []
    for result in results:
        failures += [f"{result.name}: {text}" for text in result.failures]
    pairs = sum(int(r.figures.get("pairs", 0)) for r in results)
    latencies = sorted({str(r.figures.get("latency")) for r in results})
    nmse = [r.figures["nmse"] for r in results if "nmse" in r.figures]
    worst = max(nmse) if nmse else None
    if options.get("nmse_target"):
        if worst is None:
            failures.append("no DPD output to score against the double-precision model")
        elif worst > NMSE_TARGET_DB:
            failures.append(f"NMSE {worst:.1f} dB against the double-precision model is above "
                            f"{NMSE_TARGET_DB:.0f} dB")
    parts = [f"{len(results)} runs", f"{pairs} pairs", f"latency {'/'.join(latencies)}"]
    if worst is not None and options.get("nmse_target"):
        parts.append(f"worst NMSE against the double-precision model {worst:.1f} dB")
    for key in ("flips", "timeouts", "guard hits", "mixed pairs", "lut reads", "status checks",
                "job ops", "refusal checks", "arms"):
        values = [r.figures[key] for r in results if key in r.figures]
        if values:
            parts.append(f"{key} {sum(values)}")
    status = "FAIL" if failures else "PASS"
    return status, f"{status} actuator_{test}: " + ", ".join(parts), failures


def main():
    parser = argparse.ArgumentParser(description="actuator testbench runs")
    parser.add_argument("--sim", required=True, help="testbench binary")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--workdir", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--coverage", help="folder for the coverage data of every run, emptied first")
    args = parser.parse_args()

    coverage = os.path.abspath(args.coverage) if args.coverage else None
    if coverage:
        shutil.rmtree(coverage, ignore_errors=True)
        os.makedirs(coverage)

    os.makedirs(args.workdir, exist_ok=True)
    for name in os.listdir(args.workdir):
        if name.endswith((".stim", ".out", ".log")):
            os.remove(os.path.join(args.workdir, name))
    runs, options = TESTS[args.test]
    if not os.access(args.sim, os.X_OK):
        print(f"FAIL actuator_{args.test}: testbench binary {args.sim} missing")
        return 1

    with ProcessPoolExecutor(max_workers=max(1, min(args.jobs, len(runs)))) as pool:
        futures = [pool.submit(one_run, args.sim, args.workdir, name, scenario, arguments, options, coverage)
                   for name, scenario, arguments in runs]
        results = [future.result() for future in futures]

    for result in results:
        figures = ", ".join(f"{key} {value:.1f}" if isinstance(value, (float, np.floating))
                            else f"{key} {value}" for key, value in result.figures.items())
        print(f"  {result.name}: {'ok' if not result.failures else 'FAILED'}: {figures}")
    status, line, failures = summary(args.test, results, options)
    for text in failures[:40]:
        print("  " + text)
    print(line)
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
