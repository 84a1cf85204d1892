# ============================================================================
# test_factor_model.py : factorization model against the float64 reference
# ============================================================================

import math
import random

import numpy as np
import pytest
from scipy.linalg import cholesky, solve_triangular

import factor_cases as fc
import factor_model as fm

SAMPLE_MAX = 65535
FMUL_W     = 36
FEXP_W     = 8
G_W        = 6
WIN_W      = 52
SCORE_TOL  = 2.0 ** -10


# ============================================================================
# Windows
# ============================================================================
def window_pixels(rng, det_bands, count, cond, sigma_max=6000.0):
    """Integer pixels whose covariance has condition number near cond"""
    basis, _ = np.linalg.qr(rng.standard_normal((det_bands, det_bands)))
    spread = np.logspace(0.0, -math.log10(cond), det_bands)
    cov = (basis * spread) @ basis.T * sigma_max ** 2
    centre = rng.uniform(20000.0, 45000.0, det_bands)
    root = np.linalg.cholesky(cov)
    values = centre + rng.standard_normal((count, det_bands)) @ root.T
    return np.clip(np.rint(values), 0, SAMPLE_MAX).astype(np.int64)


def sums_of(pixels):
    """Exact n, s and packed S; chunks keep float64 products exact"""
    count, det_bands = pixels.shape
    s = [int(v) for v in pixels.sum(axis=0)]
    full = np.zeros((det_bands, det_bands), dtype=object)
    for start in range(0, count, 2048):
        chunk = pixels[start:start + 2048].astype(np.float64)
        full += np.rint(chunk.T @ chunk).astype(np.int64).astype(object)
    packed = [int(full[i, j]) for i in range(det_bands) for j in range(i + 1)]
    return count, s, packed


def unpack(values, det_bands, dtype=np.float64):
    full = np.zeros((det_bands, det_bands), dtype=dtype)
    for i in range(det_bands):
        for j in range(i + 1):
            full[i, j] = values[fm.tri_index(i, j)]
    return full


def loaded_covariance(res, det_bands):
    """A with the loading the engine applied, over n^2, in float64"""
    am = unpack(res.am, det_bands)
    am = np.tril(am) + np.tril(am, -1).T
    return am * 2.0 ** res.e / float(res.n) ** 2


def reference_weights(cov):
    return solve_triangular(cholesky(cov, lower=True), np.eye(cov.shape[0]),
                            lower=True)


def scores(weights, mean, pixels):
    z = pixels.astype(np.float64) - mean
    y = z @ weights.T
    return np.sum(y * y, axis=1)


def operand_widths(res, det_bands):
    """Largest bit widths of the values that the hardware must hold"""
    am, lq, wq, g = res.am, res.lq, res.wq, res.g
    widths = {"nm": 0, "qm": 0, "am": 0}
    for j in range(det_bands):
        widths["am"] = max(widths["am"], fm.bitlen(am[fm.tri_index(j, j)]))
        for i in range(j + 1, det_bands):
            nij = (am[fm.tri_index(i, j)] << 30) - sum(
                lq[fm.tri_index(i, k)] * lq[fm.tri_index(j, k)] for k in range(j))
            nm = fm.shr(nij, g[j] + 11)
            widths["nm"] = max(widths["nm"], fm.bitlen(abs(nm)) + 1)
    for i in range(1, det_bands):
        for j in range(i):
            qv = -sum(lq[fm.tri_index(i, k)] * wq[fm.tri_index(k, j)]
                      for k in range(j, i))
            qm = fm.shr(qv, g[i] + 11)
            widths["qm"] = max(widths["qm"], fm.bitlen(abs(qm)) + 1)
    return widths


def check_ranges(res, det_bands):
    widths = operand_widths(res, det_bands)
    assert widths["am"] <= 31
    assert widths["nm"] <= FMUL_W and widths["qm"] <= FMUL_W, widths
    assert all(fm.fits_signed(v, 32) for v in res.lq)
    assert all(fm.fits_signed(v, 32) for v in res.wq)
    assert all(fm.fits_signed(v, 24) for v in res.wm)
    assert all(0 <= v < 1 << 32 for v in res.mu)
    assert fm.fits_signed(res.e, FEXP_W) and res.e % 2 == 0
    assert all(fm.fits_signed(v, G_W) for v in res.g)
    assert fm.fits_signed(res.ew, 8)


# ============================================================================
# Reciprocal square root
# ============================================================================
def test_seed_table():
    assert len(fm.SEED_TABLE) == 192
    for t, v in fm.SEED_TABLE.items():
        exact = math.sqrt(2.0 ** 41 / (2 * t + 1))
        assert v == math.floor(exact) or abs(v - exact) < 1e-6
        assert v * v * (2 * t + 1) <= 1 << 41 < (v + 1) ** 2 * (2 * t + 1)
        assert v < 1 << 18
    assert fm.SEED_TABLE[64] == 130562 and fm.SEED_TABLE[255] == 65600


def newton_bounds(lo, hi, y_lo, y_hi):
    """bounds of one Newton step over Pn in [lo, hi] and Y in [y_lo, y_hi]"""
    q_lo, q_hi = (y_lo * y_lo) >> 30, (y_hi * y_hi) >> 30
    e_lo = 3 * (1 << 30) - ((hi * q_hi) >> 32)
    e_hi = 3 * (1 << 30) - ((lo * q_lo) >> 32)
    if y_lo < 0 or e_lo < 0:
        return None
    return (y_lo * e_lo) >> 31, (y_hi * e_hi) >> 31


def rsqrt_every(lo, hi):
    """smallest and largest R over Pn in [lo, hi], one seed index"""
    pn = np.arange(lo, hi + 1, dtype=np.uint64)
    y = np.full_like(pn, fm.SEED_TABLE[lo >> 24] << 14)
    for _ in range(fm.NEWTON):
        assert int(y.max()) < 1 << 32
        q = (y * y) >> np.uint64(30)
        u = (pn * q) >> np.uint64(32)
        assert int(u.max()) <= 3 * (1 << 30)
        y = (y * (np.uint64(3 * (1 << 30)) - u)) >> np.uint64(31)
    return int(y.min()), int(y.max())


def rsqrt_range(lo, hi):
    """R bounds over [lo, hi]: interval bounds, split until they hold"""
    y0 = fm.SEED_TABLE[lo >> 24] << 14
    first = newton_bounds(lo, hi, y0, y0)
    bounds = None if first is None else newton_bounds(lo, hi, *first)
    if bounds is not None and bounds[0] >= 1 << 30 and bounds[1] < 1 << 31:
        return bounds
    if hi - lo < 1 << 14:
        return rsqrt_every(lo, hi)
    mid = (lo + hi) // 2
    below, above = rsqrt_range(lo, mid), rsqrt_range(mid + 1, hi)
    return min(below[0], above[0]), max(below[1], above[1])


def test_rsqrt_range_every_mantissa():
    """2^30 <= R < 2^31 over every pivot mantissa"""
    low, high = 1 << 31, 0
    for t in range(fm.SEED_LO, fm.SEED_HI + 1):
        lo, hi = rsqrt_range(t << 24, ((t + 1) << 24) - 1)
        low, high = min(low, lo), max(high, hi)
    assert low >= 1 << 30 and high < 1 << 31, (low, high)
    assert fm.rsqrt(1 << 30) == (1 << 31) - 2
    assert fm.rsqrt((1 << 32) - 1) == 1 << 30


def test_rsqrt_accuracy():
    rng = random.Random(3)
    points = [1 << 30, (1 << 30) + 1, (1 << 31), (1 << 32) - 1]
    points += [(t << 24) + d for t in range(64, 256) for d in (0, 1 << 23, (1 << 24) - 1)]
    points += [rng.randrange(1 << 30, 1 << 32) for _ in range(20000)]
    for pn in points:
        r = fm.rsqrt(pn)
        exact = 2.0 ** 30 * math.sqrt(2.0 ** 32 / pn)
        assert abs(r - exact) < 4.0, hex(pn)
        assert (1 << 30) <= r < (1 << 31), hex(pn)


# ============================================================================
# Accuracy against float64
# ============================================================================
CASES = [(8, 1e1, 10), (8, 1e5, 24), (12, 1e3, 14), (12, 1e5, 24),
         (36, 1e2, 12), (36, 1e5, 24), (64, 1e3, 14), (64, 1e5, 24)]


@pytest.mark.parametrize("det_bands, cond, load_shift", CASES)
def test_against_float(det_bands, cond, load_shift):
    rng = np.random.default_rng(det_bands * 1000 + int(math.log10(cond)))
    pixels = window_pixels(rng, det_bands, 4096, cond)
    n, s, packed = sums_of(pixels)
    res = fm.factorize(n, s, packed, det_bands, load_shift, 16)
    assert res.status == "ok"
    check_ranges(res, det_bands)

    cov = loaded_covariance(res, det_bands)
    loaded_cond = np.linalg.cond(cov)
    assert loaded_cond > cond / 20 and loaded_cond < 2e5

    w_ref = reference_weights(cov)
    w_out = unpack(res.wm, det_bands) * 2.0 ** res.ew
    weight_err = np.max(np.abs(w_out - w_ref)) / np.max(np.abs(w_ref))
    assert weight_err < 2.0 ** -14, weight_err

    mean_ref = np.asarray(s, dtype=np.float64) / n
    mean_out = np.asarray(res.mu, dtype=np.float64) / 2.0 ** 16
    assert np.max(np.abs(mean_out - mean_ref)) < 2.0 ** -16

    probes = np.vstack([pixels[:512], window_pixels(rng, det_bands, 64, 10.0)])
    d_ref = scores(w_ref, mean_ref, probes)
    d_out = scores(w_out, mean_out, probes)
    rel = np.max(np.abs(d_out - d_ref) / d_ref)
    assert rel < SCORE_TOL, rel


def test_loading_regularizes_singular():
    rng = np.random.default_rng(7)
    base = window_pixels(rng, 6, 2048, 10.0)
    pixels = np.hstack([base, base[:, :2]])
    n, s, packed = sums_of(pixels)
    res = fm.factorize(n, s, packed, 8, 8, 16)
    assert res.status == "ok" and res.load > 8
    check_ranges(res, 8)


# ============================================================================
# Failures
# ============================================================================
@pytest.mark.parametrize("det_bands", [8, 12, 36, 64])
def test_uniform_window_pivot(det_bands):
    pixels = np.full((300, det_bands), 1234, dtype=np.int64)
    n, s, packed = sums_of(pixels)
    res = fm.factorize(n, s, packed, det_bands, 6, 16)
    assert res.status == "pivot" and res.fail_col == 0
    assert res.e == 0 and res.load == 0


def range_window(step, noise, gain):
    """Band 1 follows band 0 with a large gain, so W[1,0] is large"""
    rng = np.random.default_rng(gain)
    u = rng.integers(0, 2, 4096) * step
    v = rng.integers(0, 2, 4096) * noise
    rest = rng.integers(20000, 40000, size=(4096, 6))
    return np.column_stack([u, gain * u + v, rest]).astype(np.int64)


# Nine bits of headroom keep Wq[1,0] in range at these gains, and a large
# gain on a small residual loses the pivot of column 1 to the rounding of Am
RANGE_CASES = [(1000, 500, 30, "ok"), (1000, 500, 33, "ok"),
               (1000, 500, 65, "ok"), (300, 16, 200, "pivot")]


@pytest.mark.parametrize("step, noise, gain, status", RANGE_CASES)
def test_range_failure(step, noise, gain, status):
    n, s, packed = sums_of(range_window(step, noise, gain))
    res = fm.factorize(n, s, packed, 8, 40, 16)
    assert res.status == status
    if status != "ok":
        assert res.fail_col == 1


def qm_bits(res, i, j):
    """signed width of Qm of entry (i, j)"""
    qv = -sum(res.lq[fm.tri_index(i, k)] * res.wq[fm.tri_index(k, j)]
              for k in range(j, i))
    return fm.bitlen(abs(fm.shr(qv, res.g[i] + 11))) + 1


# Hadamard windows are exact, so the gain alone sets Wq[1,0] against the
# diagonal: 511 is just inside the range, and 600 and 1500 are out of it
# with Qm inside and outside the 36-bit multiplier operand
HADAMARD_CASES = [(511, "ok", 0), (600, "range", 36), (1500, "range", 37)]


@pytest.mark.parametrize("det_bands", [8, 12, 36, 64])
@pytest.mark.parametrize("gain, status, qm_width", HADAMARD_CASES)
def test_hadamard_gain(det_bands, gain, status, qm_width):
    n, s, packed = fm.window_sums(fc.hadamard_pixels(det_bands, gain))
    res = fm.factorize(n, s, packed, det_bands, 63, 16)
    assert res.status == status
    if status == "ok":
        check_ranges(res, det_bands)
        assert fm.bitlen(res.wq_max) == 31
    else:
        assert res.fail_col == 1
        assert qm_bits(res, 1, 0) == qm_width


@pytest.mark.parametrize("load_shift", [12, 20])
def test_hadamard_review(load_shift):
    """loaded condition number near 1e5 at LOAD_SHIFT 20, and 4e3 at 12"""
    pixels = np.asarray(fc.hadamard_pixels(8), dtype=np.int64)
    n, s, packed = sums_of(pixels)
    res = fm.factorize(n, s, packed, 8, load_shift, 16)
    assert res.status == "ok"
    check_ranges(res, 8)
    if load_shift == 20:
        # Five more fraction bits, as F = gmin + 26 gave, overflow Wq[1,0]
        assert res.wq_max << 5 >= 1 << 31

    cov = loaded_covariance(res, 8)
    w_ref = reference_weights(cov)
    w_out = unpack(res.wm, 8) * 2.0 ** res.ew
    mean_ref = np.asarray(s, dtype=np.float64) / n
    mean_out = np.asarray(res.mu, dtype=np.float64) / 2.0 ** 16
    rng = np.random.default_rng(load_shift)
    probes = np.vstack([pixels, window_pixels(rng, 8, 64, 10.0)])
    d_ref = scores(w_ref, mean_ref, probes)
    d_out = scores(w_out, mean_out, probes)
    assert np.max(np.abs(d_out - d_ref) / d_ref) < SCORE_TOL


@pytest.mark.parametrize("load_shift", [30, 45, 63])
def test_lq_range(load_shift):
    """Lq[2,1] past 32 bits stops the run at column 1"""
    n, s, packed = fm.window_sums(fc.WRAP_PIXELS)
    res = fm.factorize(n, s, packed, 8, load_shift, 16)
    assert res.load == 0
    assert res.status == "range" and res.fail_col == 1
    lq, g, r = res.lq, res.g, res.r
    nij = (res.am[fm.tri_index(2, 1)] << 30) - lq[fm.tri_index(2, 0)] * lq[fm.tri_index(1, 0)]
    exact = (fm.shr(nij, g[1] + 11) * r[1]) >> 34
    assert not fm.fits_signed(exact, 32)


def test_low_count():
    pixels = np.arange(8 * 20).reshape(20, 8).astype(np.int64) % 97
    n, s, packed = sums_of(pixels)
    assert fm.factorize(n, s, packed, 8, 6, 21).status == "low_count"
    assert fm.factorize(n, s, packed, 8, 6, 20).status != "low_count"
    zero = fm.factorize(0, [0] * 8, [0] * 36, 8, 6, 0)
    assert zero.status == "low_count" and zero.n == 0


# ============================================================================
# Largest counts
# ============================================================================
@pytest.mark.parametrize("det_bands", [8, 64])
def test_largest_counts(det_bands):
    """n = 2^18 pixels, samples 0 or 65535, A near its largest"""
    n = 1 << 18
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, size=(n, det_bands), dtype=np.int64)
    pixels = bits * SAMPLE_MAX
    count, s, packed = sums_of(pixels)
    assert count == n
    assert all(v < 1 << WIN_W for v in packed) and all(v < 1 << WIN_W for v in s)

    a = fm.form(n, s, packed, det_bands)
    exact = [n * packed[fm.tri_index(i, j)] - s[i] * s[j]
             for i in range(det_bands) for j in range(i + 1)]
    assert a == exact
    assert max(abs(v) for v in a).bit_length() >= 64

    res = fm.factorize(n, s, packed, det_bands, 10, 1024)
    assert res.status == "ok"
    assert res.e >= 30
    check_ranges(res, det_bands)

    cov = loaded_covariance(res, det_bands)
    w_ref = reference_weights(cov)
    w_out = unpack(res.wm, det_bands) * 2.0 ** res.ew
    assert np.max(np.abs(w_out - w_ref)) / np.max(np.abs(w_ref)) < 2.0 ** -14
    mean_ref = np.asarray(s, dtype=np.float64) / n
    probes = pixels[:256]
    d_ref = scores(w_ref, mean_ref, probes)
    d_out = scores(w_out, np.asarray(res.mu) / 2.0 ** 16, probes)
    assert np.max(np.abs(d_out - d_ref) / d_ref) < SCORE_TOL


def test_extreme_saturated_window():
    """Half the pixels at 0 and half at 65535 in every band"""
    n = 1 << 18
    pixels = np.zeros((n, 8), dtype=np.int64)
    pixels[: n // 2] = SAMPLE_MAX
    pixels[: n // 4, 7] = 0
    pixels[n // 2: 3 * n // 4, 7] = SAMPLE_MAX
    count, s, packed = sums_of(pixels)
    a = fm.form(count, s, packed, 8)
    assert max(abs(v) for v in a) == (SAMPLE_MAX ** 2) << 34
    res = fm.factorize(count, s, packed, 8, 4, 1)
    assert res.status == "ok"
    check_ranges(res, 8)
