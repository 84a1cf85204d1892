# ============================================================================
# test_stats.py : scatter accumulator and statistics ring tests
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from stats_bench import (COUNT_W, HELD_WORDS, RING_CODE_W, STATE_ACCUM, STATE_COMPLETE,
                         STATE_DEAD, STATE_FREE, AccessLog, CopyUpsets, StatsBench, entry_rows,
                         run_schedule, window_run)
from stats_model import STAT_W, BlockStats, unpack_word


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench(StatsBench):
    def __init__(self, dut):
        super().__init__(dut)
        self.epoch_line = 0
        self.blocks = {}
        self.dead_blocks = set()

    async def start(self):
        await super().start()
        cocotb.start_soon(self.events.run())

    async def table(self):
        return await entry_rows(self.host, self.build)

    # ------------------------------------------------------------------------
    # Lines
    # ------------------------------------------------------------------------
    def line_ctx(self, restart=False):
        if restart:
            self.epoch_line = 0
            self.blocks = {}
            self.dead_blocks = set()
        bl = self.build.block_lines
        n = self.epoch_line
        return {"block": n // bl, "first": n % bl == 0, "last": n % bl == bl - 1,
                "restart": restart}

    def random_pixels(self, exclude_rate=0.25, big=False):
        b = self.build
        xs, incl = [], []
        for _ in range(b.slots * b.lanes):
            if big:
                xs.append([self.rng.choice((0xFFFF, self.rng.randrange(1 << 16)))
                           for _ in range(b.bands)])
            else:
                xs.append([self.rng.randrange(1 << 16) for _ in range(b.bands)])
            incl.append(self.rng.random() >= exclude_rate)
        return xs, incl

    async def run_line(self, xs, incl, restart=False, window=None):
        """Drive one line schedule; window is a list that gets the read-out."""
        dut = self.dut
        b = self.build
        ctx = self.line_ctx(restart)
        dut.i_block_num.value = ctx["block"]
        dut.i_block_first.value = int(ctx["first"])
        dut.i_block_last.value = int(ctx["last"])
        dut.i_restart.value = int(ctx["restart"])

        if ctx["first"]:
            self.blocks[ctx["block"]] = BlockStats(b)
        stats = self.blocks[ctx["block"]]
        for p in range(b.pixels):
            if incl[p]:
                stats.add(xs[p])

        reader = await run_schedule(dut, b, self.rng, xs, incl,
                                    None if window is None else self.window_run(window))
        await RisingEdge(dut.i_clk)
        if reader is not None:
            await reader
        await ClockCycles(dut.i_clk, 4)
        self.epoch_line += 1
        return ctx

    async def run_block(self, window=None, restart=False, big=False):
        ctx = None
        for line in range(self.build.block_lines):
            xs, incl = self.random_pixels(big=big)
            ctx = await self.run_line(xs, incl, restart=restart and line == 0,
                                      window=window if line == 0 else None)
        return ctx

    # ------------------------------------------------------------------------
    # Window
    # ------------------------------------------------------------------------
    async def window_run(self, result, start=True):
        result.append(await window_run(self.dut, self.build.ring_words, start=start))

    def expect_window(self, k):
        b = self.build
        sums = [[0] * 4 for _ in range(b.ring_words)]
        count = mask = blocks = 0
        for i in range(b.window):
            blk = k - b.window + i
            if blk < 0 or blk not in self.blocks or blk in self.dead_blocks:
                continue
            stats = self.blocks[blk]
            mask |= 1 << i
            blocks += 1
            count += stats.count
            for w, vals in enumerate(stats.words()):
                for n in range(4):
                    sums[w][n] += vals[n]
        return sums, count, mask, blocks

    def check_window(self, got, k):
        sums, count, mask, blocks = self.expect_window(k)
        assert got["err"] == 0, "unexpected window error"
        assert got["mask"] == mask, f"mask {got['mask']:#x} != {mask:#x}"
        assert got["blocks"] == blocks, f"blocks {got['blocks']} != {blocks}"
        assert got["count"] == count, f"count {got['count']} != {count}"
        for w in range(self.build.ring_words):
            assert got["words"][w] == sums[w], f"window word {w}: {got['words'][w]} != {sums[w]}"
        return blocks

    async def check_entry(self, entry, block, words=None):
        stats = self.blocks[block]
        expect = stats.words()
        if words is None:
            words = range(self.build.ring_words)
        for w in words:
            err, value = await self.diag_read(entry, w)
            assert err == 0
            assert unpack_word(value, STAT_W) == expect[w], \
                f"entry {entry} block {block} word {w}"

    def sample_words(self):
        b = self.build
        if b.ring_words <= 64:
            return list(range(b.ring_words))
        words = set(self.rng.sample(range(b.ring_words), 40))
        words |= {0, b.w_words - 1} | set(range(b.w_words, b.ring_words))
        return sorted(words)

    async def check_table(self):
        rows = await self.table()
        complete = {}
        for e, row in enumerate(rows):
            if row["state"] == STATE_COMPLETE:
                assert row["block"] not in complete, "block held twice"
                complete[row["block"]] = e
                assert row["count"] == self.blocks[row["block"]].count, \
                    f"entry {e} count {row['count']}"
        return rows, complete

    async def fill_window(self):
        """Blocks 0 to WINDOW_BLOCKS - 1, with the entry of each"""
        for _ in range(self.build.window):
            await self.run_block()
        _, complete = await self.check_table()
        return complete

    async def pick_bad_word(self):
        """Block 0 of a full window, its entry and a word of it to upset"""
        block = 0
        entry = (await self.fill_window())[block]
        return block, entry, self.rng.randrange(self.build.ring_words)

    async def reuse(self, entry):
        """Blocks until the entry is freed, taken by a new block and complete again."""
        for _ in range(4 * self.build.entries):
            await self.run_block()
            rows = await self.table()
            if rows[entry]["state"] == STATE_COMPLETE:
                return
        raise AssertionError(f"entry {entry} never complete again")

    async def run_checked_block(self, blk, big=False):
        """Block blk with a window read in its first line, then its entry and the ring."""
        window = []
        ctx = await self.run_block(window=window, big=big)
        assert ctx["block"] == blk
        self.check_window(window[0], blk)
        rows, complete = await self.check_table()
        assert blk in complete, f"block {blk} not complete"
        await self.check_entry(complete[blk], blk, self.sample_words())
        held = sorted(complete)
        assert held == list(range(max(0, blk - self.build.window), blk + 1)), held


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_blocks_and_window(dut):
    """Random blocks with exclusions; entries and windows against exact sums."""
    bench = await Bench.started(dut)
    b = bench.build
    for blk in range(b.window + 3):
        await bench.run_checked_block(blk, big=(blk == 1))
    nxt = bench.epoch_line // b.block_lines
    window = []
    dut.i_block_num.value = nxt
    await RisingEdge(dut.i_clk)
    await bench.window_run(window)
    assert bench.check_window(window[0], nxt) == b.window


@cocotb.test()
async def test_restart_discards_block(dut):
    """A restart mid-block discards the open block and empties the ring."""
    bench = await Bench.started(dut)
    b = bench.build
    for _ in range(2):
        await bench.run_block()
    xs, incl = bench.random_pixels()
    await bench.run_line(xs, incl)
    rows = await bench.table()
    old_epoch = rows[0]["epoch"]
    assert sum(r["state"] == STATE_ACCUM for r in rows) == 2

    xs, incl = bench.random_pixels()
    ctx = await bench.run_line(xs, incl, restart=True)
    assert ctx["block"] == 0 and ctx["first"]
    rows = await bench.table()
    assert sum(r["state"] == STATE_COMPLETE for r in rows) == 0
    accum = [r for r in rows if r["state"] == STATE_ACCUM]
    assert len(accum) == 2 and all(r["block"] == 0 for r in accum)
    assert all(r["epoch"] == (old_epoch + 1) % 16 for r in accum)
    for line in range(1, b.block_lines):
        xs, incl = bench.random_pixels()
        await bench.run_line(xs, incl)
    for blk in range(1, b.window + 1):
        window = []
        await bench.run_block(window=window)
        bench.check_window(window[0], blk)
    rows, complete = await bench.check_table()
    assert sorted(complete) == list(range(0, b.window + 1))
    for blk, e in complete.items():
        await bench.check_entry(e, blk, bench.sample_words()[:8])


@cocotb.test()
async def test_double_flip_drops_entry(dut):
    """An uncorrectable word in a complete entry drops it from the window."""
    bench = await Bench.started(dut)
    b = bench.build
    victim_block, victim, word = await bench.pick_bad_word()
    bench.upset(victim, word)
    await RisingEdge(dut.i_clk)

    k = bench.epoch_line // b.block_lines
    dut.i_block_num.value = k
    first = []
    await bench.window_run(first)
    second = []
    await bench.window_run(second)
    bench.dead_blocks.add(victim_block)
    bench.check_window(second[0], k)
    rows = await bench.table()
    assert rows[victim]["state"] == STATE_DEAD
    assert bench.events.doubles()[victim] >= 1

    window = []
    await bench.run_block(window=window)
    bench.check_window(window[0], k)


@cocotb.test()
async def test_single_flip_in_pair(dut):
    """A corrected word in the accumulating pair leaves the block exact."""
    bench = await Bench.started(dut)
    b = bench.build
    xs, incl = bench.random_pixels()
    await bench.run_line(xs, incl)
    rows = await bench.table()
    pair = [e for e, r in enumerate(rows) if r["state"] == STATE_ACCUM]
    assert len(pair) == 2

    for e in pair:
        word = bench.rng.randrange(b.ring_words)
        bench.flip(e, word, [bench.rng.randrange(RING_CODE_W)])
    await RisingEdge(dut.i_clk)

    for line in range(1, b.block_lines):
        xs, incl = bench.random_pixels()
        await bench.run_line(xs, incl)
    assert sum(bench.events.doubles()) == 0
    assert sum(bench.events.singles()[e] for e in pair) >= 1
    rows, complete = await bench.check_table()
    await bench.check_entry(complete[0], 0)


@cocotb.test()
async def test_bad_word_counted_once(dut):
    """An uncorrectable ring word is reported once by every reader, and again after reuse."""
    bench = await Bench.started(dut)
    b = bench.build
    victim_block, victim, word = await bench.pick_bad_word()

    # Walker sweeps, two window runs and two diagnostic reads
    bench.upset(victim, word)
    await ClockCycles(dut.i_clk, 4 * (2 * b.ring_words + b.bands))
    dut.i_block_num.value = bench.epoch_line // b.block_lines
    for _ in range(2):
        result = []
        await bench.window_run(result)
    for _ in range(2):
        err, _ = await bench.diag_read(victim, word)
        assert err == 1, "diagnostic read of the bad word without an error"
    bench.dead_blocks.add(victim_block)
    rows = await bench.table()
    assert rows[victim]["state"] == STATE_DEAD
    reports = bench.events.doubles()[victim]
    assert reports == 1, f"{reports} reports of one bad word"

    # The entry is freed, taken by a new block and rewritten by the scatter
    await bench.reuse(victim)
    assert bench.events.doubles()[victim] == 1
    bench.upset(victim, word)
    await ClockCycles(dut.i_clk, 4 * (2 * b.ring_words + b.bands))
    rows = await bench.table()
    assert rows[victim]["state"] == STATE_DEAD
    reports = bench.events.doubles()[victim]
    assert reports == 2, f"{reports - 1} reports after reuse"


# ----------------------------------------------------------------------------
# Upsets in the ring's triplicated registers
# ----------------------------------------------------------------------------
RING_TMR = ("u_window_reg", "u_scat_rd_reg", "u_snap_reg", "u_pair_reg", "u_pair_hot_reg",
            "u_hot_issue_reg", "u_epoch_reg")


@cocotb.test()
async def test_ring_copy_upsets(dut):
    """One flipped copy of a ring register every second cycle changes no entry or window."""
    bench = await Bench.started(dut)
    b = bench.build
    ring = bench.ring.u_table
    registers = [getattr(ring, name) for name in RING_TMR]
    registers += [ring.g_table[e].u_entry_reg for e in range(b.entries)]
    upsets = CopyUpsets(dut, bench.rng, registers)
    cocotb.start_soon(upsets.run())
    for blk in range(b.window + 2):
        await bench.run_checked_block(blk)
    upsets.running = False
    assert bench.events.doubles() == [0] * b.entries, bench.events.doubles()
    dut._log.info("%d flips over %d bits of the copies", upsets.flips, len(upsets.targets))
    assert upsets.flips >= len(upsets.targets), "some register bits never flipped"


async def dead_entry_with_bad_words(bench, count):
    """A complete entry with count uncorrectable words, killed by its walker."""
    dut = bench.dut
    b = bench.build
    victim = (await bench.fill_window())[0]
    words = sorted(bench.rng.sample(range(b.ring_words), count))
    for word in words:
        bench.upset(victim, word)
    await ClockCycles(dut.i_clk, 2 * (2 * b.ring_words + b.bands))
    bench.dead_blocks.add(0)
    rows = await bench.table()
    assert rows[victim]["state"] == STATE_DEAD
    # the walker can read a further bad word while the entry dies
    seen = bench.events.doubles_by_word(victim)
    assert seen and all(n == 1 and w in words for w, n in seen.items()), \
        f"reports by word {seen} before the entry died, bad words {words}"
    return victim, words


@cocotb.test()
async def test_bad_words_held_together(dut):
    """Two bad words of one entry are each reported once, and again after reuse."""
    bench = await Bench.started(dut)
    b = bench.build
    victim, words = await dead_entry_with_bad_words(bench, 2)
    for word in words + words[::-1] + words:
        err, _ = await bench.diag_read(victim, word)
        assert err == 1, f"diagnostic read of bad word {word} without an error"
    seen = bench.events.doubles_by_word(victim)
    assert seen == {w: 1 for w in words}, f"reports by word {seen}, bad words {words}"

    # The entry is reused and rewritten, and the same two words go bad again
    await bench.reuse(victim)
    assert bench.events.doubles_by_word(victim) == {w: 1 for w in words}
    for word in words:
        bench.flip(victim, word, [0, 1])
    await ClockCycles(dut.i_clk, 2 * (2 * b.ring_words + b.bands))
    for word in words:
        err, _ = await bench.diag_read(victim, word)
        assert err == 1
    seen = bench.events.doubles_by_word(victim)
    assert seen == {w: 2 for w in words}, f"reports by word {seen} after reuse"


@cocotb.test()
async def test_held_table_full(dut):
    """A bad word beyond the held ones is reported on every read, the held ones once."""
    bench = await Bench.started(dut)
    b = bench.build
    if b.ring_words < HELD_WORDS + 1:
        return
    victim, words = await dead_entry_with_bad_words(bench, HELD_WORDS + 1)
    passes = 3
    for _ in range(passes):
        for word in words:
            err, _ = await bench.diag_read(victim, word)
            assert err == 1
    seen = bench.events.doubles_by_word(victim)
    assert sorted(seen) == words, f"reports by word {seen}, bad words {words}"
    assert sorted(seen.values()) == [1] * HELD_WORDS + [passes], \
        f"reports by word {seen}: {HELD_WORDS} held once, one more on each of {passes} passes"


# ----------------------------------------------------------------------------
# Upsets in the scatter's triplicated registers
# ----------------------------------------------------------------------------
SCATTER_TMR = ("u_line_pos_reg", "u_slot_seg_reg", "u_counter_reg", "u_ctl_reg",
               "u_block_end_reg")


@cocotb.test()
async def test_scatter_copy_upsets(dut):
    """One flipped copy of a scatter register every second cycle misdirects no write."""
    bench = await Bench.started(dut)
    b = bench.build
    log = AccessLog(dut)
    cocotb.start_soon(log.run())
    accum = bench.accum
    registers = [getattr(accum, name) for name in SCATTER_TMR]
    upsets = CopyUpsets(dut, bench.rng, registers)
    cocotb.start_soon(upsets.run())
    for blk in range(b.window + 2):
        await bench.run_checked_block(blk)
    upsets.running = False
    log.running = False
    log.check_global(b, b.window + 2)
    assert bench.events.doubles() == [0] * b.entries, bench.events.doubles()
    dut._log.info("%d flips over %d bits of the copies, %d writes checked", upsets.flips,
                  len(upsets.targets), len(log.writes))
    assert upsets.flips >= len(upsets.targets), "some register bits never flipped"


# ----------------------------------------------------------------------------
# Upsets in the scatter's block counts
# ----------------------------------------------------------------------------
def flip_copy(register, copy, mask):
    storage = getattr(register, f"u_copy_{copy}").q_r
    storage.value = int(storage.value) ^ mask


class CountFlips:
    """Flips every bit of one copy of the block counts at three points of each block.

    The points are the cycle after the block's first count load, the load of its
    last slot and the cycle in which the ring takes the counts. Point n of block k
    hits copy (k + n) mod 3, so three blocks hit each copy at each point.
    """

    def __init__(self, bench, register):
        self.bench = bench
        self.register = register
        self.width = len(register.o_q)
        self.loads = bench.build.slots * bench.build.block_lines
        self.hits = {}
        self.running = True

    async def run(self):
        dut = self.bench.dut
        accum = self.bench.accum
        everything = (1 << self.width) - 1
        block = 0
        load = 0
        after_first = False
        while self.running:
            await FallingEdge(dut.i_clk)
            points = []
            if after_first:
                points.append(0)
                after_first = False
            if int(accum.count_load.value):
                if load == 0:
                    after_first = True
                if load == self.loads - 1:
                    points.append(1)
                load += 1
            if int(dut.block_done.value):
                points.append(2)
            for point in points:
                copy = (block + point) % 3
                flip_copy(self.register, copy, everything)
                self.hits[(point, copy)] = self.hits.get((point, copy), 0) + 1
            if 2 in points:
                block += 1
                load = 0


@cocotb.test()
async def test_count_copy_upsets(dut):
    """Flipped copies of the block counts change no count, and all three flipped do."""
    bench = await Bench.started(dut)
    b = bench.build
    log = AccessLog(dut)
    cocotb.start_soon(log.run())
    register = bench.accum.u_count_reg

    # One bit of one copy every second cycle
    upsets = CopyUpsets(dut, bench.rng, [register])
    cocotb.start_soon(upsets.run())
    blk = 0
    while blk < b.window + 2 or upsets.flips < len(upsets.targets):
        await bench.run_checked_block(blk)
        blk += 1
    upsets.running = False
    await ClockCycles(dut.i_clk, 3)

    # Every bit of each copy inside a block, at its last slot and at its end
    flips = CountFlips(bench, register)
    cocotb.start_soon(flips.run())
    for _ in range(3):
        await bench.run_checked_block(blk)
        blk += 1
    flips.running = False
    assert sorted(flips.hits) == [(p, c) for p in range(3) for c in range(3)], flips.hits

    counts = [(sel, c[0]) for sel, c in log.block_ends]
    expect = [(b.end_sel, bench.blocks[k].count) for k in range(blk)]
    assert counts == expect, f"block counts {counts} differ from {expect}"
    assert all(c[1:] == [0] * (len(c) - 1) for _, c in log.block_ends), log.block_ends
    log.check_global(b, blk)
    assert bench.events.doubles() == [0] * b.entries, bench.events.doubles()
    dut._log.info("%d single-bit flips over %d copy bits, then whole copies at %s",
                  upsets.flips, len(upsets.targets), flips.hits)
    assert upsets.flips >= len(upsets.targets), "some copy bits never flipped"

    # Negative control: one count bit in all three copies as the ring takes it
    bit = bench.rng.randrange(COUNT_W)

    async def flip_at_block_end():
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.block_done.value):
                for copy in range(3):
                    flip_copy(register, copy, 1 << bit)
                return

    dut.i_checks_off.value = 1
    cocotb.start_soon(flip_at_block_end())
    await bench.run_block()
    rows = await bench.table()
    held = [e for e, r in enumerate(rows) if r["state"] == STATE_COMPLETE and r["block"] == blk]
    assert len(held) == 1, f"block {blk} held in entries {held}"
    got = rows[held[0]]["count"]
    want = bench.blocks[blk].count
    dut._log.info("count bit %d flipped in all copies: the ring holds %d for %d", bit, got, want)
    assert got == want ^ (1 << bit), f"ring count {got} for block {blk}, count {want}"


# ----------------------------------------------------------------------------
# Short resets
# ----------------------------------------------------------------------------
async def reset_at_read(dut, table, cycles, late):
    """Reset for `cycles` cycles from the cycle after a scatter read.

    The read is one of an entry other than 0, the value that the reset leaves in
    the read-entry pipeline, or any read once late["any"] is set, for builds
    whose scatter reads entry 0 alone.
    """
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(dut.scat_rd.value) and (late["any"] or int(table.scat_rd_entry.value) != 0):
            break
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, cycles)
    dut.i_rst_n.value = 1


async def short_reset_in_scatter(dut, cycles):
    """A reset of `cycles` cycles while a scatter reads the pair, then blocks as after a start.

    The ring's read-entry check compares values two cycles apart, so resets shorter
    than three cycles are the ones that reach across it.
    """
    bench = await Bench.started(dut)
    b = bench.build
    late = {"any": False}
    reset = cocotb.start_soon(reset_at_read(dut, bench.ring.u_table, cycles, late))
    for line in range(3 * b.block_lines):
        late["any"] = line >= 2 * b.block_lines
        xs, incl = bench.random_pixels()
        await bench.run_line(xs, incl)
        if reset.done():
            break
    assert reset.done(), "no scatter read"

    bench.line_ctx(restart=True)
    rows = await bench.table()
    assert all(r["state"] == STATE_FREE for r in rows), [r["state"] for r in rows]
    for blk in range(b.window + 2):
        await bench.run_checked_block(blk)
    assert bench.events.doubles() == [0] * b.entries, bench.events.doubles()


@cocotb.test()
async def test_reset_one_cycle_in_scatter(dut):
    """A one-cycle reset during a scatter leaves the unit as after a start."""
    await short_reset_in_scatter(dut, 1)


@cocotb.test()
async def test_reset_two_cycles_in_scatter(dut):
    """A two-cycle reset during a scatter leaves the unit as after a start."""
    await short_reset_in_scatter(dut, 2)
