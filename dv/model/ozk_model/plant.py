#!/usr/bin/env python3
"""Python mirror of the testbench plant: the PA of every chain and the ORx."""
import argparse
import sys

import numpy as np

FRAC_HALF = 12
GOLDEN = 0x9E3779B97F4A7C15


def mix64(z):
    """splitmix64 finalizer on a uint64 array."""
    z = np.asarray(z, dtype=np.uint64)
    with np.errstate(over="ignore"):
        z = (z ^ (z >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
        z = (z ^ (z >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
    return z ^ (z >> np.uint64(31))


def uniform(seed, index):
    """(0, 1] from a seed and a sample counter, as the testbench draws it."""
    index = np.asarray(index, dtype=np.uint64)
    with np.errstate(over="ignore"):
        z = mix64(np.uint64(seed) + (index + np.uint64(1)) * np.uint64(GOLDEN))
    return ((z >> np.uint64(11)).astype(np.float64) + 1.0) / 9007199254740992.0


def gaussian(seed, index):
    """Complex unit-variance-per-component Gaussian per sample index."""
    index = np.asarray(index, dtype=np.uint64)
    radius = np.sqrt(-2.0 * np.log(uniform(seed, 2 * index)))
    angle = 2.0 * np.pi * uniform(seed, 2 * index + np.uint64(1))
    return radius * np.cos(angle) + 1j * radius * np.sin(angle)


class PowerAmplifier:
    """Wiener-Hammerstein PA with Rapp AM/AM, Saleh AM/PM and thermal drift.

    With polynomial set to (a1, a2, b0, b1) the PA is the memory polynomial
    x(n) (1 + a1 |x(n)|^2 + a2 |x(n)|^4) + x(n-1) (b0 + b1 |x(n-1)|^2) instead,
    followed by the same drift.
    """

    def __init__(self):
        self.gain = 1.0
        self.saturation = 0.8
        self.smoothness = 2.0
        self.pm_alpha = 0.8
        self.pm_beta = 2.0
        self.in_taps = np.array([1.0, 0.12 - 0.05j, 0.02 + 0.03j, 0.0])
        self.out_taps = np.array([1.0, -0.06 + 0.04j, 0.0, 0.0])
        self.drift_gain_db = 0.0
        self.drift_phase_deg = 0.0
        self.drift_gain_target = 0.0
        self.drift_phase_target = 0.0
        self.drift_rate = 0.0
        self.polynomial = None
        self.clear()

    def clear(self):
        self.x_history = np.zeros(len(self.in_taps) - 1, complex)
        self.w_history = np.zeros(len(self.out_taps) - 1, complex)

    def drift(self, gain_db, phase_deg, tau_samples):
        self.drift_gain_target = gain_db
        self.drift_phase_target = phase_deg
        self.drift_rate = 1.0 / tau_samples if tau_samples > 1.0 else 1.0

    def step(self, gain_db, phase_deg):
        self.drift_gain_db = self.drift_gain_target = gain_db
        self.drift_phase_deg = self.drift_phase_target = phase_deg

    def static(self, v):
        """Memoryless AM/AM and AM/PM on the filtered input."""
        r = np.abs(v)
        safe = np.where(r > 0, r, 1.0)
        p2 = 2.0 * self.smoothness
        a = self.gain * r / (1.0 + (self.gain * r / self.saturation) ** p2) ** (1.0 / p2)
        phi = self.pm_alpha * r * r / (1.0 + self.pm_beta * r * r)
        return np.where(r > 0, a / safe * v * np.exp(1j * phi), 0.0)

    def small_signal_gain(self):
        return self.gain * self.in_taps.sum() * self.out_taps.sum()

    def process(self, x):
        """PA output for a block of samples, keeping filter and drift state."""
        x = np.asarray(x, complex)
        count = x.size
        taps = len(self.in_taps)
        extended = np.concatenate([self.x_history, x])
        self.x_history = extended[-(taps - 1):]
        if self.polynomial is not None:
            a1, a2, b0, b1 = self.polynomial
            previous = extended[taps - 2:taps - 2 + count]
            p0 = np.abs(x) ** 2
            z = x * (1 + a1 * p0 + a2 * p0 * p0) + previous * (b0 + b1 * np.abs(previous) ** 2)
        else:
            v = sum(self.in_taps[k] * extended[taps - 1 - k:taps - 1 - k + count] for k in range(taps))
            w = self.static(v)
            extended = np.concatenate([self.w_history, w])
            z = sum(self.out_taps[k] * extended[taps - 1 - k:taps - 1 - k + count] for k in range(taps))
            self.w_history = extended[-(taps - 1):]

        gain_db = np.empty(count)
        phase_deg = np.empty(count)
        a = self.drift_rate
        g, p = self.drift_gain_db, self.drift_phase_deg
        for n in range(count):
            g = (1.0 - a) * g + a * self.drift_gain_target
            p = (1.0 - a) * p + a * self.drift_phase_target
            gain_db[n] = g
            phase_deg[n] = p
        self.drift_gain_db, self.drift_phase_deg = g, p
        return 10.0 ** (gain_db / 20.0) * np.exp(1j * np.deg2rad(phase_deg)) * z



def amplifier(memory):
    """The testbench PA, or the same PA without its memory taps."""
    pa = PowerAmplifier()
    if not memory:
        pa.in_taps = np.array([1, 0, 0, 0], complex)
        pa.out_taps = np.array([1, 0, 0, 0], complex)
    return pa

def fractional_taps(mu, half=FRAC_HALF):
    """Blackman-Harris windowed sinc at offsets -half+1 to half, unit DC gain."""
    t = np.arange(-half + 1, half + 1) - mu
    window = (0.35875 + 0.48829 * np.cos(np.pi * t / half) + 0.14128 * np.cos(2 * np.pi * t / half)
              + 0.01168 * np.cos(3 * np.pi * t / half))
    window = np.where(np.abs(t) < half, window, 0.0)
    taps = np.sinc(t) * window
    return taps / taps.sum()


class ObservationReceiver:
    """ORx over the PA outputs: delay, fraction, gain, noise, ADC."""

    def __init__(self, width=14):
        self.width = width
        self.delay = 40
        self.frac = 0.0
        self.gain = 1.0
        self.phase_deg = 0.0
        self.snr_db = 40.0
        self.signal_rms = 0.25
        self.seed = 1
        self.blank_gain = 0.0

    def analog(self, history, index, delay, frac):
        """Delayed PA output at sample index from one chain's history."""
        taps = fractional_taps(frac)
        offsets = np.arange(-FRAC_HALF + 1, FRAC_HALF + 1)
        at = index[:, None] - delay - offsets[None, :]
        values = np.where(at >= 0, history[np.clip(at, 0, None)], 0.0)
        return values @ taps

    def adc(self, s, index, blanked=None):
        rotation = self.gain * np.exp(1j * np.deg2rad(self.phase_deg))
        if blanked is not None:
            rotation = np.where(blanked, rotation * self.blank_gain, rotation)
        t = s * rotation
        if self.snr_db < 200.0:
            sigma = self.signal_rms / np.sqrt(2.0 * 10 ** (self.snr_db / 10))
            t = t + sigma * gaussian(self.seed, index)
        return quantize(t, self.width)


def quantize(t, width):
    """Codes (I, Q) rounded half up and saturated, and the overrange flag."""
    full = float(1 << (width - 1))
    code_i = np.floor(t.real * full + 0.5)
    code_q = np.floor(t.imag * full + 0.5)
    over = (code_i > full - 1) | (code_i < -full) | (code_q > full - 1) | (code_q < -full)
    return (np.clip(code_i, -full, full - 1).astype(np.int64),
            np.clip(code_q, -full, full - 1).astype(np.int64), over)


def read_log(path):
    """Parameters, commands and per-clock rows of a plant log."""
    params, commands, rows, end = {}, [], [], None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "end":
            end = int(fields[1])
        elif fields[0] == "param":
            params[fields[1]] = [float(v) for v in fields[2:]]
        elif fields[0] == "clk":
            rows.append([float(v) for v in fields[1:]])
        else:
            commands.append((fields[0], int(fields[1]), [float(v) for v in fields[2:]]))
    if end is None or end != len(rows):
        raise ValueError("plant log is incomplete")
    return params, commands, np.array(rows)


def configure(params):
    chains = int(params["chains"][0])
    pas = []
    for _ in range(chains):
        pa = PowerAmplifier()
        pa.gain = params["pa_gain"][0]
        pa.saturation = params["pa_saturation"][0]
        pa.smoothness = params["pa_smoothness"][0]
        pa.pm_alpha = params["pa_pm_alpha"][0]
        pa.pm_beta = params["pa_pm_beta"][0]
        pa.in_taps = np.array([complex(*params[f"pa_in_{k}"]) for k in range(4)])
        pa.out_taps = np.array([complex(*params[f"pa_out_{k}"]) for k in range(4)])
        if params.get("pa_polynomial", [0])[0]:
            values = params["pa_polynomial"][1:]
            pa.polynomial = [complex(values[2 * k], values[2 * k + 1]) for k in range(4)]
        pa.clear()
        pas.append(pa)
    orx = ObservationReceiver(int(params["orx_width"][0]))
    orx.delay = int(params["orx_delay"][0])
    orx.frac = params["orx_frac"][0]
    orx.gain = params["orx_gain"][0]
    orx.phase_deg = params["orx_phase_deg"][0]
    orx.snr_db = params["orx_snr_db"][0]
    orx.signal_rms = params["orx_signal_rms"][0]
    orx.seed = int(params["orx_seed"][0])
    return chains, pas, orx


def replay(path):
    """Recomputes a plant log; returns the logged and mirrored streams."""
    params, commands, rows = read_log(path)
    chains, pas, orx = configure(params)
    periods = rows[:, 0].astype(np.int64)
    if periods[0] != 1 or np.any(np.diff(periods) != 1):
        raise ValueError("plant log must start at clock 1 without gaps")
    clocks = len(rows)
    columns = 2

    # per chain and lane: DAC I, DAC Q, PA re, PA im
    dac = np.zeros((chains, 2 * clocks), complex)
    pa_logged = np.zeros((chains, 2 * clocks), complex)
    for c in range(chains):
        for lane in range(2):
            base = columns + 8 * c + 4 * lane
            dac[c, lane::2] = (rows[:, base] + 1j * rows[:, base + 1]) / 32768.0
            pa_logged[c, lane::2] = rows[:, base + 2] + 1j * rows[:, base + 3]
    tail = columns + 8 * chains
    valid = rows[:, tail].astype(bool)
    codes_logged = np.zeros((2 * clocks, 2), np.int64)
    over_logged = np.zeros(2 * clocks, bool)
    for lane in range(2):
        codes_logged[lane::2, 0] = rows[:, tail + 1 + 3 * lane]
        codes_logged[lane::2, 1] = rows[:, tail + 2 + 3 * lane]
        over_logged[lane::2] = rows[:, tail + 3 + 3 * lane].astype(bool)
    sel = np.repeat(rows[:, 1].astype(np.int64), 2)

    # PA, split at every drift or step command; a command logged in clock P
    # acts from the samples of clock P + 1 on
    pa_mirror = np.zeros_like(pa_logged)
    bounds = sorted({0, 2 * clocks} | {2 * min(p, clocks) for kind, p, _ in commands if kind in ("drift", "step")})
    for start, stop in zip(bounds[:-1], bounds[1:]):
        for kind, period, values in commands:
            if 2 * period == start and kind == "drift":
                pas[int(values[0])].drift(values[1], values[2], values[3])
            if 2 * period == start and kind == "step":
                pas[int(values[0])].step(values[1], values[2])
        for c in range(chains):
            pa_mirror[c, start:stop] = pas[c].process(dac[c, start:stop])

    # ORx sample n of clock P is 2P + lane, and reads PA sample index m
    index = np.arange(2 * clocks, dtype=np.int64) + 2
    delay = np.full(2 * clocks, orx.delay)
    blanked = np.zeros(2 * clocks, bool)
    for kind, period, values in commands:
        first = 2 * period
        if kind == "slip":
            delay[first:] = int(values[0])
        if kind == "blank":
            blanked[first:] = bool(values[0])
    analog = np.zeros(2 * clocks, complex)
    for c in range(chains):
        chosen = sel == c
        if not chosen.any():
            continue
        for d in np.unique(delay[chosen]):
            part = chosen & (delay == d)
            analog[part] = orx.analog(pa_mirror[c], index[part], d, orx.frac)
    code_i, code_q, over = orx.adc(analog, index.astype(np.uint64), blanked)
    return {
        "params": params, "orx": orx, "pas": pas, "valid": valid, "sel": sel, "delay": delay,
        "blanked": blanked, "index": index, "pa_logged": pa_logged, "pa_mirror": pa_mirror,
        "codes_logged": codes_logged, "over_logged": over_logged,
        "codes_mirror": np.stack([code_i, code_q], 1), "over_mirror": over, "analog": analog,
    }


def ideal_delay(x, delay):
    """Band-limited delay of a whole block through the FFT, for reference."""
    n = x.size
    f = np.fft.fftfreq(n)
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * f * delay))


def check(path):
    """Compares a testbench plant log with this mirror; returns figures and failures."""
    r = replay(path)
    failures = []

    # PA arithmetic, every chain
    scale = np.sqrt(np.mean(np.abs(r["pa_mirror"]) ** 2))
    pa_error = np.max(np.abs(r["pa_logged"] - r["pa_mirror"])) / scale
    if not pa_error < 1e-9:
        failures.append(f"PA output differs by {pa_error:.2e} of its RMS")

    # ADC codes, allowing a rare 1 LSB flip where double rounding differs
    difference = np.abs(r["codes_logged"] - r["codes_mirror"]).max(axis=1)
    flipped = np.count_nonzero(difference)
    if difference.max() > 1 or flipped > 0.001 * difference.size:
        failures.append(f"{flipped} ORx samples differ, by up to {difference.max()} LSB")
    over_mismatch = np.count_nonzero((r["over_logged"] != r["over_mirror"]) & (difference == 0))
    if over_mismatch:
        failures.append(f"{over_mismatch} overrange flags differ")

    # interpolator against an ideal delay, noiseless, on the longest stretch
    # of one chain with a steady delay
    orx = r["orx"]
    steady = (r["sel"] == r["sel"][0]) & (r["delay"] == r["delay"][0])
    stretch = int(np.argmin(steady)) if not steady.all() else steady.size - 2
    chain = int(r["sel"][0])
    history = r["pa_mirror"][chain]
    samples = np.arange(stretch, dtype=np.int64) + 2
    interpolated = orx.analog(history, samples, orx.delay, orx.frac)
    reference = ideal_delay(history, orx.delay + orx.frac)[samples]
    trim = slice(2048, stretch - 256)
    frac_db = 10 * np.log10(np.mean(np.abs(interpolated[trim] - reference[trim]) ** 2)
                            / np.mean(np.abs(reference[trim]) ** 2))
    if not frac_db < -60.0:
        failures.append(f"fractional delay error {frac_db:.1f} dB, needs below -60 dB")

    # noise from the logged codes against the noiseless mirror
    clean = ~r["over_logged"] & ~r["blanked"]
    rotation = orx.gain * np.exp(1j * np.deg2rad(orx.phase_deg))
    full = float(1 << (orx.width - 1))
    logged = (r["codes_logged"][:, 0] + 1j * r["codes_logged"][:, 1]) / full
    noise = logged[clean] - r["analog"][clean] * rotation
    expected = 2 * (orx.signal_rms / np.sqrt(2 * 10 ** (orx.snr_db / 10))) ** 2 + 2 / (12 * full ** 2)
    noise_db = 10 * np.log10(np.mean(np.abs(noise) ** 2) / expected)
    if abs(noise_db) > 0.3:
        failures.append(f"ORx noise power {noise_db:+.2f} dB off the programmed SNR")

    overrange = int(np.count_nonzero(r["over_logged"]))
    figures = (f"PA max error {pa_error:.1e} of RMS, {flipped} of {difference.size} ORx samples differ, "
               f"fractional delay {frac_db:.1f} dB, noise {noise_db:+.2f} dB from the programmed SNR, "
               f"{overrange} overrange samples")
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="plant log written by the top-level testbench")
    parser.add_argument("--name", default="top_plant")
    args = parser.parse_args()
    try:
        figures, failures = check(args.log)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {args.name}: cannot check {args.log}: {error}")
        return 1
    for failure in failures:
        print(f"error: {failure}")
    print(f"{'FAIL' if failures else 'PASS'} {args.name}: {figures}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
