#!/usr/bin/env python3
"""Scores the MONITOR test against the reference model."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import adapt  # noqa: E402
from score_identify import Run, norm_pair, ratio_db, read_samples  # noqa: E402

ORX_FULL_SCALE = 8192
GAIN_ONE = 1 << 18
GAIN_MANTISSA_BITS = 14

# the register against the model of the same capture, and against the
# closed loop at the PA output
MODEL_TOLERANCE_DB = 0.1
LOOP_TOLERANCE_DB = 3.0

# A live pass leaves out samples 0 and 1 and the last three, whose Farrow
# window is not complete.
EDGE_FIRST = 2
EDGE_LAST = 3


def stream_gain(c):
    """c as the stream uses it: Q6.18 cut to a signed 14-bit mantissa with one
    shift for both parts, by an arithmetic shift right."""
    code = [int(np.floor(part * GAIN_ONE + 0.5)) for part in (c.real, c.imag)]
    width = max(abs(value) for value in code).bit_length() + 1
    shift = max(0, width - GAIN_MANTISSA_BITS)
    cut = [(value >> shift) << shift for value in code]
    return complex(cut[0], cut[1]) / GAIN_ONE


def live_nmse_db(ref, obs, c, frac, delay=0):
    """NMSE of one live shot as the NMSE pass forms it, with D already applied."""
    x = ref / 32768.0
    shifted, _ = adapt.fractional_advance(obs / ORX_FULL_SCALE, delay + frac, adapt.DESIGN_FARROW)
    y = stream_gain(c) * shifted
    used = slice(EDGE_FIRST, len(x) - EDGE_LAST)
    return 10 * np.log10(np.sum(np.abs(x[used] - y[used]) ** 2) / np.sum(np.abs(x[used]) ** 2))


def live_bank(run, prefix):
    """The OBS bank whose first samples the MONITOR changed."""
    changed = []
    for bank in (0, 1):
        before = read_samples(run.path(f"{prefix}before_obs{bank}.txt"))
        after = read_samples(run.path(f"{prefix}obs{bank}.txt"))[:len(before)]
        if np.any(before != after):
            changed.append(bank)
    return changed


def score_monitor_delay(run):
    samples = run.value("samples", int)
    figures = []
    for n in range(2):
        prefix = f"run{n}_"
        delay = int(run.info[f"{prefix}delay"][0])
        run.check(int(run.info[f"{prefix}result"][0]) == 0,
                  f"D {delay}: MONITOR ended with code {run.info[prefix + 'result'][0]}")
        err, ref_norm = norm_pair(run.info[f"{prefix}nmse_live"][0])
        register = ratio_db(err, ref_norm)
        loop = float(run.info[f"{prefix}closed_loop"][0])

        # alignment of this run, written after the one of the bring-up
        c = complex(float(run.info["c_re"][n + 1]), float(run.info["c_im"][n + 1]))
        frac = float(run.info["frac"][n + 1])
        changed = live_bank(run, prefix)
        if not run.check(len(changed) == 1, f"D {delay}: MONITOR changed OBS banks {changed}"):
            continue
        obs = read_samples(run.path(f"{prefix}obs{changed[0]}.txt"))
        ref = read_samples(run.path(f"{prefix}ref.txt"))
        run.check(len(obs) == samples and len(ref) == samples, f"D {delay}: short capture dump")
        model = live_nmse_db(ref, obs, c, frac)
        doubled = live_nmse_db(ref, obs, c, frac, delay)
        run.check(abs(register - model) <= MODEL_TOLERANCE_DB,
                  f"D {delay}: NMSE register {register:.2f} dB, model of the same capture {model:.2f} dB")
        run.check(abs(register - loop) <= LOOP_TOLERANCE_DB,
                  f"D {delay}: NMSE register {register:.2f} dB, closed loop {loop:.2f} dB")
        figures.append(f"D {delay}: register {register:.2f} dB, model {model:.2f} dB, "
                       f"closed loop {loop:.2f} dB, delay applied twice {doubled:.2f} dB")
    return "; ".join(figures)


def main():
    test, folder = sys.argv[1], sys.argv[2]
    figures = ""
    try:
        run = Run(folder)
    except OSError as error:
        print(f"FAIL {test}: cannot score: {error}")
        return 1
    try:
        log = open(run.path("sim.log")).read()
        run.check(f"DONE {test}:" in log, "the testbench did not end with DONE")
        run.check(f"FAIL {test}" not in log, "the testbench printed FAIL")
        run.check(run.value("tb_errors", int) == 0, "the testbench counted errors")
        if test == "monitor_delay":
            figures = score_monitor_delay(run)
        else:
            run.failures.append(f"no scoring for {test}")
    except (KeyError, OSError, ValueError, IndexError) as error:
        run.failures.append(f"cannot score: {error}")
    if run.failures:
        for failure in run.failures:
            print(f"error: {failure}")
        print(f"FAIL {test}: {len(run.failures)} errors; {figures}")
        return 1
    print(f"PASS {test}: {figures}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
