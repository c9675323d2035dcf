#!/usr/bin/env python3
"""NR test waveforms at the chain rate, written as Q1.15 sample pairs."""
import argparse

import numpy as np
from py3gpp import nrCarrierConfig, nrOFDMModulate, nrResourceGrid, nrSymbolModulate

SAMPLE_RATE = 614.4e6
FULL_SCALE = 32768

# resource blocks of the common NR channel bandwidths
RESOURCE_BLOCKS = {
    (20, 30): 51,
    (50, 30): 133,
    (100, 30): 273,
    (100, 60): 135,
    (100, 120): 66,
    (200, 120): 132,
}

BITS_PER_SYMBOL = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}


def nr_carrier(samples, bandwidth_mhz=100, scs_khz=30, offset_mhz=0.0, seed=1, modulation="256QAM"):
    """One fully loaded NR carrier, random data, at SAMPLE_RATE."""
    rng = np.random.default_rng(seed)
    nrb = RESOURCE_BLOCKS[(bandwidth_mhz, scs_khz)]
    carrier = nrCarrierConfig(NSizeGrid=nrb, SubcarrierSpacing=scs_khz)
    bits = BITS_PER_SYMBOL[modulation]
    waveform = np.empty(0, complex)
    slot = 0
    while waveform.size < samples:
        grid = nrResourceGrid(carrier)
        data = rng.integers(0, 2, grid.size * bits)
        grid[:] = np.asarray(nrSymbolModulate(data, modulation)).reshape(grid.shape)
        carrier.NSlot = slot
        chunk, _ = nrOFDMModulate(carrier, grid, SampleRate=int(SAMPLE_RATE))
        waveform = np.concatenate([waveform, chunk])
        slot += 1
    waveform = waveform[:samples]
    if offset_mhz:
        n = np.arange(samples)
        waveform = waveform * np.exp(2j * np.pi * offset_mhz * 1e6 / SAMPLE_RATE * n)
    return waveform


def nr_waveform(samples, carriers=((100, 30, 0.0),), seed=1, modulation="256QAM"):
    """Sum of carriers given as (bandwidth MHz, SCS kHz, offset MHz), unit RMS."""
    total = np.zeros(samples, complex)
    for index, (bandwidth, scs, offset) in enumerate(carriers):
        part = nr_carrier(samples, bandwidth, scs, offset, seed + 7919 * index, modulation)
        total += part / np.sqrt(np.mean(np.abs(part) ** 2))
    return total / np.sqrt(np.mean(np.abs(total) ** 2))


def tone_comb(samples, tones, amplitude, low_mhz, high_mhz, seed):
    """Tones of one amplitude and random phase on the DFT bins nearest an even
    spread from low_mhz to high_mhz, so that the block repeats."""
    rng = np.random.default_rng(seed)
    bins = np.round(np.linspace(low_mhz, high_mhz, tones) * 1e6 / SAMPLE_RATE * samples).astype(int)
    if np.unique(bins).size != tones:
        raise ValueError("two tones fall on one bin")
    phases = rng.uniform(0.0, 2 * np.pi, tones)
    n = np.arange(samples)
    return amplitude * np.exp(1j * (2 * np.pi * np.outer(n, bins) / samples + phases)).sum(axis=1)


def clip_to_crest(x, rms, crest_db, rounds=8):
    """Scale to an RMS (full scale 1.0) and clip the magnitude for a crest factor near crest_db."""
    y = x / np.sqrt(np.mean(np.abs(x) ** 2))
    threshold = 10 ** (crest_db / 20)

    # clipping lowers the RMS, so clip and rescale until the ratio settles
    for _ in range(rounds):
        magnitude = np.abs(y)
        over = magnitude > threshold
        y[over] *= threshold / magnitude[over]
        y /= np.sqrt(np.mean(np.abs(y) ** 2))
    return y * rms


def crest_factor_db(x):
    power = np.abs(x) ** 2
    return 10 * np.log10(power.max() / power.mean())


def quantize(x):
    """Q1.15 codes with saturation, as two int arrays (I, Q)."""
    i = np.clip(np.round(x.real * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    q = np.clip(np.round(x.imag * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return i, q


def pack_pairs(i, q):
    """64-bit pair words, lane 1 in the upper half, I above Q in each lane."""
    if i.size % 2:
        raise ValueError("a pair stream needs an even number of samples")
    lanes = ((i & 0xFFFF) << 16) | (q & 0xFFFF)
    return [(int(lanes[2 * p + 1]) << 32) | int(lanes[2 * p]) for p in range(i.size // 2)]


def write_pairs(path, i, q):
    with open(path, "w") as handle:
        for word in pack_pairs(i, q):
            handle.write(f"{word:016x}\n")


def read_pairs(path):
    """Inverse of write_pairs, returns (I, Q) int arrays."""
    words = [int(line, 16) for line in open(path) if line.strip()]
    lanes = []
    for word in words:
        lanes += [word & 0xFFFFFFFF, word >> 32]
    lanes = np.array(lanes, dtype=np.int64)
    i = ((lanes >> 16) ^ 0x8000) - 0x8000
    q = ((lanes & 0xFFFF) ^ 0x8000) - 0x8000
    return i, q


def parse_carriers(text):
    carriers = []
    for item in text.split(","):
        fields = item.split(":")
        bandwidth, scs = int(fields[0]), int(fields[1])
        offset = float(fields[2]) if len(fields) > 2 else 0.0
        carriers.append((bandwidth, scs, offset))
    return tuple(carriers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="pair file, one 64-bit hex word a line")
    parser.add_argument("--samples", type=int, default=8192)
    parser.add_argument("--carriers", default="100:30", help="bandwidth:scs[:offset MHz], comma separated")
    parser.add_argument("--rms-dbfs", type=float, default=-12.0)
    parser.add_argument("--crest-db", type=float, default=8.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--modulation", default="256QAM", choices=sorted(BITS_PER_SYMBOL))
    args = parser.parse_args()

    x = nr_waveform(args.samples, parse_carriers(args.carriers), args.seed, args.modulation)
    x = clip_to_crest(x, 10 ** (args.rms_dbfs / 20), args.crest_db)
    i, q = quantize(x)
    write_pairs(args.out, i, q)
    codes = (i + 1j * q) / FULL_SCALE
    rms = 20 * np.log10(np.sqrt(np.mean(np.abs(codes) ** 2)))
    print(f"{args.out}: {args.samples} samples, {rms:.2f} dBFS RMS, crest factor {crest_factor_db(codes):.2f} dB")


if __name__ == "__main__":
    main()
