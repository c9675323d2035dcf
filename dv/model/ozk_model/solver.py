"""FP32 model of the documented solver algorithm and the GMP test matrices."""
import numpy as np

from . import corr
from . import fp32 as fp

F32 = np.float32
N = 32
TRIANGLE = N * (N + 1) // 2
ONE = fp.complex_f32(F32(1.0), F32(0.0))
ZERO = fp.complex_f32(F32(0.0), F32(0.0))

ERR_NONE, ERR_PIVOT, ERR_CONDITION, ERR_NORM = 0, 9, 10, 11


def address(row, column):
    assert row <= column
    return row + column * (column + 1) // 2


def real(value):
    return fp.complex_f32(F32(value), F32(0.0))


def solve(store, cfg, shifts, mode, theta_live):
    """Runs the documented schedule on a 560-word complex64 store.

    Returns (err, cond, norm, theta) with theta None unless the solve passes.
    """
    store = list(store)
    loading, cond_limit, norm_limit, mu = cfg

    # trace and loading
    acc = ZERO
    for j in range(N):
        acc = fp.cmac(store[address(j, j)], ONE, ZERO if j == 0 else acc)
    product = fp.cmac(real(acc.real), real(loading), ZERO)
    delta = fp.ldexp(F32(product.real), -5)

    # factorization, U = L^H in the upper triangle
    recip = [F32(0.0)] * N
    pivots = []
    d_max = d_min = None
    min_index = 0
    for j in range(N):
        v = {}
        for i in range(j, N):
            c = real(delta) if i == j else ZERO
            v[i] = fp.cmac(store[address(j, i)], ONE, c)
        for k in range(j):
            u_kj = store[address(k, j)]
            for i in range(j, N):
                v[i] = fp.cmac(store[address(k, i)], u_kj, v[i], conj_b=True, negate=True)
        d = F32(v[j].real)
        if d <= 0:
            return ERR_PIVOT, F32(0.0), F32(0.0), None
        if j == 0 or d > d_max:
            d_max = d
        if j == 0 or d < d_min:
            d_min = d
            min_index = j
        pivots.append(d)
        recip[j] = fp.rsqrt(d)
        store[address(j, j)] = fp.complex_f32(d, recip[j])
        for i in range(j + 1, N):
            store[address(j, i)] = fp.cmac(v[i], real(recip[j]), ZERO)

    partial = fp.cmac(real(d_max), real(recip[min_index]), ZERO)
    cond = F32(fp.cmac(real(partial.real), real(recip[min_index]), ZERO).real)
    if cond > cond_limit:
        return ERR_CONDITION, cond, F32(0.0), None

    # forward substitution, L y = b
    v = [fp.cmac(store[TRIANGLE + i], ONE, ZERO) for i in range(N)]
    y = [None] * N
    for k in range(N):
        y[k] = fp.cmac(v[k], real(recip[k]), ZERO)
        for i in range(k + 1, N):
            v[i] = fp.cmac(store[address(k, i)], y[k], v[i], conj_a=True, negate=True)

    # back substitution, L^H x = y, then the column scaling
    v = [fp.cmac(y[i], ONE, ZERO) for i in range(N)]
    theta = [None] * N
    for k in range(N - 1, -1, -1):
        x = fp.cmac(v[k], real(recip[k]), ZERO)
        theta[k] = fp.complex_f32(fp.ldexp(F32(x.real), shifts[k]), fp.ldexp(F32(x.imag), shifts[k]))
        for i in range(k):
            v[i] = fp.cmac(store[address(i, k)], x, v[i], negate=True)

    if mode == 1:
        for j in range(N):
            base = fp.cmac(ZERO, ONE, theta_live[j])
            theta[j] = fp.cmac(theta[j], real(mu), base)

    # norm in the balanced basis, each word brought back by 2^-s_j
    norm = ZERO
    for j in range(N):
        balanced = fp.complex_f32(fp.ldexp(F32(theta[j].real), -shifts[j]),
                                  fp.ldexp(F32(theta[j].imag), -shifts[j]))
        norm = fp.cmac(balanced, balanced, ZERO if j == 0 else norm, conj_b=True)
    norm = F32(norm.real)
    if norm > norm_limit:
        return ERR_NORM, cond, norm, None
    return ERR_NONE, cond, norm, theta


# GMP basis: (branch, delay, lag, power) for each of the 32 coefficients
def default_basis():
    columns = [(0, 0, 0, p) for p in range(5)]
    for branch in range(1, 12):
        delay = branch
        lag = branch % 3
        columns.append((branch, delay, lag, 0))
        columns.append((branch, delay, lag, 1))
    columns += [(branch, branch, branch % 3, 2) for branch in range(1, 6)]
    return columns[:N]


def signal(rng, samples, narrowband, rms, tone=False):
    x = rng.standard_normal(samples + 64) + 1j * rng.standard_normal(samples + 64)
    if tone:
        x = np.exp(2j * np.pi * 0.0123 * np.arange(samples + 64))
    elif narrowband:
        spectrum = np.fft.fft(x)
        keep = max(2, int(0.01 * len(x)))
        spectrum[keep:-keep] = 0
        x = np.fft.ifft(spectrum)
    return rms * x / np.sqrt(np.mean(np.abs(x) ** 2))


def gram(rng, narrowband=False, rms=0.3, samples=4096, noise=1e-4, peak_db=None, balanced=False,
         tone=False):
    """Gram matrix and right-hand side of a GMP fit, with per-column power-of-two scaling.

    The correlator's peak rule gives the exponents. With peak_db set the signal
    peak is first placed peak_db below full scale. With balanced set, each true
    coefficient is multiplied by 2^s_j, so that every column contributes to the
    target at this drive."""
    x = signal(rng, samples, narrowband, rms, tone)
    if peak_db is not None:
        x = x * 10 ** (peak_db / 20) / np.max(np.abs(x))
    columns = default_basis()
    start = 32
    h = np.empty((samples, N), dtype=np.complex128)
    for j, (_, delay, lag, power) in enumerate(columns):
        sample = x[start - delay:start - delay + samples]
        amplitude = np.abs(x[start - delay - lag:start - delay - lag + samples])
        h[:, j] = sample * amplitude ** (2 * power)
    table = corr.power_shifts(int(np.ceil(np.max(np.abs(x)) * 32768)))
    shifts = np.array([table[power] for _, _, _, power in columns])
    theta_true = (rng.standard_normal(N) + 1j * rng.standard_normal(N)) * 0.05
    theta_true[0] = 1.0
    if balanced:
        theta_true = theta_true * 2.0 ** shifts
    target = h @ theta_true + noise * (rng.standard_normal(samples) + 1j * rng.standard_normal(samples))
    scaled = h * (2.0 ** shifts)
    a = scaled.conj().T @ scaled
    b = scaled.conj().T @ target
    return a, b, shifts, h, target


def pack(a, b):
    store = [None] * (TRIANGLE + N)
    for j in range(N):
        for i in range(j + 1):
            store[address(i, j)] = np.complex64(a[i, j])
        store[TRIANGLE + j] = np.complex64(b[j])
    return store


def reference(store, loading, shifts):
    """Float64 solve of the stored FP32 system with the same loading."""
    a = np.zeros((N, N), dtype=np.complex128)
    for j in range(N):
        for i in range(j + 1):
            a[i, j] = np.complex128(store[address(i, j)])
            a[j, i] = np.conj(a[i, j])
    b = np.array([np.complex128(store[TRIANGLE + j]) for j in range(N)])
    trace = np.real(np.trace(a))
    a = a + np.eye(N) * float(loading) * trace / N
    lower = np.linalg.cholesky(a)
    y = np.linalg.solve(lower, b)
    x = np.linalg.solve(lower.conj().T, y)
    return x * (2.0 ** np.asarray(shifts)), np.linalg.cond(a)
