from dataclasses import dataclass

import numpy as np

from .constants import COEFFS, FULL_SCALE, LUT_FRAC_BITS, LUT_NODES, SAMPLE_MAX, SAMPLE_MIN


@dataclass
class CoeffMap:
    """One coeff_map_t entry: coefficient j feeds branch at |x|^(2 power)."""
    branch: int
    power: int
    enable: bool = True

    def pack(self):
        return (int(self.enable) << 7) | ((self.power & 7) << 4) | (self.branch & 15)

    @staticmethod
    def unpack(word):
        return CoeffMap(branch=word & 15, power=(word >> 4) & 7, enable=bool(word >> 7 & 1))


def delayed(x, shift, wrap):
    if shift == 0:
        return x.copy()
    if wrap:
        return np.roll(x, shift)
    out = np.zeros_like(x)
    out[shift:] = x[:-shift]
    return out


def basis(x, delay, lag, coeff_map, wrap=True):
    """GMP regression matrix, one column per enabled coefficient.

    x is complex in full-scale units, column j is
    x(n - m_k) |x(n - m_k - g_k)|^(2p) for branch k = map[j].branch."""
    columns = []
    for entry in coeff_map:
        if not entry.enable:
            continue
        m = int(delay[entry.branch])
        g = int(lag[entry.branch])
        columns.append(delayed(x, m, wrap) * np.abs(delayed(x, m + g, wrap)) ** (2 * entry.power))
    return np.stack(columns, axis=1)


def solve_lstsq(h, u):
    theta, *_ = np.linalg.lstsq(h, u, rcond=None)
    return theta


@dataclass
class Solution:
    theta: np.ndarray
    ok: bool
    reason: str
    pivots: np.ndarray
    condition: float
    norm: float


def solve_cholesky(gram, rhs, loading=0.0, cond_limit=np.inf, norm_limit=np.inf,
                   scale=None, size=COEFFS):
    """Loaded Cholesky solve of gram theta = rhs.

    The loading added to the diagonal is loading * trace / size. Pivots are the
    diagonal of the factor, the condition estimate is (max/min pivot)^2.
    scale holds per-column factors already applied to the basis, removed at
    the end. The norm is taken before that, in the scaled basis."""
    gram = np.array(gram, np.complex128)
    rhs = np.array(rhs, np.complex128)
    count = gram.shape[0]
    gram = gram + np.eye(count) * loading * np.trace(gram).real / size
    factor = np.zeros_like(gram)
    pivots = np.zeros(count)
    for j in range(count):
        diagonal = gram[j, j].real - np.sum(np.abs(factor[j, :j]) ** 2)
        if not diagonal > 0:
            return Solution(np.zeros(count, np.complex128), False, "pivot", pivots, np.inf, 0.0)
        pivots[j] = np.sqrt(diagonal)
        factor[j, j] = pivots[j]
        for i in range(j + 1, count):
            factor[i, j] = (gram[i, j] - np.sum(factor[i, :j] * np.conj(factor[j, :j]))) / pivots[j]

    condition = (pivots.max() / pivots.min()) ** 2
    forward = np.zeros(count, np.complex128)
    for i in range(count):
        forward[i] = (rhs[i] - np.sum(factor[i, :i] * forward[:i])) / factor[i, i]
    theta = np.zeros(count, np.complex128)
    for i in reversed(range(count)):
        theta[i] = (forward[i] - np.sum(np.conj(factor[i + 1:, i]) * theta[i + 1:])) / factor[i, i]
    norm = float(np.sum(np.abs(theta) ** 2))
    if scale is not None:
        theta = theta * np.asarray(scale)
    if condition > cond_limit:
        return Solution(theta, False, "condition", pivots, condition, norm)
    if norm > norm_limit:
        return Solution(theta, False, "norm", pivots, condition, norm)
    return Solution(theta, True, "", pivots, condition, norm)


def gram_and_rhs(h, u):
    return h.conj().T @ h, h.conj().T @ u


def branch_polynomials(theta, coeff_map, branches):
    """Per-branch coefficients c[k, p] from the solved set."""
    powers = max([entry.power for entry in coeff_map if entry.enable], default=0) + 1
    poly = np.zeros((branches, powers), np.complex128)
    j = 0
    for entry in coeff_map:
        if not entry.enable:
            continue
        poly[entry.branch, entry.power] += theta[j]
        j += 1
    return poly


def node_amplitudes():
    return np.arange(LUT_NODES) / LUT_NODES


def to_q313(values, rounding="even"):
    """Complex gains to (I, Q) Q3.13 words with saturation, and the saturation count."""
    scaled = np.stack([np.real(values), np.imag(values)], axis=-1) * (1 << LUT_FRAC_BITS)
    if rounding == "even":
        words = np.rint(scaled)
    elif rounding == "nearest":
        words = np.floor(scaled + 0.5)
    elif rounding == "trunc":
        words = np.trunc(scaled)
    elif rounding == "floor":
        words = np.floor(scaled)
    else:
        raise ValueError(rounding)
    saturated = (words > SAMPLE_MAX) | (words < SAMPLE_MIN)
    words = np.clip(words, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    return words, int(np.count_nonzero(saturated.any(axis=-1)))


def lut_float64(poly, rounding="even"):
    """LUT_k(r) = sum_p c[k, p] r^(2p) at r = i/64, as Q3.13 (branches, 64, 2)."""
    r2 = node_amplitudes() ** 2
    values = np.zeros((poly.shape[0], LUT_NODES), np.complex128)
    for p in range(poly.shape[1]):
        values += poly[:, p:p + 1] * r2[None, :] ** p
    return to_q313(values, rounding)


def lut_fp32(poly, rounding="even", fused=False):
    """Same LUT by Horner's rule in FP32, real and imaginary parts separately."""
    r = node_amplitudes().astype(np.float32)
    r2 = (r * r).astype(np.float32)
    parts = []
    for part in (np.real(poly), np.imag(poly)):
        coeffs = part.astype(np.float32)
        acc = np.broadcast_to(coeffs[:, -1:], (coeffs.shape[0], LUT_NODES)).astype(np.float32)
        for p in range(coeffs.shape[1] - 2, -1, -1):
            if fused:
                acc = (acc.astype(np.float64) * r2 + coeffs[:, p:p + 1]).astype(np.float32)
            else:
                acc = (acc * r2).astype(np.float32) + coeffs[:, p:p + 1]
        parts.append(acc.astype(np.float64))
    return to_q313(parts[0] + 1j * parts[1], rounding)


def lut_generator(theta, coeff_map, branches):
    """LUT generator order: per branch, Horner in FP32 from the highest power down,
    acc = acc * r^2 + c for the first coefficient at a power (c = 0 when there is
    none) and acc = acc + c for every further one in index order, each product
    and sum rounded per component, then round to nearest even into Q3.13.

    theta is either one value per map entry or one per enabled entry."""
    theta = np.asarray(theta, np.complex64)
    r2 = ((np.arange(LUT_NODES) ** 2) / 4096.0).astype(np.float32)
    if len(theta) == len(coeff_map):
        used = [(theta[j], entry) for j, entry in enumerate(coeff_map) if entry.enable]
    else:
        used = list(zip(theta, [entry for entry in coeff_map if entry.enable]))
    top = max([entry.power for _, entry in used], default=0)
    values = np.zeros((branches, LUT_NODES), np.complex128)
    for k in range(branches):
        parts = []
        for component in (np.real, np.imag):
            acc = np.zeros(LUT_NODES, np.float32)
            for power in range(top, -1, -1):
                terms = [np.float32(component(value)) for value, entry in used
                         if entry.branch == k and entry.power == power]
                acc = (acc * r2).astype(np.float32) + (terms[0] if terms else np.float32(0))
                for term in terms[1:]:
                    acc = (acc + term).astype(np.float32)
            parts.append(acc.astype(np.float64))
        values[k] = parts[0] + 1j * parts[1]
    return to_q313(values, "even")


def evaluate(x, delay, lag, poly, wrap=True):
    """Float GMP output sum_k x(n-m_k) LUT_k(|x(n-m_k-g_k)|) with exact polynomials."""
    total = np.zeros_like(x)
    for k in range(poly.shape[0]):
        m = int(delay[k])
        g = int(lag[k])
        r2 = np.abs(delayed(x, m + g, wrap)) ** 2
        gain = np.zeros_like(x)
        for p in reversed(range(poly.shape[1])):
            gain = gain * r2 + poly[k, p]
        total += delayed(x, m, wrap) * gain
    return total

