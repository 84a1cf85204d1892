# ============================================================================
# stats_model.py : schedule constants and exact block statistics
# ============================================================================

import os

LANE_BASE = 3
MUL_LAT = 4
LANE_NORM_LAT = MUL_LAT + 6
EXCL_LAT = 2
FEED_OUT_LAT = 6
SCORE_SLACK = MUL_LAT + 2
SCAT_RMW_LAT = 6
STAT_W = 48
WIN_W = STAT_W + 4


def ceil_div(num, den):
    return (num + den - 1) // den


class Build:
    """Build parameters, the schedule constants of the specification and the segments.

    SLOTS, where it is set, is the slot count of a scatter that the test drives.
    """

    def __init__(self):
        self.pixels = int(os.environ.get("PIXELS", "16"))
        self.bands = int(os.environ.get("DET_BANDS", "8"))
        self.lanes = int(os.environ.get("LANES", "1"))
        self.block_lines = int(os.environ.get("BLOCK_LINES", "2"))
        self.window = int(os.environ.get("WINDOW_BLOCKS", "2"))
        self.segments = int(os.environ.get("SEGMENTS", "4"))
        d = self.bands
        self.entries = self.window + 2
        self.tri = d * (d + 1) // 2
        self.w_words = ceil_div(self.tri, 4)
        self.ring_words = self.w_words + d // 4
        self.entry_words = self.segments * self.ring_words
        worst = 0
        for s in range(4):
            worst = max(worst, ceil_div((s * self.lanes) % 4 + self.lanes, 4))
        self.wpb = worst
        self.sc = max(self.w_words + d // 4 + SCORE_SLACK,
                      self.ring_words + SCAT_RMW_LAT,
                      d * self.wpb + FEED_OUT_LAT + 4)
        self.slots = int(os.environ.get("SLOTS", ceil_div(self.pixels, self.lanes)))
        self.lane_d_cycle = self.w_words + d // 4 + LANE_NORM_LAT
        self.scat_offset = LANE_BASE + self.lane_d_cycle + self.lanes + EXCL_LAT + 2
        self.sched_cycles = (self.slots + 2) * self.sc + self.scat_offset + 8
        # entry that the last slot of every segment in a block writes
        self.end_sel = (self.slots * self.block_lines - 1) % 2
        count = self.segments
        self.seg_length = [self.slots // count + (1 if g < self.slots % count else 0)
                           for g in range(count)]
        self.seg_first = [sum(self.seg_length[:g]) for g in range(count)]

    def entry_pairs(self):
        pairs = []
        for i in range(self.bands):
            for j in range(i + 1):
                pairs.append((i, j))
        return pairs

    def active(self, segmented):
        return list(range(self.segments)) if segmented else [0]

    def base(self, g):
        return g * self.ring_words

    def line_slots(self, segmented, g):
        """Slots of segment g in one line: the first SLOTS mod S segments take one more."""
        return self.seg_length[g] if segmented else self.slots

    def segment_of(self, slot, segmented):
        """(segment, first slot, slots) of a pixel slot"""
        if not segmented:
            return 0, 0, self.slots
        for g in reversed(range(self.segments)):
            if slot >= self.seg_first[g]:
                return g, self.seg_first[g], self.seg_length[g]
        raise AssertionError(slot)


class BlockStats:
    """Exact integer sums of one block."""

    def __init__(self, build):
        self.build = build
        self.count = 0
        self.tri = [0] * build.tri
        self.sums = [0] * build.bands

    def add(self, x):
        self.count += 1
        e = 0
        for i in range(self.build.bands):
            xi = x[i]
            for j in range(i + 1):
                self.tri[e] += xi * x[j]
                e += 1
        for j in range(self.build.bands):
            self.sums[j] += x[j]

    def words(self):
        """Ring words as lists of four values."""
        values = self.tri + [0] * (4 * self.build.w_words - self.build.tri) + self.sums
        return [values[4 * w:4 * w + 4] for w in range(self.build.ring_words)]


def pack_word(values, width):
    word = 0
    for n, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * n)
    return word


def unpack_word(word, width, count=4):
    return [(word >> (width * n)) & ((1 << width) - 1) for n in range(count)]
