import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import corr as model  # noqa: E402

# limits of the drive sweep
GRAM_ERROR_LIMIT = 1.0e-3
LAG0_PEAK_MIN = 4096

def parse(path):
    cases = {}
    current = None
    finished = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "CASE":
            current = int(fields[1])
            stats = dict(zip(fields[2::2], (int(v) for v in fields[3::2])))
            cases[current] = {"stats": stats, "writes": {}, "shifts": {}, "ended": False}
        elif fields[0] == "STATS":
            cases[current]["stats"].update(zip(fields[1::2], (int(v) for v in fields[2::2])))
        elif fields[0] == "W":
            address, count = int(fields[1]), int(fields[2])
            re = np.uint32(int(fields[3], 16)).view(np.float32)
            im = np.uint32(int(fields[4], 16)).view(np.float32)
            cases[current]["writes"][address] = (count, re, im)
        elif fields[0] == "S":
            cases[current]["shifts"][int(fields[1])] = int(fields[2])
        elif fields[0] == "END":
            cases[int(fields[1])]["ended"] = True
        elif fields[0] == "FINISHED":
            finished = True
        else:
            raise ValueError(f"unparsed line: {line}")
    return cases, finished


def bits(value):
    return int(np.float32(value).view(np.uint32))


def relative_error(measured, ideal):
    norm = np.linalg.norm(ideal)
    return np.linalg.norm(measured - ideal) / norm if norm > 0 else 0.0


def rule_failures():
    """The exponent rule keeps peak^(2p+1) * 2^s below 1 and loses at most 0.06 (2p+1) + 1 bits."""
    failures = []
    for peak in range(1, 1 << 16):
        for power, shift in enumerate(model.power_shifts(peak)):
            order = 2 * power + 1
            level = order * np.log2(peak / 32768.0) + shift
            if level >= 0:
                failures.append(f"peak {peak} power {power}: exponent {shift} reaches full scale")
            elif shift < model.COL_SHIFT_MAX and level < -(0.06 * order + 1):
                failures.append(f"peak {peak} power {power}: exponent {shift} loses {-level:.2f} bits")
    return failures[:10]


def check_case(number, info, data, result):
    failures = []
    stats = result["stats"]
    coeff_map = info["coeff_map"]
    log2_n = info["log2_n"]
    x_i, x_q, r_i, r_q = data["x_i"], data["x_q"], data["r_i"], data["r_q"]
    delay, lag = data["delay"], data["lag"]
    shifts = model.column_shifts(model.reference_peak(x_i, x_q), coeff_map)
    h_i, h_q, saturated = model.columns(x_i, x_q, delay, lag, coeff_map, shifts)

    got_shifts = [result["shifts"].get(j) for j in range(model.COEFFS)]
    if got_shifts != [int(v) for v in shifts]:
        failures.append(f"column exponents {got_shifts}, expected {[int(v) for v in shifts]}")

    expected = {}
    if info["gram"]:
        expected.update(model.gram_entries(h_i, h_q, coeff_map, log2_n))
    if info["rhs"] or info["event"] == "rhs":
        expected.update(model.rhs_entries(h_i, h_q, r_i, r_q))

    writes = result["writes"]
    mismatches = 0
    for address, (re, im) in expected.items():
        if address not in writes:
            failures.append(f"address {address} never written")
            continue
        count, got_re, got_im = writes[address]
        if count != 1:
            failures.append(f"address {address} written {count} times")
        if bits(got_re) != bits(re) or bits(got_im) != bits(im):
            mismatches += 1
            if mismatches <= 5:
                failures.append(f"address {address}: got {got_re!r} {got_im!r}, expected {re!r} {im!r}")
    extra = sorted(set(writes) - set(expected))
    if extra:
        failures.append(f"{len(extra)} unexpected addresses written, first {extra[0]}")
    if mismatches:
        failures.append(f"{mismatches} of {len(expected)} entries differ")

    saturated_samples = int(np.count_nonzero(saturated))
    if stats["sat"] != min(saturated_samples, 65535):
        failures.append(f"saturation count {stats['sat']}, expected {saturated_samples}")
    if saturated_samples != 0:
        failures.append(f"{saturated_samples} samples with a saturated column")
    for key in ("stray", "protocol"):
        if stats[key] != 0:
            failures.append(f"{key} {stats[key]}")
    expected_dones = 2 if info["event"] == "rhs" else 1
    if stats["dones"] != expected_dones or stats["busy"] != 0:
        failures.append(f"dones {stats['dones']} busy {stats['busy']}")
    if stats["clocks"] < 0:
        failures.append("no done")
    if stats["done_gap"] != 2:
        failures.append(f"done {stats['done_gap']} clocks after the last write, expected 2")

    # figure of merit against float64 columns with exact magnitudes
    x = (x_i + 1j * x_q) / 32768.0
    ideal = model.ideal_columns(x, delay, lag, coeff_map, shifts)
    keep = [j for j in range(model.COEFFS) if model.enabled(coeff_map[j])
            and not np.any(saturated & ((np.abs(h_i[:, j]) == 32768) | (h_i[:, j] == 32767)
                                        | (np.abs(h_q[:, j]) == 32768) | (h_q[:, j] == 32767)))]
    figures = []
    if info["gram"]:
        gram = np.zeros((model.COEFFS, model.COEFFS), np.complex128)
        for j in range(model.COEFFS):
            for i in range(j + 1):
                count, re, im = writes.get(i + j * (j + 1) // 2, (0, 0.0, 0.0))
                gram[i, j] = float(re) + 1j * float(im)
                gram[j, i] = np.conj(gram[i, j])
        ideal_gram = ideal.conj().T @ ideal
        sub = np.ix_(keep, keep)
        figures.append(f"gram rel err {relative_error(gram[sub], ideal_gram[sub]):.2e}")
        # the loss from truncation and scaling alone, against the same magnitudes
        same = model.cordic_columns(x_i, x_q, delay, lag, coeff_map, shifts)
        same_gram = same.conj().T @ same
        same_error = relative_error(gram[sub], same_gram[sub])
        figures.append(f"vs cordic {same_error:.2e}")
        if same_error > GRAM_ERROR_LIMIT:
            failures.append(f"Gram error {same_error:.2e} against the CORDIC basis, limit {GRAM_ERROR_LIMIT}")
        # Each column is checked on its own in the drive sweep, so that a weak
        # column cannot hide behind the strong ones. The other cases carry corner
        # samples far above the rest of the signal, which set the exponents.
        diagonal = np.array([abs(gram[j, j] - same_gram[j, j]) / abs(same_gram[j, j]) for j in keep])
        figures.append(f"diag {diagonal.max():.2e}")
        if info["drive"] <= 0 and diagonal.max() > GRAM_ERROR_LIMIT:
            failures.append(f"diagonal error {diagonal.max():.2e} in column {keep[int(np.argmax(diagonal))]}")
    if info["rhs"] or info["event"] == "rhs":
        rhs = np.array([complex(float(writes.get(528 + j, (0, 0.0, 0.0))[1]),
                                float(writes.get(528 + j, (0, 0.0, 0.0))[2])) for j in range(model.COEFFS)])
        r = (r_i + 1j * r_q) / 65536.0
        ideal_rhs = ideal.conj().T @ r
        figures.append(f"rhs rel err {relative_error(rhs[keep], ideal_rhs[keep]):.2e}")
    # every lag-0 column reaches the top quarter of its range in I or Q
    if info["drive"] <= 0:
        lag0 = [j for j in range(model.COEFFS) if model.enabled(coeff_map[j]) and lag[coeff_map[j]["branch"]] == 0]
        peaks = [int(max(np.max(np.abs(h_i[:, j])), np.max(np.abs(h_q[:, j])))) for j in lag0]
        low = min(peaks)
        figures.append(f"lag-0 peak min {low}")
        if low < LAG0_PEAK_MIN:
            failures.append(f"lag-0 column peak {low}, below {LAG0_PEAK_MIN}")
    figures.append(f"shifts {min(shifts)}..{max(shifts)}")
    return failures, saturated_samples, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    folder = Path(args.dir)
    failures = []
    try:
        infos = json.loads((folder / "cases.json").read_text())
        results, finished = parse(folder / "results.txt")
        log = (folder / "run.log").read_text()
        status = int((folder / "sim_status").read_text().strip())
    except (OSError, ValueError) as error:
        print(f"correlator_unit: FAIL ({error})")
        return 1
    if status != 0:
        failures.append(f"simulation exit status {status}")
    try:
        scale_log = (folder / "scale.log").read_text()
        scale_status = int((folder / "scale_status").read_text().strip())
    except (OSError, ValueError) as error:
        scale_log, scale_status = "", -1
        failures.append(f"exponent test did not run ({error})")
    scale_line = [line for line in scale_log.splitlines() if line.startswith("SCALE ")]
    if scale_status != 0 or "ERROR" in scale_log or "%Error" in scale_log or "Assertion failed" in scale_log:
        failures.append(f"exponent test: exit status {scale_status} or errors in scale.log")
    if scale_line != ["SCALE peaks 65536 errors 0"]:
        failures.append(f"exponent test: {scale_line or 'no summary line'}")
    failures += rule_failures()
    if not finished:
        failures.append("simulation did not finish")
    if "ERROR" in log or "%Error" in log or "Assertion failed" in log:
        failures.append("errors in the simulation log")
    summary = []
    for number, info in enumerate(infos):
        if number not in results or not results[number]["ended"]:
            failures.append(f"case {info['name']}: no result")
            continue
        data = np.load(folder / f"case{number}.npz")
        case_failures, saturated, figures = check_case(number, info, data, results[number])
        stats = results[number]["stats"]
        status = "ok" if not case_failures else "FAIL"
        print(f"{info['name']:15s} N={1 << info['log2_n']:5d} clocks {stats['clocks']:6d} "
              f"grants {stats['grants']:5d} worst wait {stats['worst_wait']:3d} sat {saturated:4d} "
              f"event pass {stats['event_pass']:2d} done gap {stats['done_gap']} "
              f"{', '.join(figures)} {status}")
        failures += [f"case {info['name']}: {text}" for text in case_failures]
        if info["name"] == "clocks_8192":
            summary.append(f"N=8192 gram+rhs {stats['clocks']} clocks")
        if info["name"] == "rhs_8192":
            summary.append(f"rhs alone {stats['clocks']} clocks")
    for text in failures:
        print(text)
    if failures:
        print(f"correlator_unit: FAIL ({len(failures)} problems)")
        return 1
    print(f"correlator_unit: PASS, {len(infos)} cases bit-exact, exponents of all 65536 peak values "
          f"exact, {'; '.join(summary)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
