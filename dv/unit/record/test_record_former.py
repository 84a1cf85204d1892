# ============================================================================
# test_record_former.py : record former unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rec_model import (D_MAX, DETECT_MF, DETECT_RX, DETECT_RX_MF, EV_MAX, EV_MIN,
                       MAX_SEGMENTS, MF_F_W, MF_THR_W, Line, MfCoverage, MfLine,
                       MfPixel, SegFlags, slot_segments)

SEQ_CTX_FIELDS = [
    ("time_tag", 64), ("flag_thr", 48), ("excl_thr", 48), ("segmented", 1),
    ("mode_change", 1), ("restart", 1),
    ("line_num", 32), ("block_num", 16), ("line_in_block", 4),
    ("block_first", 1), ("block_last", 1), ("epoch", 4),
]
SCHED_FIELDS = [("run", 1), ("line_start", 1), ("slot_start", 1),
                ("slot", 12), ("cyc", 10)]
SEG_FIELDS = [("segmented", 1), ("last_seg", 3), ("feed_seg", 3), ("score_seg", 3),
              ("scat_seg", 3), ("feed_mask", 8), ("score_mask", 8),
    ("scat_first", 1), ("scat_last", 1), ("scat_odd", 1),
              ("run_start", 1), ("run_seg", 3), ("seg_restart", 8), ("filled", 8)]
STAT_W = 3  # pix_status_t: masked, uncorr, sat
MAX_TARGETS = 8
EV_W = 8
F_MIN = -(1 << (MF_F_W - 1))
F_MAX = (1 << (MF_F_W - 1)) - 1
THR_MIN = -(1 << (MF_THR_W - 1))
THR_MAX = (1 << (MF_THR_W - 1)) - 1


def pack(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


# ============================================================================
# Stimulus
# ============================================================================
def random_d(rng, flag_thr, excl_thr):
    kind = rng.randrange(10)
    if kind == 0:
        return 0
    if kind == 1:
        return rng.choice([flag_thr, flag_thr - 1, excl_thr, excl_thr - 1,
                           D_MAX]) & D_MAX
    if kind == 2:
        bits = rng.randrange(26, 49)
        shift = bits - 24
        mant = rng.getrandbits(23) | (1 << 23)
        return (mant << shift) | (1 << (shift - 1))
    if kind == 3:
        return rng.getrandbits(48)
    return rng.getrandbits(rng.randrange(1, 49))


def global_flags(rng):
    """Segment 0 carries the bank flags, the other segments noise."""
    flags = SegFlags([rng.randrange(2) for _ in range(MAX_SEGMENTS)],
                     [rng.randrange(2) for _ in range(MAX_SEGMENTS)],
                     [rng.randrange(2) for _ in range(MAX_SEGMENTS)],
                     [rng.getrandbits(8) for _ in range(MAX_SEGMENTS)])
    flags.valid[0] = 1
    return flags


def random_line(rng, pixels, det_bands, lanes, line_num, mode, flags=None,
                segments=1, targets=0, mf_make=None, cover=None):
    flag_thr = rng.getrandbits(rng.randrange(16, 44))
    excl_thr = rng.getrandbits(rng.randrange(16, 44))
    if mode == "flag_all":
        flag_thr = 0
    if mode == "flag_none":
        flag_thr = D_MAX
    slots = -(-pixels // lanes)
    line_no_stats = rng.random() < 0.3
    pixel_data = []
    for _ in range(slots * lanes):
        pixel_data.append((
            random_d(rng, flag_thr, excl_thr),
            int(rng.random() < 0.15),
            int(rng.random() < 0.1),
            int(rng.random() < 0.15),
            int(line_no_stats or rng.random() < 0.1),
        ))
    if flags is None:
        flags = global_flags(rng)
    dropped = rng.getrandbits(8)
    ctx = {"time_tag": rng.getrandbits(64), "flag_thr": flag_thr,
           "excl_thr": excl_thr, "line_num": line_num,
           "segmented": int(flags.segmented)}
    # The matched-filter inputs carry values in every build, and a build
    # without targets must ignore them
    mf_line, mf_pixels = (mf_make or mf_rx_only)(rng, max(targets, 1), slots * lanes)
    line = Line(pixels, det_bands, lanes, line_num, ctx["time_tag"], flag_thr,
                excl_thr, flags, dropped, pixel_data, segments,
                mf_line if targets else None, mf_pixels if targets else None, cover)
    ctx["mf_line"] = mf_line
    ctx["mf_pixels"] = mf_pixels
    return line, ctx, flags, dropped


# ============================================================================
# Matched-filter stimulus
# ============================================================================
def wrap_f(value):
    """Two's complement wrap into the F range."""
    value &= (1 << MF_F_W) - 1
    return value - (1 << MF_F_W) if value >> (MF_F_W - 1) else value


def edge_f(thr, ev):
    """F with f exactly T / 2^16, or None when it does not fit."""
    shift = 16 - ev
    value = thr << shift
    return value if F_MIN <= value <= F_MAX else None


def random_thr(rng):
    kind = rng.randrange(7)
    if kind == 0:
        return rng.randint(THR_MIN, THR_MAX)
    if kind == 1:
        return rng.randint(-(1 << 20), 1 << 20)
    if kind == 2:
        return (1 << 16) + rng.randint(-4096, 4096)
    if kind == 3:
        return 0
    if kind == 4:
        return rng.choice([THR_MIN, THR_MAX, 1, -1])
    return rng.randint(-(1 << 17), 1 << 17)


def random_ev(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return EV_MIN
    if kind == 1:
        return EV_MAX
    if kind == 2:
        return rng.randint(-20, 0)
    return rng.randint(EV_MIN, EV_MAX)


def random_f(rng, thr, excl_thr, ev):
    kind = rng.randrange(11)
    if kind in (0, 1, 2, 3):
        edge = edge_f(excl_thr if kind == 2 else thr, ev)
        if edge is not None:
            step = [0, -1, 0, rng.randint(-1000, 1000)][kind]
            return wrap_f(edge + step)
    if kind == 4:
        return rng.randint(F_MIN, F_MAX)
    if kind == 5:
        return rng.choice([-1, 1]) * rng.getrandbits(rng.randrange(1, 64))
    if kind == 6:
        return rng.choice([0, -1, 1, F_MIN, F_MAX, 1 << rng.randrange(63),
                           -(1 << rng.randrange(64))])
    if kind == 7:
        # Halfway and near-halfway rounding cases
        shift = rng.randrange(1, 40)
        mant = rng.getrandbits(24) | (1 << 23)
        tail = rng.choice([1 << (shift - 1), (1 << (shift - 1)) - 1,
                           (1 << (shift - 1)) + 1, 0])
        return rng.choice([-1, 1]) * ((mant << shift) | tail)
    edge = edge_f(thr, ev)
    base = edge if edge is not None else 0
    return wrap_f(base + rng.choice([-1, 1]) * rng.getrandbits(rng.randrange(1, 48)))


def equal_pair(rng, f_word, ev):
    """Another (F, ev) of the same value with a different exponent, or None."""
    for _ in range(8):
        other = rng.randint(EV_MIN, EV_MAX)
        if other == ev:
            continue
        shift = ev - other
        if shift > 0:
            value = f_word << shift
        elif f_word % (1 << -shift) == 0:
            value = f_word >> -shift
        else:
            continue
        if F_MIN <= value <= F_MAX:
            return value, other
    return None


def random_mf_pixels(rng, targets, count, mf_line, tie_rate=0.2, mask_rate=0.3):
    line_evs = [random_ev(rng) for _ in range(targets)]
    pixels = []
    for _ in range(count):
        evs = [ev if rng.random() < 0.7 else random_ev(rng) for ev in line_evs]
        f_words = [random_f(rng, mf_line.thr[k], mf_line.excl_thr[k], evs[k])
                   for k in range(targets)]
        if targets > 1 and rng.random() < tie_rate:
            first, second = rng.sample(range(targets), 2)
            pair = equal_pair(rng, f_words[first], evs[first])
            if pair is not None:
                f_words[second], evs[second] = pair
        valid = (1 << targets) - 1
        if rng.random() < mask_rate:
            valid = rng.getrandbits(targets)
        pixels.append(MfPixel(f_words, valid, evs))
    return pixels


def random_mf_line(rng, targets, detect=None):
    if detect is None:
        detect = rng.choice([DETECT_RX, DETECT_MF, DETECT_RX_MF])
    thr = [random_thr(rng) for _ in range(MAX_TARGETS)]
    excl_thr = [random_thr(rng) for _ in range(MAX_TARGETS)]
    for k in range(targets):
        if rng.random() < 0.3:
            excl_thr[k] = thr[k] + rng.randint(0, 1 << 18)
    return MfLine(detect, [min(t, THR_MAX) for t in thr],
                  [min(t, THR_MAX) for t in excl_thr])


def mf_rx_only(rng, targets, count):
    """RX detection, with random filter values that must not show."""
    mf_line = random_mf_line(rng, targets, DETECT_RX)
    return mf_line, random_mf_pixels(rng, targets, count, mf_line)


def mf_random(rng, targets, count):
    mf_line = random_mf_line(rng, targets)
    return mf_line, random_mf_pixels(rng, targets, count, mf_line)


def mf_mode(detect):
    def make(rng, targets, count):
        mf_line = random_mf_line(rng, targets, detect)
        return mf_line, random_mf_pixels(rng, targets, count, mf_line)
    return make


def mf_ties(rng, targets, count):
    """Low thresholds, so most targets pass and equal values across
    exponents decide the pick."""
    mf_line = MfLine(rng.choice([DETECT_MF, DETECT_RX_MF]),
                     [rng.choice([THR_MIN, -(1 << 16), 0])
                      for _ in range(MAX_TARGETS)],
                     [THR_MAX] * MAX_TARGETS)
    pixels = random_mf_pixels(rng, targets, count, mf_line, tie_rate=0.9,
                              mask_rate=0.1)
    for pix in pixels:
        # Every target equal to target 0 in half the pixels
        if rng.random() < 0.5:
            for k in range(1, targets):
                pair = equal_pair(rng, pix.f_words[0], pix.evs[0])
                if pair is not None:
                    pix.f_words[k], pix.evs[k] = pair
    return mf_line, pixels


def mf_edges(rng, targets, count):
    """Thresholds met exactly, at both exponent limits, with negative
    values and masked pixels."""
    # Half the lines hold negative thresholds only, so a negative f_k wins
    negative = rng.random() < 0.5
    thr_choice = [-3, -(1 << 16), -1, -12345] if negative \
        else [-3, -(1 << 16), 0, 1, 1 << 16, 12345]
    excl_choice = [-2, -(1 << 16)] if negative else [-2, 0, 1 << 16, THR_MAX]
    mf_line = MfLine(rng.choice([DETECT_MF, DETECT_RX_MF]),
                     [rng.choice(thr_choice) for _ in range(MAX_TARGETS)],
                     [rng.choice(excl_choice) for _ in range(MAX_TARGETS)])
    pixels = []
    for _ in range(count):
        evs, f_words = [], []
        for k in range(targets):
            ev = rng.choice([EV_MIN, EV_MAX, rng.randint(EV_MIN, EV_MAX)])
            thr = rng.choice([mf_line.thr[k], mf_line.excl_thr[k]])
            edge = edge_f(thr, ev)
            if edge is None:
                edge = rng.choice([-1, F_MIN] if negative else [0, -1, F_MIN, F_MAX])
            evs.append(ev)
            f_words.append(wrap_f(edge + rng.choice([0, 0, 0, -1, 1])))
        valid = (1 << targets) - 1 if rng.random() < 0.8 else rng.getrandbits(targets)
        pixels.append(MfPixel(f_words, valid, evs))
    return mf_line, pixels


# ============================================================================
# Driver
# ============================================================================
class RecordBench:
    def __init__(self, dut):
        self.dut = dut
        self.pixels = int(dut.PIXELS.value)
        self.det_bands = int(dut.DET_BANDS.value)
        self.lanes = int(dut.LANES.value)
        self.segments = int(dut.SEGMENTS.value)
        self.targets = int(dut.TARGETS.value)
        self.slot_targets = max(self.targets, 1)
        self.cover = MfCoverage()
        self.slots = -(-self.pixels // self.lanes)
        self.records_seen = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ["i_sched", "i_ctx", "i_seg", "i_lane_d_valid", "i_lane_d",
                     "i_lane_stat", "i_lane_no_stats", "i_lane_pix",
                     "i_seg_valid", "i_seg_host", "i_seg_stale", "i_seg_window",
                     "i_rec_dropped", "i_lane_mf", "i_lane_target_valid",
                     "i_lane_ev", "i_mf_line"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    def seg_word(self, rng, flags, slot):
        """Segment broadcast of a schedule slot. In the global mode every
        field is 0. Fields the former does not read, and scat_seg outside the
        line, carry noise."""
        if not flags.segmented:
            return 0
        owner = slot_segments(self.slots, flags.last_seg + 1)
        fields = {name: rng.getrandbits(width) for name, width in SEG_FIELDS}
        fields["segmented"] = 1
        fields["last_seg"] = flags.last_seg
        if 2 <= slot < self.slots + 2:
            fields["scat_seg"] = owner[slot - 2]
        return pack(SEG_FIELDS, **fields)

    def drive_flags(self, flags, sampled):
        """Flags in the sample cycle, their complement in every other."""
        dut = self.dut
        bits = [(dut.i_seg_valid, flags.valid, 1), (dut.i_seg_host, flags.host, 1),
                (dut.i_seg_stale, flags.stale, 1), (dut.i_seg_window, flags.window, 8)]
        for handle, values, width in bits:
            word = 0
            for g in reversed(range(MAX_SEGMENTS)):
                word = (word << width) | values[g]
            if not sampled:
                word ^= (1 << (width * MAX_SEGMENTS)) - 1
            handle.value = word

    def mf_line_word(self, mf_line):
        thr = excl_thr = 0
        for k in reversed(range(MAX_TARGETS)):
            thr = (thr << MF_THR_W) | (mf_line.thr[k] & ((1 << MF_THR_W) - 1))
            excl_thr = (excl_thr << MF_THR_W) | (mf_line.excl_thr[k] & ((1 << MF_THR_W) - 1))
        return (mf_line.detect << (2 * MAX_TARGETS * MF_THR_W)) \
            | (thr << (MAX_TARGETS * MF_THR_W)) | excl_thr

    def drive_mf(self, rng, entry, mf_pixels):
        """Filter values of the presenting lane, noise on the others."""
        slots = self.slot_targets
        f_word = rng.getrandbits(MF_F_W * slots * self.lanes)
        valid_word = rng.getrandbits(slots * self.lanes)
        ev_word = rng.getrandbits(EV_W * slots * self.lanes)
        if entry is not None:
            lane, pixel = entry[0], entry[7]
            pix = mf_pixels[pixel]
            for k in range(slots):
                slot = lane * slots + k
                f_mask = ((1 << MF_F_W) - 1) << (MF_F_W * slot)
                ev_mask = ((1 << EV_W) - 1) << (EV_W * slot)
                f_word = (f_word & ~f_mask) \
                    | ((pix.f_words[k] & ((1 << MF_F_W) - 1)) << (MF_F_W * slot))
                ev_word = (ev_word & ~ev_mask) | ((pix.evs[k] & 0xFF) << (EV_W * slot))
                valid_word = (valid_word & ~(1 << slot)) | (((pix.valid >> k) & 1) << slot)
        self.dut.i_lane_mf.value = f_word
        self.dut.i_lane_target_valid.value = valid_word
        self.dut.i_lane_ev.value = ev_word

    async def run_line(self, rng, line, ctx, flags, dropped):
        dut = self.dut
        lanes = self.lanes
        line_num = ctx["line_num"]
        dut.i_ctx.value = pack(SEQ_CTX_FIELDS, **ctx)
        dut.i_mf_line.value = self.mf_line_word(ctx["mf_line"])
        mf_pixels = ctx["mf_pixels"]
        seg_words = {}
        for cycle in range(line.end):
            # Outputs of this cycle
            valid = int(dut.o_rec_valid.value)
            expect = line.records.get(cycle)
            if expect is None:
                assert valid == 0, f"line {line_num} cycle {cycle}: unexpected record"
            else:
                data = int(dut.o_rec_data.value)
                assert valid == 1, f"line {line_num} cycle {cycle}: record missing"
                assert data == expect, \
                    f"line {line_num} cycle {cycle}: record {data:032x} expected {expect:032x}"
                self.records_seen += 1
                if expect >> 126 == 3:
                    self.cover.hit("target_record")
            incl_valid = int(dut.o_incl_valid.value)
            incl = int(dut.o_incl.value)
            lane_incl = line.includes.get(cycle)
            if lane_incl is None:
                assert incl_valid == 0 and incl == 0, f"cycle {cycle}: stray include"
            else:
                lane, include = lane_incl
                assert incl_valid == 1 << lane, f"cycle {cycle}: include valid {incl_valid:b}"
                assert incl == int(include) << lane, f"cycle {cycle}: include {incl:b}"
            assert int(dut.o_sum_taken.value) == int(cycle == line.summary_at - 1)

            # Inputs of this cycle
            dut.i_sched.value = pack(SCHED_FIELDS, run=1, line_start=int(cycle == 0),
                                     slot_start=int(cycle % line.sc == 0),
                                     slot=cycle // line.sc, cyc=cycle % line.sc)
            # The segment fields hold for a whole slot
            slot = cycle // line.sc
            if slot not in seg_words:
                seg_words[slot] = self.seg_word(rng, flags, slot)
            dut.i_seg.value = seg_words[slot]
            # Status is taken in the cycle after the line start only
            self.drive_flags(flags, cycle == 1)
            dut.i_rec_dropped.value = dropped if cycle == line.summary_at - 1 else dropped ^ 0x5A
            d_valid = d_word = stat_word = no_stats_word = pix_word = 0
            entry = line.inputs.get(cycle)
            self.drive_mf(rng, entry, mf_pixels)
            if entry is not None:
                lane, d, sat, uncorr, masked, no_stats, exists, _ = entry
                d_valid = 1 << lane
                d_word = d << (48 * lane)
                stat_word = ((masked << 2) | (uncorr << 1) | sat) << (STAT_W * lane)
                no_stats_word = no_stats << lane
                pix_word = int(exists) << lane
            # Idle lanes carry noise that must be ignored
            noise = rng.getrandbits(48 * lanes)
            if entry is not None:
                noise &= ~(((1 << 48) - 1) << (48 * lane))
            dut.i_lane_d_valid.value = d_valid
            dut.i_lane_d.value = d_word | noise
            dut.i_lane_stat.value = stat_word
            dut.i_lane_no_stats.value = no_stats_word
            dut.i_lane_pix.value = pix_word
            await FallingEdge(dut.i_clk)
        dut.i_sched.value = 0
        dut.i_lane_d_valid.value = 0
        for _ in range(rng.randrange(1, 5)):
            assert int(dut.o_rec_valid.value) == 0
            await FallingEdge(dut.i_clk)


async def run_lines(dut, seed, modes, make_flags=None, mf_makes=None):
    bench = RecordBench(dut)
    await bench.start()
    rng = random.Random(seed)
    line_num = rng.getrandbits(20)
    for index, mode in enumerate(modes):
        flags = make_flags(rng, bench, index) if make_flags else None
        mf_make = mf_makes[index % len(mf_makes)] if mf_makes else None
        line, ctx, flags, dropped = random_line(rng, bench.pixels, bench.det_bands,
                                                bench.lanes, line_num, mode, flags,
                                                bench.segments, bench.targets, mf_make,
                                                bench.cover)
        await bench.run_line(rng, line, ctx, flags, dropped)
        line_num += 1
    return bench


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_random_lines(dut):
    """Random d, thresholds and status give exact records, cycles and counts."""
    bench = await run_lines(dut, 21, ["random"] * 6)
    assert bench.records_seen > 6


@cocotb.test()
async def test_flag_all_and_none(dut):
    """Zero threshold flags every unmasked pixel, the top threshold none."""
    await run_lines(dut, 22, ["flag_all", "flag_none", "flag_all"])


# ============================================================================
# Segmented mode
# ============================================================================
def random_seg_flags(rng, bench, _index):
    """Every segment with flags of its own, often valid and run-loaded."""
    segments = bench.segments
    flags = SegFlags([int(rng.random() < 0.8) for _ in range(MAX_SEGMENTS)],
                     [int(rng.random() < 0.3) for _ in range(MAX_SEGMENTS)],
                     [rng.randrange(2) for _ in range(MAX_SEGMENTS)],
                     [rng.getrandbits(8) for _ in range(MAX_SEGMENTS)],
                     segmented=True, last_seg=segments - 1)
    return flags


@cocotb.test()
async def test_segment_flags(dut):
    """Each pixel takes stale and host from its own segment, the summary the
    OR over the line and the window of the lightest segment."""
    bench = await run_lines(dut, 31, ["random", "flag_all", "random", "flag_all"],
                            random_seg_flags)
    assert bench.records_seen > 4


def window_case(rng, bench, index):
    """Window rule corners, one a line: ties, invalid and host halves,
    noise above the last segment, and the global mode beside them."""
    segments = bench.segments
    valid = [1] * MAX_SEGMENTS
    host = [0] * MAX_SEGMENTS
    stale = [0] * MAX_SEGMENTS
    window = [0xFF] * MAX_SEGMENTS
    for g in range(segments, MAX_SEGMENTS):
        # outside the active set: light masks that must lose
        window[g] = 0x01
        host[g] = rng.randrange(2)
        valid[g] = rng.randrange(2)
        stale[g] = 1
    last = segments - 1
    segmented = True
    if index == 0:
        # equal weights everywhere, the lowest segment wins
        for g in range(segments):
            window[g] = [0x0F, 0xF0, 0x33, 0x3C, 0x55, 0xAA, 0x66, 0x99][g]
    elif index == 1:
        # the last segment is the lightest
        window[last] = 0x80
        stale[last] = 1
    elif index == 2:
        # an invalid half weighs nothing and gives 0
        window[last] = 0x01
        valid[last] = 0
    elif index == 3:
        # a host half weighs nothing and gives 0
        host[last] = 1
        window[0] = 0x03
    elif index == 4:
        # two light segments of equal weight, the lower one wins
        window[last] = 0x11
        if segments > 1:
            window[segments // 2] = 0x06
    else:
        # global mode: segment 0 alone, a host half keeps its mask
        segmented = False
        last = 0
        host[0] = 1
        window[0] = 0x5A
        for g in range(1, MAX_SEGMENTS):
            window[g] = 0x01
            stale[g] = 1
    return SegFlags(valid, host, stale, window, segmented=segmented, last_seg=last)


@cocotb.test()
async def test_summary_window(dut):
    """Summary window field for ties, invalid and host halves, inactive
    segments and the global mode."""
    await run_lines(dut, 32, ["random"] * 6, window_case)


# ============================================================================
# Matched filter
# ============================================================================
# In a build without targets these tests drive the same values and expect
# the RX records alone.
@cocotb.test()
async def test_mf_random(dut):
    """Random F_k, exponents, masks and thresholds in every DETECT mode give
    exact target records, pixel records, exclusions and counts."""
    bench = await run_lines(dut, 41, ["random", "flag_all", "random"] * 3, random_seg_flags,
                            [mf_mode(DETECT_RX_MF), mf_mode(DETECT_MF), mf_random,
                             mf_mode(DETECT_RX)])
    assert bench.records_seen > 9
    dut._log.info("coverage %s", sorted(bench.cover.counts.items()))
    if bench.targets:
        for name in ["detect_0", "detect_1", "detect_2", "rx_and_mf", "mf_excl",
                     "ev_-48", "ev_15", "negative_best", "masked_over"]:
            assert bench.cover.get(name) > 0, f"{name} not reached"


@cocotb.test()
async def test_mf_edges(dut):
    """f_k equal to each threshold, exponents at both limits, negative
    values and masked pixels."""
    bench = await run_lines(dut, 42, ["random", "flag_all", "random", "flag_none"] * 2,
                            None, [mf_edges])
    dut._log.info("coverage %s", sorted(bench.cover.counts.items()))
    if bench.targets:
        for name in ["thr_edge", "excl_edge", "ev_-48", "ev_15", "negative_best",
                     "masked_over", "rx_and_mf"]:
            assert bench.cover.get(name) > 0, f"{name} not reached"


@cocotb.test()
async def test_mf_ties(dut):
    """Equal values from different exponents go to the lowest target."""
    bench = await run_lines(dut, 43, ["random", "flag_all", "flag_none"] * 2,
                            None, [mf_ties])
    dut._log.info("coverage %s", sorted(bench.cover.counts.items()))
    if bench.targets > 1:
        assert bench.cover.get("tie_across_ev") > 0, "no tie across exponents"
