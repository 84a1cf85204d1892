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
