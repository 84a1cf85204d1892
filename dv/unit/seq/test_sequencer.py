# ============================================================================
# test_sequencer.py : schedule, gap rule, block numbering and TMR voting
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ArrayObject
from cocotb.triggers import ClockCycles, RisingEdge

from sched_model import ACC_LAT, INGEST_LAT, Build

START_AFTER_ACC = INGEST_LAT - ACC_LAT
VECTOR_HANDLES = ("LogicArrayObject", "PackedObject")


# ============================================================================
# Reference
# ============================================================================
class LineModel:
    """Context of every accepted line."""

    def __init__(self, block_lines):
        self.block_lines = block_lines
        self.lines = []

    def accept(self, time_tag, restart):
        if not self.lines or restart:
            block, lib = 0, 0
        else:
            prev = self.lines[-1]
            if prev["line_in_block"] == self.block_lines - 1:
                block, lib = (prev["block_num"] + 1) & 0xFFFF, 0
            else:
                block, lib = prev["block_num"], prev["line_in_block"] + 1
        epoch = self.lines[-1]["epoch"] if self.lines else 0
        if restart:
            epoch = (epoch + 1) & 0xF
        ctx = dict(time_tag=time_tag, restart=int(restart),
                   line_num=len(self.lines), block_num=block,
                   line_in_block=lib, block_first=int(lib == 0),
                   block_last=int(lib == self.block_lines - 1), epoch=epoch)
        self.lines.append(ctx)
        return ctx


# ============================================================================
# Harness
# ============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build(int(dut.PIXELS.value), int(dut.DET_BANDS.value),
                           int(dut.LANES.value), int(dut.BLOCK_LINES.value))
        self.model = LineModel(self.build.block_lines)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cycle = 0
        self.accs = []
        self.errors = []
        self.ctx = None
        self.dones = 0
        self.pending = None
        b = self.build
        dut._log.info("SC %d SLOTS %d SCHED_CYCLES %d LINE_MIN %d",
                      b.sc, b.slots, b.sched_cycles, b.line_min)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_line_acc.value = 0
        dut.i_time_tag.value = 0
        dut.i_restart.value = 0
        dut.i_segmented.value = 0
        dut.i_mode_change.value = 0
        dut.i_seg_restart_req.value = 0
        dut.i_seg_restart_seg.value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1

    def expected_gap_ok(self):
        seen = [a for a in self.accs if a < self.cycle]
        if not seen:
            return 1
        return int(self.cycle - (seen[-1] - ACC_LAT) >= self.build.line_min)

    async def step(self, acc=False, restart=False, check=True):
        """Drive one cycle, then check what the design showed in it."""
        dut = self.dut
        dut.i_line_acc.value = int(acc)
        if acc:
            time_tag = self.rng.getrandbits(64)
            dut.i_time_tag.value = time_tag
            dut.i_restart.value = int(restart)
            self.accs.append(self.cycle)
            self.pending = self.model.accept(time_tag, restart)
        else:
            dut.i_time_tag.value = self.rng.getrandbits(64)
            dut.i_restart.value = self.rng.getrandbits(1)
        await RisingEdge(dut.i_clk)
        if check:
            self.check()
        self.cycle += 1

    async def skip(self, cycles):
        """Idle cycles, checked at the last one only."""
        if cycles > 1:
            self.dut.i_line_acc.value = 0
            await ClockCycles(self.dut.i_clk, cycles - 1)
            self.cycle += cycles - 1
        if cycles > 0:
            await self.step()

    def check(self):
        dut = self.dut
        b = self.build
        started = [a + START_AFTER_ACC for a in self.accs
                   if a + START_AFTER_ACC <= self.cycle]
        rel = self.cycle - started[-1] if started else -1
        run, line_start, slot_start, slot, cyc = b.sched_at(rel)
        got = (int(dut.o_run.value), int(dut.o_line_start.value),
               int(dut.o_slot_start.value), int(dut.o_slot.value),
               int(dut.o_cyc.value))
        if got != (run, line_start, slot_start, slot, cyc):
            self.error(f"sched {got}, expected "
                       f"{(run, line_start, slot_start, slot, cyc)}")

        gap_ok = int(dut.o_gap_ok.value)
        if gap_ok != self.expected_gap_ok():
            self.error(f"gap_ok {gap_ok}")

        done = int(dut.o_line_done.value)
        if done != int(rel == b.sched_cycles):
            self.error(f"line_done {done} at schedule cycle {rel}")
        if done:
            self.dones += 1
            if int(dut.o_busy_cycles.value) != b.busy_cycles:
                self.error(f"busy_cycles {int(dut.o_busy_cycles.value)}, "
                           f"expected {b.busy_cycles}")

        if started:
            self.ctx = self.model.lines[len(started) - 1]
        if self.ctx is not None:
            got_ctx = dict(time_tag=int(dut.o_time_tag.value),
                           restart=int(dut.o_restart.value),
                           line_num=int(dut.o_line_num.value),
                           block_num=int(dut.o_block_num.value),
                           line_in_block=int(dut.o_line_in_block.value),
                           block_first=int(dut.o_block_first.value),
                           block_last=int(dut.o_block_last.value),
                           epoch=int(dut.o_epoch.value))
            if got_ctx != self.ctx:
                self.error(f"ctx {got_ctx}, expected {self.ctx}")

        period = int(dut.o_line_period.value)
        seen = [a for a in self.accs if a < self.cycle]
        want = seen[-1] - seen[-2] if len(seen) >= 2 else 0
        if period != want:
            self.error(f"line_period {period}, expected {want}")

    async def line(self, gap, restart=False, full=True):
        """Accept a line gap cycles after the previous line_acc."""
        if self.accs:
            idle = self.accs[-1] + gap - self.cycle
        else:
            idle = gap
        if full:
            for _ in range(idle):
                await self.step()
        else:
            # Check the schedule, then skip to the cycles around the gap
            # boundary (last beat LINE_MIN - 1 and LINE_MIN after).
            tail = min(idle, 4)
            head = min(idle - tail, START_AFTER_ACC + self.build.sched_cycles + 4)
            for _ in range(head):
                await self.step()
            await self.skip(idle - tail - head)
            for _ in range(tail):
                await self.step()
        await self.step(acc=True, restart=restart)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def schedule_exact(dut):
    """Every schedule cycle against the package formulas."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    await bench.line(3)
    await bench.line(b.line_min, full=True)
    await bench.line(b.line_min + 17, full=True)
    for _ in range(START_AFTER_ACC + b.sched_cycles + 8):
        await bench.step()
    assert bench.dones == 3, f"{bench.dones} line_done pulses"
    assert not bench.errors, f"{len(bench.errors)} mismatches"


@cocotb.test()
async def gap_boundary(dut):
    """gap_ok low LINE_MIN - 1 after the last beat, high at LINE_MIN."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    for _ in range(8):
        await bench.step()
    await bench.line(1, full=False)
    await bench.line(b.line_min, full=False)
    await bench.line(b.line_min + 1, full=False)
    last_beat = bench.accs[-1] - ACC_LAT
    await bench.skip(last_beat + b.line_min - 1 - bench.cycle)
    await bench.step()
    assert bench.cycle - 1 == last_beat + b.line_min - 1
    low = int(dut.o_gap_ok.value)
    await bench.step()
    high = int(dut.o_gap_ok.value)
    assert (low, high) == (0, 1), f"gap_ok at LINE_MIN - 1, LINE_MIN: {low}, {high}"
    assert not bench.errors, f"{len(bench.errors)} mismatches"


@cocotb.test()
async def block_numbering(dut):
    """Blocks over several lines with statistics restarts between them."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    count = 2 * b.block_lines + 5
    restarts = {1, b.block_lines + 2, b.block_lines + 3}
    for n in range(count):
        await bench.line(b.line_min if n else 2, restart=(n in restarts),
                         full=False)
    for _ in range(START_AFTER_ACC + b.sched_cycles + 4):
        await bench.step()
    assert len(bench.model.lines) == count
    assert not bench.errors, f"{len(bench.errors)} mismatches"


def is_vector(handle, width):
    return type(handle).__name__ in VECTOR_HANDLES and len(handle) == width


def tmr_copies(tmr, width):
    """Storage of the three copies inside a TMR register."""
    try:
        return [tmr.u_copy_0.q_r, tmr.u_copy_1.q_r, tmr.u_copy_2.q_r]
    except AttributeError:
        pass
    found = []
    for child in tmr:
        name = child._name.split(".")[-1]
        if name.startswith(("i_", "o_")) or name.isupper() or "vote" in name:
            continue
        if is_vector(child, width):
            found.append(child)
        elif isinstance(child, ArrayObject):
            elems = list(child)
            if all(is_vector(e, width) for e in elems):
                found.extend(elems)
    return found


@cocotb.test()
async def tmr_vote(dut):
    """A flipped copy of the schedule and context registers is voted out."""
    bench = Bench(dut)
    await bench.start()
    b = bench.build
    seq = dut.u_sequencer
    await bench.line(2)
    for _ in range(START_AFTER_ACC + b.sc + 3):
        await bench.step()
    flipped = 0
    for tmr in (seq.u_sched_tmr, seq.u_ctx_tmr, seq.u_gap_tmr):
        width = len(tmr.o_q)
        copies = tmr_copies(tmr, width)
        assert len(copies) == 3, f"{tmr._name}: {len(copies)} copies found"
        victim = copies[bench.rng.randrange(len(copies))]
        bit = bench.rng.randrange(width)
        victim.value = int(victim.value) ^ (1 << bit)
        flipped += 1
        await bench.step()
        await bench.step()
        values = {int(c.value) for c in copies}
        assert len(values) == 1, f"{tmr._name}: copies differ after refresh"
    for _ in range(b.sched_cycles):
        await bench.step()
    assert flipped == 3
    assert bench.dones == 1
    assert not bench.errors, f"{len(bench.errors)} mismatches"
