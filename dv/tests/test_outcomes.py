# ============================================================================
# test_outcomes.py : run outcomes and bad words reported once
# ============================================================================

import cocotb
import numpy as np

import factor_cases
import factor_model
import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, flip_bits, ram_table, read_word
from rxd_env import FLAG_D, bring_up, finish, fit_host_coefficients
from test_factor_top import (after_run, block_shape, check_bank_windows, check_factor_state,
                             entry_of, last_run, mu_written, onboard_up, ring_upset_in_run,
                             run_start, uniform_rows, upload_done_in_run, upload_unfinished,
                             work_mu, work_ram)
from upset_checks import inject, w_word0

TIMEOUT_MS = 60

THR_NEVER = rm.D_MAX
MASK_DATA = (1 << 32) - 1

# ============================================================================
# Outcome registers
# ============================================================================
REG_FACT_STATUS = 0x00BC

FACT_REGS = {
    "pivot_fails":   0x0090,
    "fact_aborts":   0x009C,
    "low_counts":    0x00A0,
    "fact_runs":     0x00A4,
    "range_fails":   0x00A8,
    "fact_discards": 0x00AC,
    "fact_stops":    0x00B0,
    "fact_abandons": 0x00B4,
    "fact_starts":   0x00B8,
}

# Outcomes that add up to FACT_STARTS (RANGE_FAILS is part of PIVOT_FAILS)
ENDED = ("fact_runs", "low_counts", "pivot_fails", "fact_aborts", "fact_discards",
         "fact_stops", "fact_abandons")

GOOD, LOW_COUNT, PIVOT, RANGE, ABORT, DISCARD, STOP, ABANDON = range(1, 9)
CAUSE_HOST, CAUSE_UPLOAD, CAUSE_PENDING = 1 << 4, 1 << 5, 1 << 6

# Step lengths P, C, I and O of the tested triangles
STEP_LENGTHS = {
    8:  (170, 654, 377, 49),
    12: (298, 1188, 714, 95),
    36: (2140, 11336, 9495, 707),
    64: (6473, 51810, 48359, 2149),
}


def step5_cycles(build):
    """first cycle of step 5 and the run end cycle, from the run start"""
    p, c, i, o = STEP_LENGTHS[build.det_bands]
    return 5 + p + c + i, 6 + p + c + i + o


# ============================================================================
# Stimulus
# ============================================================================
class Stream:
    """scene rows sent one line after another"""

    def __init__(self, env, scene, row=2):
        self.env = env
        self.scene = scene
        self.row = row

    async def line(self):
        await self.env.send_line(self.scene.beats(self.row))
        self.row += 1

    async def line_in_background(self):
        task = await self.env.line_in_background(self.scene.beats(self.row))
        self.row += 1
        return task

    def next_starts_run(self):
        model = self.env.model
        b = self.env.build
        if model.restart_armed or model.restart_request or model.bandmap_commit:
            return False
        return (model.block_line % b.block_lines == 0
                and model.block_line // b.block_lines >= b.window_blocks)

    async def to_run(self):
        """lines up to the one that starts the next run"""
        while not self.next_starts_run():
            await self.line()


# ============================================================================
# Checks
# ============================================================================
async def fact_registers(env):
    values = {name: await env.read(addr) for name, addr in FACT_REGS.items()}
    values["status"] = await env.read(REG_FACT_STATUS)
    return values


async def check_outcome(env, expected, label):
    """every outcome counter and FACT_STATUS against the model and the expected code"""
    model = env.model
    values = await fact_registers(env)
    problems = []
    for name in FACT_REGS:
        if values[name] != model.counters[name]:
            problems.append(f"{name}: expected {model.counters[name]}, seen {values[name]}")
    if values["status"] != expected or model.fact_status != expected:
        problems.append(f"FACT_STATUS: expected 0x{expected:x} (model 0x{model.fact_status:x}), "
                        f"seen 0x{values['status']:x}")
    ended = sum(values[name] for name in ENDED) & 0xFFFFFFFF
    if values["fact_starts"] != ended:
        problems.append(f"FACT_STARTS {values['fact_starts']} against {ended} outcomes")
    env.dut._log.info("%s: FACT_STATUS 0x%x, %s", label, values["status"],
                      {n: values[n] for n in FACT_REGS})
    for text in problems:
        env.dut._log.error("%s: %s", label, text)
    assert not problems, f"{label}: {problems}"
    await check_factor_state(env)
    return values


async def check_started(env, label):
    """FACT_STARTS counts at the run start, ahead of the outcome"""
    await env.wait_cycle(run_start(env) + 8)
    starts = await env.read(FACT_REGS["fact_starts"])
    status = await env.read(env_mod.REG_STATUS)
    ended = 0
    for name in ENDED:
        ended += await env.read(FACT_REGS[name])
    assert status & env_mod.ST_FACT_RUN, f"{label}: no run in progress, STATUS 0x{status:x}"
    assert starts == env.model.counters["fact_starts"] == ended + 1, \
        f"{label}: FACT_STARTS {starts}, model {env.model.counters['fact_starts']}, " \
        f"{ended} outcomes"


async def run_with(env, stream, label, during=None):
    """send the line that starts a run, act during it and wait for its end"""
    task = await stream.line_in_background()
    run = last_run(env)
    await check_started(env, label)
    if during:
        await during(run)
    await task
    await after_run(env)
    return run


# ============================================================================
# Outcomes
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_outcome_sequence(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 14)
    env, scene = await onboard_up(dut, lines, irq=env_mod.IRQ_PIVOT | env_mod.IRQ_LOW_COUNT)
    b, model = env.build, env.model
    stream = Stream(env, scene)
    deviations = []
    values = await fact_registers(env)
    assert all(v == 0 for v in values.values()), f"after reset {values}"

    # Good run
    await stream.to_run()
    run = await run_with(env, stream, "good")
    assert run.outcome == "ok"
    await check_outcome(env, GOOD, "good")

    # Discard by HOST_MODE
    await stream.to_run()
    await env.set_ctrl(True, True)
    run = await run_with(env, stream, "discard by HOST_MODE")
    assert run.outcome == "discarded"
    await check_outcome(env, DISCARD | CAUSE_HOST, "discard by HOST_MODE")
    await env.set_ctrl(True, False)

    # Discard by an open upload, which needs HOST_MODE too
    await stream.to_run()
    await env.set_ctrl(True, True)
    wm, ew, mu, _, _ = fit_host_coefficients(scene.x[2:6].reshape(-1, b.det_bands),
                                             load_shift=8)
    await env.upload_begin(wm, ew, mu)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_UPLOAD_OPEN, f"STATUS 0x{status:x}"
    run = await run_with(env, stream, "discard by an open upload")
    assert run.outcome == "discarded"
    await check_outcome(env, DISCARD | CAUSE_HOST | CAUSE_UPLOAD, "discard by an open upload")
    await env.set_ctrl(True, False)
    status = await env.read(env_mod.REG_STATUS)
    assert not status & (env_mod.ST_UPLOAD_OPEN | env_mod.ST_PENDING), f"STATUS 0x{status:x}"

    # Discard by a pending bank: the upload ends and HOST_MODE clears in step 1
    await stream.to_run()
    await upload_unfinished(env, wm, ew, mu)

    async def upload_done(run):
        await upload_done_in_run(env)

    run = await run_with(env, stream, "discard by a pending bank", upload_done)
    assert run.outcome == "discarded"
    await check_outcome(env, DISCARD | CAUSE_PENDING, "discard by a pending bank")

    # Good run after the host bank swaps in
    await stream.to_run()
    run = await run_with(env, stream, "good after host")
    assert run.outcome == "ok"
    await check_outcome(env, GOOD, "good after host")

    # Stop by HOST_MODE in the middle of step 5
    step5, end = step5_cycles(b)
    await stream.to_run()
    accepted = []

    async def stop(run):
        start = run_start(env)
        target = start + (step5 + end) // 2
        await env.wait_cycle(target - 3)

        def note():
            model.set_ctrl(True, True)
            model.stop_run()

        cycle, resp = await env.raw_write(env_mod.REG_CTRL,
                                          env_mod.CTRL_ENABLE | env_mod.CTRL_HOST_MODE, note)
        assert resp == env_mod.RESP_OKAY
        accepted.append(cycle - start)
        assert start + step5 + 2 <= cycle <= start + end - 4, \
            f"HOST_MODE write accepted at cycle {cycle - start} of the run, " \
            f"step 5 is {step5} to {end - 1}"

    run = await run_with(env, stream, "stop in step 5", stop)
    dut._log.info("HOST_MODE set at cycle %d of the run (step 5 from %d, run end %d)",
                  accepted[0], step5, end)
    assert run.outcome == "stop"

    # A run ended in step 5 by HOST_MODE leaves every stale flag as it was
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_PENDING, f"STATUS 0x{status:x} after a stop"
    if status & env_mod.ST_STALE:
        deviations.append(f"stop in step 5: STATUS 0x{status:x}, STALE not expected")
        dut._log.error(deviations[-1])
        model.stale = True
    await check_outcome(env, STOP, "stop in step 5")
    await env.set_ctrl(True, False)

    # Abort by a double-bit work RAM word that step 5 reads
    await stream.to_run()
    top, path = work_ram(env)
    previous = work_mu(env, top, path)

    async def work_upset(run):
        band = await mu_written(env, top, path, run, previous)
        inject(env, "work RAM", path, 2 * b.tri + band, (0, 1))
        model.work_ram_error()

    run = await run_with(env, stream, "abort", work_upset)
    assert run.outcome == "abort"
    await check_outcome(env, ABORT, "abort")

    # Low count, then a statistics restart from the next line
    await stream.to_run()
    await env.set_engine(min_count=0xFFFF_FFFF)
    run = await run_with(env, stream, "low count")
    assert run.outcome == "low_count"
    await env.set_engine(min_count=0)
    await check_outcome(env, LOW_COUNT, "low count")

    # Pivot failure on a uniform window, with a restart command during the run
    centre = np.rint(scene.x[2:2 + bl * wb].reshape(-1, b.det_bands).mean(axis=0))
    uniform_rows(scene, stream.row, bl * wb, centre.astype(np.int64))
    await stream.to_run()

    async def restart(run):
        await env.write(env_mod.REG_CMD, env_mod.CMD_STATS_RESTART)
        model.stats_restart()

    run = await run_with(env, stream, "pivot", restart)
    assert run.outcome == "pivot"
    await check_outcome(env, PIVOT, "pivot")

    # The restart line finds the engine idle: nothing is abandoned
    epoch = model.epoch
    await stream.line()
    assert model.epoch != epoch
    values = await check_outcome(env, PIVOT, "restart line")
    assert values["fact_abandons"] == 0
    await finish(env)
    check_bank_windows(env)
    dut._log.info("outcomes %s", [(r.block, r.outcome) for r in model.runs])
    assert not deviations, deviations


def wrap_frames(build, bandmap, rows):
    """lines whose binned pixels are the given rows, split over each bin's inputs"""
    frames = []
    for first in range(0, len(rows), build.pixels):
        raw = np.zeros((build.in_bands, build.pixels), dtype=np.int64)
        for p, row in enumerate(rows[first:first + build.pixels]):
            for band, (start, width) in enumerate(bandmap):
                value = int(row[band])
                for k in range(width):
                    part = value // width + (1 if k < value % width else 0)
                    raw[start + k, p] = part
        frames.append(rm.raw_to_beats(raw))
    return frames


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_outcome_range(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb, d = probe.block_lines, probe.window_blocks, probe.det_bands
    rows = factor_cases.wrap_pixels(d)
    window = bl * wb * probe.pixels
    assert window == len(rows), f"window of {window} pixels, the range case has {len(rows)}"

    # Bins of 2, 2 and 4 inputs hold the large bands of the range case below
    # SAT_LEVEL, the other bands take one input each
    widths = [2, 2, 4] + [1] * (d - 3)
    bandmap, pos = [], 0
    for width in widths:
        bandmap.append((pos, width))
        pos += width
    assert pos <= probe.in_bands, f"{pos} inputs needed"
    env, _, _ = await bring_up(dut, host=False, lines=2, mask=(), flag=FLAG_D,
                               excl=THR_NEVER, bandmap=bandmap)
    await env.set_engine(load_shift=63, min_count=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_PIVOT)
    model = env.model
    frames = wrap_frames(env.build, bandmap, rows)
    count, sums, packed = 0, [0] * d, [0] * (d * (d + 1) // 2)
    for row in rows:
        count += 1
        for i in range(d):
            sums[i] += row[i]
        for e, (i, j) in enumerate(rm.tri_pairs(d)):
            packed[e] += row[i] * row[j]
    expected = factor_model.factorize(count, sums, packed, d, 63, 0)
    assert expected.status == "range", expected.status

    for beats in frames:
        await env.send_line(beats)
    task = await env.line_in_background(frames[0])
    run = last_run(env)
    await check_started(env, "range")
    await task
    await after_run(env)
    assert run.outcome == "range", run.outcome
    values = await check_outcome(env, RANGE, "range")
    assert values["pivot_fails"] == 1 and values["range_fails"] == 1
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_PIVOT and int(dut.irq.value) == 1, f"IRQ_STATUS 0x{irq:x}"
    await finish(env)


# ============================================================================
# Bad words reported once
# ============================================================================
async def uncorrectable(env, kind):
    counts = await env.error_counts(MEM_ID[kind])
    status, log = await env.error_log()
    entries = [e for e in log if e["dbl"] and e["mem"] == MEM_ID[kind]]
    return counts["uncorrectable"], entries, status


async def expect_reports(env, kind, count, addresses, label):
    seen, entries, status = await uncorrectable(env, kind)
    env.dut._log.info("%s: %s uncorrectable count %d, log (LOG_STATUS 0x%x) %s", label,
                      kind, seen, status, entries)
    assert seen == count, f"{label}: ERR +4 of {kind} {seen}, expected {count}"
    assert len(entries) == count, f"{label}: {len(entries)} log entries, expected {count}"
    assert all((e["inst"], e["addr"]) in addresses for e in entries), \
        f"{label}: log {entries}, expected {addresses}"
    return entries


TABLES = {
    "mask":     (env_mod.REG_MASK, MASK_DATA),
    "band map": (env_mod.REG_BANDMAP, (1 << 10) - 1),
}


def shadow_word0(model, table):
    if table == "mask":
        return sum(1 << k for k, v in enumerate(model.mask_shadow[:32]) if v)
    first, width = model.bandmap_shadow[0]
    return first | (width - 1) << 8


async def active_copy(env, table):
    """the copy of a table that a shadow write of word 0 leaves unchanged"""
    top, rams = ram_table(env.dut)
    paths = rams[table]
    addr, data = TABLES[table]
    before = [read_word(top, p, 0) & data for p in paths]
    value = shadow_word0(env.model, table)
    await env.write(addr, value ^ 0x100)
    after = [read_word(top, p, 0) & data for p in paths]
    await env.write(addr, value)
    changed = [k for k in range(len(paths)) if after[k] != before[k]]
    assert len(changed) == 1, f"{table} copies {before} became {after} on a shadow write"
    return paths[1 - changed[0]]


async def commit_table(env, scene, table):
    if table == "mask":
        await env.load_mask([5])
    else:
        accepted, _ = await env.load_bandmap(scene.bandmap)
        assert accepted


async def report_once_table(dut, table):
    env, scene, _ = await bring_up(dut, lines=20)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_TABLE_ERR | env_mod.IRQ_UNCORR)
    model = env.model
    stream = Stream(env, scene)
    top, _ = ram_table(dut)
    await stream.line()
    await stream.line()
    drops = 4

    # First upset in the active copy: every line dropped, one report
    path = await active_copy(env, table)
    assert flip_bits(top, path, 0, [0, 1]) is not None
    model.table_error(table)
    for _ in range(drops):
        await stream.line()
    await env.drain()
    counters = await env.check_counters()
    assert counters["table_err"] == drops, counters
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_TABLE_ERR, f"STATUS 0x{status:x}"
    first = await expect_reports(env, table, 1, {(e, 0) for e in range(16)}, "first upset")
    place = {(first[0]["inst"], 0)}

    # Commit, swap and background copy rewrite the word, then swap it back in
    for _ in range(2):
        await commit_table(env, scene, table)
        await stream.line()
        await stream.line()
    assert await active_copy(env, table) == path, "two commits did not swap the copies back"
    await expect_reports(env, table, 1, place, "after the rewrite")
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_TABLE_ERR, f"STATUS 0x{status:x}"

    # Second upset in the same word: reported once more
    assert flip_bits(top, path, 0, [2, 3]) is not None
    model.table_error(table)
    for _ in range(drops):
        await stream.line()
    await env.drain()
    counters = await env.check_counters()
    assert counters["table_err"] == 2 * drops, counters
    await expect_reports(env, table, 2, place, "second upset")

    # Repair and clean lines
    await commit_table(env, scene, table)
    await stream.line()
    await stream.line()
    await finish(env)
    await expect_reports(env, table, 2, place, "end")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_report_once_mask(dut):
    await report_once_table(dut, "mask")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_report_once_bandmap(dut):
    await report_once_table(dut, "band map")


def bandmap_word(model, word):
    first, width = model.bandmap_shadow[word]
    return first | (width - 1) << 8


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_report_once_two_words(dut):
    env, scene, _ = await bring_up(dut, lines=16)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    model = env.model
    stream = Stream(env, scene)
    top, rams = ram_table(dut)
    await stream.line()

    # Two bad words in the shadow copy of the band map, swept during lines
    active = await active_copy(env, "band map")
    shadow = [p for p in rams["band map"] if p != active][0]
    first, second = 2, 5
    for word in (first, second):
        assert flip_bits(top, shadow, word, [0, 1]) is not None
    for _ in range(2):
        await stream.line()
    await env.drain()
    entries = await expect_reports(env, "band map", 2, {(e, w) for e in range(16)
                                                        for w in (first, second)}, "two upsets")
    assert sorted(e["addr"] for e in entries) == [first, second], entries
    place = {(entries[0]["inst"], w) for w in (first, second)}

    # The second is rewritten first, goes bad again and is counted once more
    await env.write(env_mod.REG_BANDMAP + 4 * second, bandmap_word(model, second))
    await stream.line()
    await expect_reports(env, "band map", 2, place, "second rewritten")
    assert flip_bits(top, shadow, second, [2, 3]) is not None
    for _ in range(2):
        await stream.line()
    entries = await expect_reports(env, "band map", 3, place, "second bad again")
    assert sorted(e["addr"] for e in entries) == [first, second, second], entries

    # Then the first
    await env.write(env_mod.REG_BANDMAP + 4 * first, bandmap_word(model, first))
    assert flip_bits(top, shadow, first, [4, 5]) is not None
    for _ in range(2):
        await stream.line()
    await finish(env)
    entries = await expect_reports(env, "band map", 4, place, "end")
    assert sorted(e["addr"] for e in entries) == [first, first, second, second], entries


async def diag_read(env, entry, word, limit=400):
    await env.write(env_mod.REG_DIAG + env_mod.DIAG_SEL, entry | (word << 16))
    for _ in range(limit):
        status = await env.read(env_mod.REG_DIAG + env_mod.DIAG_STATUS)
        if status & 1:
            return status
    raise AssertionError(f"diagnostic read of entry {entry} word {word} hung")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_report_once_ring(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 10)
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model
    stream = Stream(env, scene)
    _, rams = ram_table(dut)
    await stream.to_run()
    await env.drain()

    # First upset: word 0 of the newest window block, at the run start
    victim = wb - 1
    entry = await entry_of(env, victim)
    path = rams["ring"][entry]
    task = await stream.line_in_background()
    run = await ring_upset_in_run(env, task, path, 0, (3, 4), victim)
    await after_run(env)
    assert run.outcome == "ok" and victim not in run.blocks, (run.outcome, run.blocks)
    for _ in range(3):
        status = await diag_read(env, entry, 0)
        dut._log.info("diagnostic read of the bad word: DIAG_STATUS 0x%x", status)
    for _ in range(2):
        await stream.line()
    table = await env.ring_table()
    assert table[entry]["state"] == rm.ENTRY_DEAD, table[entry]
    await expect_reports(env, "ring", 1, {(entry, 0)}, "first upset")

    # Lines until the entry holds a new complete block that a run will read
    second = None
    while stream.row < 2 + lines - 1:
        if stream.next_starts_run():
            await env.drain()
            table = await env.ring_table()
            newest = model.block_line // bl - 1
            if (table[entry]["state"] == rm.ENTRY_COMPLETE
                    and table[entry]["block"] == newest):
                second = newest
                break
        await stream.line()
    assert second is not None, "the entry never held a new block"
    await expect_reports(env, "ring", 1, {(entry, 0)}, "after the rewrite")
    task = await stream.line_in_background()
    run = await ring_upset_in_run(env, task, path, 0, (3, 4), second)
    await after_run(env)
    assert run.outcome == "ok" and second not in run.blocks, (run.outcome, run.blocks)
    await diag_read(env, entry, 0)
    await stream.line()
    await stream.line()
    await expect_reports(env, "ring", 2, {(entry, 0)}, "second upset")
    await finish(env)
    await check_factor_state(env)
    dut._log.info("ring period %d cycles, lines every %d", 2 * b.ring_words + b.det_bands,
                  b.line_min)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_report_once_w_bank(dut):
    probe = env_mod.build_from_env(dut)
    bl = probe.block_lines
    env, scene, _ = await bring_up(dut, lines=6 * bl + 4)
    b, model = env.build, env.model
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    stream = Stream(env, scene)
    top, rams = ram_table(dut)
    await stream.line()
    await env.drain()

    # First upset in word 0 of the active host bank
    owners = [p for p in rams["W bank"]
              if (read_word(top, p, 0) or 0) & ((1 << 96) - 1) == w_word0(model.banks[model.active])]
    assert len(owners) == 1, f"W word 0 found in {owners}"
    path = owners[0]
    assert flip_bits(top, path, 0, [0, 1]) is not None
    model.invalidate_active_bank()
    for _ in range(bl - 1 + bl):
        await stream.line()
    await env.drain()
    first = await expect_reports(env, "W bank", 1, {(e, 0) for e in range(4)}, "first upset")
    instance = first[0]["inst"]

    # A second upload goes to the other bank, a third rewrites the bad one
    for rows in ((2, 4), (4, 6)):
        wm, ew, mu, _, _ = fit_host_coefficients(
            scene.x[rows[0]:rows[1]].reshape(-1, b.det_bands), load_shift=8)
        await env.upload(wm, ew, mu)
        for _ in range(bl):
            await stream.line()
    await env.drain()
    word = read_word(top, path, 0) & ((1 << 96) - 1)
    assert word == w_word0(model.banks[model.active]), "the bad bank is not active again"
    await expect_reports(env, "W bank", 1, {(instance, 0)}, "after the rewrite")

    # Second upset in the same word
    assert flip_bits(top, path, 0, [0, 1]) is not None
    model.invalidate_active_bank()
    for _ in range(bl):
        await stream.line()
    await finish(env)
    await expect_reports(env, "W bank", 2, {(instance, 0)}, "second upset")
    no_stats = [res.no_stats for res in model.lines]
    dut._log.info("no-statistics lines %s", no_stats)
    assert no_stats == ([False] + [True] * (2 * bl - 1) + [False] * (2 * bl)
                        + [True] * bl), no_stats
