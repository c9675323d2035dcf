#!/usr/bin/env python3
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scalar_actuator  # noqa: E402
from ozk_model import actuator as model  # noqa: E402
from ozk_model import constants, gmp  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
failures = []
figures = []


def expect(condition, text):
    if not condition:
        failures.append(text)


def package_constants():
    """The model's constants must equal the package's."""
    text = open(os.path.join(ROOT, "rtl", "ozk_pkg.sv")).read()
    for name in ("CORDIC_ITERATIONS", "CORDIC_GUARD", "CORDIC_GAIN_INV", "ACT_LATENCY",
                 "ACT_LATENCY_LIMIT", "LUT_NODES", "LUT_FRAC_W", "LUT_FRAC_BITS", "MAX_TAP",
                 "MACRO_BRANCHES", "SMALL_BRANCHES", "COEFFS"):
        found = re.search(rf"localparam int {name} = (\d+);", text)
        expect(found is not None, f"{name} missing in ozk_pkg")
        if found:
            expect(int(found.group(1)) == getattr(constants, name),
                   f"{name} is {found.group(1)} in ozk_pkg, {getattr(constants, name)} in the model")
    for name, value in (("SEL_BYPASS", constants.SEL_BYPASS), ("SEL_BANK0", constants.SEL_BANK0),
                        ("SEL_BANK1", constants.SEL_BANK1)):
        found = re.search(rf"{name}\s*=\s*2'd(\d)", text)
        expect(found is not None and int(found.group(1)) == value, f"{name} differs from ozk_pkg")


def cordic_precision():
    """CORDIC magnitude within 12 significant bits of |x| over the full input range."""
    rng = np.random.default_rng(101)
    x = rng.integers(-32768, 32768, size=(400000, 2))
    corners = np.array([[-32768, -32768], [-32768, 32767], [32767, 32767], [0, -32768],
                        [-32768, 0], [1, 0], [0, 1], [0, 0], [-1, -1]])
    small = rng.integers(-64, 65, size=(20000, 2))
    x = np.concatenate([x, corners, small])
    mag = model.cordic_mag(x[:, 0], x[:, 1])
    true = np.hypot(x[:, 0], x[:, 1])
    error = np.abs(mag - true)

    # a magnitude below 4096 has at most 12 significant bits in sample LSBs, so it is held to
    # the LSB-level bound instead and its own figure is printed
    octave = np.floor(np.log2(np.maximum(true, 1)))
    unit = 2.0 ** (octave - 11)
    large = true >= 4096
    worst = float(np.max(error[large] / unit[large]))
    low = (true >= 2048) & ~large
    bits_low = float(12 - np.log2(np.max(error[low] / unit[low])))
    figures.append(f"CORDIC worst error {float(error.max()):.2f} LSB, {worst:.2f} units of the "
                   f"12th significant bit above 4096, {bits_low:.1f} significant bits in [2048, 4096)")
    expect(worst <= 1.0, f"CORDIC error {worst:.2f} units of the 12th significant bit")
    expect(float(error.max()) <= 1.5, f"CORDIC error {float(error.max()):.2f} LSB")
    expect(mag.max() <= constants.MAG_MAX, "CORDIC magnitude above 65535")


def limiter_invariant():
    """With a steady limit every output is at or below it, the guard never fires, and the
    scale never exceeds LIM/|y|."""
    rng = np.random.default_rng(102)
    count = 300000
    yi = rng.integers(-32768, 32768, size=count)
    yq = rng.integers(-32768, 32768, size=count)
    lim = rng.integers(0, 65536, size=count)
    lim[:1000] = 0
    lim[1000:2000] = 65535
    zi, zq, over, guard = model.peak_limit(yi, yq, lim, lim)
    power = zi.astype(np.int64) ** 2 + zq.astype(np.int64) ** 2
    expect(not np.any(power > lim.astype(np.int64) ** 2), "limited output above the limit")
    expect(not np.any(guard), f"guard fired {int(guard.sum())} times with a steady limit")
    expect(np.array_equal(zi[~over], yi[~over]) and np.array_equal(zq[~over], yq[~over]),
           "sample under the limit changed")
    magnitude = np.hypot(yi, yq)
    ideal = np.where(over, lim / np.maximum(magnitude, 1), 1.0)
    achieved = np.hypot(zi, zq) / np.maximum(magnitude, 1)
    expect(not np.any(achieved[over] > ideal[over] + 1e-12), "limiter scale above LIM/|y|")
    loss = np.max(20 * np.log10(np.maximum(ideal[over & (lim > 1000)], 1e-9)
                                / np.maximum(achieved[over & (lim > 1000)], 1e-9)))
    figures.append(f"limiter shortfall at most {loss:.3f} dB for limits above 1000")

    # a lowered limit at the guard clamps into the inscribed square
    lower = lim // 2
    zi, zq, _, guard = model.peak_limit(yi, yq, lim, lower)
    power = zi.astype(np.int64) ** 2 + zq.astype(np.int64) ** 2
    expect(not np.any(power > lower.astype(np.int64) ** 2), "guard left a sample above the limit")
    expect(np.any(guard), "guard never fired after the limit was halved")


def scalar_cross_check():
    """The vectorized model against a clock-by-clock model written separately."""
    rng = np.random.default_rng(103)
    clocks = 3000
    branches = 3
    stim = model.Stimulus(clocks=clocks, branches=branches)
    stim.rst_n[:3] = 0
    stim.rst_n[1700] = 0
    stim.rst_n[2400:2402] = 0
    stim.valid[:] = rng.random(clocks) < 0.85
    stim.slot[:] = rng.random(clocks) < 0.05
    stim.pair[:] = rng.integers(-32768, 32768, size=(clocks, 2, 2)) >> rng.integers(0, 4)
    stim.limit[:] = 26000
    stim.limit[900:1300] = rng.integers(5000, 30000, size=400)
    stim.timeout[:] = 9
    delay = np.array([0, 7, 15])
    lag = np.array([0, 8, 0])
    stim.delay[:] = delay
    stim.lag[:] = lag
    stim.delay[1900:, 1] = 3
    stim.lag[1900:, 1] = 12
    writes = []
    t = 4
    for bank in range(2):
        for branch in range(branches):
            for node in range(64):
                writes.append(t)
                stim.wr_valid[t] = 1
                stim.wr_bank[t] = bank
                stim.wr_branch[t] = branch
                stim.wr_node[t] = node
                stim.wr_i[t], stim.wr_q[t] = rng.integers(-20000, 20000, size=2)
                t += 1
    for line, selection in ((420, 1), (800, 2), (803, 0), (1100, 0), (1200, 2), (1500, 1),
                            (1750, 1), (2000, 2), (2300, 0), (2500, 1), (2504, 2), (2700, 2)):
        stim.arm[line] = 1
        stim.arm_sel[line] = selection

    expected = model.simulate(stim)
    out, guard, _ = model.finish(expected, stim.limit, 18, 25)
    want, mask = model.output_lines(out, expected.survives)

    lines = []
    for t in range(clocks):
        line = dict(rst_n=int(stim.rst_n[t]), valid=int(stim.valid[t]), slot=int(stim.slot[t]),
                    pair=[tuple(int(v) for v in lane) for lane in stim.pair[t]],
                    arm=int(stim.arm[t]), arm_sel=int(stim.arm_sel[t]),
                    timeout=int(stim.timeout[t]), limit=int(stim.limit[t]),
                    delay=[int(v) for v in stim.delay[t]], lag=[int(v) for v in stim.lag[t]])
        if stim.wr_valid[t]:
            line["write"] = (int(stim.wr_bank[t]), int(stim.wr_branch[t]), int(stim.wr_node[t]),
                             int(stim.wr_i[t]), int(stim.wr_q[t]))
        lines.append(line)
    scalar, guards = scalar_actuator.run(clocks, branches, lines, 18, 25)

    different = 0
    for t in range(clocks):
        if scalar[t] is None:
            different += int(mask[t])
        else:
            different += int(not mask[t] or tuple(map(tuple, want[t])) != scalar[t])
    selections = sorted(set(expected.tag.tolist()))
    figures.append(f"scalar cross-check {clocks} clocks, {int(mask.sum())} pairs, "
                   f"selections {selections}, {guards} guard hits")
    expect(different == 0, f"vectorized and scalar models differ on {different} output lines")
    expect(int(np.count_nonzero(guard & expected.survives)) == guards,
           "guard counts differ between the models")
    expect(len(selections) == 3, "cross-check did not visit every selection")


def double_model():
    """Bit-exact against double precision on a realistic LUT: the -60 dB target holds."""
    rng = np.random.default_rng(104)
    clocks = 50000
    branches = 12
    poly = np.zeros((branches, 3), np.complex128)
    poly[0] = [1.02, 0.3 * np.exp(0.4j), 0.2 * np.exp(-0.3j)]
    poly[1:] = 0.05 * (rng.standard_normal((branches - 1, 3)) + 1j * rng.standard_normal((branches - 1, 3)))
    table, saturated = gmp.lut_float64(poly)
    expect(saturated == 0, "realistic LUT saturated")
    stim = model.Stimulus(clocks=clocks, branches=branches)
    stim.rst_n[:2] = 0
    stim.valid[:] = 1
    x = (rng.standard_normal((clocks, 2)) + 1j * rng.standard_normal((clocks, 2))) * 0.2 / np.sqrt(2)
    stim.pair[:, :, 0] = np.clip(np.round(x.real * 32768), -32768, 32767)
    stim.pair[:, :, 1] = np.clip(np.round(x.imag * 32768), -32768, 32767)
    stim.delay[:] = np.arange(branches) % 8
    stim.lag[:] = np.arange(branches) % 4
    t = 2
    for branch in range(branches):
        for node in range(64):
            stim.wr_valid[t] = 1
            stim.wr_branch[t] = branch
            stim.wr_node[t] = node
            stim.wr_i[t], stim.wr_q[t] = table[branch, node]
            t += 1
    stim.arm[t + 1] = 1
    stim.arm_sel[t + 1] = constants.SEL_BANK0
    stim.slot[t + 5] = 1
    expected = model.simulate(stim)
    magnitude = np.hypot(expected.pre_i, expected.pre_q)
    stim.limit[:] = int(np.quantile(magnitude, 0.999))
    out, _, over = model.finish(expected, stim.limit, 18, 25)
    reference = model.finish_float(expected, stim.limit[0])
    dpd = expected.tag != constants.SEL_BYPASS
    measured = out[dpd, :, 0] + 1j * out[dpd, :, 1]
    nmse = model.nmse_db(measured, reference[dpd])
    figures.append(f"bit-exact against double precision {nmse:.1f} dB NMSE, "
                   f"{float(over[dpd].mean()):.2%} of pairs limited")
    expect(nmse <= -60.0, f"bit-exact model {nmse:.1f} dB from the double-precision model")

    # the same LUT is the interpolated form of the polynomial, so the double model
    # stays close to the polynomial GMP itself
    xs = x.reshape(-1)[2 * (t + 6):]
    gmp_out = gmp.evaluate(xs, stim.delay[0], stim.lag[0], poly, wrap=False) * 32768
    float_lut = model.float_branch_sum(
        np.round(xs.real * 32768).astype(np.int64), np.round(xs.imag * 32768).astype(np.int64),
        np.stack([table]), np.zeros(len(xs), np.int64),
        np.repeat(stim.delay[:1], len(xs), axis=0), np.repeat(stim.lag[:1], len(xs), axis=0),
        np.zeros(len(xs), np.int64))
    skip = 32
    error = model.nmse_db(float_lut[skip:], gmp_out[skip:])
    figures.append(f"interpolated LUT against the polynomial {error:.1f} dB")
    expect(error <= -45.0, f"interpolated LUT {error:.1f} dB from its polynomial")


def main():
    for check in (package_constants, cordic_precision, limiter_invariant, scalar_cross_check,
                  double_model):
        before = len(failures)
        try:
            check()
        except Exception as error:
            failures.append(f"{check.__name__}: {type(error).__name__}: {error}")
        status = "ok" if len(failures) == before else "FAILED"
        print(f"  {check.__name__}: {status}")
    for line in figures:
        print("  " + line)
    for line in failures:
        print("  " + line)
    status = "FAIL" if failures else "PASS"
    print(f"{status} actuator model: {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
