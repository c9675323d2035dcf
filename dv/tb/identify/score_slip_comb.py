#!/usr/bin/env python3
"""Scores the captures of the slip comb tests against their REF."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ozk_model import waveform  # noqa: E402
from score_identify import read_samples, score_main  # noqa: E402

WORD = 8
RULE_TAIL_WORDS = 5
COHERENCE = 0.5

# the bank holding the capture correlates with REF at the loop delay
CAPTURE_COHERENCE = 0.9


def lag_powers(obs, ref, delay):
    """|sum y(j) conj(REF(j - delay - l))|^2 for l = -1, 0, 1 over the whole repetition."""
    return np.array([np.abs(np.sum(obs * np.conj(np.roll(ref, delay + lag)))) ** 2 for lag in (-1, 0, 1)])


def coherence(obs, ref, delay):
    shifted = np.roll(ref, delay)
    return np.abs(np.sum(obs * np.conj(shifted))) ** 2 / (np.sum(np.abs(obs) ** 2) * np.sum(np.abs(shifted) ** 2))


def word_rule_ratios(obs, ref, delay, positions=range(WORD), tail_words=RULE_TAIL_WORDS):
    """max(Q(-1), Q(1)) / Q(0) with the flat pattern, for a repetition starting
    at each word, over the given positions of its words 1 to N/8 - 1 -
    tail_words. The defaults are those of the slip rule. A start word whose
    largest lag stays below the coherence threshold is not decided and counts
    as 0."""
    samples = obs.size
    words = samples // WORD
    ratios = np.zeros(words)
    for start in range(words):
        index = np.array([(WORD * (start + k) + j) % samples for k in range(1, words - tail_words)
                          for j in positions])
        y = obs[index]
        q = np.array([np.abs(np.sum(y * np.conj(ref[(index - delay - lag) % samples]))) ** 2
                      for lag in (-1, 0, 1)])
        energy = np.sum(np.abs(y) ** 2) * np.sum(np.abs(ref[(index - delay) % samples]) ** 2)
        if q.max() > COHERENCE * energy:
            ratios[start] = max(q[0], q[2]) / q[1]
    return ratios


def score_signal(run, prefix, path, delay):
    i, q = waveform.read_pairs(path)
    expected = i + 1j * q
    ref = read_samples(run.path(f"{prefix}ref.txt"))
    where = prefix.rstrip("_")
    if not run.check(np.array_equal(ref, expected), f"{where}: REF differs from {os.path.basename(path)}"):
        return f"{where}: REF not as written"
    banks = [read_samples(run.path(f"{prefix}obs{b}.txt")) for b in (0, 1)]
    fits = [coherence(bank, ref, delay) for bank in banks]
    obs = banks[int(np.argmax(fits))]
    if not run.check(max(fits) >= CAPTURE_COHERENCE,
                     f"{where}: neither OBS bank correlates with REF at lag {delay} "
                     f"(coherence {fits[0]:.3f}, {fits[1]:.3f})"):
        return f"{where}: no capture"
    powers = lag_powers(obs, ref, delay)
    run.check(powers[1] > powers[0] and powers[1] > powers[2],
              f"{where}: lag powers {powers[0] / powers[1]:.4f} : 1 : {powers[2] / powers[1]:.4f}, "
              f"the capture has slipped")
    ratios = word_rule_ratios(obs, ref, delay)
    run.check(ratios.max() < 1, f"{where}: the slip rule puts a neighbour lag {ratios.max():.4f} times "
              f"lag 0 at a start word, so it would reject this clean capture")
    comb = word_rule_ratios(obs, ref, delay, range(1, WORD - 1), RULE_TAIL_WORDS - 1)
    return (f"{where}: lags {powers[0] / powers[1]:.3f} : 1 : {powers[2] / powers[1]:.3f} at D = {delay}, "
            f"coherence {max(fits):.4f}, slip rule side/centre {ratios.max():.3f} at most over the "
            f"{ratios.size} start words ({comb.min():.3f} to {comb.max():.3f} over positions 1 to 6)")


def score_comb(run):
    figures = []
    for text in run.info.get("comb_signal", []):
        prefix, path, delay = text.split()
        figures.append(score_signal(run, prefix, path, int(delay)))
    run.check(len(figures) > 0, "no signal scored")
    return "; ".join(figures)


def main():
    test, folder = sys.argv[1], sys.argv[2]
    return score_main(test, test, folder, {test: score_comb})


if __name__ == "__main__":
    sys.exit(main())
