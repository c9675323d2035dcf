import argparse
import json
import sys
from pathlib import Path

import numpy as np

import corr_model as model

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
            cases[current] = {"stats": stats, "writes": {}, "ended": False}
        elif fields[0] == "STATS":
            cases[current]["stats"].update(zip(fields[1::2], (int(v) for v in fields[2::2])))
        elif fields[0] == "W":
            address, count = int(fields[1]), int(fields[2])
            re = np.uint32(int(fields[3], 16)).view(np.float32)
            im = np.uint32(int(fields[4], 16)).view(np.float32)
            cases[current]["writes"][address] = (count, re, im)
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


def check_case(number, info, data, result):
    failures = []
    stats = result["stats"]
    coeff_map = info["coeff_map"]
    log2_n = info["log2_n"]
    x_i, x_q, r_i, r_q = data["x_i"], data["x_q"], data["r_i"], data["r_q"]
    delay, lag, shifts = data["delay"], data["lag"], data["shifts"]
    h_i, h_q, saturated = model.columns(x_i, x_q, delay, lag, coeff_map, shifts)

    expected = {}
    if info["gram"]:
        expected.update(model.gram_entries(h_i, h_q, coeff_map, log2_n))
    if info["rhs"]:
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
    for key in ("stray", "protocol"):
        if stats[key] != 0:
            failures.append(f"{key} {stats[key]}")
    if stats["dones"] != 1 or stats["busy"] != 0:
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
    if info["rhs"]:
        rhs = np.array([complex(float(writes.get(528 + j, (0, 0.0, 0.0))[1]),
                                float(writes.get(528 + j, (0, 0.0, 0.0))[2])) for j in range(model.COEFFS)])
        r = (r_i + 1j * r_q) / 65536.0
        ideal_rhs = ideal.conj().T @ r
        figures.append(f"rhs rel err {relative_error(rhs[keep], ideal_rhs[keep]):.2e}")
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
    print(f"correlator_unit: PASS, {len(infos)} cases bit-exact, {'; '.join(summary)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
