# ============================================================================
# test_soak.py : constrained-random soak over many blocks
# ============================================================================

import collections
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import factor_model
import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, flip_bits, ram_table, read_word, storage
from rxd_env import RxdEnv, compare_records, fit_host_coefficients, stale_bit
from scene import Scene, target_spectrum
from test_factor_top import entry_of
from test_outcomes import STEP_LENGTHS

# ============================================================================
# Seeds and length
# ============================================================================
# SOAK_SEED sets the seed of test_soak, and every other test runs its own
# fixed seed. SOAK_LINES sets the number of line slots of every test.
SEED_DEFAULT = 1
SEEDS_FIXED  = (2, 3)
TIMEOUT_MS   = 1000

# A slot takes 6 to 12 s of simulation with the machine's load, so three
# seeds of 22 slots take 7 to 11 minutes per build.
SLOTS_DEFAULT = 22

RECORD_BITS  = 128
RECORD_MASK  = (1 << RECORD_BITS) - 1
FIFO_OFFSETS = (0, 9, 128, 137, 146)
SCENE_LINES  = 96

# Stored words of the row accumulator and the transposer: data, then check
# bits. Every double-bit upset of these words takes its first bit from one
# field class, so that each event covers every class.
ROW_CHECK_BITS = 8
TP_CHECK_BITS  = 8
ROW_FIELDS = {
    "sum":           [rm.ROW_LANE_BITS * n + k for n in range(4) for k in range(rm.SUM_BITS)],
    "saturated":     [rm.row_sat_bit(n) for n in range(4)],
    "uncorrectable": [rm.ROW_UNC_BIT],
    "check":         list(range(rm.ROW_DATA_BITS, rm.ROW_DATA_BITS + ROW_CHECK_BITS)),
}
TP_FIELDS = {
    "sample":        list(range(4 * rm.SUM_BITS)),
    "saturated":     list(range(rm.TP_SAT_LSB, rm.TP_SAT_LSB + 4)),
    "uncorrectable": list(range(rm.TP_UNC_LSB, rm.TP_UNC_LSB + 4)),
    "masked":        list(range(rm.TP_MASK_LSB, rm.TP_MASK_LSB + 4)),
    "check":         list(range(rm.TP_DATA_BITS, rm.TP_DATA_BITS + TP_CHECK_BITS)),
}

# Relative weights of the random events
WEIGHTS = {
    "line":                 40,
    "background":            3,
    "uniform":               2,
    "bandmap_valid":         2,
    "bandmap_invalid":       2,
    "mask":                  3,
    "thresholds":            4,
    "engine":                3,
    "restart":               1,
    "host_toggle":           3,
    "upload":                2,
    "upload_pending":        2,
    "short":                 2,
    "long":                  2,
    "overrun":               2,
    "backpressure":          3,
    "ring_full":             2,
    "reset":                 1,
    "dbl_row_accumulator":   1,
    "dbl_transposer":        1,
    "dbl_ring_run":          1,
    "dbl_ring_idle":         1,
    "dbl_w_active":          1,
    "dbl_mu_active":         1,
    "dbl_bank_inactive":     1,
    "dbl_work_ram":          1,
    "dbl_fifo":              1,
    "dbl_bandmap":           1,
    "dbl_mask":              1,
    "mode_segmented":        1,
    "mode_global":           1,
    "registers":             2,
}

# Events that need more than one segment
SEGMENT_EVENTS = {"mode_segmented", "mode_global"}

# Events that restart the statistics or leave on-board mode
DISRUPTIVE = {"bandmap_valid", "restart", "reset", "uniform", "dbl_bandmap",
              "host_toggle", "background", "mode_segmented", "mode_global"}
RUN_EVENTS = {"dbl_work_ram", "dbl_ring_run"}

# Events that only configure, ahead of the line of their slot
SETUP = {"background", "uniform", "bandmap_valid", "bandmap_invalid", "mask",
         "thresholds", "engine", "restart", "host_toggle", "upload", "backpressure",
         "mode_segmented", "mode_global", "registers"}

# SEG_STATUS fields, the fill and window fields defined for active segments only
SEG_BANK_FIELDS = 0x1F | 0xF << 12
SEG_FILL_FIELDS = 1 << 5 | 0xF << 8
SEG_PENDING     = 1 << 3


def random_bandmap(rng, build):
    """a valid band map with random widths and gaps"""
    widths = [1] * build.det_bands
    spare = build.in_bands - build.det_bands
    for band in rng.sample(range(build.det_bands), build.det_bands):
        extra = rng.randint(0, min(3, spare))
        widths[band] += extra
        spare -= extra
    bandmap, pos = [], 0
    for width in widths:
        gap = rng.randint(0, spare) if spare and rng.random() < 0.3 else 0
        spare -= gap
        pos += gap
        bandmap.append((pos, width))
        pos += width
    return bandmap


def invalid_bandmap(rng, bandmap, build):
    bad = list(bandmap)
    band = rng.randrange(1, len(bad))
    choice = rng.randrange(3)
    if choice == 0:
        bad[band] = (bad[band - 1][0], 1)
    elif choice == 1:
        bad[-1] = (build.in_bands - 1, 2)
    else:
        bad[band - 1], bad[band] = bad[band], bad[band - 1]
    assert not rm.bandmap_valid(bad, build.in_bands)
    return bad


def holds_row_word(value, expected):
    """the stored word holds the expected data bits of a row accumulator word"""
    return value is not None and value & ((1 << rm.ROW_DATA_BITS) - 1) == expected


def pack_w_word(wm, word):
    value = 0
    for n in range(4):
        entry = 4 * word + n
        if entry < len(wm):
            value |= (wm[entry] & 0xFFFFFF) << (24 * n)
    return value


# ============================================================================
# Soak
# ============================================================================
class Soak:
    def __init__(self, dut, seed, lines):
        self.dut = dut
        self.seed = seed
        self.budget = lines
        self.rng = random.Random(seed)
        self.upset_rng = random.Random(seed * 1_000_003 + 1)
        self.axi_rng = random.Random(seed * 1_000_003 + 2)
        self.reader_rng = random.Random(seed * 1_000_003 + 3)
        self.build = env_mod.build_from_env(dut)
        b = self.build
        self.env = RxdEnv(dut, max_cycles=lines * b.line_min * 4 + 2_000_000)
        self.top, self.rams = None, {}
        self.counts = collections.Counter()
        self.upsets = collections.Counter()
        self.double_totals = collections.Counter()
        self.upset_skips = 0
        self.compared = collections.Counter()
        self.fields = collections.Counter()
        self.failures = []
        self.hit = {}
        self.upsets_on = False
        self.slot = 0
        self.accepted = 0
        self.segments = 0
        self.reader = None
        self.upset_task = None
        self.registers_due = False
        self.mode_slot = None
        self.seg_figures = collections.Counter()
        self.weights = {name: weight for name, weight in WEIGHTS.items()
                        if self.build.segments > 1 or name not in SEGMENT_EVENTS}

        # Every event is due once, at a random slot
        events = [name for name in self.weights if name != "line"]
        self.rng.shuffle(events)
        span = max(1, int(lines * 0.75))
        self.required = sorted((self.rng.randrange(span), name) for name in events)

    @property
    def model(self):
        return self.env.model

    def expect(self, condition, text):
        """a failed check that lets the run go on; the test fails at its end"""
        if not condition:
            self.failures.append(f"slot {self.slot} cycle {self.env.cycle}: {text}")
            self.dut._log.error("soak %d slot %d: %s", self.seed, self.slot, text)

    def log(self, text, *args):
        self.dut._log.info("soak %d slot %d cycle %d: " + text, self.seed, self.slot,
                           self.env.cycle, *args)

    # ------------------------------------------------------------------
    # Segments between resets
    # ------------------------------------------------------------------
    async def start_segment(self, reset=True):
        env, b, rng = self.env, self.build, self.rng
        if reset:
            await env.reset()
        self.segments += 1
        env.seen = []
        env.beats = []
        self.lost = set()
        self.doubles = collections.Counter()
        self.fifo_lost = 0
        self.write_base = len(env.ram.write_log)
        self.collected = []
        self.tail = 0
        self.reader_paused = False
        self.bp_left = 0
        self.uniform_left = 0
        self.bandmap_pending = False
        self.mask_pending = False
        self.mode_from = 0
        self.upsets_on = True
        self.clear_backpressure()

        # A ring of two or three lines, often across a 4 KB boundary
        size = 2 * (b.pixels + 1) + rng.randrange(b.pixels)
        base = 2 * 4096 - env_mod.RECORD_BYTES * rng.randrange(1, 2 * size)
        await env.set_ring(size, base=base)
        await env.write(env_mod.REG_IRQ_ENABLE, 0x1FF)

        # Configuration
        self.bandmap = random_bandmap(rng, b)
        accepted, status = await env.load_bandmap(self.bandmap)
        assert accepted and not status & env_mod.ST_BANDMAP_REFUSED, f"STATUS 0x{status:x}"
        self.mask = rng.sample(range(b.pixels), rng.randrange(3))
        self.bandmap_pending = True
        await env.load_mask(self.mask)
        self.mask_pending = True
        await self.random_thresholds()
        await env.set_engine(load_shift=rng.choice((6, 8, 8, 10)), min_count=0)
        self.new_scene()
        self.host = rng.random() < 0.4
        segmented = b.segments > 1 and rng.random() < 0.5
        await env.set_ctrl(True, self.host, segmented=segmented)
        if self.host:
            await self.upload()
        self.log("segment %d: ring %d at 0x%x, band map %s, mask %s, host %s, segmented %s",
                 self.segments, size, base, self.bandmap, self.mask, self.host, segmented)
        self.reader = cocotb.start_soon(self.read_ring())

    async def end_segment(self, reset_next=False):
        """every check of the segment; reset_next when a reset cuts the next line"""
        env = self.env
        await self.quiet()
        await env.drain()
        self.check_tap()
        if not reset_next:
            await self.check_memory()
        counters = await env.check_counters()
        assert counters["drop_full"] == 0, counters
        assert counters["drop_uncorr"] == self.fifo_lost, \
            f"REC_DROP_UNC {counters['drop_uncorr']}, expected {self.fifo_lost}"
        self.check_bank_windows()
        await self.check_engine()
        await self.check_registers("end of stretch")
        await self.check_errors()
        blocks = await env.check_window()
        self.accepted += len(self.model.lines)
        self.double_totals.update(self.doubles)
        self.count_segment_figures()
        self.log("segment %d checked: %d lines, %d records, window blocks %s, runs %s",
                 self.segments, len(self.model.lines), len(self.model.tap), blocks,
                 [(r.block, r.outcome) for r in self.model.runs])

    # ------------------------------------------------------------------
    # Scene
    # ------------------------------------------------------------------
    def new_scene(self):
        b, rng = self.build, self.rng
        cond = rng.choice((1e2, 1e3, 1e4))
        level = rng.choice((1500, 2000, 2500))
        scene = Scene(b.pixels, b.in_bands, self.bandmap, SCENE_LINES, cond=cond,
                      sigma_max=150.0, level=level, seed=rng.randrange(1 << 30))
        for line in range(SCENE_LINES):
            if rng.random() < 0.5:
                kind = rng.choice(("fire", "plume", "flat"))
                scene.implant(line, rng.randrange(b.pixels),
                              target_spectrum(b.det_bands, kind), rng.uniform(400, 1500))
            if rng.random() < 0.08:
                first, width = self.bandmap[rng.randrange(b.det_bands)]
                scene.saturate(line, rng.randrange(b.pixels), first + rng.randrange(width),
                               rng.choice((0x3FFF, 0x4001, 0x8000)))
        self.clean = scene.x.copy()
        self.scene = scene
        self.scene_line = 0

    def peek_beats(self):
        """the beats of the next line, without taking it"""
        if self.scene_line >= SCENE_LINES:
            self.new_scene()
        line, left = self.scene_line, self.uniform_left
        beats = self.next_beats()
        self.scene_line, self.uniform_left = line, left
        return beats

    def next_beats(self):
        if self.scene_line >= SCENE_LINES:
            self.new_scene()
        scene, line = self.scene, self.scene_line
        self.scene_line += 1
        if self.uniform_left:
            self.uniform_left -= 1
            scene.x[line] = self.uniform_vector
            scene.overrides = [o for o in scene.overrides if o[0] != line]
        return scene.beats(line)

    async def send(self, beats=None):
        await self.env.send_line(self.next_beats() if beats is None else beats)
        self.line_sent()

    def line_sent(self):
        self.bandmap_pending = False
        self.mask_pending = False
        if self.bp_left:
            self.bp_left -= 1
            if not self.bp_left:
                self.clear_backpressure()

    # ------------------------------------------------------------------
    # Host side
    # ------------------------------------------------------------------
    async def read_ring(self):
        env = self.env
        while True:
            await env.cycles(self.reader_rng.randrange(40, 700))
            if self.reader_paused:
                continue
            head = await env.read(env_mod.REG_RING_HEAD)
            if head == self.tail:
                continue
            while self.tail != head:
                self.collected.append(env.ram.record(self.tail))
                self.tail = (self.tail + 1) % env.ring_size
            await env.set_tail(self.tail)

    def stop_reader(self):
        if self.reader is not None:
            self.reader.cancel()
            self.reader = None

    def set_backpressure(self):
        rng = self.axi_rng

        def stalls(chance, longest):
            while True:
                if rng.random() < chance:
                    for _ in range(rng.randrange(1, longest + 1)):
                        yield 1
                else:
                    yield 0

        ram = self.env.ram
        ram.aw_channel.set_pause_generator(stalls(rng.uniform(0.1, 0.5), 12))
        ram.w_channel.set_pause_generator(stalls(rng.uniform(0.1, 0.6), 6))
        ram.b_channel.set_pause_generator(stalls(rng.uniform(0.1, 0.5), 40))

    def clear_backpressure(self):
        ram = self.env.ram
        for channel in (ram.aw_channel, ram.w_channel, ram.b_channel):
            channel.clear_pause_generator()
            channel.pause = False

    async def random_thresholds(self, flag=None):
        rng = self.rng
        self.flag = rng.choice((8, 12, 16, 18, 24, 40)) << 16 if flag is None else flag
        self.excl = rng.choice((10, 14, 20, 30)) << 16
        if rng.random() < 0.15:
            self.excl = rm.D_MAX
        await self.env.set_thresholds(self.flag, self.excl)

    def upload_segment(self):
        """segment 0 in the global mode, any segment in the segmented mode"""
        if self.model.ctrl_segmented:
            return self.rng.randrange(self.build.segments)
        return 0

    async def upload(self, seg=None):
        """a whole upload from a fit of fresh scene lines"""
        b = self.build
        if not self.model.upload_open:
            await self.env.set_upload_seg(self.upload_segment() if seg is None else seg)
        first = self.rng.randrange(SCENE_LINES - 4)
        fit = fit_host_coefficients(self.clean[first:first + 4].reshape(-1, b.det_bands),
                                    load_shift=self.rng.choice((6, 8)))
        await self.env.upload(*fit[:3])
        return fit

    async def quiet(self):
        """no run and no line schedule in progress"""
        m = self.model
        if m.run is not None:
            last = max(run.start for run in [m.run] + m.run_queue)
            await self.env.wait_cycle(last + self.build.factor_cycles + 16)
        await self.settle()

    async def settle(self):
        """the last line's schedule, scatter slots included, has ended"""
        last = self.model.prev_last
        if last is not None:
            await self.env.wait_cycle(last + rm.INGEST_LAT + self.build.sched_cycles + 16)

    async def tables_idle(self, bits, limit=3000):
        start = self.env.cycle
        while True:
            status = await self.env.read(env_mod.REG_STATUS)
            if not status & bits:
                return True
            if self.env.cycle - start > limit:
                return False

    def next_run(self, running=False):
        """(block, segment) of the run that the next line starts, else None

        running: a run in progress is allowed, to find out whether waiting
        for its end is worth it.
        """
        m, b = self.model, self.build
        if ((m.run is not None and not running) or m.restart_request or m.restart_armed
                or m.restart_from is not None or m.bandmap_commit or m.table_bad
                or m.seg_restart_request or m.ctrl_segmented != m.segmented):
            return None
        block, line = divmod(m.block_line, b.block_lines)
        if m.segmented:
            due = [g for g in m.active_segments if b.run_place(g) == (line, 0)]
        else:
            due = [0] if line == 0 else []
        if not due:
            return None
        seg = due[0]
        fill = m.fill[seg]
        if line == 0 and block > 0:
            fill = 0 if m.tainted[seg] else min(fill + 1, b.window_blocks)
        return (block, seg) if fill == b.window_blocks else None

    async def run_ahead(self):
        """the run of the next line, after the run of the last line has ended"""
        if self.model.run is not None and self.next_run(running=True) is not None:
            await self.quiet()
        return self.next_run()

    def plain_line_ahead(self):
        m = self.model
        return not (m.table_bad or m.bandmap_commit or self.bandmap_pending)

    # ------------------------------------------------------------------
    # Upsets
    # ------------------------------------------------------------------
    async def single_upsets(self):
        """single-bit upsets at random cycles over every memory kind in turn"""
        rng = self.upset_rng
        kinds = [k for k in self.rams if self.rams[k]]
        turn = 0
        while True:
            await self.env.cycles(rng.randrange(30, 300))
            await FallingEdge(self.dut.clk)
            kind = kinds[turn % len(kinds)]
            turn += 1
            path = rng.choice(self.rams[kind])
            array = storage(self.top, path)
            addr = rng.randrange(len(array))
            bit = rng.randrange(len(array[0]))
            if not self.upsets_on or self.upset((path, addr)):
                self.upset_skips += 1
                continue
            self.hit[(path, addr)] = self.env.cycle
            if flip_bits(self.top, path, addr, [bit]) is None:
                self.upset_skips += 1
                continue
            self.upsets[kind] += 1

    def upset(self, place):
        """an upset that may still sit in the word

        Every word that a double-bit upset targets is rewritten, or swept
        and written back, within two line periods, so an older upset has
        gone by then.
        """
        cycle = self.hit.get(place)
        return cycle is not None and self.env.cycle - cycle < 2 * self.build.line_min

    def double(self, kind, path, addr, bits):
        assert not self.upset((path, addr)), f"{path} word {addr} already upset"
        assert flip_bits(self.top, path, addr, list(bits)) is not None, \
            f"{kind} word {addr} of {path} holds no data"
        self.hit[(path, addr)] = self.env.cycle
        self.log("double-bit upset: %s %s word %d bits %s", kind, path, addr, list(bits))

    def two_bits(self, path, keep=()):
        """two distinct stored bits, none of them in keep"""
        width = len(storage(self.top, path)[0])
        bits = [bit for bit in range(width) if bit not in keep]
        return tuple(sorted(self.rng.sample(bits, 2)))

    # ------------------------------------------------------------------
    # Main loop
    # ------------------------------------------------------------------
    async def run(self):
        b = self.build
        self.log("seed %d, %d line slots, build %s", self.seed, self.budget, b)
        await self.start_segment()
        self.top, self.rams = ram_table(self.dut)
        self.upset_task = cocotb.start_soon(self.single_upsets())
        while self.slot < self.budget:
            await self.step()
            self.slot += 1
        self.upsets_on = False
        await self.end_segment()
        self.stop_reader()
        self.upset_task.cancel()
        done = {name: self.counts[name] for name in self.weights}
        missed = [name for name in self.weights if not self.counts[name]]
        self.log("events %s", done)
        self.log("events never placed: %s", missed or "none")
        self.log("double-bit upsets per kind %s", dict(self.double_totals))
        self.log("row accumulator and transposer upsets per first-bit field %s",
                 {f"{kind} {name}": count for (kind, name), count in sorted(self.fields.items())})
        self.log("single-bit upsets per kind %s, %d draws skipped", dict(self.upsets),
                 self.upset_skips)
        c = self.compared
        self.log("compared: %d records and %d bits on the tap, %d records and %d bits in "
                 "memory, every bit of every record; %d records of lines whose own run "
                 "failed, %d of them from step 3 of a run that marked the bank stale; %d "
                 "records of unscored lines, %d of them stale", c["tap records"], c["tap bits"],
                 c["memory records"], c["memory bits"], c["failed-run records"],
                 c["after failure"], c["unscored records"], c["unscored stale"])
        f = self.seg_figures
        self.log("segmented mode: %d of %d accepted lines, %d mode changes seen by a line, "
                 "%d segment restarts (%d at the first line of a block), runs by segment and "
                 "outcome %s, %d register checks", f["segmented lines"], self.accepted,
                 f["mode changes"], f["segment restarts"],
                 f["segment restarts at a block start"],
                 {key[4:]: count for key, count in sorted(f.items()) if key.startswith("run ")},
                 f["register checks"])
        self.log("%d accepted lines in %d segments, %d cycles", self.accepted, self.segments,
                 self.env.cycle)
        return missed

    async def step(self):
        """the due setup events, then one event that sends lines, then the
        register check that a mode change asked for"""
        await self.slot_events()
        if self.registers_due:
            self.registers_due = False
            await self.quiet()
            await self.check_registers("after a mode change")

    async def slot_events(self):
        due = [entry for entry in self.required if entry[0] <= self.slot]
        for entry in due:
            if entry[1] in SETUP and await self.try_event(entry[1]):
                self.required.remove(entry)
        for entry in due:
            if entry[1] not in SETUP and await self.try_event(entry[1]):
                self.required.remove(entry)
                return
        waiting_run = any(name in RUN_EVENTS for _, name in due)
        names = [n for n in self.weights if not (waiting_run and n in DISRUPTIVE)]
        name = self.rng.choices(names, weights=[self.weights[n] for n in names])[0]
        if name in SETUP:
            await self.try_event(name)
        elif await self.try_event(name):
            return
        await self.send()
        self.counts["line"] += 1

    async def try_event(self, name):
        handler = getattr(self, "ev_" + name)
        done = await handler()
        if done:
            self.counts[name] += 1
            self.log("event %s", name)
        return done

    # ------------------------------------------------------------------
    # Scenes and configuration
    # ------------------------------------------------------------------
    async def ev_line(self):
        return False

    async def ev_background(self):
        self.new_scene()
        return True

    async def ev_uniform(self):
        b = self.build
        self.uniform_left = self.rng.randint(b.block_lines, b.block_lines * (b.window_blocks + 2))
        line = min(self.scene_line, SCENE_LINES - 1)
        self.uniform_vector = np.rint(self.scene.x[line]).astype(np.int64)[0].copy()
        self.log("uniform scene for %d lines", self.uniform_left)
        return True

    async def ev_bandmap_valid(self):
        if self.bandmap_pending or not await self.tables_idle(env_mod.ST_BANDMAP_BUSY):
            return False
        bandmap = random_bandmap(self.rng, self.build)
        accepted, status = await self.env.load_bandmap(bandmap)
        assert accepted and not status & env_mod.ST_BANDMAP_REFUSED, f"STATUS 0x{status:x}"
        self.bandmap = bandmap
        self.bandmap_pending = True
        self.new_scene()
        self.log("band map %s committed", bandmap)
        return True

    async def ev_bandmap_invalid(self):
        if self.bandmap_pending or not await self.tables_idle(env_mod.ST_BANDMAP_BUSY):
            return False
        bad = invalid_bandmap(self.rng, self.bandmap, self.build)
        accepted, status = await self.env.load_bandmap(bad)
        assert not accepted and status & env_mod.ST_BANDMAP_REFUSED, f"STATUS 0x{status:x}"
        irq = await self.env.read(env_mod.REG_IRQ_STATUS)
        self.expect(irq & env_mod.IRQ_BANDMAP_REFUSED,
                    f"refused band map {bad}: IRQ_STATUS 0x{irq:x} without BANDMAP_REFUSED")
        await self.env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_BANDMAP_REFUSED)
        return True

    async def ev_mask(self):
        if self.mask_pending or not await self.tables_idle(env_mod.ST_MASK_BUSY):
            return False
        self.mask = self.rng.sample(range(self.build.pixels), self.rng.randrange(4))
        await self.env.load_mask(self.mask)
        self.mask_pending = True
        return True

    async def ev_thresholds(self):
        await self.random_thresholds()
        return True

    async def ev_engine(self):
        b, rng = self.build, self.rng
        per_block = b.pixels * b.block_lines
        load_shift = rng.choice((None, 4, 6, 8, 10, 12))
        min_count = rng.choice((None, 0, per_block, per_block * (b.window_blocks - 1)))
        await self.env.set_engine(load_shift=load_shift, min_count=min_count)
        return True

    async def ev_restart(self):
        await self.env.write(env_mod.REG_CMD, env_mod.CMD_STATS_RESTART)
        self.model.stats_restart()
        return True

    async def ev_host_toggle(self):
        await self.quiet()
        self.host = not self.host
        await self.env.set_ctrl(True, self.host)
        if self.host and self.rng.random() < 0.7:
            await self.upload()
        return True

    def mode_held(self, segmented):
        """the mode in force has had the lines for a run of every segment, or
        the test has used its share of slots for that mode

        The segmented mode gets the longer share, because the global mode is
        soaked by every other build and test as well.
        """
        b, m = self.build, self.model
        lines = b.block_lines * b.window_blocks + b.segments
        since = [res for res in m.lines[self.mode_from:] if not res.mode_change]
        share = 0.3 if segmented else 0.8
        return len(since) >= lines or self.slot >= int(self.budget * share)

    async def change_mode(self, segmented):
        """CTRL.SEGMENTED written for the next line, sometimes written back
        and again first, sometimes with an upload under the new value"""
        env, m, rng = self.env, self.model, self.rng
        if (m.ctrl_segmented == segmented or self.mode_slot == self.slot
                or not self.mode_held(segmented)):
            return False
        self.mode_slot = self.slot
        self.mode_from = len(m.lines)
        if rng.random() < 0.2:
            await env.set_ctrl(True, self.host, segmented=segmented)
            await env.set_ctrl(True, self.host, segmented=not segmented)
        await env.set_ctrl(True, self.host, segmented=segmented)
        if self.host and not m.upload_open and rng.random() < 0.5:
            await self.upload()
        self.registers_due = True
        return True

    async def ev_mode_segmented(self):
        return await self.change_mode(True)

    async def ev_mode_global(self):
        return await self.change_mode(False)

    async def ev_registers(self):
        await self.quiet()
        await self.check_registers("random read")
        return True

    async def host_on(self):
        await self.quiet()
        if not self.host:
            self.host = True
            await self.env.set_ctrl(True, True)

    async def ev_upload(self):
        await self.host_on()
        await self.upload()
        return True

    async def ev_upload_pending(self):
        env, m, b, rng = self.env, self.model, self.build, self.rng
        await self.host_on()
        seg = self.upload_segment()
        if not m.inactive_bank(seg).pending:
            await self.upload(seg)
        await env.set_upload_seg(seg)
        first = rng.randrange(SCENE_LINES - 4)
        fit = fit_host_coefficients(self.clean[first:first + 4].reshape(-1, b.det_bands),
                                    load_shift=8)
        await env.upload_begin(*fit[:3])
        status = await env.read(env_mod.REG_STATUS)
        seg_status = await env.read(env_mod.REG_SEG_STATUS + 4 * seg)
        assert not seg_status & SEG_PENDING and status & env_mod.ST_UPLOAD_OPEN, \
            f"upload over a pending bank of segment {seg}: SEG_STATUS 0x{seg_status:x}, " \
            f"STATUS 0x{status:x}"

        # Another segment is refused while the upload is open
        if b.segments > 1:
            other = rng.choice([g for g in range(8) if g != seg])
            assert not await env.set_upload_seg(other), f"UPLOAD_SEG {other} taken"
            held = await env.read(env_mod.REG_UPLOAD_SEG)
            self.expect(held == seg, f"UPLOAD_SEG {held} after a refused write of {other} "
                                     f"during an upload to segment {seg}")
        await self.send()
        await self.quiet()
        await self.env.upload(*fit[:3])
        return True

    # ------------------------------------------------------------------
    # Framing
    # ------------------------------------------------------------------
    async def ev_short(self):
        env = self.env
        beats = self.next_beats()
        cut = self.rng.randrange(4, len(beats) - 1)
        await env.space_for(cut)
        await env.send_line(beats[:cut], spacing=False)
        self.line_sent()
        await self.send()
        return True

    async def ev_long(self):
        beats = self.next_beats()
        await self.env.send_line(beats + beats[:self.rng.randrange(1, 9)])
        self.line_sent()
        await self.send()
        return True

    async def ev_overrun(self):
        env, b = self.env, self.build
        if self.model.prev_last is None:
            return False
        early = (self.model.prev_last + b.line_min - self.rng.randrange(8, 200)
                 - b.beats_per_line)
        if env.cycle > early - 4:
            return False
        beats = self.next_beats()
        await env.wait_cycle(early)
        await env.send_line(beats, spacing=False)
        self.line_sent()
        await self.send()
        return True

    # ------------------------------------------------------------------
    # Memory port
    # ------------------------------------------------------------------
    async def ev_backpressure(self):
        self.set_backpressure()
        self.bp_left = self.rng.randint(2, 8)
        return True

    async def ev_ring_full(self):
        return await self.ring_full(fifo_upset=False)

    async def ev_dbl_fifo(self):
        return await self.ring_full(fifo_upset=True)

    async def ring_full(self, fifo_upset):
        env, b = self.env, self.build
        if env.ring_size > 4 * b.pixels or not self.plain_line_ahead():
            return False
        self.reader_paused = True
        old_flag = self.flag
        await env.set_thresholds(0, self.excl)
        lines = env.ring_size // (b.pixels + 1) + 4
        for _ in range(lines):
            await self.send()
        await env.drain()
        await env.cycles(400)
        status = await env.read(env_mod.REG_STATUS)
        assert status & env_mod.ST_WRITER_WAIT, f"ring full but STATUS 0x{status:x}"
        if fifo_upset:
            lost = self.fifo_double()
        else:
            lost = None
        self.flag = old_flag
        await env.set_thresholds(self.flag, self.excl)
        self.reader_paused = False
        if lost is not None:
            start = env.cycle
            while await env.read(env_mod.COUNTERS["drop_uncorr"]) < self.fifo_lost:
                assert env.cycle - start < 100_000, "the lost FIFO record was never counted"
                await env.cycles(200)
            self.model.record_lost()
        written = len(self.model.tap)
        start = env.cycle
        while len(self.collected) < written:
            assert env.cycle - start < 200_000, \
                f"{len(self.collected)} of {written} records reached the host"
            await env.cycles(200)
        self.log("ring of %d full over %d lines, FIFO upset %s", env.ring_size, lines,
                 lost is not None)
        return True

    def fifo_double(self):
        expected = [r for _, r in sorted(self.model.tap)]
        written = len(self.env.ram.write_log) - self.write_base
        queued = expected[written:]
        inside = set(queued[len(queued) // 2:-3])
        path = self.rams["event FIFO"][0]
        candidates = []
        for addr in range(len(storage(self.top, path))):
            stored = read_word(self.top, path, addr)
            if stored is None or self.upset((path, addr)):
                continue
            for offset in FIFO_OFFSETS:
                value = (stored >> offset) & RECORD_MASK
                if value in inside:
                    candidates.append((addr, offset, value))
        if not candidates:
            self.log("no queued record in the FIFO storage, %d queued", len(queued))
            return None
        addr, offset, value = self.rng.choice(candidates)
        self.double("event FIFO", path, addr, (offset, offset + 1))
        self.lost.add(value)
        self.fifo_lost += 1
        self.doubles["event FIFO"] += 1
        return value

    # ------------------------------------------------------------------
    # Reset in mid-traffic
    # ------------------------------------------------------------------
    async def ev_reset(self):
        env, b = self.env, self.build
        self.set_backpressure()
        await self.end_segment(reset_next=True)
        beats = self.next_beats()
        await env.space_for(len(beats))
        frame = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(beats),
                                       tuser=[1] * 8 + [0] * (8 * len(beats) - 8))
        await env.axis.send(frame)
        await env.cycles(self.rng.randrange(1, len(beats)))
        await FallingEdge(self.dut.clk)
        cycle = env.cycle
        last = max((c for c, _ in self.model.tap), default=0)
        assert last < cycle, "a record was due after the reset"
        self.upsets_on = False
        self.stop_reader()
        self.check_memory_prefix()
        self.log("reset in mid-line, %d records collected", len(self.collected))
        await env.reset()
        await env.axis.wait()
        await self.start_segment(reset=False)
        await self.send()
        return True

    # ------------------------------------------------------------------
    # Double-bit upsets
    # ------------------------------------------------------------------
    def stored_width(self, kind, data_bits, check_bits):
        """width of the stored words of a memory kind, checked against the
        layout of the specification"""
        widths = {len(storage(self.top, p)[0]) for p in self.rams[kind]}
        self.expect(widths == {data_bits + check_bits},
                    f"{kind} stores words of {sorted(widths)} bits, the layout has "
                    f"{data_bits} data and {check_bits} check bits")
        return max(widths)

    def field_bits(self, classes, width):
        """one pair of stored bits for each field class, in random order: the
        first bit from the class, the second from the rest of the word"""
        names = list(classes)
        self.rng.shuffle(names)
        pairs = []
        for name in names:
            first = self.rng.choice(classes[name])
            second = self.rng.choice([bit for bit in range(width) if bit != first])
            pairs.append((name, tuple(sorted((first, second)))))
        return pairs

    async def ev_dbl_transposer(self):
        env, b, m = self.env, self.build, self.model
        if not self.plain_line_ahead():
            return False
        words = b.pixels // 4
        paths = self.rams["transposer"]
        places = [(band, word) for band in range(b.det_bands) for word in range(words)
                  if (4 * word) // b.lanes >= 2
                  and not any(self.upset((p, band * words + word)) for p in paths)]
        width = self.stored_width("transposer", rm.TP_DATA_BITS, TP_CHECK_BITS)
        pairs = self.field_bits(TP_FIELDS, width)[:len(places)]
        if not pairs:
            return False

        # One word for each field class, any two stored bits, the same in both banks
        upsets = []
        for (band, word), (name, bits) in zip(self.rng.sample(places, len(pairs)), pairs):
            flips = sum(1 << bit for bit in bits)
            m.transposer_upset(band, word, flips)
            upsets.append((band, word, name, bits))
        await env.set_thresholds(0, self.excl)
        self.upsets_on = False
        beats = self.next_beats()
        task = await env.line_in_background(beats)
        await env.wait_cycle(m.prev_last + rm.INGEST_LAT + b.slot_cycles)

        # The words of the scored line, by the layout of the specification
        ctx = m.line_ctx
        x, sat = rm.bin_bands(rm.beats_to_raw(beats, b), ctx["bandmap"], ctx["sat_level"])
        for band, word, name, bits in upsets:
            addr = band * words + word
            pixels = range(4 * word, 4 * word + 4)
            want = rm.transposer_word([x[p, band] for p in pixels],
                                      [sat[p, band] for p in pixels],
                                      [False] * 4, [ctx["mask"][p] for p in pixels])
            stored = [read_word(self.top, p, addr) for p in paths]
            self.expect(any(v is not None and v & ((1 << rm.TP_DATA_BITS) - 1) == want
                            for v in stored),
                        f"transposer address {addr} (band {band}, word {word}) holds "
                        f"{[None if v is None else hex(v) for v in stored]}, expected data "
                        f"0x{want:x} in a bank")
            for path in paths:
                self.double("transposer", path, addr, bits)
            self.doubles["transposer"] += 1
            self.fields[("transposer", name)] += 1
            self.log("transposer band %d word %d: %s bits %s", band, word, name, bits)
        await task
        self.line_sent()
        self.upsets_on = True
        await env.set_thresholds(self.flag, self.excl)
        return True

    async def ev_dbl_row_accumulator(self):
        env, b, m = self.env, self.build, self.model
        if not self.plain_line_ahead() or self.mask_pending:
            return False
        bins = [(band, first) for band, (first, width) in enumerate(m.bandmap_active)
                if width >= 2 and first + width < b.in_bands]
        if not bins:
            return False
        band, first = self.rng.choice(bins)
        beats = self.peek_beats()
        raw = rm.beats_to_raw(beats, b)
        words = [tuple(int(raw[first, 4 * w + n]) & 0xFFFF for n in range(4))
                 for w in range(b.pixels // 4)]
        unique = [w for w in range(len(words)) if words.count(words[w]) == 1]
        width = self.stored_width("row accumulator", rm.ROW_DATA_BITS, ROW_CHECK_BITS)
        pairs = self.field_bits(ROW_FIELDS, width)[:len(unique)]
        if not pairs:
            return False

        # The partial sums of the bin's first band, by the layout of the
        # specification, one word for each field class
        targets = {}
        for word, (name, bits) in zip(self.rng.sample(unique, len(pairs)), pairs):
            samples = list(words[word])
            want = rm.row_word(samples, rm.sample_saturated(samples, m.sat_level))
            targets[word] = (want, name, bits)
        paths = self.rams["row accumulator"]
        places = [(p, a) for p in paths for a in range(len(storage(self.top, p)))]
        before = {place: read_word(self.top, *place) for place in places}
        if any(holds_row_word(value, want) for value in before.values()
               for want, _, _ in targets.values()):
            return False
        beats = self.next_beats()
        await env.set_thresholds(0, self.excl)
        self.upsets_on = False
        await env.space_for(len(beats))
        lines = len(m.lines)
        task = cocotb.start_soon(env.send_line(beats, spacing=False))
        waiting = dict(targets)
        flipped = 0
        while waiting and not task.done() and len(m.lines) == lines:
            await FallingEdge(self.dut.clk)

            # A word written in the cycle of the last beat is left alone,
            # because the model has already taken the line and would put the
            # upset into the next one
            late = len(m.lines) != lines
            for place in places:
                value = read_word(self.top, *place)
                for word, (want, name, bits) in list(waiting.items()):
                    if holds_row_word(value, want) and not holds_row_word(before[place], want):
                        if late:
                            self.log("row accumulator band %d word %d written at the last "
                                     "beat, not upset", band, word)
                            del waiting[word]
                            break

                        # The word was just written, so no older upset remains in it
                        self.hit.pop(place, None)
                        self.double("row accumulator", place[0], place[1], bits)
                        m.row_accumulator_upset(band, word, 1, sum(1 << bit for bit in bits))
                        self.doubles["row accumulator"] += 1
                        self.fields[("row accumulator", name)] += 1
                        self.log("row accumulator band %d word %d: %s bits %s", band, word,
                                 name, bits)
                        del waiting[word]
                        flipped += 1
                        value = read_word(self.top, *place)
                        break
                before[place] = value
        for word, (want, _, _) in waiting.items():
            self.expect(False, f"row accumulator: data 0x{want:x} (partial sums "
                               f"{list(words[word])} of input band {first}, word {word}) "
                               f"never seen in the layout of the specification")
        await task
        self.line_sent()
        self.upsets_on = True
        await env.set_thresholds(self.flag, self.excl)
        return flipped > 0

    async def ev_dbl_ring_run(self):
        env, b, m = self.env, self.build, self.model
        ahead = await self.run_ahead()
        if ahead is None:
            return False
        block, seg = ahead
        live = [k for k in range(block - b.window_blocks, block) if m.region_live(k, seg)]
        if not live:
            return False
        victim = self.rng.choice(live)
        await self.settle()
        entry = await entry_of(env, victim)
        path = self.rams["ring"][entry]
        word = seg * b.ring_words + self.rng.randrange(b.ring_words)
        if self.upset((path, word)):
            return False
        self.upsets_on = False
        task = await env.line_in_background(self.next_beats())
        run = m.run
        assert run is not None and (run.block, run.segment) == ahead, \
            f"no run of segment {seg} in the line"
        await env.wait_cycle(run.start)
        self.double("ring", path, word, self.two_bits(path))
        m.kill_block(victim, seg)
        await task
        self.line_sent()
        self.upsets_on = True
        self.doubles["ring"] += 1
        return True

    async def ev_dbl_ring_idle(self):
        env, b, m = self.env, self.build, self.model
        if not self.plain_line_ahead() or m.restart_request or m.restart_armed:
            return False
        await self.quiet()
        if m.restart_request:
            return False
        lines = m.block_line
        oldest = 0
        if lines % b.block_lines == 0:
            oldest = lines // b.block_lines - b.window_blocks
        seg = self.rng.choice(m.active_segments)
        blocks = [k for k in m.complete_blocks() if k >= oldest and m.region_live(k, seg)]
        if not blocks:
            return False
        victim = self.rng.choice(blocks)
        entry = await entry_of(env, victim)
        path = self.rams["ring"][entry]
        word = seg * b.ring_words + self.rng.randrange(b.ring_words)
        if self.upset((path, word)):
            return False
        self.double("ring", path, word, self.two_bits(path))
        m.kill_block(victim, seg)

        # Eight sweep periods of the ring walker
        last = max(m.active_segments)
        await env.cycles(8 * ((last + 2) * b.ring_words + b.det_bands))
        await self.send()
        self.doubles["ring"] += 1
        return True

    def bank_word(self, kind, bank):
        """a word of the named bank whose content no other bank holds"""
        b = self.build
        paths = self.rams[kind]
        if kind == "W bank":
            count, width = b.w_words, (1 << 96) - 1
            value_of = lambda w: pack_w_word(bank.wm, w)  # noqa: E731
        else:
            count, width = b.det_bands, (1 << 32) - 1
            value_of = lambda w: bank.mu[w] & width  # noqa: E731
        words = list(range(count))
        self.rng.shuffle(words)
        for word in words:
            owners = [p for p in paths
                      if (read_word(self.top, p, word) or 0) & width == value_of(word)
                      and read_word(self.top, p, word) is not None]
            if len(owners) == 1 and not self.upset((owners[0], word)):
                return owners[0], word
        return None

    def walker_wait(self):
        """four bank sweep periods"""
        b = self.build
        spare = max(1, b.slot_cycles - b.w_words)
        return 4 * (rm.ceil_div(b.w_words, spare) * b.slot_cycles + 2 * b.w_words)

    async def active_bank_upset(self, kind):
        env, b, m = self.env, self.build, self.model
        await self.quiet()
        await env.drain()
        valid = [g for g in m.active_segments if m.active_bank(g).valid]
        if not valid:
            return False
        seg = self.rng.choice(valid)
        place = self.bank_word(kind, m.active_bank(seg))
        if place is None:
            return False
        self.double(kind, place[0], place[1], self.two_bits(place[0]))
        m.invalidate_active_bank(seg)
        await env.cycles(self.walker_wait())
        await self.send()
        self.doubles[kind] += 1
        return True

    async def ev_dbl_w_active(self):
        return await self.active_bank_upset("W bank")

    async def ev_dbl_mu_active(self):
        return await self.active_bank_upset("mu bank")

    async def ev_dbl_bank_inactive(self):
        env, b, m = self.env, self.build, self.model
        await self.quiet()
        pending = [g for g in range(b.segments)
                   if m.inactive_bank(g).valid and m.inactive_bank(g).pending]
        if not pending:
            return False
        bank = m.inactive_bank(self.rng.choice(pending))
        kind = self.rng.choice(("W bank", "mu bank"))
        place = self.bank_word(kind, bank)
        if place is None:
            return False
        self.double(kind, place[0], place[1], self.two_bits(place[0]))
        bank.valid = False
        bank.pending = False
        if bank.run is not None:
            bank.run.outcome = "lost"
        await env.cycles(self.walker_wait())
        await self.send()
        self.doubles[kind] += 1
        return True

    async def ev_dbl_work_ram(self):
        env, b, m = self.env, self.build, self.model
        ahead = await self.run_ahead()
        if ahead is None or m.upload_open or m.inactive_bank(ahead[1]).pending:
            return False
        block, seg = ahead
        if self.host:
            self.host = False
            await env.set_ctrl(True, False)
        path = self.rams["work RAM"][0]
        mu_base = 2 * b.tri
        previous = [read_word(self.top, path, mu_base + j) for j in range(b.det_bands)]
        self.upsets_on = False
        task = await env.line_in_background(self.next_beats())
        run = m.run
        assert run is not None and (run.block, run.segment) == ahead, \
            f"no run of segment {seg} in the line"
        count, sums, packed = m.window_sums(run.live, seg)
        expected = factor_model.factorize(count, sums, packed, b.det_bands, run.load_shift,
                                          run.min_count)
        bands = []
        if expected.status == "ok":
            bands = [j for j in range(b.det_bands)
                     if (previous[j] is None or previous[j] & 0xFFFFFFFF != expected.mu[j])
                     and not self.upset((path, mu_base + j))]
        done = False
        if expected.status == "ok" and bands:
            band = self.rng.choice(bands)
            limit = run.start + b.factor_cycles
            while True:
                await FallingEdge(self.dut.clk)
                word = read_word(self.top, path, mu_base + band)
                if word is not None and word & 0xFFFFFFFF == expected.mu[band]:
                    break
                assert env.cycle < limit, f"mu of band {band} never reached the work RAM"
            self.double("work RAM", path, mu_base + band, self.two_bits(path))
            m.work_ram_error()
            self.doubles["work RAM"] += 1
            done = True
        else:
            self.log("work RAM: run of block %d, segment %d, expects %s, no upset", block, seg,
                     expected.status)
        await task
        self.line_sent()
        self.upsets_on = True
        return done

    async def table_upset(self, table):
        env, b, m = self.env, self.build, self.model
        busy = env_mod.ST_BANDMAP_BUSY | env_mod.ST_MASK_BUSY
        if (self.bandmap_pending or self.mask_pending or m.table_bad
                or not await self.tables_idle(busy)):
            return False
        paths = self.rams[table]
        words = b.det_bands if table == "band map" else (b.pixels + 31) // 32
        addr = self.rng.randrange(words)

        # A mask of one or two words is hit by single-bit upsets so often
        # that the event waits for the last of them to be gone
        self.upsets_on = False
        last = max(self.hit.get((p, addr), -2 * b.line_min) for p in paths)
        if env.cycle - last < 2 * b.line_min:
            await env.cycles(last + 2 * b.line_min - env.cycle + 1)
        bits = self.two_bits(paths[0])
        for path in paths:
            self.double(table, path, addr, bits)
        m.table_error(table)
        await self.send()
        status = await env.read(env_mod.REG_STATUS)
        assert status & env_mod.ST_TABLE_ERR, f"STATUS 0x{status:x} after a table error"
        if table == "band map":
            accepted, _ = await env.load_bandmap(self.bandmap)
            assert accepted
            self.bandmap_pending = True
        else:
            await env.load_mask(self.mask)
            self.mask_pending = True
        await self.send()
        self.upsets_on = True
        self.doubles[table] += 1
        return True

    async def ev_dbl_bandmap(self):
        return await self.table_upset("band map")

    async def ev_dbl_mask(self):
        return await self.table_upset("mask")

    # ------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------
    def count_compared(self, where, records):
        self.compared[f"{where} records"] += records
        self.compared[f"{where} bits"] += RECORD_BITS * records

    def check_tap(self):
        env = self.env
        expected = sorted(self.model.tap)
        seen = sorted(env.seen)
        problems = compare_records(expected, seen, self.model)
        for text in problems[:12]:
            self.dut._log.error("soak %d tap: %s", self.seed, text)
        assert not problems, f"seed {self.seed}: {len(problems)} record mismatches on the tap"
        self.count_compared("tap", len(seen))

    def expected_memory(self):
        return [(cycle, 0 if record in self.lost else record)
                for cycle, record in sorted(self.model.tap)]

    def compare_memory(self, collected, expected):
        bad = []
        for k, (got, (_, want)) in enumerate(zip(collected, expected)):
            if got != want:
                bad.append(f"ring record {k}: expected {rm.decode_record(want)}, "
                           f"seen {rm.decode_record(got)}")
        for text in bad[:8]:
            self.dut._log.error("soak %d: %s", self.seed, text)
        assert not bad, f"seed {self.seed}: {len(bad)} ring records differ"
        assert not self.env.ram.faults, self.env.ram.faults[:4]
        self.count_compared("memory", len(collected))

    async def check_memory(self):
        env = self.env
        expected = self.expected_memory()
        start = env.cycle
        while len(self.collected) < len(expected):
            assert env.cycle - start < 400_000, \
                f"{len(self.collected)} of {len(expected)} records reached the host"
            await env.cycles(500)
        assert len(self.collected) == len(expected), \
            f"{len(self.collected)} records in memory, expected {len(expected)}"
        self.compare_memory(self.collected, expected)

    def check_memory_prefix(self):
        expected = self.expected_memory()
        assert len(self.collected) <= len(expected), \
            f"{len(self.collected)} records in memory, {len(expected)} formed"
        self.compare_memory(self.collected, expected[:len(self.collected)])

    def check_bank_windows(self):
        """every segment of every line with on-board W against the run that made it"""
        b = self.build
        seen = dict(self.env.seen)
        runs = {(run.epoch, run.block, run.segment): run for run in self.model.runs}
        problems = []
        for res in self.model.lines:
            record = seen.get(res.last_cycle + b.summary_cycle)
            if record is None or rm.record_type(record) != rm.REC_SUMMARY:
                problems.append(f"line {res.line}: no summary at its cycle")
                continue
            for seg, taken in enumerate(res.seg_banks):
                run = taken.run
                lost = res.pixel_no_stats[res.pixel_seg == seg].any()
                previous = runs.get((res.epoch, res.block - 1, seg))
                if (previous is not None and previous.outcome == "ok" and run is not previous
                        and not lost):
                    problems.append(f"line {res.line} (block {res.block}) segment {seg}: W "
                                    f"not from the run of block {previous.block}")
                if run is None:
                    continue
                if run.segment != seg or run.epoch != res.epoch or run.block >= res.block:
                    problems.append(f"line {res.line} (epoch {res.epoch}, block {res.block}) "
                                    f"segment {seg}: W from the run of segment {run.segment}, "
                                    f"block {run.block} in epoch {run.epoch}")
        for text in problems[:12]:
            self.dut._log.error("soak %d bank window: %s", self.seed, text)
        assert not problems, f"seed {self.seed}: {len(problems)} bank window faults"

    async def check_engine(self):
        """engine counters, status and interrupts against the model"""
        env, model = self.env, self.model
        values = await env.counters()
        for name in env_mod.FACTOR_COUNTERS:
            assert values[name] == model.counters[name], \
                f"{name}: expected {model.counters[name]}, seen {values[name]}"
        status = await env.read(env_mod.REG_STATUS)
        active = model.banks[model.active]
        self.expect(bool(status & env_mod.ST_STALE) == model.stale,
                    f"STATUS 0x{status:x}, model stale {model.stale} with a "
                    f"{'valid' if active.valid else 'invalid'} "
                    f"{'host' if active.host else 'on-board'} active bank")
        assert bool(status & env_mod.ST_LOW_COUNT) == model.low_count_status, \
            f"STATUS 0x{status:x}, model low count {model.low_count_status}"
        assert bool(status & env_mod.ST_ACTIVE_VALID) == model.banks[model.active].valid, \
            f"STATUS 0x{status:x}, model active bank valid {model.banks[model.active].valid}"
        assert not status & env_mod.ST_FACT_RUN, f"STATUS 0x{status:x} with no run"
        irq = await env.read(env_mod.REG_IRQ_STATUS)
        for bit, event in ((env_mod.IRQ_PIVOT, "pivot"), (env_mod.IRQ_LOW_COUNT, "low_count")):
            assert bool(irq & bit) == (event in model.irq_events), \
                f"IRQ_STATUS 0x{irq:x}, model events {model.irq_events}"

        # Records of a line whose own run failed keep the stale bit of the
        # line's cycle 1, also those that leave the tap after the failure.
        # Those count where the failure marked the bank, seen in the next line.
        step3 = 3 + STEP_LENGTHS[self.build.det_bands][0]
        stale_next = {res.line - 1: res.stale for res in model.lines}
        for run in model.runs:
            res = run.line
            if res is None or run.outcome not in ("pivot", "range", "abort"):
                continue
            self.compared["failed-run records"] += len(res.records)
            if stale_next.get(res.line, model.stale) and not res.stale:
                self.compared["after failure"] += sum(
                    1 for cycle, _ in res.records if cycle >= run.start + step3)

        unscored = [record for res in model.lines for _, record in res.records if res.no_stats]
        stale = sum(1 for record in unscored if record & stale_bit(record))
        self.compared["unscored records"] += len(unscored)
        self.compared["unscored stale"] += stale
        self.log("engine counters %s, %d records of unscored lines, %d of them stale",
                 {name: values[name] for name in env_mod.FACTOR_COUNTERS}, len(unscored), stale)

    async def check_registers(self, label):
        """STATUS.SEGMENTED, FACT_STATUS, UPLOAD_SEG and every SEG_STATUS, with
        no run and no line schedule in progress"""
        env, m, b = self.env, self.model, self.build
        self.seg_figures["register checks"] += 1
        status = await env.read(env_mod.REG_STATUS)
        self.expect(bool(status & env_mod.ST_SEGMENTED) == m.segmented,
                    f"{label}: STATUS 0x{status:x}, mode in force segmented {m.segmented}")
        fact = await env.read(env_mod.REG_FACT_STATUS)
        self.expect(fact == m.fact_status,
                    f"{label}: FACT_STATUS 0x{fact:x}, expected 0x{m.fact_status:x}")
        held = await env.read(env_mod.REG_UPLOAD_SEG)
        self.expect(held == m.upload_seg, f"{label}: UPLOAD_SEG {held}, expected {m.upload_seg}")
        for seg in range(b.segments):
            value = await env.read(env_mod.REG_SEG_STATUS + 4 * seg)
            want = m.seg_status(seg)
            fields = SEG_BANK_FIELDS
            if seg in m.active_segments:
                fields |= SEG_FILL_FIELDS
            self.expect(value & fields == want & fields,
                        f"{label}: SEG_STATUS_{seg} 0x{value:x}, expected 0x{want:x} in "
                        f"0x{fields:x}, mode in force segmented {m.segmented}")
        if b.segments < 8:
            resp = await env.axil.read(env_mod.REG_SEG_STATUS + 4 * b.segments, 4)
            self.expect(int(resp.resp) == env_mod.RESP_SLVERR,
                        f"{label}: SEG_STATUS_{b.segments} read with response {int(resp.resp)}")

    def count_segment_figures(self):
        f, m = self.seg_figures, self.model
        f["segmented lines"] += sum(1 for res in m.lines if res.segmented)
        f["mode changes"] += sum(1 for res in m.lines if res.mode_change)
        f["segment restarts"] += len(m.seg_restarts)
        blocks = {res.line: (res.epoch, res.block) for res in m.lines}
        f["segment restarts at a block start"] += sum(
            1 for line, _ in m.seg_restarts if blocks.get(line) != blocks.get(line - 1))
        for run in m.runs:
            if run.segmented:
                f[f"run {run.segment} {run.outcome}"] += 1

    async def check_errors(self):
        env = self.env
        counts = {kind: await env.error_counts(mem) for kind, mem in MEM_ID.items()}
        uncorrectable = {kind: c["uncorrectable"] for kind, c in counts.items()}
        self.log("uncorrectable per memory %s, double-bit upsets %s", uncorrectable,
                 dict(self.doubles))
        for kind, count in uncorrectable.items():
            if self.doubles[kind]:
                assert count >= self.doubles[kind], \
                    f"{kind}: {count} uncorrectable, {self.doubles[kind]} double-bit upsets"
            else:
                assert count == 0, f"{kind}: {count} uncorrectable without a double-bit upset"
        if sum(self.doubles.values()):
            irq = await env.read(env_mod.REG_IRQ_STATUS)
            assert irq & env_mod.IRQ_UNCORR, f"IRQ_STATUS 0x{irq:x}"


# ============================================================================
# Tests
# ============================================================================
async def soak(dut, seed):
    lines = int(os.environ.get("SOAK_LINES", "0")) or SLOTS_DEFAULT
    dut._log.info("soak seed %d (rerun with SOAK_SEED=%d and the test test_soak)", seed, seed)
    runner = Soak(dut, seed, lines)
    await runner.run()
    assert not runner.failures, f"seed {seed}: {runner.failures}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_soak(dut):
    await soak(dut, int(os.environ.get("SOAK_SEED", str(SEED_DEFAULT))))


def fixed_seed(seed):
    async def body(dut):
        await soak(dut, seed)
    body.__name__ = f"test_soak_seed_{seed}"
    body.__qualname__ = body.__name__
    return cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")(body)


for _seed in SEEDS_FIXED:
    globals()[f"test_soak_seed_{_seed}"] = fixed_seed(_seed)
