# ============================================================================
# factor_bench.py : factorization engine driver, ring and bank models
# ============================================================================

import math
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, ReadOnly

import factor_model as fm

# ============================================================================
# Constants
# ============================================================================
STAT_LANES  = 4
WIN_W       = 52
WIN_RD_LAT  = 7
WIN_SUM_LAT = 2   # i_win_count and i_win_mask after a snapshot or a death
ERR_DIE_LAT = 3   # a bad word's entry leaves the live set this long after its read
WM_W        = 24
WE_W        = 8
MU_W        = 32
SHIFT_W     = 6
WORK_DATA_W = 32
WORK_CHECK  = 7
MEM_WORK    = 5
SAMPLE_MAX  = 65535
BLOCK_LINES = 2
TAIL        = 24  # cycles watched after a run ends
CLOCK_PS    = 1876
JUNK        = int("a5" * 26, 16)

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


def pack(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def evt_fields(word):
    """edac_evt_t: valid, dbl, lost, sweep, mem[4], inst[4], addr[16], syndrome[10]"""
    return {"valid": (word >> 37) & 1, "dbl": (word >> 36) & 1,
            "lost": (word >> 35) & 1, "sweep": (word >> 34) & 1,
            "mem": (word >> 30) & 0xF, "inst": (word >> 26) & 0xF,
            "addr": (word >> 10) & 0xFFFF, "syndrome": word & 0x3FF}


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def tri_entries(det_bands):
    return det_bands * (det_bands + 1) // 2


def w_words(det_bands):
    return (tri_entries(det_bands) + 3) // 4


def ring_words(det_bands):
    return w_words(det_bands) + det_bands // 4


def work_words(det_bands):
    return 2 * tri_entries(det_bands) + det_bands


def factor_cycles(det_bands):
    return det_bands ** 3 // 3 + 16 * tri_entries(det_bands) + 4096


# Lengths of a pass of steps 1 and 2 and of steps 3, 4 and 5
STEP_CYCLES = {8:  (170, 654, 377, 49),
               12: (298, 1188, 714, 95),
               36: (2140, 11336, 9495, 707),
               64: (6473, 51810, 48359, 2149)}


def run_schedule(det_bands, repeated=False):
    """step start cycles and the run end, counted from the run start"""
    assert det_bands in STEP_CYCLES, f"no step lengths for DET_BANDS {det_bands}"
    p, c, i, o = STEP_CYCLES[det_bands]
    moved = p + 1 if repeated else 0
    return {"step1": 2, "repeat": 3 + p, "step3": 3 + p + moved,
            "step4": 4 + p + c + moved, "step5": 5 + p + c + i + moved,
            "end": 6 + p + c + i + o + moved}


# ============================================================================
# Window entries
# ============================================================================
@dataclass
class Entry:
    count: int
    s: list
    packed: list


def entry_of(pixels):
    """exact block sums; chunks keep the float64 products exact"""
    pixels = np.asarray(pixels, dtype=np.int64)
    count, det_bands = pixels.shape
    s = [int(v) for v in pixels.sum(axis=0)]
    full = np.zeros((det_bands, det_bands), dtype=object)
    for start in range(0, count, 2048):
        chunk = pixels[start:start + 2048].astype(np.float64)
        full += np.rint(chunk.T @ chunk).astype(np.int64).astype(object)
    packed = [int(full[i, j]) for i in range(det_bands) for j in range(i + 1)]
    return Entry(count, s, packed)


def total(entries, det_bands):
    n = sum(e.count for e in entries)
    s = [sum(e.s[i] for e in entries) for i in range(det_bands)]
    packed = [sum(e.packed[k] for e in entries) for k in range(tri_entries(det_bands))]
    return n, s, packed


def gaussian_pixels(rng, det_bands, count, cond, sigma_max=6000.0):
    """integer pixels whose covariance has condition number near cond"""
    basis, _ = np.linalg.qr(rng.standard_normal((det_bands, det_bands)))
    spread = np.logspace(0.0, -math.log10(cond), det_bands)
    cov = (basis * spread) @ basis.T * sigma_max ** 2
    centre = rng.uniform(20000.0, 45000.0, det_bands)
    values = centre + rng.standard_normal((count, det_bands)) @ np.linalg.cholesky(cov).T
    return np.clip(np.rint(values), 0, SAMPLE_MAX).astype(np.int64)


def gain_pixels(rng, det_bands, count, step, noise, gain):
    """band 1 follows band 0 with a large gain; the other bands are independent"""
    u = rng.integers(0, 2, count) * step
    v = rng.integers(0, 2, count) * noise
    rest = rng.integers(20000, 40000, size=(count, det_bands - 2))
    return np.column_stack([u, gain * u + v, rest]).astype(np.int64)


def binary_pixels(rng, det_bands, count):
    return rng.integers(0, 2, size=(count, det_bands), dtype=np.int64) * SAMPLE_MAX


# ============================================================================
# Ring model
# ============================================================================
class Ring:
    """window read-out of the statistics ring, by block age 1 to WINDOW_BLOCKS"""

    def __init__(self, det_bands, window_blocks):
        self.det_bands = det_bands
        self.window_blocks = window_blocks
        self.prepared = {}
        self.regions = None
        self.snap = {}
        self.dead = set()
        self.count = 0
        self.mask = 0
        self.updates = deque()

    def prepare(self, entries):
        """entries: {age: Entry} for the next snapshot"""
        self.prepared = dict(entries)
        self.regions = None
        self.dead = set()

    def live(self):
        return {a: e for a, e in self.snap.items() if a not in self.dead}

    def summary(self):
        live = self.live()
        mask = 0
        for age in live:
            mask |= 1 << (self.window_blocks - age)
        return sum(e.count for e in live.values()), mask

    def prepare_regions(self, regions):
        """regions: {segment: {age: Entry}}, the snapshot takes the run's own"""
        self.regions = {seg: dict(entries) for seg, entries in regions.items()}

    def snapshot(self, cycle, seg=0):
        # A dead entry stays dead, as in the ring, whose snapshot skips it.
        # Regions of other segments have dead flags of their own.
        if self.regions is not None:
            self.prepared = self.regions.get(seg, {})
            self.dead = set()
        self.snap = dict(self.prepared)
        self.updates.append((cycle + WIN_SUM_LAT, self.summary()))

    def kill(self, age, cycle):
        self.dead.add(age)
        self.updates.append((cycle + WIN_SUM_LAT - 1, self.summary()))

    def word(self, addr):
        det_bands = self.det_bands
        lanes = [0] * STAT_LANES
        for e in self.live().values():
            for v in range(STAT_LANES):
                if addr < w_words(det_bands):
                    k = 4 * addr + v
                    lanes[v] += e.packed[k] if k < tri_entries(det_bands) else 0
                else:
                    lanes[v] += e.s[4 * (addr - w_words(det_bands)) + v]
        word = 0
        for v in range(STAT_LANES):
            assert 0 <= lanes[v] < 1 << WIN_W
            word |= lanes[v] << (WIN_W * v)
        return word

    def tick(self, cycle):
        while self.updates and self.updates[0][0] <= cycle:
            _, (self.count, self.mask) = self.updates.popleft()


# ============================================================================
# Run record
# ============================================================================
@dataclass
class Run:
    start: int
    seg: int = 0
    end: int = -1
    reads: int = 0
    w_words: dict = field(default_factory=dict)
    w_writes: int = 0
    mu_words: dict = field(default_factory=dict)
    mu_writes: int = 0
    pulses: dict = field(default_factory=dict)
    done_cycle: int = -1
    done_exp: int = 0
    done_window: int = 0
    seen_running: bool = False
    evts: list = field(default_factory=list)
    causes: list = field(default_factory=list)

    def count(self, name):
        return len(self.pulses.get(name, []))


PULSES = ["o_fact_done", "o_fact_fail", "o_restart_req", "o_seg_restart_req", "o_win_start"]

# o_outcome codes, as the register FACT_STATUS gives them, and the discard
# cause bits of o_fact_cause
OUTCOMES = {1: "good", 2: "low_count", 3: "pivot", 4: "range", 5: "abort",
            6: "discard", 7: "stop", 8: "abandon"}
CAUSE_HOST    = 1
CAUSE_UPLOAD  = 2
CAUSE_PENDING = 4


# ============================================================================
# Bench
# ============================================================================
class FactorBench:
    def __init__(self, dut):
        self.dut = dut
        self.det_bands = int(dut.DET_BANDS.value)
        try:
            self.window_blocks = int(dut.WINDOW_BLOCKS.value)
        except AttributeError:
            self.window_blocks = 8
            dut._log.warning("no WINDOW_BLOCKS parameter, taking 8")
        try:
            self.segments = int(dut.SEGMENTS.value)
        except AttributeError:
            self.segments = 4
            dut._log.warning("no SEGMENTS parameter, taking 4")
        self.tri = tri_entries(self.det_bands)
        self.ring = Ring(self.det_bands, self.window_blocks)
        self.cycle = 0
        self.reads = deque()
        self.err_reads = {}
        self.kill_at = {}
        self.run = None
        self.runs = []
        self.stray = []
        self.evts = []
        self.watchers = []
        self.monitors = []
        self.block = 0
        self.line_num = 0
        self.epoch = 0
        self.load_shift = 6
        self.min_count = 16
        self.sched = 0
        self.ctx = 0
        self.sched_next = None
        self.seg_next = None
        self.seg_driven = False
        self.seg_idle = 0
        self.segmented = False
        self.blocks = 0
        self.start_seg = 0
        self.held_seg = 0
        self.driven_summary = (0, 0)
        self.pending = {}
        self.data_valid = False

    # ------------------------------------------------------------------------
    # Reset and clock
    # ------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        for name in ["i_sched", "i_ctx", "i_seg", "i_host_mode", "i_seg_pending",
                     "i_upload_open", "i_win_valid", "i_win_data", "i_win_err",
                     "i_win_count", "i_win_mask"]:
            getattr(dut, name).value = 0
        dut.i_load_shift.value = self.load_shift
        dut.i_min_count.value = self.min_count
        dut.i_rst_n.value = 0
        await self.reset()

    async def reset(self, cycles=4):
        self.put("i_rst_n", 0)
        await self.step(cycles)
        self.put("i_rst_n", 1)
        self.block = 0
        self.blocks = 0
        self.held_seg = 0
        self.line_num = 0
        self.reads.clear()
        self.err_reads.clear()
        self.kill_at.clear()
        self.ring.count, self.ring.mask = 0, 0
        self.ring.updates.clear()
        if self.run is not None:
            self.run.end = self.cycle
            self.run = None
        self.first_line = True
        await self.step(2)

    # ------------------------------------------------------------------------
    # One cycle: drive, then sample the settled outputs
    # ------------------------------------------------------------------------
    async def step(self, cycles=1):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle
            for name, value in self.pending.items():
                getattr(dut, name).value = value
            self.pending.clear()

            # Line start for this cycle, then back to the running schedule
            if self.sched_next is not None:
                dut.i_sched.value = self.sched_next
                self.sched_next = None
            elif self.sched:
                dut.i_sched.value = pack(SCHED_FIELDS, run=1, cyc=1)
                self.sched = 0

            # Run request for this cycle, then back to the idle segment view
            if self.seg_next is not None:
                dut.i_seg.value = self.seg_next
                self.seg_next = None
                self.seg_driven = True
            elif self.seg_driven:
                dut.i_seg.value = self.seg_idle
                self.seg_driven = False

            # Ring answers and live set
            for age in [a for a, c in self.kill_at.items() if c == cycle]:
                self.ring.kill(age, cycle)
                del self.kill_at[age]
            self.ring.tick(cycle)
            summary = (self.ring.count, self.ring.mask)
            if summary != self.driven_summary:
                dut.i_win_count.value = summary[0]
                dut.i_win_mask.value = summary[1]
                self.driven_summary = summary
            if self.reads and self.reads[0][0] == cycle:
                _, word, err = self.reads.popleft()
                dut.i_win_valid.value = 1
                dut.i_win_data.value = word
                dut.i_win_err.value = int(err)
                self.data_valid = True
            elif self.data_valid:
                # Data between answers is junk, as the ring's adder tree leaves it
                dut.i_win_valid.value = 0
                dut.i_win_err.value = 0
                dut.i_win_data.value = JUNK
                self.data_valid = False

            # Storage upsets are written here, before the read-only phase
            for watcher in list(self.watchers):
                watcher(cycle)

            await ReadOnly()
            self.sample(cycle)

    def sample(self, cycle):
        dut = self.dut
        run = self.run
        if int(dut.i_rst_n.value) == 0:
            return

        if int(dut.o_win_start.value):
            self.ring.snapshot(cycle, int(dut.o_run_seg.value))
            if run is None or run.end >= 0:
                run = Run(start=cycle, seg=self.start_seg)
                self.run = run
                self.runs.append(run)
                self.held_seg = self.start_seg
            run.pulses.setdefault("o_win_start", []).append(cycle)

        if int(dut.o_win_rd.value):
            addr = int(dut.o_win_addr.value)
            assert addr < ring_words(self.det_bands), f"window address {addr}"
            index = run.reads if run is not None else -1
            err = False
            if run is not None and index in self.err_reads and self.ring.live():
                err = True
                age = self.err_reads.pop(index)
                if age not in self.ring.live():
                    age = min(self.ring.live())
                self.kill_at[age] = cycle + ERR_DIE_LAT
            self.reads.append((cycle + WIN_RD_LAT, self.ring.word(addr), err))
            if run is not None:
                run.reads += 1

        target = run if run is not None and (run.end < 0 or cycle <= run.end + TAIL) \
            else None

        # The run segment holds from the start until the next start
        if int(dut.o_run_seg.value) != self.held_seg:
            if target is None:
                self.stray.append((cycle, f"o_run_seg {int(dut.o_run_seg.value)}"))
            else:
                target.pulses.setdefault("o_run_seg moved", []).append(cycle)
        for name in PULSES[:-1]:
            if int(getattr(dut, name).value):
                if target is None:
                    self.stray.append((cycle, name))
                else:
                    target.pulses.setdefault(name, []).append(cycle)
        outcome = int(dut.o_outcome.value)
        cause = int(dut.o_fact_cause.value)
        if outcome:
            name = OUTCOMES.get(outcome, f"code {outcome}")
            if target is None:
                self.stray.append((cycle, name))
            else:
                target.pulses.setdefault(name, []).append(cycle)
                target.causes.append(cause)
        elif cause:
            self.stray.append((cycle, f"cause {cause} without an outcome"))
        if int(dut.o_fact_done.value) and target is not None:
            target.done_cycle = cycle
            target.done_exp = signed(int(dut.o_fact_exp.value), WE_W)
            target.done_window = int(dut.o_fact_window.value)

        if int(dut.o_fact_wr.value):
            addr = int(dut.o_fact_w_addr.value)
            if target is None:
                self.stray.append((cycle, "o_fact_wr"))
            else:
                target.w_words[addr] = int(dut.o_fact_w_data.value)
                target.w_writes += 1
                target.pulses.setdefault("writes", []).append(cycle)
        if int(dut.o_fact_mu_wr.value):
            addr = int(dut.o_fact_mu_addr.value)
            if target is None:
                self.stray.append((cycle, "o_fact_mu_wr"))
            else:
                target.mu_words[addr] = int(dut.o_fact_mu_data.value)
                target.mu_writes += 1
                target.pulses.setdefault("writes", []).append(cycle)

        evt = int(dut.o_evt.value)
        if evt >> 37:
            fields = evt_fields(evt)
            self.evts.append((cycle, fields))
            if target is not None:
                target.evts.append(fields)

        # A run ends when o_running falls; it must rise within a few cycles
        if run is not None and run.end < 0:
            if int(dut.o_running.value):
                run.seen_running = True
            elif run.seen_running or cycle > run.start + 4:
                run.end = cycle

        # Settled outputs, for the tests that compare whole runs
        for monitor in self.monitors:
            monitor(cycle)

    # ------------------------------------------------------------------------
    # Lines and blocks
    # ------------------------------------------------------------------------
    def drive_line(self, block_first, restart=False, line_in_block=0, block_last=False):
        if restart:
            self.epoch = (self.epoch + 1) % 16
        self.ctx = pack(SEQ_CTX_FIELDS, segmented=int(self.segmented), restart=int(restart),
                        line_num=self.line_num, block_num=self.block,
                        line_in_block=line_in_block, block_first=int(block_first),
                        block_last=int(block_last), epoch=self.epoch)
        self.put("i_ctx", self.ctx)
        self.sched_next = pack(SCHED_FIELDS, run=1, line_start=1, slot_start=1)
        self.sched = 1
        self.line_num += 1

        # Global window fill, counted as the sequencer does from reset or the
        # last restart line and saturating at WINDOW_BLOCKS
        if block_first:
            base = 0 if restart else self.blocks
            due = not restart and self.blocks >= self.window_blocks
            self.blocks = min(base + 1, self.window_blocks)
            if due and not self.segmented:
                self.request_run(0)

    def set_mode(self, segmented):
        """segment view of the lines from the next one on"""
        self.segmented = bool(segmented)
        self.seg_idle = pack(SEG_FIELDS, segmented=int(segmented),
                             last_seg=self.segments - 1 if segmented else 0)
        self.put("i_seg", self.seg_idle)

    def request_run(self, seg, segmented=None):
        """i_seg.run_start for segment seg in the next cycle"""
        segmented = self.segmented if segmented is None else segmented
        self.seg_next = pack(SEG_FIELDS, segmented=int(segmented),
                             last_seg=self.segments - 1 if segmented else 0,
                             run_start=1, run_seg=seg)
        self.start_seg = seg

    async def line(self, block_first, restart=False, line_in_block=0, gap=6):
        self.drive_line(block_first, restart, line_in_block,
                        block_last=(line_in_block == BLOCK_LINES - 1))
        await self.step(gap)

    async def rest_of_block(self, gap=6):
        for k in range(1, BLOCK_LINES):
            await self.line(False, line_in_block=k, gap=gap)

    async def block_start(self, restart=False):
        """first line of the next block; a restart line begins block 0"""
        if restart or self.first_line:
            self.block = 0
        else:
            self.block += 1
        self.first_line = False
        self.drive_line(True, restart, 0, block_last=(BLOCK_LINES == 1))
        await self.step(1)

    async def fill(self, restart=False):
        """blocks 0 to WINDOW_BLOCKS - 1, which start no run"""
        first = len(self.runs)
        for k in range(self.window_blocks):
            await self.block_start(restart=restart and k == 0)
            await self.step(4)
            await self.rest_of_block()
        assert len(self.runs) == first, \
            f"run started before block {self.window_blocks}"

    # ------------------------------------------------------------------------
    # One run
    # ------------------------------------------------------------------------
    def set_controls(self, load_shift=None, min_count=None, host_mode=None,
                     pending=None, upload=None):
        if load_shift is not None:
            self.load_shift = load_shift
            self.put("i_load_shift", load_shift)
        if min_count is not None:
            self.min_count = min_count
            self.put("i_min_count", min_count)
        if host_mode is not None:
            self.put("i_host_mode", int(host_mode))
        if pending is not None:
            # True is segment 0, whose flag the global mode reads
            self.put("i_seg_pending", int(pending) & ((1 << 8) - 1))
        if upload is not None:
            self.put("i_upload_open", int(upload))

    def put(self, name, value):
        """input change, applied at the next falling edge"""
        self.pending[name] = value

    async def run_block(self, entries, expect_start=True, limit=None, during=None):
        """first line of the next block with a prepared window; waits for the run"""
        self.ring.prepare(entries)
        before = len(self.runs)
        await self.block_start()
        if not expect_start:
            await self.step(4)
            assert len(self.runs) == before, f"run started at block {self.block}"
            await self.rest_of_block()
            return None
        assert len(self.runs) == before + 1, f"no run start at block {self.block}"
        run = self.runs[-1]
        assert run.start == self.cycle, "o_win_start not in the line start cycle"
        await self.wait_run(run, limit, during)
        await self.rest_of_block()
        return run

    async def wait_run(self, run, limit=None, during=None):
        """steps until the run ends, then TAIL cycles more"""
        limit = limit or factor_cycles(self.det_bands) + 2000
        while run.end < 0 and self.cycle - run.start < limit:
            if during is not None:
                await during(self, run)
                during = None
                continue
            await self.step()
        assert run.end >= 0, f"run still going after {limit} cycles"
        await self.step(TAIL)

    async def run_lines(self, plan, regions, runs_per_line=1, during=None, gap=6):
        """one block in the segmented mode, the runs of plan in its run slots

        Run slot r of a line starts at cycle r x FACTOR_CYCLES of the line.
        regions maps each segment to its window; during(bench, run, seg) is
        awaited once in every run.
        """
        self.ring.prepare_regions(regions)
        lines = max(BLOCK_LINES, -(-len(plan) // runs_per_line))
        if self.first_line:
            self.block = 0
        else:
            self.block += 1
        self.first_line = False
        runs = []
        for k in range(lines):
            self.drive_line(k == 0, line_in_block=k, block_last=(k == lines - 1))
            line_start = self.cycle + 1
            for r, seg in enumerate(plan[k * runs_per_line:(k + 1) * runs_per_line]):
                target = line_start + r * factor_cycles(self.det_bands)
                assert self.cycle < target, f"run slot {r} of line {k} already passed"
                await self.step(target - 1 - self.cycle)
                before = len(self.runs)
                self.request_run(seg)
                await self.step()
                assert len(self.runs) == before + 1, f"no run start for segment {seg}"
                run = self.runs[-1]
                assert run.start == target, f"segment {seg} started in cycle {run.start}"
                hook = None
                if during is not None:
                    async def hook(b, current, seg=seg):
                        await during(b, current, seg)
                await self.wait_run(run, during=hook)
                runs.append(run)
            await self.step(gap)
        return runs

    # ------------------------------------------------------------------------
    # Expected results
    # ------------------------------------------------------------------------
    def expect(self, entries, load_shift=None, min_count=None):
        n, s, packed = total(list(entries.values()), self.det_bands)
        return fm.factorize(n, s, packed, self.det_bands,
                            self.load_shift if load_shift is None else load_shift,
                            self.min_count if min_count is None else min_count)

    def mask_of(self, entries):
        mask = 0
        for age in entries:
            mask |= 1 << (self.window_blocks - age)
        return mask

    def bank_words(self, res):
        words = []
        for w in range(w_words(self.det_bands)):
            word = 0
            for v in range(4):
                k = 4 * w + v
                if k < self.tri:
                    word |= (res.wm[k] & ((1 << WM_W) - 1)) << (WM_W * v)
            words.append(word)
        return words

    def check_ok(self, run, res, mask, repeated=False):
        """bank writes, exponent, window, timing and pulses of a good run"""
        errors = self.check_schedule(run, repeated)
        expect_w = self.bank_words(res)
        missing = [w for w in range(len(expect_w)) if w not in run.w_words]
        if missing:
            errors.append(f"W words never written: {missing[:8]}")
        extra = [w for w in run.w_words if w >= len(expect_w)]
        if extra:
            errors.append(f"W words past the triangle written: {extra[:8]}")
        for w, word in enumerate(expect_w):
            got = run.w_words.get(w)
            if got is not None and got != word:
                for v in range(4):
                    k = 4 * w + v
                    if k >= self.tri:
                        continue
                    seen = signed((got >> (WM_W * v)) & ((1 << WM_W) - 1), WM_W)
                    if seen != res.wm[k]:
                        errors.append(f"wm[{k}] expected {res.wm[k]} seen {seen}")
                if (got >> (WM_W * (self.tri - 4 * w))) and 4 * w + 4 > self.tri:
                    errors.append(f"W word {w} not zero past the triangle: {got:#x}")
        for j in range(self.det_bands):
            got = run.mu_words.get(j)
            if got != res.mu[j]:
                errors.append(f"mu[{j}] expected {res.mu[j]} seen {got}")
        if run.count("o_fact_done") != 1:
            errors.append(f"o_fact_done pulses {run.count('o_fact_done')}")
        else:
            if run.done_exp != res.ew:
                errors.append(f"o_fact_exp expected {res.ew} seen {run.done_exp}")
            if run.done_window != mask:
                errors.append(f"o_fact_window expected {mask:#x} seen {run.done_window:#x}")
            last_write = max(self.write_cycles(run), default=-1)
            if run.done_cycle <= last_write:
                errors.append("o_fact_done before the last bank write")
        errors += self.check_pulses(run, {"o_fact_done": 1, "good": 1})
        if any(e["dbl"] for e in run.evts):
            errors.append(f"uncorrectable work RAM event {run.evts}")
        return errors

    def write_cycles(self, run):
        return run.pulses.get("writes", [])

    def check_schedule(self, run, repeated=False):
        """o_fact_done in the run end cycle, no bank write before step 5"""
        errors = []
        sched = run_schedule(self.det_bands, repeated)
        done = [c - run.start for c in run.pulses.get("o_fact_done", [])]
        if done and done[0] != sched["end"]:
            errors.append(f"o_fact_done in cycle {done[0]} of the run, "
                          f"expected {sched['end']}")
        early = [c - run.start for c in self.write_cycles(run)
                 if c - run.start < sched["step5"]]
        if early:
            errors.append(f"bank writes before step 5 (cycle {sched['step5']}) "
                          f"in cycles {early[:8]}")
        return errors

    def check_nothing_written(self, run):
        errors = []
        if run.w_writes or run.mu_writes:
            errors.append(f"bank writes: {run.w_writes} W, {run.mu_writes} mu")
        if run.count("o_fact_done"):
            errors.append("o_fact_done raised")
        if run.count("good"):
            errors.append("outcome good")
        return errors

    def check_pulses(self, run, expect, cause=0):
        """pulse counts of the run, outcomes included, and the discard cause"""
        errors = []
        names = PULSES[:-1] + list(OUTCOMES.values())
        names += [n for n in run.pulses if n not in names + ["o_win_start", "writes"]]
        for name in names:
            want = expect.get(name, 0)
            if run.count(name) != want:
                errors.append(f"{name} pulses {run.count(name)}, expected {want}")
        if run.causes and run.causes != [cause]:
            errors.append(f"o_fact_cause {run.causes}, expected [{cause}]")
        return errors

    # ------------------------------------------------------------------------
    # Work RAM storage
    # ------------------------------------------------------------------------
    def find_work_ram(self):
        """the ino_ram_sp storage of 2T + D words of 39 bits below the engine"""
        found = []

        def walk(handle, depth):
            if depth > 8:
                return
            for child in handle:
                if isinstance(child, HierarchyArrayObject):
                    for element in child:
                        walk(element, depth + 1)
                elif isinstance(child, HierarchyObject):
                    if child._name == "u_ram" and hasattr(child, "mem"):
                        found.append(child.mem)
                    else:
                        walk(child, depth + 1)

        walk(self.dut, 0)
        words = work_words(self.det_bands)
        rams = [m for m in found
                if len(m) == words and len(m[0]) == WORK_DATA_W + WORK_CHECK]
        assert len(rams) == 1, f"work RAM storage not found ({len(found)} RAMs seen)"
        return rams[0]

    @staticmethod
    def stored(mem, addr):
        word = mem[addr].value
        return int(word) if word.is_resolvable else None

    @staticmethod
    def flip(mem, addr, bits):
        value = int(mem[addr].value)
        for bit in bits:
            value ^= 1 << bit
        mem[addr].value = value
