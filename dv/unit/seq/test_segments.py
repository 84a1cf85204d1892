# ============================================================================
# test_segments.py : segment schedule, run slots, window fill and restarts
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from sched_model import ACC_LAT, INGEST_LAT, Build, seg_first_slot, seg_slots

START_AFTER_ACC = INGEST_LAT - ACC_LAT


# ============================================================================
# Reference
# ============================================================================
class SegModel:
    """Segment layout of one mode: first slot and length of every segment."""

    def __init__(self, slots, segments):
        self.first = [seg_first_slot(slots, segments, g) for g in range(segments)]
        self.length = [seg_slots(slots, segments, g) for g in range(segments)]
        self.owner = []
        for g, count in enumerate(self.length):
            self.owner += [g] * count

    def slot(self, s, lines_after):
        """(segment, first, last, odd) of pixel slot s."""
        g = self.owner[s]
        end = self.first[g] + self.length[g]
        left = end - s + lines_after * self.length[g]
        return g, int(s == self.first[g]), int(s == end - 1), left % 2


class Line:
    def __init__(self, acc, restart, segmented, mode_change):
        self.acc = acc
        self.start = acc + START_AFTER_ACC
        self.restart = restart
        self.segmented = segmented
        self.mode_change = mode_change


# ============================================================================
# Harness
# ============================================================================
# Cycle n is the clock period that the n-th rising edge after reset opens,
# sampled at its falling edge, where the bench counter o_cycle reads n.
class SegBench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build(int(dut.PIXELS.value), int(dut.DET_BANDS.value),
                           int(dut.LANES.value), int(dut.BLOCK_LINES.value))
        self.segments = int(dut.SEGMENTS.value)
        self.window = int(dut.WINDOW_BLOCKS.value)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.lines = []
        self.requests = []
        self.runs = []
        self.starts = {}
        self.slot_samples = []
        self.errors = []
        b = self.build
        self.modes = {0: SegModel(b.slots, 1), 1: SegModel(b.slots, self.segments)}
        # Offsets from a line start sampled by the monitor: the first and
        # last cycle of every slot and every run slot start
        offsets = set()
        for q in range(b.sched_cycles // b.sc + 1):
            offsets.update({q * b.sc, q * b.sc + b.sc - 1})
        offsets.update(r * b.factor_cycles for r in range(b.runs_per_line))
        self.offsets = sorted(o for o in offsets if o < b.sched_cycles)
        dut._log.info("SLOTS %d SEGMENTS %d RUNS_PER_LINE %d FACTOR_CYCLES %d LINE_MIN %d",
                      b.slots, self.segments, b.runs_per_line, b.factor_cycles, b.line_min)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_line_acc", "i_time_tag", "i_restart", "i_segmented",
                     "i_mode_change", "i_seg_restart_req", "i_seg_restart_seg"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self.monitor())

    @property
    def cycle(self):
        """Cycle of the last falling edge."""
        return int(self.dut.o_cycle.value)

    # ------------------------------------------------------------------
    # Monitor: every line start, then the sampled offsets of its schedule
    # ------------------------------------------------------------------
    async def monitor(self):
        dut = self.dut
        clk = dut.i_clk
        while True:
            await RisingEdge(dut.o_line_start)
            await FallingEdge(clk)
            start = self.cycle
            self.starts[start] = self.sample_line()
            here = 0
            for offset in self.offsets:
                if offset > here:
                    await ClockCycles(clk, offset - here)
                    await FallingEdge(clk)
                    here = offset
                if int(dut.o_run_start.value):
                    self.runs.append((start + offset, int(dut.o_run_seg.value)))
                self.slot_samples.append((start + offset, int(dut.o_slot.value),
                                          self.sample_slot()))

    def sample_line(self):
        dut = self.dut
        return dict(line_in_block=int(dut.o_line_in_block.value),
                    restart=int(dut.o_restart.value),
                    segmented=int(dut.o_segmented.value),
                    mode_change=int(dut.o_mode_change.value),
                    seg_segmented=int(dut.o_seg_segmented.value),
                    last_seg=int(dut.o_last_seg.value),
                    seg_restart=int(dut.o_seg_restart.value),
                    filled=int(dut.o_filled.value))

    def sample_slot(self):
        dut = self.dut
        return (int(dut.o_seg_segmented.value), int(dut.o_last_seg.value),
                int(dut.o_feed_seg.value), int(dut.o_score_seg.value),
                int(dut.o_scat_seg.value), int(dut.o_scat_first.value),
                int(dut.o_scat_last.value), int(dut.o_scat_odd.value),
                int(dut.o_seg_restart.value), int(dut.o_filled.value))

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------
    async def wait_until(self, cycle):
        """Return at the rising edge that opens cycle `cycle`."""
        clk = self.dut.i_clk
        await FallingEdge(clk)
        if cycle - self.cycle > 3:
            await ClockCycles(clk, cycle - self.cycle - 2)
            await FallingEdge(clk)
        while self.cycle + 1 < cycle:
            await FallingEdge(clk)
        assert self.cycle + 1 == cycle, f"cycle {cycle} already passed"
        await RisingEdge(clk)

    async def line(self, restart=0, segmented=0, mode_change=0, gap=None):
        """Accept a line LINE_MIN (or gap) cycles after the previous one."""
        dut = self.dut
        if gap is None:
            gap = self.build.line_min
        if self.lines:
            at = self.lines[-1].acc + gap
        else:
            await FallingEdge(dut.i_clk)
            at = self.cycle + 3
        await self.wait_until(at)
        dut.i_line_acc.value = 1
        dut.i_time_tag.value = self.rng.getrandbits(64)
        dut.i_restart.value = restart | mode_change
        dut.i_segmented.value = segmented
        dut.i_mode_change.value = mode_change
        self.lines.append(Line(at, restart | mode_change, segmented, mode_change))
        await RisingEdge(dut.i_clk)
        dut.i_line_acc.value = 0
        dut.i_restart.value = self.rng.getrandbits(1)
        dut.i_segmented.value = self.rng.getrandbits(1)
        dut.i_mode_change.value = self.rng.getrandbits(1)

    async def request(self, cycle, seg):
        """Pulse a segment restart request in cycle `cycle`."""
        dut = self.dut
        await self.wait_until(cycle)
        dut.i_seg_restart_req.value = 1
        dut.i_seg_restart_seg.value = seg
        self.requests.append((cycle, seg))
        await RisingEdge(dut.i_clk)
        dut.i_seg_restart_req.value = 0
        dut.i_seg_restart_seg.value = self.rng.randrange(8)

    async def finish(self):
        b = self.build
        last = self.lines[-1].start + max(b.sched_cycles, b.runs_per_line * b.factor_cycles)
        await self.wait_until(last + 4)
        await FallingEdge(self.dut.i_clk)
        self.check()
        counts = (int(self.dut.o_run_count.value), int(self.dut.o_seg_restart_count.value))
        restarts = sum(1 for _, _, _, mask in self.expected_lines if mask)
        if counts != (len(self.runs), restarts):
            self.error(f"run and segment restart counts {counts}, "
                       f"expected {(len(self.runs), restarts)}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # ------------------------------------------------------------------
    # Checks against the segment rules
    # ------------------------------------------------------------------
    def check(self):
        b = self.build
        window = self.window
        fill = [0] * 8
        tainted = [0] * 8
        lib = 0
        engine_blocks = 0
        expected_runs = []
        line_of_start = {}
        prev_start = None
        for n, line in enumerate(self.lines):
            fresh = n == 0 or line.restart
            block_first = fresh or lib == b.block_lines - 1
            lib = 0 if block_first else lib + 1
            segs = self.segments if line.segmented else 1
            active = (1 << segs) - 1
            low = prev_start if prev_start is not None else 0
            mask = 0
            for cycle, seg in self.requests:
                if low <= cycle <= line.start - 1:
                    mask |= 1 << seg
            mask &= (1 << self.segments) - 1
            if fresh or not line.segmented:
                mask = 0
            if fresh:
                fill = [0] * 8
                tainted = [0] * 8
            else:
                for g in range(8):
                    if block_first:
                        fill[g] = 0 if tainted[g] else min(fill[g] + 1, window)
                        tainted[g] = 0
                    if (mask >> g) & 1:
                        fill[g], tainted[g] = 0, 1
            filled = sum(1 << g for g in range(8) if (active >> g) & 1 and fill[g] == window)
            for r in range(b.runs_per_line):
                g = lib * b.runs_per_line + r
                if g < segs and (filled >> g) & 1 and not line.restart:
                    expected_runs.append((line.start + r * b.factor_cycles, g))

            # Release 1.0 engine rule in the global mode
            if not line.segmented:
                base = 0 if line.restart else engine_blocks
                old_run = block_first and not line.restart and base >= window
                new_run = any(c == line.start for c, _ in expected_runs)
                if old_run != new_run:
                    self.error(f"line {n}: global run {new_run}, release 1.0 rule {old_run}")
                if block_first and base < window:
                    base += 1
                engine_blocks = base
            else:
                engine_blocks = 0

            got = self.starts.get(line.start)
            want = dict(line_in_block=lib, restart=line.restart, segmented=line.segmented,
                        mode_change=line.mode_change, seg_segmented=line.segmented,
                        last_seg=segs - 1, seg_restart=mask, filled=filled)
            if got != want:
                self.error(f"line {n} at {line.start}: {got}, expected {want}")
            line_of_start[line.start] = (line, lib, filled, mask)
            prev_start = line.start
        self.expected_lines = list(line_of_start.values())

        if self.runs != expected_runs:
            self.error(f"runs {self.runs}, expected {expected_runs}")

        # Slot fields, at the first and last cycle of every slot
        starts = sorted(line_of_start)
        checked = 0
        for cycle, q, fields in self.slot_samples:
            start = max(s for s in starts if s <= cycle)
            line, lib, filled, mask = line_of_start[start]
            model = self.modes[line.segmented]
            lines_after = b.block_lines - 1 - lib
            (segmented, last_seg, feed, score, scat, first, last, odd,
             restart_mask, filled_now) = fields
            want = [(segmented, line.segmented), (last_seg, len(model.length) - 1),
                    (filled_now, filled), (restart_mask, mask if cycle == start else 0)]
            if q < b.slots:
                want.append((feed, model.slot(q, lines_after)[0]))
            if 1 <= q <= b.slots:
                want.append((score, model.slot(q - 1, lines_after)[0]))
            if 2 <= q <= b.slots + 1:
                want.append(((scat, first, last, odd), model.slot(q - 2, lines_after)))
            for have, expect in want:
                if have != expect:
                    self.error(f"cycle {cycle} slot {q}: {have}, expected {expect}")
            checked += 1
        self.dut._log.info("%d lines, %d runs, %d slot samples checked",
                           len(self.lines), len(self.runs), checked)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def segment_fields(dut):
    """Slot fields over every line of a block, global then segmented."""
    bench = SegBench(dut)
    await bench.start()
    b = bench.build
    for _ in range(b.block_lines + 1):
        await bench.line()
    await bench.line(segmented=1, mode_change=1)
    for _ in range(b.block_lines + 1):
        await bench.line(segmented=1)
    await bench.line(segmented=0, mode_change=1)
    await bench.line()
    await bench.finish()


@cocotb.test()
async def global_runs(dut):
    """One run at the first line of every block from WINDOW_BLOCKS on."""
    bench = SegBench(dut)
    await bench.start()
    b = bench.build
    count = (bench.window + 4) * b.block_lines
    for n in range(count):
        await bench.line(restart=int(n == b.block_lines + 1))
    await bench.finish()
    assert bench.runs, "no run started"


@cocotb.test()
async def runs_and_restarts(dut):
    """Window fill, segment restarts mid-block and before a block start."""
    bench = SegBench(dut)
    await bench.start()
    b = bench.build
    top = bench.segments - 1
    await bench.line(segmented=1, mode_change=1)
    for _ in range((bench.window + 1) * b.block_lines - 1):
        await bench.line(segmented=1)

    # Mid-block: two segments in one line, one of them twice
    await bench.line(segmented=1)
    here = bench.lines[-1].start
    await bench.request(here + 5, top)
    await bench.request(here + 9, 0)
    await bench.request(here + 40, top)
    while len(bench.lines) % b.block_lines != b.block_lines - 1:
        await bench.line(segmented=1)

    # In the last line of a block, so the restart meets the block start
    await bench.line(segmented=1)
    await bench.request(bench.lines[-1].start + 3, min(1, top))
    for _ in range((bench.window + 1) * b.block_lines):
        await bench.line(segmented=1)

    # In the start cycle of the next line, and one dropped by a restart line
    nxt = bench.lines[-1].acc + b.line_min + START_AFTER_ACC
    late = cocotb.start_soon(bench.request(nxt - 1, top))
    await bench.line(segmented=1)
    await late
    await bench.request(bench.lines[-1].start + 2, 0)
    await bench.line(segmented=1, restart=1)
    for _ in range((bench.window + 1) * b.block_lines):
        await bench.line(segmented=1)
    await bench.finish()
    assert any(g == top for _, g in bench.runs), "the last segment never ran"


@cocotb.test()
async def short_resets(dut):
    """Resets of one and two cycles in a filled window, at random cycles of a line."""
    bench = SegBench(dut)
    await bench.start()
    b = bench.build
    await bench.line(segmented=1, mode_change=1)
    for cycles in (1, 2, 1, 2):
        for _ in range((bench.window + 1) * b.block_lines - 1):
            await bench.line(segmented=1)
        await FallingEdge(dut.i_clk)
        assert int(dut.o_filled.value) != 0, "window never filled"

        # The reset lands anywhere from the line start to the end of its runs
        span = max(b.sched_cycles, b.runs_per_line * b.factor_cycles)
        await bench.wait_until(bench.lines[-1].start + bench.rng.randrange(span))
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, cycles)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)
        assert int(dut.o_filled.value) == 0, "window still filled after the reset"

        # The next line starts its schedule at the fixed latency
        bench.lines = []
        await bench.line(segmented=1, mode_change=1)
        for delay in range(START_AFTER_ACC + 2):
            await FallingEdge(dut.i_clk)
            if int(dut.o_line_start.value):
                break
        assert delay == START_AFTER_ACC - 1, f"line start {delay + 1} cycles after the accept"
