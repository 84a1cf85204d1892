# ============================================================================
# sched_model.py : line schedule constants of the package, in Python
# ============================================================================

EDAC_RD_LAT = 2
ACC_LAT = 2
INGEST_LAT = 10
LANE_BASE = EDAC_RD_LAT + 1
MUL_LAT = 4
LANE_NORM_LAT = MUL_LAT + 6
EXCL_LAT = 2
FEED_OUT_LAT = 6
SCAT_RMW_LAT = 6
SCORE_SLACK = MUL_LAT + 2


def ceil_div(num, den):
    return -(-num // den)


class Build:
    """Derived schedule constants of one build."""

    def __init__(self, pixels, det_bands, lanes, block_lines=2):
        self.pixels = pixels
        self.det_bands = det_bands
        self.lanes = lanes
        self.block_lines = block_lines

        tri = det_bands * (det_bands + 1) // 2
        w_words = ceil_div(tri, 4)
        ring_words = w_words + det_bands // 4
        self.wpb = max(ceil_div((s * lanes) % 4 + lanes, 4) for s in range(4))
        score = w_words + det_bands // 4 + SCORE_SLACK
        scatter = ring_words + SCAT_RMW_LAT
        feed = det_bands * self.wpb + FEED_OUT_LAT + 4
        self.sc = max(score, scatter, feed)
        self.slots = ceil_div(pixels, lanes)
        lane_d = w_words + det_bands // 4 + LANE_NORM_LAT
        scatter_offset = LANE_BASE + lane_d + lanes + EXCL_LAT + 2
        self.sched_cycles = (self.slots + 2) * self.sc + scatter_offset + 8
        self.factor_cycles = det_bands ** 3 // 3 + 16 * tri + 4096
        self.line_min = max(self.sched_cycles, self.factor_cycles)
        self.busy_cycles = self.slots * self.sc
        self.runs_per_line = self.line_min // self.factor_cycles

    def sched_at(self, c):
        """(run, line_start, slot_start, slot, cyc) at schedule cycle c."""
        if c < 0 or c >= self.sched_cycles:
            return (0, 0, 0, 0, 0)
        slot, cyc = divmod(c, self.sc)
        return (1, int(c == 0), int(cyc == 0), slot, cyc)


def seg_slots(slots, segments, seg):
    """Slots of segment seg: the first slots mod segments take one more."""
    return slots // segments + (1 if seg < slots % segments else 0)


def seg_first_slot(slots, segments, seg):
    return sum(seg_slots(slots, segments, s) for s in range(seg))
