import numpy as np

from ozk_model import gmp
from ozk_model.actuator import Stimulus, simulate
from ozk_model.constants import (
    DRAIN_CLOCKS,
    FULL_SCALE,
    LUT_NODES,
    MAX_TAP,
    SAMPLE_MAX,
    SAMPLE_MIN,
    SEL_BANK0,
    SEL_BANK1,
    SEL_BYPASS,
)

try:
    from ozk_model import waveform
except ImportError:
    waveform = None


def quantize(x):
    i = np.clip(np.round(x.real * FULL_SCALE), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    q = np.clip(np.round(x.imag * FULL_SCALE), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    return i, q


def gaussian(rng, samples, rms_dbfs):
    x = (rng.standard_normal(samples) + 1j * rng.standard_normal(samples)) / np.sqrt(2)
    return x * 10 ** (rms_dbfs / 20)


def nr_signal(samples, rms_dbfs, seed, crest_db=8.0):
    if waveform is None:
        raise RuntimeError("ozk_model.waveform is not available")
    x = waveform.nr_waveform(samples, ((100, 30, 0.0),), seed=seed)
    return waveform.clip_to_crest(x, 10 ** (rms_dbfs / 20), crest_db)


def to_pairs(x):
    i, q = quantize(x)
    pairs = np.zeros((len(x) // 2, 2, 2), np.int64)
    pairs[:, :, 0] = i[:2 * len(pairs)].reshape(-1, 2)
    pairs[:, :, 1] = q[:2 * len(pairs)].reshape(-1, 2)
    return pairs


def dpd_luts(rng, branches, memory=0.08):
    """Q3.13 tables of an expanding main branch and weaker memory branches."""
    poly = np.zeros((branches, 4), np.complex128)
    poly[0] = [1.0 + 0.05 * rng.standard_normal(),
               0.35 * np.exp(0.6j * rng.standard_normal()),
               0.25 * np.exp(0.6j * rng.standard_normal()),
               0.1 * np.exp(1j * rng.uniform(0, 2 * np.pi))]
    for k in range(1, branches):
        poly[k] = memory * (rng.standard_normal(4) + 1j * rng.standard_normal(4)) / np.arange(1, 5)
    table, _ = gmp.lut_float64(poly)
    return table


def strong_luts(rng, branches):
    """Every branch carries a distinct, clearly visible gain curve."""
    poly = np.zeros((branches, 3), np.complex128)
    for k in range(branches):
        poly[k] = [0.3 * np.exp(2j * np.pi * k / branches) * (1 + 0.2 * rng.standard_normal()),
                   0.4 * np.exp(1j * rng.uniform(0, 2 * np.pi)),
                   0.2 * np.exp(1j * rng.uniform(0, 2 * np.pi))]
    table, _ = gmp.lut_float64(poly)
    return table


def random_luts(rng, branches, span=32767):
    return rng.integers(-span - 1, span + 1, size=(branches, LUT_NODES, 2))


def random_taps(rng, branches):
    delay = np.zeros(branches, np.int64)
    lag = np.zeros(branches, np.int64)
    for k in range(1, branches):
        delay[k] = rng.integers(0, MAX_TAP + 1)
        lag[k] = rng.integers(0, MAX_TAP - delay[k] + 1)
    return delay, lag


class Plan:
    """Per-clock stimulus built from traffic and timed control events."""

    def __init__(self, clocks, branches, seed):
        self.stim = Stimulus(clocks=clocks, branches=branches)
        self.rng = np.random.default_rng(seed)
        self.clocks = clocks
        self.branches = branches

    def traffic(self, pairs, start=0, stop=None, valid_prob=1.0, slot_period=64, slot_noise=0.0):
        """Fill traffic from start to stop; every slot_period-th valid pair starts a slot."""
        stim = self.stim
        stop = self.clocks if stop is None else stop
        count = stop - start
        stim.pair[start:stop] = pairs[np.arange(count) % len(pairs)]
        valid = self.rng.random(count) < valid_prob
        stim.valid[start:stop] = valid
        order = np.cumsum(valid) - 1
        slot = valid & (order % slot_period == 0) if slot_period else np.zeros(count, bool)
        noise = (~valid) & (self.rng.random(count) < slot_noise)
        stim.slot[start:stop] = slot | noise

    def playback(self, pairs, start, stop, period):
        stim = self.stim
        count = stop - start
        index = np.arange(count) % len(pairs)
        stim.src_play[start:stop] = 1
        stim.play_valid[start:stop] = 1
        stim.play_pair[start:stop] = pairs[index]
        stim.play_first[start:stop] = (np.arange(count) % period) == 0

    def reset(self, start, length, quiet=True):
        """Reset for length clocks; a quiet reset also holds the inputs invalid."""
        stim = self.stim
        stim.rst_n[start:start + length] = 0
        if quiet:
            for name in ("valid", "slot", "play_valid", "play_first"):
                getattr(stim, name)[start:start + length] = 0

    def load(self, start, bank, table, gap_prob=0.0):
        """Shadow-write a bank entry by entry, returning the clock after the last write."""
        stim = self.stim
        t = start
        for branch in range(self.branches):
            for node in range(LUT_NODES):
                while gap_prob and self.rng.random() < gap_prob:
                    t += 1
                stim.wr_valid[t] = 1
                stim.wr_bank[t] = bank
                stim.wr_branch[t] = branch
                stim.wr_node[t] = node
                stim.wr_i[t] = table[branch, node, 0]
                stim.wr_q[t] = table[branch, node, 1]
                t += 1
        return t

    def arm(self, t, selection):
        self.stim.arm[t] = 1
        self.stim.arm_sel[t] = selection

    def taps(self, start, delay, lag):
        self.stim.delay[start:] = delay
        self.stim.lag[start:] = lag

    def strobe_lines(self):
        stim = self.stim
        play = stim.src_play.astype(bool)
        valid = np.where(play, stim.play_valid, stim.valid).astype(bool)
        first = np.where(play, stim.play_first, stim.slot).astype(bool)
        return np.nonzero(valid & first & stim.rst_n.astype(bool))[0]

    def flip_line(self, arm_line):
        """Line of the flip that an arm raised on arm_line causes, from the strobes and timeout."""
        strobes = self.strobe_lines()
        later = strobes[strobes > arm_line]
        timeout = int(self.stim.timeout[arm_line])
        candidate = int(later[0]) if len(later) else self.clocks
        if timeout:
            candidate = min(candidate, arm_line + timeout + 1)
        return candidate

    def swap(self, t, selection, settle=DRAIN_CLOCKS + 8):
        """Arm on line t and return the first line after the flip has drained."""
        self.arm(t, selection)
        return self.flip_line(t) + settle


def pick_limit(plan, fraction=1e-3):
    """Peak limit that about the given fraction of output samples exceeds."""
    expected = simulate(plan.stim)
    keep = expected.accepted & (expected.tag != SEL_BYPASS)
    if not keep.any():
        keep = expected.accepted
    keep = np.repeat(keep, 2)
    magnitude = np.hypot(expected.pre_i, expected.pre_q)[keep]
    if not len(magnitude):
        return SAMPLE_MAX
    return int(np.quantile(magnitude, 1 - fraction))


def scenario_bitexact(seed, drive_dbfs, branches=12, source="gauss", luts="dpd",
                      valid_prob=1.0, clocks=40000):
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    samples = 2 * clocks
    if source == "nr":
        x = nr_signal(samples, drive_dbfs, seed)
    else:
        x = gaussian(rng, samples, drive_dbfs)
    plan.traffic(to_pairs(x), valid_prob=valid_prob, slot_period=int(rng.integers(16, 80)),
                 slot_noise=0.01)
    plan.reset(0, 8)
    delay, lag = random_taps(rng, branches)
    plan.taps(0, delay, lag)

    tables = []
    for _ in range(2):
        tables.append(random_luts(rng, branches) if luts == "random" else dpd_luts(rng, branches))

    t = plan.load(10, 0, tables[0])
    t = plan.swap(t + 5, SEL_BANK0)
    t = plan.load(t + 200, 1, tables[1], gap_prob=0.2)
    t = plan.swap(t + 500, SEL_BANK1)
    t = plan.swap(t + 3000, SEL_BANK0)
    t = plan.swap(t + 3000, SEL_BYPASS)
    t = plan.swap(t + 2000, SEL_BANK1)
    while t + 6000 < clocks:
        target = [SEL_BANK0, SEL_BANK1][int(rng.integers(0, 2))]
        t = plan.swap(t + int(rng.integers(500, 4000)), target)
    plan.stim.limit[:] = pick_limit(plan)
    return plan.stim


def scenario_taps(seed, branches=12):
    combos = [(m, g) for m in range(MAX_TAP + 1) for g in range(MAX_TAP + 1 - m)]
    rng = np.random.default_rng(seed)
    rng.shuffle(combos)
    configs = []
    for start in range(0, len(combos), branches):
        chunk = combos[start:start + branches]
        while len(chunk) < branches:
            chunk.append(combos[int(rng.integers(0, len(combos)))])
        configs.append(chunk)
    configs.append([(MAX_TAP, 0)] * branches)
    configs.append([(0, MAX_TAP)] * branches)
    configs.append([(k % (MAX_TAP + 1), MAX_TAP - k % (MAX_TAP + 1)) for k in range(branches)])

    period = 1200
    clocks = 1000 + branches * LUT_NODES + period * len(configs)
    plan = Plan(clocks, branches, seed)
    plan.traffic(to_pairs(gaussian(plan.rng, 2 * clocks, -18.0)), slot_period=4)
    plan.reset(0, 6)
    t = plan.load(8, 0, strong_luts(plan.rng, branches))
    for chunk in configs:
        delay = np.array([m for m, _ in chunk])
        lag = np.array([g for _, g in chunk])
        plan.taps(t, delay, lag)
        t = plan.swap(t + 20, SEL_BANK0, settle=600)
        t = plan.swap(t, SEL_BYPASS)
    plan.stim.limit[:] = 65535
    return plan.stim


def scenario_swap(seed, branches=12, period=8):
    clocks = 30000
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    plan.traffic(to_pairs(gaussian(rng, 2 * clocks, -14.0)), valid_prob=0.9,
                 slot_period=period, slot_noise=0.05)
    plan.reset(0, 4)
    plan.taps(0, *random_taps(rng, branches))
    t = plan.load(6, 0, dpd_luts(rng, branches))
    t = plan.load(t, 1, dpd_luts(rng, branches, memory=0.2))
    current = SEL_BYPASS

    # arm at every phase relative to the next strobe, including the strobe clock itself
    strobes = plan.strobe_lines()
    for repeat in range(3):
        for phase in range(0, 2 * period + 2):
            later = strobes[strobes > t + 2 * period + 4]
            arm_line = int(later[0]) - phase
            choices = [s for s in (SEL_BYPASS, SEL_BANK0, SEL_BANK1) if s != current]
            current = choices[int(rng.integers(0, len(choices)))]
            settle = int(rng.integers(1, DRAIN_CLOCKS + 10))
            t = plan.swap(arm_line, current, settle=settle)

    # strobe timeout: off, short, and a strobe on either side of the expiry
    def quiet(start, stop):
        plan.stim.slot[start:stop] = 0

    for timeout, strobe_after in ((0, 300), (5, None), (7, 7), (7, 8), (7, 9), (1, None),
                                  (3, 1), (12, None)):
        start = t + 10
        quiet(start, start + 400)
        arm_line = start + 20
        plan.stim.timeout[start:start + 400] = timeout
        if strobe_after is not None:
            plan.stim.valid[arm_line + strobe_after] = 1
            plan.stim.slot[arm_line + strobe_after] = 1
        choices = [s for s in (SEL_BYPASS, SEL_BANK0, SEL_BANK1) if s != current]
        current = choices[int(rng.integers(0, len(choices)))]
        t = plan.swap(arm_line, current, settle=60)
        t = max(t, start + 400)

    # a second arm while one is pending replaces it and restarts the timeout
    for timeout, gap, strobe_after in ((0, 1, 40), (0, 3, 40), (10, 6, None), (10, 9, 5),
                                       (4, 4, None)):
        start = t + 10
        quiet(start, start + 300)
        plan.stim.timeout[start:start + 300] = timeout
        first_line = start + 20
        second_line = first_line + gap
        if strobe_after is not None:
            plan.stim.valid[second_line + strobe_after] = 1
            plan.stim.slot[second_line + strobe_after] = 1
        choices = [s for s in (SEL_BYPASS, SEL_BANK0, SEL_BANK1) if s != current]
        plan.arm(first_line, choices[0])
        current = choices[1]
        t = plan.swap(second_line, current, settle=60)
        t = max(t, start + 300)

    # random arms for the rest of the run
    plan.stim.timeout[t:] = int(rng.integers(20, 200))
    while t + 400 < clocks:
        choices = [s for s in (SEL_BYPASS, SEL_BANK0, SEL_BANK1) if s != current]
        current = choices[int(rng.integers(0, len(choices)))]
        t = plan.swap(t + int(rng.integers(1, 100)), current, settle=int(rng.integers(1, 50)))
    plan.stim.limit[:] = pick_limit(plan)
    return plan.stim


def scenario_limit(seed, branches=12):
    clocks = 40000
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    plan.traffic(to_pairs(gaussian(rng, 2 * clocks, -9.0)), valid_prob=0.95, slot_period=32)
    plan.reset(0, 4)
    plan.taps(0, *random_taps(rng, branches))
    t = plan.load(6, 0, dpd_luts(rng, branches))
    t = plan.swap(t, SEL_BANK0)

    base = pick_limit(plan, 0.01)
    limit = np.full(clocks, base, np.int64)
    t += 2000
    for drop in (base // 3, 1, 57, base // 10, 2000):
        limit[t:] -= drop
        t += int(rng.integers(300, 1500))
    limit[t:] = base
    t += 1000
    walk = base - np.cumsum(rng.integers(-300, 301, size=2000))
    limit[t:t + 2000] = np.clip(walk, 0, 65535)
    t += 2000
    limit[t:] = base
    t += 1000
    for value in (0, 1, 65535, 32768, base, 3):
        limit[t:t + 200] = value
        t += 200
    limit[t:] = base // 2
    t = plan.swap(t + 500, SEL_BYPASS)
    for value in (base // 3, base // 4, base):
        limit[t:] = value
        t += 700
    t = plan.swap(t, SEL_BANK0)
    steps = rng.integers(0, 2, size=clocks - t) * rng.integers(-3000, 3001, size=clocks - t)
    limit[t:] = np.clip(base + np.cumsum(steps * (rng.random(clocks - t) < 0.02)), 0, 65535)
    plan.stim.limit[:] = limit
    return plan.stim


def scenario_reset(seed, branches=12, quiet=False, shortest=1):
    clocks = 30000
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    plan.traffic(to_pairs(gaussian(rng, 2 * clocks, -12.0)), valid_prob=0.8, slot_period=24,
                 slot_noise=0.02)
    plan.taps(0, *random_taps(rng, branches))
    tables = [dpd_luts(rng, branches), dpd_luts(rng, branches)]
    t = 0
    for length, where in ((3, "plain"), (1, "traffic"), (2, "armed"), (1, "drain"),
                          (40, "traffic"), (1, "load"), (5, "traffic"), (1, "armed")):
        length = max(length, shortest)
        plan.reset(t, length, quiet=quiet)
        t += length
        plan.stim.valid[t] = 1
        t = plan.load(t + 2, 0, tables[0])
        t = plan.swap(t, SEL_BANK0)
        t += int(rng.integers(200, 2000))
        if where == "armed":
            plan.arm(t, SEL_BYPASS)
            t = plan.flip_line(t) - int(rng.integers(1, 4))
        elif where == "drain":
            t = plan.swap(t, SEL_BYPASS, settle=int(rng.integers(2, 20)))
        elif where == "load":
            t = plan.swap(t, SEL_BYPASS)
            plan.load(t, 1, tables[1])
            t += int(rng.integers(10, 500))
            plan.stim.wr_valid[t:] = 0
        elif where == "traffic":
            t += int(rng.integers(0, 64))
    plan.reset(t, 2, quiet=quiet)
    t += 2
    t = plan.load(t, 1, tables[1])
    plan.swap(t, SEL_BANK1)
    plan.stim.limit[:] = pick_limit(plan)
    return plan.stim


def scenario_playback(seed, branches=12):
    clocks = 20000
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    pairs = to_pairs(gaussian(rng, 2 * clocks, -13.0))
    plan.traffic(pairs, valid_prob=0.9, slot_period=40)
    plan.reset(0, 4)
    plan.taps(0, *random_taps(rng, branches))
    t = plan.load(6, 0, dpd_luts(rng, branches))
    t = plan.load(t, 1, dpd_luts(rng, branches))
    repetition = to_pairs(gaussian(rng, 2 * 512, -11.0))
    plan.playback(repetition, t + 100, t + 8000, 512)
    current = SEL_BYPASS
    t += 200
    while t < 8000 + 1800:
        current = SEL_BANK0 if current != SEL_BANK0 else SEL_BANK1
        t = plan.swap(t, current, settle=int(rng.integers(40, 900)))
    t = plan.swap(t, SEL_BYPASS)
    plan.playback(repetition[::-1], t + 50, t + 4000, 300)
    t = plan.swap(t + 100, SEL_BANK1)
    t = plan.swap(t + 300, SEL_BANK0)
    plan.stim.limit[:] = pick_limit(plan)
    return plan.stim


def scenario_lut_read(seed, branches=12):
    clocks = 10 * branches * LUT_NODES + 2000
    plan = Plan(clocks, branches, seed)
    rng = plan.rng
    plan.traffic(to_pairs(gaussian(rng, 2 * clocks, -15.0)), slot_period=16)
    plan.reset(0, 4)
    t = plan.load(6, 0, random_luts(rng, branches))
    t = plan.swap(t, SEL_BANK0)
    entries = branches * LUT_NODES
    order = rng.permutation(entries)
    stim = plan.stim
    lines = t + np.arange(entries)
    stim.rd_valid[lines] = 1
    stim.rd_bank[lines] = 0
    stim.rd_branch[lines] = order // LUT_NODES
    stim.rd_node[lines] = order % LUT_NODES
    t = plan.load(t + entries + 10, 1, random_luts(rng, branches))

    # bank 0 is live while bank 1 is read back entry by entry, with gaps between reads
    lines = t + 10 + 2 * np.arange(entries) + rng.integers(0, 2, size=entries)
    stim.rd_valid[lines] = 1
    stim.rd_bank[lines] = 1
    stim.rd_branch[lines] = np.arange(entries) // LUT_NODES
    stim.rd_node[lines] = np.arange(entries) % LUT_NODES
    t = int(lines[-1]) + 10

    # branches past the last one read zero
    for branch in range(branches, 16):
        stim.rd_valid[t] = 1
        stim.rd_bank[t] = branch & 1
        stim.rd_branch[t] = branch
        stim.rd_node[t] = int(rng.integers(0, LUT_NODES))
        t += 3

    # a read in the clock of a write to the same node returns the old value
    end = plan.load(t + 5, 1, random_luts(rng, branches))
    writes = np.nonzero(stim.wr_valid[t + 5:end])[0] + t + 5
    for line in writes[::7]:
        stim.rd_valid[line] = 1
        stim.rd_bank[line] = 1
        stim.rd_branch[line] = stim.wr_branch[line]
        stim.rd_node[line] = stim.wr_node[line]
    stim.limit[:] = 65535
    return stim


SCENARIOS = {
    "bitexact": scenario_bitexact,
    "taps": scenario_taps,
    "swap": scenario_swap,
    "limit": scenario_limit,
    "reset": scenario_reset,
    "playback": scenario_playback,
    "lut_read": scenario_lut_read,
}
