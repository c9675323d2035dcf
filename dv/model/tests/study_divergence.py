#!/usr/bin/env python3
"""Divergence rule of the ILC engine over ORx SNR, averaging and capture length, in the float model.

Steps below the step bound must never end in a divergence abort, and steps
above it must be flagged, with the Jmax measured in iteration 1 and with no
Jmax (error check alone). The linear PA has no distortion, so its loop
starts at the ORx noise."""
import os
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, ".."))

from ozk_model import adapt, plant, waveform  # noqa: E402

CASES = os.path.join(here, "..", "..", "tests", "cases")
AMP_THRESHOLD = 1024 / 32768
ITERATIONS = 8
SNRS_DB = (20, 30, 40, 50, 60)
REPETITIONS = (1, 4, 16, 64)
LENGTHS = (1024, 8192)
STABLE = (0.5, 1.0, 1.5, 1.9)
UNSTABLE = (2.2, 2.5, 3.0, 5.0)
SEEDS = (1, 2)


PAS = ("static", "memory", "linear")


class Loop:
    """Aligned loop in steady state: PA, ORx noise averaged over L, and c = 1/g from u1."""

    def __init__(self, kind, yd, snr_db, repetitions, seed):
        memory = kind == "memory"
        pa = plant.amplifier(memory)
        self.linear = kind == "linear"
        self.pa = pa
        length = yd.size
        self.input_response = np.fft.fft(pa.in_taps, length) if memory else None
        self.output_response = np.fft.fft(pa.out_taps, length) if memory else None
        self.gavg = abs(pa.small_signal_gain())
        self.random = np.random.default_rng(seed)
        first = self.output(yd / self.gavg)
        self.gain = adapt.complex_gain(first, yd)
        power = np.mean(np.abs(first) ** 2)
        self.sigma = np.sqrt(power / 10 ** (snr_db / 10) / repetitions / 2)

    def output(self, u):
        v = u if self.input_response is None else np.fft.ifft(np.fft.fft(u) * self.input_response)
        w = v if self.linear else self.pa.static(v)
        return w if self.output_response is None else np.fft.ifft(np.fft.fft(w) * self.output_response)

    def measure(self, u):
        noise = self.sigma * (self.random.standard_normal(u.size) + 1j * self.random.standard_normal(u.size))
        return (self.output(u) + noise) / self.gain


def signal(length):
    i, q = waveform.read_pairs(os.path.join(CASES, f"identify_nr_{length}.hex"))
    return (i + 1j * q) / 32768.0


def main():
    signals = {length: signal(length) for length in LENGTHS}
    rows = {}
    for memory in PAS:
        for length in LENGTHS:
            yd = signals[length]
            for snr_db in SNRS_DB:
                for repetitions in REPETITIONS:
                    for seed in SEEDS:
                        loop = Loop(memory, yd, snr_db, repetitions, seed)
                        init_gain = adapt.step_word(1 / loop.gavg)

                        # Jmax of the first capture, as CH_LOOP_GAIN holds it
                        u1 = adapt.ilc_init(yd, loop.gavg)
                        _, ratio = adapt.gain_extremes(u1, loop.measure(u1), yd, AMP_THRESHOLD)
                        jmax = adapt.loop_gain_word(ratio * init_gain / 8192)
                        for factor in STABLE + UNSTABLE:
                            step = adapt.step_word(factor * (init_gain / 8192) / (jmax / 4096))
                            for bound in (True, False):
                                loop.random = np.random.default_rng(seed * 1000 + int(factor * 10))
                                config = adapt.IlcConfig(iterations=ITERATIONS, gamma=step / 8192,
                                                         gavg=loop.gavg, step=step, init_gain=init_gain,
                                                         loop_jmax=jmax if bound else 0)
                                result = adapt.run_ilc(loop.measure, yd, config)
                                key = (memory, factor, bound)
                                rows.setdefault(key, []).append((length, snr_db, repetitions, result))

    failures = []
    print("PA      step/Jmax  Jmax   runs  halved  aborted  flagged  first  worst final NMSE")
    for (memory, factor, bound), runs in sorted(rows.items()):
        results = [r for _, _, _, r in runs]
        halved = sum(r.detections >= 1 and not r.aborted for r in results)
        aborted = sum(r.aborted for r in results)
        flagged = sum(r.detections >= 1 for r in results)
        firsts = [r.detected_at[0] for r in results if r.detected_at]
        first = f"{min(firsts)}-{max(firsts)}" if firsts else "-"
        worst = max(r.nmse[-1] for r in results)
        print(f"{memory:7} {factor:9.2f}  {'read' if bound else 'none':5} "
              f"{len(results):5} {halved:7} {aborted:8} {flagged:8}  {first:5}  {worst:6.1f} dB")
        if factor in STABLE and aborted:
            cases = [(n, s, l) for n, s, l, r in runs if r.aborted]
            failures.append(f"{factor}/Jmax, PA {memory}, Jmax "
                            f"{'read' if bound else 'none'}: {aborted} aborts, e.g. N, SNR, L {cases[:3]}")
        if factor in UNSTABLE and bound and flagged != len(results):
            failures.append(f"{factor}/Jmax with Jmax read: {len(results) - flagged} runs not flagged")
    for line in failures:
        print("  " + line)
    print(f"{'FAIL' if failures else 'PASS'} divergence study: {sum(len(v) for v in rows.values())} runs of "
          f"{ITERATIONS} iterations, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
