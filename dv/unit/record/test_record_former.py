# ============================================================================
# test_record_former.py : record former unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rec_model import D_MAX, Line

SEQ_CTX_FIELDS = [
    ("time_tag", 64), ("flag_thr", 48), ("excl_thr", 48), ("restart", 1),
    ("line_num", 32), ("block_num", 16), ("line_in_block", 4),
    ("block_first", 1), ("block_last", 1), ("epoch", 4),
]
SCHED_FIELDS = [("run", 1), ("line_start", 1), ("slot_start", 1),
                ("slot", 12), ("cyc", 10)]
STAT_W = 3  # pix_status_t: masked, uncorr, sat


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


def random_line(rng, pixels, det_bands, lanes, line_num, mode):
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
    bank = (rng.randrange(2), rng.randrange(2), rng.getrandbits(8), rng.getrandbits(8))
    ctx = {"time_tag": rng.getrandbits(64), "flag_thr": flag_thr,
           "excl_thr": excl_thr, "line_num": line_num}
    line = Line(pixels, det_bands, lanes, line_num, ctx["time_tag"], flag_thr,
                excl_thr, *bank, pixel_data=pixel_data)
    return line, ctx, bank


# ============================================================================
# Driver
# ============================================================================
class RecordBench:
    def __init__(self, dut):
        self.dut = dut
        self.pixels = int(dut.PIXELS.value)
        self.det_bands = int(dut.DET_BANDS.value)
        self.lanes = int(dut.LANES.value)
        self.records_seen = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ["i_sched", "i_ctx", "i_lane_d_valid", "i_lane_d",
                     "i_lane_stat", "i_lane_no_stats", "i_lane_pix",
                     "i_active_host", "i_active_stale", "i_active_window",
                     "i_rec_dropped"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    async def run_line(self, rng, line, ctx, bank):
        dut = self.dut
        lanes = self.lanes
        line_num = ctx["line_num"]
        host, stale, window, dropped = bank
        dut.i_ctx.value = pack(SEQ_CTX_FIELDS, **ctx)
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
            # Status is taken in the cycle after the line start only
            if cycle == 1:
                dut.i_active_host.value = host
                dut.i_active_stale.value = stale
                dut.i_active_window.value = window
            else:
                dut.i_active_host.value = 1 - host
                dut.i_active_stale.value = 1 - stale
                dut.i_active_window.value = window ^ 0xFF
            dut.i_rec_dropped.value = dropped if cycle == line.summary_at - 1 else dropped ^ 0x5A
            d_valid = d_word = stat_word = no_stats_word = pix_word = 0
            entry = line.inputs.get(cycle)
            if entry is not None:
                lane, d, sat, uncorr, masked, no_stats, exists = entry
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


async def run_lines(dut, seed, modes):
    bench = RecordBench(dut)
    await bench.start()
    rng = random.Random(seed)
    line_num = rng.getrandbits(20)
    for mode in modes:
        line, ctx, bank = random_line(rng, bench.pixels, bench.det_bands,
                                      bench.lanes, line_num, mode)
        await bench.run_line(rng, line, ctx, bank)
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
