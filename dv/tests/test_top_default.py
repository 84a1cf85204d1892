# ============================================================================
# test_top_default.py : default datapath, host-loaded and on-board
# ============================================================================

import time

import cocotb
import numpy as np

import rx_float
import rxd_env as env_mod
import rxd_model as rm
from rxd_env import RxdEnv, finish, fit_host_coefficients, float_accuracy
from scene import Scene, target_spectrum
from test_factor_top import check_bank_windows, check_factor_state
from test_segments import (COND_LIMIT, SEG_PENDING, check_seg_banks, check_segment_registers,
                           segment_accuracy)

NOMINAL_LINE = 177_667


@cocotb.test(timeout_time=40, timeout_unit="sec")
async def test_default_two_lines(dut):
    env = RxdEnv(dut, tag_per_cycle=False, max_cycles=3_000_000)
    b = env.build
    await env.reset()
    width = b.in_bands // b.det_bands
    bandmap = [(width * k, width) for k in range(b.det_bands)]
    scene = Scene(b.pixels, b.in_bands, bandmap, lines=4, cond=1e4,
                  sigma_max=300.0, level=2500, seed=17)
    rng = np.random.default_rng(17)
    for line in (2, 3):
        for pixel in rng.choice(b.pixels, 6, replace=False):
            scene.implant(line, int(pixel), target_spectrum(b.det_bands), 1500.0)
    scene.saturate(2, 100, bandmap[7][0])
    scene.bad_column(513)

    await env.set_ring(8192)
    accepted, _ = await env.load_bandmap(bandmap)
    assert accepted
    await env.load_mask([513])
    await env.set_thresholds(100 << 16, 90 << 16)
    await env.set_ctrl(True, True)
    wm, ew, mu, mean, cov = fit_host_coefficients(
        scene.x[:2].reshape(-1, b.det_bands), load_shift=8)
    await env.upload(wm, ew, mu)

    start_stalls = env.stalls
    for line in (2, 3):
        env.tag = 0x5A00_0000_0000_0000 + line
        dut.time_tag.value = env.tag
        await env.send_line(scene.beats(line))
    assert env.stalls == start_stalls, f"tready low for {env.stalls} beats"

    await env.drain()
    env.check_tap()
    await env.check_memory()
    counters = await env.check_counters()
    assert counters["period"] == env.model.period
    busy = counters["busy"]
    dut._log.info("lane utilization: BUSY_CYCLES %d / %d = %.1f %%", busy,
                  NOMINAL_LINE, 100.0 * busy / NOMINAL_LINE)
    dut._log.info("line period %d cycles, LINE_MIN %d", counters["period"], b.line_min)
    float_accuracy(env, mean, cov, dut._log)
    assert await env.read(env_mod.REG_LINE_MIN) == b.line_min


# ============================================================================
# Window fill with on-board statistics
# ============================================================================
FLAG_MARGIN = 0.01
SCORE_TARGET = 2.0 ** -10


def default_scene(b, lines, seed):
    width = b.in_bands // b.det_bands
    bandmap = [(width * k, width) for k in range(b.det_bands)]
    scene = Scene(b.pixels, b.in_bands, bandmap, lines, cond=1e4,
                  sigma_max=300.0, level=2500, seed=seed)
    rng = np.random.default_rng(seed)
    for line in range(lines):
        for pixel in rng.choice(b.pixels, 4, replace=False):
            kind = ("fire", "plume")[line % 2]
            scene.implant(line, int(pixel), target_spectrum(b.det_bands, kind), 1500.0)
    scene.saturate(1, 100, bandmap[7][0])
    scene.saturate(lines - 1, 200, bandmap[60][0])
    scene.bad_column(513)
    return scene, bandmap


def onboard_thresholds(b, scene, fill):
    """flag and exclusion thresholds at the 99th and 99.7th percentile of a float fit"""
    kept = np.ones(b.pixels, dtype=bool)
    kept[scene.bad_columns] = False
    window = scene.x[:fill, kept].reshape(-1, b.det_bands)
    wm, ew, mu, _, _ = fit_host_coefficients(window, load_shift=8)
    scores = np.concatenate([rm.score_vectors(scene.x[line], wm, ew, mu)
                             for line in range(fill - 2, fill)])
    return tuple(int(np.percentile(scores, share)) for share in (99.0, 99.7))


def compare_float(env, log):
    """scores and flags of every pixel scored with on-board W against float64"""
    b = env.build
    model = env.model
    threshold = model.flag_thr / 65536.0
    worst, worst_cond, compared, disagree = 0.0, 0.0, 0, []
    for res in model.lines:
        run = res.bank_run
        if run is None:
            continue
        mean, cov = rx_float.mean_covariance(model.window_vectors(run),
                                             load_shift=run.load_shift)
        worst_cond = max(worst_cond, rx_float.condition_number(cov))
        exact = rx_float.rx_scores(res.x, mean, cov)
        fixed = np.array(res.scores, dtype=np.float64) / 65536.0
        seen = ~res.masked
        rel = np.abs(fixed[seen] - exact[seen]) / exact[seen]
        worst = max(worst, float(rel.max()))
        for p in range(b.pixels):
            if res.masked[p] or abs(exact[p] - threshold) <= FLAG_MARGIN * threshold:
                continue
            compared += 1
            if bool(res.flagged[p]) != bool(exact[p] >= threshold):
                disagree.append((res.line, p, float(fixed[p]), float(exact[p])))
    log.info("float64: worst score relative error %.3g (2^%.2f), loaded condition up to %.3g",
             worst, np.log2(worst) if worst else -99, worst_cond)
    log.info("float64: %d flags compared at d >= %g, %d disagree", compared, threshold,
             len(disagree))
    for line, pixel, fixed, exact in disagree[:16]:
        log.error("flag disagreement: line %d pixel %d, d %.6f, float64 %.6f",
                  line, pixel, fixed, exact)
    return worst, worst_cond, compared, disagree


async def onboard_window(dut, extra_lines, seed):
    """window fill with on-board statistics, then extra_lines scored lines"""
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    fill = bl * (wb + 1)
    lines = fill + extra_lines
    env = RxdEnv(dut, tag_per_cycle=False,
                 max_cycles=(lines + 4) * probe.line_min + 2_000_000)
    b = env.build
    model = env.model
    await env.reset()
    scene, bandmap = default_scene(b, lines, seed)
    flag, excl = onboard_thresholds(b, scene, fill)
    dut._log.info("%d lines, flag threshold %g, exclusion threshold %g", lines,
                  flag / 65536.0, excl / 65536.0)

    await env.set_ring(8192)
    accepted, _ = await env.load_bandmap(bandmap)
    assert accepted
    await env.load_mask([513])
    await env.set_thresholds(flag, excl)
    await env.set_engine(load_shift=8, min_count=0)
    await env.set_ctrl(True, False)

    # Lines at the minimum period
    start_stalls = env.stalls
    started = time.monotonic()
    for line in range(lines):
        env.tag = 0x5B00_0000_0000_0000 + line
        dut.time_tag.value = env.tag
        await env.send_line(scene.beats(line))

        # The beat log gains 65,536 entries a line and nothing here reads it
        env.beats.clear()
        dut._log.info("line %d accepted at cycle %d, %.0f s", line, env.cycle,
                      time.monotonic() - started)
    assert env.stalls == start_stalls, f"tready low for {env.stalls - start_stalls} beats"
    await env.wait_cycle(model.prev_last + rm.INGEST_LAT + b.factor_cycles + 16)

    await finish(env)
    check_bank_windows(env)
    await check_factor_state(env)
    assert [r.no_stats for r in model.lines] == [True] * fill + [False] * extra_lines
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_VALID and not status & env_mod.ST_ACTIVE_HOST, \
        f"STATUS 0x{status:x}"
    blocks = await env.check_window()
    dut._log.info("runs %s, window blocks %s, %d records at their cycles",
                  [(r.block, r.outcome) for r in model.runs], blocks, len(env.seen))
    worst, worst_cond, compared, disagree = compare_float(env, dut._log)
    assert compared > 0
    assert not disagree, f"{len(disagree)} flags differ from float64"
    if worst_cond <= 1e5:
        assert worst <= SCORE_TARGET, f"score error {worst:.3g} above 2^-10"
    dut._log.info("simulated %d cycles in %.0f s", env.cycle, time.monotonic() - started)
    return env


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_default_window_fill(dut):
    env = await onboard_window(dut, env_mod.build_from_env(dut).block_lines + 1, seed=23)
    wb = env.build.window_blocks
    runs = [(r.block, r.outcome) for r in env.model.runs]
    assert runs == [(wb, "ok"), (wb + 1, "ok"), (wb + 2, "ok")], runs


@cocotb.test(timeout_time=250, timeout_unit="ms")
async def test_default_first_window(dut):
    env = await onboard_window(dut, 1, seed=29)
    wb = env.build.window_blocks
    runs = [(r.block, r.outcome) for r in env.model.runs]
    assert runs == [(wb, "ok"), (wb + 1, "ok")], runs


# ============================================================================
# Segmented window fill
# ============================================================================
# Segment 0 keeps the scene's own background
SEGMENT_MATERIALS = (None, (3500, 1e3, 200.0), (1200, 1e2, 80.0), (1800, 3e3, 150.0))


def segment_scene(b, lines, seed):
    width = b.in_bands // b.det_bands
    bandmap = [(width * k, width) for k in range(b.det_bands)]
    scene = Scene(b.pixels, b.in_bands, bandmap, lines, cond=1e4,
                  sigma_max=300.0, level=2500, seed=seed)
    for g in range(b.segments):
        material = SEGMENT_MATERIALS[g % len(SEGMENT_MATERIALS)]
        if material:
            level, cond, sigma = material
            scene.paint(b.seg_pixels(g), level, cond, sigma, seed=seed + 100 + g)

    # Targets, saturation and the bad column go over the painted cube
    rng = np.random.default_rng(seed)
    for line in range(lines):
        for pixel in rng.choice(b.pixels, 4, replace=False):
            kind = ("fire", "plume")[line % 2]
            scene.implant(line, int(pixel), target_spectrum(b.det_bands, kind), 1500.0)
    scene.saturate(1, 100, bandmap[7][0])
    scene.saturate(lines - 1, 700, bandmap[60][0])
    scene.bad_column(513)
    return scene, bandmap


def segment_thresholds(b, scene, fill):
    """flag and exclusion thresholds over float fits of each segment's own window"""
    window_lines = b.block_lines * b.window_blocks
    scores = []
    for g in range(b.segments):
        pixels = [p for p in b.seg_pixels(g) if p not in scene.bad_columns]
        window = scene.x[:window_lines, pixels].reshape(-1, b.det_bands)
        wm, ew, mu, _, _ = fit_host_coefficients(window, load_shift=8)
        for line in range(fill - 2, fill + 1):
            scores.append(rm.score_vectors(scene.x[line, pixels], wm, ew, mu))
    scores = np.concatenate(scores)
    return tuple(int(np.percentile(scores, share)) for share in (99.0, 99.7))


async def sample_run(env, run):
    """STATUS and the run's SEG_STATUS just after its start and just after its budget"""
    b = env.build
    seg_status = env_mod.REG_SEG_STATUS + 4 * run.segment
    await env.wait_cycle(run.start + 32)
    during = (await env.read(env_mod.REG_STATUS), await env.read(seg_status))
    await env.wait_cycle(run.start + b.factor_cycles + 32)
    after = (await env.read(env_mod.REG_STATUS), await env.read(seg_status))
    return during, after


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_default_segmented_window(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    fill = bl * (wb + 1)
    lines = fill + 1
    env = RxdEnv(dut, tag_per_cycle=False,
                 max_cycles=(lines + 4) * probe.line_min + 2_000_000)
    b = env.build
    model = env.model
    assert b.segments == 4 and b.runs_per_line == 1, (b.segments, b.runs_per_line)
    await env.reset()
    scene, bandmap = segment_scene(b, lines, seed=31)
    flag, excl = segment_thresholds(b, scene, fill)
    dut._log.info("%d lines, %d segments, flag threshold %g, exclusion threshold %g", lines,
                  b.segments, flag / 65536.0, excl / 65536.0)

    await env.set_ring(8192)
    accepted, _ = await env.load_bandmap(bandmap)
    assert accepted
    await env.load_mask([513])
    await env.set_thresholds(flag, excl)
    await env.set_engine(load_shift=8, min_count=0)
    await env.set_ctrl(True, False, segmented=True)
    await check_segment_registers(env, "before the first line")

    # Lines at the minimum period, each run sampled in the background
    start_stalls = env.stalls
    started = time.monotonic()
    samplers = []
    for line in range(lines):
        env.tag = 0x5C00_0000_0000_0000 + line
        dut.time_tag.value = env.tag
        await env.send_line(scene.beats(line))
        env.beats.clear()
        for run in model.runs[len(samplers):]:
            samplers.append((run, cocotb.start_soon(sample_run(env, run))))
        dut._log.info("line %d accepted at cycle %d, %.0f s", line, env.cycle,
                      time.monotonic() - started)
    assert env.stalls == start_stalls, f"tready low for {env.stalls - start_stalls} beats"
    samples = [(run, await task) for run, task in samplers]
    await env.wait_cycle(model.prev_last + rm.INGEST_LAT + b.factor_cycles + 16)

    # Records, ring memory, counters, banks and registers
    await finish(env)
    check_seg_banks(env)
    await check_segment_registers(env, "after the fill")
    await check_factor_state(env)
    blocks = await env.check_window()
    assert model.lines[0].mode_change and model.segmented

    # One run per segment in its own line of block WINDOW_BLOCKS, at cycle 0
    want = [(wb, g, "ok") for g in range(b.segments)] + [(wb + 1, 0, "ok")]
    got = [(r.block, r.segment, r.outcome) for r in model.runs]
    assert got == want, got
    problems = []
    for run, ((status, during), (status_after, after)) in samples:
        row, place = b.run_place(run.segment)
        if run.line.line != run.block * bl + row or \
                run.start != run.line.last_cycle + rm.INGEST_LAT + place * b.factor_cycles:
            problems.append(f"run of segment {run.segment}, block {run.block}: line "
                            f"{run.line.line}, start {run.start}")
        if not status & env_mod.ST_FACT_RUN or during & SEG_PENDING:
            problems.append(f"run of segment {run.segment}, block {run.block}: STATUS "
                            f"0x{status:x}, SEG_STATUS 0x{during:x} after its start")
        if status_after & env_mod.ST_FACT_RUN or not after & SEG_PENDING \
                or (after >> 12) & 0xF != rm.FACT_OUTCOME["ok"]:
            problems.append(f"run of segment {run.segment}, block {run.block}: STATUS "
                            f"0x{status_after:x}, SEG_STATUS 0x{after:x} after its budget")
    for text in problems:
        dut._log.error("%s", text)
    assert not problems, f"{len(problems)} run faults"

    # Every segment swapped at the first line of the next block
    assert [res.no_stats for res in model.lines] == [True] * fill + [False] * (lines - fill)
    for res in model.lines[fill:]:
        taken = [(bank.run.block, bank.run.segment) if bank.run else None
                 for bank in res.seg_banks]
        assert taken == [(wb, g) for g in range(b.segments)], (res.line, taken)
        assert not res.pixel_no_stats.any() and res.window

    # Each segment's scores against a float64 RX of its own window
    threshold = flag / 65536.0
    rows, compared, disagree = segment_accuracy(env, model.lines[fill:], threshold)
    assert sorted(rows) == list(range(b.segments)), sorted(rows)
    checked = [row[1] for row in rows.values() if row[0] <= COND_LIMIT]
    assert checked, "every segment's loaded condition above 1e5"
    assert max(checked) <= SCORE_TARGET, f"score error {max(checked):.3g} above 2^-10"
    assert compared and not disagree, f"{len(disagree)} of {compared} flags differ"
    dut._log.info("runs %s, window blocks %s, %d records at their cycles, simulated %d "
                  "cycles in %.0f s", got, blocks, len(env.seen), env.cycle,
                  time.monotonic() - started)
