import math

import numpy as np

from .actuator import cordic_mag
from .constants import COEFFS, MACRO_BRANCHES, MAX_TAP, SAMPLE_MAX, SAMPLE_MIN

BRANCHES = MACRO_BRANCHES
GRAM_TRIANGLE = COEFFS * (COEFFS + 1) // 2
GRAM_DEPTH = GRAM_TRIANGLE + COEFFS
MANTISSA_W = 16
GRAM_FRAC = 30
RHS_FRAC = 31

# column exponents
COL_SHIFT_MAX = 127
LOG_INDEX_BITS = 5
LOG_FRAC_BITS = 6


def log_table():
    """Upper bound of 64 * log2(f) over each of the 32 mantissa bins, rounded up."""
    bins = 1 << LOG_INDEX_BITS
    return [math.ceil((1 << LOG_FRAC_BITS) * math.log2(1 + (k + 1) / bins)) for k in range(bins)]


def reference_peak(x_i, x_q):
    """Largest of the CORDIC magnitude, |I| and |Q| over the capture."""
    x_i = np.asarray(x_i, np.int64)
    x_q = np.asarray(x_q, np.int64)
    if len(x_i) == 0:
        return 0
    return int(max(np.max(cordic_mag(x_i, x_q)), np.max(np.abs(x_i)), np.max(np.abs(x_q))))


def power_shifts(peak):
    """Column exponent for each power p = 0 to 7, so that peak^(2p+1) * 2^s stays below 1."""
    if peak == 0:
        return [COL_SHIFT_MAX] * 8
    length = int(peak).bit_length()
    leading = 16 - length
    index = ((peak << leading) >> (15 - LOG_INDEX_BITS)) & ((1 << LOG_INDEX_BITS) - 1)
    minus_log = (leading << LOG_FRAC_BITS) - log_table()[index]
    return [min(COL_SHIFT_MAX, ((2 * p + 1) * minus_log) >> LOG_FRAC_BITS) for p in range(8)]


def column_shifts(peak, coeff_map):
    table = power_shifts(peak)
    return np.array([table[entry["power"]] for entry in coeff_map], np.int64)


def normalize(mag):
    length = np.zeros_like(mag)
    for bit in range(16):
        length = np.where(mag >= (1 << bit), bit + 1, length)
    leading = 16 - length
    mantissa = (mag << leading) & 0xFFFF
    return mantissa, 1 - leading


def power_mul(a, b):
    product = a[0] * b[0]
    top = (product >> 31) & 1
    mantissa = np.where(top == 1, product >> 16, (product >> 15) & 0xFFFF)
    exponent = a[1] + b[1] - (1 - top)
    return mantissa, exponent


def powers(x_i, x_q):
    """Mantissa and exponent of |x|^(2p) for p = 1 to 7, index p."""
    base = normalize(cordic_mag(x_i, x_q))
    table = [None] * 8
    table[1] = power_mul(base, base)
    table[2] = power_mul(table[1], table[1])
    table[3] = power_mul(table[2], table[1])
    table[4] = power_mul(table[2], table[2])
    table[5] = power_mul(table[4], table[1])
    table[6] = power_mul(table[4], table[2])
    table[7] = power_mul(table[4], table[3])
    return table


def delayed(values, shift):
    out = np.zeros_like(values)
    out[shift:] = values[:len(values) - shift]
    return out


def scale(product, shift):
    left = product << np.clip(shift, 0, 16)
    right = product >> np.clip(-shift, 0, 63)
    value = np.where(shift >= 0, left, right)
    saturated = (value > SAMPLE_MAX) | (value < SAMPLE_MIN)
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX), saturated


def enabled(entry):
    return entry["enable"] and entry["branch"] < BRANCHES


def columns(x_i, x_q, delay, lag, coeff_map, col_shift):
    """Fixed-point columns as int64 (N x 32) I and Q, and per-sample saturation."""
    count = len(x_i)
    table = powers(x_i, x_q)
    h_i = np.zeros((count, COEFFS), np.int64)
    h_q = np.zeros((count, COEFFS), np.int64)
    saturated = np.zeros(count, bool)
    for j, entry in enumerate(coeff_map):
        if not enabled(entry):
            continue
        k = entry["branch"]
        m = delay[k]
        g = lag[k]
        p = entry["power"]
        xi = delayed(x_i.astype(np.int64), m)
        xq = delayed(x_q.astype(np.int64), m)
        if p == 0:
            mantissa = np.full(count, 1 << 15, np.int64)
            exponent = np.ones(count, np.int64)
        else:
            mantissa = delayed(table[p][0], m + g)
            exponent = delayed(table[p][1], m + g)
        shift = exponent + col_shift[j] - MANTISSA_W
        h_i[:, j], sat_i = scale(xi * mantissa, shift)
        h_q[:, j], sat_q = scale(xq * mantissa, shift)
        saturated |= sat_i | sat_q
    return h_i, h_q, saturated


def to_fp32(acc, frac):
    return np.ldexp(np.array([np.float32(float(int(v))) for v in acc.ravel()], np.float32),
                    -frac).astype(np.float32).reshape(acc.shape)


def gram_entries(h_i, h_q, coeff_map, log2_n):
    """Expected Gram store words {address: (re, im)} as float32."""
    re = h_i.T @ h_i + h_q.T @ h_q
    im = h_i.T @ h_q - h_q.T @ h_i
    re32 = to_fp32(re, GRAM_FRAC)
    im32 = to_fp32(im, GRAM_FRAC)
    words = {}
    for j in range(COEFFS):
        for i in range(j + 1):
            address = i + j * (j + 1) // 2
            if i == j and not enabled(coeff_map[j]):
                words[address] = (np.float32(2.0 ** log2_n), np.float32(0.0))
            else:
                words[address] = (re32[i, j], im32[i, j])
    return words


def rhs_entries(h_i, h_q, r_i, r_q):
    r_i = r_i.astype(np.int64)
    r_q = r_q.astype(np.int64)
    re = h_i.T @ r_i + h_q.T @ r_q
    im = h_i.T @ r_q - h_q.T @ r_i
    re32 = to_fp32(re, RHS_FRAC)
    im32 = to_fp32(im, RHS_FRAC)
    return {GRAM_TRIANGLE + j: (re32[j], im32[j]) for j in range(COEFFS)}


def ideal_columns(x, delay, lag, coeff_map, col_shift):
    """float64 columns with exact magnitude and no truncation, full scale 1.0."""
    count = len(x)
    h = np.zeros((count, COEFFS), np.complex128)
    for j, entry in enumerate(coeff_map):
        if not enabled(entry):
            continue
        k = entry["branch"]
        m, g, p = delay[k], lag[k], entry["power"]
        h[:, j] = delayed(x, m) * np.abs(delayed(x, m + g)) ** (2 * p) * 2.0 ** col_shift[j]
    return h


def cordic_columns(x_i, x_q, delay, lag, coeff_map, col_shift):
    """float64 columns from the CORDIC magnitude, without truncation or saturation."""
    count = len(x_i)
    x = (np.asarray(x_i, np.float64) + 1j * np.asarray(x_q, np.float64)) / 32768.0
    mag = cordic_mag(x_i, x_q).astype(np.float64) / 32768.0
    h = np.zeros((count, COEFFS), np.complex128)
    for j, entry in enumerate(coeff_map):
        if not enabled(entry):
            continue
        k = entry["branch"]
        m, g, p = delay[k], lag[k], entry["power"]
        h[:, j] = delayed(x, m) * delayed(mag, m + g) ** (2 * p) * 2.0 ** col_shift[j]
    return h
