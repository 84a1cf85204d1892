# ============================================================================
# rec_model.py : reference model of the record former
# ============================================================================

import struct
from fractions import Fraction

# Latencies and formats (Inowroclaw-RXD Specification, sections 2, 3 and 5)
EDAC_RD_LAT = 2
INGEST_LAT = 10
LANE_BASE = EDAC_RD_LAT + 1
MUL_LAT = 4
LANE_NORM_LAT = MUL_LAT + 6
RECF_LAT = 3
EXCL_LAT = 2
FEED_OUT_LAT = 6
SCAT_RMW_LAT = 6
SCORE_SLACK = MUL_LAT + 2
SUM_GAP = 2
D_MAX = (1 << 48) - 1

REC_PIXEL = 1
REC_SUMMARY = 2
MAX_SEGMENTS = 8


def ceil_div(num, den):
    return -(-num // den)


def tri_entries(det_bands):
    return det_bands * (det_bands + 1) // 2


def w_words(det_bands):
    return ceil_div(tri_entries(det_bands), 4)


def words_per_band(lanes):
    return max(ceil_div((s * lanes) % 4 + lanes, 4) for s in range(4))


def slot_cycles(det_bands, lanes):
    score = w_words(det_bands) + det_bands // 4 + SCORE_SLACK
    scatter = w_words(det_bands) + det_bands // 4 + SCAT_RMW_LAT
    feed = det_bands * words_per_band(lanes) + FEED_OUT_LAT + 4
    return max(score, scatter, feed)


def lane_d_cycle(det_bands):
    return w_words(det_bands) + det_bands // 4 + LANE_NORM_LAT


def rec_base(det_bands, lanes):
    return (INGEST_LAT + 2 * slot_cycles(det_bands, lanes) + LANE_BASE
            + lane_d_cycle(det_bands) + RECF_LAT)


def summary_cycle(pixels, det_bands, lanes):
    slots = ceil_div(pixels, lanes)
    return (rec_base(det_bands, lanes) + slot_cycles(det_bands, lanes) * (slots - 1)
            + lanes + SUM_GAP)


def seg_slots(slots, segments, seg):
    return slots // segments + int(seg < slots % segments)


def slot_segments(slots, segments):
    """Segment of every pixel slot, segments cut in order across the swath."""
    owner = []
    for seg in range(segments):
        owner += [seg] * seg_slots(slots, segments, seg)
    return owner


class SegFlags:
    """Bank flags by segment as they stand in schedule cycle 1 of a line."""

    def __init__(self, valid, host, stale, window, segmented=False, last_seg=0):
        self.valid = list(valid)
        self.host = list(host)
        self.stale = list(stale)
        self.window = list(window)
        self.segmented = segmented
        self.last_seg = last_seg

    def pixel_bits(self, seg, no_stats):
        """Stale and host bits of a pixel of segment seg."""
        return self.stale[seg], int(self.host[seg] and not no_stats)

    def summary_stale(self):
        return int(any(self.stale[g] for g in range(self.last_seg + 1)))

    def summary_window(self):
        """Fewest blocks among the active segments, the lowest on a tie. An
        invalid half, or in the segmented mode a host half, counts as none
        and gives 0."""
        best = None
        for g in range(self.last_seg + 1):
            empty = not self.valid[g] or (self.segmented and self.host[g])
            weight = 0 if empty else bin(self.window[g]).count("1")
            field = 0 if empty else self.window[g]
            if best is None or weight < best[0]:
                best = (weight, field)
        return best[1]


def to_binary32(d):
    """Score bits: d * 2^-16 rounded to nearest even by the host's float cast."""
    return struct.unpack(">I", struct.pack(">f", d / 65536.0))[0]


def pixel_record(line_num, status, pixel, d, time_tag):
    return ((REC_PIXEL << 126) | ((line_num & 0x3FFF) << 112) | (status << 107)
            | (pixel << 96) | (to_binary32(d) << 64) | time_tag)


def summary_record(line_num, status, dropped, window, saturated, excluded,
                   flagged, time_tag):
    return ((REC_SUMMARY << 126) | ((line_num & 0x7F) << 119) | (status << 116)
            | (dropped << 108) | (window << 100) | (saturated << 88)
            | (excluded << 76) | (flagged << 64) | time_tag)


class Line:
    """One scheduled line: lane inputs and the expected outputs by cycle."""

    def __init__(self, pixels, det_bands, lanes, line_num, time_tag,
                 flag_thr, excl_thr, flags, dropped, pixel_data, segments=1,
                 mf_line=None, mf_pixels=None, cover=None):
        self.pixels = pixels
        self.lanes = lanes
        self.sc = slot_cycles(det_bands, lanes)
        self.slots = ceil_div(pixels, lanes)
        self.summary_at = summary_cycle(pixels, det_bands, lanes) - INGEST_LAT
        self.inputs = {}
        self.records = {}
        self.includes = {}
        self.owner = slot_segments(self.slots, segments) if flags.segmented \
            else [0] * self.slots

        flagged = excluded = saturated = 0
        any_no_stats = any_host = False
        for q in range(2, self.slots + 2):
            for lane in range(lanes):
                pixel = (q - 2) * lanes + lane
                cycle = q * self.sc + LANE_BASE + lane + lane_d_cycle(det_bands)
                d, sat, uncorr, masked, no_stats = pixel_data[pixel]
                exists = pixel < pixels
                self.inputs[cycle] = (lane, d, sat, uncorr, masked, no_stats, exists, pixel)
                flag = exists and d >= flag_thr and not masked
                over = (not no_stats) and d >= excl_thr
                best = None
                if mf_line is not None:
                    _, best, mf_excl = mf_decide(mf_line, mf_pixels[pixel], exists,
                                                 masked, cover)
                    rx_over = over
                    over = over or mf_excl
                    if mf_line.detect == DETECT_MF:
                        flag = False
                    if cover is not None and exists:
                        cover.hit(f"detect_{mf_line.detect}")
                        if best is not None and flag:
                            cover.hit("rx_and_mf")
                        if mf_excl and not rx_over:
                            cover.hit("mf_excl")
                    flag = flag or best is not None
                incl = exists and not (sat or masked or uncorr or over)
                self.includes[cycle + EXCL_LAT] = (lane, incl)
                if not exists:
                    continue
                stale, host_bit = flags.pixel_bits(self.owner[q - 2], no_stats)
                status = ((sat << 4) | (uncorr << 3) | (no_stats << 2)
                          | (stale << 1) | host_bit)
                if best is not None:
                    pix = mf_pixels[pixel]
                    k = best[1]
                    self.records[cycle + RECF_LAT] = target_record(
                        line_num, k, status, pixel,
                        mf_float_bits(pix.f_words[k], pix.evs[k]), time_tag)
                elif flag:
                    self.records[cycle + RECF_LAT] = pixel_record(
                        line_num, status, pixel, d, time_tag)
                flagged += flag
                excluded += not incl
                saturated += sat
                any_no_stats |= bool(no_stats)
                any_host |= bool(host_bit)
        status = (any_no_stats << 2) | (flags.summary_stale() << 1) | any_host
        self.records[self.summary_at] = summary_record(
            line_num, status, dropped, flags.summary_window(), saturated,
            excluded, flagged, time_tag)
        self.end = self.summary_at + 4


# ============================================================================
# Matched filter (Inowroclaw-RXD Specification, section 5.4)
# ============================================================================
REC_TARGET = 3
EV_MIN = -48
EV_MAX = 15
MF_F_W = 64
MF_THR_W = 32
DETECT_RX = 0
DETECT_MF = 1
DETECT_RX_MF = 2


def mf_value(f_word, ev):
    """f_k = F_k x 2^(ev_k - 32) as an exact fraction."""
    return Fraction(f_word) * Fraction(2) ** (ev - 32)


def mf_float_bits(f_word, ev):
    """binary32 bits of F x 2^(ev - 32), rounded to nearest even from the
    exact value with integers only."""
    if f_word == 0:
        return 0
    sign = int(f_word < 0)
    mag = abs(f_word)
    # value = mag x 2^(ev - 32) = 1.x x 2^exp
    exp = mag.bit_length() - 1 + ev - 32
    # 24-bit significand: mag x 2^(ev - 32 - exp + 23)
    shift = ev - 32 - exp + 23
    if shift >= 0:
        sig = mag << shift
    else:
        sig, rem = divmod(mag, 1 << -shift)
        half = 1 << (-shift - 1)
        if rem > half or (rem == half and sig & 1):
            sig += 1
    if sig == 1 << 24:
        sig >>= 1
        exp += 1
    biased = exp + 127
    assert 0 < biased < 255, "f outside normal binary32"
    bits = (sign << 31) | (biased << 23) | (sig - (1 << 23))
    # Cross-check with the host's float cast where the double is exact
    if mag < 1 << 53:
        host = struct.unpack(">I", struct.pack(">f", float(mf_value(f_word, ev))))[0]
        assert host == bits, f"float32 of {f_word} x 2^({ev} - 32)"
    return bits


def target_record(line_num, target, status, pixel, bits, time_tag):
    return ((REC_TARGET << 126) | ((line_num & 0x7FF) << 115) | (target << 112)
            | (status << 107) | (pixel << 96) | (bits << 64) | time_tag)


class MfLine:
    """Matched-filter values of a line: DETECT and the thresholds (signed
    16.16 integers) of every target slot."""

    def __init__(self, detect, thr, excl_thr):
        self.detect = detect
        self.thr = list(thr)
        self.excl_thr = list(excl_thr)


class MfPixel:
    """F_k, the target-valid mask and ev_k of one pixel."""

    def __init__(self, f_words, valid, evs):
        self.f_words = list(f_words)
        self.valid = valid
        self.evs = list(evs)


class MfCoverage:
    def __init__(self):
        self.counts = {}

    def hit(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    def get(self, name):
        return self.counts.get(name, 0)


def mf_decide(mf_line, pix, exists, masked, cover=None):
    """Passing targets, the best one (or None) and the exclusion bit."""
    mf_on = mf_line.detect != DETECT_RX
    passing = []
    excl = False
    for k, (f_word, ev) in enumerate(zip(pix.f_words, pix.evs)):
        valid = (pix.valid >> k) & 1
        value = mf_value(f_word, ev)
        over = value >= Fraction(mf_line.thr[k], 1 << 16)
        excl_over = value >= Fraction(mf_line.excl_thr[k], 1 << 16)
        if cover is not None and valid and mf_on:
            if value == Fraction(mf_line.thr[k], 1 << 16):
                cover.hit("thr_edge")
            if value == Fraction(mf_line.excl_thr[k], 1 << 16):
                cover.hit("excl_edge")
            if ev in (EV_MIN, EV_MAX):
                cover.hit(f"ev_{ev}")
        if mf_on and valid and excl_over:
            excl = True
        if mf_on and valid and exists and not masked and over:
            passing.append((value, k))
        if cover is not None and mf_on and valid and exists and masked and over:
            cover.hit("masked_over")
    best = None
    for value, k in passing:
        if best is None or value > best[0]:
            best = (value, k)
    if cover is not None and best is not None:
        if best[0] < 0:
            cover.hit("negative_best")
        ties = [k for value, k in passing if value == best[0]]
        if len(ties) > 1 and len({pix.evs[k] for k in ties}) > 1:
            cover.hit("tie_across_ev")
    return passing, best, excl
