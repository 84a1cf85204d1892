# ============================================================================
# test_ring.py : statistics ring tests by segment with a driven scatter
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from stats_bench import (ADDR_DEAD, ADDR_DIAG_SEL, ADDR_SEG_COUNT, COUNT_W, EDAC_RD_LAT,
                         STATE_ACCUM, STATE_COMPLETE, STATE_DEAD, STATE_FREE, CopyUpsets,
                         StatsBench, entry_rows, window_run)
from stats_model import STAT_W, pack_word, unpack_word

VALUE_MASK = (1 << 40) - 1


def value(block, g, slot, w, n, epoch):
    """Word value of a slot's write, below 2^40 so that window sums stay exact."""
    x = (block * 1000003 + g * 7919 + slot * 104729 + w * 31 + n * 17 + epoch * 65537 + 1)
    return (x * 2654435761) & VALUE_MASK


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class RingBench(StatsBench):
    """The ring alone, with the scatter's accesses driven slot by slot. SLOTS and
    BLOCK_LINES give the slots of each segment in a block."""

    # the ring's window answers in the cycle after the request
    host_wait = 1

    def __init__(self, dut):
        super().__init__(dut)
        self.segmented = False
        self.epoch = 0
        self.line = 0
        self.blocks = {}
        self.read_errors = 0
        self.check_reads = True

    async def start(self):
        await super().start()
        cocotb.start_soon(self.events.run())

    async def table(self):
        return await entry_rows(self.host, self.build, regions=True)

    # ------------------------------------------------------------------------
    # Blocks
    # ------------------------------------------------------------------------
    def block_of_line(self):
        return self.line // self.build.block_lines, self.line % self.build.block_lines

    async def line_start(self, restart=False, segmented=None, seg_restart=0):
        dut = self.dut
        if restart:
            self.line = 0
            self.blocks = {}
            self.epoch += 1
            if segmented is not None:
                self.segmented = segmented
        k, n = self.block_of_line()
        if n == 0:
            slots = {g: self.build.line_slots(self.segmented, g) * self.build.block_lines
                     for g in self.build.active(self.segmented)}
            self.blocks[k] = {"slots": slots, "done": False, "dead": set(),
                              "counts": [0] * self.build.segments, "epoch": self.epoch}
        if seg_restart:
            for blk in self.blocks.values():
                for g in range(self.build.segments):
                    if seg_restart >> g & 1:
                        blk["dead"].add(g)
        dut.i_block_num.value = k
        dut.i_block_first.value = int(n == 0)
        dut.i_restart.value = int(restart)
        dut.i_segmented.value = int(self.segmented)
        dut.i_seg_restart.value = seg_restart
        dut.i_line_start.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_line_start.value = 0
        dut.i_seg_restart.value = 0
        dut.i_restart.value = 0
        await RisingEdge(dut.i_clk)
        return k, n

    def final(self, k, g, w):
        blk = self.blocks[k]
        return [value(k, g, blk["slots"][g] - 1, w, n, blk["epoch"]) for n in range(4)]

    def slot_sel(self, k, g, j):
        """The last slot of every segment writes the entry of END_SEL."""
        left = self.blocks[k]["slots"][g] - j
        return self.build.end_sel if left % 2 == 1 else 1 - self.build.end_sel

    async def scatter_slot(self, k, g, j):
        dut = self.dut
        b = self.build
        epoch = self.blocks[k]["epoch"]
        base = b.base(g)
        sel = self.slot_sel(k, g, j)
        if j > 0:
            expect = [[value(k, g, j - 1, w, n, epoch) for n in range(4)]
                      for w in range(b.ring_words)]
            got = []
            for c in range(b.ring_words + EDAC_RD_LAT):
                if c < b.ring_words:
                    dut.i_scat_rd.value = 1
                    dut.i_scat_rd_sel.value = 1 - sel
                    dut.i_scat_rd_addr.value = base + c
                    dut.i_scat_rd_seg.value = g
                else:
                    dut.i_scat_rd.value = 0
                await RisingEdge(dut.i_clk)
                await ReadOnly()
                if c >= EDAC_RD_LAT - 1 and len(got) < b.ring_words:
                    got.append(unpack_word(int(dut.o_scat_rdata.value), STAT_W))
                    rvalid = int(self.ring.ram_rvalid.value)
                    rerr = int(self.ring.ram_rerr.value)
                    self.read_errors += bin(rvalid & rerr).count("1")
                await FallingEdge(dut.i_clk)
            if self.check_reads:
                for w in range(b.ring_words):
                    assert got[w] == expect[w], f"block {k} segment {g} slot {j} word {w}"
        for w in range(b.ring_words):
            dut.i_scat_wr.value = 1
            dut.i_scat_wr_sel.value = sel
            dut.i_scat_wr_addr.value = base + w
            dut.i_scat_wr_data.value = pack_word(
                [value(k, g, j, w, n, epoch) for n in range(4)], STAT_W)
            await RisingEdge(dut.i_clk)
        dut.i_scat_wr.value = 0
        await RisingEdge(dut.i_clk)

    async def scatter_line(self, k, n):
        for g in self.build.active(self.segmented):
            per_line = self.build.line_slots(self.segmented, g)
            for i in range(per_line):
                await self.scatter_slot(k, g, n * per_line + i)

    async def block_end(self, k):
        dut = self.dut
        b = self.build
        blk = self.blocks[k]
        counts = [0] * b.segments
        for g in b.active(self.segmented):
            counts[g] = self.rng.randrange(1, 1 << 12)
        packed = 0
        for g, c in enumerate(counts):
            packed |= c << (COUNT_W * g)
        dut.i_block_count.value = packed
        dut.i_block_sel.value = b.end_sel
        dut.i_block_done.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_block_done.value = 0
        await ClockCycles(dut.i_clk, 2)
        blk["counts"] = counts
        blk["done"] = True
        if set(b.active(self.segmented)) <= blk["dead"]:
            del self.blocks[k]

    async def run_line(self, restart=False, segmented=None, seg_restart=0, windows=()):
        k, n = await self.line_start(restart, segmented, seg_restart)
        results = {}
        for g in windows:
            results[g] = await self.window_run(g)
        await self.scatter_line(k, n)
        if n == self.build.block_lines - 1:
            await self.block_end(k)
        self.line += 1
        return k, results

    async def run_block(self, restart=False, segmented=None, windows=()):
        results = {}
        k = None
        for n in range(self.build.block_lines):
            k, got = await self.run_line(restart=restart and n == 0, segmented=segmented,
                                         windows=windows if n == 0 else ())
            results.update(got)
        return k, results

    # ------------------------------------------------------------------------
    # Window
    # ------------------------------------------------------------------------
    async def window_run(self, g):
        return await window_run(self.dut, self.build.ring_words, seg=g)

    def live_blocks(self, k, g):
        live = []
        for i in range(self.build.window):
            blk = k - self.build.window + i
            state = self.blocks.get(blk)
            if state is None or not state["done"] or g in state["dead"]:
                continue
            if g not in state["slots"]:
                continue
            live.append((i, blk))
        return live

    def check_window(self, got, k, g):
        b = self.build
        sums = [[0] * 4 for _ in range(b.ring_words)]
        count = mask = 0
        live = self.live_blocks(k, g)
        for i, blk in live:
            mask |= 1 << i
            count += self.blocks[blk]["counts"][g]
            for w in range(b.ring_words):
                for n, v in enumerate(self.final(blk, g, w)):
                    sums[w][n] += v
        where = f"window of segment {g} at block {k}"
        assert got["err"] == 0, f"{where}: unexpected error"
        assert got["mask"] == mask, f"{where}: mask {got['mask']:#x} != {mask:#x}"
        assert got["blocks"] == len(live), f"{where}: blocks {got['blocks']} != {len(live)}"
        assert got["count"] == count, f"{where}: count {got['count']} != {count}"
        for w in range(b.ring_words):
            assert got["words"][w] == sums[w], f"{where}: word {w}"
        return len(live)

    async def check_windows(self, k):
        """A window run of every segment at block k, each against the model."""
        for g in range(self.build.segments):
            self.check_window(await self.window_run(g), k, g)

    async def check_seg_live(self, k):
        b = self.build
        await ClockCycles(self.dut.i_clk, 3)
        await ReadOnly()
        bus = int(self.dut.o_seg_live.value)
        await RisingEdge(self.dut.i_clk)
        for g in range(8):
            got = (bus >> (4 * g)) & 0xF
            expect = 0
            if g in b.active(self.segmented):
                expect = len(self.live_blocks(k, g))
            assert got == expect, f"LIVE_BLOCKS of segment {g} at block {k}: {got} != {expect}"

    async def check_table(self):
        """Complete entries against the model: counts and dead flags by segment."""
        b = self.build
        rows = await self.table()
        held = {}
        for e, row in enumerate(rows):
            if row["state"] in (STATE_COMPLETE, STATE_DEAD):
                blk = self.blocks[row["block"]]
                assert row["block"] not in held, "block held twice"
                held[row["block"]] = e
                dead = sum(1 << g for g in blk["dead"])
                assert row["dead"] == dead, f"entry {e} dead {row['dead']:#x} != {dead:#x}"
                assert row["counts"] == blk["counts"], f"entry {e} counts {row['counts']}"
                all_dead = set(b.active(self.segmented)) <= blk["dead"]
                assert (row["state"] == STATE_DEAD) == all_dead, f"entry {e} state"
        return rows, held

    async def check_regions(self, entry, k, words_per_region=None):
        """Diagnostic reads of every active region of a complete entry."""
        b = self.build
        for g in b.active(self.segmented):
            words = range(b.ring_words) if words_per_region is None else words_per_region
            for w in words:
                err, got = await self.diag_read(entry, b.base(g) + w)
                assert err == 0
                assert unpack_word(got, STAT_W) == self.final(k, g, w), \
                    f"entry {entry} block {k} segment {g} word {w}"

    def sweep_cycles(self):
        b = self.build
        return 2 * ((b.segments + 1) * b.ring_words + b.bands)


async def segmented_start(bench, blocks):
    """Restart into the segmented mode and fill the window."""
    for blk in range(blocks):
        await bench.run_block(restart=(blk == 0), segmented=True)


async def segmented_table(bench, blocks):
    """segmented_start, then the entry table checked against the model."""
    await segmented_start(bench, blocks)
    return await bench.check_table()


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_regions_and_windows(dut):
    """Every region written at its base, read back, and summed by segment."""
    bench = await RingBench.started(dut)
    b = bench.build
    segs = list(range(b.segments))
    for blk in range(b.window + 2):
        k, results = await bench.run_block(restart=(blk == 0), segmented=True, windows=segs)
        assert k == blk
        for g in segs:
            bench.check_window(results[g], k, g)
        await bench.check_seg_live(k)
        rows, held = await bench.check_table()
        assert sorted(held) == list(range(max(0, blk - b.window), blk + 1)), sorted(held)
        words = None if b.ring_words <= 12 else [0, 1, b.w_words - 1, b.ring_words - 1]
        await bench.check_regions(held[blk], blk, words)
    k = b.window + 2
    await bench.line_start()
    for g in segs:
        assert bench.check_window(await bench.window_run(g), k, g) == b.window
    await bench.check_seg_live(k)
    assert bench.read_errors == 0
    assert not [ev for ev in bench.events if ev["dbl"]], bench.events


@cocotb.test()
async def test_global_mode_counts(dut):
    """In the global mode only region 0 is live and the other counts stay 0."""
    bench = await RingBench.started(dut)
    b = bench.build
    for blk in range(b.window + 1):
        k, results = await bench.run_block(restart=(blk == 0), segmented=False, windows=[0])
        bench.check_window(results[0], k, 0)
        await bench.check_seg_live(k)
        rows, held = await bench.check_table()
        for e in held.values():
            assert rows[e]["counts"][1:] == [0] * (b.segments - 1), rows[e]["counts"]
            assert rows[e]["dead"] == 0


@cocotb.test()
async def test_dead_region_isolation(dut):
    """A bad word kills its own region of the entry; the entry dies with its last region."""
    bench = await RingBench.started(dut)
    b = bench.build
    rows, held = await segmented_table(bench, b.window)
    victim_block = 0
    victim = held[victim_block]
    g = b.segments - 1
    word = b.base(g) + bench.rng.randrange(b.ring_words)
    bench.upset(victim, word)
    await RisingEdge(dut.i_clk)

    # Window of the hit segment: error, then the block leaves that window alone
    k = bench.line // b.block_lines
    await bench.line_start()
    first = await bench.window_run(g)
    swept = [ev for ev in bench.events if ev["entry"] == victim and ev["dbl"] and ev["sweep"]]
    assert first["err"] == 1 or swept, "bad word found neither by the window nor the walker"
    bench.blocks[victim_block]["dead"].add(g)
    bench.check_window(await bench.window_run(g), k, g)
    for h in range(b.segments - 1):
        bench.check_window(await bench.window_run(h), k, h)
    await bench.check_seg_live(k)
    rows, held = await bench.check_table()
    expect_state = STATE_DEAD if b.segments == 1 else STATE_COMPLETE
    assert rows[victim]["state"] == expect_state
    assert rows[victim]["dead"] == 1 << g

    # The remaining regions die by diagnostic reads
    for h in range(b.segments - 1):
        word = b.base(h) + bench.rng.randrange(b.ring_words)
        bench.upset(victim, word)
        err, _ = await bench.diag_read(victim, word)
        assert err == 1
        bench.blocks[victim_block]["dead"].add(h)
        rows, held = await bench.check_table()
        assert rows[victim]["dead"] == sum(1 << x for x in bench.blocks[victim_block]["dead"])
    assert rows[victim]["state"] == STATE_DEAD
    await bench.check_windows(k)


@cocotb.test()
async def test_scatter_read_error(dut):
    """An uncorrectable scatter read loses its segment of the block and nothing else."""
    bench = await RingBench.started(dut)
    b = bench.build
    await segmented_start(bench, b.window)
    g = 1 % b.segments
    k, n = await bench.line_start()
    assert n == 0
    await bench.scatter_line(k, n)
    # the next slot of segment g reads the entry that its first slot wrote
    rows = await bench.table()
    pair = [e for e, r in enumerate(rows) if r["state"] == STATE_ACCUM]
    assert len(pair) == 2
    for e in pair:
        bench.upset(e, b.base(g) + bench.rng.randrange(b.ring_words))
    bench.line += 1
    bench.check_reads = False
    for line in range(1, b.block_lines):
        await bench.line_start()
        await bench.scatter_line(k, line)
        if line == b.block_lines - 1:
            bench.blocks[k]["dead"].add(g)
            await bench.block_end(k)
        bench.line += 1
    bench.check_reads = True
    assert bench.read_errors >= 1, "no uncorrectable scatter read"
    rows, held = await bench.check_table()
    if b.segments == 1:
        assert k not in held, "block kept with its only region dead"
        assert all(rows[e]["state"] == STATE_FREE for e in pair)
    else:
        assert rows[held[k]]["dead"] == 1 << g
        assert rows[held[k]]["state"] == STATE_COMPLETE
    k2 = k + 1
    await bench.line_start()
    for h in range(b.segments):
        bench.check_window(await bench.window_run(h), k2, h)
    await bench.check_seg_live(k2)
    bench.line += 1


@cocotb.test()
async def test_segment_restart(dut):
    """A segment restart kills its region in every entry, the pair and a new pair included."""
    bench = await RingBench.started(dut)
    b = bench.build
    await segmented_start(bench, b.window + 1)
    g = b.segments - 1
    mask = 1 << g

    # mid-block: line 1 of a block
    k, _ = await bench.run_line()
    _, results = await bench.run_line(seg_restart=mask, windows=range(b.segments))
    for h in range(b.segments):
        bench.check_window(results[h], k, h)
    rows, held = await bench.check_table()
    for e, row in enumerate(rows):
        if row["state"] != STATE_FREE:
            assert row["dead"] >> g & 1, f"entry {e} region {g} alive after its restart"
    await bench.check_seg_live(k)
    for _ in range(b.block_lines - 2):
        await bench.run_line()

    # at a block start, in the cycle that takes the new pair
    k, results = await bench.run_line(seg_restart=mask, windows=range(b.segments))
    rows = await bench.table()
    pair = [e for e, r in enumerate(rows) if r["state"] == STATE_ACCUM]
    assert len(pair) == 2
    for e in pair:
        assert rows[e]["dead"] == mask, f"new pair entry {e} dead {rows[e]['dead']:#x}"
    for h in range(b.segments):
        bench.check_window(results[h], k, h)
    for _ in range(b.block_lines - 1):
        await bench.run_line()
    await bench.check_table()

    # the region refills with new blocks
    for _ in range(b.window + 1):
        k, results = await bench.run_block(windows=range(b.segments))
        for h in range(b.segments):
            bench.check_window(results[h], k, h)
        await bench.check_table()
    assert bench.check_window(results[g], k, g) == b.window


@cocotb.test()
async def test_walker_range(dut):
    """The walker stays in region 0 in the global mode and sweeps every region otherwise."""
    bench = await RingBench.started(dut)
    b = bench.build
    for blk in range(b.window + 1):
        await bench.run_block(restart=(blk == 0), segmented=False)
    rows, held = await bench.check_table()
    complete = list(held.values())

    # never-written regions with bad words stay silent over many sweeps
    if b.segments > 1:
        for e in complete:
            for g in range(1, b.segments):
                bench.upset(e, b.base(g) + bench.rng.randrange(b.ring_words))
                bench.upset(e, b.base(g) + b.ring_words - 1, bits=1)
    bench.events.clear()
    await ClockCycles(dut.i_clk, 10 * (2 * b.ring_words + b.bands))
    assert bench.events == [], f"events outside region 0: {bench.events[:4]}"
    rows2, _ = await bench.check_table()
    assert [r["state"] for r in rows2] == [r["state"] for r in rows]

    # region 0 is swept: a corrected word in its last word is found
    e = complete[0]
    bench.upset(e, b.ring_words - 1, bits=1)
    await ClockCycles(dut.i_clk, 2 * (2 * b.ring_words + b.bands))
    assert [(ev["entry"], ev["word"], ev["sweep"], ev["dbl"]) for ev in bench.events] == \
        [(e, b.ring_words - 1, 1, 0)], bench.events

    # segmented mode: every region of a complete entry is swept
    rows, held = await segmented_table(bench, b.window + 1)
    e = held[b.window]
    bench.events.clear()
    words = [b.base(g) + w for g in range(b.segments) for w in (0, b.ring_words - 1)]
    for word in words:
        bench.upset(e, word, bits=1)
    await ClockCycles(dut.i_clk, bench.sweep_cycles())
    found = sorted(ev["word"] for ev in bench.events if ev["entry"] == e and ev["sweep"])
    assert found == sorted(set(words)), f"sweep found {found}, planted {sorted(set(words))}"

    # a walker double in region g kills region g alone
    g = b.segments - 1
    word = b.base(g) + bench.rng.randrange(b.ring_words)
    bench.events.clear()
    bench.upset(e, word)
    await ClockCycles(dut.i_clk, bench.sweep_cycles())
    dbl = [ev for ev in bench.events if ev["dbl"]]
    assert [(ev["entry"], ev["word"], ev["sweep"]) for ev in dbl] == [(e, word, 1)], dbl
    bench.blocks[b.window]["dead"].add(g)
    rows, held = await bench.check_table()
    assert rows[e]["dead"] == 1 << g
    k, n = await bench.line_start()
    await bench.check_windows(k)


@cocotb.test()
async def test_diag_window(dut):
    """Diagnostic reads of every region and count, and refused selects."""
    bench = await RingBench.started(dut)
    b = bench.build
    rows, held = await segmented_table(bench, b.window + 1)
    for k, e in held.items():
        words = None if b.ring_words <= 12 else [0, b.ring_words // 2, b.ring_words - 1]
        await bench.check_regions(e, k, words)

    # refused selects leave the select as it was and start no read
    err, sel = await bench.host(ADDR_DIAG_SEL)
    assert err == 0
    for wdata in ((b.entry_words << 16) | 0, ((b.entry_words + 1) << 16) | 1,
                  b.entries, 15, (0x1FFF << 16)):
        err, _ = await bench.host(ADDR_DIAG_SEL, 1, wdata)
        assert err == 1, f"select {wdata:#x} accepted"
        err, now = await bench.host(ADDR_DIAG_SEL)
        assert err == 0 and now == sel, f"select changed to {now:#x} by {wdata:#x}"
    last = ((b.entry_words - 1) << 16) | (b.entries - 1)
    err, _ = await bench.host(ADDR_DIAG_SEL, 1, last)
    assert err == 0
    err, now = await bench.host(ADDR_DIAG_SEL)
    assert now == last

    # counts and dead flags beyond the build are refused
    for addr in [ADDR_DEAD + 4 * b.entries, ADDR_SEG_COUNT + 32 * b.entries]:
        err, _ = await bench.host(addr)
        assert err == 1, f"read of 0x{addr:03x} accepted"
    if b.segments < 8:
        err, _ = await bench.host(ADDR_SEG_COUNT + 4 * b.segments)
        assert err == 1
    for e in range(b.entries):
        for g in range(b.segments):
            err, _ = await bench.host(ADDR_SEG_COUNT + 32 * e + 4 * g)
            assert err == 0


@cocotb.test()
async def test_diag_select_in_flight(dut):
    """A select written while a diagnostic read is in flight shows only its own word."""
    bench = await RingBench.started(dut)
    b = bench.build
    rows, held = await segmented_table(bench, b.window + 1)
    first, second = list(held.values())[:2]
    last = b.entry_words - 1
    _, want = await bench.diag_read(second, last)
    _, other = await bench.diag_read(second, 0)
    assert other != want, "pick words that differ"
    await bench.diag_read(first, 1)

    # second select right behind the first, done watched every cycle
    host = bench.ring.u_host
    err, _ = await bench.host(ADDR_DIAG_SEL, 1, (1 << 16) | first)
    assert err == 0
    err, _ = await bench.host(ADDR_DIAG_SEL, 1, (last << 16) | second)
    assert err == 0
    seen = 0
    for _ in range(24):
        await ReadOnly()
        if int(host.diag_done_r.value):
            got = int(host.diag_data_r.value)
            assert got == want, f"done with {got:#x}, expected word {last} of entry {second}"
            seen += 1
        await RisingEdge(dut.i_clk)
    assert seen, "second diagnostic read never done"
    err, value = await bench.diag_read(second, last)
    assert value == want


# ----------------------------------------------------------------------------
# Upsets in the triplicated registers of the segments
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_segment_copy_upsets(dut):
    """One flipped copy of a region flag, count, mode, new pair or read region changes nothing."""
    bench = await RingBench.started(dut)
    b = bench.build
    ring = bench.ring
    table = ring.u_table
    registers = [table.u_dead_reg, table.u_mode_reg, table.u_snap_reg, table.u_alloc_reg,
                 table.u_hot_issue_reg,
                 ring.u_read_seg_reg, ring.u_win_base_reg]
    if b.segments > 1:
        registers += [table.g_count[e].g_extra.u_count_reg for e in range(b.entries)]
    upsets = CopyUpsets(dut, bench.rng, registers)
    cocotb.start_soon(upsets.run())
    segs = list(range(b.segments))
    blk = 0
    while blk < b.window + 2 or upsets.flips < len(upsets.targets):
        k, results = await bench.run_block(restart=(blk == 0), segmented=True, windows=segs)
        for g in segs:
            bench.check_window(results[g], k, g)
        await bench.check_table()
        blk += 1
    upsets.running = False
    assert not [ev for ev in bench.events if ev["dbl"]]
    dut._log.info("%d flips over %d bits of the copies", upsets.flips, len(upsets.targets))
    assert upsets.flips >= len(upsets.targets), "some register bits never flipped"


# ----------------------------------------------------------------------------
# Walker reads around a mode change and a block start
# ----------------------------------------------------------------------------
def walker_addr(bench, entry):
    return int(bench.ring.g_entry[entry].u_entry_ram.g_walker.u_walker.addr_r.value)


@cocotb.test()
async def test_walker_after_mode_change(dut):
    """After a change to the global mode the walker reads nothing past region 0."""
    bench = await RingBench.started(dut)
    b = bench.build
    if b.segments == 1:
        dut._log.info("one segment: the walker has no other region to leave")
        return
    await segmented_start(bench, b.window + 1)

    # wait for a walker of a complete entry beyond region 0
    beyond = []
    for _ in range(bench.sweep_cycles()):
        await FallingEdge(dut.i_clk)
        swept = int(bench.ring.sweep_en.value)
        beyond = [e for e in range(b.entries)
                  if swept >> e & 1 and walker_addr(bench, e) >= b.ring_words]
        if beyond:
            break
    assert beyond, "no walker beyond region 0"

    # the restart line stops every walker, and the regions past region 0
    # then hold bad words that the global mode never writes
    k, n = await bench.line_start(restart=True, segmented=False)
    for e in range(b.entries):
        for word in range(b.ring_words, b.entry_words):
            bench.upset(e, word)
    bench.events.clear()

    await bench.scatter_line(k, n)
    if n == b.block_lines - 1:
        await bench.block_end(k)
    bench.line += 1
    for _ in range(b.block_lines - 1):
        await bench.run_line()
    for _ in range(2 * b.entries):
        k, results = await bench.run_block(windows=[0])
        bench.check_window(results[0], k, 0)
        await ClockCycles(dut.i_clk, 2 * (2 * b.ring_words + b.bands))
        await bench.check_table()
    outside = [ev for ev in bench.events if ev["word"] >= b.ring_words]
    assert not outside, f"walker reads outside region 0: {outside[:4]}"


@cocotb.test()
async def test_walker_double_in_freed_entry(dut):
    """A walker double in an entry that the block start frees leaves the new block alone."""
    bench = await RingBench.started(dut)
    b = bench.build
    for segmented in (False, True):
        for blk in range(b.window + 2):
            await bench.run_block(restart=(blk == 0), segmented=segmented)
        rows, held = await bench.check_table()
        k = bench.line // b.block_lines
        leaving = held[k - b.window - 1]

        # the walker reads its current word in the line start cycle
        await FallingEdge(dut.i_clk)
        word = walker_addr(bench, leaving)
        bench.upset(leaving, word)
        bench.events.clear()
        await bench.line_start()
        await ClockCycles(dut.i_clk, 4)
        found = [ev for ev in bench.events if ev["dbl"]]
        assert [(ev["entry"], ev["word"], ev["sweep"]) for ev in found] == \
            [(leaving, word, 1)], found
        rows = await bench.table()
        pair = [e for e, r in enumerate(rows) if r["state"] == STATE_ACCUM]
        assert leaving in pair, f"entry {leaving} not taken by the new pair {pair}"
        mode = "segmented" if segmented else "global"
        for e in pair:
            assert rows[e]["dead"] == 0, \
                f"{mode} mode: new pair entry {e} dead {rows[e]['dead']:#x} after a stale word"
        await bench.scatter_line(k, 0)
        bench.line += 1
        for _ in range(b.block_lines - 1):
            await bench.run_line()
        await bench.check_table()
