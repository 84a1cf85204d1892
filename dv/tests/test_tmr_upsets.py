# ============================================================================
# test_tmr_upsets.py : single-copy upsets in every triplicated register
# ============================================================================

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, Lock, ReadOnly

import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID
from rxd_env import (EXCL_D, FLAG_D, RxdEnv, compare_records, fit_host_coefficients,
                     make_scene, small_bandmap)
from register_port import ORDERS, PHASES, RegisterPort
from test_factor_top import check_bank_windows
from tmr_paths import (COPIES, PARAMETERS, PORT_UNIT, TmrUpsets, bit_ranges, copy_states,
                       discover, elaborate)

TIMEOUT_MS = 40

SEED_DEFAULT = 23
RING_RECORDS = 512

# Upsets for each copy bit over the paced length of the run, so that every
# copy bit has been flipped with about a quarter of the run to go. The
# cycles between two upsets are drawn evenly from 1 to a bound set by the
# copy bit count, and never more than UPSET_SPACING_MOST.
UPSETS_PER_COPY_BIT = 4 / 3
UPSET_SPACING_MOST = 16

# Cycles between two sweeps of the static registers
SWEEP_SPACING = (1, 40)

# Registers named in a failure message, at most
NAMED_MOST = 24

# Rough floor on the instance count of any build. The inventory test checks
# the exact set against the elaboration.
TMR_LEAST = 50

# Flag threshold of the upset run, low enough for a few flags in every line
FLAG_UPSETS = 10 << 16

# Control flip: bit 20 of FLAG_THR_LO takes the flag threshold from 18.0 to 2.0
CONTROL_BIT = 20

REG_FACT_STATUS = 0x00BC
FACT_REGS = {
    "range_fails":   0x00A8,
    "fact_discards": 0x00AC,
    "fact_stops":    0x00B0,
    "fact_abandons": 0x00B4,
    "fact_starts":   0x00B8,
}
MODEL_COUNTERS = ("accepted", "short", "long", "overrun", "table_err", "pivot_fails",
                  "fact_aborts", "low_counts", "fact_runs")

# STATUS bits that the model does not give: the busy flags of the tables
STATUS_OPEN = env_mod.ST_BANDMAP_BUSY | env_mod.ST_MASK_BUSY


# ============================================================================
# Register expectations
# ============================================================================
class Registers:
    """register reads against the model, with host writes kept apart by a lock"""

    def __init__(self, env):
        self.env = env
        self.lock = Lock()
        self.irq_enable = 0
        self.reads = 0
        self.problems = []
        self.polling = False

    def static(self):
        """{name: (address, value)} of the registers that only the host changes"""
        env, model, b = self.env, self.env.model, self.env.build
        values = {
            "ID":          (env_mod.REG_ID, env_mod.ID_VALUE),
            "BUILD0":      (env_mod.REG_BUILD0, b.det_bands | b.lanes << 8
                            | b.block_lines << 12 | b.window_blocks << 17),
            "BUILD1":      (env_mod.REG_BUILD1, b.pixels | b.in_bands << 16),
            "SLOT_CYCLES": (env_mod.REG_SLOT_CYCLES, b.slot_cycles),
            "REC_BASE":    (env_mod.REG_REC_BASE, b.rec_base),
            "LINE_MIN":    (env_mod.REG_LINE_MIN, b.line_min),
            "CTRL":        (env_mod.REG_CTRL, (env_mod.CTRL_ENABLE if model.enable else 0)
                            | (env_mod.CTRL_HOST_MODE if model.host_mode else 0)),
            "SAT_LEVEL":   (env_mod.REG_SAT_LEVEL, model.sat_level),
            "FLAG_THR_LO": (env_mod.REG_FLAG_LO, model.flag_thr & 0xFFFFFFFF),
            "FLAG_THR_HI": (env_mod.REG_FLAG_HI, model.flag_thr >> 32),
            "EXCL_THR_LO": (env_mod.REG_EXCL_LO, model.excl_thr & 0xFFFFFFFF),
            "EXCL_THR_HI": (env_mod.REG_EXCL_HI, model.excl_thr >> 32),
            "LOAD_SHIFT":  (env_mod.REG_LOAD_SHIFT, model.load_shift),
            "MIN_COUNT":   (env_mod.REG_MIN_COUNT, model.min_count),
            "RING_BASE":   (env_mod.REG_RING_BASE, env.ring_base & ~0xF),
            "RING_SIZE":   (env_mod.REG_RING_SIZE, env.ring_size),
            "RING_TAIL":   (env_mod.REG_RING_TAIL, env.ram.tail),
            "IRQ_ENABLE":  (env_mod.REG_IRQ_ENABLE, self.irq_enable),
        }
        for band, (first, width) in enumerate(model.bandmap_shadow):
            values[f"BANDMAP_{band}"] = (env_mod.REG_BANDMAP + 4 * band,
                                         first | (width - 1) << 8)
        for word in range((b.pixels + 31) // 32):
            bits = sum(model.mask_shadow[p] << (p - 32 * word)
                       for p in range(32 * word, min(32 * word + 32, b.pixels)))
            values[f"MASK_{word}"] = (env_mod.REG_MASK + 4 * word, bits)
        return values

    async def check(self, name, address, expected, problems=None, mask=0xFFFFFFFF):
        value = await self.env.read(address)
        self.reads += 1
        if (value ^ expected) & mask:
            text = (f"{name} read 0x{value:x} at cycle {self.env.cycle}, "
                    f"model 0x{expected:x}")
            (self.problems if problems is None else problems).append(text)
        return value

    async def sweep(self, problems=None):
        for name in list(self.static()):
            async with self.lock:
                address, expected = self.static()[name]
                await self.check(name, address, expected, problems)

    async def rewrite(self, refused):
        """a write that changes nothing, so that writes also meet the lines"""
        name, address, value, expected = (
            ("ID", env_mod.REG_ID, 0, env_mod.RESP_SLVERR) if refused else
            ("IRQ_ENABLE", env_mod.REG_IRQ_ENABLE, self.irq_enable, env_mod.RESP_OKAY))
        async with self.lock:
            response = await self.env.write(address, value, expect=None)
        if response != expected:
            self.problems.append(f"{name} write at cycle {self.env.cycle}: "
                                 f"response {response}, expected {expected}")

    async def poll(self, rng):
        """the static registers over and over, with a write after each sweep, until stop"""
        self.polling = True
        sweeps = 0
        while self.polling:
            await self.sweep()
            await self.rewrite(refused=sweeps % 2)
            sweeps += 1
            await self.env.cycles(rng.randint(*SWEEP_SPACING))

    async def stop(self, task):
        self.polling = False
        await task

    async def write(self, action):
        async with self.lock:
            await action()


# ============================================================================
# Checks against the model
# ============================================================================
async def wait_run_and_writer(env, timeout=20_000):
    """the last line's records, its run and the writer's bursts are done"""
    b, model = env.build, env.model
    end = model.prev_last + rm.INGEST_LAT + b.sched_cycles + 16
    if model.runs and model.runs[-1].line is model.lines[-1]:
        end = max(end, model.runs[-1].start + b.factor_cycles + 16)
    await env.wait_cycle(end)
    start = env.cycle
    while True:
        head = await env.read(env_mod.REG_RING_HEAD)
        if head == len(model.tap) % env.ring_size or env.cycle - start > timeout:
            return head
        await env.cycles(32)


async def state_problems(env, registers, head, line_done=True):
    """counters, STATUS, FACT_STATUS, interrupts, memory errors and HEAD"""
    model = env.model
    problems = []
    active = model.banks[model.active]
    inactive = model.banks[1 - model.active]

    async def read(name, address, expected, mask=0xFFFFFFFF):
        return await registers.check(name, address, expected, problems, mask)

    for name in MODEL_COUNTERS:
        await read(name, env_mod.COUNTERS[name], model.counters[name])
    for name, address in FACT_REGS.items():
        await read(name, address, model.counters[name])
    await read("FACT_STATUS", REG_FACT_STATUS, model.fact_status)
    await read("LINE_PERIOD", env_mod.COUNTERS["period"], model.period)
    await read("RECORDS", env_mod.COUNTERS["records"], len(model.tap))
    await read("REC_DROP_FULL", env_mod.COUNTERS["drop_full"], 0)
    await read("REC_DROP_UNC", env_mod.COUNTERS["drop_uncorr"], 0)
    if head != len(model.tap) % env.ring_size:
        problems.append(f"RING_HEAD {head}, model {len(model.tap) % env.ring_size}")

    status = (env_mod.ST_READY
              | (env_mod.ST_BANDMAP_REFUSED if model.bandmap_refused else 0)
              | (env_mod.ST_TABLE_ERR if model.table_bad else 0)
              | (env_mod.ST_ACTIVE_VALID if active.valid else 0)
              | (env_mod.ST_ACTIVE_HOST if active.valid and active.host else 0)
              | (env_mod.ST_ACTIVE_BANK if model.active else 0)
              | (env_mod.ST_PENDING if inactive.pending else 0)
              | (env_mod.ST_STALE if model.stale else 0)
              | (env_mod.ST_UPLOAD_OPEN if model.upload_open else 0)
              | (env_mod.ST_LOW_COUNT if model.low_count_status else 0))
    await read("STATUS", env_mod.REG_STATUS, status, mask=0x7FFF & ~STATUS_OPEN)

    # LINE_DONE is cleared after every check, so it is set only by a later line
    drops = sum(model.counters[k] for k in ("short", "long", "overrun", "table_err"))
    irq = ((env_mod.IRQ_LINE_DONE if line_done else 0)
           | (env_mod.IRQ_LINE_DROP if drops else 0)
           | (env_mod.IRQ_PIVOT if "pivot" in model.irq_events else 0)
           | (env_mod.IRQ_BANDMAP_REFUSED if "bandmap_refused" in model.irq_events else 0)
           | (env_mod.IRQ_LOW_COUNT if "low_count" in model.irq_events else 0))
    await read("IRQ_STATUS", env_mod.REG_IRQ_STATUS, irq, mask=0x1FF)

    # No memory word is upset, so no memory reports an error
    for kind, mem in MEM_ID.items():
        for offset, field in enumerate(("corrected", "uncorrectable", "not written")):
            await read(f"ERR_{mem} {field} ({kind})", 0x100 + 16 * mem + 4 * offset, 0)
    await read("LOG_STATUS", env_mod.REG_LOG_STATUS, 0, mask=0x11F)
    return problems


def tap_problems(env):
    expected = sorted(env.model.tap)
    seen = sorted(env.seen)
    return compare_records(expected, seen, env.model)


def first_tap_fault(env):
    """cycle of the first record that differs from the model, or None"""
    expected = sorted(env.model.tap)
    seen = sorted(env.seen)
    for k in range(max(len(expected), len(seen))):
        want = expected[k] if k < len(expected) else None
        got = seen[k] if k < len(seen) else None
        if want is None or got is None or want[0] != got[0]:
            return min(r[0] for r in (want, got) if r is not None)
        if want[1] != got[1]:
            return want[0]
    return None


def memory_problems(env, head):
    """records below HEAD against the model, for a ring that has not wrapped"""
    records = [r for _, r in sorted(env.model.tap)]
    problems = []
    for k in range(min(len(records), head)):
        got = env.ram.record(k)
        if got != records[k]:
            problems.append(f"ring record {k}: expected {rm.decode_record(records[k])}, "
                            f"seen {rm.decode_record(got)}")
    problems += [f"memory port: {fault}" for fault in env.ram.faults]
    return problems


# ============================================================================
# Stimulus
# ============================================================================
async def configure(env, registers, lines, flag=FLAG_D, seed=3):
    """tables, thresholds, ring, a host bank for the first blocks, then on-board statistics"""
    b = env.build
    bandmap = small_bandmap(b)
    scene = make_scene(b, bandmap, lines, seed=seed)
    scene.saturate(3, 1, bandmap[0][0])

    async def setup():
        await env.set_ring(RING_RECORDS)
        accepted, status = await env.load_bandmap(bandmap)
        assert accepted and not status & env_mod.ST_BANDMAP_REFUSED, f"STATUS 0x{status:x}"
        await env.load_mask((5,))
        await env.set_thresholds(flag, EXCL_D)
        await env.set_ctrl(True, True)
        wm, ew, mu, _, _ = fit_host_coefficients(scene.x[:2].reshape(-1, b.det_bands),
                                                 load_shift=8)
        await env.upload(wm, ew, mu)
        await env.set_engine(load_shift=8, min_count=0)
        registers.irq_enable = env_mod.IRQ_PIVOT | env_mod.IRQ_LOW_COUNT | env_mod.IRQ_UNCORR
        await env.write(env_mod.REG_IRQ_ENABLE, registers.irq_enable)
        await env.set_ctrl(True, False)

    await registers.write(setup)
    return scene


async def host_traffic(env, registers, line):
    """writes between lines, each one taking effect at the next first beat"""
    model = env.model

    async def thresholds():
        flag = FLAG_UPSETS + (line % 2) * (2 << 16)
        excl = EXCL_D + (line % 3) * (1 << 16)
        await env.set_thresholds(flag, excl)

    async def load_shift():
        await env.set_engine(load_shift=8 + line % 2)

    async def mask():
        for _ in range(200):
            if not await env.read(env_mod.REG_STATUS) & env_mod.ST_MASK_BUSY:
                break
        else:
            raise AssertionError("mask still busy")
        await env.load_mask((5, line % env.build.pixels))

    await registers.write(thresholds)
    if line % 2:
        await registers.write(load_shift)
    if line % 4 == 1:
        await registers.write(mask)
    assert model.enable and not model.host_mode


async def quiet_check(env, registers):
    """after a line: every register and ring entry against the model, then LINE_DONE and TAIL"""
    head = await wait_run_and_writer(env)
    problems = await state_problems(env, registers, head)
    problems += await window_problems(env, registers, read_words=False)

    async def release():
        await env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_LINE_DONE)
        await env.set_tail(head)

    await registers.write(release)
    return problems


async def window_problems(env, registers, read_words=True):
    """ring entries through the diagnostic window against an exact recompute"""
    problems = []

    async def window():
        try:
            await env.check_window(read_words=read_words)
        except AssertionError as fault:
            problems.append(f"ring window: {fault}")

    await registers.write(window)
    return problems


def upset_spacing(copy_bits, cycles):
    """least and most cycles between two upsets"""
    mean = cycles / (UPSETS_PER_COPY_BIT * copy_bits)
    return 1, max(1, min(UPSET_SPACING_MOST, round(2 * mean - 1)))


async def upset_loop(env, upsets, rng, port, spacing):
    dut = env.dut
    while True:
        await env.cycles(rng.randint(*spacing))
        await FallingEdge(dut.clk)
        upset = upsets.inject(env.cycle, port.phases)
        if upset is not None:
            await ReadOnly()
            upsets.landed(upset)


def upsets_before(upsets, cycle, count=8):
    """the upsets ahead of a cycle, as text for a failure report"""
    before = [entry for entry in upsets.log if entry[0] <= cycle][-count:]
    return [f"cycle {c}: {path}.{COPIES[copy]}.q_r bit {bit}" for c, path, copy, bit in before]


def unit_counts(paths, log=None):
    units = Counter(path.split(".")[0] for path in paths)
    if log is None:
        return dict(sorted(units.items()))
    hits = Counter(path.split(".")[0] for _, path, _, _ in log)
    return {unit: f"{hits[unit]} upsets over {units[unit]}" for unit in sorted(units)}


def copy_ranges(copies):
    """{copy: bits} as text, for example u_copy_0 bit 0-3, u_copy_2 bit 7"""
    return ", ".join(f"{copy} bit {bit_ranges(bits)}" for copy, bits in copies.items())


def named(table, show):
    """the first NAMED_MOST entries of {path: items}, as text"""
    text = "; ".join(f"{path} {show(items)}" for path, items in sorted(table.items())[:NAMED_MOST])
    more = len(table) - NAMED_MOST
    return text + (f"; and {more} more registers" if more > 0 else "")


# ============================================================================
# Inventory
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_tmr_inventory(dut):
    env = RxdEnv(dut)
    await env.reset(wait_ready=False)
    b = env.build
    walked = sorted(discover(dut.u_dut))
    params = dict(zip(PARAMETERS, (b.pixels, b.in_bands, b.det_bands, b.lanes, b.block_lines,
                                   b.window_blocks, b.fifo_words, b.segments)))
    listed, listing = elaborate(os.getcwd(), params)
    widths = {path: len(copy_states(dut.u_dut, path)[0]) for path in walked}
    dut._log.info("%d triplicated registers, %d bits a copy, per unit %s", len(walked),
                  sum(widths.values()), unit_counts(walked))
    dut._log.info("elaboration listing %s: %d instances, %d bits a copy", listing,
                  len(listed), sum(listed.values()))
    assert walked == sorted(listed), \
        (f"walked only {sorted(set(walked) - set(listed))}, "
         f"listed only {sorted(set(listed) - set(walked))}")
    for path in walked:
        states = copy_states(dut.u_dut, path)
        assert all(len(state) == listed[path] for state in states), \
            f"{path}: copies of {[len(s) for s in states]} bits, WIDTH {listed[path]}"
    assert len(walked) >= TMR_LEAST, f"{len(walked)} instances, expected at least {TMR_LEAST}"


# ============================================================================
# Single-copy upsets
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_tmr_upsets(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = bl * (wb + 4)
    env = RxdEnv(dut)
    await env.reset()
    model = env.model
    assert (probe.pixels + 1) * lines < RING_RECORDS, "the memory ring would wrap"
    seed = int(os.environ.get("TMR_SEED", str(SEED_DEFAULT)))
    dut._log.info("upset seed %d (rerun with TMR_SEED)", seed)
    rng = random.Random(seed)
    upsets = TmrUpsets(dut, seed)
    spacing = upset_spacing(upsets.copy_bits, lines * probe.line_min)
    dut._log.info("%d triplicated registers, %d bits a copy, %d copy bits, per unit %s",
                  len(upsets.paths), upsets.bits, upsets.copy_bits, unit_counts(upsets.paths))
    dut._log.info("%d to %d cycles between upsets over %d lines of %d cycles", *spacing,
                  lines, probe.line_min)
    assert len(upsets.paths) >= TMR_LEAST, \
        f"{len(upsets.paths)} instances, expected at least {TMR_LEAST}"
    assert upsets.port_paths, f"no triplicated register in {PORT_UNIT}"

    # Upsets from the first register write to the last check, with the
    # register traffic in varied channel order
    port = RegisterPort(env, random.Random(seed + 2))
    registers = Registers(env)
    injector = cocotb.start_soon(upset_loop(env, upsets, rng, port, spacing))
    scene = await configure(env, registers, lines, flag=FLAG_UPSETS)
    poller = cocotb.start_soon(registers.poll(random.Random(seed + 1)))

    # Window fill, one run a block and its swap
    problems = []
    for line in range(lines):
        await env.send_line(scene.beats(2 + line))
        problems += [f"after line {line}: {text}" for text in await quiet_check(env, registers)]
        await host_traffic(env, registers, line)

    # Ring entries word by word, then one last sweep
    await env.drain()
    problems += await window_problems(env, registers)
    head = await wait_run_and_writer(env)
    problems += await state_problems(env, registers, head, line_done=False)
    await registers.stop(poller)
    await registers.sweep()
    injector.cancel()

    figures = upsets.figures()
    dut._log.info("upsets: %s", figures)
    dut._log.info("upsets per unit: %s", unit_counts(upsets.paths, upsets.log))
    dut._log.info("register port: %s, %s", port.figures(), upsets.port_figures())
    dut._log.info("%d register reads against the model, %d records, runs %s", registers.reads,
                  len(model.tap), [(r.block, r.outcome) for r in model.runs])

    # Outputs and reads against the model
    tap = tap_problems(env)
    if tap:
        cycle = first_tap_fault(env)
        dut._log.error("first record fault at cycle %s, upsets before it: %s", cycle,
                       upsets_before(upsets, cycle))
    memory = memory_problems(env, head)
    problems = tap + memory + registers.problems + problems
    for text in problems[:16]:
        dut._log.error("%s", text)
    assert not problems, f"{len(problems)} differences from the model under upsets"
    check_bank_windows(env)

    # The run really swept the registers and the design
    assert not upsets.missed, f"upsets that did not land: {upsets.missed[:4]}"
    assert figures["instances hit"] == len(upsets.paths), figures
    unflipped = upsets.unflipped()
    assert not unflipped, \
        (f"{sum(len(bits) for bits in unflipped.values())} register bits never flipped in any "
         f"copy: {named(unflipped, lambda bits: 'bit ' + bit_ranges(bits))}")
    unflipped = upsets.unflipped_copies()
    assert not unflipped, \
        (f"{sum(len(bits) for copies in unflipped.values() for bits in copies.values())} "
         f"of {upsets.copy_bits} copy bits never flipped: {named(unflipped, copy_ranges)}")
    gaps = upsets.phase_gaps(PHASES)
    assert not gaps, \
        (f"{len(gaps)} registers of {PORT_UNIT} never upset in a transfer phase: "
         f"{named(gaps, lambda phases: '(' + ', '.join(phases) + ')')}")
    assert all(port.orders[order] for order in ORDERS) and port.held["B"] and port.held["R"], \
        port.figures()
    assert figures["upsets"] >= 20 * len(upsets.paths), figures
    assert [r.outcome for r in model.runs] == ["ok"] * (lines // bl - wb), \
        [(r.block, r.outcome) for r in model.runs]
    assert any(res.host for res in model.lines) and not model.lines[-1].no_stats
    assert not model.lines[-1].host

    # Every upset copy has been refreshed by its vote
    await FallingEdge(dut.clk)
    split = [path for path in upsets.paths
             if len({int(state.value) for state in upsets.states[path]}) != 1]
    assert not split, f"copies still differ in {split}"


# ============================================================================
# Control: the same bit in all three copies
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_tmr_all_copies_flipped(dut):
    lines = 4
    env = RxdEnv(dut)
    await env.reset()
    registers = Registers(env)
    scene = await configure(env, registers, lines)

    # The flag threshold's register, found by the value that the host wrote
    top = dut.u_dut
    flag = FLAG_D & 0xFFFFFFFF
    found = [path for path in discover(top)
             if {int(state.value) for state in copy_states(top, path)} == {flag}]
    assert len(found) == 1, f"registers holding FLAG_THR_LO 0x{flag:x}: {found}"
    path = found[0]

    await env.send_line(scene.beats(2))
    assert not await quiet_check(env, registers)

    # The register's own assertions see the triple upset, and are switched
    # off so that the comparison with the model alone must find it
    dut.checks_off.value = 1
    await FallingEdge(dut.clk)
    cycle = env.cycle
    for state in copy_states(top, path):
        state.value = int(state.value) ^ (1 << CONTROL_BIT)
    dut._log.info("control: bit %d of %s flipped in all three copies at cycle %d",
                  CONTROL_BIT, path, cycle)
    await FallingEdge(dut.clk)
    held = {int(state.value) for state in copy_states(top, path)}
    assert held == {flag ^ (1 << CONTROL_BIT)}, f"copies hold {held}"

    for line in range(1, lines):
        await env.send_line(scene.beats(2 + line))
    await env.drain()
    head = await wait_run_and_writer(env, timeout=2_000)
    tap = tap_problems(env)
    memory = memory_problems(env, head)
    state = await state_problems(env, registers, head)
    await registers.sweep()
    for label, texts in (("tap", tap), ("memory", memory), ("registers", state),
                         ("static registers", registers.problems)):
        dut._log.info("control, %s: %d differences, first %s", label, len(texts), texts[:2])

    # The upset must be seen on the tap, in memory and in the threshold's read-back
    assert tap, "three upset copies left the tap unchanged"
    assert first_tap_fault(env) > cycle
    assert memory, "three upset copies left the memory ring unchanged"
    assert any(text.startswith("FLAG_THR_LO") for text in registers.problems), \
        registers.problems
