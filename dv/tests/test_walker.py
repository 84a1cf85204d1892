# ============================================================================
# test_walker.py : walker sweep periods under back-to-back lines
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

import rxd_env as env_mod
import rxd_model as rm
from ram_paths import ram_table, ram_words, resolve
from rxd_env import bring_up, fit_host_coefficients, send_scene

TIMEOUT_MS = 40

SWEPT = ("ring", "W bank", "mu bank", "band map", "mask")


# ============================================================================
# Full-sweep periods
# ============================================================================
def sweep_periods(build):
    """cycles within which a walker reads every word of its memory"""
    sc = build.slot_cycles
    d = build.det_bands
    mask_words = rm.ceil_div(build.pixels, 32)
    return {
        "ring":     2 * build.ring_words + d,
        "W bank":   rm.ceil_div(build.w_words, sc - build.w_words) * sc,
        "mu bank":  rm.ceil_div(d, sc - d) * sc,
        "band map": 2 * d + 2,
        "mask":     2 * mask_words + 2,
    }


# ============================================================================
# Walker monitor
# ============================================================================
class WalkedRam:
    """reads of one walker, checked against the period while the sweep is on"""

    def __init__(self, kind, path, wrapper, words, period):
        self.kind = kind
        self.path = path
        self.go = wrapper.walk_go
        self.addr = wrapper.walk_addr
        self.enable = wrapper.i_sweep_en
        self.words = words
        self.period = period
        self.on = False
        self.last = [0] * words
        self.since = 0
        self.checked = 0
        self.span = 0
        self.reads = 0
        self.worst = 0
        self.misses = []

    def open(self, cycle):
        self.on = True
        self.since = cycle
        self.last = [cycle - 1] * self.words

    def close(self, cycle):
        for addr, last in enumerate(self.last):
            self.note(addr, last, cycle)
        self.span += cycle - self.since
        if cycle - self.since >= self.period:
            self.checked += cycle - self.since - self.period + 1
        self.on = False

    def note(self, addr, last, cycle):
        if cycle - last > self.period:
            self.misses.append((addr, last + 1, cycle - 1))

    def sample(self, cycle):
        enabled = int(self.enable.value)
        if enabled and not self.on:
            self.open(cycle)
        elif not enabled and self.on:
            self.close(cycle)
        if self.on and int(self.go.value):
            addr = int(self.addr.value)
            if self.last[addr] >= self.since:
                self.worst = max(self.worst, cycle - self.last[addr])
            self.note(addr, self.last[addr], cycle)
            self.last[addr] = cycle
            self.reads += 1


class WalkerMonitor:
    def __init__(self, env, periods):
        self.env = env
        top, table = ram_table(env.dut)
        self.rams = []
        for kind in SWEPT:
            for path in table[kind]:
                # Bank RAMs of segments above 0 are never valid in the
                # global mode, so their walkers stay idle
                if kind in ("W bank", "mu bank") and "g_seg[0]" not in path:
                    continue
                wrapper_path = path.rpartition(".")[0]
                # The global mode sweeps region 0 of a ring entry alone
                words = ram_words(top, path)
                if kind == "ring":
                    words = env.build.ring_words
                self.rams.append(WalkedRam(kind, wrapper_path, resolve(top, wrapper_path),
                                           words, periods[kind]))
        self.window_read = env.dut.u_dut.u_ring.i_win_rd
        self.runs = []
        self.running = False
        self.task = None

    async def _run(self):
        budget = self.env.build.factor_cycles
        while self.running:
            await FallingEdge(self.env.dut.clk)
            cycle = self.env.cycle
            for ram in self.rams:
                ram.sample(cycle)

            # Window reads, grouped by run
            if int(self.window_read.value):
                if not self.runs or cycle - self.runs[-1][0] > budget:
                    self.runs.append([cycle, 0])
                self.runs[-1][1] += 1

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        await self.task
        for ram in self.rams:
            if ram.on:
                ram.close(self.env.cycle)


# ============================================================================
# Test
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_walker_sweep_period(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb, d = probe.block_lines, probe.window_blocks, probe.det_bands
    lines = bl * (wb + 3) + 1

    # Thresholds scale with D, so that the window keeps its pixels and no
    # run ends in a statistics restart that would empty the ring
    env, scene, _ = await bring_up(dut, lines=lines, flag=(9 * d // 4) << 16,
                                   excl=(7 * d // 4) << 16)
    b = env.build
    periods = sweep_periods(b)

    # Both banks valid before the walkers are watched. The upload waits for
    # the first line's schedule, whose cycle 0 swaps in the first bank.
    await send_scene(env, scene, 2, 1)
    await env.drain()
    wm, ew, mu, _, _ = fit_host_coefficients(scene.x[2:4].reshape(-1, b.det_bands),
                                             load_shift=8)
    await env.upload(wm, ew, mu)

    monitor = WalkerMonitor(env, periods)
    monitor.start()
    await send_scene(env, scene, 3, lines - 1)
    await env.drain()
    await monitor.stop()
    periods_seen = [res.last_cycle - prev.last_cycle
                    for prev, res in zip(env.model.lines, env.model.lines[1:])]
    dut._log.info("%d lines at periods %d to %d cycles, LINE_MIN %d", len(env.model.lines),
                  min(periods_seen), max(periods_seen), b.line_min)

    problems = []
    run_reads = [count for _, count in monitor.runs]
    dut._log.info("window reads of %d runs: %s", len(run_reads), run_reads)
    for first, count in monitor.runs:
        if count > b.ring_words + b.det_bands:
            problems.append(f"stimulus: run from cycle {first}; expected: at most "
                            f"{b.ring_words + b.det_bands} window reads; seen: {count}")
    for kind in SWEPT:
        rams = [r for r in monitor.rams if r.kind == kind]
        checked = [r for r in rams if r.checked]
        dut._log.info("%-9s period %6d, %d of %d swept for a full period, longest gap %d",
                      kind, periods[kind], len(checked), len(rams),
                      max((r.worst for r in rams), default=0))
        for ram in rams:
            for addr, first, last in ram.misses[:4]:
                problems.append(
                    f"stimulus: lines every {b.line_min}+ cycles; expected: {ram.kind} "
                    f"{ram.path} word {addr} read by its walker within {ram.period} "
                    f"cycles; seen: no walker read from cycle {first} to {last}")
            if ram.reads == 0 or not ram.checked:
                if kind != "ring":
                    problems.append(f"{kind} {ram.path}: never swept for a full period "
                                    f"({ram.span} cycles enabled, {ram.reads} walker reads)")
        if kind == "ring":
            used = [r for r in rams if r.reads]
            if len(checked) < wb + 1 or len(checked) < len(used):
                problems.append(f"ring: {len(checked)} entries swept for a full period, "
                                f"{len(used)} swept at all, expected at least {wb + 1}")
    for text in problems[:16]:
        dut._log.error(text)
    assert not problems, f"{len(problems)} walker problems"

    env.check_tap()
    await env.check_memory()
    await env.check_counters()
