# ============================================================================
# rec_model.py : reference model of the record former
# ============================================================================

import struct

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
                 flag_thr, excl_thr, flags, dropped, pixel_data, segments=1):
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
                self.inputs[cycle] = (lane, d, sat, uncorr, masked, no_stats, exists)
                flag = exists and d >= flag_thr and not masked
                over = (not no_stats) and d >= excl_thr
                incl = exists and not (sat or masked or uncorr or over)
                self.includes[cycle + EXCL_LAT] = (lane, incl)
                if not exists:
                    continue
                stale, host_bit = flags.pixel_bits(self.owner[q - 2], no_stats)
                if flag:
                    status = ((sat << 4) | (uncorr << 3) | (no_stats << 2)
                              | (stale << 1) | host_bit)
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
