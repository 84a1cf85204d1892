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


# ============================================================================
# Filter step
# ============================================================================
FILTER_CONDS = [(1e2, 14), (1e4, 20), (1e5, 24)]
SIG_ONE      = 1 << 16


def filter_window(det_bands, cond, load_shift):
    rng = np.random.default_rng(det_bands * 100 + int(math.log10(cond)))
    pixels = window_pixels(rng, det_bands, 4096, cond)
    n, s, packed = sums_of(pixels)
    res = fm.factorize(n, s, packed, det_bands, load_shift, 16)
    assert res.status == "ok"
    return rng, pixels, s, res


def signature_words(values):
    return [int(v) for v in np.clip(np.rint(np.asarray(values) * SIG_ONE), 0, (1 << 32) - 1)]


def reference_filter(cov, mean, sig):
    """float64 matched filter of the loaded covariance"""
    a = np.asarray(sig, dtype=np.float64) / SIG_ONE - mean
    lower = cholesky(cov, lower=True)
    u = solve_triangular(lower, a, lower=True)
    return solve_triangular(lower.T, u, lower=False) / (u @ u)


def model_scores(tr, pixels):
    return np.array([float(fm.filter_score(tr.vm, tr.ev, tr.c, p)) for p in pixels])


def filter_error(tr, v_ref, mean, pixels):
    f_ref = (pixels.astype(np.float64) - mean) @ v_ref
    f_out = model_scores(tr, pixels)
    return np.max(np.abs(f_out - f_ref) / np.maximum(1.0, np.abs(f_ref)))


def check_target_ranges(tr, det_bands):
    assert all(fm.fits_signed(v, 32) for v in tr.uq + tr.xq)
    assert fm.bitlen(tr.q) <= 70 and fm.bitlen(tr.q) >= 31
    assert (1 << 30) <= tr.y < (1 << 32)
    assert all(fm.fits_signed(v, fm.VM_W) for v in tr.vm)
    assert max(fm.bitlen(abs(v)) for v in tr.vm) == fm.VM_W - 1
    assert abs(tr.c) < 1 << 61
    assert fm.EV_MIN <= tr.ev <= fm.EV_MAX
    assert all(fm.fits_signed(v, 8) for v in (tr.sa, tr.sx, tr.hq, tr.top))
    assert sum(abs(v) for v in tr.a) < 1 << 38 and sum(abs(v) for v in tr.uq) < 1 << 36
    assert max(abs(v) for v in tr.uq + tr.xq) < 1 << 30


@pytest.mark.parametrize("det_bands", [8, 12, 64])
@pytest.mark.parametrize("cond, load_shift", FILTER_CONDS)
def test_filter_against_float(det_bands, cond, load_shift, capsys):
    rng, pixels, s, res = filter_window(det_bands, cond, load_shift)
    cov = loaded_covariance(res, det_bands)
    loaded_cond = np.linalg.cond(cov)
    assert cond / 2 < loaded_cond < cond * 2
    mean = np.asarray(s, dtype=np.float64) / res.n
    eig, vec = np.linalg.eigh(cov)

    # Random, weakest and strongest eigenvector, and the mean itself
    sigs = [pixels[rng.integers(len(pixels))] + rng.normal(0.0, 2000.0, det_bands),
            mean + 3.0 * math.sqrt(eig[0]) * vec[:, 0],
            mean + 3.0 * math.sqrt(eig[-1]) * vec[:, -1],
            mean + 5.0 * math.sqrt(eig[det_bands // 2]) * vec[:, det_bands // 2]]
    sigs = [signature_words(v) for v in sigs] + [list(res.mu)]
    filt = fm.filter_step(res, det_bands, sigs, 0x1F)
    assert filt.outcomes == ["good"] * 4 + ["small"]
    assert filt.mask == 0xF and filt.targets[4].q == 0

    # Background pixels, the signatures and pixels between them
    # Uniform pixels lie far outside the background along its weak directions
    worst, count, worst_far = 0.0, 0, 0.0
    far = rng.integers(0, SAMPLE_MAX + 1, size=(64, det_bands))
    for k, tr in enumerate(filt.targets[:4]):
        check_target_ranges(tr, det_bands)
        v_ref = reference_filter(cov, mean, sigs[k])
        sig = np.asarray(sigs[k], dtype=np.float64) / SIG_ONE
        back = pixels[rng.choice(len(pixels), 256, replace=False)]
        mixed = [back[:64] + beta * (sig - mean) for beta in (0.25, 0.5, 1.0)]
        probes = np.vstack([back] + mixed + [sig[None, :]])
        probes = np.clip(np.rint(probes), 0, SAMPLE_MAX).astype(np.int64)
        worst = max(worst, filter_error(tr, v_ref, mean, probes))
        worst_far = max(worst_far, filter_error(tr, v_ref, mean, far))
        count += len(probes) + len(far)
    with capsys.disabled():
        print(f"\nfilter D={det_bands} cond={loaded_cond:.3g}: worst error "
              f"2^{math.log2(max(worst, worst_far)):.2f} over {count} scores, "
              f"2^{math.log2(worst):.2f} near the background")
    assert worst <= SCORE_TOL and worst_far <= SCORE_TOL, (worst, worst_far)


def test_filter_outcomes():
    _, _, _, res = filter_window(8, 1e2, 14)
    sig = signature_words(np.asarray(res.mu) / SIG_ONE + 500.0)
    filt = fm.filter_step(res, 8, [sig, sig, sig, list(res.mu)], 0b1101, [0, 0, 1, 0])
    assert filt.outcomes == ["good", "disabled", "signature", "small"]
    assert filt.mask == 0b0001
    for tr in filt.targets[1:]:
        assert tr.vm == [0] * 8 and tr.c == 0 and tr.ev == 0
    assert filt.targets[0].vm == fm.filter_target(res, 8, sig).vm


def test_filter_largest_exponent(monkeypatch, capsys):
    """One-LSB signatures give the largest ev, still inside EV_MAX"""
    _, _, _, res = filter_window(64, 1e5, 24)
    tops = []
    for b in range(64):
        sig = list(res.mu)
        sig[b] += 1
        tr = fm.filter_target(res, 64, sig)
        assert tr.outcome == "good"
        tops.append((tr.ev, b))
    ev, b = max(tops)
    assert ev <= fm.EV_MAX - 3
    with capsys.disabled():
        print(f"\nlargest ev of a one-LSB signature: {ev}")

    # The range check itself, with the limit moved below that exponent
    sig = list(res.mu)
    sig[b] += 1
    monkeypatch.setattr(fm, "EV_MAX", ev - 1)
    filt = fm.filter_step(res, 64, [sig], 1)
    assert filt.outcomes == ["range"] and filt.mask == 0


def test_filter_mu_words():
    _, _, _, res = filter_window(12, 1e2, 14)
    sigs = [signature_words(np.asarray(res.mu) / SIG_ONE + d) for d in (300.0, -700.0)]
    filt = fm.filter_step(res, 12, sigs, 0b11)
    words = fm.mu_words(res, filt, 12)
    assert len(words) == 14
    for b in range(12):
        assert words[b] & 0xFFFFFFFF == res.mu[b]
        for k in range(2):
            field = (words[b] >> (32 + 24 * k)) & 0xFFFFFF
            assert field - ((field >> 23) << 24) == filt.vm[k][b]
        assert words[b] >> 80 == 0
    for k in range(2):
        assert words[12 + k] - ((words[12 + k] >> 63) << 64) == filt.c[k]
