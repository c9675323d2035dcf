#!/usr/bin/env python3
"""Stimulus and expected results for the ILC engine testbench.

The expected values come from the arithmetic of the ILC engine document:
exact integer models for the linear law, the clip, the tracking pass, the
norms, the divergence checks and the automatic step, and a floating-point
model with a stated tolerance for the gain law.
"""
import argparse
import math
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ozk_model import adapt  # noqa: E402

ADAPT_MAX = (1 << 17) - 1
ADAPT_MIN = -(1 << 17)
DELTA_MAX = (1 << 18) - 1
DELTA_MIN = -(1 << 18)
ERROR_MAX = (1 << 17) - 1
STEP_ONE = 1 << 13
RHO_ONE = 1 << 12
GAIN_ONE = 1 << 12
STEP_MAX = (1 << 16) - 1
NORM_FRAC_BITS = 30

PASS_INIT, PASS_UPDATE, PASS_NMSE, PASS_TRACK = range(4)
MEM_REF, MEM_PLAY0, MEM_PLAY1 = 0, 1, 2
MODE_REFERENCE, MODE_AVERAGED, MODE_LIVE = 0, 1, 2

# gain-law tolerance in Q2.16 LSB, and the clip shortfall bound
GAIN_TOLERANCE = 4
CLIP_SHORTFALL = 0.008


def sat(value, low, high):
    return np.minimum(np.maximum(value, low), high)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def linear_delta(step, error):
    return sat(round_shift(step * error, 13), DELTA_MIN, DELTA_MAX)


def auto_step(jmin, jmax, init_gain):
    """2 g / (Jmin + Jmax) with Jmin, Jmax in Q4.12 and the init gain g in
    Q3.13, rounded down to Q3.13 and saturated. The floating-point model takes
    the loop gains Jmin / g and Jmax / g and checks it."""
    total = jmin + jmax
    if total == 0:
        return STEP_MAX
    exact = Fraction(2 * init_gain * GAIN_ONE, total)
    step = min(STEP_MAX, math.floor(exact))
    if 0 < step < STEP_MAX:
        gain = init_gain / STEP_ONE
        model = adapt.optimal_step(jmin / GAIN_ONE / gain, jmax / GAIN_ONE / gain) * STEP_ONE
        assert abs(model - step) < 1.0, (jmin, jmax, init_gain, model, step)
    return step


def clip_limit(pa_max):
    return 2 * (pa_max - 1) if pa_max > 0 else 0


def rsqrt_top(index):
    return math.isqrt((1 << 40) // (index + 1))


def clip_exact(i, q, pa_max):
    limit = clip_limit(pa_max)
    out_i = i.copy()
    out_q = q.copy()
    power = i * i + q * q
    for k in np.nonzero(power > limit * limit)[0]:
        p = int(power[k])
        zeros = 35 - (p.bit_length() - 1)
        half = zeros // 2
        index = (p << (2 * half)) >> 28
        scale = min(65535, ((limit * rsqrt_top(index)) << half) >> 18)
        for out, value in ((out_i, int(i[k])), (out_q, int(q[k]))):
            magnitude = (abs(value) * scale) >> 16
            out[k] = -magnitude if value < 0 else magnitude
    return out_i, out_q, power > limit * limit


def norm(i, q):
    return int(np.sum((i * i) >> 2) + np.sum((q * q) >> 2))


def fp32_trunc(total):
    if total == 0:
        return 0, 0, 0
    msb = total.bit_length() - 1
    mant = total >> (msb - 23) if msb >= 23 else total << (23 - msb)
    bits = ((msb + 127 - NORM_FRAC_BITS) << 23) | (mant & 0x7FFFFF)
    return bits, msb, mant


def diverged(error_total, prev_total, rho):
    _, msb_e, mant_e = fp32_trunc(error_total)
    _, msb_p, mant_p = fp32_trunc(prev_total)
    if error_total == 0:
        return False
    left = mant_e << (msb_e + 12 + 64)
    right = rho * mant_p << (msb_p + 64)
    return left > right


def plant(u_i, u_q, rng, noise, extra=0.0):
    u = (u_i + 1j * u_q) / 65536.0
    drive = 1.6 * u
    power = np.abs(drive) ** 2
    y = drive * (1 - 0.2 * power) * np.exp(1j * 0.3 * power)
    y = y + noise * (rng.standard_normal(u.size) + 1j * rng.standard_normal(u.size))
    if extra:
        y = y + extra * (rng.standard_normal(u.size) + 1j * rng.standard_normal(u.size))
    y_i = sat(np.round(y.real * 65536).astype(np.int64), ADAPT_MIN, ADAPT_MAX)
    y_q = sat(np.round(y.imag * 65536).astype(np.int64), ADAPT_MIN, ADAPT_MAX)
    return y_i, y_q


def write_hex(path, values, width):
    mask = (1 << width) - 1
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value) & mask:0{digits}x}\n")


def pack(i, q, width):
    mask = (1 << width) - 1
    return [((int(a) & mask) << width) | (int(b) & mask) for a, b in zip(i, q)]


class Case:
    def __init__(self, out, seed):
        self.out = out
        self.rng = np.random.default_rng(seed)
        self.passes = []
        self.buffers = {}
        self.reference = None
        self.halvings = 0
        self.step_used = 0
        self.last = {}
        n_max = 8192
        ref = 0.25 * (self.rng.standard_normal(n_max) + 1j * self.rng.standard_normal(n_max)) / math.sqrt(2)
        peaks = self.rng.choice(n_max, 40, replace=False)
        ref[peaks] *= 3.4 / np.maximum(np.abs(ref[peaks]) / 0.25, 1e-3)
        ref_i = sat(np.round(ref.real * 32768).astype(np.int64), -32768, 32767)
        ref_q = sat(np.round(ref.imag * 32768).astype(np.int64), -32768, 32767)
        ref_i[-64:] = -32768
        ref_q[-64:] = -32768
        self.ref_i, self.ref_q = ref_i, ref_q
        write_hex(os.path.join(out, "ref.hex"), pack(ref_i, ref_q, 16), 32)

    def yd(self, n):
        return self.ref_i[:n] << 1, self.ref_q[:n] << 1

    def run(self, kind, iteration, src, dst, log2_n, cfg, obs, use=None, preload=False, mode=MODE_AVERAGED,
            auto=None, jmax=GAIN_ONE, abort=0):
        """One pass. jmax is i_loop_jmax on the start clock. abort 1 or 2 stops the
        pass in its first or second run before it is run in full."""
        n = 1 << log2_n
        yd_i, yd_q = self.yd(n)
        if use is None:
            use = np.ones(n, dtype=np.int64)
        obs_i, obs_q = obs
        gamma, beta, rho = cfg["gamma"], cfg["beta"], cfg["rho"]
        if abort:
            self.halvings = 0
            self.reference = None
        if kind == PASS_UPDATE and iteration <= 1:
            self.halvings = 0
            self.reference = None

        if kind == PASS_INIT:
            e_i, e_q = yd_i * use, yd_q * use
        else:
            e_i = sat(yd_i - obs_i, -ERROR_MAX, ERROR_MAX) * use
            e_q = sat(yd_q - obs_q, -ERROR_MAX, ERROR_MAX) * use
        err_total = norm(e_i, e_q)
        ref_total = norm(yd_i * use, yd_q * use)

        fail = False
        runs = 1
        # Both checks run on every run of an update pass. The reference is 2 E(1),
        # then E(2), then the smallest norm since or the norm of a detecting pass,
        # and a rerun of iteration 1 sets 2 E(1) again.
        checked = kind == PASS_UPDATE and iteration >= 2 and self.reference is not None
        bounded = kind == PASS_UPDATE and not cfg["gain_law"]
        bound_first = bounded and adapt.step_exceeds_bound(gamma >> self.halvings, jmax, cfg["init_gain"])
        error_first = checked and diverged(err_total, self.reference, rho)
        bound_rerun = error_rerun = False
        if bound_first or error_first:
            if self.halvings:
                fail = True
            else:
                self.halvings = 1
                runs = 2
                bound_rerun = bounded and adapt.step_exceeds_bound(gamma >> 1, jmax, cfg["init_gain"])
                error_rerun = checked and diverged(err_total, err_total, rho)
                fail = bound_rerun or error_rerun
            self.reference = 2 * err_total if iteration <= 1 else err_total
        elif kind == PASS_UPDATE and iteration <= 1:
            self.reference = 2 * err_total
        elif checked and iteration >= 3:
            self.reference = min(self.reference, err_total)
        elif kind == PASS_UPDATE:
            self.reference = err_total
        self.last = dict(bound=bound_first, error=error_first, bound_rerun=bound_rerun,
                         error_rerun=error_rerun, runs=runs, fail=fail, err=err_total)
        # i_loop_jmax after the start clock, chosen to flip the first decision
        jmax_after = 0 if bound_first else STEP_MAX

        h = self.halvings if kind == PASS_UPDATE else 0
        step_used = self.step_used
        tol = np.zeros(n, dtype=np.int64)
        exp_i = np.zeros(n, dtype=np.int64)
        exp_q = np.zeros(n, dtype=np.int64)
        limit = clip_limit(cfg["pa_max"])
        if kind == PASS_INIT:
            u_i = sat(linear_delta(cfg["init_gain"], e_i), ADAPT_MIN, ADAPT_MAX)
            u_q = sat(linear_delta(cfg["init_gain"], e_q), ADAPT_MIN, ADAPT_MAX)
            exp_i, exp_q, _ = clip_exact(u_i, u_q, cfg["pa_max"])
        elif kind == PASS_TRACK:
            step_used = gamma
            exp_i = sat(linear_delta(gamma, e_i), ADAPT_MIN, ADAPT_MAX)
            exp_q = sat(linear_delta(gamma, e_q), ADAPT_MIN, ADAPT_MAX)
        elif kind == PASS_UPDATE:
            u_i, u_q = self.buffers[src]
            g_eff = gamma >> h
            b_eff = beta >> h
            lin_i = sat(u_i + linear_delta(g_eff, e_i), ADAPT_MIN, ADAPT_MAX)
            lin_q = sat(u_q + linear_delta(g_eff, e_q), ADAPT_MIN, ADAPT_MAX)
            if cfg["gain_law"]:
                step_used = b_eff
                power = obs_i * obs_i + obs_q * obs_q
                low = (power == 0) | (power < 4 * cfg["threshold"] ** 2)
                y = obs_i + 1j * obs_q
                u = u_i + 1j * u_q
                e = e_i + 1j * e_q
                safe = np.where(low, 1, y)
                # u/y saturates in Q4.14 and e*u/y in Q2.16, per component
                ratio = u / safe
                ratio = sat(ratio.real, ADAPT_MIN / 2**14, ADAPT_MAX / 2**14) + 1j * sat(
                    ratio.imag, ADAPT_MIN / 2**14, ADAPT_MAX / 2**14)
                update = e * ratio
                update = sat(update.real, ADAPT_MIN, ADAPT_MAX) + 1j * sat(update.imag, ADAPT_MIN, ADAPT_MAX)
                delta = (b_eff / STEP_ONE) * update
                delta = sat(delta.real, DELTA_MIN, DELTA_MAX) + 1j * sat(delta.imag, DELTA_MIN, DELTA_MAX)
                next_float = u + delta
                g_i = sat(np.round(next_float.real).astype(np.int64), ADAPT_MIN, ADAPT_MAX)
                g_q = sat(np.round(next_float.imag).astype(np.int64), ADAPT_MIN, ADAPT_MAX)
                pre_i = np.where(low, lin_i, g_i)
                pre_q = np.where(low, lin_q, g_q)
                exp_i, exp_q, _ = clip_exact(pre_i, pre_q, cfg["pa_max"])
                near = np.hypot(g_i, g_q) > (1 - 2 * CLIP_SHORTFALL) * limit
                tol = np.where(low, 0, GAIN_TOLERANCE)
                tol = np.where(~low & near, int(CLIP_SHORTFALL * limit) + GAIN_TOLERANCE, tol)
            else:
                step_used = g_eff
                exp_i, exp_q, _ = clip_exact(lin_i, lin_q, cfg["pa_max"])

        self.step_used = step_used
        index = len(self.passes)
        prefix = os.path.join(self.out, f"pass{index}")
        write_hex(prefix + "_obs.hex", pack(obs_i, obs_q, 18), 36)
        write_hex(prefix + "_use.hex", use, 4)
        write_hex(prefix + "_exp.hex", pack(exp_i, exp_q, 18), 36)
        write_hex(prefix + "_tol.hex", tol, 16)
        if preload:
            u_i, u_q = self.buffers[src]
            write_hex(prefix + "_pre.hex", pack(u_i, u_q, 18), 36)
        check = kind != PASS_NMSE and not fail
        if check and kind in (PASS_INIT, PASS_UPDATE, PASS_TRACK):
            self.buffers[dst] = (exp_i, exp_q)
        err_bits = fp32_trunc(err_total)[0]
        ref_bits = fp32_trunc(ref_total)[0]
        fields = [kind, iteration, src, dst, log2_n, mode, cfg["gain_law"], gamma, beta, rho,
                  cfg["init_gain"], cfg["threshold"], cfg["pa_max"], int(preload), int(fail),
                  self.halvings, step_used, err_bits, ref_bits, int(check), limit, runs]
        # automatic step: flag, gains given before the start, Jmin, Jmax, step register
        if auto is None:
            fields += [0, 0, 0, 0, gamma]
        else:
            fields += [1, int(auto["gains"]), auto.get("jmin", 0), auto.get("jmax", 0), auto["register"]]
        fields += [jmax, jmax_after, abort]
        self.passes.append(fields)
        return fail

    def expect(self, **flags):
        """Checks that the last pass meets the case it was written for."""
        for key, value in flags.items():
            assert self.last[key] == value, (len(self.passes) - 1, key, self.last)

    def finish(self, abort_rows, gain_pairs):
        with open(os.path.join(self.out, "passes.txt"), "w") as handle:
            handle.write(f"{len(self.passes)}\n")
            for fields in self.passes:
                handle.write(" ".join(str(int(f)) for f in fields) + "\n")
        with open(os.path.join(self.out, "abort_rows.txt"), "w") as handle:
            handle.write(" ".join(str(row) for row in abort_rows) + "\n")
        with open(os.path.join(self.out, "gains.txt"), "w") as handle:
            handle.write(f"{len(gain_pairs)}\n")
            for jmin, jmax, init_gain in gain_pairs:
                handle.write(f"{jmin} {jmax} {init_gain} {auto_step(jmin, jmax, init_gain)}\n")


def nudge_error(case, obs_i, obs_q, log2_n):
    """Moves one observation so that the error norm grows by a few units of
    its 24-bit mantissa, well below the top 16 bits."""
    n = 1 << log2_n
    yd_i, yd_q = case.yd(n)
    e_i = sat(yd_i - obs_i, -ERROR_MAX, ERROR_MAX)
    e_q = sat(yd_q - obs_q, -ERROR_MAX, ERROR_MAX)
    base = norm(e_i, e_q)
    _, msb, mant = fp32_trunc(base)
    unit = 1 << max(msb - 23, 0)
    k = int(np.argmax(np.abs(e_i) * (np.abs(e_i) < 20000)))
    direction = 1 if e_i[k] >= 0 else -1
    for delta in range(1, 4096):
        trial = obs_i.copy()
        trial[k] -= direction * delta
        t_i = sat(yd_i - trial, -ERROR_MAX, ERROR_MAX)
        grown = norm(t_i, e_q)
        _, msb_t, mant_t = fp32_trunc(grown)
        if msb_t == msb and 4 <= mant_t - mant <= 64 and (mant_t >> 8) == (mant >> 8):
            return trial
    raise RuntimeError("no observation nudge found")


def scale_error(case, obs_i, obs_q, log2_n, scale):
    """Observation whose error against yd is the given one times scale."""
    yd_i, yd_q = case.yd(1 << log2_n)
    out_i = yd_i - np.round(scale * (yd_i - obs_i)).astype(np.int64)
    out_q = yd_q - np.round(scale * (yd_q - obs_q)).astype(np.int64)
    return sat(out_i, ADAPT_MIN, ADAPT_MAX), sat(out_q, ADAPT_MIN, ADAPT_MAX)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    case = Case(args.out, args.seed)
    rng = case.rng
    log2_n = 10
    n = 1 << log2_n
    cfg = dict(gamma=int(0.6 * STEP_ONE), beta=int(0.9 * STEP_ONE), rho=RHO_ONE,
               init_gain=int(0.625 * STEP_ONE), threshold=int(0.02 * 32768),
               pa_max=int(0.5 * 32768), gain_law=0)
    zero = (np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64))
    noise = 2.0 ** -11

    case.run(PASS_INIT, 0, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, zero, mode=MODE_REFERENCE)

    # linear identification: two good iterations, one rescued, one aborted
    u = case.buffers[MEM_PLAY0]
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, plant(*u, rng, noise))
    u = case.buffers[MEM_PLAY1]
    case.run(PASS_UPDATE, 2, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, plant(*u, rng, noise))
    u = case.buffers[MEM_PLAY0]
    case.run(PASS_UPDATE, 3, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, plant(*u, rng, noise, extra=0.05))
    u = case.buffers[MEM_PLAY1]
    case.run(PASS_UPDATE, 4, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, plant(*u, rng, noise, extra=0.15))

    # Gain law: a new identification, then a rescued divergence with beta halved.
    # A pass after a gain-law pass starts from a preloaded u, because the
    # gain-law output is only checked within its tolerance.
    gain_cfg = dict(cfg, gain_law=1, pa_max=int(0.45 * 32768))
    u = case.buffers[MEM_PLAY1]
    obs_i, obs_q = plant(*u, rng, noise)
    edge = 2 * gain_cfg["threshold"]
    obs_i[100:103] = [edge, edge - 1, 0]
    obs_q[100:103] = [0, 0, 0]
    case.run(PASS_UPDATE, 1, MEM_PLAY1, MEM_PLAY0, log2_n, gain_cfg, (obs_i, obs_q))
    u = case.buffers[MEM_PLAY0]
    case.run(PASS_UPDATE, 2, MEM_PLAY0, MEM_PLAY1, log2_n, gain_cfg, plant(*u, rng, noise), preload=True)
    u = case.buffers[MEM_PLAY1]
    case.run(PASS_UPDATE, 3, MEM_PLAY1, MEM_PLAY0, log2_n, gain_cfg, plant(*u, rng, noise, extra=0.2),
             preload=True)

    # tracking pass on a live capture with unused samples at both ends
    use = np.ones(n, dtype=np.int64)
    use[:3] = 0
    use[-5:] = 0
    track_obs = plant(*case.yd(n), rng, noise)
    track_obs = (track_obs[0] * 5 // 8, track_obs[1] * 5 // 8)
    case.run(PASS_TRACK, 0, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, track_obs, use=use, mode=MODE_LIVE)

    # full-length NMSE pass with saturating errors
    n_max = 8192
    big_i = np.where(np.arange(n_max) % 7 == 0, ADAPT_MAX, ADAPT_MIN)
    big_q = np.where(np.arange(n_max) % 5 == 0, ADAPT_MIN, ADAPT_MAX)
    case.run(PASS_NMSE, 0, MEM_PLAY1, MEM_PLAY0, 13, cfg, (big_i, big_q), mode=MODE_AVERAGED)

    # error norms that differ from the reference in the low mantissa bits only
    u = case.buffers[MEM_PLAY0]
    base_i, base_q = plant(*u, rng, noise)
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, (base_i, base_q), preload=True)
    case.run(PASS_UPDATE, 2, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, (base_i, base_q))
    near_i = nudge_error(case, base_i, base_q, log2_n)
    case.run(PASS_UPDATE, 3, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, (near_i, base_q))
    case.run(PASS_UPDATE, 4, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, (near_i, base_q))

    # self-contained rows replayed after every abort: init, update, nmse, track
    abort_rows = [0, 10, 9, 8]

    # Rho at 3.0. Iteration 2 at 4.5 E(1) passes against
    # 2 rho E(1) and sets the reference, twice that passes and lowers nothing,
    # four times it halves.
    reset_cfg = dict(cfg, rho=3 * RHO_ONE)
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, reset_cfg, (base_i, base_q))
    case.run(PASS_UPDATE, 2, MEM_PLAY1, MEM_PLAY0, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, math.sqrt(4.5)))
    case.run(PASS_UPDATE, 3, MEM_PLAY0, MEM_PLAY1, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, 3.0))
    case.run(PASS_UPDATE, 4, MEM_PLAY1, MEM_PLAY0, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, math.sqrt(18)))
    case.run(PASS_UPDATE, 5, MEM_PLAY0, MEM_PLAY1, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, math.sqrt(18)))

    # iteration 2 against 2 rho E(1): nine times E(1) halves, the same norm again passes
    case.run(PASS_UPDATE, 1, MEM_PLAY1, MEM_PLAY0, log2_n, reset_cfg, (base_i, base_q))
    case.run(PASS_UPDATE, 2, MEM_PLAY0, MEM_PLAY1, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, 3.0))
    case.run(PASS_UPDATE, 3, MEM_PLAY1, MEM_PLAY0, log2_n, reset_cfg,
             scale_error(case, base_i, base_q, log2_n, 3.0))

    # rho below 1.0: the rerun of a halving meets its own norm and fails
    low_cfg = dict(cfg, rho=3 * RHO_ONE // 4)
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, low_cfg, (base_i, base_q))
    case.run(PASS_UPDATE, 2, MEM_PLAY1, MEM_PLAY0, log2_n, low_cfg, (base_i, base_q))
    case.run(PASS_UPDATE, 3, MEM_PLAY0, MEM_PLAY1, log2_n, low_cfg, (base_i, base_q))

    # automatic step: first without measured gains, then with them, with the
    # step register at 0 and at 3/Jmax
    log2_n = 10
    case.run(PASS_INIT, 0, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, zero, mode=MODE_REFERENCE)
    u = case.buffers[MEM_PLAY0]
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, plant(*u, rng, noise),
             auto=dict(gains=False, register=cfg["gamma"]))
    jmin, jmax = int(0.92 * GAIN_ONE), int(1.71 * GAIN_ONE)
    auto_cfg = dict(cfg, gamma=auto_step(jmin, jmax, cfg["init_gain"]))
    u = case.buffers[MEM_PLAY1]
    case.run(PASS_UPDATE, 2, MEM_PLAY1, MEM_PLAY0, log2_n, auto_cfg, plant(*u, rng, noise),
             auto=dict(gains=True, jmin=jmin, jmax=jmax, register=0))
    case.run(PASS_INIT, 0, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, zero, mode=MODE_REFERENCE)
    jmin, jmax = int(1.05 * GAIN_ONE), int(1.38 * GAIN_ONE)
    auto_cfg = dict(cfg, gamma=auto_step(jmin, jmax, cfg["init_gain"]))
    u = case.buffers[MEM_PLAY1]
    case.run(PASS_UPDATE, 1, MEM_PLAY1, MEM_PLAY0, log2_n, auto_cfg, plant(*u, rng, noise),
             auto=dict(gains=True, jmin=jmin, jmax=jmax, register=3 * STEP_ONE * GAIN_ONE // jmax))

    # Step bound. With the init gain at 0.625 and Jmax at 1.0 the bound is a
    # step of 1.25 (10240), which the plant's small-signal gain of 1.6 also gives.
    bound_cfg = dict(cfg, rho=2 * RHO_ONE)
    bound_step = (bound_cfg["init_gain"] << 13) // GAIN_ONE
    over_cfg = dict(bound_cfg, gamma=12000)
    other = {MEM_PLAY0: MEM_PLAY1, MEM_PLAY1: MEM_PLAY0}

    def update(iteration, src, cfg_, obs=None, **kwargs):
        if obs is None:
            obs = plant(*case.buffers[src], rng, noise)
        case.run(PASS_UPDATE, iteration, src, other[src], log2_n, cfg_, obs, **kwargs)
        return other[src]

    # exceeded in iteration 1, halved, and the halved step converges
    case.run(PASS_INIT, 0, MEM_PLAY1, MEM_PLAY0, log2_n, cfg, zero, mode=MODE_REFERENCE)
    src = update(1, MEM_PLAY0, over_cfg)
    case.expect(bound=True, runs=2, fail=False)
    converging = [case.last["err"]]
    for iteration in range(2, 6):
        src = update(iteration, src, over_cfg)
        case.expect(bound=False, error=False, runs=1)
        converging.append(case.last["err"])
    # down to the ORx noise floor and settled there
    assert max(converging[1:]) < converging[0] / 3, converging
    assert max(converging[1:]) < 1.1 * min(converging[1:]), converging

    # equality is not exceeded, one LSB of Jmax above it halves in iteration 2,
    # and a larger Jmax in iteration 3 exceeds the halved step and fails
    edge_cfg = dict(bound_cfg, gamma=bound_step)
    first = src
    src = update(1, src, edge_cfg, preload=True)
    case.expect(bound=False, runs=1)
    src = update(2, src, edge_cfg, jmax=GAIN_ONE + 1)
    case.expect(bound=True, error=False, runs=2, fail=False)
    update(3, src, edge_cfg, jmax=STEP_MAX)
    case.expect(bound=True, error=False, runs=1, fail=True)

    # a step at twice the bound halves onto the bound and passes, one LSB more
    # halves and fails in the same iteration
    update(1, first, dict(bound_cfg, gamma=2 * bound_step + 1), preload=True)
    case.expect(bound=True, bound_rerun=False, runs=2, fail=False)
    update(1, first, dict(bound_cfg, gamma=2 * bound_step + 2), preload=True)
    case.expect(bound=True, bound_rerun=True, runs=2, fail=True)

    # a zero Jmax and the gain law leave the bound out
    src = update(1, first, dict(bound_cfg, gamma=STEP_MAX), jmax=0, preload=True)
    case.expect(bound=False, runs=1)
    update(1, src, dict(gain_cfg, rho=2 * RHO_ONE, gamma=STEP_MAX), jmax=STEP_MAX)
    case.expect(bound=False, runs=1)

    # a bound detection, then an error check detection fails
    src = update(1, first, over_cfg, preload=True)
    case.expect(bound=True, runs=2)
    obs_i, obs_q = plant(*case.buffers[src], rng, noise)
    src = update(2, src, over_cfg, obs=(obs_i, obs_q))
    update(3, src, over_cfg, obs=scale_error(case, obs_i, obs_q, log2_n, math.sqrt(3.0)))
    case.expect(bound=False, error=True, runs=1, fail=True)

    # an error check detection, then a bound detection from a larger Jmax fails
    safe_cfg = dict(bound_cfg, gamma=8000)
    src = update(1, first, safe_cfg, preload=True)
    obs_i, obs_q = plant(*case.buffers[src], rng, noise)
    src = update(2, src, safe_cfg, obs=(obs_i, obs_q))
    case.expect(bound=False, error=False)
    src = update(3, src, safe_cfg, obs=scale_error(case, obs_i, obs_q, log2_n, math.sqrt(3.0)))
    case.expect(bound=False, error=True, runs=2, fail=False)
    update(4, src, safe_cfg, jmax=STEP_MAX)
    case.expect(bound=True, runs=1, fail=True)

    # Automatic step of 1.0 from gains of 0.625 against a Jmax of 1.6 with a
    # register step below the bound, then a step of 0.5 from gains of 1.25 with
    # a register step far above it.
    loop_jmax = int(1.6 * GAIN_ONE)
    low_gain = int(0.625 * GAIN_ONE)
    case.run(PASS_INIT, 0, MEM_PLAY0, MEM_PLAY1, log2_n, cfg, zero, mode=MODE_REFERENCE)
    auto_cfg = dict(bound_cfg, gamma=auto_step(low_gain, low_gain, bound_cfg["init_gain"]))
    assert auto_cfg["gamma"] == STEP_ONE
    src = update(1, MEM_PLAY1, auto_cfg, jmax=loop_jmax,
                 auto=dict(gains=True, jmin=low_gain, jmax=low_gain, register=2000))
    case.expect(bound=True, runs=2, fail=False)
    assert not adapt.step_exceeds_bound(2000, loop_jmax, auto_cfg["init_gain"])
    auto_cfg = dict(bound_cfg, gamma=auto_step(2 * low_gain, 2 * low_gain, bound_cfg["init_gain"]))
    assert auto_cfg["gamma"] == STEP_ONE // 2
    update(1, src, auto_cfg, jmax=loop_jmax,
           auto=dict(gains=True, jmin=2 * low_gain, jmax=2 * low_gain, register=30000))
    case.expect(bound=False, runs=1)
    assert adapt.step_exceeds_bound(30000, loop_jmax, auto_cfg["init_gain"])

    # An abort in the rerun of iteration 1, then one in iteration 2, which clears
    # the halving, so the full step is bounded and halved again. Iteration 3
    # keeps that halving and runs the error check.
    src = update(1, MEM_PLAY1, over_cfg, preload=True, abort=2)
    case.expect(bound=True, runs=2, fail=False)
    src = update(2, src, over_cfg, abort=1)
    case.expect(bound=True, error=False, runs=2, fail=False)
    update(3, src, over_cfg)
    case.expect(bound=False, error=False, runs=1)

    # Rho at its reset value of 2.0 against 2 E(1), then E(2): iteration 2 at
    # 3.8 E(1) passes, 1.9 times that passes and lowers nothing, 2.1 times it halves.
    base_cfg = dict(bound_cfg)
    case.run(PASS_UPDATE, 1, MEM_PLAY0, MEM_PLAY1, log2_n, base_cfg, (base_i, base_q), preload=True)
    for iteration, scale in ((2, 3.8), (3, 3.8 * 1.9), (4, 3.8 * 2.1)):
        src, dst = (MEM_PLAY1, MEM_PLAY0) if iteration % 2 == 0 else (MEM_PLAY0, MEM_PLAY1)
        case.run(PASS_UPDATE, iteration, src, dst, log2_n, base_cfg,
                 scale_error(case, base_i, base_q, log2_n, math.sqrt(scale)))
        case.expect(bound=False, error=iteration == 4, runs=2 if iteration == 4 else 1, fail=False)

    # gain extremes and init gains for the step alone, with both saturating
    # ends, a zero init gain and the largest one
    one, quarter = STEP_ONE, STEP_ONE // 4
    gain_pairs = [(GAIN_ONE, GAIN_ONE, one), (0, 0, one), (0, 1, one), (512, 512, one),
                  (512, 513, one), (511, 513, one), (0xFFFF, 0xFFFF, one), (0, 0xFFFF, one),
                  (int(0.5 * GAIN_ONE), int(2.5 * GAIN_ONE), one),
                  (int(0.97 * GAIN_ONE), int(1.03 * GAIN_ONE), one),
                  (GAIN_ONE, GAIN_ONE, quarter), (int(0.9 * GAIN_ONE), int(1.1 * GAIN_ONE), STEP_ONE // 2),
                  (int(0.9 * GAIN_ONE), int(1.1 * GAIN_ONE), 3 * STEP_ONE // 8),
                  (GAIN_ONE, GAIN_ONE, 0), (0, 0, 0), (0xFFFF, 0xFFFF, STEP_MAX), (0, 1, STEP_MAX),
                  (4095, 4096, STEP_MAX), (4096, 4096, STEP_MAX), (4096, 4097, STEP_MAX)]
    for _ in range(10):
        low = int(rng.integers(0, 3 * GAIN_ONE))
        gain_pairs.append((low, low + int(rng.integers(0, 2 * GAIN_ONE)),
                           int(rng.integers(0, STEP_MAX + 1))))

    case.finish(abort_rows, gain_pairs)
    print(f"wrote {len(case.passes)} passes and {len(gain_pairs)} gain pairs to {args.out}")


if __name__ == "__main__":
    main()
