# ============================================================================
# rx_float.py : float64 global RX reference
# ============================================================================

import numpy as np
from scipy.linalg import cholesky, solve_triangular


def mean_covariance(vectors, load_shift=None, loading=0.0):
    """population mean and covariance of N x D vectors, with diagonal loading"""
    vectors = np.asarray(vectors, dtype=np.float64)
    mean = vectors.mean(axis=0)
    centred = vectors - mean
    cov = centred.T @ centred / vectors.shape[0]
    load = loading
    if load_shift is not None:
        load += np.diag(cov).max() * 2.0 ** -load_shift
    cov = cov + load * np.eye(cov.shape[0])
    return mean, cov


def whitener(cov):
    """W = L^-1 with cov = L L^T"""
    lower = cholesky(cov, lower=True)
    return solve_triangular(lower, np.eye(cov.shape[0]), lower=True)


def rx_scores(vectors, mean, cov):
    """d = |L^-1 (x - mu)|^2 by a triangular solve"""
    lower = cholesky(cov, lower=True)
    centred = (np.asarray(vectors, dtype=np.float64) - mean).T
    y = solve_triangular(lower, centred, lower=True)
    return (y * y).sum(axis=0)


def rx_scores_whitened(vectors, mean, weights):
    """d = |W (x - mu)|^2 for a given W"""
    centred = (np.asarray(vectors, dtype=np.float64) - mean).T
    y = np.asarray(weights, dtype=np.float64) @ centred
    return (y * y).sum(axis=0)


def condition_number(cov):
    eig = np.linalg.eigvalsh(cov)
    return eig[-1] / eig[0]


# ============================================================================
# Matched filter
# ============================================================================
def matched_filters(cov, mean, signatures):
    """K x D filters v_k = C^-1 a_k / (a_k^T C^-1 a_k), a_k = t_k - mu"""
    lower = cholesky(np.asarray(cov, dtype=np.float64), lower=True)
    diff = (np.atleast_2d(np.asarray(signatures, dtype=np.float64)) - mean).T
    whitened = solve_triangular(lower, diff, lower=True)
    solved = solve_triangular(lower.T, whitened, lower=False)
    energy = (whitened * whitened).sum(axis=0)
    return (solved / energy).T


def mf_scores(vectors, mean, filters):
    """N x K scores f_k = v_k^T (x - mu)"""
    centred = np.asarray(vectors, dtype=np.float64) - mean
    return centred @ np.asarray(filters, dtype=np.float64).T


def host_filters(cov, mean, signatures):
    """host-loaded half for a covariance: W, mu, signatures and quantized filters

    The filters are formed in float64 from the stored signatures, rounded to
    24-bit mantissas with one exponent per target, and c_k is exact from the
    stored mantissas and mu.
    """
    import mf_model
    import rxd_model

    weights = whitener(cov)
    wm, ew, mu = rxd_model.quantize_coefficients(weights, mean)
    sig = [mf_model.quantize_signature(t) for t in np.atleast_2d(signatures)]
    stored = np.array(sig, dtype=np.float64) / 65536.0
    filters = matched_filters(cov, mean, stored)
    vm, ev = [], []
    for row in filters:
        mant, exp = mf_model.quantize_filter(row)
        vm.append(mant)
        ev.append(exp)
    consts = mf_model.mf_consts(vm, mu)
    return {
        "weights": weights, "wm": wm, "ew": ew, "mu": mu, "signatures": sig,
        "filters": filters, "vm": vm, "ev": ev, "consts": consts,
        "mask": (1 << len(vm)) - 1,
    }
