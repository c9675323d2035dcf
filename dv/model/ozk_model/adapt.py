from dataclasses import dataclass, field

import numpy as np

from . import gmp


FARROW_TAPS = np.arange(-2, 4)
FARROW_DEGREE = 3
FARROW_BAND = 0.17


def lagrange_farrow(order=3):
    """Tap offsets and Farrow matrix of an odd-order Lagrange interpolator."""
    if order % 2 == 0:
        raise ValueError("order must be odd")
    half = (order + 1) // 2
    taps = np.arange(-half + 1, half + 1)
    matrix = np.zeros((len(taps), order + 1))
    for j, tap in enumerate(taps):
        poly = np.poly1d([1.0])
        for other in taps:
            if other != tap:
                poly *= np.poly1d([1.0, -other]) / (tap - other)
        coeffs = poly.coeffs[::-1]
        matrix[j, :len(coeffs)] = coeffs
    return taps, matrix


def ls_farrow(taps=FARROW_TAPS, degree=FARROW_DEGREE, band=FARROW_BAND, grid=64):
    """Least-squares Farrow design: tap weights w_j(mu) = sum_p C[j, p] mu^p such that
    sum_j w_j(mu) exp(i w tap_j) fits exp(i w mu) for |f| <= band and mu in [0, 1)."""
    taps = np.asarray(taps)
    mus = (np.arange(grid) + 0.5) / grid
    omegas = 2 * np.pi * np.linspace(-band, band, 4 * grid)
    rows = []
    target = []
    for mu in mus:
        powers = mu ** np.arange(degree + 1)
        for omega in omegas:
            phase = np.exp(1j * omega * taps)
            rows.append(np.outer(phase, powers).reshape(-1))
            target.append(np.exp(1j * omega * mu))
    rows = np.array(rows)
    target = np.array(target)
    system = np.concatenate([rows.real, rows.imag])
    goal = np.concatenate([target.real, target.imag])
    solution, *_ = np.linalg.lstsq(system, goal, rcond=None)
    return taps, solution.reshape(len(taps), degree + 1)


DEFAULT_FARROW = ls_farrow()


@dataclass(frozen=True)
class FixedFarrow:
    """Farrow filter of the observation unit: integer coefficients, weights by
    integer Horner's rule from a Q0.16 fraction."""
    taps: np.ndarray
    coeff: np.ndarray
    coeff_frac: int = 16
    mu_bits: int = 13
    weight_frac: int = 13

    def weight_words(self, fraction):
        mu = int(fraction) >> (16 - self.mu_bits)
        shift = self.coeff_frac - self.weight_frac
        words = []
        for row in self.coeff:
            acc = int(row[-1])
            for value in row[-2::-1]:
                acc = ((acc * mu) >> self.mu_bits) + int(value)
            words.append((acc + (1 << (shift - 1))) >> shift)
        return np.array(words)

    def weights(self, fraction):
        return self.weight_words(fraction) / float(1 << self.weight_frac)


# coefficient of tap -2 to 3 (rows) at powers 0 to 3 of the fraction, Q2.16
FARROW_COEFF = np.array([
    [-31, 5133, -6723, 1596],
    [93, -38292, 56967, -18701],
    [65458, -16799, -96835, 48151],
    [-26, 66017, 47617, -48151],
    [66, -19538, 863, 18701],
    [-25, 3526, -1936, -1596],
])

DESIGN_FARROW = FixedFarrow(FARROW_TAPS, FARROW_COEFF)


def farrow_error_db(farrow, band, grid=33):
    """Worst-fraction NMSE of the interpolator over |f| <= band against an ideal shift."""
    taps, matrix = farrow
    omegas = 2 * np.pi * np.linspace(-band, band, 257)
    worst = -np.inf
    for mu in np.linspace(0, 1, grid, endpoint=False):
        weights = matrix @ (mu ** np.arange(matrix.shape[1]))
        response = np.exp(1j * np.outer(omegas, taps)) @ weights
        error = np.mean(np.abs(response - np.exp(1j * omegas * mu)) ** 2)
        worst = max(worst, 10 * np.log10(max(error, 1e-30)))
    return float(worst)


def fractional_advance(x, tau, farrow=DEFAULT_FARROW, wrap=True):
    """x(n + tau) for every n, through a Farrow interpolator. A FixedFarrow
    takes tau rounded to 16 fraction bits, as the fraction register holds it.

    Returns the shifted signal and a mask of samples whose window stays
    inside x (all true when wrap is set)."""
    x = np.asarray(x)
    count = len(x)
    whole = int(np.floor(tau))
    mu = tau - whole
    if isinstance(farrow, FixedFarrow):
        taps = farrow.taps
        fraction = int(np.floor(mu * 65536 + 0.5))
        whole += fraction >> 16
        weights = farrow.weights(fraction & 0xFFFF)
    else:
        taps, matrix = farrow
        weights = matrix @ (mu ** np.arange(matrix.shape[1]))
    n = np.arange(count)
    out = np.zeros(count, np.result_type(x, np.complex128))
    keep = np.ones(count, bool)
    for weight, tap in zip(weights, taps):
        source = n + whole + tap
        if wrap:
            out += weight * x[source % count]
        else:
            inside = (source >= 0) & (source < count)
            keep &= inside
            out += weight * np.where(inside, x[np.clip(source, 0, count - 1)], 0)
    return out, keep


def periodic_delay(x, tau):
    """x(n - tau) of a signal that repeats every len(x) samples, exact by DFT."""
    x = np.asarray(x)
    frequency = np.fft.fftfreq(len(x))
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * frequency * tau))


COND_FRAC = 16
COND_SCALE_BITS = 3
COND_MAX = (1 << (COND_FRAC + 1)) - 1
FARROW_TERM_SHIFT = 4


def condition_fixed(obs, log2_l, delay, fraction, farrow=DESIGN_FARROW):
    """y_norm of an averaged pass with c = 1 as integers, 1.0 being 65536.

    The OBS sums are scaled by (S * 8 + L/2) >> log2 L and read circularly
    from D - 2 through the Farrow with its integer weights for the Q0.16
    fraction. Each product is shifted right by 4 before the sum, which is
    then rounded half up to Q2.16 and saturated."""
    obs = np.asarray(obs)
    count = len(obs)
    words = farrow.weight_words(fraction)
    final = farrow.weight_frac - FARROW_TERM_SHIFT
    n = np.arange(count)
    parts = []
    for part in (obs.real, obs.imag):
        scaled = ((np.rint(part).astype(np.int64) << COND_SCALE_BITS) + ((1 << log2_l) >> 1)) >> log2_l
        acc = np.zeros(count, np.int64)
        for word, tap in zip(words, farrow.taps):
            acc += (int(word) * scaled[(n + delay + tap) % count]) >> FARROW_TERM_SHIFT
        parts.append(np.clip((acc + (1 << (final - 1))) >> final, -COND_MAX - 1, COND_MAX))
    return parts[0] + 1j * parts[1]


def pass_gain_extremes(y_norm, ref, threshold):
    """Jmin and Jmax by their definition, min and max of |y_norm| / (|g| |yd|).

    y_norm is the Q2.16 stream and REF the Q1.15 reference, both integers.
    Samples with |yd| at or above the threshold count. g = S / E from the
    sums of the gain pass, whose y operand is y_norm >> 2."""
    y_norm = np.asarray(y_norm)
    ref = np.asarray(ref)
    y16 = (y_norm.real.astype(np.int64) >> 2) + 1j * (y_norm.imag.astype(np.int64) >> 2)
    g = complex_gain(y16 / 16384.0, ref / 32768.0)
    ref_mag = np.abs(ref)
    use = ref_mag >= threshold
    if not np.any(use):
        raise ValueError("no REF magnitude reaches the threshold")
    ratio = (np.abs(y_norm[use]) / 65536.0) / (ref_mag[use] / 32768.0) / abs(g)
    return float(ratio.min()), float(ratio.max())


def correlation(y, ref, lag):
    """Circular sum of y(n + lag) ref*(n) over the length of ref."""
    count = len(ref)
    return np.sum(y[(np.arange(count) + lag) % len(y)] * np.conj(ref))


def parabola_offset(left, centre, right):
    denominator = left - 2 * centre + right
    if denominator == 0:
        return 0.0
    return 0.5 * (left - right) / denominator


@dataclass
class Alignment:
    delay: int
    frac: float
    out_of_window: bool
    coarse_frac: float
    peak_lag: int


def search_delay(y, ref, first_lag, lags, length=1024, farrow=DEFAULT_FARROW,
                 refine_length=None):
    """Integer search over [first_lag, first_lag + lags) with one guard lag each side,
    parabolic fit, then refinement through the Farrow at delta -/+ 1/4.

    The model is y(n) ~ g ref(n - tau); the result tau = delay + frac with
    frac in [0, 1). The search uses length samples of ref and the refinement
    refine_length samples (all of ref when not given)."""
    ref = np.asarray(ref)
    search = ref[:length]
    window = np.arange(first_lag - 1, first_lag + lags + 1)
    power = np.array([abs(correlation(y, search, lag)) ** 2 for lag in window])
    peak = int(np.argmax(power))
    if peak == 0 or peak == len(window) - 1:
        return Alignment(int(window[peak]), 0.0, True, 0.0, int(window[peak]))
    lag = int(window[peak])
    delta = parabola_offset(power[peak - 1], power[peak], power[peak + 1])

    fine = ref[:refine_length] if refine_length else ref
    refined = []
    for step in (-0.25, 0.0, 0.25):
        shifted, _ = fractional_advance(y, lag + delta + step, farrow)
        refined.append(abs(correlation(shifted, fine, 0)) ** 2)
    delta2 = delta + 0.25 * parabola_offset(*refined)
    tau = lag + delta2
    whole = int(np.floor(tau))
    return Alignment(whole, float(tau - whole), False, float(delta), lag)


def complex_gain(y, yd):
    """g = sum y yd* / sum |yd|^2."""
    return np.sum(y * np.conj(yd)) / np.sum(np.abs(yd) ** 2)


def normalize(y, tau, correction, farrow=DEFAULT_FARROW, wrap=True):
    shifted, keep = fractional_advance(y, tau, farrow, wrap)
    return correction * shifted, keep


def gain_extremes(u, y_norm, yd, threshold):
    """Smallest and largest |y_norm| / |u| where |yd| is at or above the threshold."""
    use = (np.abs(yd) >= threshold) & (np.abs(u) > 0)
    gains = np.abs(y_norm[use]) / np.abs(u[use])
    return float(gains.min()), float(gains.max())


def optimal_step(j_min, j_max):
    return 2.0 / (j_min + j_max)


def coherent_average(repetitions):
    return np.mean(np.asarray(repetitions), axis=0)


def clip_magnitude(u, pa_max):
    magnitude = np.abs(u)
    factor = np.where(magnitude > pa_max, pa_max / np.maximum(magnitude, 1e-300), 1.0)
    return u * factor


def ilc_init(yd, gavg):
    return np.asarray(yd) / gavg


def linear_update(u, e, gamma):
    return u + gamma * e


def gain_update(u, e, y, beta, gamma, threshold):
    """u + beta e u / y, falling back to u + gamma e where |y| is below the threshold."""
    low = np.abs(y) < threshold
    safe = np.where(low, 1.0, y)
    return np.where(low, u + gamma * e, u + beta * e * u / safe)


def step_word(step):
    """Q3.13 register word of a step, rounded to nearest."""
    return min(65535, int(np.floor(step * 8192 + 0.5)))


def loop_gain_word(gain):
    """Q4.12 word of a loop gain extreme, rounded to nearest and saturated."""
    return min(65535, int(np.floor(gain * 4096 + 0.5)))


def step_exceeds_bound(step, jmax, init_gain):
    """Step bound of the linear law on the register words; a zero Jmax leaves it out."""
    return jmax != 0 and step * jmax > init_gain << 13


@dataclass
class IlcConfig:
    iterations: int = 8
    law: str = "linear"
    gamma: float = 0.5
    beta: float = 1.0
    rho: float = 2.0
    gavg: float = 1.0
    threshold: float = 0.0
    pa_max: float = np.inf
    auto_step: bool = False

    # step bound: CH_LOOP_GAIN.JMAX (0 leaves the bound out), or taken from
    # the first measurement; ILC_INIT_GAIN and CH_ALIGN_STEP words, 0 for the
    # nearest word to 1/gavg and gamma
    loop_jmax: int = 0
    measure_jmax: bool = False
    init_gain: int = 0
    step: int = 0


@dataclass
class IlcResult:
    u: np.ndarray
    aborted: bool
    detections: int
    detected_at: list = field(default_factory=list)
    bounded_at: list = field(default_factory=list)
    nmse: list = field(default_factory=list)
    error_norms: list = field(default_factory=list)
    steps: list = field(default_factory=list)
    gains: tuple = None
    loop_jmax: int = 0


def run_ilc(measure, yd, cfg):
    """Iterations 1..K of the learning loop on a measured plant.

    measure(u) returns the aligned, gain-normalized (and, where wanted,
    averaged) PA output for the input u. Every update applies the step bound
    and, from iteration 2, the error check against rho times R, with R = 2 E(1),
    then E(2), then the smallest norm since. The first detection halves gamma
    and beta, makes E(k) the reference (2 E(1) in iteration 1) and reruns the
    update from the intact u_k, which applies both checks again. A second
    detection aborts."""
    yd = np.asarray(yd)
    u = ilc_init(yd, cfg.gavg)
    gamma = cfg.gamma
    beta = cfg.beta
    step = cfg.step or step_word(cfg.gamma)
    init_gain = cfg.init_gain or step_word(1 / cfg.gavg)
    jmax = cfg.loop_jmax
    reference = None
    detections = 0
    result = IlcResult(u=u, aborted=False, detections=0)

    def diverged(k, norm):
        bound = cfg.law == "linear" and step_exceeds_bound(step, jmax, init_gain)
        error = k >= 2 and reference is not None and norm > cfg.rho * reference
        return bound, bound or error

    for k in range(1, cfg.iterations + 1):
        y = measure(u)
        e = yd - y
        norm = float(np.sum(np.abs(e) ** 2))
        result.error_norms.append(norm)
        result.nmse.append(float(10 * np.log10(norm / np.sum(np.abs(yd) ** 2))))

        if k == 1 and cfg.auto_step:
            result.gains = gain_extremes(u, y, yd, cfg.threshold)
            gamma = optimal_step(*result.gains)
            step = min(65535, int(np.floor(gamma * 8192)))

        # the measured output is normalized, so |y|/|u| is Jmax over the init gain
        if k == 1 and cfg.measure_jmax:
            _, ratio = gain_extremes(u, y, yd, cfg.threshold)
            jmax = loop_gain_word(ratio * init_gain / 8192)
            result.loop_jmax = jmax

        bound, flagged = diverged(k, norm)
        if flagged:
            detections += 1
            result.detected_at.append(k)
            if bound:
                result.bounded_at.append(k)
            if detections == 1:
                gamma /= 2
                beta /= 2
                step >>= 1
                reference = 2 * norm if k == 1 else norm

                # the rerun meets the same norm and the halved step
                bound, flagged = diverged(k, norm)
                if flagged:
                    detections += 1
                    if bound:
                        result.bounded_at.append(k)
            if detections >= 2:
                result.aborted = True
                break
        elif k == 1:
            reference = 2 * norm
        elif k == 2:
            reference = norm
        else:
            reference = min(reference, norm)

        if cfg.law == "gain":
            u_next = gain_update(u, e, y, beta, gamma, cfg.threshold)
        else:
            u_next = linear_update(u, e, gamma)
        result.steps.append(beta if cfg.law == "gain" else gamma)
        u = clip_magnitude(u_next, cfg.pa_max)
    result.u = u
    result.detections = detections
    return result


def fit_gmp(yd, u_star, delay, lag, coeff_map, wrap=True):
    h = gmp.basis(yd, delay, lag, coeff_map, wrap)
    return gmp.solve_lstsq(h, u_star)


def tracking_update(x, e, gamma, mu, theta_live, delay, lag, coeff_map, wrap=True):
    """Damped Gauss-Newton step: fit delta theta to gamma e on the live basis."""
    h = gmp.basis(x, delay, lag, coeff_map, wrap)
    delta = gmp.solve_lstsq(h, gamma * np.asarray(e))
    return np.asarray(theta_live) + mu * delta


def averaging_gain_db(repetitions):
    """Expected noise power reduction of coherent averaging, in dB."""
    return 10 * np.log10(repetitions)

