#!/usr/bin/env python3
"""Observation unit test against a Python model of the capture rules and the alignment."""
import argparse
import pathlib
import shutil
import subprocess
import sys

import numpy as np

SAMPLES_PER_WORD = 8
REF_W, PLAY_W, OBS_W = 16, 18, 20
MEM_WIDTH = {0: REF_W, 1: PLAY_W, 2: PLAY_W, 3: OBS_W, 4: OBS_W}
ORX_FULL = 8192
REF_FULL = 32768
GAIN_ONE = 1 << 18
GAP_CLOCKS = 16
DECIDE_DELAY = 12
READ_LATENCY = 2
BACKGROUND = {7, 8}
CAPTURE_CLIENTS = {1, 2}
ERR_CAP_REJECTS, ERR_CAP_WATCHDOG = 5, 6
OVERRANGE, GAP, BLANKING, SLIP = range(4)
SAMPLE_RATE = 614.4e6
BAND_EDGE = 100e6
ALIGN_LIMIT_DB = -50.0
COND_START_LATENCY = 56
SEARCH_SAMPLES = 1024
FARROW_OFFSETS = np.arange(-2, 4)

# slot owners: (memory, slot) -> set of (client, write)
SLOT_MAP = {}
for mem in range(5):
    for client in BACKGROUND:
        SLOT_MAP.setdefault((mem, 3), set()).update({(client, 0), (client, 1)})
SLOT_MAP[(0, 0)] = {(0, 0)}
SLOT_MAP[(0, 1)] = {(2, 1), (1, 1)}
SLOT_MAP[(0, 2)] = {(3, 0)}
for mem in (1, 2):
    SLOT_MAP[(mem, 0)] = {(0, 0)}
    SLOT_MAP[(mem, 1)] = {(4, 0)}
    SLOT_MAP[(mem, 2)] = {(6, 1)}
for mem in (3, 4):
    SLOT_MAP[(mem, 0)] = {(1, 0)}
    SLOT_MAP[(mem, 1)] = {(2, 1)}
    SLOT_MAP[(mem, 2)] = {(5, 0)}


FIGURES = {}


class Failure(Exception):
    pass


def check(condition, message):
    if not condition:
        raise Failure(message)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# signals

def band_limited(period, rng, level=0.3):
    """Periodic complex signal, flat over |f| <= BAND_EDGE, rms `level`."""
    spectrum = np.zeros(period, complex)
    bins = int(np.floor(BAND_EDGE / SAMPLE_RATE * period))
    index = np.r_[0:bins + 1, period - bins:period]
    spectrum[index] = rng.standard_normal(len(index)) + 1j * rng.standard_normal(len(index))
    signal = np.fft.ifft(spectrum)
    return signal * level / np.sqrt(np.mean(np.abs(signal) ** 2))


def delayed(signal, delay):
    """Periodic signal evaluated at n - delay, exact for a band-limited signal."""
    period = len(signal)
    freq = np.fft.fftfreq(period)
    return np.fft.ifft(np.fft.fft(signal) * np.exp(-2j * np.pi * freq * delay))


def quantize(values, full, bits):
    limit = (1 << (bits - 1)) - 1
    i = np.clip(np.round(values.real * full), -limit - 1, limit).astype(np.int64)
    q = np.clip(np.round(values.imag * full), -limit - 1, limit).astype(np.int64)
    return i, q


# stimulus

class Stimulus:
    def __init__(self, clocks):
        self.clocks = clocks
        self.play_valid = np.zeros(clocks, int)
        self.play_new = np.zeros(clocks, int)
        self.play_index = np.zeros(clocks, int)
        self.orx_valid = np.zeros(clocks, int)
        self.orx_over = np.zeros(clocks, int)
        self.orx = np.zeros((clocks, 2, 2), int)  # clock, lane, (I, Q)
        self.tap_valid = np.zeros(clocks, int)
        self.tap_slot = np.zeros(clocks, int)
        self.tap = np.zeros((clocks, 2, 2), int)
        # tap of the chain that is not captured
        self.other_valid = np.zeros(clocks, int)
        self.other_slot = np.zeros(clocks, int)
        self.other_tap = np.zeros((clocks, 2, 2), int)

    def write(self, path):
        lines = []
        mask14, mask16 = (1 << 14) - 1, (1 << 16) - 1
        for t in range(self.clocks):
            orx = 0
            for lane in (1, 0):
                orx = (orx << 14) | (int(self.orx[t, lane, 0]) & mask14)
                orx = (orx << 14) | (int(self.orx[t, lane, 1]) & mask14)
            tap = other = 0
            for lane in (1, 0):
                tap = (tap << 16) | (int(self.tap[t, lane, 0]) & mask16)
                tap = (tap << 16) | (int(self.tap[t, lane, 1]) & mask16)
                other = (other << 16) | (int(self.other_tap[t, lane, 0]) & mask16)
                other = (other << 16) | (int(self.other_tap[t, lane, 1]) & mask16)
            word = (int(self.other_valid[t]) << 205) | (int(self.other_slot[t]) << 204) | (other << 140) \
                | (int(self.play_valid[t]) << 139) | (int(self.play_new[t]) << 138) \
                | ((int(self.play_index[t]) & 0x1FFF) << 125) | (int(self.orx_valid[t]) << 124) \
                | ((int(self.orx_over[t]) & 3) << 122) | (orx << 66) | (int(self.tap_valid[t]) << 65) \
                | (int(self.tap_slot[t]) << 64) | tap
            lines.append(f"{word:052x}")
        pathlib.Path(path).write_text("\n".join(lines) + "\n")


STIMULUS_FIELDS = ("play_valid", "play_new", "play_index", "orx_valid", "orx_over", "orx", "tap_valid",
                   "tap_slot", "tap", "other_valid", "other_slot", "other_tap")


def pack_word(samples_i, samples_q, width):
    word = 0
    mask = (1 << width) - 1
    for s in reversed(range(SAMPLES_PER_WORD)):
        word = (word << (2 * width)) | ((int(samples_i[s]) & mask) << width) | (int(samples_q[s]) & mask)
    return word


def unpack_word(word, width):
    out_i, out_q = [], []
    for s in range(SAMPLES_PER_WORD):
        field = word >> (2 * width * s)
        out_i.append(signed(field >> width, width))
        out_q.append(signed(field, width))
    return out_i, out_q


def write_preload(path, entries):
    lines = [f"{(mem << 330) | (addr << 320) | data:084x}" for mem, addr, data in entries]
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


# simulation and logs

# folder of the coverage data, one file per run when set
COVERAGE = {"folder": None, "runs": 0}


def run_sim(sim, workdir, test, args):
    plusargs = [f"+dir={workdir}", f"+test={test}"] + [f"+{k}={v}" for k, v in args.items()]
    if COVERAGE["folder"]:
        COVERAGE["runs"] += 1
        plusargs.append(f"+verilator+coverage+file+{COVERAGE['folder']}/{workdir.name}_{COVERAGE['runs']}.dat")
    result = subprocess.run([sim] + plusargs, cwd=workdir, capture_output=True, text=True, timeout=1200)
    (workdir / "sim.log").write_text(result.stdout + result.stderr)
    check(result.returncode == 0, f"simulation exited with {result.returncode}, see {workdir}/sim.log")
    text = result.stdout + result.stderr
    check("Assertion failed" not in text and "%Error" not in text, f"assertion or error in {workdir}/sim.log")


def read_events(workdir):
    events = {"done": [], "fail": [], "decide": [], "first": [], "base": None, "end": None,
              "cond_start": None, "align_start": None, "align": [], "search": [], "again": None,
              "busy": [], "rep_idle": [], "sums": []}
    for line in (workdir / "events.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "sums":
            values = [int(fields[1])] + [signed(int(v, 16), 48) for v in fields[2:]]
        else:
            values = [int(v) for v in fields[1:]]
        if fields[0] in ("base", "cond_start", "align_start", "again"):
            events[fields[0]] = values[0]
        elif fields[0] == "end":
            events["end"] = values
        else:
            events[fields[0]].append(values)
    check(events["end"] is not None, "simulation did not reach its end")
    return events


def read_dump(workdir, words):
    memories = {mem: {} for mem in range(5)}
    for line in (workdir / "dump.txt").read_text().split("\n"):
        fields = line.split()
        if fields:
            memories[int(fields[0])][int(fields[1])] = int(fields[2], 16)
    for mem in range(5):
        check(len(memories[mem]) == words, f"dump of memory {mem} incomplete")
    return memories


def memory_samples(memories, mem, count):
    width = MEM_WIDTH[mem]
    out_i, out_q = [], []
    for word in range(count // SAMPLES_PER_WORD):
        i, q = unpack_word(memories[mem][word], width)
        out_i += i
        out_q += q
    return np.array(out_i), np.array(out_q)


def busy_at(workdir):
    """o_cap_busy on a clock, from its logged changes."""
    changes = []
    for line in (workdir / "events.txt").read_text().split("\n"):
        fields = line.split()
        if fields and fields[0] == "busy":
            changes.append((int(fields[1]), int(fields[2])))
        elif fields and fields[0] == "rep_idle":
            raise Failure(f"o_rep shows a pair at clock {fields[1]} while o_cap_busy is low")

    def busy(clock):
        value = 0
        for changed, level in changes:
            if changed > clock:
                break
            value = level
        return value
    return busy


def check_grants(workdir):
    """Slot map, one access per memory and clock, read latency and data, background wait,
    capture requests granted only while the capture is busy."""
    busy = busy_at(workdir)
    contents = {}
    pending_reads = {}
    first_request = {}
    per_clock = {}
    worst_wait = 0
    grants = reads = 0
    for line in (workdir / "grants.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        clock, client = int(fields[1]), int(fields[2])
        if kind == "Q":
            first_request[client] = clock
        elif kind == "G":
            slot, mem, write, addr = (int(v) for v in fields[3:7])
            grants += 1
            check(slot == clock % 4, f"slot counter {slot} at clock {clock}")
            check((client, write) in SLOT_MAP.get((mem, slot), set()),
                  f"client {client} {'write' if write else 'read'} of memory {mem} in slot {slot}")
            check((clock, mem) not in per_clock, f"two accesses to memory {mem} at clock {clock}")
            check(client not in CAPTURE_CLIENTS or busy(clock),
                  f"capture client {client} granted at clock {clock} while o_cap_busy is low")
            per_clock[(clock, mem)] = client
            if client in BACKGROUND and client in first_request:
                worst_wait = max(worst_wait, clock - first_request.pop(client))
            if write:
                contents[(mem, addr)] = int(fields[7], 16) & ((1 << (16 * MEM_WIDTH[mem])) - 1)
            else:
                pending_reads.setdefault(client, [])
                pending_reads[client].append((clock + READ_LATENCY, mem, addr, contents.get((mem, addr))))
        elif kind == "R":
            reads += 1
            check(pending_reads.get(client), f"rvalid without a read for client {client} at {clock}")
            due, mem, addr, expected = pending_reads[client].pop(0)
            check(due == clock, f"read data for client {client} at {clock}, expected at {due}")
            if expected is not None:
                check(int(fields[3], 16) == expected,
                      f"read data of memory {mem} word {addr} at clock {clock} differs from the last write")
    for client, queue in pending_reads.items():
        check(not queue, f"client {client} is missing read data")
    check(worst_wait <= 11, f"background wait of {worst_wait} clocks")
    FIGURES["worst background wait"] = max(FIGURES.get("worst background wait", 0), worst_wait)
    return grants, reads, worst_wait


# capture model

def age_at(stim, t):
    news = np.nonzero(stim.play_new[:t + 1])[0]
    return t - news[-1] if len(news) else 1 << 16


def model_averaged(stim, cap_at, n, l_reps, settle, limit, blank, reject_at, slip=None):
    """Capture rules of the averaged mode, on the stimulus clocks."""
    pairs = n // 2
    sums = np.zeros((n, 2), np.int64)
    counts = [0, 0, 0, 0]
    total = 0
    accepted = 0
    t = cap_at
    reps = []
    result = None
    while result is None:
        while t + pairs <= stim.clocks:
            if (stim.play_valid[t] and stim.play_index[t] % 8 == 0 and age_at(stim, t) >= settle):
                break
            t += 1
        if t + pairs > stim.clocks:
            return reps, sums, counts, None
        span = range(t, t + pairs)
        reasons = set()
        start_index = stim.play_index[t] % n
        power = []
        for k, clock in enumerate(span):
            if stim.orx_over[clock]:
                reasons.add(OVERRANGE)
            if (not stim.orx_valid[clock] or not stim.play_valid[clock] or (k and stim.play_new[clock])
                    or stim.play_index[clock] % n != (start_index + 2 * k) % n):
                reasons.add(GAP)
            power.append(np.sum(stim.orx[clock].astype(np.int64) ** 2))
        for block in range(0, pairs, 128):
            if sum(power[block:block + 128]) >> 8 < blank:
                reasons.add(BLANKING)
        last = t + pairs - 1
        decide = last + 1 + DECIDE_DELAY
        if reject_at is not None and reject_at <= decide and not any(
                r["decide"] >= reject_at for r in reps):
            reasons.add(SLIP)
        if slip is not None and slip(stim, t, start_index, sums, accepted):
            reasons.add(SLIP)
        rep = {"first": t, "last": last, "decide": decide, "start_index": start_index,
               "reasons": sorted(reasons)}
        reps.append(rep)
        if not reasons:
            for k, clock in enumerate(span):
                index = (start_index + 2 * k) % n
                sums[index] += stim.orx[clock, 0]
                sums[index + 1] += stim.orx[clock, 1]
            accepted += 1
            if accepted == l_reps:
                result = ("done", decide + 1)
        else:
            counts[min(reasons)] = min(counts[min(reasons)] + 1, 255)
            total += 1
            if total > limit:
                result = ("fail", decide + 2, ERR_CAP_REJECTS, int(np.argmax(counts)))
        t = last + 1 + GAP_CLOCKS
    return reps, sums, counts, result


def model_live_start(stim, cap_at, strobe):
    t = cap_at
    while not (stim.tap_valid[t] and (stim.tap_slot[t] or not strobe)):
        t += 1
    return t


def slip_measure(stim, t0, start_index, sums, ref, delay):
    """Lag powers |C(-1)|^2, |C(0)|^2, |C(1)|^2 and the two energies of a repetition.

    Words 1 to N/8 - 6 of the repetition take part with all eight ORx samples, each
    correlated with the window from one sample before the word to one sample after it. The
    window is REF(index - D) once D is known, else the committed sum cut to its top 16 bits."""
    corr, y_energy, w_energy = whole_word_sums(stim, t0, start_index, sums, ref, delay)
    return np.abs(corr) ** 2, y_energy, w_energy


def whole_word_sums(stim, t0, start_index, sums, ref, delay):
    return slip_sums(stim, t0, start_index, sums, ref, delay, range(8), len(sums) // SAMPLES_PER_WORD - 6)


def slip_sums(stim, t0, start_index, sums, ref, delay, positions, last_word):
    """C(-1), C(0), C(1) and the two energies over the given positions of words 1 to last_word."""
    n = len(sums)
    positions = np.asarray(positions)
    corr = np.zeros(3, complex)
    y_energy = w_energy = 0.0
    for word in range(1, last_word + 1):
        clock = t0 + 4 * word
        y = np.array([complex(*stim.orx[clock + j // 2, j % 2]) for j in range(8)])
        index = (start_index + 8 * word + np.arange(-1, 9)) % n
        if ref is None:
            w = (sums[index, 0] >> 4) + 1j * (sums[index, 1] >> 4)
        else:
            w = ref[(index - delay) % n]
        # w[j + 1] is the window at position j
        for k, lag in enumerate((-1, 0, 1)):
            corr[k] += np.sum(y[positions] * np.conj(w[positions + 1 - lag]))
        y_energy += np.sum(np.abs(y[positions]) ** 2)
        w_energy += np.sum(np.abs(w[positions + 1]) ** 2)
    return corr, y_energy, w_energy


def slip_rule(ref=None, delay=0, coherence=0x4000, pattern=(1.0, 1.0, 1.0), log=None):
    """Slip decision of a repetition, in floating point from the sample-level definition.

    With a log, the sums of every repetition are appended to it with the clock of its last
    pair on o_rep. The sums are integers well below 2^53, so they are exact."""
    def decide(stim, t0, start_index, sums, accepted):
        last = t0 + len(sums) // 2
        if ref is None and accepted == 0:
            if log is not None:
                log.append((last, np.zeros(3, complex), 0.0, 0.0))
            return False
        corr, y_energy, w_energy = whole_word_sums(stim, t0, start_index, sums, ref, delay)
        if log is not None:
            log.append((last, corr, y_energy, w_energy))
        power = np.abs(corr) ** 2
        if not max(power) > coherence / 32768 * y_energy * w_energy:
            return False
        early, center, late = power
        return bool(late ** 2 * pattern[0] > center ** 2 * pattern[2]
                    or early ** 2 * pattern[2] > center ** 2 * pattern[0])
    return decide


def check_slip_sums(events, base, log, label):
    """Slip sums of the unit on the last pair of every repetition, against the model exactly."""
    check(len(events["sums"]) == len(log), f"{label}: {len(events['sums'])} repetitions ended, model {len(log)}")
    for (clock, *values), (last, corr, y_energy, w_energy) in zip(events["sums"], log):
        expected = [int(part) for c in corr for part in (c.real, c.imag)] + [int(y_energy), int(w_energy)]
        check(clock - base == last and values == expected,
              f"{label}: slip sums {values} at clock {clock - base}, model {expected} at {last}")
    return len(log)


def live_samples(stim, t0, n, delay):
    """REF and OBS contents of a live shot from the sample-level definition."""
    x = np.zeros((stim.clocks * 2, 2), int)
    y = np.zeros((stim.clocks * 2, 2), int)
    for lane in (0, 1):
        x[lane::2] = stim.tap[:, lane] * stim.tap_valid[:, None]
        y[lane::2] = stim.orx[:, lane]
    ref = x[2 * t0:2 * t0 + n]
    obs = y[2 * t0 + delay:2 * t0 + delay + n]
    return ref, obs


# tests

def test_slots(sim, workdir, rng):
    run_sim(sim, workdir, "slots", {"random": 6000, "clocks": 0, "dump": 0})
    grants, reads, wait = check_grants(workdir)
    check(grants > 4000, f"only {grants} grants")
    return f"slots: {grants} grants, {reads} reads checked, worst background wait {wait}"


def playback_stimulus(stim, n, start, index0=0):
    for t in range(start, stim.clocks):
        stim.play_valid[t] = 1
        stim.play_index[t] = (index0 + 2 * (t - start)) % n
    stim.play_new[start] = 1


def orx_from_playback(stim, signal, gain, delay, rng, noise_lsb):
    """ORx sample at playback index i is gain * signal(i - delay) plus noise."""
    n = len(signal)
    plant = gain * delayed(signal, delay)
    for t in range(stim.clocks):
        if not stim.play_valid[t]:
            continue
        for lane in (0, 1):
            value = plant[(stim.play_index[t] + lane) % n]
            value += noise_lsb / ORX_FULL * (rng.standard_normal() + 1j * rng.standard_normal()) / np.sqrt(2)
            i, q = quantize(np.array([value]), ORX_FULL, 14)
            stim.orx[t, lane] = (i[0], q[0])
        stim.orx_valid[t] = 1


def compare_obs(memories, bank, sums, n, label):
    got_i, got_q = memory_samples(memories, 3 + bank, n)
    bad = np.nonzero((got_i != sums[:, 0]) | (got_q != sums[:, 1]))[0]
    check(len(bad) == 0, f"{label}: {len(bad)} OBS samples differ, first at index {bad[:4]}"
          f" got {got_i[bad[:1]]},{got_q[bad[:1]]} expected {sums[bad[:1]]}")


def test_averaged(sim, workdir, rng):
    """All four phases of the playback words against the slot counter."""
    for phase in range(4):
        sub = workdir / f"phase{phase}"
        sub.mkdir(parents=True, exist_ok=True)
        line = averaged_phase(sim, sub, rng, 5 + phase)
    return f"averaged, 4 slot phases: {line}"


def averaged_phase(sim, workdir, rng, play_start):
    log2_n, log2_l = 10, 2
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle, limit = 40, 8
    clocks = 7 * (n // 2 + GAP_CLOCKS) + 400
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=play_start, index0=0)
    signal = band_limited(n, rng)
    orx_from_playback(stim, signal, 0.7 * np.exp(0.4j), 9.25, rng, noise_lsb=3.0)
    cap_at = 20

    # faults placed by the model's schedule: rep 1 last pair overrange, rep 3 ORx gap,
    # slip reason before rep 4 decides, overrange inside gaps that must not count
    reps, _, _, _ = model_averaged(stim, cap_at, n, 99, settle, 255, 0, None)
    stim.orx_over[reps[1]["last"]] = 2
    stim.orx_valid[reps[3]["first"] + 77] = 0
    stim.orx_over[reps[0]["last"] + 1] = 1
    stim.orx_over[reps[2]["first"] - 1] = 3
    reject_at = reps[4]["first"] + 10
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, limit, 0, reject_at)
    check(result is not None and result[0] == "done", "model does not finish the capture")
    stim.write(workdir / "stim.hex")

    run_sim(sim, workdir, "averaged", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": limit, "blank": 0, "chain": 1,
        "reject_at": reject_at, "dump": n // 8})
    events = read_events(workdir)
    base = events["base"]
    firsts = [c - base for c, _ in events["first"]]
    check(firsts == [r["first"] + 1 for r in reps],
          f"repetition starts {firsts[:8]} expected {[r['first'] + 1 for r in reps][:8]}")
    decides = [d[0] - base for d in events["decide"]]
    check(decides == [r["decide"] for r in reps], f"decisions {decides} expected {[r['decide'] for r in reps]}")
    check(len(events["done"]) == 1 and not events["fail"], f"done {events['done']} fail {events['fail']}")
    check(events["done"][0][0] - base == result[1], f"done at {events['done'][0][0] - base}, expected {result[1]}")
    last = events["decide"][-1]
    check(last[1:5] == counts, f"reject counts {last[1:5]} expected {counts}")
    memories = read_dump(workdir, n // 8)
    bank = events["end"][1]
    check(bank == events["done"][0][1], "committed bank moved after done")
    compare_obs(memories, bank, sums, n, "averaged")
    grants, _, _ = check_grants(workdir)
    accepted = sum(1 for r in reps if not r["reasons"])
    return (f"N={n} L={l_reps}, {len(reps)} repetitions, {accepted} accepted, rejects {counts},"
            f" {n} sums exact")


def test_reject_limit(sim, workdir, rng):
    log2_n = 10
    n = 1 << log2_n
    settle, limit = 10, 2
    clocks = 5 * (n // 2 + GAP_CLOCKS) + 300
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=8)
    orx_from_playback(stim, band_limited(n, rng), 0.5, 3.0, rng, 1.0)
    for t in range(0, clocks, 97):
        stim.orx_over[t] = 1
    cap_at = 4
    reps, _, counts, result = model_averaged(stim, cap_at, n, 4, settle, limit, 0, None)
    check(result is not None and result[0] == "fail", "model expects no failure")
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "reject_limit", {
        "log2_n": log2_n, "log2_l": 2, "mode": 1, "clocks": clocks, "cap_at": cap_at, "settle": settle,
        "watchdog": 100000, "limit": limit, "blank": 0, "dump": 0})
    events = read_events(workdir)
    base = events["base"]
    check(not events["done"] and len(events["fail"]) == 1, f"done {events['done']} fail {events['fail']}")
    clock, err, reason = events["fail"][0]
    check((clock - base, err, reason) == result[1:], f"fail {(clock - base, err, reason)} expected {result[1:]}")
    check_grants(workdir)
    return f"reject limit: fail code {err} reason {reason} after {limit + 1} rejects at the expected clock"


def test_watchdog(sim, workdir, rng):
    n = 1024
    watchdog = 1500
    clocks = 2200
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=2)
    orx_from_playback(stim, band_limited(n, rng), 0.5, 0.0, rng, 1.0)
    stim.play_valid[700:] = 0
    stim.orx_valid[700:] = 0
    cap_at = 30
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "watchdog", {
        "log2_n": 10, "log2_l": 3, "mode": 1, "clocks": clocks, "cap_at": cap_at, "settle": 0,
        "watchdog": watchdog, "limit": 255, "blank": 0, "dump": 0})
    events = read_events(workdir)
    base = events["base"]
    check(not events["done"] and len(events["fail"]) == 1, f"done {events['done']} fail {events['fail']}")
    clock, err, _ = events["fail"][0]
    expected = cap_at + watchdog + 2
    check(err == ERR_CAP_WATCHDOG and clock - base == expected,
          f"watchdog fail at {clock - base} code {err}, expected {expected}")
    return f"watchdog: fail code {err} at start + {clock - base - cap_at} clocks (CAP_WATCHDOG {watchdog})"


def test_blanking(sim, workdir, rng):
    log2_n, log2_l = 10, 2
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle, limit, blank = 16, 8, 2000
    clocks = 6 * (n // 2 + GAP_CLOCKS) + 300
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=7, index0=16)
    orx_from_playback(stim, band_limited(n, rng), 0.6, 4.5, rng, noise_lsb=3.0)
    cap_at = 9
    reps, _, _, _ = model_averaged(stim, cap_at, n, 99, settle, 255, blank, None)
    # one whole block of repetition 1 is blanked, and half blocks of repetition 2
    quiet = rng.integers(-3, 4, (128, 2, 2))
    start = reps[1]["first"] + 128
    stim.orx[start:start + 128] = quiet
    start = reps[2]["first"] + 64
    stim.orx[start:start + 128] = quiet
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, limit, blank, None)
    check(result is not None and result[0] == "done" and counts[BLANKING] == 1, "model schedule")
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "blanking", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": limit, "blank": blank, "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and events["done"][0][0] - events["base"] == result[1], "blanking done")
    check(events["decide"][-1][1:5] == counts, f"reject counts {events['decide'][-1][1:5]} expected {counts}")
    compare_obs(read_dump(workdir, n // 8), events["end"][1], sums, n, "blanking")
    check_grants(workdir)
    return f"blanking: one blanked block rejected, straddling half blocks accepted, rejects {counts}"


def test_reference(sim, workdir, rng):
    log2_n = 13
    n = 1 << log2_n
    clocks = n // 2 + 400
    stim = Stimulus(clocks)
    x = band_limited(4 * n, rng)
    xi, xq = quantize(x, REF_FULL, 16)
    for t in range(clocks):
        for lane in (0, 1):
            stim.tap[t, lane] = (xi[2 * t + lane], xq[2 * t + lane])
    stim.tap_valid[:] = 1
    stim.tap_valid[rng.choice(clocks, 40, replace=False)] = 0
    stim.tap_slot[[25, 60, 300]] = 1
    stim.tap_valid[25] = 0
    cap_at = 30
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "reference", {
        "log2_n": log2_n, "mode": 0, "clocks": clocks, "cap_at": cap_at, "strobe": 1, "chain": 1,
        "watchdog": 100000, "dump": n // 8})
    events = read_events(workdir)
    t0 = model_live_start(stim, cap_at, True)
    ref, _ = live_samples(stim, t0, n, 0)
    memories = read_dump(workdir, n // 8)
    got_i, got_q = memory_samples(memories, 0, n)
    bad = np.nonzero((got_i != ref[:, 0]) | (got_q != ref[:, 1]))[0]
    check(len(bad) == 0, f"reference: {len(bad)} REF samples differ, first {bad[:4]}")
    done = events["done"][0][0] - events["base"] if events["done"] else None
    last = t0 + n // 2 - 1
    check(done is not None and last + 2 <= done <= last + 12, f"reference done at {done}, last pair {last}")
    check_grants(workdir)
    return f"reference: start at strobe clock {t0}, {n} REF samples exact, done {done - last} clocks after the last pair"


def test_live_retake(sim, workdir, rng):
    log2_n = 10
    n = 1 << log2_n
    delay = 6
    clocks = 2 * (n // 2) + 300
    stim = Stimulus(clocks)
    x = band_limited(4096, rng)
    xi, xq = quantize(x, REF_FULL, 16)
    yi, yq = quantize(0.5 * delayed((xi + 1j * xq) / REF_FULL, delay + 0.5), ORX_FULL, 14)
    for t in range(clocks):
        for lane in (0, 1):
            stim.tap[t, lane] = (xi[2 * t + lane], xq[2 * t + lane])
            stim.orx[t, lane] = (yi[2 * t + lane], yq[2 * t + lane])
    stim.orx_valid[:] = 1
    stim.tap_valid[:] = 1
    stim.tap_valid[:8] = 0
    cap_at = 2
    first = model_live_start(stim, cap_at, False)
    stim.tap_valid[first + 100] = 0
    wait = (delay + 1) // 2
    last_orx = first + wait + n // 2 - 1
    second = model_live_start(stim, last_orx + 1 + GAP_CLOCKS, False)
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "live_retake", {
        "log2_n": log2_n, "mode": 2, "clocks": clocks, "cap_at": cap_at, "chain": 0, "settle": 0,
        "watchdog": 100000, "limit": 3, "delay": delay, "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and not events["fail"], f"done {events['done']} fail {events['fail']}")
    starts = [c - events["base"] for c, _ in events["first"]]
    check(starts == [first + wait + 1, second + wait + 1], f"ORx starts {starts}")
    check(events["decide"][-1][1:5] == [0, 1, 0, 0], f"reject counts {events['decide'][-1][1:5]}")
    ref, obs = live_samples(stim, second, n, delay)
    memories = read_dump(workdir, n // 8)
    got_i, got_q = memory_samples(memories, 0, n)
    check(np.array_equal(got_i, ref[:, 0]) and np.array_equal(got_q, ref[:, 1]), "retaken REF contents")
    compare_obs(memories, events["end"][1], obs, n, "live retake")
    check_grants(workdir)
    return f"live retake: shot with a tap gap rejected, retaken {second - first} clocks later, REF and OBS exact"


def test_abort(sim, workdir, rng):
    n = 1024
    clocks = 1500
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=2)
    orx_from_playback(stim, band_limited(n, rng), 0.5, 0.0, rng, 1.0)
    run_args = {"log2_n": 10, "log2_l": 2, "mode": 1, "clocks": clocks, "cap_at": 10, "settle": 0,
                "watchdog": 100000, "limit": 4, "abort_at": 700, "dump": 0}
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "abort", run_args)
    events = read_events(workdir)
    check(not events["done"] and not events["fail"], "abort raised done or fail")
    check(len(events["first"]) == 2, f"{len(events['first'])} repetitions started before the abort")
    check_grants(workdir)
    return "abort: capture ended without done or fail, memory requests completed"


def test_fail_restart(sim, workdir, rng):
    """Watchdog fail on each pair of the first word, and a reference capture at once after it."""
    lines = []
    for offset in range(4):
        sub = workdir / f"pair{offset}"
        sub.mkdir(parents=True, exist_ok=True)
        lines.append(fail_restart_case(sim, sub, rng, offset))
    return f"fail and restart, watchdog on pairs 0 to 3 of the first word: {'; '.join(lines)}"


def fail_restart_case(sim, workdir, rng, offset):
    n = 1024
    cap_at = 8
    again_clocks = n // 2 + 100
    probe = Stimulus(200 + again_clocks)
    playback_stimulus(probe, n, start=3, index0=2)
    reps, _, _, _ = model_averaged(probe, cap_at, n, 1, 0, 255, 0, None)
    first = reps[0]["first"]

    # the watchdog trips on the pair of the given offset, counted from the start clock
    watchdog = first - cap_at + offset
    fail_at = cap_at + watchdog + 2
    clocks = fail_at + 2
    stim = Stimulus(clocks + again_clocks)
    playback_stimulus(stim, n, start=3, index0=2)
    orx_from_playback(stim, band_limited(n, rng), 0.5, 0.0, rng, 1.0)
    x = band_limited(2 * stim.clocks, rng)
    xi, xq = quantize(x, REF_FULL, 16)
    for t in range(stim.clocks):
        for lane in (0, 1):
            stim.tap[t, lane] = (xi[2 * t + lane], xq[2 * t + lane])
    stim.tap_valid[:] = 1
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "fail_restart", {
        "log2_n": 10, "log2_l": 0, "mode": 1, "clocks": clocks, "cap_at": cap_at, "settle": 0,
        "watchdog": watchdog, "limit": 255, "blank": 0, "chain": 1, "again": again_clocks,
        "again_at": 0, "again_mode": 0, "again_watchdog": 100000, "dump": n // 8})
    events = read_events(workdir)
    base = events["base"]
    check([c - base for c, _ in events["first"]] == [first + 1], f"repetition starts {events['first']}")
    check(len(events["fail"]) == 1, f"fail events {events['fail']}")
    clock, err, _ = events["fail"][0]
    check(err == ERR_CAP_WATCHDOG and clock - base == fail_at,
          f"watchdog fail at {clock - base} code {err}, expected {fail_at}")

    # the reference capture starts within two clocks of o_cap_busy falling
    falls = [c for c, level in events["busy"] if not level and c > clock]
    check(falls and events["again"] - falls[0] <= 2, f"busy fell at {falls[:1]}, restart at {events['again']}")
    check(len(events["done"]) == 1, f"done events {events['done']}")
    t0 = model_live_start(stim, clocks, False)
    ref, _ = live_samples(stim, t0, n, 0)
    got_i, got_q = memory_samples(read_dump(workdir, n // 8), 0, n)
    bad = np.nonzero((got_i != ref[:, 0]) | (got_q != ref[:, 1]))[0]
    check(len(bad) == 0, f"fail restart: {len(bad)} REF samples differ, first {bad[:4]}")
    check_grants(workdir)
    return f"pair {offset} busy for {falls[0] - clock} clocks after the fail, REF exact"


def conditioned(workdir, n):
    rows = []
    for line in (workdir / "cond.txt").read_text().split("\n"):
        fields = line.split()
        if fields:
            rows.append(fields)
    check(len(rows) == n // 2, f"{len(rows)} conditioned pairs, expected {n // 2}")
    clocks = [int(r[0]) for r in rows]
    check(clocks == list(range(clocks[0], clocks[0] + n // 2)), "conditioned stream has a pause")
    out = {"first": [], "last": [], "use": [], "index": [], "ref": [], "play": [], "obs": []}
    for r in rows:
        out["first"].append(int(r[1]))
        out["last"].append(int(r[2]))
        out["use"].append(int(r[3]))
        out["index"].append(int(r[4]))
        for key, text in (("ref", r[5]), ("play", r[6]), ("obs", r[7])):
            value = int(text, 16)
            for lane in (0, 1):
                field = value >> (36 * lane)
                out[key].append(signed(field >> 18, 18) + 1j * signed(field, 18))
    for key in ("ref", "play", "obs"):
        out[key] = np.array(out[key])
    out["latency"] = clocks[0]
    return out


def check_stream(stream, n, live, ref_samples, play_samples):
    check(stream["index"] == list(range(0, n, 2)), "conditioned indices are not consecutive from 0")
    check(stream["first"] == [1] + [0] * (n // 2 - 1), "first flag")
    check(stream["last"] == [0] * (n // 2 - 1) + [1], "last flag")
    use = np.ones((n // 2, 2), int)
    if live:
        for pair in range(n // 2):
            for lane in (0, 1):
                i = 2 * pair + lane
                use[pair, lane] = int(i + FARROW_OFFSETS[0] >= 0 and i + FARROW_OFFSETS[-1] <= n - 1)
    expected_use = list(use[:, 0] + 2 * use[:, 1])
    check(stream["use"] == expected_use, "use_sample flags")
    check(np.array_equal(stream["ref"], 2 * ref_samples), "ref_pair is not REF shifted left by one")
    check(np.array_equal(stream["play"], play_samples), "play_pair is not the PLAY sample")
    return use.reshape(-1).astype(bool)


def alignment_nmse(stream, used):
    error = stream["obs"][used] - stream["ref"][used]
    return 10 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(stream["ref"][used]) ** 2))


def gain_word(value):
    c = 1 / value
    return int(round(c.real * GAIN_ONE)), int(round(c.imag * GAIN_ONE))


def play_preload(rng, buffer_mem, n):
    entries, samples = [], []
    for word in range(n // 8):
        vi = rng.integers(-(1 << 17), 1 << 17, 8)
        vq = rng.integers(-(1 << 17), 1 << 17, 8)
        entries.append((buffer_mem, word, pack_word(vi, vq, PLAY_W)))
        samples += list(vi + 1j * vq)
    return entries, np.array(samples)


def test_averaged_cond(sim, workdir, rng):
    log2_n, log2_l = 12, 2
    n, l_reps = 1 << log2_n, 1 << log2_l
    delay, frac = 11, 0.6
    gain = 0.8 * np.exp(-1.1j)
    settle = 64
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 300
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=10, index0=24)
    signal = band_limited(n, rng)
    ref_i, ref_q = quantize(signal, REF_FULL, 16)
    yd = (ref_i + 1j * ref_q) / REF_FULL
    orx_from_playback(stim, yd, gain, delay + frac, rng, noise_lsb=1.5)
    cap_at = 12
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, 0, 0, None)
    check(result is not None and result[0] == "done", "model does not finish")
    stim.write(workdir / "stim.hex")
    preload = [(0, w, pack_word(ref_i[8 * w:8 * w + 8], ref_q[8 * w:8 * w + 8], REF_W)) for w in range(n // 8)]
    play_entries, play_samples = play_preload(rng, 2, n)
    write_preload(workdir / "preload.hex", preload + play_entries)
    gain_i, gain_q = gain_word(gain)
    run_sim(sim, workdir, "averaged_cond", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": 0, "blank": 0, "delay": delay,
        "frac": int(round(frac * 65536)), "gain_i": gain_i, "gain_q": gain_q, "cond_at": 5,
        "preload": len(preload) + len(play_entries), "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and events["done"][0][0] - events["base"] == result[1], "capture done")
    memories = read_dump(workdir, n // 8)
    compare_obs(memories, events["end"][1], sums, n, "averaged_cond")
    stream = conditioned(workdir, n)
    used = check_stream(stream, n, False, ref_i + 1j * ref_q, play_samples)
    nmse = alignment_nmse(stream, used)
    latency = stream["latency"] - events["cond_start"]
    FIGURES["averaged alignment"] = f"{nmse:.1f} dB"
    check(nmse < ALIGN_LIMIT_DB, f"averaged alignment NMSE {nmse:.1f} dB")
    check(latency == COND_START_LATENCY, f"first conditioned pair {latency} clocks after the start")
    check_grants(workdir)
    return f"averaged stream: D={delay} frac={frac} L={l_reps}, alignment NMSE {nmse:.1f} dB, start latency {latency}"


def test_live_cond(sim, workdir, rng):
    log2_n = 11
    n = 1 << log2_n
    delay, frac = 37, 0.3
    gain = 1.3 * np.exp(0.7j)
    clocks = n // 2 + 400
    stim = Stimulus(clocks)
    x = band_limited(8192, rng)
    xi, xq = quantize(x, REF_FULL, 16)
    xq_signal = (xi + 1j * xq) / REF_FULL
    plant = gain * delayed(xq_signal, delay + frac) * 0.6
    yi, yq = quantize(plant, ORX_FULL, 14)
    for t in range(clocks):
        for lane in (0, 1):
            stim.tap[t, lane] = (xi[2 * t + lane], xq[2 * t + lane])
            stim.orx[t, lane] = (yi[2 * t + lane], yq[2 * t + lane])
    stim.tap_valid[:] = 1
    stim.orx_valid[:] = 1
    stim.tap_slot[40] = 1
    cap_at = 20
    stim.write(workdir / "stim.hex")
    play_entries, play_samples = play_preload(rng, 2, n)
    write_preload(workdir / "preload.hex", play_entries)
    gain_i, gain_q = gain_word(gain * 0.6)
    run_sim(sim, workdir, "live_cond", {
        "log2_n": log2_n, "log2_l": 0, "mode": 2, "clocks": clocks, "cap_at": cap_at, "strobe": 1,
        "chain": 1, "settle": 0, "watchdog": 100000, "limit": 0, "blank": 0, "delay": delay,
        "frac": int(round(frac * 65536)), "gain_i": gain_i, "gain_q": gain_q, "cond_at": 3,
        "preload": len(play_entries), "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and not events["fail"], f"done {events['done']} fail {events['fail']}")
    t0 = model_live_start(stim, cap_at, True)
    ref, obs = live_samples(stim, t0, n, delay)
    memories = read_dump(workdir, n // 8)
    got_i, got_q = memory_samples(memories, 0, n)
    check(np.array_equal(got_i, ref[:, 0]) and np.array_equal(got_q, ref[:, 1]), "live REF contents")
    compare_obs(memories, events["end"][1], obs, n, "live")
    done = events["done"][0][0] - events["base"]
    expected_done = t0 + (delay + 1) // 2 + n // 2 - 1 + 1 + DECIDE_DELAY + 1
    check(done == expected_done, f"live done at {done}, expected {expected_done}")
    stream = conditioned(workdir, n)
    used = check_stream(stream, n, True, ref[:, 0] + 1j * ref[:, 1], play_samples)
    nmse = alignment_nmse(stream, used)
    FIGURES["live alignment"] = f"{nmse:.1f} dB"
    check(nmse < ALIGN_LIMIT_DB, f"live alignment NMSE {nmse:.1f} dB")
    check_grants(workdir)
    return f"live stream: D={delay} (odd) frac={frac}, alignment NMSE {nmse:.1f} dB over {used.sum()} used samples"


def ref_preload(signal):
    ref_i, ref_q = quantize(signal, REF_FULL, 16)
    n = len(signal)
    entries = [(0, w, pack_word(ref_i[8 * w:8 * w + 8], ref_q[8 * w:8 * w + 8], REF_W))
               for w in range(n // 8)]
    return entries, ref_i + 1j * ref_q


def stepped_stimulus(rng, n, delay, frac, gain, noise_lsb=2.0, signal=None, step=True):
    """Averaged capture whose ORx delay steps by one sample in the gap before repetition 2."""
    clocks = 9 * (n // 2 + GAP_CLOCKS) + 300
    if signal is None:
        signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    yd = ref / REF_FULL
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=6, index0=8)
    later = Stimulus(clocks)
    playback_stimulus(later, n, start=6, index0=8)
    noise = np.random.default_rng(rng.integers(1 << 30))
    orx_from_playback(stim, yd, gain, delay + frac, noise, noise_lsb=noise_lsb)
    orx_from_playback(later, yd, gain, delay + frac + 1, noise, noise_lsb=noise_lsb)
    if step:
        reps, _, _, _ = model_averaged(stim, 10, n, 99, 20, 255, 0, None)
        stim.orx[reps[2]["first"] - GAP_CLOCKS // 2:] = later.orx[reps[2]["first"] - GAP_CLOCKS // 2:]
    return stim, entries, ref, clocks


def slip_case(sim, workdir, rng, known):
    """The ORx delay steps by one sample in the gap before repetition 2."""
    log2_n, log2_l = 10, 3
    n, l_reps = 1 << log2_n, 1 << log2_l
    delay, frac, settle, limit = 9, 0.25, 20, 3
    gain = 0.6 * np.exp(0.9j)
    stim, entries, ref, clocks = stepped_stimulus(rng, n, delay, frac, gain)
    cap_at = 10
    log = []
    rule = slip_rule(ref if known else None, delay, log=log)
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, limit, 0, None, rule)
    check(result is not None and result[0] == "fail" and result[3] == SLIP
          and [bool(r["reasons"]) for r in reps[:2]] == [False, False],
          f"model expects {result} with reasons {[r['reasons'] for r in reps]}")
    stim.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)
    run_sim(sim, workdir, "slip", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": limit, "blank": 0, "delay": delay,
        "known": int(known), "preload": len(entries), "dump": 0})
    events = read_events(workdir)
    check(not events["done"] and len(events["fail"]) == 1, f"done {events['done']} fail {events['fail']}")
    clock, err, reason = events["fail"][0]
    check((clock - events["base"], err, reason) == result[1:],
          f"fail {(clock - events['base'], err, reason)} expected {result[1:]}")
    # the decide log shows the counts before that decision is counted
    before = list(counts)
    before[SLIP] -= 1
    check(events["decide"][-1][1:5] == before, f"reject counts {events['decide'][-1][1:5]} before the last,"
          f" expected {before}")
    check_slip_sums(events, events["base"], log, workdir.name)
    check_grants(workdir)
    return counts


def test_slip_sum(sim, workdir, rng):
    counts = slip_case(sim, workdir, rng, known=False)
    return f"slip against the committed sum: 2 repetitions kept, then rejects {counts}, ERR_CAP_REJECTS slip"


def test_slip_ref(sim, workdir, rng):
    counts = slip_case(sim, workdir, rng, known=True)
    return f"slip against REF at D = 9.25: 2 repetitions kept, then rejects {counts}, ERR_CAP_REJECTS slip"


COHERENCE_FULL = 32768


def threshold_case(sim, workdir, stim, entries, ref, clocks, coherence, delay):
    """Runs one stepped capture at the given coherence against the model's decisions."""
    log2_n, log2_l, settle, limit, cap_at = 10, 3, 20, 3, 10
    rule = slip_rule(ref, delay, coherence=coherence)
    reps, sums, counts, result = model_averaged(stim, cap_at, 1 << log2_n, 1 << log2_l, settle, limit, 0,
                                                None, rule)
    check(result is not None, f"model has no outcome at coherence {coherence}")
    workdir.mkdir(parents=True, exist_ok=True)
    stim.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)
    run_sim(sim, workdir, "slip_threshold", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": limit, "blank": 0, "delay": delay, "known": 1,
        "coherence": coherence, "preload": len(entries), "dump": 0})
    events = read_events(workdir)
    if result[0] == "done":
        check(len(events["done"]) == 1 and not events["fail"]
              and events["done"][0][0] - events["base"] == result[1],
              f"coherence {coherence}: done {events['done']} fail {events['fail']}, model done at {result[1]}")
    else:
        check(not events["done"] and len(events["fail"]) == 1, f"coherence {coherence}: done {events['done']}"
              f" fail {events['fail']}, model {result}")
        clock, err, reason = events["fail"][0]
        check((clock - events["base"], err, reason) == result[1:],
              f"coherence {coherence}: fail {(clock - events['base'], err, reason)} expected {result[1:]}")
    check(events["decide"][-1][1:5] == [c - (1 if result[0] == "fail" and k == SLIP else 0)
                                        for k, c in enumerate(counts)],
          f"coherence {coherence}: reject counts {events['decide'][-1][1:5]}, model {counts}")
    check_grants(workdir)
    return result[0], counts


def test_slip_threshold(sim, workdir, rng):
    """Coherence just under and just over CAP_SLIP_COHERENCE after a one-sample step.

    The threshold is placed in the same power of two as the largest lag power of the stepped
    repetitions, so the decision rests on the mantissa comparison and not on the exponents."""
    n, delay = 1024, 9
    stim, entries, ref, clocks = stepped_stimulus(rng, n, delay, 0.25, 0.6 * np.exp(0.9j))
    reps, sums, _, _ = model_averaged(stim, 10, n, 8, 20, 255, 0, None)
    stepped = [slip_measure(stim, r["first"], r["start_index"], sums, ref, delay) for r in reps[2:8]]
    ratios = [max(power) / (y_energy * w_energy) * COHERENCE_FULL for power, y_energy, w_energy in stepped]

    def same_binade(coherence):
        for power, y_energy, w_energy in stepped:
            limit = coherence / COHERENCE_FULL * y_energy * w_energy
            low, high = np.log2(max(power)), np.log2(limit)
            if np.floor(low) == np.floor(high) and low % 1 > 0.01 and high % 1 < 0.9:
                return True
        return False

    over = next((c for c in range(int(np.ceil(1.01 * max(ratios))), int(1.1 * max(ratios)))
                 if same_binade(c)), None)
    under = next((c for c in range(int(0.99 * min(ratios)), int(0.9 * min(ratios)), -1)
                  if same_binade(c)), None)
    check(over is not None and under is not None and over < 65536,
          f"no threshold within one power of two of the coherence {min(ratios):.0f} to {max(ratios):.0f}")
    kept, kept_counts = threshold_case(sim, workdir / "over", stim, entries, ref, clocks, over, delay)
    check(kept == "done" and kept_counts == [0, 0, 0, 0], f"threshold {over}: model {kept} {kept_counts}")
    slipped, slip_counts = threshold_case(sim, workdir / "under", stim, entries, ref, clocks, under, delay)
    check(slipped == "fail" and slip_counts[SLIP] == 4, f"threshold {under}: model {slipped} {slip_counts}")
    return (f"slip threshold: stepped coherence {min(ratios):.0f} to {max(ratios):.0f} (Q1.15), threshold"
            f" {over} keeps all, threshold {under} rejects {slip_counts[SLIP]} as slips")


HALF_SAMPLE_COHERENCE = 0x1000


def half_sample_case(sim, workdir, rng, frac, stepped, coherence=HALF_SAMPLE_COHERENCE):
    """Alignment on a first capture, then a second capture checked against the stored pattern."""
    log2_n, log2_l = 10, 3
    n, l_reps = 1 << log2_n, 1 << log2_l
    delay, settle, limit, first, lags = 12, 20, 3, 4, 16
    gain = 0.6 * np.exp(0.9j)
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 200
    signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    yd = ref / REF_FULL
    noise = np.random.default_rng(rng.integers(1 << 30))
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=8)
    orx_from_playback(stim, yd, gain, delay + frac, noise, noise_lsb=2.0)
    _, sums, _, result = model_averaged(stim, 5, n, l_reps, settle, limit, 0, None, slip_rule(None))
    check(result is not None and result[0] == "done", f"model of the first capture: {result}")

    # search and refinement as modelled, and the pattern kept at the searched delay
    first_estimate = search_model(sums, ref, first, lags)
    check(first_estimate is not None, "model search out of window")
    refined = refine_model(sums, ref, l_reps, first_estimate)
    searched, searched_pattern = search_pattern(sums, ref, first_estimate)

    again, _, _, again_clocks = stepped_stimulus(rng, n, delay, frac, gain, signal=signal, step=stepped)

    write_two_captures(workdir, stim, again, entries)
    run_sim(sim, workdir, "half_sample", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": 5, "settle": settle,
        "watchdog": 100000, "limit": limit, "blank": 0, "coherence": coherence,
        "preload": len(entries), "align_at": 3, "window_start": first, "window_lags": lags,
        "again": again_clocks, "again_at": 10, "dump": 0})
    events = read_events(workdir)
    check(len(events["align"]) == 1 and events["align"][0][1] == 1, f"alignment {events['align']}")
    aligned = events["align"][0][6] + events["align"][0][7] / 65536
    check(int(np.floor(aligned)) == int(np.floor(refined)) and abs(aligned - delay - frac) <= 0.005,
          f"alignment {aligned:.4f} for {delay + frac}, refinement model {refined:.4f}")

    # the second capture is checked around the search lag with its pattern while that lag
    # neighbours the alignment found, else around the nearest whole sample with a flat one
    delay_found, frac_found = events["align"][0][6], events["align"][0][7]
    if searched in (delay_found, delay_found + 1):
        centre, pattern = searched, searched_pattern
    else:
        centre, pattern = delay_found + (frac_found >> 15), (1.0, 1.0, 1.0)
    rule = slip_rule(ref, centre, coherence, pattern)
    reps, _, counts, expected = model_averaged(again, 10, n, l_reps, settle, limit, 0, None, rule)
    check(expected is not None, "model of the second capture has no outcome")
    base = events["again"]
    if expected[0] == "done":
        check(len(events["done"]) == 2 and not events["fail"] and events["done"][1][0] - base == expected[1],
              f"second capture: done {events['done']} fail {events['fail']}, model done at {expected[1]}")
    else:
        check(len(events["done"]) == 1 and len(events["fail"]) == 1, f"second capture: done {events['done']}"
              f" fail {events['fail']}, model {expected}")
        clock, err, reason = events["fail"][0]
        check((clock - base, err, reason) == expected[1:],
              f"second capture fail {(clock - base, err, reason)}, model {expected[1:]}")
    check_grants(workdir)
    return aligned, expected[0], counts, pattern


def test_half_sample(sim, workdir, rng):
    """Fractions 0.48 and 0.50 with the stored pattern, with and without a one-sample step."""
    lines = []
    for frac in (0.48, 0.50):
        for stepped in (False, True):
            sub = workdir / f"f{int(frac * 100)}_{'step' if stepped else 'steady'}"
            sub.mkdir(parents=True, exist_ok=True)
            aligned, outcome, counts, pattern = half_sample_case(sim, sub, rng, frac, stepped)
            wanted = "fail" if stepped else "done"
            check(outcome == wanted and (counts[SLIP] == 4 if stepped else counts == [0, 0, 0, 0]),
                  f"fraction {frac}, {'step' if stepped else 'steady'}: model expects {outcome} {counts}")
            shape = "flat" if pattern == (1.0, 1.0, 1.0) else f"{pattern[2] / pattern[1]:.2f}"
            lines.append(f"{frac:.2f} {'step' if stepped else 'steady'}: aligned {aligned:.4f}, pattern"
                         f" P(1)/P(0) {shape}, {'4 slips' if stepped else 'all kept'}")
    return "half sample, stored pattern: " + ", ".join(lines)


def steady_slip_case(sim, workdir, rng, name, plant_delay, delay, frac_word, centre):
    """A steady ORx delay with D known, checked around centre, must keep every repetition."""
    log2_n, log2_l = 11, 3
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle = 12
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 300
    signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=40)
    orx_from_playback(stim, ref / REF_FULL, 0.9 * np.exp(-2.0j), plant_delay, rng, noise_lsb=2.0)
    cap_at = 5
    log = []
    rule = slip_rule(ref, centre, log=log)
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, 0, 0, None, rule)
    check(result is not None and result[0] == "done", f"model {result} {counts}")
    stim.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)
    run_sim(sim, workdir, name, {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": 0, "blank": 0, "delay": delay,
        "frac": frac_word, "known": 1, "preload": len(entries), "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and events["done"][0][0] - events["base"] == result[1],
          f"done {events['done']} fail {events['fail']}")
    compare_obs(read_dump(workdir, n // 8), events["end"][1], sums, n, name)
    check_slip_sums(events, events["base"], log, name)
    check_grants(workdir)
    return l_reps, n


def test_slip_clean(sim, workdir, rng):
    """A steady delay with D known must keep every repetition."""
    delay, frac = 14, 0.3
    l_reps, n = steady_slip_case(sim, workdir, rng, "slip_clean", delay + frac, delay, 0, delay)
    return f"steady delay {delay + frac} with D known: {l_reps} of {l_reps} repetitions kept, {n} sums exact"


def test_slip_whole(sim, workdir, rng):
    """A plant at a whole delay with the estimate just under it must keep every repetition.

    The check centres on the nearest whole sample, D + 1 here."""
    delay, frac_word = 8, 65520
    l_reps, _ = steady_slip_case(sim, workdir, rng, "slip_whole", delay + 1, delay, frac_word, delay + 1)
    return (f"plant at {delay + 1} with D = {delay} and a fraction of {frac_word / 65536:.5f}: "
            f"{l_reps} of {l_reps} repetitions kept")


LIVE_GAIN = 0.6 * np.exp(0.9j)
LIVE_LIMIT = 2
LIVE_MIN_DELAY = 9


def live_stimulus(rng, clocks, plant_delay, noise_lsb=2.0, signal=True):
    """Traffic x on the tap and its ORx at plant_delay samples, as a live shot sees them."""
    stim = Stimulus(clocks)
    period = 1 << int(np.ceil(np.log2(2 * clocks)))
    xi, xq = quantize(band_limited(period, rng), REF_FULL, 16)
    plant = LIVE_GAIN * delayed((xi + 1j * xq) / REF_FULL, plant_delay) if signal else np.zeros(period)
    plant = plant + noise_lsb / ORX_FULL * (rng.standard_normal(period) + 1j * rng.standard_normal(period)) / np.sqrt(2)
    yi, yq = quantize(plant, ORX_FULL, 14)
    for lane in (0, 1):
        stim.tap[:, lane, 0] = xi[lane:2 * clocks:2]
        stim.tap[:, lane, 1] = xq[lane:2 * clocks:2]
        stim.orx[:, lane, 0] = yi[lane:2 * clocks:2]
        stim.orx[:, lane, 1] = yq[lane:2 * clocks:2]
    stim.tap_valid[:] = 1
    stim.orx_valid[:] = 1
    return stim


def live_slip_decision(ref, obs, lag, coherence, pattern):
    """Slip decision of a live shot, whose window is REF(index - lag)."""
    n = len(ref)
    refc = ref[:, 0] + 1j * ref[:, 1]
    obsc = obs[:, 0] + 1j * obs[:, 1]
    corr = np.zeros(3, complex)
    y_energy = w_energy = 0.0
    for word in range(1, n // SAMPLES_PER_WORD - 5):
        y = obsc[8 * word:8 * word + 8]
        w = refc[8 * word - lag + np.arange(-1, 9)]
        for k, shift in enumerate((-1, 0, 1)):
            corr[k] += np.sum(y * np.conj(w[1 - shift:9 - shift]))
        y_energy += np.sum(np.abs(y) ** 2)
        w_energy += np.sum(np.abs(w[1:9]) ** 2)
    early, center, late = np.abs(corr) ** 2
    coherent = max(early, center, late) / (y_energy * w_energy) * 32768 / coherence
    raw = (corr, y_energy, w_energy)
    if not coherent > 1:
        return False, coherent, raw
    return bool(late ** 2 * pattern[0] > center ** 2 * pattern[2]
                or early ** 2 * pattern[2] > center ** 2 * pattern[0]), coherent, raw


def model_live(stim, cap_at, n, delay, limit, lag, coherence=0x4000, pattern=(1.0, 1.0, 1.0), checked=True):
    """Live shots and their retakes until one is accepted or the reject limit is passed."""
    wait = (delay + 1) // 2
    t = cap_at
    counts = [0, 0, 0, 0]
    shots = []
    while True:
        t0 = model_live_start(stim, t, False)
        last_orx = t0 + wait + n // 2 - 1
        decide = last_orx + 1 + DECIDE_DELAY
        ref, obs = live_samples(stim, t0, n, delay)
        unchecked = (False, 0.0, (np.zeros(3, complex), 0.0, 0.0))
        slipped, coherent, raw = live_slip_decision(ref, obs, lag, coherence, pattern) if checked else unchecked
        shots.append({"first": t0 + wait + 1, "slip": slipped, "coherent": coherent, "ref": ref, "obs": obs,
                      "sums": (t0 + wait + n // 2,) + raw})
        if not slipped:
            return ("done", decide + 1), counts, shots
        counts[SLIP] += 1
        if sum(counts) > limit:
            return ("fail", decide + 2, ERR_CAP_REJECTS, SLIP), counts, shots
        t = last_orx + 1 + GAP_CLOCKS


def check_live(workdir, events, base, expected, counts, shots, n, label):
    starts = [c - base for c, _ in events["first"]][-len(shots):]
    check(starts == [shot["first"] for shot in shots], f"{label}: shots start at {starts}, model"
          f" {[shot['first'] for shot in shots]}")
    if expected[0] == "done":
        check(len(events["done"]) >= 1 and events["done"][-1][0] - base == expected[1] and not events["fail"],
              f"{label}: done {events['done']} fail {events['fail']}, model done at {expected[1]}")
        memories = read_dump(workdir, n // 8)
        got_i, got_q = memory_samples(memories, 0, n)
        ref = shots[-1]["ref"]
        check(np.array_equal(got_i, ref[:, 0]) and np.array_equal(got_q, ref[:, 1]), f"{label}: REF contents")
        compare_obs(memories, events["end"][1], shots[-1]["obs"], n, label)
    else:
        check(len(events["fail"]) == 1, f"{label}: done {events['done']} fail {events['fail']}")
        clock, err, reason = events["fail"][0]
        check((clock - base, err, reason) == expected[1:],
              f"{label}: fail {(clock - base, err, reason)}, model {expected[1:]}")
        before = list(counts)
        before[SLIP] -= 1
        check(events["decide"][-1][1:5] == before, f"{label}: reject counts {events['decide'][-1][1:5]}"
              f" before the last decision, model {before}")


def live_slip_case(sim, workdir, rng, delay, frac, plant_delay, signal=True):
    """One live capture with D known, its ORx at plant_delay."""
    log2_n = 10
    n = 1 << log2_n
    clocks = (LIVE_LIMIT + 1) * (n // 2 + delay // 2 + GAP_CLOCKS + 4) + 200
    stim = live_stimulus(rng, clocks, plant_delay, noise_lsb=2.0 if signal else 200.0, signal=signal)
    cap_at = 10
    lag = int(frac >= 0.5)
    expected, counts, shots = model_live(stim, cap_at, n, delay, LIVE_LIMIT, lag,
                                         checked=delay >= LIVE_MIN_DELAY)
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "live_slip", {
        "log2_n": log2_n, "mode": 2, "clocks": clocks, "cap_at": cap_at, "chain": 0, "settle": 0,
        "watchdog": 100000, "limit": LIVE_LIMIT, "blank": 0, "delay": delay,
        "frac": int(round(frac * 65536)), "known": 1, "dump": n // 8})
    events = read_events(workdir)
    check_live(workdir, events, events["base"], expected, counts, shots, n, workdir.name)
    check_slip_sums(events, events["base"], [shot["sums"] for shot in shots], workdir.name)
    check_grants(workdir)
    return expected[0], counts, min(shot["coherent"] for shot in shots)


def live_pattern_case(sim, workdir, rng, stepped, plant=12.48, coherence=HALF_SAMPLE_COHERENCE):
    """Alignment with a stored pattern on an averaged capture, then a live shot checked with it."""
    log2_n, log2_l = 10, 3
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle, first, lags = 20, 4, 16
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 200
    signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    noise = np.random.default_rng(rng.integers(1 << 30))
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=8)
    orx_from_playback(stim, ref / REF_FULL, LIVE_GAIN, plant, noise, noise_lsb=2.0)
    _, sums, _, result = model_averaged(stim, 5, n, l_reps, settle, 0, 0, None, slip_rule(None))
    check(result is not None and result[0] == "done", f"model of the averaged capture: {result}")
    first_estimate = search_model(sums, ref, first, lags)
    check(first_estimate is not None, "model search out of window")
    searched, searched_pattern = search_pattern(sums, ref, first_estimate)

    live_clocks = (LIVE_LIMIT + 1) * (n // 2 + GAP_CLOCKS + 12) + 200
    live = live_stimulus(rng, live_clocks, plant + int(stepped))
    write_two_captures(workdir, stim, live, entries)
    live_at = 10
    run_sim(sim, workdir, "live_pattern", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": 5, "settle": settle,
        "watchdog": 100000, "limit": LIVE_LIMIT, "blank": 0, "coherence": coherence,
        "preload": len(entries), "align_at": 3,
        "window_start": first, "window_lags": lags, "again": live_clocks, "again_at": live_at,
        "again_mode": 2, "dump": n // 8})
    events = read_events(workdir)
    check(len(events["align"]) == 1 and events["align"][0][1] == 1, f"alignment {events['align']}")
    delay_found, frac_found = events["align"][0][6], events["align"][0][7]
    check(abs(delay_found + frac_found / 65536 - plant) <= 0.005, f"alignment {delay_found} {frac_found}")
    if searched in (delay_found, delay_found + 1):
        lag, pattern = searched - delay_found, searched_pattern
    else:
        lag, pattern = frac_found >> 15, (1.0, 1.0, 1.0)
    expected, counts, shots = model_live(live, live_at, n, delay_found, LIVE_LIMIT, lag, coherence,
                                         pattern)
    events["done"] = events["done"][1:]
    check_live(workdir, events, events["again"], expected, counts, shots, n, workdir.name)
    check_grants(workdir)
    return expected[0], counts, pattern == (1.0, 1.0, 1.0)


def test_live_slip(sim, workdir, rng):
    """Live shots with D known: steady, one sample late or early, noise only, and the shortest D."""
    cases = [
        ("steady_low", 37, 0.3, 37.3, True, "done"),
        ("steady_high", 37, 0.7, 37.7, True, "done"),
        ("late", 37, 0.3, 38.3, True, "fail"),
        ("early", 37, 0.7, 36.7, True, "fail"),
        ("noise", 37, 0.3, 37.3, False, "done"),
        ("shortest", LIVE_MIN_DELAY, 0.3, LIVE_MIN_DELAY + 1.3, True, "fail"),
        ("unchecked", LIVE_MIN_DELAY - 1, 0.3, LIVE_MIN_DELAY + 0.3, True, "done"),
    ]
    lines = []
    for name, delay, frac, plant, signal, wanted in cases:
        sub = workdir / name
        sub.mkdir(parents=True, exist_ok=True)
        outcome, counts, coherent = live_slip_case(sim, sub, rng, delay, frac, plant, signal)
        check(outcome == wanted, f"{name}: model expects {outcome} {counts}, the case wants {wanted}")
        lines.append(f"{name} D={delay + frac} plant {plant}: {outcome} {counts[SLIP]} slips")
    for stepped in (False, True):
        name = "pattern_step" if stepped else "pattern_steady"
        sub = workdir / name
        sub.mkdir(parents=True, exist_ok=True)
        outcome, counts, flat = live_pattern_case(sim, sub, rng, stepped)
        check(outcome == ("fail" if stepped else "done") and not flat,
              f"{name}: model expects {outcome} {counts} with a {'flat' if flat else 'stored'} pattern")
        lines.append(f"{name}: {outcome} {counts[SLIP]} slips")
    return "live slip: " + ", ".join(lines)


SEARCH_BUDGET = 15000


def test_search_budget(sim, workdir, rng):
    """Widest window at the identification size, timed from the start to the result."""
    first, lags, tau = 40, 256, 217.3
    outcome = align_run(sim, workdir, rng, tau, first, lags, log2_n=13, noise_lsb=1.0)
    check(outcome is not None, "no alignment in the widest window")
    estimate = outcome["estimate"]
    check(abs(estimate - tau) <= 0.005, f"estimate {estimate:.4f} for {tau}")
    clocks = outcome["clocks"]
    FIGURES["search, refinement and gain clocks"] = clocks["total"]
    check(clocks["total"] <= SEARCH_BUDGET,
          f"search, refinement and gain took {clocks['total']} clocks, budget {SEARCH_BUDGET}")
    return (f"search budget: N=8192, lags {first - 1}..{first + lags} with guards, estimate {estimate:.4f}"
            f" for {tau}, {clocks['total']} clocks ({clocks['search']} in the search), budget {SEARCH_BUDGET}")


def test_noise_gain(sim, workdir, rng):
    """Noise-only repetitions with every check enabled must all be accepted and averaged."""
    log2_n, log2_l = 10, 6
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle, limit, blank, sigma = 8, 4, 1000, 300.0
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 200
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=4, index0=0)
    stim.orx_valid[:] = stim.play_valid
    stim.orx[:] = np.clip(np.round(rng.standard_normal((clocks, 2, 2)) * sigma), -8192, 8191).astype(int)
    cap_at = 6
    rule = slip_rule(None)
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, limit, blank, None, rule)
    check(result is not None and result[0] == "done" and counts == [0, 0, 0, 0], f"model {result} {counts}")
    stim.write(workdir / "stim.hex")
    run_sim(sim, workdir, "noise_gain", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 200000, "limit": limit, "blank": blank, "dump": n // 8})
    events = read_events(workdir)
    check(len(events["done"]) == 1 and events["done"][0][0] - events["base"] == result[1],
          f"done {events['done']} fail {events['fail']}")
    check(events["decide"][-1][1:5] == counts, f"reject counts {events['decide'][-1][1:5]}")
    memories = read_dump(workdir, n // 8)
    compare_obs(memories, events["end"][1], sums, n, "noise")
    got_i, got_q = memory_samples(memories, 3 + events["end"][1], n)
    single = np.mean(stim.orx[reps[0]["first"]:reps[-1]["last"] + 1].astype(float) ** 2) * 2
    averaged = np.mean((got_i / l_reps) ** 2 + (got_q / l_reps) ** 2)
    gain_db = 10 * np.log10(single / averaged)
    target = 10 * np.log10(l_reps)
    FIGURES["noise averaging gain"] = f"{gain_db:.2f} dB"
    check(abs(gain_db - target) <= 0.5, f"averaging gain {gain_db:.2f} dB, expected {target:.2f} +- 0.5 dB")
    return f"noise only, L={l_reps}: {len(reps)} repetitions all accepted, averaging gain {gain_db:.2f} dB"


ERR_OUT_OF_WINDOW = 7


def lag_powers(sums, ref, lags):
    """|c(d)|^2 of the summed capture against REF at each lag d."""
    n = len(ref)
    y = (sums[:SEARCH_SAMPLES, 0] >> 4) + 1j * (sums[:SEARCH_SAMPLES, 1] >> 4)
    m = np.arange(SEARCH_SAMPLES)
    return np.array([abs(np.sum(y * np.conj(ref[(m - d) % n]))) ** 2 for d in lags])


def search_pattern(sums, ref, estimate):
    """The searched lag and the powers at it and its two neighbours, as the search keeps them."""
    searched = int(np.floor(estimate))
    return searched, tuple(lag_powers(sums, ref, (searched - 1, searched, searched + 1)))


def write_two_captures(workdir, first, second, entries):
    """Writes the stimulus of two captures, one after the other, and the REF preload."""
    both = Stimulus(first.clocks + second.clocks)
    for name in STIMULUS_FIELDS:
        getattr(both, name)[:first.clocks] = getattr(first, name)
        getattr(both, name)[first.clocks:] = getattr(second, name)
    both.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)


def search_model(sums, ref, first, lags):
    """Peak of |c(d)|^2 over lags first - 1 to first + lags and the parabola through it."""
    candidates = np.arange(first - 1, first + lags + 1)
    power = lag_powers(sums, ref, candidates)
    peak = int(np.argmax(power))
    if peak in (0, len(candidates) - 1):
        return None
    a, b, c = power[peak - 1:peak + 2]
    return candidates[peak] + (a - c) / (2 * (a - 2 * b + c))


def farrow_taps(fraction, fine=False):
    """Taps of the Farrow filter for a Q0.16 fraction, by Horner's rule on 13 fraction bits.

    Coarse taps take Q2.16 steps and are rounded to Q2.13 as the filter specifies. Fine taps,
    for the probes of the refinement, take Q2.19 steps and are rounded to Q1.15 with the
    remainder of each tap carried into the next."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "scripts"))
    import gen_farrow_table
    table = gen_farrow_table.quantize(gen_farrow_table.design())
    mu = fraction >> 3
    guard = 3 if fine else 0
    carry = 8
    taps = []
    for row in table:
        acc = int(row[-1]) << guard
        for coeff in reversed(row[:-1]):
            acc = ((acc * mu) >> 13) + (int(coeff) << guard)
        if fine:
            taps.append(((acc + carry) >> 4) / 32768)
            carry = (acc + carry) & 15
        else:
            taps.append(((acc + 4) >> 3) / 8192)
    return np.array(taps)


def refine_model(sums, ref, l_reps, first_estimate, length=None):
    """Parabola through the correlation at the first estimate and a quarter sample either side.

    The capture is shifted by the Farrow filter with its quantized Q1.15 taps, and the
    correlation covers the whole capture unless a shorter length is given."""
    n = len(ref)
    y = (sums[:, 0] + 1j * sums[:, 1]) / l_reps / ORX_FULL
    yd = ref / REF_FULL
    m = np.arange(length or n)
    start = int(round(first_estimate * 65536))
    power = []
    for step in (-1, 0, 1):
        position = start + step * 16384
        delay, fraction = position >> 16, position & 0xFFFF
        taps = farrow_taps(fraction, fine=True)
        shifted = sum(taps[k] * y[(m + delay + offset) % n] for k, offset in enumerate(FARROW_OFFSETS))
        power.append(abs(np.sum(shifted * np.conj(yd[m]))) ** 2)
    a, b, c = power
    return start / 65536 + 0.25 * (c - a) / (2 * (2 * b - a - c))


def align_run(sim, workdir, rng, tau, first, lags, log2_l=0, noise_lsb=2.0, log2_n=10, plant=None,
              extra=None):
    n, l_reps = 1 << log2_n, 1 << log2_l
    settle = 8
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 200
    signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=8)
    target = ref / REF_FULL if plant is None else plant(ref / REF_FULL)
    orx_from_playback(stim, target, 0.7 * np.exp(1.3j) if plant is None else 1.0, tau, rng,
                      noise_lsb=noise_lsb)
    cap_at = 5
    _, sums, _, result = model_averaged(stim, cap_at, n, l_reps, settle, 0, 0, None)
    check(result is not None and result[0] == "done", "model capture")
    expected = search_model(sums[:SEARCH_SAMPLES] if n > SEARCH_SAMPLES else sums, ref, first, lags)
    stim.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)
    args = {"log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
            "settle": settle, "watchdog": 100000, "limit": 0, "blank": 0, "preload": len(entries),
            "align_at": 3, "window_start": first, "window_lags": lags, "dump": 0}
    args.update(extra or {})
    run_sim(sim, workdir, "align", args)
    events = read_events(workdir)
    check(len(events["done"]) == 1, "capture before the search")
    check(len(events["align"]) == 1, "no alignment result")
    (clock, done, fail, err, chain, known, delay, frac, gain_i, gain_q, step, extremes, jmin, jmax,
     search_delay, search_frac) = events["align"][0]
    check(chain == 1, f"alignment chain {chain}")
    FIGURES["alignment clocks"] = max(FIGURES.get("alignment clocks", 0), clock - events["align_start"])
    check(len(events["search"]) == 1, "no search result")
    clocks = {"total": clock - events["align_start"], "search": events["search"][0][0] - events["align_start"]}
    check_grants(workdir)
    if expected is None:
        check(fail == 1 and done == 0 and err == ERR_OUT_OF_WINDOW and known == 0,
              f"expected out of window, got done {done} fail {fail} err {err} known {known}")
        return None
    check(done == 1 and fail == 0 and known == 1, f"expected a delay, got done {done} fail {fail} err {err}")
    first_estimate = search_delay + search_frac / 65536
    check(abs(first_estimate - expected) < 0.002,
          f"first estimate {first_estimate:.4f} differs from the parabola model {expected:.4f}")
    return {"estimate": delay + frac / 65536, "first": first_estimate,
            "model": refine_model(sums, ref, l_reps, first_estimate), "sums": sums, "ref": ref,
            "gain": signed(gain_i, 24) + 1j * signed(gain_q, 24), "step": step,
            "extremes": extremes, "jmin": jmin, "jmax": jmax, "l_reps": l_reps, "clocks": clocks}


def test_search_edges(sim, workdir, rng):
    """True delay on the first and last lag of the window, then on each guard lag."""
    first, lags = 20, 24
    lines = []
    for label, tau, inside in (("first lag", 20.0, True), ("last lag", 43.0, True),
                               ("lower guard", 19.0, False), ("upper guard", 44.0, False)):
        sub = workdir / label.replace(" ", "_")
        sub.mkdir(parents=True, exist_ok=True)
        outcome = align_run(sim, sub, rng, tau, first, lags)
        if inside:
            check(outcome is not None, f"{label}: no estimate")
            estimate = outcome["estimate"]
            check(abs(estimate - outcome["model"]) < 0.001,
                  f"{label}: estimate {estimate:.4f}, refinement model {outcome['model']:.4f}")
            check(abs(estimate - tau) < 0.005, f"{label}: estimate {estimate:.4f} for {tau}")
            lines.append(f"{label} {estimate:.4f}")
        else:
            check(outcome is None, f"{label}: estimate {outcome}")
            lines.append(f"{label} out of window")
    return f"search window {first}..{first + lags - 1}: " + ", ".join(lines)


def test_fraction_sweep(sim, workdir, rng):
    """Fractional delay over [0, 1) in 0.05 steps against the 0.005-sample limit."""
    worst = 0.0
    worst_first = 0.0
    worst_model = 0.0
    bias = []
    for step in range(20):
        tau = 31 + 0.05 * step
        sub = workdir / f"f{step:02d}"
        sub.mkdir(parents=True, exist_ok=True)
        outcome = align_run(sim, sub, rng, tau, 24, 16, noise_lsb=0.5)
        check(outcome is not None, f"no estimate at {tau}")
        estimate = outcome["estimate"]
        worst = max(worst, abs(estimate - tau))
        worst_first = max(worst_first, abs(outcome["first"] - tau))
        worst_model = max(worst_model, abs(estimate - outcome["model"]))
        bias.append(estimate - tau)
    FIGURES["fraction error"] = f"{worst:.4f}"
    FIGURES["mean fraction error"] = f"{np.mean(bias):+.5f}"
    check(worst_model < 0.001, f"estimate differs from the refinement model by {worst_model:.4f}")
    check(worst <= 0.005, f"worst fractional delay error {worst:.4f} samples, limit 0.005")
    return (f"fraction sweep: worst error {worst:.4f} samples (first parabola {worst_first:.4f}), mean"
            f" {np.mean(bias):+.5f}, refinement model agrees within {worst_model:.4f}")


def test_noise_sweep(sim, workdir, rng):
    """Fraction sweep at N = 8,192 with strong ORx noise, against the 0.005-sample limit.

    The same captures refined over the 1,024 samples of the search are scored too, to show that
    the noise is strong enough to push a short refinement past the limit."""
    worst = 0.0
    worst_short = 0.0
    worst_model = 0.0
    for step in range(20):
        tau = 31 + 0.05 * step
        sub = workdir / f"f{step:02d}"
        sub.mkdir(parents=True, exist_ok=True)
        outcome = align_run(sim, sub, rng, tau, 24, 16, noise_lsb=NOISE_SWEEP_LSB, log2_n=13)
        check(outcome is not None, f"no estimate at {tau}")
        estimate = outcome["estimate"]
        short = refine_model(outcome["sums"], outcome["ref"], outcome["l_reps"], outcome["first"],
                             SEARCH_SAMPLES)
        worst = max(worst, abs(estimate - tau))
        worst_short = max(worst_short, abs(short - tau))
        worst_model = max(worst_model, abs(estimate - outcome["model"]))
    FIGURES["noisy fraction error"] = f"{worst:.4f}"
    check(worst_short > 0.005, f"a 1,024-sample refinement stays within {worst_short:.4f}, the noise is too weak")
    check(worst_model < 0.001, f"estimate differs from the refinement model by {worst_model:.4f}")
    check(worst <= 0.005, f"worst fractional delay error {worst:.4f} samples with noise, limit 0.005")
    return (f"noisy fraction sweep, N=8192, noise {NOISE_SWEEP_LSB} LSB: worst error {worst:.4f} samples"
            f" (1,024-sample refinement {worst_short:.4f}), refinement model agrees within {worst_model:.4f}")


NOISE_SWEEP_LSB = 150.0
GAIN_LIMIT = 0.002
LOOP_GAIN_LIMIT = 0.01
LOOP_GAIN_ONE = 4096


def gain_case(sim, workdir, rng, threshold):
    """Capture through a mild compression with a known complex gain."""
    gain = 0.55 * np.exp(-2.2j)
    tau = 23.37
    step = 1234
    threshold_lsb = int(round(threshold * REF_FULL))

    def plant(x):
        return gain * x * (1 - 0.12 * np.abs(x) ** 2)

    outcome = align_run(sim, workdir, rng, tau, 16, 16, log2_l=2, noise_lsb=1.0, log2_n=12, plant=plant,
                        extra={"amp_threshold": threshold_lsb, "step": step})
    check(outcome is not None, "no alignment")
    check(abs(outcome["estimate"] - tau) <= 0.005, f"delay {outcome['estimate']:.4f} for {tau}")
    check(outcome["step"] == step, f"step {outcome['step']} not carried from the alignment input")
    y = (outcome["sums"][:, 0] + 1j * outcome["sums"][:, 1]) / outcome["l_reps"] / ORX_FULL
    aligned = delayed(y, -tau)
    yd = outcome["ref"] / REF_FULL
    g = np.sum(aligned * np.conj(yd)) / np.sum(np.abs(yd) ** 2)
    c = 1 / g
    got = outcome["gain"] / GAIN_ONE
    error = abs(got - c) / abs(c)
    FIGURES["gain error"] = f"{max(error, float(FIGURES.get('gain error', 0))):.5f}"
    check(error <= GAIN_LIMIT, f"c = {got:.5f}, model {c:.5f}, relative error {error:.5f}")
    used = np.abs(yd) >= threshold_lsb / REF_FULL
    if not used.any():
        check(outcome["extremes"] == 0, "gain extremes given without a sample above the threshold")
        return f"gain: c = {got:.4f} (model {c:.4f}), no sample above the threshold, no extremes"
    check(outcome["extremes"] == 1, "no gain extremes")
    ratio = np.abs(aligned[used]) / np.abs(yd[used]) / abs(g)
    jmin, jmax = ratio.min(), ratio.max()
    got_min, got_max = outcome["jmin"] / LOOP_GAIN_ONE, outcome["jmax"] / LOOP_GAIN_ONE
    error_min, error_max = abs(got_min / jmin - 1), abs(got_max / jmax - 1)
    FIGURES["Jmin error"] = f"{error_min:.4f}"
    FIGURES["Jmax error"] = f"{error_max:.4f}"
    check(error_min <= LOOP_GAIN_LIMIT and error_max <= LOOP_GAIN_LIMIT,
          f"Jmin {got_min:.4f} (model {jmin:.4f}), Jmax {got_max:.4f} (model {jmax:.4f})")
    return (f"gain: c = {got:.4f} against {c:.4f} (error {error:.5f}), Jmin {got_min:.4f} against"
            f" {jmin:.4f}, Jmax {got_max:.4f} against {jmax:.4f}, {used.sum()} samples above the threshold")


def test_gain(sim, workdir, rng):
    return gain_case(sim, workdir, rng, 0.05)


def test_gain_no_extremes(sim, workdir, rng):
    return gain_case(sim, workdir, rng, 1.5)


def conditioned_gain_pass(sums, l_reps, position):
    """y_norm of the gain pass as Q2.16 integers, by the datapath of the stream with c = 1."""
    n = len(sums)
    delay, fraction = position >> 16, position & 0xFFFF
    words = np.rint(farrow_taps(fraction) * 8192).astype(np.int64)
    index = np.arange(n)
    parts = []
    for part in (0, 1):
        scaled = ((sums[:, part].astype(np.int64) << 3) + (l_reps >> 1)) >> int(np.log2(l_reps))
        total = np.zeros(n, np.int64)
        for word, offset in zip(words, FARROW_OFFSETS):
            total += (word * scaled[(index + delay + offset) % n]) >> 4
        parts.append(np.clip((total + 256) >> 9, -(1 << 17), (1 << 17) - 1))
    return parts[0], parts[1]


def test_gain_exact(sim, workdir, rng):
    """Jmin and Jmax against min and max of |y_norm| / (|g| |yd|) at the estimated alignment.

    y_norm keeps its 18 bits, |yd| is compared exactly with a threshold of 1024, and g is the
    gain of the 16-bit sums the unit uses for c."""
    threshold_lsb = 1024
    tau = 17.61

    def plant(x):
        return 0.9 * np.exp(0.4j) * x * (1 - 0.15 * np.abs(x) ** 2)

    outcome = align_run(sim, workdir, rng, tau, 8, 16, log2_l=1, noise_lsb=2.0, log2_n=11, plant=plant,
                        extra={"amp_threshold": threshold_lsb})
    check(outcome is not None, "no alignment")
    position = int(round(outcome["estimate"] * 65536))
    y_i, y_q = conditioned_gain_pass(outcome["sums"], outcome["l_reps"], position)
    ref_i, ref_q = (np.rint(outcome["ref"].real).astype(np.int64),
                    np.rint(outcome["ref"].imag).astype(np.int64))
    cut_i, cut_q = y_i >> 2, y_q >> 2
    s = np.sum(cut_i * ref_i + cut_q * ref_q) + 1j * np.sum(cut_q * ref_i - cut_i * ref_q)
    energy = np.sum(ref_i * ref_i + ref_q * ref_q)
    g = 2 * abs(s) / energy
    used = ref_i * ref_i + ref_q * ref_q >= threshold_lsb * threshold_lsb
    check(outcome["extremes"] == 1, "no gain extremes")
    ratio = (np.abs(y_i + 1j * y_q)[used] / 65536) / (np.abs(ref_i + 1j * ref_q)[used] / REF_FULL) / g
    jmin, jmax = ratio.min(), ratio.max()
    got_min, got_max = outcome["jmin"] / LOOP_GAIN_ONE, outcome["jmax"] / LOOP_GAIN_ONE
    error_min, error_max = (got_min - jmin) * LOOP_GAIN_ONE, (got_max - jmax) * LOOP_GAIN_ONE
    FIGURES["exact extremes"] = f"{error_min:+.2f} and {error_max:+.2f} LSB"
    check(abs(error_min) <= 1 and abs(error_max) <= 1,
          f"Jmin {got_min:.5f} against {jmin:.5f} ({error_min:+.2f} LSB), Jmax {got_max:.5f} against"
          f" {jmax:.5f} ({error_max:+.2f} LSB), limit 1 LSB")
    return (f"gain, exact extremes: Jmin {got_min:.5f} against {jmin:.5f} ({error_min:+.2f} LSB), Jmax"
            f" {got_max:.5f} against {jmax:.5f} ({error_max:+.2f} LSB), {used.sum()} samples at or above"
            f" {threshold_lsb}")


def farrow_figure():
    """Worst-case NMSE of the generated filter alone over the occupied band."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "scripts"))
    import gen_farrow_table
    table = gen_farrow_table.quantize(gen_farrow_table.design()) / 65536.0
    band = BAND_EDGE / SAMPLE_RATE
    freq = np.linspace(-band, band, 801)
    worst = -999.0
    for mu in np.linspace(0, 1, 201):
        taps = table @ (mu ** np.arange(table.shape[1]))
        response = np.exp(2j * np.pi * freq[:, None] * FARROW_OFFSETS[None, :]) @ taps
        error = np.mean(np.abs(response - np.exp(2j * np.pi * freq * mu)) ** 2)
        worst = max(worst, 10 * np.log10(error))
    FIGURES["Farrow filter"] = f"{worst:.1f} dB"
    check(worst < ALIGN_LIMIT_DB, f"Farrow filter alone {worst:.1f} dB")
    return worst


def chain_traffic(stim, rng, lines):
    """Own signals on the captured chain and on the other one, valid on every clock of lines."""
    for tap in (stim.tap, stim.other_tap):
        xi, xq = quantize(band_limited(2 * len(lines), rng), REF_FULL, 16)
        for lane in (0, 1):
            tap[lines, lane, 0] = xi[lane::2]
            tap[lines, lane, 1] = xq[lane::2]
    stim.tap_valid[lines] = 1
    stim.other_valid[lines] = 1


def reference_chain_case(sim, workdir, rng, name):
    """REF captured on a chain other than the previous capture's, the other chain carrying traffic."""
    log2_n = 10
    n = 1 << log2_n
    clocks = n // 2 + 200
    cap_at = 20
    delay = 20
    again = name == "change"
    stim = Stimulus(clocks * (2 if again else 1))
    chain_traffic(stim, rng, np.arange(stim.clocks))
    strobe = name == "strobe"
    if name == "gap":
        stim.tap_valid[cap_at:cap_at + 3] = 0
    if strobe:
        stim.other_slot[cap_at:cap_at + 2] = 1
        stim.tap_slot[cap_at + 9] = 1
    live = name == "live"
    if live:
        stim.orx_valid[:] = 1
        stim.orx[:] = rng.integers(-4000, 4000, (stim.clocks, 2, 2))
    start = clocks + cap_at if again else cap_at
    t0 = model_live_start(stim, start, strobe)
    check(stim.other_valid[start] and np.any(stim.other_tap[start] != stim.tap[start]),
          f"{name}: the other chain does not present its own pair on the start clock")
    stim.write(workdir / "stim.hex")
    args = {"log2_n": log2_n, "mode": 2 if live else 0, "clocks": clocks, "cap_at": cap_at,
            "strobe": int(strobe), "chain": 1, "settle": 0, "watchdog": 100000, "limit": 0, "blank": 0,
            "dump": n // 8}
    if live:
        args["delay"] = delay
    if again:
        args.update({"again": clocks, "again_at": cap_at, "again_chain": 0})
    run_sim(sim, workdir, "reference_chain", args)
    events = read_events(workdir)
    check(len(events["done"]) == (2 if again else 1) and not events["fail"],
          f"{name}: done {events['done']} fail {events['fail']}")
    ref, obs = live_samples(stim, t0, n, delay if live else 0)
    memories = read_dump(workdir, n // 8)
    got_i, got_q = memory_samples(memories, 0, n)
    bad = np.nonzero((got_i != ref[:, 0]) | (got_q != ref[:, 1]))[0]
    check(len(bad) == 0, f"{name}: {len(bad)} REF samples differ from the named chain, first at {bad[:4]},"
          f" got {got_i[bad[:1]]},{got_q[bad[:1]]} expected {ref[bad[:1]]}")
    if live:
        compare_obs(memories, events["end"][1], obs, n, name)
    check_grants(workdir)
    return t0 - start


def test_reference_chain(sim, workdir, rng):
    """REF of the named chain after reset, after a gap, at a strobe, after another chain and live."""
    lines = []
    for name in ("reset", "gap", "strobe", "change", "live"):
        sub = workdir / name
        sub.mkdir(parents=True, exist_ok=True)
        wait = reference_chain_case(sim, sub, rng, name)
        lines.append(f"{name} started {wait} clocks after the start")
    return "reference on the named chain, 1,024 REF samples exact: " + ", ".join(lines)


def identify_again_case(sim, workdir, rng, frac):
    """Alignment on a first capture, then a capture of the same plant with the alignment unknown."""
    log2_n, log2_l = 10, 3
    n, l_reps = 1 << log2_n, 1 << log2_l
    delay, settle, limit, first, lags = 40, 20, 3, 24, 32
    gain = 0.6 * np.exp(0.9j)
    clocks = l_reps * (n // 2 + GAP_CLOCKS) + 200
    signal = band_limited(n, rng)
    entries, ref = ref_preload(signal)
    noise = np.random.default_rng(rng.integers(1 << 30))
    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=8)
    orx_from_playback(stim, ref / REF_FULL, gain, delay + frac, noise, noise_lsb=2.0)
    _, sums, _, result = model_averaged(stim, 5, n, l_reps, settle, limit, 0, None, slip_rule(None))
    check(result is not None and result[0] == "done", f"model of the first capture: {result}")
    first_estimate = search_model(sums, ref, first, lags)
    check(first_estimate is not None, "model search out of window")
    _, pattern = search_pattern(sums, ref, first_estimate)

    again, _, _, again_clocks = stepped_stimulus(rng, n, delay, frac, gain, signal=signal, step=False)
    write_two_captures(workdir, stim, again, entries)
    run_sim(sim, workdir, "identify_again", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": 5, "settle": settle,
        "watchdog": 100000, "limit": limit, "blank": 0, "preload": len(entries), "align_at": 3,
        "window_start": first, "window_lags": lags, "again": again_clocks, "again_at": 10, "again_known": 0,
        "dump": 0})
    events = read_events(workdir)
    check(len(events["align"]) == 1 and events["align"][0][1] == 1, f"alignment {events['align']}")
    aligned = events["align"][0][6] + events["align"][0][7] / 65536
    check(abs(aligned - delay - frac) <= 0.005, f"alignment {aligned:.4f} for {delay + frac}")

    # the alignment is unknown again, so the window is the committed sum with the flat pattern
    reps, _, counts, expected = model_averaged(again, 10, n, l_reps, settle, limit, 0, None, slip_rule(None))
    check(expected is not None and expected[0] == "done" and counts == [0, 0, 0, 0],
          f"model of the second capture: {expected} {counts}")
    base = events["again"]
    check(len(events["done"]) == 2 and not events["fail"] and events["done"][1][0] - base == expected[1],
          f"second capture at {delay + frac}: done {events['done']} fail {events['fail']}, model done at"
          f" {expected[1]}, reject counts {events['decide'][-1][1:5]}")
    check(events["decide"][-1][1:5] == counts, f"reject counts {events['decide'][-1][1:5]}")
    check_grants(workdir)
    return aligned, [p / pattern[1] for p in pattern]


def test_identify_again(sim, workdir, rng):
    """A chain aligned once is captured again with the alignment unknown, as a new IDENTIFY does."""
    lines = []
    for frac in (0.5, 0.3, 0.7, 0.9):
        sub = workdir / f"f{int(frac * 10)}"
        sub.mkdir(parents=True, exist_ok=True)
        aligned, pattern = identify_again_case(sim, sub, rng, frac)
        lines.append(f"{aligned:.4f} (stored pattern {pattern[0]:.2f}, 1, {pattern[2]:.2f})")
    return "identified again with the alignment unknown, every repetition kept: " + ", ".join(lines)


def test_slip_largest_lag(sim, workdir, rng):
    """One-sample late slips from a fraction above one half, checked with the stored pattern.

    The slipped signal lies 1.5 to 1.6 samples from lag 0, where this signal keeps less than
    half its power, so only the largest lag shows the coherence at CAP_SLIP_COHERENCE 0.5."""
    lines = []
    for frac in (0.545, 0.6):
        for stepped in (False, True):
            name = f"f{int(frac * 1000)}_{'step' if stepped else 'steady'}"
            wanted = "fail" if stepped else "done"
            sub = workdir / f"live_{name}"
            sub.mkdir(parents=True, exist_ok=True)
            outcome, counts, flat = live_pattern_case(sim, sub, rng, stepped, plant=12 + frac, coherence=0x4000)
            check(outcome == wanted and not flat,
                  f"live {name}: model expects {outcome} {counts} with a {'flat' if flat else 'stored'} pattern")
            lines.append(f"live {name}: {counts[SLIP]} slips")
            sub = workdir / f"averaged_{name}"
            sub.mkdir(parents=True, exist_ok=True)
            aligned, outcome, counts, pattern = half_sample_case(sim, sub, rng, frac, stepped, coherence=0x4000)
            check(outcome == wanted and pattern != (1.0, 1.0, 1.0)
                  and (counts[SLIP] == 4 if stepped else counts == [0, 0, 0, 0]),
                  f"averaged {name}: model expects {outcome} {counts}")
            lines.append(f"averaged {name} aligned {aligned:.4f}: {counts[SLIP]} slips")
    return "slip on the largest lag, CAP_SLIP_COHERENCE 0.5, stored pattern: " + ", ".join(lines)


def slip_reads_at_end(workdir, fall, restart):
    """Slip REF reads granted before o_cap_busy fell and due after it, and those granted after it."""
    granted = []
    for line in (workdir / "grants.txt").read_text().split("\n"):
        fields = line.split()
        if fields and fields[0] == "G" and int(fields[2]) == 3:
            granted.append(int(fields[1]))
    outstanding = [clock for clock in granted if clock < fall <= clock + READ_LATENCY]
    waiting = [clock for clock in granted if fall <= clock < restart]
    return outstanding, waiting


def slip_stop_case(sim, workdir, rng, stop, cap_at, delay, after):
    """A live shot with D known ended by the watchdog or an abort near the start of its ORx
    stream, then a second shot and a conditioned stream."""
    log2_n = 10
    n = 1 << log2_n
    frac = 0.3
    first = live_stimulus(rng, 2000, delay + frac)
    t0 = model_live_start(first, cap_at, False)
    stop_at = t0 + (delay + 1) // 2 + 1 + after
    if stop == "watchdog":
        watchdog = stop_at - cap_at
        fail_at = cap_at + watchdog + 2
        clocks = fail_at + 4
        stop_args = {"watchdog": watchdog}
    else:
        clocks = stop_at + 4
        stop_args = {"watchdog": 100000, "abort_at": stop_at}
    for name in STIMULUS_FIELDS:
        setattr(first, name, getattr(first, name)[:clocks])
    first.clocks = clocks

    live_clocks = (LIVE_LIMIT + 1) * (n // 2 + GAP_CLOCKS + 12) + 200
    live = live_stimulus(rng, live_clocks, delay + frac)
    live_at = 10
    expected, counts, shots = model_live(live, live_at, n, delay, LIVE_LIMIT, int(frac >= 0.5))
    check(expected[0] == "done", f"model of the second shot: {expected} {counts}")
    play_entries, play_samples = play_preload(rng, 2, n)
    write_two_captures(workdir, first, live, play_entries)
    run_sim(sim, workdir, "slip_stop", {
        "log2_n": log2_n, "mode": 2, "clocks": clocks, "cap_at": cap_at, "chain": 0, "settle": 0,
        "limit": LIVE_LIMIT, "blank": 0, "delay": delay, "frac": int(round(frac * 65536)), "known": 1,
        "again": live_clocks, "again_at": live_at, "again_watchdog": 100000, "cond_at": 3,
        "preload": len(play_entries), "dump": n // 8, **stop_args})
    events = read_events(workdir)
    base = events["base"]
    if stop == "watchdog":
        check(len(events["fail"]) == 1 and events["fail"][0][0] - base == fail_at
              and events["fail"][0][1] == ERR_CAP_WATCHDOG,
              f"first shot: fail {events['fail']}, expected ERR_CAP_WATCHDOG at {fail_at}")
        events["fail"] = []
    else:
        ended = [c for c, *_ in events["fail"] + events["done"] if c < events["again"]]
        check(not ended, f"first shot: fail {events['fail']} done {events['done']}")
    falls = [clock for clock, level in events["busy"] if not level and clock < events["again"]]
    check(len(falls) == 1, f"busy falls {falls} before the second shot")
    outstanding, waiting = slip_reads_at_end(workdir, falls[0], events["again"] + live_at)
    check_live(workdir, events, events["again"], expected, counts, shots, n, workdir.name)
    ref = shots[-1]["ref"]
    check_stream(conditioned(workdir, n), n, True, ref[:, 0] + 1j * ref[:, 1], play_samples)
    check_grants(workdir)
    return bool(outstanding), bool(waiting)


def test_slip_stop(sim, workdir, rng):
    """Live shots ended by the watchdog or an abort on the clocks around the first ORx word,
    over four phases of the slot counter and two delays, each followed by a second shot and a
    conditioned stream. The grant log shows which runs left a slip REF read outstanding, or a
    slip REF request waiting, when o_cap_busy fell."""
    lines = []
    runs = {"outstanding": 0, "waiting": 0}
    for stop in ("watchdog", "abort"):
        outstanding = 0
        for delay in (40, 44):
            for cap_at in (10, 11, 12, 13):
                for after in (-1, 0, 1, 2):
                    sub = workdir / f"{stop}_d{delay}_c{cap_at}_a{after + 1}"
                    sub.mkdir(parents=True, exist_ok=True)
                    read, request = slip_stop_case(sim, sub, rng, stop, cap_at, delay, after)
                    outstanding += read
                    runs["waiting"] += request
        check(outstanding, f"{stop}: no run ended its capture with a slip REF read outstanding")
        runs["outstanding"] += outstanding
        lines.append(f"{stop} {outstanding} of 32 with a read outstanding")
    check(runs["waiting"], "no run ended its capture with a slip REF request waiting")

    # a fail in mid shot, on each pair of a word that the slip check has taken in
    for after in range(200, 204):
        sub = workdir / f"watchdog_mid{after - 200}"
        sub.mkdir(parents=True, exist_ok=True)
        slip_stop_case(sim, sub, rng, "watchdog", 10, 40, after)
    return (f"slip check stopped at the first ORx word, second shot and stream exact: {', '.join(lines)},"
            f" {runs['waiting']} with a request waiting; watchdog fail in mid shot on 4 pairs")
# six tones (frequency of the sample rate, amplitude of full scale, phase in rad) and a PA with
# memory whose difference frequencies fall near multiples of one eighth of the sample rate
TONES = [(-0.035417309, 0.071521069, 6.245124691), (0.008751954, 0.045437105, 5.284177384),
         (-0.081667563, 0.074568868, 1.594837567), (-0.018951693, 0.072337241, 3.134234511),
         (0.009041272, 0.122994885, 2.282031722), (0.043631268, 0.113140833, 3.168300144)]
TONE_PA = (-0.10 + 0.04j, 0.015 - 0.008j, 0.06 - 0.02j, -0.015 + 0.006j)


def tone_case(sim, workdir, rng, step):
    """Averaged capture of the six tones through the PA at a whole delay of 73 with D known."""
    log2_n, log2_l = 10, 2
    n, l_reps = 1 << log2_n, 1 << log2_l
    delay, settle, cap_at = 73, 12, 5
    limit = 3 if step else 0
    clocks = (l_reps + limit) * (n // 2 + GAP_CLOCKS) + 300
    index = np.arange(n)
    tones = sum(a * np.exp(1j * (2 * np.pi * f * index + phase)) for f, a, phase in TONES)
    entries, ref = ref_preload(tones)
    x = ref / REF_FULL
    a1, a2, b0, b1 = TONE_PA
    before = np.roll(x, 1)
    pa = x * (1 + a1 * np.abs(x) ** 2 + a2 * np.abs(x) ** 4) + before * (b0 + b1 * np.abs(before) ** 2)

    stim = Stimulus(clocks)
    playback_stimulus(stim, n, start=3, index0=0)
    orx_from_playback(stim, pa, 1.0, delay, rng, noise_lsb=0.0)
    if step:
        later = Stimulus(clocks)
        playback_stimulus(later, n, start=3, index0=0)
        orx_from_playback(later, pa, 1.0, delay + 1, rng, noise_lsb=0.0)
        reps, _, _, _ = model_averaged(stim, cap_at, n, 99, settle, 255, 0, None)
        stim.orx[reps[2]["first"] - GAP_CLOCKS // 2:] = later.orx[reps[2]["first"] - GAP_CLOCKS // 2:]

    log = []
    rule = slip_rule(ref, delay, log=log)
    reps, sums, counts, result = model_averaged(stim, cap_at, n, l_reps, settle, limit, 0, None, rule)
    check(result is not None, "model has no outcome")
    steady = reps[:2] if step else reps
    ratios = []
    for rep in steady:
        power, _, _ = slip_measure(stim, rep["first"], rep["start_index"], sums, ref, delay)
        corr, _, _ = slip_sums(stim, rep["first"], rep["start_index"], sums, ref, delay, range(1, 7), n // 8 - 5)
        comb = np.abs(corr) ** 2
        check(np.argmax(power) == 1 and np.argmax(comb) != 1,
              f"stimulus: lag powers {power / power[1]} over whole words, {comb / comb[1]} over positions 1 to 6")
        ratios.append((power / power[1], comb / comb[1]))
    if step:
        check(result[0] == "fail" and result[3] == SLIP and [bool(r["reasons"]) for r in reps[:2]] == [False, False],
              f"model expects {result} with reasons {[r['reasons'] for r in reps]}")
    else:
        check(result[0] == "done" and counts == [0, 0, 0, 0], f"model expects {result} {counts}")

    stim.write(workdir / "stim.hex")
    write_preload(workdir / "preload.hex", entries)
    run_sim(sim, workdir, "slip_tones", {
        "log2_n": log2_n, "log2_l": log2_l, "mode": 1, "clocks": clocks, "cap_at": cap_at,
        "settle": settle, "watchdog": 100000, "limit": limit, "blank": 0, "delay": delay,
        "frac": 0, "known": 1, "preload": len(entries), "dump": 0 if step else n // 8})
    events = read_events(workdir)
    base = events["base"]
    if step:
        check(not events["done"] and len(events["fail"]) == 1, f"done {events['done']} fail {events['fail']}")
        clock, err, reason = events["fail"][0]
        check((clock - base, err, reason) == result[1:], f"fail {(clock - base, err, reason)} expected {result[1:]}")
        kept = list(counts)
        kept[SLIP] -= 1
        check(events["decide"][-1][1:5] == kept, f"reject counts {events['decide'][-1][1:5]}, model {counts}")
    else:
        check(len(events["done"]) == 1 and not events["fail"] and events["done"][0][0] - base == result[1],
              f"done {events['done']} fail {events['fail']}, model done at {result[1]},"
              f" reject counts {events['decide'][-1][1:5] if events['decide'] else None}")
        compare_obs(read_dump(workdir, n // 8), events["end"][1], sums, n, workdir.name)
    check_slip_sums(events, base, log, workdir.name)
    check_grants(workdir)
    return counts, ratios


def test_slip_tones(sim, workdir, rng):
    """Six tones whose products alias into sums taken over positions 1 to 6 of each word.

    Those sums put the lag maximum of every clean repetition off lag 0, the whole-word sums
    keep it there, and a one-sample step is still rejected."""
    lines = []
    for step in (False, True):
        sub = workdir / ("step" if step else "steady")
        sub.mkdir(parents=True, exist_ok=True)
        counts, ratios = tone_case(sim, sub, rng, step)
        whole, comb = ratios[0]
        lines.append(f"{sub.name}: {counts[SLIP]} slips, first repetition Q(-1):Q(0):Q(1) "
                     f"{whole[0]:.3f}:1:{whole[2]:.3f} (positions 1 to 6 {comb[0]:.3f}:1:{comb[2]:.3f})")
    return "six tones at D = 73: " + ", ".join(lines)


TESTS = {
    "slots": test_slots,
    "averaged": test_averaged,
    "reject_limit": test_reject_limit,
    "blanking": test_blanking,
    "watchdog": test_watchdog,
    "reference": test_reference,
    "live_retake": test_live_retake,
    "abort": test_abort,
    "averaged_cond": test_averaged_cond,
    "live_cond": test_live_cond,
    "slip_sum": test_slip_sum,
    "slip_ref": test_slip_ref,
    "slip_clean": test_slip_clean,
    "slip_whole": test_slip_whole,
    "noise_gain": test_noise_gain,
    "search_budget": test_search_budget,
    "slip_threshold": test_slip_threshold,
    "half_sample": test_half_sample,
    "live_slip": test_live_slip,
    "fail_restart": test_fail_restart,
    "reference_chain": test_reference_chain,
    "identify_again": test_identify_again,
    "slip_largest_lag": test_slip_largest_lag,
    "slip_stop": test_slip_stop,
    "slip_tones": test_slip_tones,
}

ALIGN_TESTS = {
    "search_edges": test_search_edges,
    "fraction_sweep": test_fraction_sweep,
    "gain": test_gain,
    "gain_no_extremes": test_gain_no_extremes,
    "noise_sweep": test_noise_sweep,
    "gain_exact": test_gain_exact,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--workdir", required=True)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--name")
    parser.add_argument("--suite", choices=("unit", "align"), default="unit")
    parser.add_argument("--coverage", help="folder for the coverage data of every run, emptied first")
    args = parser.parse_args()
    if args.coverage:
        COVERAGE["folder"] = pathlib.Path(args.coverage).resolve()
        shutil.rmtree(COVERAGE["folder"], ignore_errors=True)
        COVERAGE["folder"].mkdir(parents=True)
    run_name = args.name or f"observation_{args.suite}"
    sim = str(pathlib.Path(args.sim).resolve())
    root = pathlib.Path(args.workdir).resolve()
    failures = 0
    lines = []
    try:
        worst = farrow_figure()
        lines.append(f"Farrow filter alone: worst NMSE {worst:.1f} dB over |f| <= 100 MHz at 614.4 Msps")
    except Exception as error:  # noqa: BLE001 - every failure is reported
        failures += 1
        lines.append(f"FAIL farrow: {error}")
    suite = TESTS if args.suite == "unit" else ALIGN_TESTS
    for seed, (name, test) in enumerate(suite.items()):
        if (args.only and name not in args.only) or name in args.skip:
            continue
        workdir = root / name
        workdir.mkdir(parents=True, exist_ok=True)
        try:
            lines.append(test(sim, workdir, np.random.default_rng(1000 + seed)))
        except Exception as error:  # noqa: BLE001 - every failure is reported
            failures += 1
            lines.append(f"FAIL {name}: {error}")
    for line in lines:
        print(line)
    figures = ", ".join(f"{key} {value}" for key, value in FIGURES.items())
    if failures:
        print(f"FAIL {run_name}: {failures} of {len(lines)} failed; {figures}")
        sys.exit(1)
    print(f"PASS {run_name}: {len(lines)} checks; {figures}")


if __name__ == "__main__":
    main()
