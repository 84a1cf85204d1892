# ============================================================================
# score_model.py : reference score arithmetic and schedule constants
# ============================================================================
"""Bit-exact reference of the score d = |W(x - mu)|^2 with the formats and
roundings of the Inowroclaw-RXD Specification, section 4, the matched-filter
value F = 2^16 acc - c, and the schedule constants the score engine is timed
by (section 3.1).
"""

MANT_BITS = 24
D_MAX = (1 << 48) - 1
WM_MIN = -(1 << 23)
WM_MAX = (1 << 23) - 1

# Matched filter
VM_W = 24
EV_W = 8
EV_MIN = -48
EV_MAX = 15
MF_CONST_W = 64
MF_F_W = 64
CONST_MAX = (1 << 61) - 1

# Fixed latencies
EDAC_RD_LAT = 2
LANE_BASE = EDAC_RD_LAT + 1
MUL_LAT = 4
LANE_NORM_LAT = MUL_LAT + 6
FEED_OUT_LAT = 6
SCORE_SLACK = MUL_LAT + 2
SCAT_RMW_LAT = 6
EXCL_LAT = 2


def ceil_div(num, den):
    return (num + den - 1) // den


def tri_entries(bands):
    return bands * (bands + 1) // 2


def w_words(bands):
    return ceil_div(tri_entries(bands), 4)


def words_per_band(lanes):
    return max(ceil_div((s * lanes) % 4 + lanes, 4) for s in range(4))


def slot_cycles(bands, lanes):
    score_term = w_words(bands) + bands // 4 + SCORE_SLACK
    scatter_term = w_words(bands) + bands // 4 + SCAT_RMW_LAT
    transposer_term = bands * words_per_band(lanes) + FEED_OUT_LAT + 4
    return max(score_term, scatter_term, transposer_term)


def lane_d_cycle(bands):
    return w_words(bands) + bands // 4 + LANE_NORM_LAT


def scatter_offset(bands, lanes):
    return LANE_BASE + lane_d_cycle(bands) + lanes + EXCL_LAT + 2


def sched_cycles(pixels, bands, lanes):
    slots = ceil_div(pixels, lanes)
    return (slots + 2) * slot_cycles(bands, lanes) + scatter_offset(bands, lanes) + 8


# ============================================================================
# Arithmetic
# ============================================================================
def bitlen(value):
    return value.bit_length()


def transform(x, mu, w_rows):
    """Return the pixel shift s and the rounded y as (ym, t) pairs."""
    bands = len(x)
    z = [x[j] * 65536 - mu[j] for j in range(bands)]
    shift = max(0, bitlen(max(abs(v) for v in z)) - MANT_BITS)
    zm = [v >> shift for v in z]
    rows = []
    for i in range(bands):
        acc = sum(w_rows[i][j] * zm[j] for j in range(i + 1))
        assert -(1 << 55) <= acc < (1 << 55)
        t = max(0, bitlen(abs(acc)) - MANT_BITS)
        rows.append((acc >> t, t))
    return shift, rows


def norm(shift, rows, w_exp):
    """d from the rounded y, saturated at 2^48 - 1."""
    total = 0
    for ym, t in rows:
        e = 2 * (t + w_exp + shift) - 16
        square = ym * ym
        total += square << e if e >= 0 else square >> -e
    return min(D_MAX, total)


def score(x, mu, w_rows, w_exp):
    shift, rows = transform(x, mu, w_rows)
    return norm(shift, rows, w_exp)


# ============================================================================
# Coefficient words
# ============================================================================
def pack_triangle(w_rows):
    """Packed triangle, row-major, four 24-bit mantissas per word."""
    bands = len(w_rows)
    entries = [w_rows[i][j] for i in range(bands) for j in range(i + 1)]
    words = []
    for base in range(0, len(entries), 4):
        word = 0
        for lane, value in enumerate(entries[base:base + 4]):
            word |= (value & 0xFFFFFF) << (24 * lane)
        words.append(word)
    return words


# ============================================================================
# Matched filter
# ============================================================================
def mu_data_w(targets):
    return 32 if targets == 0 else max(32 + VM_W * targets, MF_CONST_W)


def const_cycle(bands, lanes):
    """Slot cycle of the read of target 0's constant word."""
    return (bands - 1) * words_per_band(lanes) + 1


def mu_word(mu, coefs):
    """mu word of one band: mu in bits 31:0, coefficient k above it."""
    word = mu
    for k, value in enumerate(coefs):
        word |= (value & ((1 << VM_W) - 1)) << (32 + VM_W * k)
    return word


def filter_value(x, coefs, const):
    """F = 2^16 sum_b vm_b x_b - c, exact, checked against its 64-bit range."""
    acc = sum(v * xb for v, xb in zip(coefs, x))
    value = (acc << 16) - const
    assert -(1 << (MF_F_W - 1)) <= value < (1 << (MF_F_W - 1))
    return value
