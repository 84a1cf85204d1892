# ============================================================================
# test_scatter.py : scatter accumulator tests, global and segmented
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from stats_model import LANE_BASE, EXCL_LAT, STAT_W, BlockStats, Build, unpack_word

COUNT_W = 16
MAX_SEGMENTS = 8


# ----------------------------------------------------------------------------
# Segments
# ----------------------------------------------------------------------------
class Segments:
    """Slot ranges of the segments and the entry each slot writes."""

    def __init__(self, build):
        self.build = build
        self.count = int(os.environ.get("SEGMENTS", "1"))
        slots = build.slots
        self.length = [slots // self.count + (1 if g < slots % self.count else 0)
                       for g in range(self.count)]
        self.first = [sum(self.length[:g]) for g in range(self.count)]
        self.final_sel = (build.block_lines * slots - 1) % 2

    def base(self, seg):
        return seg * self.build.ring_words

    def of_slot(self, slot, segmented):
        if not segmented:
            return 0, 0, self.build.slots
        for g in reversed(range(self.count)):
            if slot >= self.first[g]:
                return g, self.first[g], self.length[g]
        raise AssertionError(slot)

    def plan(self, line, slot, segmented):
        """(segment, write entry, reads) of a pixel slot in line `line` of its block"""
        seg, first, length = self.of_slot(slot, segmented)
        left = first + length - slot + (self.build.block_lines - 1 - line) * length
        write = self.final_sel if left % 2 else 1 - self.final_sel
        return seg, write, not (line == 0 and slot == first)


# ----------------------------------------------------------------------------
# Access log
# ----------------------------------------------------------------------------
class AccessLog:
    """Reads, writes and block ends of the pair, as runs of adjacent cycles."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.block_ends = []
        self.cycle = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.scat_wr.value):
                self.writes.append((self.cycle, int(dut.scat_wr_sel.value),
                                    int(dut.scat_wr_addr.value), None))
            if int(dut.scat_rd.value):
                self.reads.append((self.cycle, int(dut.scat_rd_sel.value),
                                   int(dut.scat_rd_addr.value), int(dut.scat_rd_seg.value)))
            if int(dut.block_done.value):
                value = int(dut.block_count.value)
                counts = [(value >> (COUNT_W * g)) & ((1 << COUNT_W) - 1)
                          for g in range(MAX_SEGMENTS)]
                self.block_ends.append((int(dut.block_sel.value), counts))

    @staticmethod
    def runs(accesses):
        runs = []
        last = None
        for cycle, sel, addr, seg in accesses:
            if last is None or cycle != last + 1:
                runs.append([])
            runs[-1].append((sel, addr, seg))
            last = cycle
        return runs

    def clear(self):
        self.reads.clear()
        self.writes.clear()
        self.block_ends.clear()


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build()
        self.segs = Segments(self.build)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.log = AccessLog(dut)
        self.line = 0
        self.segmented = False
        self.stats = []
        self.expect_slots = []
        self.expect_ends = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 1876, unit="ps").start())
        for name in ("i_line_go", "i_block_first", "i_block_last", "i_segmented",
                     "i_lane_d_valid", "i_lane_pix", "i_lane_x", "i_incl_valid", "i_incl"):
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self.log.run())

    def random_pixels(self, exclude_rate=0.3):
        b = self.build
        xs = [[self.rng.randrange(1 << 16) for _ in range(b.bands)]
              for _ in range(b.slots * b.lanes)]
        incl = [self.rng.random() >= exclude_rate for _ in range(b.slots * b.lanes)]
        return xs, incl

    def active(self):
        return self.segs.count if self.segmented else 1

    # ------------------------------------------------------------------------
    # One line
    # ------------------------------------------------------------------------
    async def run_line(self, restart=False, segmented=None):
        """Drive one line; a restart or a mode change starts a new block."""
        dut = self.dut
        b = self.build
        if segmented is not None and segmented != self.segmented:
            restart = True
            self.segmented = segmented
        if restart:
            self.line = 0
        line = self.line
        first = line == 0
        last = line == b.block_lines - 1
        if first:
            self.stats = [BlockStats(b) for _ in range(self.active())]

        xs, incl = self.random_pixels()
        for slot in range(b.slots):
            seg, write, reads = self.segs.plan(line, slot, self.segmented)
            self.expect_slots.append((seg, write, reads))
        for p in range(b.pixels):
            if incl[p]:
                seg = self.segs.of_slot(p // b.lanes, self.segmented)[0]
                self.stats[seg].add(xs[p])
        if last:
            counts = [s.count for s in self.stats] + [0] * (MAX_SEGMENTS - self.active())
            self.expect_ends.append((self.segs.final_sel, counts))

        dut.i_block_first.value = int(first)
        dut.i_block_last.value = int(last)
        dut.i_segmented.value = int(self.segmented)
        dut.i_line_go.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_line_go.value = 0
        await self.drive_lanes(xs, incl)
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if not int(dut.o_run.value):
                break
        await ClockCycles(dut.i_clk, 4)
        self.line = 0 if last else line + 1
        return last

    async def drive_lanes(self, xs, incl):
        dut = self.dut
        b = self.build
        events = {}
        for q in range(2, b.slots + 2):
            for k in range(b.lanes):
                p = (q - 2) * b.lanes + k
                c = q * b.sc + LANE_BASE + k + b.lane_d_cycle
                events.setdefault(c, []).append(("d", k, p))
                events.setdefault(c + EXCL_LAT, []).append(("i", k, p))
        cycles = sorted(set(events) | {c + 1 for c in events})
        lane_bits = b.bands * 16
        xbus = 0
        now = 0
        for c in cycles:
            await ClockCycles(dut.i_clk, c - now)
            now = c
            d_valid = pix = incl_valid = incl_bits = 0
            for kind, k, p in events.get(c, []):
                exists = p < b.pixels
                if kind == "d":
                    d_valid |= 1 << k
                    pix |= int(exists) << k
                    vec = xs[p] if exists else [self.rng.randrange(1 << 16)
                                                for _ in range(b.bands)]
                    word = 0
                    for j, v in enumerate(vec):
                        word |= v << (16 * j)
                    mask = ((1 << lane_bits) - 1) << (lane_bits * k)
                    xbus = (xbus & ~mask) | (word << (lane_bits * k))
                else:
                    incl_valid |= 1 << k
                    bit = incl[p] if exists else self.rng.random() < 0.5
                    incl_bits |= int(bit) << k
            dut.i_lane_d_valid.value = d_valid
            dut.i_lane_pix.value = pix
            dut.i_lane_x.value = xbus
            dut.i_incl_valid.value = incl_valid
            dut.i_incl.value = incl_bits

    async def run_block(self, segmented=None, restart=False):
        done = await self.run_line(restart=restart, segmented=segmented)
        while not done:
            done = await self.run_line()

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------
    def check_traffic(self):
        """Every slot's reads and writes: entry, region addresses and segment."""
        b = self.build
        rw = b.ring_words
        writes = self.log.runs(self.log.writes)
        reads = self.log.runs(self.log.reads)
        assert len(writes) == len(self.expect_slots), \
            f"{len(writes)} write runs for {len(self.expect_slots)} slots"
        read_slots = [s for s in self.expect_slots if s[2]]
        assert len(reads) == len(read_slots), \
            f"{len(reads)} read runs for {len(read_slots)} slots that read"
        for n, (run, (seg, write, _)) in enumerate(zip(writes, self.expect_slots)):
            base = self.segs.base(seg)
            expect = [(write, base + w, None) for w in range(rw)]
            assert run == expect, f"slot {n}, segment {seg}: writes {run[:3]}... " \
                f"differ from {expect[:3]}..."
        for n, (run, (seg, write, _)) in enumerate(zip(reads, read_slots)):
            base = self.segs.base(seg)
            expect = [(1 - write, base + w, seg) for w in range(rw)]
            assert run == expect, f"read run {n}, segment {seg}: {run[:3]}... " \
                f"differ from {expect[:3]}..."
        assert self.log.block_ends == self.expect_ends, \
            f"block ends {self.log.block_ends} differ from {self.expect_ends}"
        checked = len(writes)
        self.log.clear()
        self.expect_slots.clear()
        self.expect_ends.clear()
        return checked

    def check_final_entry(self):
        """Region g of the final entry holds the exact sums of segment g."""
        b = self.build
        entry_words = self.segs.count * b.ring_words
        for g, stats in enumerate(self.stats):
            for w, values in enumerate(stats.words()):
                index = self.segs.final_sel * entry_words + self.segs.base(g) + w
                got = unpack_word(int(self.dut.pair_mem[index].value), STAT_W)
                expect = [v & ((1 << STAT_W) - 1) for v in values]
                assert got == expect, f"segment {g} word {w}: {got} != {expect}"


def global_traffic_check(bench, blocks):
    """Today's rule: slot n of a block writes entry n mod 2 and reads the other."""
    b = bench.build
    per_block = b.slots * b.block_lines
    writes = bench.log.runs(bench.log.writes)
    assert len(writes) == blocks * per_block, f"{len(writes)} write runs"
    for n, run in enumerate(writes):
        sel = (n % per_block) % 2
        assert run == [(sel, w, None) for w in range(b.ring_words)], f"write run {n}"
    reads = bench.log.runs(bench.log.reads)
    places = [p for p in range(per_block) if p != 0]
    assert len(reads) == blocks * len(places), f"{len(reads)} read runs"
    for n, run in enumerate(reads):
        sel = 1 - places[n % len(places)] % 2
        assert run == [(sel, w, 0) for w in range(b.ring_words)], f"read run {n}"
    end_sel = (per_block - 1) % 2
    assert [sel for sel, _ in bench.log.block_ends] == [end_sel] * blocks


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_global_unchanged(dut):
    """Global mode: today's entries, addresses and counts at every SEGMENTS."""
    bench = Bench(dut)
    await bench.start()
    blocks = 3
    for _ in range(blocks):
        await bench.run_block(segmented=False)
        bench.check_final_entry()
        for _, counts in bench.log.block_ends:
            assert counts[1:] == [0] * (MAX_SEGMENTS - 1), counts
    global_traffic_check(bench, blocks)
    bench.check_traffic()


@cocotb.test()
async def test_segmented_chains(dut):
    """Each segment's chain: region addresses, parity entries, final entry and count."""
    bench = Bench(dut)
    await bench.start()
    checked = 0
    for _ in range(3):
        await bench.run_block(segmented=True)
        bench.check_final_entry()
        checked += bench.check_traffic()
    dut._log.info("%d slots checked over %d segments, final entry %d", checked,
                  bench.segs.count, bench.segs.final_sel)


@cocotb.test()
async def test_restart_mid_block(dut):
    """A restart line in mid-block starts every segment's chain afresh."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    await bench.run_block(segmented=True)
    for _ in range(b.block_lines - 1):
        await bench.run_line()
    await bench.run_block(restart=True)
    bench.check_final_entry()
    bench.check_traffic()


@cocotb.test()
async def test_mode_changes(dut):
    """Segmented, global and segmented blocks in turn; idle segments count 0."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    for segmented in (True, False, True, False):
        await bench.run_line(segmented=segmented)
        for _ in range(b.block_lines - 1):
            await bench.run_line()
        bench.check_final_entry()
        bench.check_traffic()


class CopyUpsets:
    """One bit of one copy flipped every second cycle, every bit in turn."""

    def __init__(self, dut, rng, registers):
        self.dut = dut
        self.targets = []
        for tmr in registers:
            width = len(tmr.o_q)
            for copy in range(3):
                storage = getattr(tmr, f"u_copy_{copy}").q_r
                self.targets += [(storage, bit) for bit in range(width)]
        rng.shuffle(self.targets)
        self.flips = 0
        self.running = True

    async def run(self):
        while self.running:
            await FallingEdge(self.dut.i_clk)
            await FallingEdge(self.dut.i_clk)
            storage, bit = self.targets[self.flips % len(self.targets)]
            storage.value = int(storage.value) ^ (1 << bit)
            self.flips += 1


@cocotb.test()
async def test_segmented_copy_upsets(dut):
    """One flipped copy of a scatter register misdirects no segmented write."""
    bench = Bench(dut)
    await bench.start()
    accum = dut.u_accum
    names = ("u_line_pos_reg", "u_slot_seg_reg", "u_counter_reg", "u_ctl_reg",
             "u_block_end_reg")
    upsets = CopyUpsets(dut, bench.rng, [getattr(accum, n) for n in names])
    cocotb.start_soon(upsets.run())
    checked = 0
    while upsets.flips < len(upsets.targets):
        await bench.run_block(segmented=True)
        bench.check_final_entry()
        checked += bench.check_traffic()
    upsets.running = False
    dut._log.info("%d flips over %d copy bits, %d slots checked", upsets.flips,
                  len(upsets.targets), checked)
