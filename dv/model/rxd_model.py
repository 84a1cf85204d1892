# ============================================================================
# rxd_model.py : bit-exact transaction-level model of the flagger
# ============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

import factor_model
import mf_model

# ============================================================================
# Formats and fixed latencies
# ============================================================================
SAMPLE_BITS   = 14
X_MASK        = 0xFFFF
MU_FRAC       = 16
ZM_BITS       = 24
YM_BITS       = 24
WM_W          = 24
D_W           = 48
D_MAX         = (1 << D_W) - 1
STAT_MASK     = (1 << 48) - 1

EDAC_RD_LAT   = 2
ACC_LAT       = 2
INGEST_LAT    = 10
LANE_BASE     = EDAC_RD_LAT + 1
MUL_LAT       = 4
LANE_NORM_LAT = MUL_LAT + 6
RECF_LAT      = 3
EXCL_LAT      = 2
FEED_OUT_LAT  = 6
SCAT_RMW_LAT  = 6
SCORE_SLACK   = MUL_LAT + 2
SUM_GAP       = 2

# Cycles from a CMD write's acceptance to the first beat a commit can meet
MASK_COMMIT_LEAD    = 3
BANDMAP_COMMIT_BASE = 5
RESTART_LEAD        = 2

REC_VOID      = 0
REC_PIXEL     = 1
REC_SUMMARY   = 2
REC_TARGET    = mf_model.REC_TARGET

THR_RESET     = 0xFFFF << 32
SAT_RESET     = 0x3FFF
LOAD_SHIFT_RESET = 8
MIN_COUNT_RESET  = 0

# Row accumulator and transposer words, data bits of the stored word. A row
# accumulator pixel takes a lane of its sum and saturated bit.
SUM_BITS      = 16
ROW_LANE_BITS = 17
ROW_SAT_BIT   = 16
ROW_UNC_BIT   = 68
ROW_DATA_BITS = 69
TP_SAT_LSB    = 64
TP_UNC_LSB    = 68
TP_MASK_LSB   = 72
TP_DATA_BITS  = 76

# Entry states of the ring diagnostic table
ENTRY_FREE         = 0
ENTRY_ACCUMULATING = 1
ENTRY_COMPLETE     = 2
ENTRY_DEAD         = 3


def ceil_div(num, den):
    return (num + den - 1) // den


def bitlen(value):
    return int(value).bit_length()


# ============================================================================
# Build constants
# ============================================================================
@dataclass(frozen=True)
class Build:
    pixels: int = 1024
    in_bands: int = 256
    det_bands: int = 64
    lanes: int = 4
    block_lines: int = 8
    window_blocks: int = 8
    fifo_words: int = 256
    segments: int = 4

    @property
    def bandmap_commit_lead(self):
        return BANDMAP_COMMIT_BASE + self.det_bands

    @property
    def tri(self):
        return self.det_bands * (self.det_bands + 1) // 2

    @property
    def w_words(self):
        return ceil_div(self.tri, 4)

    @property
    def ring_words(self):
        return self.w_words + self.det_bands // 4

    @property
    def ring_entries(self):
        return self.window_blocks + 2

    @property
    def words_per_band(self):
        return max(ceil_div((s * self.lanes) % 4 + self.lanes, 4) for s in range(4))

    @property
    def slots(self):
        return ceil_div(self.pixels, self.lanes)

    @property
    def slot_cycles(self):
        score = self.w_words + self.det_bands // 4 + SCORE_SLACK
        scatter = self.ring_words + SCAT_RMW_LAT
        feed = self.det_bands * self.words_per_band + FEED_OUT_LAT + 4
        return max(score, scatter, feed)

    def bank_read_cycle(self, kind, slot, index):
        """schedule cycle of the read of W word, mu band or constant `index` for
        pixel slot `slot`"""
        if kind == "W bank":
            return (slot + 1) * self.slot_cycles + index
        if kind == "mu const":
            return slot * self.slot_cycles + mf_model.const_read_offset(
                self.det_bands, self.words_per_band, index)
        assert kind == "mu bank", kind
        return slot * self.slot_cycles + index * self.words_per_band

    def last_bank_read(self, slot):
        """schedule cycle of the last W or mu read that pixel slot `slot` uses"""
        return max(self.bank_read_cycle("W bank", slot, self.w_words - 1),
                   self.bank_read_cycle("mu bank", slot, self.det_bands - 1))

    @property
    def lane_d_cycle(self):
        return self.w_words + self.det_bands // 4 + LANE_NORM_LAT

    @property
    def scatter_offset(self):
        return LANE_BASE + self.lane_d_cycle + self.lanes + EXCL_LAT + 2

    @property
    def sched_cycles(self):
        return (self.slots + 2) * self.slot_cycles + self.scatter_offset + 8

    @property
    def rec_base(self):
        return (INGEST_LAT + 2 * self.slot_cycles + LANE_BASE
                + self.lane_d_cycle + RECF_LAT)

    @property
    def summary_cycle(self):
        return (self.rec_base + self.slot_cycles * (self.slots - 1)
                + self.lanes + SUM_GAP)

    @property
    def factor_cycles(self):
        d = self.det_bands
        return d * d * d // 3 + 16 * self.tri + 4096

    @property
    def line_min(self):
        return max(self.sched_cycles, self.factor_cycles)

    @property
    def beats_per_line(self):
        return self.in_bands * self.pixels // 4

    @property
    def runs_per_line(self):
        return self.line_min // self.factor_cycles

    @property
    def entry_words(self):
        return self.segments * self.ring_words

    def seg_slots(self, seg):
        base, extra = divmod(self.slots, self.segments)
        return base + int(seg < extra)

    def seg_first_slot(self, seg):
        return sum(self.seg_slots(g) for g in range(seg))

    def seg_of_slot(self, slot):
        for g in range(self.segments):
            if slot < self.seg_first_slot(g) + self.seg_slots(g):
                return g
        raise ValueError(f"slot {slot} past the last segment")

    def seg_pixels(self, seg):
        first = self.seg_first_slot(seg) * self.lanes
        last = min(self.pixels, (self.seg_first_slot(seg) + self.seg_slots(seg)) * self.lanes)
        return range(first, last)

    def run_place(self, seg):
        """(line of the block, run slot) of a segment's run"""
        return divmod(seg, self.runs_per_line)

    def check(self):
        """build checks of the top level, as messages"""
        problems = []
        if not 1 <= self.segments <= 8:
            problems.append(f"SEGMENTS {self.segments} outside 1 to 8")
        if self.segments > self.slots:
            problems.append(f"SEGMENTS {self.segments} above SLOTS {self.slots}")
        if self.segments > self.block_lines * self.runs_per_line:
            problems.append(f"SEGMENTS {self.segments} above BLOCK_LINES x RUNS_PER_LINE "
                            f"{self.block_lines} x {self.runs_per_line}")
        return problems

    def t_rec(self, pixel):
        return (self.rec_base + self.slot_cycles * (pixel // self.lanes)
                + pixel % self.lanes)

    def params(self):
        return {
            "PIXELS": self.pixels,
            "IN_BANDS": self.in_bands,
            "DET_BANDS": self.det_bands,
            "LANES": self.lanes,
            "BLOCK_LINES": self.block_lines,
            "WINDOW_BLOCKS": self.window_blocks,
            "FIFO_WORDS": self.fifo_words,
            "SEGMENTS": self.segments,
        }


# ============================================================================
# Packed triangle
# ============================================================================
def tri_index(i, j):
    return i * (i + 1) // 2 + j


def tri_pairs(det_bands):
    return [(i, j) for i in range(det_bands) for j in range(i + 1)]


def unpack_triangle(packed, det_bands):
    full = np.zeros((det_bands, det_bands), dtype=np.int64)
    for e, (i, j) in enumerate(tri_pairs(det_bands)):
        full[i, j] = packed[e]
    return full


# ============================================================================
# Band map and binning
# ============================================================================
def identity_bandmap(det_bands):
    return [(b, 1) for b in range(det_bands)]


def bandmap_valid(bandmap, in_bands):
    prev_end = 0
    for first, width in bandmap:
        if not 1 <= width <= 4 or first < prev_end or first + width > in_bands:
            return False
        prev_end = first + width
    return True


def sample_saturated(raw, sat_level):
    raw = np.asarray(raw, dtype=np.int64)
    return (raw >= sat_level) | ((raw >> SAMPLE_BITS) != 0)


def bin_bands(raw, bandmap, sat_level):
    """x (PIXELS x D) and the saturated bit of every bin (PIXELS x D)"""
    raw = np.asarray(raw, dtype=np.int64)
    pixels = raw.shape[1]
    x = np.zeros((pixels, len(bandmap)), dtype=np.int64)
    sat = np.zeros((pixels, len(bandmap)), dtype=bool)
    for b, (first, width) in enumerate(bandmap):
        rows = raw[first:first + width]
        x[:, b] = rows.sum(axis=0) & X_MASK
        sat[:, b] = sample_saturated(rows, sat_level).any(axis=0)
    return x, sat


def bin_line(raw, bandmap, sat_level):
    """raw is IN_BANDS x PIXELS; returns x (PIXELS x D) and saturated pixels"""
    x, sat = bin_bands(raw, bandmap, sat_level)
    return x, sat.any(axis=1)


# ============================================================================
# Row accumulator and transposer words
# ============================================================================
def row_sat_bit(n):
    return ROW_LANE_BITS * n + ROW_SAT_BIT


def row_word(sums, sat, uncorr=False):
    """data bits of a row accumulator word from four partial sums and marks"""
    value = int(bool(uncorr)) << ROW_UNC_BIT
    for n in range(4):
        value |= (int(sums[n]) & X_MASK) << (ROW_LANE_BITS * n)
        value |= int(bool(sat[n])) << row_sat_bit(n)
    return value


def row_fields(value):
    """(sums, sat) of the four pixels of a row accumulator word"""
    sums = [(value >> (ROW_LANE_BITS * n)) & X_MASK for n in range(4)]
    sat = [bool((value >> row_sat_bit(n)) & 1) for n in range(4)]
    return sums, sat


def transposer_word(x, sat, uncorr, masked):
    """data bits of a transposer word from four pixels' fields"""
    value = 0
    for n in range(4):
        value |= (int(x[n]) & X_MASK) << (SUM_BITS * n)
        value |= int(bool(sat[n])) << (TP_SAT_LSB + n)
        value |= int(bool(uncorr[n])) << (TP_UNC_LSB + n)
        value |= int(bool(masked[n])) << (TP_MASK_LSB + n)
    return value


def transposer_fields(value):
    """(samples, sat, masked) of the four pixels of a transposer word"""
    sums = [(value >> (SUM_BITS * n)) & X_MASK for n in range(4)]
    sat = [bool((value >> (TP_SAT_LSB + n)) & 1) for n in range(4)]
    masked = [bool((value >> (TP_MASK_LSB + n)) & 1) for n in range(4)]
    return sums, sat, masked


def read_row_word(raw, bandmap, band, word, after, flips, sat_level):
    """x and saturated bits of a bin whose row accumulator word was read
    uncorrectable after its first `after` input bands; flips are the data
    bits inverted in the stored word"""
    first, width = bandmap[band]
    assert 1 <= after < width, f"bin {band} of width {width} has no read after {after} bands"
    pixels = range(4 * word, 4 * word + 4)
    raw = np.asarray(raw, dtype=np.int64)
    head = raw[first:first + after, 4 * word:4 * word + 4]
    tail = raw[first + after:first + width, 4 * word:4 * word + 4]
    stored = row_word(head.sum(axis=0) & X_MASK,
                      sample_saturated(head, sat_level).any(axis=0))
    sums, sat = row_fields(stored ^ flips)
    tail_sat = sample_saturated(tail, sat_level).any(axis=0)
    x = [(sums[n] + int(tail[:, n].sum())) & X_MASK for n in range(4)]
    sat = [sat[n] or bool(tail_sat[n]) for n in range(4)]
    return list(pixels), x, sat


# ============================================================================
# Scoring
# ============================================================================
def score_vectors(x, wm_packed, ew, mu):
    """x: PIXELS x D binned vectors; returns exact 32.16 scores d"""
    x = np.asarray(x, dtype=np.int64)
    det_bands = x.shape[1]
    weights = unpack_triangle(wm_packed, det_bands)
    z = x * (1 << MU_FRAC) - np.asarray(mu, dtype=np.int64)[None, :]
    scores = []
    for row in z:
        peak = int(np.abs(row).max())
        shift = max(0, bitlen(peak) - ZM_BITS)
        zm = row >> shift
        acc = weights @ zm
        total = 0
        for value in acc.tolist():
            t = max(0, bitlen(abs(value)) - YM_BITS)
            ym = value >> t
            e = 2 * (t + ew + shift) - 16
            square = ym * ym
            total += square << e if e >= 0 else square >> -e
        scores.append(min(D_MAX, total))
    return scores


def d_to_binary32(d):
    """d in 32.16 fixed point to IEEE-754 binary32 bits, round to nearest even"""
    if d == 0:
        return 0
    length = d.bit_length()
    shift = 0
    mant = d
    if length > 24:
        shift = length - 24
        mant = d >> shift
        rem = d & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and mant & 1):
            mant += 1
        if mant == 1 << 24:
            mant >>= 1
            shift += 1
    top = mant.bit_length()
    exponent = top - 1 + shift - MU_FRAC
    frac = (mant << (24 - top)) & ((1 << 23) - 1)
    return ((exponent + 127) << 23) | frac


# ============================================================================
# Host upload format
# ============================================================================
def quantize_coefficients(weights, mean):
    """float64 W = L^-1 and mu to 24-bit mantissas, shared exponent, 16.16 mu"""
    weights = np.asarray(weights, dtype=np.float64)
    det_bands = weights.shape[0]
    lower = [weights[i, j] for i, j in tri_pairs(det_bands)]
    peak = max(abs(v) for v in lower)
    limit = 1 << (WM_W - 1)
    _, exp2 = math.frexp(peak)
    ew = exp2 - WM_W
    while True:
        wm = [int(np.rint(math.ldexp(v, -ew))) for v in lower]
        if all(-limit <= v < limit for v in wm):
            break
        ew += 1
    if not -128 <= ew <= 127:
        raise ValueError(f"W exponent {ew} out of range")
    mu = [int(min(max(np.rint(m * (1 << MU_FRAC)), 0), (1 << 32) - 1)) for m in mean]
    return wm, ew, mu


def dequantize_weights(wm_packed, ew, det_bands):
    return unpack_triangle(wm_packed, det_bands).astype(np.float64) * 2.0 ** ew


# ============================================================================
# Records
# ============================================================================
def pack_pixel_record(line, pixel, score_bits, time_tag, sat=0, uncorr=0,
                      no_stats=0, stale=0, host=0):
    status = (sat << 4) | (uncorr << 3) | (no_stats << 2) | (stale << 1) | host
    return ((REC_PIXEL << 126) | ((line & 0x3FFF) << 112) | (status << 107)
            | ((pixel & 0x7FF) << 96) | ((score_bits & 0xFFFFFFFF) << 64)
            | (time_tag & ((1 << 64) - 1)))


def pack_summary_record(line, time_tag, no_stats=0, stale=0, host=0, dropped=0,
                        window=0, saturated=0, excluded=0, flagged=0):
    status = (no_stats << 2) | (stale << 1) | host
    return ((REC_SUMMARY << 126) | ((line & 0x7F) << 119) | (status << 116)
            | (min(dropped, 255) << 108) | ((window & 0xFF) << 100)
            | ((saturated & 0xFFF) << 88) | ((excluded & 0xFFF) << 76)
            | ((flagged & 0xFFF) << 64) | (time_tag & ((1 << 64) - 1)))


def record_type(record):
    return (record >> 126) & 3


SUMMARY_DROPPED_MASK = 0xFF << 108


def decode_record(record):
    kind = record_type(record)
    if kind == REC_PIXEL:
        return {
            "type": "pixel", "line_low": (record >> 112) & 0x3FFF,
            "sat": (record >> 111) & 1, "uncorr": (record >> 110) & 1,
            "no_stats": (record >> 109) & 1, "stale": (record >> 108) & 1,
            "host": (record >> 107) & 1, "pixel": (record >> 96) & 0x7FF,
            "score": f"{(record >> 64) & 0xFFFFFFFF:08x}",
            "time_tag": f"{record & ((1 << 64) - 1):016x}",
        }
    if kind == REC_SUMMARY:
        return {
            "type": "summary", "line_low": (record >> 119) & 0x7F,
            "no_stats": (record >> 118) & 1, "stale": (record >> 117) & 1,
            "host": (record >> 116) & 1, "dropped": (record >> 108) & 0xFF,
            "window": (record >> 100) & 0xFF, "saturated": (record >> 88) & 0xFFF,
            "excluded": (record >> 76) & 0xFFF, "flagged": (record >> 64) & 0xFFF,
            "time_tag": f"{record & ((1 << 64) - 1):016x}",
        }
    if kind == REC_TARGET:
        return mf_model.decode_target_record(record)
    return {"type": "void" if record == 0 else "bad", "raw": f"{record:032x}"}


def mf_line_records(detect, line, time_tag, d, big_f, ev, mask, flag_threshold,
                    excl_threshold, mf_thresholds, mf_excl_thresholds, masked=None,
                    sat=None, uncorr=None, stats=None, stale=0, host=0):
    """records of a line in pixel order, with its flagged and excluded counts

    d and big_f are per pixel; ev, mask and host are per pixel or one for the
    line. A pixel without statistics has d = 0 and no valid target.
    """
    pixels = len(d)

    def per_pixel(value, default):
        if value is None:
            return [default] * pixels
        if isinstance(value, (int, bool, np.integer)):
            return [value] * pixels
        return list(value)

    masked, sat, uncorr = (per_pixel(v, False) for v in (masked, sat, uncorr))
    stats, host = per_pixel(stats, True), per_pixel(host, 0)
    mask = per_pixel(mask, 0)
    if ev and isinstance(ev[0], (int, np.integer)):
        ev = [list(ev)] * pixels
    records, kinds, excluded = [], [], 0
    for p in range(pixels):
        score = d[p] if stats[p] else 0
        f_row = list(big_f[p]) if stats[p] else [0] * len(big_f[p])
        kind, k = mf_model.pixel_decision(detect, score, flag_threshold, f_row, ev[p],
                                          mask[p], stats[p], masked[p], mf_thresholds)
        kinds.append(kind)
        host_bit = int(bool(host[p]) and bool(stats[p]))
        if kind == mf_model.KIND_PIXEL:
            records.append(pack_pixel_record(line, p, d_to_binary32(score), time_tag,
                                             int(sat[p]), int(uncorr[p]),
                                             int(not stats[p]), stale, host_bit))
        elif kind == mf_model.KIND_TARGET:
            bits = mf_model.f_to_binary32(f_row[k], ev[p][k])
            records.append(mf_model.pack_target_record(line, k, p, bits, time_tag,
                                                       int(sat[p]), int(uncorr[p]), 0,
                                                       stale, host_bit))
        excluded += mf_model.pixel_excluded(detect, sat[p], masked[p], uncorr[p],
                                            stats[p], score, excl_threshold, f_row,
                                            ev[p], mask[p], mf_excl_thresholds)
    return records, mf_model.flagged_count(kinds), excluded


# ============================================================================
# Block statistics
# ============================================================================
@dataclass
class BlockStats:
    det_bands: int
    count: int = 0
    sums: np.ndarray = None
    outer: np.ndarray = None

    def __post_init__(self):
        if self.sums is None:
            self.sums = np.zeros(self.det_bands, dtype=np.int64)
            self.outer = np.zeros((self.det_bands, self.det_bands), dtype=np.int64)

    def add(self, vectors):
        vectors = np.asarray(vectors, dtype=np.int64)
        self.count += vectors.shape[0]
        self.sums += vectors.sum(axis=0)
        self.outer += vectors.T @ vectors

    def ring_words(self):
        """the entry's 192-bit words, as stored in the ring"""
        values = [int(self.outer[i, j]) & STAT_MASK
                  for i, j in tri_pairs(self.det_bands)]
        values += [0] * (-len(values) % 4)
        values += [int(s) & STAT_MASK for s in self.sums]
        words = []
        for w in range(len(values) // 4):
            word = 0
            for n in range(4):
                word |= values[4 * w + n] << (48 * n)
            words.append(word)
        return words


def window_blocks(block, window):
    """blocks whose statistics score block k"""
    return list(range(block - window - 1, block - 1))


# ============================================================================
# Coefficient bank
# ============================================================================
@dataclass
class Bank:
    det_bands: int
    valid: bool = False
    host: bool = False
    pending: bool = False
    stale: bool = False
    window: int = 0
    ew: int = 0
    wm: list = None
    mu: list = None
    run: "FactorRun" = None
    mode: bool = False

    def __post_init__(self):
        if self.wm is None:
            self.wm = [0] * (self.det_bands * (self.det_bands + 1) // 2)
            self.mu = [0] * self.det_bands


# FACT_STATUS outcome codes
FACT_OUTCOME = {"ok": 1, "low_count": 2, "pivot": 3, "range": 4, "abort": 5,
                "discarded": 6, "stop": 7, "abandon": 8}


@dataclass
class SegBank:
    """what a line takes from one segment's active half in schedule cycle 1"""
    valid: bool
    host: bool
    stale: bool
    window: int
    run: "FactorRun"
    found: int = None


# ============================================================================
# Line outcome
# ============================================================================
@dataclass
class LineResult:
    line: int
    block: int
    last_cycle: int
    time_tag: int
    x: np.ndarray
    sat: np.ndarray
    masked: np.ndarray
    scores: list
    flagged: np.ndarray
    excluded: np.ndarray
    no_stats: bool
    host: bool
    epoch: int = 0
    excl_thr: int = THR_RESET
    records: list = field(default_factory=list)
    uncorr: np.ndarray = None
    stale: bool = False
    bank_run: "FactorRun" = None
    window: int = 0
    pixel_no_stats: np.ndarray = None
    bank_found: int = None
    segmented: bool = False
    restart: bool = False
    mode_change: bool = False
    pixel_seg: np.ndarray = None
    pixel_stale: np.ndarray = None
    pixel_host: np.ndarray = None
    seg_banks: list = None


# ============================================================================
# Factorization run
# ============================================================================
@dataclass
class FactorRun:
    block: int
    start: int
    epoch: int
    window: list
    live: list
    load_shift: int
    min_count: int
    line: LineResult = None
    ring_errors: list = field(default_factory=list)
    work_error: bool = False
    stopped: bool = False
    outcome: str = None
    blocks: list = None
    result: object = None
    mask: int = 0
    segment: int = 0
    segmented: bool = False

    def window_mask(self, window_blocks):
        mask = 0
        for block in self.blocks:
            mask |= 1 << (window_blocks - (self.block - block))
        return mask


# ============================================================================
# Model
# ============================================================================
class RxdModel:
    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        b = self.build
        self.enable = False
        self.host_mode = False
        self.sat_level = SAT_RESET
        self.flag_thr = THR_RESET
        self.excl_thr = THR_RESET
        self.bandmap_active = identity_bandmap(b.det_bands)
        self.bandmap_shadow = list(self.bandmap_active)
        self.mask_active = [0] * b.pixels
        self.mask_shadow = [0] * b.pixels
        self.bandmap_commit = False
        self.bandmap_from = None
        self.mask_commit = False
        self.mask_from = None
        self.restart_request = False
        self.restart_from = None
        self.restart_armed = False

        # STATUS.BANDMAP_REFUSED, the outcome of the last band-map commit.
        # The sticky IRQ_STATUS bit is the event "bandmap_refused".
        self.bandmap_refused = False
        self.seg_banks = [[Bank(b.det_bands), Bank(b.det_bands)] for _ in range(b.segments)]
        self.seg_active = [0] * b.segments
        self.upload_ew = 0
        self.upload_open = False
        self.upload_seg = 0
        self.upload_latched = 0
        self.dropped_pending = 0
        self.line_num = 0
        self.block_line = 0
        self.epoch = 0
        self.prev_last = None
        self.period = 0
        self.counters = {"accepted": 0, "short": 0, "long": 0, "overrun": 0,
                         "table_err": 0, "pivot_fails": 0, "fact_aborts": 0,
                         "low_counts": 0, "fact_runs": 0, "range_fails": 0,
                         "fact_discards": 0, "fact_stops": 0, "fact_abandons": 0,
                         "fact_starts": 0}
        self.fact_status = 0
        self.load_shift = LOAD_SHIFT_RESET
        self.min_count = MIN_COUNT_RESET
        self.run = None
        self.run_queue = []
        self.runs = []
        self.irq_events = set()
        self.low_count_status = False
        self.table_bad = set()
        self.uncorr_next = set()
        self.word_upsets = []
        self.bank_upsets = []
        self.blocks = {}
        self.tap = []
        self.lines = []
        self.in_line = False
        self.line_beats = []
        self.line_ctx = None

        # Segments: mode in force, CTRL.SEGMENTED with its lead, fill state
        self.segmented = False
        self.ctrl_segmented = False
        self.segmented_visible = False
        self.segmented_changes = []
        self.seg_stats = {}
        self.dead = {}
        self.fill = [0] * b.segments
        self.tainted = [False] * b.segments
        self.seg_restart_request = set()
        self.seg_restarts = []
        self.seg_outcome = [0] * b.segments

    # ------------------------------------------------------------------
    # Segment 0 views, the banks of the global mode
    # ------------------------------------------------------------------
    @property
    def banks(self):
        return self.seg_banks[0]

    @property
    def active(self):
        return self.seg_active[0]

    @property
    def stale(self):
        """the stale flag of segment 0's active half, valid or not"""
        return self.banks[self.active].stale

    @stale.setter
    def stale(self, value):
        self.banks[self.active].stale = bool(value)

    @property
    def active_segments(self):
        return list(range(self.build.segments)) if self.segmented else [0]

    def active_bank(self, seg=0):
        return self.seg_banks[seg][self.seg_active[seg]]

    def inactive_bank(self, seg=0):
        return self.seg_banks[seg][1 - self.seg_active[seg]]

    def pixel_segments(self, segmented):
        """segment of every pixel under a mode"""
        b = self.build
        seg = np.zeros(b.pixels, dtype=np.int64)
        if segmented:
            for g in range(b.segments):
                seg[list(b.seg_pixels(g))] = g
        return seg

    # ------------------------------------------------------------------
    # Register side
    # ------------------------------------------------------------------
    def set_ctrl(self, enable, host_mode, segmented=None, cycle=None):
        """cycle: acceptance of the CTRL write, None for one accepted well ahead"""
        self.enable = bool(enable)
        self.host_mode = bool(host_mode)

        # Clearing HOST_MODE closes an open upload
        if not self.host_mode and self.upload_open:
            bank = self.inactive_bank(self.upload_latched)
            bank.valid = False
            bank.pending = False
            self.upload_open = False

        # A first beat sees CTRL.SEGMENTED with the lead of a statistics restart
        if segmented is not None and bool(segmented) != self.ctrl_segmented:
            self.ctrl_segmented = bool(segmented)
            seen = 0 if cycle is None else cycle + RESTART_LEAD
            self.segmented_changes.append((seen, self.ctrl_segmented))

    def segmented_seen(self, cycle):
        """CTRL.SEGMENTED as a first beat in the given cycle samples it"""
        while self.segmented_changes and cycle >= self.segmented_changes[0][0]:
            self.segmented_visible = self.segmented_changes.pop(0)[1]
        return self.segmented_visible

    def set_flag_threshold(self, value):
        self.flag_thr = value & D_MAX

    def set_excl_threshold(self, value):
        self.excl_thr = value & D_MAX

    def set_load_shift(self, value):
        self.load_shift = value & 0x3F

    def set_min_count(self, value):
        self.min_count = value & 0xFFFFFFFF

    def write_bandmap(self, band, first, width):
        self.bandmap_shadow[band] = (first, width)

    def commit_bandmap(self, cycle=None):
        """cycle: acceptance of the CMD write, None for one accepted well ahead;
        False when the commit is refused"""
        # A commit waiting for its first beat keeps the table busy, so a
        # second one is refused and leaves the waiting commit as it is. The
        # busy time of the check of a refused map and of the background copy
        # after a swap is not modelled.
        if self.bandmap_commit:
            self._refuse_bandmap()
            return False

        # A commit taken for checking clears the status, and its check may set it again
        self.bandmap_refused = False
        if not bandmap_valid(self.bandmap_shadow, self.build.in_bands):
            self._refuse_bandmap()
            return False
        self.bandmap_commit = True
        self.bandmap_from = None if cycle is None else cycle + self.build.bandmap_commit_lead
        return True

    def _refuse_bandmap(self):
        self.bandmap_refused = True
        self.irq_events.add("bandmap_refused")

    def clear_irq(self, *events):
        """W1C write to IRQ_STATUS of the named events"""
        self.irq_events.difference_update(events)

    def write_mask_word(self, word, bits):
        for k in range(32):
            pixel = 32 * word + k
            if pixel < self.build.pixels:
                self.mask_shadow[pixel] = (bits >> k) & 1

    def commit_mask(self, cycle=None):
        """cycle: acceptance of the CMD write, None for one accepted well ahead"""
        self.mask_commit = True
        self.mask_from = None if cycle is None else cycle + MASK_COMMIT_LEAD

    def stats_restart(self, cycle=None):
        """cycle: acceptance of the CMD write, None for one accepted well ahead"""
        if cycle is None:
            self.restart_request = True
        elif self.restart_from is None:
            self.restart_from = cycle + RESTART_LEAD

    def set_upload_seg(self, value):
        """UPLOAD_SEG write; False when it is refused with SLVERR"""
        value &= 0xFFFFFFFF
        if value >= self.build.segments:
            return False
        if self.upload_open and value != self.upload_seg:
            return False
        self.upload_seg = value
        return True

    def host_upload(self, wm, ew, mu):
        """host writes of a whole bank followed by UPLOAD_DONE"""
        if not self.upload_write():
            return False
        bank = self.inactive_bank(self.upload_latched)
        bank.wm = list(wm)
        bank.mu = list(mu)
        bank.ew = ew
        return self.upload_done()

    def upload_write(self):
        """a host bank write; the first of an upload latches UPLOAD_SEG and
        withdraws that segment's inactive half"""
        if not self.host_mode:
            return False
        if not self.upload_open:
            self.upload_latched = self.upload_seg
            bank = self.inactive_bank(self.upload_latched)
            if bank.pending and bank.run is not None:
                bank.run.outcome = "withdrawn"
            bank.valid = False
            bank.pending = False
            self.upload_open = True
        return True

    def upload_done(self):
        bank = self.inactive_bank(self.upload_latched)
        bank.valid = True
        bank.host = True
        bank.pending = True
        bank.stale = False
        bank.window = 0
        bank.run = None
        bank.mode = self.ctrl_segmented
        self.upload_open = False
        return True

    # ------------------------------------------------------------------
    # Sensor side
    # ------------------------------------------------------------------
    def feed_beat(self, cycle, data, first, last, time_tag):
        """one accepted beat; returns the LineResult of an accepted line"""
        if first:
            if self.in_line:
                self._drop("short")
            self._start_line(cycle, time_tag)
        elif not self.in_line:
            return None
        self.line_beats.append(data)
        count = len(self.line_beats)
        bpl = self.build.beats_per_line
        if last:
            self.in_line = False
            if count == bpl:
                return self._end_line(cycle)
            self._drop("short" if count < bpl else "long")
        elif count >= bpl:
            self.in_line = False
            self._drop("long")
        return None

    def _start_line(self, cycle, time_tag):
        # A low count outcome arms the restart before this first beat
        self.settle_run()

        # A commit accepted too close to this first beat waits for the next
        if self.bandmap_commit and (self.bandmap_from is None or cycle >= self.bandmap_from):
            self.bandmap_active = list(self.bandmap_shadow)
            self.bandmap_commit = False
            self.restart_request = True
            self.table_bad.discard("band map")
        if self.mask_commit and (self.mask_from is None or cycle >= self.mask_from):
            self.mask_active = list(self.mask_shadow)
            self.mask_commit = False
            self.table_bad.discard("mask")
        if self.restart_from is not None and cycle >= self.restart_from:
            self.restart_from = None
            self.restart_request = True
        if self.restart_request:
            self.restart_armed = True
            self.restart_request = False
        self.in_line = True
        self.line_beats = []
        self.line_ctx = {
            "time_tag": time_tag,
            "enable": self.enable,
            "bandmap": list(self.bandmap_active),
            "mask": np.array(self.mask_active, dtype=bool),
            "sat_level": self.sat_level,
            "flag_thr": self.flag_thr,
            "excl_thr": self.excl_thr,
            "segmented": self.segmented_seen(cycle),
        }

    def _drop(self, kind):
        self.in_line = False
        if self.line_ctx["enable"]:
            self.counters[kind] += 1

    def _end_line(self, cycle):
        ctx = self.line_ctx
        if not ctx["enable"]:
            return None
        if self.prev_last is not None and cycle - self.prev_last < self.build.line_min:
            self.counters["overrun"] += 1
            return None
        if self.table_bad:
            self.counters["table_err"] += 1
            return None
        if self.prev_last is not None:
            self.period = cycle - self.prev_last
        self.prev_last = cycle
        self.counters["accepted"] += 1
        raw = beats_to_raw(self.line_beats, self.build)
        return self.process_line(raw, ctx, cycle)

    def _restart_banks(self, mode_change, segmented):
        """bank halves at a restart line: on-board ones invalid, and at a mode
        change also host ones whose upload ended under the other mode"""
        for halves in self.seg_banks:
            for bank in halves:
                if not bank.host or (mode_change and bank.mode != segmented):
                    bank.valid = False
                    bank.pending = False

    def _segment_restart(self, seg, block):
        """a segment restart at cycle 0 of a line of the given block"""
        for (k, g) in list(self.seg_stats):
            if g == seg and (k, g) not in self.dead:
                self.dead[(k, g)] = "accumulating" if k == block else "complete"
        if (block, seg) not in self.dead:
            self.dead[(block, seg)] = "accumulating"
        for bank in self.seg_banks[seg]:
            if not bank.host:
                bank.valid = False
                bank.pending = False
        self.fill[seg] = 0
        self.tainted[seg] = True

    def process_line(self, raw, ctx, last_cycle):
        b = self.build
        line = self.line_num
        self.line_num += 1
        start = last_cycle + INGEST_LAT

        # Every run ends before the next line's schedule starts
        self.settle_run()

        # Statistics restart, also at a change of mode
        mode_change = ctx["segmented"] != self.segmented
        restart = self.restart_armed or mode_change
        if restart:
            self.restart_armed = False
            self.epoch = (self.epoch + 1) & 0xF
            self.block_line = 0
            self.blocks = {}
            self.seg_stats = {}
            self.dead = {}
            self._restart_banks(mode_change, ctx["segmented"])
            self.segmented = ctx["segmented"]
            self.fill = [0] * b.segments
            self.tainted = [False] * b.segments
            self.seg_restart_request = set()
        block = self.block_line // b.block_lines
        line_in_block = self.block_line % b.block_lines
        first_in_block = line_in_block == 0
        self.block_line += 1
        segments = self.active_segments

        # Fill state at a block start, then segment restarts of this line.
        # Block 0 after reset starts like a restart line.
        if first_in_block and block > 0 and not restart:
            for g in range(b.segments):
                self.fill[g] = 0 if self.tainted[g] else min(self.fill[g] + 1, b.window_blocks)
                self.tainted[g] = False
        for g in sorted(self.seg_restart_request):
            self._segment_restart(g, block)
            self.seg_restarts.append((line, g))
        self.seg_restart_request = set()

        # Bank swaps, each segment alone
        if first_in_block:
            for g in segments:
                if self.inactive_bank(g).pending:
                    self.seg_active[g] = 1 - self.seg_active[g]
                    self.active_bank(g).pending = False

        # Runs of the line, in their run slots
        if not restart:
            for g in segments:
                row, place = b.run_place(g) if self.segmented else (0, 0)
                if row == line_in_block and self.fill[g] == b.window_blocks:
                    self._schedule_run(block, g, start + place * b.factor_cycles)

        # Binned words as the feed reads them
        x, sat_bins = bin_bands(raw, ctx["bandmap"], ctx["sat_level"])
        mask_bins = np.repeat(np.asarray(ctx["mask"], dtype=bool)[:, None],
                              b.det_bands, axis=1)
        uncorr = np.zeros(b.pixels, dtype=bool)
        for p in self.uncorr_next:
            uncorr[p] = True
        self.uncorr_next = set()
        upsets = sorted(self.word_upsets, key=lambda u: u[0] != "row accumulator")
        self.word_upsets = []
        for kind, band, word, after, flips in upsets:
            pixels = range(4 * word, 4 * word + 4)
            if kind == "row accumulator":
                _, sums, bits = read_row_word(raw, ctx["bandmap"], band, word, after, flips,
                                              ctx["sat_level"])
                for n, p in enumerate(pixels):
                    x[p, band] = sums[n]
                    sat_bins[p, band] = bits[n]
            else:
                stored = transposer_word([x[p, band] for p in pixels],
                                         [sat_bins[p, band] for p in pixels],
                                         [False] * 4, [mask_bins[p, band] for p in pixels])
                sums, bits, marks = transposer_fields(stored ^ flips)
                for n, p in enumerate(pixels):
                    x[p, band] = sums[n]
                    sat_bins[p, band] = bits[n]
                    mask_bins[p, band] = marks[n]
            uncorr[list(pixels)] = True
        sat = sat_bins.any(axis=1)
        masked = mask_bins.any(axis=1)

        # Active halves of schedule cycle 1. A bad bank word found by a read
        # of this line turns its segment's half invalid from that read on, so
        # every slot of the segment with a W or mu read at or after it loses
        # its operands.
        pixel_seg = self.pixel_segments(self.segmented)
        slot_seg = [pixel_seg[min(s * b.lanes, b.pixels - 1)] for s in range(b.slots)]
        taken = {}
        for g in segments:
            bank = self.active_bank(g)
            onboard = bank.valid and not bank.host
            taken[g] = SegBank(bank.valid, bank.valid and bank.host, bank.stale,
                               bank.window if onboard else 0,
                               bank.run if onboard else None)
            upsets = [u for u in self.bank_upsets if slot_seg[u[1]] == g]
            if bank.valid and upsets:
                taken[g].found = min(b.bank_read_cycle(*u) for u in upsets)
        self.bank_upsets = []
        pixel_no_stats = np.zeros(b.pixels, dtype=bool)
        for slot in range(b.slots):
            g = slot_seg[slot]
            found = taken[g].found
            lost = not taken[g].valid or (found is not None and b.last_bank_read(slot) >= found)
            pixel_no_stats[slot * b.lanes:(slot + 1) * b.lanes] = lost
        no_stats = bool(pixel_no_stats.any())

        # Scores and flags, each segment with its own half
        scores = [0] * b.pixels
        for g in segments:
            pixels = [p for p in range(b.pixels) if pixel_seg[p] == g and not pixel_no_stats[p]]
            if pixels:
                bank = self.active_bank(g)
                for p, d in zip(pixels, score_vectors(x[pixels], bank.wm, bank.ew, bank.mu)):
                    scores[p] = d
        d = np.array(scores, dtype=np.int64)
        flagged = (d >= ctx["flag_thr"]) & ~masked
        excluded = sat | masked | uncorr | ((d >= ctx["excl_thr"]) & ~pixel_no_stats)

        # Block statistics of every active segment
        for g in segments:
            stats = self.seg_stats.setdefault((block, g), BlockStats(b.det_bands))
            stats.add(x[(pixel_seg == g) & ~excluded])
        self.blocks[block] = self.seg_stats[(block, 0)]

        # Record bits. A run of this line that fails later marks the half
        # stale from the next line on.
        pixel_stale = np.array([taken[g].stale for g in pixel_seg], dtype=bool)
        pixel_host = np.array([taken[g].host for g in pixel_seg], dtype=bool) & ~pixel_no_stats
        if self.segmented:
            stale = any(taken[g].stale for g in segments)
            counts = [bin(taken[g].window).count("1") for g in segments]
            window = taken[segments[counts.index(min(counts))]].window
        else:
            stale = taken[0].stale
            window = taken[0].window
        result = LineResult(line, block, last_cycle, ctx["time_tag"], x, sat,
                            masked, scores, flagged, excluded, no_stats,
                            taken[0].host, self.epoch, ctx["excl_thr"],
                            uncorr=uncorr, stale=stale, bank_run=taken[0].run,
                            window=window, pixel_no_stats=pixel_no_stats,
                            bank_found=taken[0].found, segmented=self.segmented,
                            restart=restart, mode_change=mode_change,
                            pixel_seg=pixel_seg, pixel_stale=pixel_stale,
                            pixel_host=pixel_host, seg_banks=[taken[g] for g in segments])
        for g in segments:
            if taken[g].found is not None:
                self.active_bank(g).valid = False
        for run in [self.run] + self.run_queue:
            if run is not None and run.line is None:
                run.line = result
        for p in range(b.pixels):
            if flagged[p]:
                record = pack_pixel_record(line, p, d_to_binary32(scores[p]),
                                           ctx["time_tag"], sat=int(sat[p]),
                                           uncorr=int(uncorr[p]),
                                           no_stats=int(pixel_no_stats[p]),
                                           stale=int(pixel_stale[p]),
                                           host=int(pixel_host[p]))
                result.records.append((last_cycle + b.t_rec(p), record))
        summary = pack_summary_record(
            line, ctx["time_tag"], no_stats=int(no_stats), stale=int(stale),
            host=int(pixel_host.any()),
            dropped=self.dropped_pending,
            window=result.window,
            saturated=int(sat.sum()), excluded=int(excluded.sum()),
            flagged=int(flagged.sum()))
        result.records.append((last_cycle + b.summary_cycle, summary))
        self.dropped_pending = 0
        self.tap.extend(result.records)
        self.lines.append(result)
        return result

    # ------------------------------------------------------------------
    # Factorization engine
    # ------------------------------------------------------------------
    def _schedule_run(self, block, seg, cycle):
        window = [k for k in range(block - self.build.window_blocks, block)
                  if (k, seg) in self.seg_stats]
        live = [k for k in window if self.region_live(k, seg)]
        run = FactorRun(block, cycle, self.epoch, window, live, self.load_shift,
                        self.min_count, segment=seg, segmented=self.segmented)
        if self.run is None:
            self._start_run(run)
        else:
            self.run_queue.append(run)
        return run

    def _start_run(self, run):
        self.run = run
        self.low_count_status = False
        self.counters["fact_starts"] += 1
        self.runs.append(run)

    def tick(self, cycle):
        """settle the run once its budget has passed"""
        while self.run is not None and cycle >= self.run.start + self.build.factor_cycles:
            self._settle_one()

    def ring_error(self, block, run_pass=1):
        """a live entry of the running window dies in steps 1 and 2 of a pass"""
        assert self.run is not None and block in self.run.live, \
            f"block {block} is not live in a running window"
        self.run.ring_errors.append((block, run_pass))
        self.dead.setdefault((block, self.run.segment), "complete")

    def stop_run(self):
        """HOST_MODE or an open upload in a cycle of step 5"""
        assert self.run is not None, "no run in progress"
        self.run.stopped = True

    def work_ram_error(self):
        """an uncorrectable work RAM word read by the running engine"""
        assert self.run is not None, "no run in progress"
        self.run.work_error = True

    def window_sums(self, blocks, seg=0):
        det = self.build.det_bands
        count = 0
        sums = [0] * det
        packed = [0] * (det * (det + 1) // 2)
        for k in blocks:
            stats = self.seg_stats[(k, seg)]
            count += stats.count
            for i in range(det):
                sums[i] += int(stats.sums[i])
            for e, (i, j) in enumerate(tri_pairs(det)):
                packed[e] += int(stats.outer[i, j])
        return count, sums, packed

    def settle_run(self):
        """settle every run of the last line"""
        run = None
        while self.run is not None:
            run = self._settle_one()
        return run

    def _settle_one(self):
        run = self.run
        self.run = None
        first = {k for k, p in run.ring_errors if p == 1}
        second = {k for k, p in run.ring_errors if p == 2}
        assert first or not second, "a second-pass ring error needs a first"
        run.blocks = [k for k in run.live if k not in first]
        run.mask = run.window_mask(self.build.window_blocks)
        count, sums, packed = self.window_sums(run.blocks, run.segment)
        if second:
            result = None
            run.outcome = "abort"
        else:
            result = factor_model.factorize(count, sums, packed, self.build.det_bands,
                                            run.load_shift, run.min_count)
            run.outcome = result.status
            if result.status != "low_count" and run.work_error:
                run.outcome = "abort"
            elif result.status == "ok" and run.stopped:
                run.outcome = "stop"
        run.result = result
        self._run_outcome(run)
        if self.run_queue:
            self._start_run(self.run_queue.pop(0))
        return run

    def _run_outcome(self, run):
        seg = run.segment
        inactive = self.inactive_bank(seg)
        cause = 0
        if run.outcome == "low_count":
            if run.segmented:
                self.seg_restart_request.add(seg)
            else:
                self.restart_request = True
            self.counters["low_counts"] += 1
            self.irq_events.add("low_count")
            self.low_count_status = True
        elif run.outcome in ("pivot", "range", "abort"):
            if run.outcome == "abort":
                self.counters["fact_aborts"] += 1
            else:
                self.counters["pivot_fails"] += 1
                self.irq_events.add("pivot")
            if run.outcome == "range":
                self.counters["range_fails"] += 1
            # the host owns the banks while HOST_MODE is set
            if not self.host_mode:
                self.active_bank(seg).stale = True
        elif run.outcome == "stop":
            self.counters["fact_stops"] += 1
            inactive.valid = False
            inactive.pending = False
        elif self.host_mode or self.upload_open or inactive.pending:
            run.outcome = "discarded"
            cause = (self.host_mode << 0 | self.upload_open << 1
                     | inactive.pending << 2)
            self.counters["fact_discards"] += 1
        else:
            result = run.result
            inactive.wm = list(result.wm)
            inactive.ew = result.ew
            inactive.mu = list(result.mu)
            inactive.valid = True
            inactive.pending = True
            inactive.host = False
            inactive.stale = False
            inactive.window = run.mask
            inactive.run = run
            self.counters["fact_runs"] += 1
        self.fact_status = FACT_OUTCOME[run.outcome] | cause << 4 | seg << 8
        self.seg_outcome[seg] = FACT_OUTCOME[run.outcome]

    def window_vectors(self, run):
        """the binned vectors that a run's window holds"""
        rows = [res.x[~res.excluded & (res.pixel_seg == run.segment)] for res in self.lines
                if res.epoch == run.epoch and res.block in run.blocks]
        return np.concatenate(rows) if rows else np.zeros((0, self.build.det_bands))

    # ------------------------------------------------------------------
    # Ring view
    # ------------------------------------------------------------------
    def retained_blocks(self):
        """blocks held by the ring after the last line's schedule

        Blocks older than k - WINDOW_BLOCKS leave at cycle 0 of the first line
        of block k, and a block becomes complete at the end of its last line,
        so WINDOW_BLOCKS + 1 complete blocks are held after a block's last line.
        A block whose every active region died while it accumulated leaves at
        its end.
        """
        lines_done = self.block_line
        if lines_done == 0:
            return []
        done = lines_done // self.build.block_lines
        current = (lines_done - 1) // self.build.block_lines
        first = max(0, current - self.build.window_blocks)
        return [k for k in range(first, done)
                if not all(self.dead.get((k, g)) == "accumulating"
                           for g in self.active_segments)]

    @property
    def current_block(self):
        return max(0, self.block_line - 1) // self.build.block_lines

    def region_dead(self, block, seg=0):
        return (block, seg) in self.dead

    def entry_dead(self, block):
        """entry state DEAD: every active region of it is dead"""
        return all(self.region_dead(block, g) for g in self.active_segments)

    def region_live(self, block, seg=0):
        return (block, seg) in self.seg_stats and not self.region_dead(block, seg)

    @property
    def dead_blocks(self):
        return {k for k in self.blocks if self.entry_dead(k)}

    def complete_blocks(self):
        return [k for k in self.retained_blocks() if not self.entry_dead(k)]

    def held_dead_blocks(self):
        return [k for k in self.retained_blocks() if self.entry_dead(k)]

    def live_blocks(self, seg=0):
        """complete blocks of the current block's window not dead in the segment"""
        if self.block_line == 0:
            return []
        current = self.current_block
        return [k for k in self.retained_blocks()
                if current - self.build.window_blocks <= k < current
                and not self.region_dead(k, seg)]

    def dead_flags(self, block):
        return sum(1 << g for g in range(self.build.segments) if self.region_dead(block, g))

    def kill_block(self, block, seg=0):
        """an uncorrectable word in region seg of the block's complete entry

        A block that a running window holds counts as a ring error of the
        run's first pass; ring_error names the pass.
        """
        run = self.run
        if (run is not None and run.segment == seg and block in run.live
                and not self.region_dead(block, seg)):
            self.ring_error(block)
        self.dead.setdefault((block, seg), "complete")

    def accumulating_error(self, seg=0):
        """an uncorrectable scatter read of region seg of the accumulating pair"""
        self.dead.setdefault((self.current_block, seg), "accumulating")

    def mark_uncorrectable(self, pixels):
        """pixels of the next accepted line hit by an uncorrectable word"""
        self.uncorr_next |= set(pixels)

    def transposer_upset(self, band, word, flips):
        """an uncorrectable transposer word of the next accepted line

        flips holds the inverted data bits of the stored word (check bits
        dropped). The word is used as read.
        """
        flips &= (1 << TP_DATA_BITS) - 1
        self.word_upsets.append(("transposer", band, word, 0, flips))

    def row_accumulator_upset(self, band, word, after, flips):
        """an uncorrectable row accumulator word of the next accepted line,
        read by input band `after` of the bin of detection band `band`"""
        flips &= (1 << ROW_DATA_BITS) - 1
        self.word_upsets.append(("row accumulator", band, word, after, flips))

    def record_lost(self, count=1):
        """records lost after the tap, reported by the next summary"""
        self.dropped_pending += count

    def invalidate_active_bank(self, seg=0):
        self.active_bank(seg).valid = False

    def bank_upset(self, kind, slot, index):
        """an uncorrectable word of the active half of the slot's segment,
        first read in the next accepted line as W word or mu band `index` of
        pixel slot `slot`"""
        self.bank_upsets.append((kind, slot, index))

    def table_error(self, table):
        """an uncorrectable word in the active band map or mask"""
        self.table_bad.add(table)

    def block_stats(self, block, seg=0):
        return self.seg_stats[(block, seg)]

    # ------------------------------------------------------------------
    # Register views
    # ------------------------------------------------------------------
    def build2(self):
        return self.build.segments | self.build.runs_per_line << 4

    def seg_status(self, seg):
        """SEG_STATUS of a segment"""
        active = self.active_bank(seg)
        filled = self.fill[seg] == self.build.window_blocks
        return (int(active.valid) | int(active.host) << 1
                | int(active.stale) << 2 | int(self.inactive_bank(seg).pending) << 3
                | self.seg_active[seg] << 4 | int(filled) << 5
                | len(self.live_blocks(seg)) << 8 | self.seg_outcome[seg] << 12)


# ============================================================================
# Sensor beats
# ============================================================================
def beats_to_raw(beats, build):
    words = build.pixels // 4
    raw = np.zeros((build.in_bands, build.pixels), dtype=np.int64)
    for k, beat in enumerate(beats):
        band, word = divmod(k, words)
        for n in range(4):
            raw[band, 4 * word + n] = (beat >> (16 * n)) & 0xFFFF
    return raw


def raw_to_beats(raw):
    raw = np.asarray(raw, dtype=np.int64)
    in_bands, pixels = raw.shape
    beats = []
    for band in range(in_bands):
        row = raw[band]
        for word in range(pixels // 4):
            beat = 0
            for n in range(4):
                beat |= int(row[4 * word + n]) << (16 * n)
            beats.append(beat)
    return beats
