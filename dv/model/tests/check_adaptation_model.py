#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from ozk_model import actuator, adapt, gmp, metrics  # noqa: E402
from ozk_model.constants import COEFFS, FULL_SCALE, SAMPLE_RATE, SEL_BANK0  # noqa: E402

try:
    from ozk_model import waveform
except ImportError:
    waveform = None

failures = []
figures = []
SMALL_SIGNAL_GAIN = 2.0


def expect(condition, text):
    if not condition:
        failures.append(text)


def nr(samples, rms, seed, carriers=((100, 30, 0.0),)):
    if waveform is None:
        raise RuntimeError("ozk_model.waveform is not available")
    x = waveform.nr_waveform(samples, carriers, seed=seed)
    return waveform.clip_to_crest(x, rms, 8.0)


def rapp_pa(u, gain=SMALL_SIGNAL_GAIN, smoothness=1.0, saturation=1.0, am_pm=0.3):
    """Memoryless PA: Rapp AM/AM and a quadratic AM/PM, output saturation in full-scale units."""
    amplitude = np.abs(gain * u)
    compression = (1 + (amplitude / saturation) ** (2 * smoothness)) ** (1 / (2 * smoothness))
    return gain * u / compression * np.exp(1j * am_pm * amplitude ** 2)


def memory_pa(u):
    """Wiener PA: a short FIR ahead of the memoryless model."""
    v = u + 0.12 * np.roll(u, 1) - 0.04 * np.roll(u, 2)
    return rapp_pa(v)


def ilc_laws():
    """Linear ILC converges below 2/Jmax and is flagged above it. With Jmax measured in
    iteration 1 the step bound halves 2.2, 2.5 and 3/Jmax there and aborts 5/Jmax; without
    it the error check alone flags a growing error."""
    yd = nr(8192, 0.2, 5)
    jmax = SMALL_SIGNAL_GAIN
    start = None
    for factor in (0.25, 1.0, 1.5, 1.9):
        cfg = adapt.IlcConfig(iterations=8, gamma=factor / jmax, gavg=jmax, measure_jmax=True)
        result = adapt.run_ilc(rapp_pa, yd, cfg)
        start = result.nmse[0]
        decreasing = all(b < a for a, b in zip(result.error_norms, result.error_norms[1:]))
        expect(decreasing and result.detections == 0 and not result.aborted,
               f"gamma {factor}/Jmax did not converge cleanly: {result.nmse}")
        figures.append(f"ILC gamma {factor}/Jmax: NMSE {result.nmse[0]:.1f} to "
                       f"{result.nmse[-1]:.1f} dB in 8 iterations, no detection")
    expect(result.loop_jmax == adapt.loop_gain_word(1.0),
           f"measured Jmax word {result.loop_jmax}, expected {adapt.loop_gain_word(1.0)}")

    for factor in (2.2, 2.5, 3.0):
        cfg = adapt.IlcConfig(iterations=8, gamma=factor / jmax, gavg=jmax, measure_jmax=True)
        result = adapt.run_ilc(rapp_pa, yd, cfg)
        expect(result.detections == 1 and result.bounded_at == [1] and not result.aborted,
               f"gamma {factor}/Jmax: detections {result.detected_at}, by the bound {result.bounded_at}")
        expect(abs(result.steps[0] - factor / 2 / jmax) < 1e-12,
               f"gamma {factor}/Jmax: iteration 1 wrote u2 with step {result.steps[0]:.4f}")
        decreasing = all(b < a for a, b in zip(result.error_norms, result.error_norms[1:]))
        expect(decreasing and result.nmse[-1] < start - 20,
               f"gamma {factor}/Jmax: no convergence after the halving, NMSE {result.nmse}")
        figures.append(f"ILC gamma {factor}/Jmax: halved by the step bound in iteration 1, "
                       f"NMSE {result.nmse[-1]:.1f} dB")

    cfg = adapt.IlcConfig(iterations=8, gamma=5 / jmax, gavg=jmax, measure_jmax=True)
    result = adapt.run_ilc(rapp_pa, yd, cfg)
    expect(result.aborted and result.detections == 2 and result.bounded_at == [1, 1],
           f"gamma 5/Jmax did not abort in iteration 1: {result.detected_at}, {result.bounded_at}")
    figures.append(f"ILC gamma 5/Jmax: halved and aborted by the step bound in iteration "
                   f"{len(result.nmse)}")

    # error check alone, no Jmax measured
    for factor in (2.5, 3.0):
        cfg = adapt.IlcConfig(iterations=8, gamma=factor / jmax, gavg=jmax)
        result = adapt.run_ilc(rapp_pa, yd, cfg)
        expect(result.detections >= 1 and not result.bounded_at,
               f"gamma {factor}/Jmax without Jmax was not flagged by the error check")
        first = result.detected_at[0] if result.detected_at else 0
        expect(first < 3 or result.error_norms[first - 1] > 2 * min(result.error_norms[1:first - 1]),
               f"gamma {factor}/Jmax without Jmax flagged in iteration {first} before the error doubled")
        figures.append(f"ILC gamma {factor}/Jmax without Jmax: error check in iteration {first}, "
                       f"{'aborted' if result.aborted else 'converging'} at {result.nmse[-1]:.1f} dB")
    for factor in (1.0, 1.9):
        cfg = adapt.IlcConfig(iterations=8, gamma=factor / jmax, gavg=jmax)
        result = adapt.run_ilc(rapp_pa, yd, cfg)
        expect(result.detections == 0, f"gamma {factor}/Jmax without Jmax flagged in {result.detected_at}")

    # automatic step from the first measurement
    cfg = adapt.IlcConfig(iterations=8, gamma=0.0, gavg=jmax, auto_step=True,
                          threshold=0.02)
    result = adapt.run_ilc(rapp_pa, yd, cfg)
    j_min, j_max = result.gains
    expect(abs(result.steps[0] - 2 / (j_min + j_max)) < 1e-12, "automatic step is not 2/(Jmin+Jmax)")
    expect(result.nmse[-1] < -60, f"automatic step reached only {result.nmse[-1]:.1f} dB")
    figures.append(f"ILC automatic step: Jmin {j_min:.3f}, Jmax {j_max:.3f}, "
                   f"NMSE {result.nmse[-1]:.1f} dB")

    # gain law, fallback below the threshold, and clipping to the PA maximum input
    cfg = adapt.IlcConfig(iterations=4, law="gain", beta=1.0, gamma=1 / jmax,
                          gavg=jmax, threshold=0.05, pa_max=0.3)
    result = adapt.run_ilc(rapp_pa, yd, cfg)
    expect(np.max(np.abs(result.u)) <= 0.3 + 1e-12, "u above the PA maximum input")
    expect(result.nmse[-1] < result.nmse[0] - 20, f"gain law: NMSE {result.nmse}")
    figures.append(f"ILC gain law: NMSE {result.nmse[0]:.1f} to {result.nmse[-1]:.1f} dB "
                   "in 4 iterations")
    u = np.array([0.1, 0.1, 0.1])
    y = np.array([0.2, 0.01, 0.2j])
    e = np.array([0.01, 0.01, 0.01])
    updated = adapt.gain_update(u, e, y, beta=1.0, gamma=0.5, threshold=0.05)
    expect(np.allclose(updated, [0.105, 0.105, 0.1 - 0.005j]), "gain law or its fallback is wrong")


def averaging():
    """Coherent averaging of noise gains 10 log10(L) within 0.5 dB."""
    rng = np.random.default_rng(201)
    worst = 0.0
    for log2_l in range(7):
        repetitions = 1 << log2_l
        noise = (rng.standard_normal((repetitions, 8192))
                 + 1j * rng.standard_normal((repetitions, 8192))) / np.sqrt(2)
        average = adapt.coherent_average(noise)
        gain = -10 * np.log10(np.mean(np.abs(average) ** 2))
        worst = max(worst, abs(gain - adapt.averaging_gain_db(repetitions)))
    expect(worst <= 0.5, f"averaging gain off by {worst:.2f} dB")
    figures.append(f"averaging gain within {worst:.2f} dB of 10 log10(L) for L = 1 to 64")


def alignment():
    """Delay search and refinement within 0.005 samples, alignment below -50 dB."""
    x = nr(8192, 0.25, 7, carriers=((100, 30, -50.0), (100, 30, 50.0)))
    frequency = np.fft.fftfreq(len(x))
    error_filter = adapt.farrow_error_db(adapt.DEFAULT_FARROW, 100e6 / SAMPLE_RATE)
    error_lagrange = adapt.farrow_error_db(adapt.lagrange_farrow(3), 100e6 / SAMPLE_RATE)
    expect(error_filter < -70, f"Farrow error {error_filter:.1f} dB over 100 MHz")
    worst_delay = 0.0
    worst_coarse = 0.0
    worst_nmse = -np.inf
    gain = 0.6 * np.exp(0.7j)
    for frac in np.arange(0, 1, 0.05):
        tau = 41 + frac
        y = gain * np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * tau))
        found = adapt.search_delay(y, x, first_lag=8, lags=64)
        expect(not found.out_of_window, "delay found out of window")
        worst_delay = max(worst_delay, abs(found.delay + found.frac - tau))
        worst_coarse = max(worst_coarse, abs(found.peak_lag + found.coarse_frac - tau))
        shifted, _ = adapt.fractional_advance(y, found.delay + found.frac)
        measured = adapt.complex_gain(shifted, x)
        aligned, _ = adapt.normalize(y, found.delay + found.frac, 1 / measured)
        worst_nmse = max(worst_nmse, metrics.band_nmse_db(aligned, x, SAMPLE_RATE, -100e6, 100e6))
    expect(worst_delay <= 0.005, f"delay estimate off by {worst_delay:.4f} samples")
    expect(worst_nmse <= -50, f"alignment NMSE {worst_nmse:.1f} dB")
    figures.append(f"alignment: parabola alone {worst_coarse:.3f}, refined {worst_delay:.4f} "
                   f"samples, in-band NMSE {worst_nmse:.1f} dB")
    figures.append(f"Farrow error over 100 MHz: least-squares design {error_filter:.1f} dB, "
                   f"cubic Lagrange {error_lagrange:.1f} dB")

    # a delay just outside the window peaks on a guard lag
    for tau in (7.2, 72.1):
        y = gain * np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * tau))
        expect(adapt.search_delay(y, x, first_lag=8, lags=64).out_of_window,
               f"delay {tau} outside the window not flagged")


def least_squares():
    """Loaded Cholesky matches lstsq, and its failure checks trigger."""
    rng = np.random.default_rng(202)
    x = nr(4096, 0.25, 9)
    delay = np.array([0, 1, 2, 0, 3, 1, 0, 0, 0, 0, 0, 0])
    lag = np.array([0, 0, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0])

    # a lagged branch at power 0 repeats an unlagged column, so it is left out
    coeff_map = [gmp.CoeffMap(k, p) for k in (0, 1, 2) for p in (0, 1, 2)]
    coeff_map += [gmp.CoeffMap(k, p) for k in (3, 5) for p in (1, 2)]
    coeff_map += [gmp.CoeffMap(4, p) for p in (0, 1)]
    coeff_map += [gmp.CoeffMap(0, 0, False)] * (COEFFS - len(coeff_map))
    h = gmp.basis(x, delay, lag, coeff_map)
    theta = (rng.standard_normal(h.shape[1]) + 1j * rng.standard_normal(h.shape[1])) * 0.1
    u = h @ theta + 1e-4 * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
    reference = gmp.solve_lstsq(h, u)
    gram, rhs = gmp.gram_and_rhs(h, u)
    solved = gmp.solve_cholesky(gram, rhs)
    difference = np.linalg.norm(solved.theta - reference) / np.linalg.norm(reference)
    expect(solved.ok and difference < 1e-6, f"Cholesky differs from lstsq by {difference:.2e}")
    true_condition = np.linalg.cond(gram)
    figures.append(f"LS: Cholesky against lstsq {difference:.1e}, condition estimate "
                   f"{solved.condition:.3g} against true {true_condition:.3g}")

    # column scaling by powers of two is undone
    scale = 2.0 ** -np.arange(h.shape[1] % 5 + 1, h.shape[1] % 5 + 1 + h.shape[1])
    scaled = h * scale
    gram_s, rhs_s = gmp.gram_and_rhs(scaled, u)
    unscaled = gmp.solve_cholesky(gram_s, rhs_s, scale=scale)
    expect(np.allclose(unscaled.theta, reference, rtol=1e-5, atol=1e-8),
           "column scaling not removed")

    # loading lambda trace / 32 shrinks the solution towards zero
    loaded = gmp.solve_cholesky(gram, rhs, loading=1e-3)
    expected_loaded = np.linalg.solve(gram + np.eye(len(rhs)) * 1e-3 * np.trace(gram).real / COEFFS,
                                      rhs)
    expect(np.allclose(loaded.theta, expected_loaded, rtol=1e-8), "diagonal loading differs")

    # one damped Gauss-Newton step on an identity plant lands on the target set
    theta_live = theta + 0.05 * (rng.standard_normal(len(theta)) + 1j * rng.standard_normal(len(theta)))
    error = h @ theta - h @ theta_live
    tracked = adapt.tracking_update(x, error, 1.0, 1.0, theta_live, delay, lag, coeff_map)
    expect(np.allclose(tracked, theta, atol=1e-9), "tracking step does not reach the target set")
    half = adapt.tracking_update(x, error, 1.0, 0.5, theta_live, delay, lag, coeff_map)
    expect(np.allclose(half, (theta + theta_live) / 2, atol=1e-9), "tracking damping is not mu")

    failed = gmp.solve_cholesky(gram, rhs, cond_limit=solved.condition / 2)
    expect(not failed.ok and failed.reason == "condition", "condition limit not applied")
    failed = gmp.solve_cholesky(gram, rhs, norm_limit=solved.norm / 2)
    expect(not failed.ok and failed.reason == "norm", "norm limit not applied")
    singular = np.concatenate([h, h[:, :1]], axis=1)
    gram_bad, rhs_bad = gmp.gram_and_rhs(singular, u)
    gram_bad[-1, -1] -= 1e-9 * abs(gram_bad[-1, -1])
    failed = gmp.solve_cholesky(gram_bad, rhs_bad)
    expect(not failed.ok and failed.reason in ("pivot", "condition"),
           "rank-deficient Gram not rejected")


def lut_generation():
    """FP32 Horner within one LSB of float64, saturation counted."""
    rng = np.random.default_rng(203)
    poly = (rng.standard_normal((12, 4)) + 1j * rng.standard_normal((12, 4))) * 0.3
    poly[:, 0] += 1
    wide, saturated64 = gmp.lut_float64(poly)
    narrow, saturated32 = gmp.lut_fp32(poly)
    fused, _ = gmp.lut_fp32(poly, fused=True)
    worst = int(max(np.max(np.abs(wide - narrow)), np.max(np.abs(wide - fused))))
    expect(worst <= 1, f"FP32 Horner differs from float64 by {worst} LSB")
    expect(saturated64 == 0 and saturated32 == 0, "unexpected LUT saturation")
    poly[3, 1] = 6.0
    _, saturated = gmp.lut_fp32(poly)
    expect(saturated > 0, "saturation not counted")
    # the generator's order, with two coefficients sharing a branch and power
    coeff_map = [gmp.CoeffMap(k % 12, k // 12) for k in range(36)][:32]
    coeff_map[31] = gmp.CoeffMap(0, 1)
    theta = (rng.standard_normal(32) + 1j * rng.standard_normal(32)) * 0.2
    ordered, _ = gmp.lut_generator(theta, coeff_map, 12)
    combined, _ = gmp.lut_float64(gmp.branch_polynomials(theta, coeff_map, 12))
    order_error = int(np.max(np.abs(ordered - combined)))
    expect(order_error <= 1, f"LUT generator order differs by {order_error} LSB")
    disabled = list(coeff_map)
    disabled[5] = gmp.CoeffMap(5, 0, False)
    compact, _ = gmp.lut_generator(np.delete(theta, 5), disabled, 12)
    full, _ = gmp.lut_generator(theta, disabled, 12)
    expect(np.array_equal(compact, full), "theta per entry and per enabled entry differ")

    r = np.arange(64) / 64
    direct = np.polyval(poly[0, ::-1], r ** 2)
    expect(np.allclose(wide[0, :, 0], np.clip(np.rint(direct.real * 8192), -32768, 32767)),
           "LUT node values are not LUT(r) at r = i/64")
    figures.append(f"LUT generation: FP32 Horner within {worst} LSB of float64, generator "
                   f"order within {order_error} LSB, {saturated} saturated nodes with one "
                   "coefficient at 6.0")


def metric_definitions():
    rng = np.random.default_rng(204)
    yd = rng.standard_normal(1000) + 1j * rng.standard_normal(1000)
    expect(abs(metrics.nmse_db(yd * 1.01, yd) - 10 * np.log10(1e-4)) < 1e-9, "NMSE definition")
    x = nr(16384, 0.25, 11)
    clean = metrics.aclr_db(x, SAMPLE_RATE, 100e6, 100e6)
    distorted = metrics.aclr_db(rapp_pa(x * 1.5), SAMPLE_RATE, 100e6, 100e6)
    expect(clean < -45 and distorted > clean + 10, f"ACLR clean {clean:.1f}, PA {distorted:.1f}")
    figures.append(f"ACLR of the NR carrier {clean:.1f} dB, through the PA {distorted:.1f} dB")


def ilc_dpd_chain():
    """ILC on a PA with memory, GMP fit from yd to u*, LUTs in the bit-exact actuator."""
    yd = nr(8192, 0.18, 13)
    cfg = adapt.IlcConfig(iterations=8, gamma=1 / SMALL_SIGNAL_GAIN,
                          gavg=SMALL_SIGNAL_GAIN)
    result = adapt.run_ilc(memory_pa, yd, cfg)
    branches = 12
    delay = np.array([0, 1, 2, 0, 1, 0, 0, 0, 0, 0, 0, 0])
    lag = np.array([0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0])
    coeff_map = [gmp.CoeffMap(k, p) for p in range(3) for k in range(5)]
    coeff_map += [gmp.CoeffMap(0, 3)]
    coeff_map += [gmp.CoeffMap(0, 0, False)] * (COEFFS - len(coeff_map))
    packed = [entry.pack() for entry in coeff_map]
    expect([gmp.CoeffMap.unpack(word) for word in packed] == coeff_map, "coeff_map packing")
    theta = adapt.fit_gmp(yd, result.u, delay, lag, coeff_map)
    poly = gmp.branch_polynomials(theta, coeff_map, branches)
    table, saturated = gmp.lut_generator(theta, coeff_map, branches)
    reference, _ = gmp.lut_float64(poly)
    expect(saturated == 0, "DPD LUT saturated")
    expect(np.max(np.abs(table - reference)) <= 1, "LUT generator order off the float64 LUT")

    # yd through the actuator model, then the PA
    pairs = len(yd) // 2
    clocks = 2 * pairs + branches * 64 + 64
    stim = actuator.Stimulus(clocks=clocks, branches=branches)
    stim.limit[:] = 65535
    stim.delay[:] = delay
    stim.lag[:] = lag
    t = 0
    for branch in range(branches):
        for node in range(64):
            stim.wr_valid[t] = 1
            stim.wr_branch[t] = branch
            stim.wr_node[t] = node
            stim.wr_i[t], stim.wr_q[t] = table[branch, node]
            t += 1
    stim.arm[t] = 1
    stim.arm_sel[t] = SEL_BANK0
    start = t + 4
    codes = np.stack([np.round(yd.real * FULL_SCALE), np.round(yd.imag * FULL_SCALE)], axis=1)
    codes = np.clip(codes, -32768, 32767).astype(np.int64)
    repeated = np.concatenate([codes, codes, codes])
    stim.valid[start:] = 1
    stim.slot[start] = 1
    stim.pair[start:] = repeated[:2 * (clocks - start)].reshape(-1, 2, 2)
    expected = actuator.simulate(stim)
    out, _, _ = actuator.finish(expected, stim.limit, 0, 0)
    u_hw = (out[start + pairs:start + 2 * pairs, :, 0] + 1j * out[start + pairs:start + 2 * pairs, :, 1])
    u_hw = u_hw.reshape(-1) / FULL_SCALE
    ilc_nmse = metrics.nmse_db(memory_pa(result.u), yd)
    dpd_nmse = metrics.nmse_db(memory_pa(u_hw), yd)
    open_loop = metrics.nmse_db(memory_pa(yd / SMALL_SIGNAL_GAIN), yd)
    expect(dpd_nmse < -40, f"ILC-DPD through the actuator model reached {dpd_nmse:.1f} dB")
    figures.append(f"ILC-DPD chain: no DPD {open_loop:.1f} dB, ILC {ilc_nmse:.1f} dB, "
                   f"GMP LUTs in the bit-exact actuator {dpd_nmse:.1f} dB")


def main():
    for check in (ilc_laws, averaging, alignment, least_squares, lut_generation,
                  metric_definitions, ilc_dpd_chain):
        before = len(failures)
        try:
            check()
        except Exception as error:
            failures.append(f"{check.__name__}: {type(error).__name__}: {error}")
        print(f"  {check.__name__}: {'ok' if len(failures) == before else 'FAILED'}")
    for line in figures:
        print("  " + line)
    for line in failures:
        print("  " + line)
    status = "FAIL" if failures else "PASS"
    print(f"{status} adaptation model: {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
