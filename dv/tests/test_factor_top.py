# ============================================================================
# test_factor_top.py : top-level tests with on-board statistics
# ============================================================================

import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import factor_model
import rx_float
import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, UpsetInjector, ram_table, read_word, storage
from rxd_env import EXCL_D, FLAG_D, bring_up, finish, send_scene, small_bandmap
from scene import Scene
from upset_checks import inject

TIMEOUT_MS = 40

THR_NEVER = rm.D_MAX
WORK_DATA = (1 << 32) - 1

# Targets against float64
SCORE_TARGET = 2.0 ** -10
FLAG_MARGIN = 0.01


# ============================================================================
# Set-up and stimulus
# ============================================================================
def block_shape(dut):
    """BLOCK_LINES and WINDOW_BLOCKS of the build"""
    probe = env_mod.build_from_env(dut)
    return probe.block_lines, probe.window_blocks


async def onboard_up(dut, lines, flag=FLAG_D, excl=EXCL_D, load_shift=8, min_count=0,
                     irq=0, seed=3, mask=(5,)):
    env, scene, _ = await bring_up(dut, host=False, lines=lines, flag=flag, excl=excl,
                                   seed=seed, mask=mask)
    await env.set_engine(load_shift=load_shift, min_count=min_count)
    await env.write(env_mod.REG_IRQ_ENABLE, irq | env_mod.IRQ_UNCORR)
    return env, scene


def run_start(env):
    return env.model.prev_last + rm.INGEST_LAT


def last_run(env):
    """the run that the last accepted line started"""
    model = env.model
    run = model.runs[-1] if model.runs else None
    assert run is not None and run.line is model.lines[-1], \
        f"line {model.lines[-1].line} started no run"
    return run


async def after_run(env, margin=16):
    """wait until the run of the last line has certainly ended"""
    await env.wait_cycle(run_start(env) + env.build.factor_cycles + margin)


async def send_rows(env, scene, first, end):
    """scene rows 2 + first to 2 + end - 1, after the two rows of the host fit"""
    await send_scene(env, scene, 2 + first, end - first)


def uniform_rows(scene, first, count, vector):
    for line in range(first, first + count):
        scene.x[line] = vector
    scene.overrides = [o for o in scene.overrides if not first <= o[0] < first + count]


async def entry_of(env, block):
    table = await env.ring_table()
    found = [t["entry"] for t in table
             if t["state"] == rm.ENTRY_COMPLETE and t["block"] == block
             and t["epoch"] == env.model.epoch]
    assert len(found) == 1, f"block {block} in {table}"
    return found[0]


async def ring_upset_in_run(env, task, path, word, bits, victim, offset=0):
    """upset a ring word at a cycle of the run that the line of task starts"""
    run = last_run(env)
    await env.wait_cycle(run_start(env) + offset)
    inject(env, "ring", path, word, bits)
    env.model.ring_error(victim)
    await task
    return run


async def fact_run_end(env, limit=None):
    """poll STATUS.FACT_RUN from now until it falls; returns the cycle and poll period"""
    limit = limit or env.build.factor_cycles + 200
    await env.wait_cycle(run_start(env) + 1)
    start = env.cycle
    polls = []
    while True:
        status = await env.read(env_mod.REG_STATUS)
        polls.append(env.cycle)
        if not status & env_mod.ST_FACT_RUN:
            break
        assert env.cycle - start < limit, f"STATUS.FACT_RUN still set after {limit} cycles"
    assert len(polls) > 1, "STATUS.FACT_RUN was not set during the run"
    period = max(b - a for a, b in zip(polls, polls[1:]))
    return polls[-1], period


def ring_word_without_diagonal(build):
    """a ring word that holds no diagonal product and no band sum"""
    diagonal = {rm.tri_index(i, i) for i in range(build.det_bands)}
    words = [w for w in range(build.w_words)
             if not diagonal & set(range(4 * w, 4 * w + 4)) and 4 * w + 3 < build.tri]
    assert words, "every word holds a diagonal product"
    return words[-1]


def work_ram(env):
    top, rams = ram_table(env.dut)
    paths = rams.get("work RAM", [])
    assert len(paths) == 1, f"work RAM paths {paths}"
    return top, paths[0]


def work_mu(env, top, path):
    """the means in the work RAM, None where a word holds no data"""
    b = env.build
    return [read_word(top, path, 2 * b.tri + j) for j in range(b.det_bands)]


async def mu_written(env, top, path, run, previous):
    """wait until step 2 of the run writes a mean that differs from previous

    Returns the band of that mean.
    """
    b = env.build
    mu_base = 2 * b.tri
    count, sums, packed = env.model.window_sums(run.live)
    expected = factor_model.factorize(count, sums, packed, b.det_bands, run.load_shift,
                                      run.min_count)
    assert expected.status == "ok", expected.status
    band = next(j for j in range(b.det_bands)
                if previous[j] is None or previous[j] & WORK_DATA != expected.mu[j])
    limit = run_start(env) + b.factor_cycles
    while True:
        await FallingEdge(env.dut.clk)
        word = read_word(top, path, mu_base + band)
        if word is not None and word & WORK_DATA == expected.mu[band]:
            return band
        assert env.cycle < limit, f"mu of band {band} never reached the work RAM"


async def upload_unfinished(env, wm, ew, mu):
    """HOST_MODE and every word of an upload, without UPLOAD_DONE"""
    model = env.model
    await env.set_ctrl(True, True)
    await env.write(env_mod.REG_W_EXP, ew & 0xFF)
    assert model.upload_write()
    for band, value in enumerate(mu):
        await env.write(env_mod.REG_MU + 4 * band, value)
    for entry, value in enumerate(wm):
        await env.write(env_mod.REG_W + 4 * entry, value & 0xFFFFFF)
    inactive = model.banks[1 - model.active]
    inactive.wm, inactive.ew, inactive.mu = list(wm), ew, list(mu)


async def upload_done_in_run(env):
    """UPLOAD_DONE and HOST_MODE cleared with the run in progress"""
    await env.write(env_mod.REG_CMD, env_mod.CMD_UPLOAD_DONE)
    env.model.upload_done()
    await env.set_ctrl(True, False)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_FACT_RUN and status & env_mod.ST_PENDING, \
        f"STATUS 0x{status:x} after the upload"


# ============================================================================
# Checks
# ============================================================================
def window_blocks_of(field, run_block, window_blocks):
    """blocks named by a bank's window field for a run at the given block"""
    return sorted(run_block - a for a in range(1, window_blocks + 1)
                  if field >> (window_blocks - a) & 1)


def check_bank_windows(env):
    """every line's bank against the run that made it and the summary's window

    A line of block k takes the result of the run at block k - 1 whenever that
    run wrote its bank, so its W comes from blocks k - WINDOW_BLOCKS - 1 to
    k - 2 of its own epoch, less the blocks dead at the run.
    """
    b = env.build
    seen = dict(env.seen)
    runs = {(run.epoch, run.block): run for run in env.model.runs}
    problems = []
    for res in env.model.lines:
        record = seen.get(res.last_cycle + b.summary_cycle)
        if record is None or rm.record_type(record) != rm.REC_SUMMARY:
            problems.append(f"line {res.line}: no summary at its cycle")
            continue
        field = rm.decode_record(record)["window"]
        run = res.bank_run
        previous = runs.get((res.epoch, res.block - 1))
        if previous is not None and previous.outcome == "ok" and run is not previous:
            problems.append(f"line {res.line} (block {res.block}): W not from the run "
                            f"of block {previous.block}")
        if run is None:
            if field:
                problems.append(f"line {res.line}: window 0x{field:x} without on-board W")
            continue
        named = window_blocks_of(field, run.block, b.window_blocks)
        if named != sorted(run.blocks):
            problems.append(f"line {res.line}: window field 0x{field:x} names {named}, "
                            f"run of block {run.block} read {run.blocks}")
        if run.epoch != res.epoch or run.block >= res.block:
            problems.append(f"line {res.line} (epoch {res.epoch}, block {res.block}): W "
                            f"from the run of block {run.block} in epoch {run.epoch}")
        if not set(run.blocks) <= set(run.live):
            problems.append(f"line {res.line}: blocks {run.blocks} not live at the run")
    for text in problems[:12]:
        env.dut._log.error("bank window: %s", text)
    assert not problems, f"{len(problems)} bank window faults"


async def check_ring_log(env, words):
    """every injected ring word is counted and logged, and nothing else"""
    counts = await env.error_counts(MEM_ID["ring"])
    status, log = await env.error_log()
    ring_log = [e for e in log if e["mem"] == MEM_ID["ring"]]
    env.dut._log.info("ring errors %s, log (LOG_STATUS 0x%x) %s", counts, status, ring_log)
    logged = {(e["inst"], e["addr"]) for e in ring_log if e["dbl"]}
    assert counts["uncorrectable"] >= len(words), counts
    assert logged == set(words), f"logged {sorted(logged)}, injected {sorted(words)}"


async def check_factor_state(env, irq_bits=0):
    model = env.model
    values = await env.counters()
    for name in env_mod.FACTOR_COUNTERS:
        assert values[name] == model.counters[name], \
            f"{name}: expected {model.counters[name]}, seen {values[name]}"
    status = await env.read(env_mod.REG_STATUS)
    stale = bool(status & env_mod.ST_STALE)
    assert stale == model.stale, f"STATUS 0x{status:x}, model stale {model.stale}"
    low = bool(status & env_mod.ST_LOW_COUNT)
    assert low == model.low_count_status, \
        f"STATUS 0x{status:x}, model low count {model.low_count_status}"
    if model.run is None:
        assert not status & env_mod.ST_FACT_RUN, f"STATUS 0x{status:x} with no run"
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    for bit, event in ((env_mod.IRQ_PIVOT, "pivot"), (env_mod.IRQ_LOW_COUNT, "low_count")):
        assert bool(irq & bit) == (event in model.irq_events), \
            f"IRQ_STATUS 0x{irq:x}, model events {model.irq_events}"
    if irq_bits:
        assert irq & irq_bits == irq_bits, f"IRQ_STATUS 0x{irq:x}, expected 0x{irq_bits:x}"
        assert int(env.dut.irq.value) == 1
    env.dut._log.info("runs %s, counters %s",
                      [(r.block, r.outcome, f"0x{r.mask:x}") for r in model.runs],
                      {n: values[n] for n in env_mod.FACTOR_COUNTERS})
    return values, status


async def finish_all(env, irq_bits=0, memory=True):
    await finish(env, memory=memory)
    check_bank_windows(env)
    return await check_factor_state(env, irq_bits)


def outcomes(env):
    return [(r.block, r.outcome) for r in env.model.runs]


# ============================================================================
# Window fill and swaps
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_onboard_window_fill(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 4)
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model

    # Window fill, then one run per block
    await env.send_line(scene.beats(2))
    status = await env.read(env_mod.REG_STATUS)
    assert not status & (env_mod.ST_ACTIVE_VALID | env_mod.ST_FACT_RUN), f"STATUS 0x{status:x}"
    lengths = []
    for line in range(3, 2 + lines):
        await env.send_line(scene.beats(line))
        if model.runs and model.runs[-1].line is model.lines[-1]:
            end, period = await fact_run_end(env)
            lengths.append((end - run_start(env), period))
    dut._log.info("run lengths (cycles, poll period) %s, FACTOR_CYCLES %d", lengths,
                  b.factor_cycles)
    assert all(length <= b.factor_cycles for length, _ in lengths)
    spread = max(length for length, _ in lengths) - min(length for length, _ in lengths)
    assert spread <= max(period for _, period in lengths), f"run lengths differ {lengths}"
    await finish_all(env)
    await env.check_window()
    fill = bl * (wb + 1)
    assert [r.no_stats for r in model.lines] == [True] * fill + [False] * (lines - fill)
    assert outcomes(env) == [(k, "ok") for k in range(wb, wb + 4)], outcomes(env)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_VALID and not status & env_mod.ST_ACTIVE_HOST, \
        f"STATUS 0x{status:x}"


# ============================================================================
# Pivot failures
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_pivot_failure_midstream(dut):
    bl, wb = block_shape(dut)
    calm, flat = bl * (wb + 1), bl * wb
    after = bl * 3
    lines = calm + flat + after
    env, scene = await onboard_up(dut, lines, excl=THR_NEVER, irq=env_mod.IRQ_PIVOT)
    b, model = env.build, env.model

    # The scene turns uniform for one window, then calm again
    centre = np.rint(scene.x[2:2 + calm].reshape(-1, b.det_bands).mean(axis=0))
    uniform_rows(scene, 2 + calm, flat, centre.astype(np.int64))
    await send_rows(env, scene, 0, calm + flat)
    assert not model.stale
    await env.send_line(scene.beats(2 + calm + flat))
    failed = last_run(env)
    await after_run(env)
    assert failed.outcome == "pivot", outcomes(env)
    values, status = await check_factor_state(env, env_mod.IRQ_PIVOT)
    assert values["pivot_fails"] == 1 and status & env_mod.ST_STALE

    # Stale until the swap of the next good run
    await send_rows(env, scene, calm + flat + 1, lines)
    await finish_all(env, env_mod.IRQ_PIVOT)
    stale = [res.stale for res in model.lines]
    first = failed.line.line
    assert not any(stale[:first + 1]) and all(stale[first + 1:first + 2 * bl]), stale
    assert not any(stale[first + 2 * bl:]), stale
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_STALE, f"STATUS 0x{status:x}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_uniform_from_start(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 3)
    env, scene = await onboard_up(dut, lines, flag=0, irq=env_mod.IRQ_PIVOT)
    b = env.build
    uniform_rows(scene, 2, lines, scene.x[2, 0].copy())
    await send_rows(env, scene, 0, lines)
    values, _ = await finish_all(env, env_mod.IRQ_PIVOT)
    assert outcomes(env) == [(k, "pivot") for k in range(wb, wb + 3)], outcomes(env)
    assert values["pivot_fails"] == 3 and values["fact_runs"] == 0
    assert all(res.no_stats for res in env.model.lines)
    records = [rm.decode_record(r) for _, r in env.seen]
    assert len(records) == lines * b.pixels
    assert all(r["no_stats"] and r.get("score", "00000000") == "00000000" for r in records)


# ============================================================================
# Ring errors during a run
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_ring_error_at_swap(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 3)
    env, scene = await onboard_up(dut, lines)
    model = env.model
    await send_rows(env, scene, 0, bl * wb)
    await env.drain()

    # Word 0 of the newest window block, upset in the cycle of the swap
    victim = wb - 1
    entry = await entry_of(env, victim)
    top, rams = ram_table(dut)
    path = rams["ring"][entry]
    task = await env.line_in_background(scene.beats(2 + bl * wb))
    run = await ring_upset_in_run(env, task, path, 0, (3, 4), victim)
    await after_run(env)
    assert run.outcome == "ok" and run.blocks == [k for k in range(wb - 1)], \
        (run.outcome, run.blocks)

    await send_rows(env, scene, bl * wb + 1, lines)
    await finish_all(env, env_mod.IRQ_UNCORR)
    await env.check_window(read_words=False)
    assert model.lines[bl * (wb + 1)].bank_run is run
    await check_ring_log(env, {(entry, 0)})


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_ring_error_restart_then_abort(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 5)
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model
    top, rams = ram_table(dut)
    sums_word = b.w_words
    await send_rows(env, scene, 0, bl * wb)
    await env.drain()

    # First run: a band-sum word of the oldest block fails during collect
    victim = 0
    first_entry = await entry_of(env, victim)
    path = rams["ring"][first_entry]
    task = await env.line_in_background(scene.beats(2 + bl * wb))
    restarted = await ring_upset_in_run(env, task, path, sums_word, (5, 6), victim, offset=2)
    end, period = await fact_run_end(env)
    long_run = end - run_start(env)
    await after_run(env)
    assert restarted.outcome == "ok" and victim not in restarted.blocks, outcomes(env)

    # Second run, clean, for the length of one pass
    await send_rows(env, scene, bl * wb + 1, bl * (wb + 1))
    await env.send_line(scene.beats(2 + bl * (wb + 1)))
    clean = last_run(env)
    end, period_clean = await fact_run_end(env)
    pass_cycles = long_run - (end - run_start(env))
    resolution = max(period, period_clean)
    dut._log.info("restarted run %d cycles, clean run %d, one pass about %d (+-%d)",
                  long_run, end - run_start(env), pass_cycles, resolution)
    assert pass_cycles > 2 * resolution, f"pass length {pass_cycles} not measurable"
    assert long_run <= b.factor_cycles, f"restarted run of {long_run} cycles"
    await after_run(env)
    assert clean.outcome == "ok"
    await send_rows(env, scene, bl * (wb + 1) + 1, bl * (wb + 2))
    await env.drain()

    # Third run: one error in the first pass and one in the second
    run_block = wb + 2
    first_victim, second_victim = run_block - 1, run_block - 2
    third_entry = await entry_of(env, first_victim)
    fourth_entry = await entry_of(env, second_victim)
    first_path = rams["ring"][third_entry]
    second_path = rams["ring"][fourth_entry]
    second_word = ring_word_without_diagonal(b)
    task = await env.line_in_background(scene.beats(2 + bl * run_block))
    aborted = last_run(env)
    start = run_start(env)
    await env.wait_cycle(start)
    inject(env, "ring", first_path, 0, (7, 8))
    model.ring_error(first_victim, run_pass=1)
    await env.wait_cycle(start + pass_cycles + resolution)
    inject(env, "ring", second_path, second_word, (9, 10))
    model.ring_error(second_victim, run_pass=2)
    await task
    await after_run(env)
    assert aborted.outcome == "abort"
    values, status = await check_factor_state(env, env_mod.IRQ_UNCORR)
    assert values["fact_aborts"] == 1 and status & env_mod.ST_STALE
    assert status & env_mod.ST_ACTIVE_VALID, f"active bank lost, STATUS 0x{status:x}"

    # The next good run clears the stale bit at its swap
    await send_rows(env, scene, bl * run_block + 1, lines)
    await finish_all(env, env_mod.IRQ_UNCORR)
    assert not model.stale
    await check_ring_log(env, {(first_entry, sums_word), (third_entry, 0),
                               (fourth_entry, second_word)})
    await env.check_window(read_words=False)


# ============================================================================
# Configuration changes
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bandmap_change_onboard(dut):
    bl, wb = block_shape(dut)
    before, after = bl * (wb + 1) + 1, bl * (wb + 3)
    env, scene = await onboard_up(dut, before)
    b, model = env.build, env.model
    await send_rows(env, scene, 0, before)
    assert not model.lines[-1].no_stats
    old_epoch = model.epoch
    await after_run(env)

    new_map = small_bandmap(b, widths=(2, 1))
    accepted, _ = await env.load_bandmap(new_map)
    assert accepted
    other = Scene(b.pixels, b.in_bands, new_map, after, cond=1e2, sigma_max=150.0,
                  level=2000, seed=9)
    await send_scene(env, other, 0, after)
    await finish_all(env)
    fresh = model.lines[before:]
    refill = bl * (wb + 1)
    assert all(res.epoch != old_epoch for res in fresh)
    assert [res.no_stats for res in fresh] == [True] * refill + [False] * (after - refill)
    for res in fresh[refill:]:
        assert res.bank_run.epoch == res.epoch and min(res.bank_run.blocks) >= 0
    await env.check_window()
    table = await env.ring_table()
    epochs = {t["epoch"] for t in table if t["state"] == rm.ENTRY_COMPLETE}
    assert epochs == {model.epoch}, table


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_background_change(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    calm = bl * (wb + 2)
    change = bl * 2 + 1
    refill = bl * (wb + 2)
    lines = calm + change + refill
    per_block = (probe.pixels - 1) * bl
    min_count = per_block * (wb - 1) + per_block // 2
    env, scene = await onboard_up(dut, lines, min_count=min_count,
                                  irq=env_mod.IRQ_LOW_COUNT)
    b, model = env.build, env.model
    await send_rows(env, scene, 0, calm)
    old_epoch = model.epoch

    # A brighter background: every pixel scores above the exclusion threshold
    bright = Scene(b.pixels, b.in_bands, scene.bandmap, change + refill, cond=1e2,
                   sigma_max=150.0, level=6000, seed=21)
    low = None
    for k in range(change + refill):
        await env.send_line(bright.beats(k))
        if low is None and model.runs and model.runs[-1].outcome is None:
            await after_run(env)
            if model.runs[-1].outcome == "low_count":
                low = model.runs[-1]
                status = await env.read(env_mod.REG_STATUS)
                irq = await env.read(env_mod.REG_IRQ_STATUS)
                assert status & env_mod.ST_LOW_COUNT, f"STATUS 0x{status:x}"
                assert irq & env_mod.IRQ_LOW_COUNT and int(dut.irq.value) == 1, \
                    f"IRQ_STATUS 0x{irq:x}"
    assert low is not None, f"no low count outcome: {outcomes(env)}"
    values, _ = await finish_all(env, env_mod.IRQ_LOW_COUNT)
    assert values["low_counts"] == 1
    restart = next(res for res in model.lines if res.epoch != old_epoch)
    assert restart.line == low.line.line + 1 and restart.block == 0
    excluded = [int(res.excluded.sum()) for res in model.lines[calm:restart.line]]
    assert all(n == b.pixels for n in excluded), excluded
    newest = model.lines[-1]
    assert newest.bank_run is not None and newest.bank_run.epoch == newest.epoch
    await env.check_window()


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_host_mode_toggle(dut):
    bl, wb = block_shape(dut)
    onboard, hosted, back = bl * (wb + 2), bl * 2, bl * 3
    lines = onboard + hosted + back
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model
    await send_rows(env, scene, 0, onboard)

    # HOST_MODE set while a run is in steps 1 to 4: its result is discarded
    task = await env.line_in_background(scene.beats(2 + onboard))
    discarded = last_run(env)
    await env.wait_cycle(run_start(env) + 4)
    await env.set_ctrl(True, True)
    await task
    await after_run(env)
    assert discarded.outcome == "discarded", outcomes(env)
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_PENDING, f"STATUS 0x{status:x}"

    # A host upload between runs, swapped in at the next block
    fit = env_mod.fit_host_coefficients(scene.x[2:6].reshape(-1, b.det_bands), load_shift=8)
    await env.upload(*fit[:3])
    await send_rows(env, scene, onboard + 1, onboard + hosted)
    await after_run(env)

    # HOST_MODE cleared between runs: the host bank stays until a good run swaps
    await env.set_ctrl(True, False)
    await send_rows(env, scene, onboard + hosted, lines)
    await finish_all(env)
    kinds = [("host" if res.host else "onboard" if res.bank_run else "none")
             for res in model.lines[onboard:]]
    want = ["onboard"] * bl + ["host"] * hosted + ["onboard"] * (back - bl)
    assert kinds == want, kinds
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_ACTIVE_HOST, f"STATUS 0x{status:x}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_pending_bank_not_written(dut):
    bl, wb = block_shape(dut)
    onboard, rest = bl * (wb + 2), bl * 3
    lines = onboard + rest
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model
    await send_rows(env, scene, 0, onboard)
    await after_run(env)
    withdrawn = model.runs[-1]

    # Upload open across the run start, done and HOST_MODE cleared before step 5.
    # The upload also withdraws the pending result of the last run.
    wm, ew, mu, _, _ = env_mod.fit_host_coefficients(
        scene.x[2:6].reshape(-1, b.det_bands), load_shift=8)
    await upload_unfinished(env, wm, ew, mu)
    task = await env.line_in_background(scene.beats(2 + onboard))
    run = last_run(env)
    await env.wait_cycle(run_start(env) + 2)
    await upload_done_in_run(env)
    await task
    await after_run(env)
    assert run.outcome == "discarded" and withdrawn.outcome == "withdrawn", outcomes(env)

    # The host bank swaps in and stays until the next good run swaps
    await send_rows(env, scene, onboard + 1, lines)
    await finish_all(env)
    kinds = [("host" if res.host else "onboard" if res.bank_run else "none")
             for res in model.lines[onboard:]]
    assert kinds == ["onboard"] * bl + ["host"] * bl + ["onboard"] * (rest - 2 * bl), kinds


# ============================================================================
# Work RAM errors
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_work_ram(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 4)
    env, scene = await onboard_up(dut, lines)
    b, model = env.build, env.model
    top, path = work_ram(env)
    await send_rows(env, scene, 0, bl * (wb + 1))
    await env.drain()

    # Upset the mean of band j once step 2 has written it; step 5 reads it
    previous = work_mu(env, top, path)
    task = await env.line_in_background(scene.beats(2 + bl * (wb + 1)))
    run = last_run(env)
    band = await mu_written(env, top, path, run, previous)
    written = env.cycle - run_start(env)
    inject(env, "work RAM", path, 2 * b.tri + band, (0, 1))
    model.work_ram_error()
    await task
    await after_run(env)
    dut._log.info("mu of band %d written %d cycles after the run start", band, written)
    assert run.outcome == "abort"
    values, status = await check_factor_state(env, env_mod.IRQ_UNCORR)
    assert values["fact_aborts"] == 1 and status & env_mod.ST_STALE
    assert status & env_mod.ST_ACTIVE_VALID and not status & env_mod.ST_PENDING, \
        f"STATUS 0x{status:x}"
    counts = await env.error_counts(MEM_ID["work RAM"])
    assert counts["uncorrectable"] == 1, counts
    _, log = await env.error_log()
    assert any(e["dbl"] and e["mem"] == MEM_ID["work RAM"] for e in log), log

    await send_rows(env, scene, bl * (wb + 1) + 1, lines)
    await finish_all(env, env_mod.IRQ_UNCORR)
    assert not model.stale


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_single_bit_work_ram(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 4)
    env, scene = await onboard_up(dut, lines, flag=10 << 16)
    b, model = env.build, env.model
    injector = UpsetInjector(dut, seed=17, kinds=["work RAM"])
    rng = random.Random(17)
    words = len(storage(*work_ram(env)))
    per_run = max(1, words // (2 * (lines // bl - wb)))
    await send_rows(env, scene, 0, bl * wb + 1)
    end, _ = await fact_run_end(env)
    length = end - run_start(env)
    for line in range(bl * wb + 1, lines):
        task = await env.line_in_background(scene.beats(2 + line))
        if model.runs[-1].line is model.lines[-1]:
            start = run_start(env)
            for offset in sorted(rng.randrange(length) for _ in range(per_run)):
                await env.wait_cycle(start + offset)
                injector.inject()
        await task
    dut._log.info("%d single-bit work RAM upsets", len(injector.log))
    assert injector.log
    await finish_all(env)
    assert all(r.outcome == "ok" for r in model.runs), outcomes(env)
    counts = await env.error_counts(MEM_ID["work RAM"])
    dut._log.info("work RAM corrected %d, not written back %d", counts["corrected"],
                  counts["not_written"])
    assert counts["uncorrectable"] == 0 and counts["corrected"] > 0, counts


# ============================================================================
# Reset during a run
# ============================================================================
async def raw_read(env, addr):
    dut = env.dut
    dut.s_axil_araddr.value = addr
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            break
    dut.s_axil_arvalid.value = 0
    response = await env.axil.read_if.r_channel.recv()
    return int(response.rdata), int(response.rresp)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_run(dut):
    bl, wb = block_shape(dut)
    lines = bl * (wb + 2)
    env, scene = await onboard_up(dut, lines)
    b = env.build
    await send_rows(env, scene, 0, bl * wb)
    task = await env.line_in_background(scene.beats(2 + bl * wb))
    await env.wait_cycle(run_start(env) + 40)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_FACT_RUN, f"no run in progress, STATUS 0x{status:x}"
    await task

    # Reset with the run in progress, and a read and a write in the first cycle after
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.in_reset = True
    for _ in range(8):
        await FallingEdge(dut.clk)
    env.model.reset()
    env.seen = []
    dut.rst_n.value = 1
    env.in_reset = False
    read = cocotb.start_soon(raw_read(env, env_mod.REG_ID))
    write = cocotb.start_soon(env.raw_write(env_mod.REG_LOAD_SHIFT, 9))
    value, read_resp = await read
    accepted, write_resp = await write
    assert value == env_mod.ID_VALUE and read_resp == env_mod.RESP_OKAY
    assert write_resp == env_mod.RESP_OKAY
    env.model.set_load_shift(9)
    await env.wait_ready()
    assert await env.read(env_mod.REG_LOAD_SHIFT) == 9
    values = await env.counters()
    assert all(values[n] == 0 for n in env_mod.FACTOR_COUNTERS), values
    status = await env.read(env_mod.REG_STATUS)
    assert not status & (env_mod.ST_FACT_RUN | env_mod.ST_ACTIVE_VALID | env_mod.ST_PENDING
                         | env_mod.ST_STALE), f"STATUS 0x{status:x}"

    # On-board statistics again from block 0
    await env.set_ring(512)
    accepted, _ = await env.load_bandmap(scene.bandmap)
    assert accepted
    await env.load_mask([5])
    await env.set_thresholds(FLAG_D, EXCL_D)
    await env.set_ctrl(True, False)
    await send_rows(env, scene, 0, lines)
    await finish_all(env)
    assert env.model.lines[0].line == 0
    assert [r.outcome for r in env.model.runs] == ["ok", "ok"]
    assert not env.model.lines[-1].no_stats


# ============================================================================
# Targets against float64
# ============================================================================
COND_LIMIT = 1e5

# Bounds on the loaded condition number, one run each
IN_RANGE_BOUNDS = (1e2, 1e4, COND_LIMIT, COND_LIMIT)


def target_scene(build, runs, cond, seed):
    """the window fill and one block for each run's result"""
    lines = build.block_lines * (build.window_blocks + runs + 1)
    return Scene(build.pixels, build.in_bands, small_bandmap(build), lines, cond=cond,
                 sigma_max=150.0, level=2000, seed=seed)


def target_load_shift(build, scene, run, bound, mask=(5,)):
    """largest load shift that holds the window of a run at or below bound

    Nothing is excluded for its score, so the window of the run at block
    WINDOW_BLOCKS + run holds every pixel of its blocks but the masked ones.
    """
    bl, wb = build.block_lines, build.window_blocks
    kept = np.ones(build.pixels, dtype=bool)
    kept[list(mask)] = False
    window = scene.x[run * bl:(run + wb) * bl, kept].reshape(-1, build.det_bands)
    shifts = [shift for shift in range(48)
              if rx_float.condition_number(
                  rx_float.mean_covariance(window, load_shift=shift)[1]) <= bound]
    assert shifts, f"no load shift holds the loaded condition number under {bound:g}"
    return max(shifts)


async def target_runs(dut, scene, shifts):
    """runs at blocks WINDOW_BLOCKS onwards, each at its own load shift

    The load shift is sampled at the start of a run, so each is written
    before the first line of its block. Every pixel is flagged, so every
    score leaves as a record and is checked bit-exact.
    """
    env, _ = await onboard_up(dut, 2, flag=0, excl=THR_NEVER)
    b = env.build
    bl, wb = b.block_lines, b.window_blocks
    for line in range(scene.lines):
        block, offset = divmod(line, bl)
        if offset == 0 and wb <= block < wb + len(shifts):
            await env.set_engine(load_shift=shifts[block - wb])
        await env.send_line(scene.beats(line))
    await finish_all(env)
    runs = [(r.block, r.outcome, r.load_shift) for r in env.model.runs]
    assert runs[:len(shifts)] == [(wb + k, "ok", shift) for k, shift in enumerate(shifts)], \
        runs
    return env


def target_figures(env, bounds):
    """worst relative score error per run against float64, and flag disagreements

    Flags are compared at a threshold of 2 D, as every pixel is flagged.
    """
    b, model = env.build, env.model
    log = env.dut._log
    threshold = 2.0 * b.det_bands
    rows = {}
    flags, disagree = 0, []
    for res in model.lines:
        run = res.bank_run
        if run is None:
            continue
        mean, cov = rx_float.mean_covariance(model.window_vectors(run),
                                             load_shift=run.load_shift)
        exact = rx_float.rx_scores(res.x, mean, cov)
        fixed = np.array(res.scores, dtype=np.float64) / 65536.0
        seen = ~res.masked
        rel = float((np.abs(fixed[seen] - exact[seen]) / exact[seen]).max())
        if run.block not in rows:
            rows[run.block] = [bounds[run.block - b.window_blocks], run.load_shift,
                               rx_float.condition_number(cov), 0.0, 0]
        row = rows[run.block]
        row[3] = max(row[3], rel)
        row[4] += int(seen.sum())
        for p in np.flatnonzero(seen):
            if abs(exact[p] - threshold) <= FLAG_MARGIN * threshold:
                continue
            flags += 1
            if (fixed[p] >= threshold) != (exact[p] >= threshold):
                disagree.append((res.line, int(p), float(fixed[p]), float(exact[p])))
    for block, (bound, shift, cond, worst, count) in sorted(rows.items()):
        log.info("target: D %d, run of block %d, load shift %d, loaded condition %.3g "
                 "(bound %.3g): worst relative error %.3g (2^%.2f) over %d scores",
                 b.det_bands, block, shift, cond, bound, worst, np.log2(worst), count)
    log.info("target: %d flags compared against float64 at d >= %g, %d disagree %s",
             flags, threshold, len(disagree), disagree[:8])
    return list(rows.values()), flags, disagree


@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_factor_targets(dut):
    b = env_mod.build_from_env(dut)
    scene = target_scene(b, len(IN_RANGE_BOUNDS), 1e6, seed=41)
    shifts = [target_load_shift(b, scene, run, bound)
              for run, bound in enumerate(IN_RANGE_BOUNDS)]
    env = await target_runs(dut, scene, shifts)
    rows, flags, disagree = target_figures(env, IN_RANGE_BOUNDS)
    assert len(rows) == len(IN_RANGE_BOUNDS), f"{len(rows)} scored runs"
    assert all(cond <= COND_LIMIT for _, _, cond, _, _ in rows)
    assert max(cond for _, _, cond, _, _ in rows) >= COND_LIMIT / 2
    worst = max(row[3] for row in rows)
    dut._log.info("target: D %d, worst relative error %.3g (2^%.2f) at loaded condition "
                  "numbers up to 1e5", b.det_bands, worst, np.log2(worst))
    assert worst <= SCORE_TARGET, f"score error {worst:.3g} above 2^-10"
    assert flags and not disagree, f"{len(disagree)} of {flags} flags differ from float64"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_factor_target_beyond_range(dut):
    """a scene of condition number 1e6 at load shift 17, loaded condition near 1.5e5"""
    b = env_mod.build_from_env(dut)
    scene = target_scene(b, 2, 1e6, seed=34)
    env = await target_runs(dut, scene, [17, 17])
    rows, flags, disagree = target_figures(env, [1.5e5, 1.5e5])
    worst = max(row[3] for row in rows)
    assert max(cond for _, _, cond, _, _ in rows) > COND_LIMIT
    assert worst <= SCORE_TARGET, f"score error {worst:.3g} above 2^-10"
    assert not disagree, f"{len(disagree)} of {flags} flags differ from float64"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_factor_target_near_limit(dut):
    """a scene of condition number 1e6 loaded to just under 1e5, worst of 2,500 seeds at D 8"""
    b = env_mod.build_from_env(dut)
    scene = target_scene(b, 2, 1e6, seed=412)
    shifts = [target_load_shift(b, scene, run, COND_LIMIT) for run in range(2)]
    env = await target_runs(dut, scene, shifts)
    rows, flags, disagree = target_figures(env, [COND_LIMIT, COND_LIMIT])
    worst = max(row[3] for row in rows)
    assert len(rows) == 2, f"{len(rows)} scored runs"
    assert all(cond <= COND_LIMIT for _, _, cond, _, _ in rows)
    assert worst <= SCORE_TARGET, f"score error {worst:.3g} above 2^-10"
    assert not disagree, f"{len(disagree)} of {flags} flags differ from float64"
