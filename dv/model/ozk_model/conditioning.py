"""Gram matrix of the identification fit as the correlator forms it, and its condition estimate."""
import numpy as np

from . import gmp
from .constants import COEFFS


def gram_matrix(x, delay, lag, coeff_map, shifts=None):
    """32 x 32 Gram matrix of the one-shot basis of x, column j scaled by 2^p,
    or by 2^shifts[j] when the column exponents are given.

    A disabled coefficient has a zero row and column and N on the diagonal,
    the value of a constant full-scale column."""
    samples = len(x)
    used = [j for j, entry in enumerate(coeff_map) if entry.enable]
    h = gmp.basis(np.asarray(x, complex), delay, lag, coeff_map, wrap=False)
    if shifts is None:
        shifts = [entry.power for entry in coeff_map]
    h = h * np.array([2.0 ** shifts[j] for j in used])
    gram = np.zeros((COEFFS, COEFFS), complex)
    gram[np.ix_(used, used)] = h.conj().T @ h
    for j in range(COEFFS):
        if j not in used:
            gram[j, j] = samples
    return gram


def condition_estimate(gram, loading):
    """Pivot-ratio estimate (d_max / d_min) of the loaded Cholesky factor, inf on a failed pivot."""
    solution = gmp.solve_cholesky(gram, np.zeros(gram.shape[0]), loading=loading)
    if solution.reason == "pivot":
        return np.inf
    return solution.condition
