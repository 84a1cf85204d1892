# ============================================================================
# factor_model.py : bit-exact model of the factorization engine
# ============================================================================

from dataclasses import dataclass, field
from fractions import Fraction
from math import isqrt

# ============================================================================
# Formats
# ============================================================================
FACC_W     = 72
WORK_W     = 32
WM_W       = 24
WE_W       = 8
MU_FRAC    = 16
AM_FRAC    = 30
LQ_FRAC    = 15
R_FRAC     = 30
PROD_SHIFT = 34
NM_BIAS    = 11
WQ_DIAG_SH = 9
F_BIAS     = 21
E_TARGET   = 29
P_TARGET   = 31
SEED_LO    = 64
SEED_HI    = 255
SEED_FRAC  = 16
NEWTON     = 2

STATUS_OK        = 'ok'
STATUS_LOW_COUNT = 'low_count'
STATUS_PIVOT     = 'pivot'
STATUS_RANGE     = 'range'


def bitlen(value):
    return int(value).bit_length()


def shr(value, k):
    """floor(v / 2^k): arithmetic right for k > 0, exact left for k <= 0"""
    return value >> k if k > 0 else value << -k


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def tri_entries(det_bands):
    return det_bands * (det_bands + 1) // 2


def tri_index(i, j):
    return i * (i + 1) // 2 + j


# ============================================================================
# Reciprocal square root
# ============================================================================
def seed_value(t):
    # floor(sqrt(floor(x))) equals floor(sqrt(x)) for every real x >= 0
    return isqrt((1 << 41) // (2 * t + 1))


SEED_TABLE = {t: seed_value(t) for t in range(SEED_LO, SEED_HI + 1)}


def rsqrt(pn):
    """R, 30 fraction bits, for the pivot mantissa 2^30 <= Pn < 2^32"""
    if not (1 << 30) <= pn < (1 << 32):
        raise ValueError(f"pivot mantissa {pn:#x} out of range")
    y = SEED_TABLE[pn >> 24] << (R_FRAC - SEED_FRAC)
    for _ in range(NEWTON):
        q = (y * y) >> 30
        u = (pn * q) >> 32
        e = 3 * (1 << 30) - u
        y = (y * e) >> 31
    if not (1 << R_FRAC) <= y < (1 << (R_FRAC + 1)):
        raise ValueError(f"R {y:#x} of pivot mantissa {pn:#x} out of range")
    return y


# ============================================================================
# Result
# ============================================================================
@dataclass
class FactorResult:
    status: str
    wm: list = field(default_factory=list)
    ew: int = 0
    mu: list = field(default_factory=list)
    e: int = 0
    load: int = 0
    n: int = 0
    gmin: int = 0
    sh: int = 0
    # Intermediate values for checks, indexed as the work RAM (packed
    # row-major); not part of the bank result
    am: list = field(default_factory=list, repr=False)
    lq: list = field(default_factory=list, repr=False)
    r: list = field(default_factory=list, repr=False)
    g: list = field(default_factory=list, repr=False)
    wq: list = field(default_factory=list, repr=False)
    wq_max: int = 0
    frac: int = 0
    fail_col: int = -1


# ============================================================================
# Steps 1 and 2: form and mean
# ============================================================================
def form(n, s, s_packed, det_bands):
    """A = n S - s s^T, packed row-major, exact"""
    a = [0] * tri_entries(det_bands)
    for i in range(det_bands):
        for j in range(i + 1):
            v = n * s_packed[tri_index(i, j)] - s[i] * s[j]
            if not fits_signed(v, FACC_W):
                raise ValueError(f"A[{i},{j}] exceeds {FACC_W} bits")
            a[tri_index(i, j)] = v
    for i in range(det_bands):
        if a[tri_index(i, i)] < 0:
            raise ValueError(f"A[{i},{i}] negative: window sums disagree")
    return a


def shared_exponent(diag_max):
    b = bitlen(diag_max)
    return 2 * ((b - E_TARGET) // 2) if b > 0 else 0


def mean(n, s):
    return [(sj << MU_FRAC) // n for sj in s]


# ============================================================================
# Step 3: Cholesky
# ============================================================================
def cholesky(am, det_bands):
    """Lq over Am in place; returns (lq, r, g, failing column or -1, status)"""
    lq = list(am)
    r = [0] * det_bands
    g = [0] * det_bands
    for j in range(det_bands):
        p = (am[tri_index(j, j)] << AM_FRAC) \
            - sum(lq[tri_index(j, k)] ** 2 for k in range(j))
        if p <= 0:
            return lq, r, g, j, STATUS_PIVOT
        h = 2 * ((bitlen(p) - P_TARGET) // 2)
        pn = shr(p, h)
        g[j] = h // 2 + 1
        r[j] = rsqrt(pn)
        lq[tri_index(j, j)] = r[j]
        for i in range(j + 1, det_bands):
            nij = (am[tri_index(i, j)] << AM_FRAC) \
                - sum(lq[tri_index(i, k)] * lq[tri_index(j, k)] for k in range(j))
            nm = shr(nij, g[j] + NM_BIAS)
            v = (nm * r[j]) >> PROD_SHIFT
            if not fits_signed(v, WORK_W):
                return lq, r, g, j, STATUS_RANGE
            lq[tri_index(i, j)] = v
    return lq, r, g, -1, STATUS_OK


# ============================================================================
# Step 4: inversion
# ============================================================================
def invert(lq, r, g, det_bands):
    """Wq = Lq^-1, packed; returns (wq, gmin, failing row or -1)"""
    gmin = min(g)
    wq = [0] * tri_entries(det_bands)
    for j in range(det_bands):
        wq[tri_index(j, j)] = r[j] >> WQ_DIAG_SH
    for i in range(1, det_bands):
        for j in range(i):
            qv = -sum(lq[tri_index(i, k)] * wq[tri_index(k, j)] for k in range(j, i))
            qm = shr(qv, g[i] + NM_BIAS)
            v = (qm * r[i]) >> PROD_SHIFT
            if not fits_signed(v, WORK_W):
                return wq, gmin, i
            wq[tri_index(i, j)] = v
    return wq, gmin, -1


# ============================================================================
# Engine
# ============================================================================
def factorize(n, s, s_packed, det_bands, load_shift, min_count):
    """One run from the window sums; s_packed holds S in packed row-major order"""
    n = int(n)
    s = [int(v) for v in s]
    s_packed = [int(v) for v in s_packed]
    if len(s) != det_bands or len(s_packed) != tri_entries(det_bands):
        raise ValueError("window sums do not match DET_BANDS")

    if n == 0 or n < min_count:
        return FactorResult(status=STATUS_LOW_COUNT, n=n)

    # Form, scale and load
    a = form(n, s, s_packed, det_bands)
    diag_max = max(a[tri_index(i, i)] for i in range(det_bands))
    e = shared_exponent(diag_max)
    am = [shr(v, e) for v in a]
    load = max(am[tri_index(i, i)] for i in range(det_bands)) >> load_shift
    for i in range(det_bands):
        am[tri_index(i, i)] += load
        if am[tri_index(i, i)] >= (1 << 31):
            raise ValueError(f"loaded Am[{i},{i}] exceeds 31 bits")
    mu = mean(n, s)

    # Cholesky
    lq, r, g, col, status = cholesky(am, det_bands)
    if col >= 0:
        return FactorResult(status=status, e=e, load=load, n=n,
                            am=am, lq=lq, r=r, g=g, fail_col=col)

    # Inversion
    wq, gmin, row = invert(lq, r, g, det_bands)
    frac = gmin + F_BIAS
    if row >= 0:
        return FactorResult(status=STATUS_RANGE, e=e, load=load, n=n, gmin=gmin,
                            am=am, lq=lq, r=r, g=g, wq=wq, frac=frac, fail_col=row)

    # Output
    cols = [j for i in range(det_bands) for j in range(i + 1)]
    # ceiling, so that every shifted n x Wq stays within n x M
    wq_max = max((abs(v) + (1 << (g[j] - gmin)) - 1) >> (g[j] - gmin) for v, j in zip(wq, cols))
    sh = max(0, bitlen(n * wq_max) - (WM_W - 1))
    wm = [(n * v) >> (sh + g[j] - gmin) for v, j in zip(wq, cols)]
    ew = sh - e // 2 - frac
    if not fits_signed(ew, WE_W):
        raise ValueError(f"bank exponent {ew} out of range")
    return FactorResult(status=STATUS_OK, wm=wm, ew=ew, mu=mu, e=e, load=load,
                        n=n, gmin=gmin, sh=sh, am=am, lq=lq, r=r, g=g, wq=wq,
                        wq_max=wq_max, frac=frac)


# ============================================================================
# Window sums from pixels
# ============================================================================
def window_sums(pixels):
    """n, s and packed S of a list of D-band integer vectors"""
    pixels = [[int(v) for v in p] for p in pixels]
    det_bands = len(pixels[0]) if pixels else 0
    s = [sum(p[i] for p in pixels) for i in range(det_bands)]
    s_packed = [sum(p[i] * p[j] for p in pixels)
                for i in range(det_bands) for j in range(i + 1)]
    return len(pixels), s, s_packed


# ============================================================================
# Filter step
# ============================================================================
VM_W        = 24
EV_MIN      = -48
EV_MAX      = 15
TERM_BITS   = 62   # leading terms of the substitutions below 2^62
NM_KEEP     = 33   # Nm below 2^33, so uq and xq below 2^30
VP_W        = 24   # packed mantissa of a v word, signed
VE_W        = 8    # packed exponent of a v word, signed
Q_MIN_BITS  = 31   # q below 2^30 is too small for the reciprocal
RECIP_SHIFT = 30   # Y = Rq^2 >> 30
EV_BIAS     = 15
CONST_W     = 64

OUTCOME_GOOD     = 'good'
OUTCOME_DISABLED = 'disabled'
OUTCOME_SIG      = 'signature'
OUTCOME_SMALL    = 'small'
OUTCOME_RANGE    = 'range'


@dataclass
class TargetResult:
    outcome: str
    vm: list = field(default_factory=list)
    ev: int = 0
    c: int = 0
    # Intermediate values for checks
    sa: int = 0
    a: list = field(default_factory=list, repr=False)
    uq: list = field(default_factory=list, repr=False)
    q: int = 0
    hq: int = 0
    y: int = 0
    sx: int = 0
    xq: list = field(default_factory=list, repr=False)
    words: list = field(default_factory=list, repr=False)
    top: int = 0


@dataclass
class FilterResult:
    targets: list
    mask: int

    @property
    def vm(self):
        return [t.vm for t in self.targets]

    @property
    def ev(self):
        return [t.ev for t in self.targets]

    @property
    def c(self):
        return [t.c for t in self.targets]

    @property
    def outcomes(self):
        return [t.outcome for t in self.targets]


def pack_v(mant, expo):
    """v word: exponent in bits 31:24, mantissa in bits 23:0"""
    return ((expo & 0xFF) << VP_W) | (mant & ((1 << VP_W) - 1))


def unpack_v(word):
    mant = word & ((1 << VP_W) - 1)
    expo = word >> VP_W
    if mant >= 1 << (VP_W - 1):
        mant -= 1 << VP_W
    if expo >= 1 << (VE_W - 1):
        expo -= 1 << VE_W
    return mant, expo


def norm_shift(value, width):
    """right shift that leaves |value| below 2^(width - 1)"""
    return max(0, bitlen(abs(value)) - (width - 1))


def substitute(res, det_bands, term, order, entry):
    """Forward or back substitution on Lq with a scale that follows its values

    term[j] is the leading term of band j, exact. Every result keeps at most
    NM_KEEP bits before the product with R_j, and the shift that this needs
    moves the scale of every later band. Returns the results at the final
    scale, and the final shift.
    """
    out = [0] * det_bands
    tag = [0] * det_bands
    z_prev = z_last = 0
    r_last = 0
    done = []
    for j in order:
        older, newest = done[:-1], done[-1:]
        part = term[j] >> z_prev
        part -= sum((out[k] * entry(j, k)) >> (z_prev - tag[k]) for k in older)
        nj = (part >> r_last) - sum(out[k] * entry(j, k) for k in newest)
        nm = shr(nj, res.g[j] + NM_BIAS)
        r = max(0, bitlen(abs(nm)) - NM_KEEP)
        nm >>= r
        z_prev, z_last = z_last, z_last + r
        r_last = r
        out[j] = (nm * res.r[j]) >> PROD_SHIFT
        tag[j] = z_last
        done.append(j)
    return [v >> (z_last - t) for v, t in zip(out, tag)], z_last


def filter_target(res, det_bands, sig, sig_bad=False):
    """v = C^-1 a / (a^T C^-1 a) of one signature, as the engine computes it"""
    lq, mu = res.lq, res.mu
    tr = TargetResult(outcome=OUTCOME_GOOD)

    # Difference, leading terms below 2^62
    a = [int(t) - m for t, m in zip(sig, mu)]
    sa0 = bitlen(sum(abs(v) for v in a)) - TERM_BITS + AM_FRAC
    tr.a = a

    # Forward substitution: one more row of the Cholesky
    uq, zu = substitute(res, det_bands, [shr(v, sa0 - AM_FRAC) for v in a], range(det_bands),
                        lambda j, k: lq[tri_index(j, k)])
    tr.uq, tr.sa = uq, sa0 + zu

    # Norm and reciprocal
    q = sum(v * v for v in uq)
    tr.q = q
    small = bitlen(q) < Q_MIN_BITS
    if not small:
        tr.hq = 2 * ((bitlen(q) - P_TARGET) // 2)
        rq = rsqrt(q >> tr.hq)
        tr.y = (rq * rq) >> RECIP_SHIFT

    # Back substitution with the transpose of Lq, from the last band
    sx0 = TERM_BITS - bitlen(sum(abs(v) for v in uq))
    xq, zx = substitute(res, det_bands, [v << sx0 for v in uq], reversed(range(det_bands)),
                        lambda j, i: lq[tri_index(i, j)])
    tr.xq, tr.sx = xq, sx0 - zx - LQ_FRAC

    # Reciprocal applied, packed as a v word
    words = []
    top = 0
    for j in range(det_bands):
        p = xq[j] * tr.y
        s = norm_shift(p, VP_W)
        words.append(pack_v(p >> s, s))
        if p != 0:
            top = max(top, s)
    tr.words, tr.top = words, top
    ev = top - EV_BIAS - tr.sa - tr.sx - tr.hq

    if sig_bad:
        tr.outcome = OUTCOME_SIG
    elif small:
        tr.outcome = OUTCOME_SMALL
    elif not EV_MIN <= ev <= EV_MAX:
        tr.outcome = OUTCOME_RANGE
    if tr.outcome != OUTCOME_GOOD:
        tr.vm = [0] * det_bands
        return tr

    # Mantissas and constant
    vm = []
    for word in words:
        mp, s = unpack_v(word)
        vm.append(mp >> (top - s))
    c = sum(v * m for v, m in zip(vm, mu))
    if not fits_signed(c, CONST_W - 2):
        raise ValueError("constant exceeds 62 bits")
    tr.vm, tr.ev, tr.c = vm, ev, c
    return tr


def filter_step(res, det_bands, sigs, target_en, sig_bad=None):
    """Every target slot of a run; sigs[k] holds D words of 16.16"""
    targets = []
    mask = 0
    for k, sig in enumerate(sigs):
        bad = bool(sig_bad and sig_bad[k])
        tr = filter_target(res, det_bands, sig, bad)
        if not (target_en >> k) & 1:
            tr = TargetResult(outcome=OUTCOME_DISABLED, vm=[0] * det_bands,
                              sa=tr.sa, a=tr.a, uq=tr.uq, q=tr.q)
        if tr.outcome == OUTCOME_GOOD:
            mask |= 1 << k
        targets.append(tr)
    return FilterResult(targets=targets, mask=mask)


def mu_words(res, filt, det_bands):
    """Bank mu words: mu_b with the coefficients of band b, then c_k"""
    words = []
    for b in range(det_bands):
        word = res.mu[b]
        for k, tr in enumerate(filt.targets):
            word |= (tr.vm[b] & ((1 << VM_W) - 1)) << (32 + VM_W * k)
        words.append(word)
    for tr in filt.targets:
        words.append(tr.c & ((1 << CONST_W) - 1))
    return words


def filter_score(vm, ev, c, pixel):
    """f of a binned pixel through the lane formula, as a Fraction"""
    acc = sum(v * int(x) for v, x in zip(vm, pixel))
    big_f = (acc << 16) - c
    return Fraction(big_f) * Fraction(2) ** (ev - 32)
