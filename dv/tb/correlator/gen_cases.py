import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import corr as model  # noqa: E402

CAP_WORDS = 1024
WORD_SAMPLES = 8
PLAY_MAX = (1 << 17) - 1
PLAY_MIN = -(1 << 17)

# name, log2 N, gram, rhs, PLAY buffer (1 or 2), grant percent, drive, event, event clock, seed
# A negative drive is the peak back-off in dB of a clipped signal.
CASES = [
    ("mixed", 10, 1, 1, 2, 50, 0.30, "start", 4000, 11),
    ("rhs_low_drive", 10, 0, 1, 1, 30, 0.02, "none", 0, 12),
    ("gram_abort", 10, 1, 0, 1, 70, 0.25, "abort", 3000, 13),
    ("reset_mid_run", 11, 1, 1, 1, 100, 0.30, "reset", 5000, 14),
    ("clocks_8192", 13, 1, 1, 2, 100, 0.30, "none", 0, 15),
    ("rhs_8192", 13, 1, 0, 1, 100, 0.30, "rhs", 0, 16),
    ("peak_0db", 10, 1, 1, 1, 60, -0.0, "none", 0, 17),
    ("peak_10db", 10, 1, 1, 2, 100, -10.0, "none", 0, 18),
    ("peak_20db", 10, 1, 1, 1, 40, -20.0, "none", 0, 19),
    ("peak_30db", 10, 1, 1, 2, 100, -30.0, "none", 0, 20),
]
CREST_DB = 8.0


def signal(rng, count, drive):
    x = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * drive / np.sqrt(2)
    x_i = np.clip(np.round(x.real * 32768), model.SAMPLE_MIN, model.SAMPLE_MAX).astype(np.int64)
    x_q = np.clip(np.round(x.imag * 32768), model.SAMPLE_MIN, model.SAMPLE_MAX).astype(np.int64)
    # corners: zero, full-scale negative and the largest magnitude
    x_i[5:9] = 0
    x_q[5:9] = 0
    x_i[20], x_q[20] = model.SAMPLE_MIN, model.SAMPLE_MIN
    x_i[21], x_q[21] = model.SAMPLE_MAX, model.SAMPLE_MIN
    x_i[22], x_q[22] = 1, 0
    return x_i, x_q


def clipped(rng, count, backoff_db):
    """Gaussian signal clipped to CREST_DB and scaled to a peak backoff_db below full scale."""
    x = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    limit = np.sqrt(np.mean(np.abs(x) ** 2)) * 10 ** (CREST_DB / 20)
    x = np.where(np.abs(x) > limit, x * limit / np.maximum(np.abs(x), 1e-30), x)
    x *= (model.SAMPLE_MAX / 32768) * 10 ** (backoff_db / 20) / np.max(np.abs(x))
    x_i = np.clip(np.round(x.real * 32768), model.SAMPLE_MIN, model.SAMPLE_MAX).astype(np.int64)
    x_q = np.clip(np.round(x.imag * 32768), model.SAMPLE_MIN, model.SAMPLE_MAX).astype(np.int64)
    return x_i, x_q


def configuration(rng):
    delay = rng.integers(0, 8, model.BRANCHES)
    lag = np.array([rng.integers(0, model.MAX_TAP - m + 1) for m in delay])
    delay[3], lag[3] = 15, 0
    delay[4], lag[4] = 0, 15
    delay[5], lag[5] = 7, 8
    coeff_map = []
    for j in range(model.COEFFS):
        coeff_map.append({"enable": True, "branch": int(j % model.BRANCHES), "power": int(j % 8)})
    coeff_map[9]["enable"] = False
    coeff_map[17]["enable"] = False
    coeff_map[26]["branch"] = 13
    coeff_map[30]["power"] = 7
    coeff_map[31]["power"] = 0
    return delay, lag, coeff_map


def pack_words(i, q, width):
    mask = (1 << width) - 1
    words = []
    for word in range(CAP_WORDS):
        value = 0
        for position in range(WORD_SAMPLES):
            n = word * WORD_SAMPLES + position
            sample = 0
            if n < len(i):
                sample = ((int(i[n]) & mask) << width) | (int(q[n]) & mask)
            value |= sample << (2 * width * position)
        words.append(value)
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    index = []
    for number, (name, log2_n, gram, rhs, play, grant, drive, event, event_clock, seed) in enumerate(CASES):
        rng = np.random.default_rng(seed)
        count = 1 << log2_n
        if drive > 0:
            x_i, x_q = signal(rng, count, drive)
        else:
            x_i, x_q = clipped(rng, count, drive)
        r_i = np.clip(np.round(rng.standard_normal(count) * 0.4 * 65536), PLAY_MIN, PLAY_MAX).astype(np.int64)
        r_q = np.clip(np.round(rng.standard_normal(count) * 0.4 * 65536), PLAY_MIN, PLAY_MAX).astype(np.int64)
        r_i[30], r_q[30] = PLAY_MIN, PLAY_MAX
        delay, lag, coeff_map = configuration(rng)
        shifts = model.column_shifts(model.reference_peak(x_i, x_q), coeff_map)
        ref_words = pack_words(x_i, x_q, 16)
        play_words = pack_words(r_i, r_q, 18)
        blank = [0] * CAP_WORDS
        (out / f"case{number}_ref.hex").write_text("".join(f"{w:064x}\n" for w in ref_words))
        for buffer in (1, 2):
            words = play_words if buffer == play else blank
            (out / f"case{number}_play{buffer - 1}.hex").write_text("".join(f"{w:072x}\n" for w in words))
        events = {"none": 0, "start": 1, "abort": 2, "reset": 3, "rhs": 4}
        config = [log2_n, gram, rhs, play, grant, events[event], event_clock]
        config += [int(d) | (int(g) << 4) for d, g in zip(delay, lag)]
        config += [(int(e["enable"]) << 7) | (e["power"] << 4) | e["branch"] for e in coeff_map]
        (out / f"case{number}_cfg.hex").write_text("".join(f"{v:x}\n" for v in config))
        np.savez(out / f"case{number}.npz", x_i=x_i, x_q=x_q, r_i=r_i, r_q=r_q, delay=delay, lag=lag,
                 shifts=shifts)
        index.append({"name": name, "log2_n": log2_n, "gram": gram, "rhs": rhs, "play": play,
                      "grant": grant, "drive": drive, "event": event, "coeff_map": coeff_map})
    (out / "cases.json").write_text(json.dumps(index, indent=1))
    # exponents of every peak value for the exhaustive test of ozk_corr_scale
    lines = []
    for peak in range(1 << 16):
        lines += [f"{shift & 0xFF:02x}\n" for shift in model.power_shifts(peak)]
    (out / "scale_expected.hex").write_text("".join(lines))
    (out / "cases.svh").write_text(f"localparam int CASES = {len(CASES)};\n")


if __name__ == "__main__":
    main()
