# ============================================================================
# test_scatter.py : scatter accumulator tests, global and segmented
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from stats_bench import MAX_SEGMENTS, AccessLog, CopyUpsets, StatsBench, run_schedule
from stats_model import STAT_W, BlockStats, unpack_word


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench(StatsBench):
    def __init__(self, dut):
        super().__init__(dut)
        self.log = AccessLog(dut)
        self.line = 0
        self.segmented = False
        self.stats = []
        self.expect_slots = []
        self.expect_ends = []

    async def start(self):
        await super().start()
        cocotb.start_soon(self.log.run())

    def plan(self, line, slot):
        """(segment, write entry, reads) of a pixel slot in line `line` of its block"""
        b = self.build
        seg, first, length = b.segment_of(slot, self.segmented)
        left = first + length - slot + (b.block_lines - 1 - line) * length
        write = b.end_sel if left % 2 else 1 - b.end_sel
        return seg, write, not (line == 0 and slot == first)

    def random_pixels(self, exclude_rate=0.3):
        b = self.build
        xs = [[self.rng.randrange(1 << 16) for _ in range(b.bands)]
              for _ in range(b.slots * b.lanes)]
        incl = [self.rng.random() >= exclude_rate for _ in range(b.slots * b.lanes)]
        return xs, incl

    def active(self):
        return len(self.build.active(self.segmented))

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
            self.expect_slots.append(self.plan(line, slot))
        for p in range(b.pixels):
            if incl[p]:
                seg = b.segment_of(p // b.lanes, self.segmented)[0]
                self.stats[seg].add(xs[p])
        if last:
            counts = [s.count for s in self.stats] + [0] * (MAX_SEGMENTS - self.active())
            self.expect_ends.append((b.end_sel, counts))

        dut.i_block_first.value = int(first)
        dut.i_block_last.value = int(last)
        dut.i_segmented.value = int(self.segmented)
        await run_schedule(dut, b, self.rng, xs, incl)
        await ClockCycles(dut.i_clk, 4)
        self.line = 0 if last else line + 1
        return last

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
            base = b.base(seg)
            expect = [(write, base + w, None) for w in range(rw)]
            assert run == expect, f"slot {n}, segment {seg}: writes {run[:3]}... " \
                f"differ from {expect[:3]}..."
        for n, (run, (seg, write, _)) in enumerate(zip(reads, read_slots)):
            base = b.base(seg)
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

    def check_block(self):
        """Final entry and traffic since the last check, with the count of slots checked"""
        self.check_final_entry()
        return self.check_traffic()

    def check_final_entry(self):
        """Region g of the final entry holds the exact sums of segment g."""
        b = self.build
        for g, stats in enumerate(self.stats):
            for w, values in enumerate(stats.words()):
                index = b.end_sel * b.entry_words + b.base(g) + w
                got = unpack_word(int(self.dut.g_pair.pair_mem[index].value), STAT_W)
                expect = [v & ((1 << STAT_W) - 1) for v in values]
                assert got == expect, f"segment {g} word {w}: {got} != {expect}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_global_unchanged(dut):
    """Global mode: today's entries, addresses and counts at every SEGMENTS."""
    bench = await Bench.started(dut)
    blocks = 3
    for _ in range(blocks):
        await bench.run_block(segmented=False)
        bench.check_final_entry()
        for _, counts in bench.log.block_ends:
            assert counts[1:] == [0] * (MAX_SEGMENTS - 1), counts
    bench.log.check_global(bench.build, blocks)
    bench.check_traffic()


@cocotb.test()
async def test_segmented_chains(dut):
    """Each segment's chain: region addresses, parity entries, final entry and count."""
    bench = await Bench.started(dut)
    checked = 0
    for _ in range(3):
        await bench.run_block(segmented=True)
        checked += bench.check_block()
    dut._log.info("%d slots checked over %d segments, final entry %d", checked,
                  bench.build.segments, bench.build.end_sel)


@cocotb.test()
async def test_restart_mid_block(dut):
    """A restart line in mid-block starts every segment's chain afresh."""
    bench = await Bench.started(dut)
    b = bench.build
    await bench.run_block(segmented=True)
    for _ in range(b.block_lines - 1):
        await bench.run_line()
    await bench.run_block(restart=True)
    bench.check_block()


@cocotb.test()
async def test_mode_changes(dut):
    """Segmented, global and segmented blocks in turn; idle segments count 0."""
    bench = await Bench.started(dut)
    for segmented in (True, False, True, False):
        await bench.run_block(segmented=segmented)
        bench.check_block()


@cocotb.test()
async def test_segmented_copy_upsets(dut):
    """One flipped copy of a scatter register misdirects no segmented write."""
    bench = await Bench.started(dut)
    accum = bench.accum
    names = ("u_line_pos_reg", "u_slot_seg_reg", "u_counter_reg", "u_ctl_reg",
             "u_block_end_reg")
    upsets = CopyUpsets(dut, bench.rng, [getattr(accum, n) for n in names])
    cocotb.start_soon(upsets.run())
    checked = 0
    while upsets.flips < len(upsets.targets):
        await bench.run_block(segmented=True)
        checked += bench.check_block()
    upsets.running = False
    dut._log.info("%d flips over %d copy bits, %d slots checked", upsets.flips,
                  len(upsets.targets), checked)
