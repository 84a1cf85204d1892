# ============================================================================
# test_segments.py : segmented statistics at the top level
# ============================================================================

import cocotb
import numpy as np
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge

import factor_model
import rx_float
import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, flip_bits, ram_table, read_word, storage
from rxd_env import (EXCL_D, FLAG_D, RxdEnv, bring_up, finish, fit_host_coefficients,
                     recompute_block, small_bandmap)
from scene import Scene, target_spectrum

TIMEOUT_MS = 40

SCORE_TARGET = 2.0 ** -10
FLAG_MARGIN = 0.01
COND_LIMIT = 1e5

RING_MEM = 2
W_MEM = 3
MU_MEM = 4

WORK_DATA = (1 << 32) - 1

FACT_REGS = {"fact_discards": 0xAC, "fact_stops": 0xB0, "fact_abandons": 0xB4,
             "fact_starts": 0xB8, "range_fails": 0xA8}

# SEG_STATUS fields
SEG_VALID = 1 << 0
SEG_HOST = 1 << 1
SEG_STALE = 1 << 2
SEG_PENDING = 1 << 3
SEG_BANK = 1 << 4
SEG_FILLED = 1 << 5
SEG_BANK_FIELDS = SEG_VALID | SEG_HOST | SEG_STALE | SEG_PENDING | SEG_BANK
SEG_FILL_FIELDS = SEG_FILLED | 0xF << 8


# ============================================================================
# Set-up and stimulus
# ============================================================================
async def seg_up(dut, lines, segmented=True, host=False, flag=FLAG_D, excl=EXCL_D,
                 load_shift=8, min_count=0, seed=3, mask=(5,)):
    env, scene, _ = await bring_up(dut, host=False, lines=lines, flag=flag, excl=excl,
                                   seed=seed, mask=mask)
    await env.set_engine(load_shift=load_shift, min_count=min_count)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR | env_mod.IRQ_LOW_COUNT
                    | env_mod.IRQ_PIVOT)
    await env.set_ctrl(True, host, segmented=segmented)
    return env, scene


async def send_rows(env, scene, rows):
    for row in rows:
        await env.send_line(scene.beats(row))


async def after_schedule(env, margin=16):
    """wait until the last line's schedule, its scatter included, has ended"""
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT + env.build.sched_cycles + margin)


async def after_runs(env, margin=16):
    """wait until every run of the last line has ended"""
    b = env.build
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT
                         + b.runs_per_line * b.factor_cycles + margin)


def fill_lines(build):
    """lines up to and including the last one scored without statistics"""
    return build.block_lines * (build.window_blocks + 1)


def seg_pixels(build, seg):
    return list(build.seg_pixels(seg))


def lost_slots(build, res):
    return [s for s in range(build.slots) if res.pixel_no_stats[s * build.lanes]]


def seg_runs(env):
    return [(r.block, r.segment, r.outcome) for r in env.model.runs]


def block_outcomes(env, block):
    """outcome of each segment's run of a block in the current epoch, None without one"""
    model = env.model
    found = {r.segment: r.outcome for r in model.runs
             if r.epoch == model.epoch and r.block == block}
    return [found.get(g) for g in range(env.build.segments)]


def last_row_segment(build):
    """the highest segment whose run takes the last line of a block"""
    rows = [g for g in range(build.segments) if build.run_place(g)[0] == build.block_lines - 1]
    assert rows, f"no segment runs in line {build.block_lines - 1} of a block"
    return rows[-1]


async def read_seg_status(env, seg):
    return await env.read(env_mod.REG_SEG_STATUS + 4 * seg)


async def run_end(env, run):
    """poll STATUS.FACT_RUN from the run's start until it falls; returns the cycle"""
    limit = run.start + env.build.factor_cycles + 200
    await env.wait_cycle(run.start + 1)
    polls = 0
    while True:
        status = await env.read(env_mod.REG_STATUS)
        if not status & env_mod.ST_FACT_RUN:
            break
        polls += 1
        assert env.cycle < limit, f"STATUS.FACT_RUN still set at cycle {env.cycle}"
    assert polls, "STATUS.FACT_RUN was not set during the run"
    return env.cycle


def uniform_segment(scene, build, seg):
    """every pixel of a segment equal in every line, so its pivot fails"""
    pixels = seg_pixels(build, seg)
    scene.x[:, pixels] = np.rint(scene.mean).astype(np.int64)
    scene.overrides = [o for o in scene.overrides if o[2] not in pixels]


# ============================================================================
# RAMs found at run time
# ============================================================================
def find_rams(root, prefix=""):
    """paths of every RAM storage below root, relative to root"""
    found = []
    for child in root:
        if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            continue
        name = child._name
        path = f"{prefix}.{name}" if prefix else name
        if isinstance(child, HierarchyArrayObject):
            for k, element in enumerate(child):
                found += find_rams(element, f"{path}[{k}]")
            continue
        if name == "u_ram" and hasattr(child, "mem"):
            found.append(path)
        else:
            found += find_rams(child, path)
    return found


def coef_rams(env):
    """W and mu RAM paths below u_dut, told apart by their word counts and widths"""
    b = env.build
    top = env.dut.u_dut
    rams = {"W bank": [], "mu bank": []}
    for path in find_rams(top.u_coef, "u_coef"):
        array = storage(top, path)
        words, width = len(array), len(array[0])
        if words == b.w_words and width > 96:
            rams["W bank"].append(path)
        elif words == b.det_bands and width < 48:
            rams["mu bank"].append(path)
    assert len(rams["W bank"]) == 2 * b.segments and len(rams["mu bank"]) == 2 * b.segments, \
        f"coefficient RAMs {rams}"
    return top, rams


def ring_rams(env):
    b = env.build
    top = env.dut.u_dut
    paths = [p for p in find_rams(top.u_ring, "u_ring")
             if len(storage(top, p)) == b.entry_words]
    assert len(paths) == b.ring_entries, f"ring RAMs {paths}"
    return top, paths


def w_word(bank, word):
    packed = 0
    for n in range(4):
        entry = 4 * word + n
        value = bank.wm[entry] if entry < len(bank.wm) else 0
        packed |= (value & 0xFFFFFF) << (24 * n)
    return packed


def holder(top, paths, want, mask):
    owners = [p for p in paths if ((read_word(top, p, 0) or 0) & mask) == want]
    assert len(owners) == 1, f"word 0x{want:x} held by {owners}"
    return owners[0]


def inject(env, kind, path, addr, bits=(0, 1)):
    top = env.dut.u_dut
    assert flip_bits(top, path, addr, list(bits)) is not None, \
        f"{kind} word {addr} of {path} holds no data"
    env.dut._log.info("double-bit upset: %s %s word %d at cycle %d", kind, path, addr,
                      env.cycle)


# ============================================================================
# Checks
# ============================================================================
async def check_segment_registers(env, label=""):
    """BUILD2, STATUS, FACT_STATUS, the run counters and every SEG_STATUS"""
    model = env.model
    b = env.build
    problems = []
    build2 = await env.read(env_mod.REG_BUILD2)
    if build2 != model.build2():
        problems.append(f"BUILD2 0x{build2:x}, expected 0x{model.build2():x}")

    status = await env.read(env_mod.REG_STATUS)
    active, inactive = model.active_bank(0), model.inactive_bank(0)
    want = ((env_mod.ST_ACTIVE_VALID if active.valid else 0)
            | (env_mod.ST_ACTIVE_HOST if active.host else 0)
            | (env_mod.ST_ACTIVE_BANK if model.seg_active[0] else 0)
            | (env_mod.ST_PENDING if inactive.pending else 0)
            | (env_mod.ST_STALE if active.stale else 0)
            | (env_mod.ST_SEGMENTED if model.segmented else 0)
            | (env_mod.ST_LOW_COUNT if model.low_count_status else 0))
    fields = (env_mod.ST_ACTIVE_VALID | env_mod.ST_ACTIVE_HOST | env_mod.ST_ACTIVE_BANK
              | env_mod.ST_PENDING | env_mod.ST_STALE | env_mod.ST_SEGMENTED
              | env_mod.ST_LOW_COUNT)
    if status & fields != want:
        problems.append(f"STATUS 0x{status:x}, expected 0x{want:x} in 0x{fields:x}")

    fact = await env.read(env_mod.REG_FACT_STATUS)
    if fact != model.fact_status:
        problems.append(f"FACT_STATUS 0x{fact:x}, expected 0x{model.fact_status:x}")
    for name, address in FACT_REGS.items():
        value = await env.read(address)
        if value != model.counters[name]:
            problems.append(f"{name} {value}, expected {model.counters[name]}")

    # The fill and window fields are defined for the active segments only
    for g in range(b.segments):
        value = await env.read(env_mod.REG_SEG_STATUS + 4 * g)
        want = model.seg_status(g)
        fields = SEG_BANK_FIELDS | 0xF << 12
        if g in model.active_segments:
            fields |= SEG_FILL_FIELDS
        if value & fields != want & fields:
            problems.append(f"SEG_STATUS_{g} 0x{value:x}, expected 0x{want:x} "
                            f"in 0x{fields:x}")
    resp = await read_response(env, env_mod.REG_SEG_STATUS + 4 * b.segments)
    if resp != env_mod.RESP_SLVERR:
        problems.append(f"SEG_STATUS past the last segment: response {resp}")
    for text in problems:
        env.dut._log.error("registers %s: %s", label, text)
    assert not problems, f"{len(problems)} register faults {label}"


async def read_response(env, addr):
    resp = await env.axil.read(addr, 4)
    return int(resp.resp)


def check_seg_banks(env):
    """every segment of every segmented line against the run that made its half

    A line of block k takes, in each segment, the result of that segment's
    run at block k - 1 whenever the run wrote its half.
    """
    model = env.model
    runs = {(r.epoch, r.block, r.segment): r for r in model.runs}
    problems = []
    for res in model.lines:
        if not res.segmented:
            continue
        for g, taken in enumerate(res.seg_banks):
            previous = runs.get((res.epoch, res.block - 1, g))
            run = taken.run
            if run is None:
                continue
            if previous is not None and previous.outcome == "ok" and run is not previous:
                problems.append(f"line {res.line} segment {g}: W not from the run of "
                                f"block {previous.block}")
            if run.segment != g or run.epoch != res.epoch or run.block >= res.block:
                problems.append(f"line {res.line} segment {g}: W from segment {run.segment} "
                                f"block {run.block} epoch {run.epoch}")
    for text in problems[:12]:
        env.dut._log.error("segment banks: %s", text)
    assert not problems, f"{len(problems)} segment bank faults"


async def finish_seg(env, memory=True, window=True):
    await finish(env, memory=memory)
    check_seg_banks(env)
    await check_segment_registers(env)
    if window:
        await env.check_window()


def segment_accuracy(env, lines, threshold):
    """worst relative score error of each segment against a float64 RX of its
    own window, and the flags that disagree outside the margin"""
    b = env.build
    model = env.model
    rows = {}
    compared, disagree = 0, []
    for res in lines:
        for g, taken in enumerate(res.seg_banks):
            run = taken.run
            if run is None:
                continue
            pixels = [p for p in range(b.pixels) if res.pixel_seg[p] == g
                      and not res.masked[p] and not res.pixel_no_stats[p]]
            mean, cov = rx_float.mean_covariance(model.window_vectors(run),
                                                 load_shift=run.load_shift)
            exact = rx_float.rx_scores(res.x[pixels], mean, cov)
            fixed = np.array([res.scores[p] for p in pixels], dtype=np.float64) / 65536.0
            rel = float((np.abs(fixed - exact) / exact).max())
            row = rows.setdefault(g, [rx_float.condition_number(cov), 0.0, 0])
            row[1] = max(row[1], rel)
            row[2] += len(pixels)
            for k, p in enumerate(pixels):
                if abs(exact[k] - threshold) <= FLAG_MARGIN * threshold:
                    continue
                compared += 1
                if (fixed[k] >= threshold) != (exact[k] >= threshold):
                    disagree.append((res.line, p, float(fixed[k]), float(exact[k])))
    for g, (cond, worst, count) in sorted(rows.items()):
        env.dut._log.info("segment %d: loaded condition %.3g, worst relative error %.3g "
                          "(2^%.2f) over %d scores", g, cond, worst, np.log2(worst), count)
    env.dut._log.info("%d flags compared against float64, %d disagree %s", compared,
                      len(disagree), disagree[:8])
    return rows, compared, disagree


# ============================================================================
# Window fill and swaps
# ============================================================================
@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segmented_window_fill(dut):
    probe = env_mod.build_from_env(dut)
    fill = fill_lines(probe)
    lines = fill + probe.block_lines + 1
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    await check_segment_registers(env, "before the first line")

    await send_rows(env, scene, range(2, 2 + lines))
    await after_runs(env)
    await finish_seg(env)

    # One run per segment and block, each in its own line and run slot
    wb, bl = b.window_blocks, b.block_lines
    want = [(k, g, "ok") for k in (wb, wb + 1) for g in range(b.segments)]
    assert seg_runs(env)[:len(want)] == want, seg_runs(env)
    for run in model.runs:
        row, place = b.run_place(run.segment)
        assert run.line.block == run.block and run.line.line == run.block * bl + row
        assert run.start == run.line.last_cycle + rm.INGEST_LAT + place * b.factor_cycles
    assert [res.no_stats for res in model.lines] == [True] * fill + [False] * (lines - fill)
    assert model.lines[0].mode_change and model.segmented
    flagged = sum(int(res.flagged.sum()) for res in model.lines[fill:])
    dut._log.info("%d segments, runs %s, %d pixels flagged after the fill", b.segments,
                  seg_runs(env), flagged)


async def poll_run_start(env, run, before, late=32):
    """FACT_STARTS read back to back across a run's start cycle

    A read that returns the old count must have been issued no later than
    the start, and one that returns the new count must have come back no
    earlier. Returns the last old and first new (issue, return) cycles.
    """
    old = new = None
    while env.cycle <= run.start + late:
        issued = env.cycle
        count = await env.read(FACT_REGS["fact_starts"])
        returned = env.cycle
        if count == before:
            old = (issued, returned)
            assert issued <= run.start + 1, \
                (f"segment {run.segment} run of block {run.block}: not started at cycle "
                 f"{issued}, expected at {run.start}")
        else:
            new = (issued, returned)
            assert count == before + 1, f"FACT_STARTS {count}, expected {before + 1}"
            assert returned >= run.start, \
                (f"segment {run.segment} run of block {run.block}: started by cycle "
                 f"{returned}, expected at {run.start}")
            break
    assert new is not None, \
        (f"segment {run.segment} run of block {run.block}: FACT_STARTS still {before} at "
         f"cycle {env.cycle}, expected a start at {run.start}")
    return old, new


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_run_slots(dut):
    probe = env_mod.build_from_env(dut)
    lines = fill_lines(probe) + probe.block_lines
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model

    # Every line: no start before its runs, each run seen starting at its
    # own cycle, and its outcome reported with its segment
    for row in range(2, 2 + lines):
        before = await env.read(FACT_REGS["fact_starts"])
        want = model.counters["fact_starts"]
        assert before == want, f"line {len(model.lines)}: FACT_STARTS {before}, expected {want}"
        task = await env.line_in_background(scene.beats(row))
        res = model.lines[-1]
        planned = [r for r in [model.run] + model.run_queue
                   if r is not None and r.line is res]
        for run in planned:
            row_in_block, place = b.run_place(run.segment)
            assert res.line == run.block * b.block_lines + row_in_block
            assert run.start == res.last_cycle + rm.INGEST_LAT + place * b.factor_cycles
            await env.wait_cycle(run.start - 24)
            if run is not planned[0]:
                fact = await env.read(env_mod.REG_FACT_STATUS)
                assert fact >> 8 & 0x7 == previous.segment, \
                    f"FACT_STATUS 0x{fact:x} before the run of segment {run.segment}"
            old, new = await poll_run_start(env, run, before)
            dut._log.info("line %d: segment %d run of block %d due at %d, last read before "
                          "%s, first read after %s", res.line, run.segment, run.block,
                          run.start, old, new)
            before += 1
            previous = run
        await task
        await after_runs(env)
        fact = await env.read(env_mod.REG_FACT_STATUS)
        assert fact == model.fact_status, \
            f"line {res.line}: FACT_STATUS 0x{fact:x}, expected 0x{model.fact_status:x}"
        if planned:
            await check_segment_registers(env, f"after the runs of line {res.line}")

    await finish_seg(env)
    wb = b.window_blocks
    want = [(k, g, "ok") for k in (wb, wb + 1) for g in range(b.segments)]
    assert seg_runs(env) == want, seg_runs(env)


# ============================================================================
# Backgrounds that differ across the swath
# ============================================================================
MATERIALS = (None, (3500, 1e4, 300.0), (1200, 1e2, 80.0), (2600, 3e5, 200.0),
             (800, 1e3, 60.0))
MATERIAL_LOAD_SHIFT = 16
MATERIAL_COND_REACH = 5e4


def material_scene(build, rows, seed=7):
    bandmap = small_bandmap(build)
    scene = Scene(build.pixels, build.in_bands, bandmap, rows, cond=1e3, sigma_max=150.0,
                  level=2000, seed=seed)
    for g in range(build.segments):
        material = MATERIALS[g % len(MATERIALS)]
        if material:
            level, cond, sigma = material
            scene.paint(build.seg_pixels(g), level, cond, sigma, seed=100 + g)
    rng = np.random.default_rng(seed)
    for row in range(rows - build.block_lines, rows):
        for g in range(build.segments):
            pixel = int(rng.choice(seg_pixels(build, g)))
            scene.implant(row, pixel, target_spectrum(build.det_bands,
                                                      ("fire", "plume")[g % 2]), 900.0)
    return scene


def background_flags(lines, scene, first_row):
    targets = set(scene.targets)
    flags = set()
    for k, res in enumerate(lines):
        row = first_row + k
        flags |= {(row, int(p)) for p in np.flatnonzero(res.flagged) if (row, p) not in targets}
    return flags


@cocotb.test(timeout_time=12 * TIMEOUT_MS, timeout_unit="ms")
async def test_materials_by_segment(dut):
    b = env_mod.build_from_env(dut)
    fill = fill_lines(b)
    rows = fill + b.block_lines
    scene = material_scene(b, rows)
    env = RxdEnv(dut)
    model = env.model
    await env.reset()
    await env.set_ring(16384)
    accepted, _ = await env.load_bandmap(scene.bandmap)
    assert accepted
    await env.load_mask([5])
    await env.set_thresholds(FLAG_D, EXCL_D)
    await env.set_engine(load_shift=MATERIAL_LOAD_SHIFT, min_count=0)
    await env.set_ctrl(True, False, segmented=True)

    # Segmented pass: fill, one run per segment, one block scored
    await send_rows(env, scene, range(rows))
    await after_runs(env)
    await finish_seg(env)
    segmented = model.lines[fill:]
    assert all(res.segmented and not res.no_stats for res in segmented)
    threshold = FLAG_D / 65536.0
    accuracy, compared, disagree = segment_accuracy(env, segmented, threshold)
    assert sorted(accuracy) == list(range(b.segments))
    conds = [accuracy[g][0] for g in range(b.segments)]
    errors = [accuracy[g][1] for g in range(b.segments)]
    beyond = [(g, f"{c:.3g}") for g, c in enumerate(conds) if not c <= COND_LIMIT]
    assert not beyond, f"segments {beyond} above the loaded condition limit of {COND_LIMIT:.0e}"
    assert any(c >= MATERIAL_COND_REACH for c in conds), \
        f"loaded condition numbers {[f'{c:.3g}' for c in conds]}, none from 5e4 to 1e5"
    worst = max(errors)
    assert worst <= SCORE_TARGET, \
        f"score error {worst:.3g} (2^{np.log2(worst):.2f}) above 2^-10, per segment {errors}"
    assert compared and not disagree, f"{len(disagree)} of {compared} flags differ"

    # Every planted target flagged in the segmented mode
    missed = [(row, p, res.scores[p] / 65536.0) for row, p in scene.targets
              for res in segmented if res.line == row and not res.flagged[p]]
    scored = {res.line for res in segmented}
    assert all(row in scored for row, _ in scene.targets), (scene.targets, sorted(scored))
    assert not missed, f"{len(missed)} of {len(scene.targets)} targets not flagged: {missed}"

    # Global pass over the same rows, after the change of mode
    await env.set_ctrl(True, False, segmented=False)
    await send_rows(env, scene, range(rows))
    await after_runs(env)
    await finish_seg(env)
    global_lines = model.lines[rows + fill:]
    assert model.lines[rows].mode_change and not model.lines[rows].segmented
    assert all(not res.no_stats for res in global_lines)
    _, compared, disagree = segment_accuracy(env, global_lines, threshold)
    assert compared and not disagree, f"{len(disagree)} of {compared} global flags differ"

    segmented_flags = background_flags(segmented, scene, fill)
    global_flags = background_flags(global_lines, scene, fill)
    dut._log.info("segmented mode: worst score error 2^%.2f, loaded condition numbers %.3g "
                  "to %.3g, %d flags compared, %d background pixels and %d of %d targets "
                  "flagged; global mode: %d background pixels flagged, %d of them only there",
                  np.log2(worst), min(conds), max(conds), compared, len(segmented_flags),
                  len(scene.targets) - len(missed), len(scene.targets), len(global_flags),
                  len(global_flags - segmented_flags))
    assert global_flags - segmented_flags, "the global mode flags no extra background"


# ============================================================================
# Outcomes of one segment
# ============================================================================
def pixel_records(env, lines):
    """pixel records seen on the tap in the given lines, by line and pixel"""
    found = {}
    for cycle, record in env.seen:
        if rm.record_type(record) != rm.REC_PIXEL:
            continue
        fields = rm.decode_record(record)
        if fields["line_low"] in lines:
            fields["cycle"] = cycle
            found[(fields["line_low"], fields["pixel"])] = fields
    return found


def check_pixel_bits(env, lines, want):
    """every unmasked pixel of the lines has a record on the tap whose status
    bits are those that want(line, segment) gives"""
    seen = pixel_records(env, lines)
    problems = []
    compared = 0
    for res in env.model.lines:
        if res.line not in lines:
            continue
        for p in np.flatnonzero(~res.masked):
            expected = want(res.line, int(res.pixel_seg[p]))
            got = seen.get((res.line, int(p)))
            if got is None:
                problems.append(f"line {res.line} pixel {p}: no record, expected {expected}")
                continue
            compared += 1
            bits = {name: got[name] for name in expected}
            if bits != expected:
                problems.append(f"line {res.line} pixel {p} (segment {res.pixel_seg[p]}) at "
                                f"cycle {got['cycle']}: {bits}, expected {expected}")
    for text in problems[:12]:
        env.dut._log.error("pixel bits: %s", text)
    assert not problems, f"{len(problems)} pixel records with wrong status bits"
    env.dut._log.info("pixel bits: %d records of lines %d to %d", compared, min(lines),
                      max(lines))
    return seen


@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_pivot_failure(dut):
    probe = env_mod.build_from_env(dut)
    fill = fill_lines(probe)
    lines = fill + probe.block_lines
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    victim = b.segments // 2
    uniform_segment(scene, b, victim)

    await send_rows(env, scene, range(2, 2 + lines))
    await after_runs(env)
    await finish_seg(env)

    # The victim fails in every block, the others swap
    wb = b.window_blocks
    for block in (wb, wb + 1):
        got = [(g, o) for k, g, o in seg_runs(env) if k == block]
        assert got == [(g, "pivot" if g == victim else "ok") for g in range(b.segments)], got
    for res in model.lines[fill:]:
        pixels = seg_pixels(b, victim)
        others = [p for p in range(b.pixels) if p not in pixels]
        assert res.pixel_no_stats[pixels].all() and not res.pixel_no_stats[others].any()
        assert res.pixel_stale[pixels].all() and not res.pixel_stale[others].any()
        assert res.stale and res.window == 0
    assert model.counters["pivot_fails"] == 2
    assert "pivot" in model.irq_events
    status = await env.read(env_mod.REG_SEG_STATUS + 4 * victim)
    assert status & SEG_STALE and status >> 12 == rm.FACT_OUTCOME["pivot"], f"0x{status:x}"


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_pivot_after_good(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    victim = 1
    fail_block = wb + 2
    fail_line = bl * fail_block + probe.run_place(victim)[0]
    lines = bl * (fail_block + 1) + 2
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    pixels = seg_pixels(b, victim)
    others = [g for g in range(b.segments) if g != victim]

    # The victim turns uniform at block WINDOW_BLOCKS, so its runs of that
    # block and the next one see normal blocks and swap in good halves, and
    # its run of block WINDOW_BLOCKS + 2 sees two uniform blocks and fails
    scene.x[2 + bl * wb:, pixels] = np.rint(scene.mean).astype(np.int64)
    scene.overrides = [o for o in scene.overrides if o[2] not in pixels]

    # Every unmasked pixel is flagged from the swap of the last good half on
    first = bl * fail_block
    await send_rows(env, scene, range(2, 2 + first))
    await env.set_thresholds(0, EXCL_D)
    await send_rows(env, scene, range(2 + first, 2 + fail_line + 1))
    await after_runs(env)
    assert block_outcomes(env, fail_block - 1)[victim] == "ok", seg_runs(env)
    assert block_outcomes(env, fail_block)[:victim + 1] == ["ok", "pivot"], seg_runs(env)
    kept = model.active_bank(victim).run
    assert kept is not None and kept.block == fail_block - 1 and kept.outcome == "ok"
    await check_segment_registers(env, "after the failed run")
    fact = await env.read(env_mod.REG_FACT_STATUS)
    assert fact == rm.FACT_OUTCOME["pivot"] | victim << 8, f"FACT_STATUS 0x{fact:x}"
    status = await read_seg_status(env, victim)
    assert status & (SEG_VALID | SEG_STALE) == SEG_VALID | SEG_STALE \
        and not status & (SEG_PENDING | SEG_HOST) \
        and status >> 12 == rm.FACT_OUTCOME["pivot"], f"SEG_STATUS_{victim} 0x{status:x}"
    banks = [await read_seg_status(env, g) & SEG_BANK for g in range(b.segments)]

    # The other segments swap at the next block, the victim keeps its half
    await send_rows(env, scene, range(2 + fail_line + 1, 2 + bl * (fail_block + 1) + 1))
    await after_runs(env)
    await check_segment_registers(env, "after the swaps of the other segments")
    for g in range(b.segments):
        status = await read_seg_status(env, g)
        moved = status & SEG_BANK != banks[g]
        if g == victim:
            assert not moved and status & SEG_VALID and status & SEG_STALE, \
                f"SEG_STATUS_{g} 0x{status:x}"
        else:
            assert moved and status & SEG_VALID and not status & SEG_STALE, \
                f"SEG_STATUS_{g} 0x{status:x}"
    await send_rows(env, scene, range(2 + len(model.lines), 2 + lines))
    await after_runs(env)
    await finish_seg(env)
    assert model.counters["pivot_fails"] == 2
    assert [r.segment for r in model.runs if r.outcome != "ok"] == [victim, victim]

    # Stale from the line after the failed run, and scored with the kept half
    # throughout, while every other segment scores with its newest half
    span = range(first, lines)
    seen = check_pixel_bits(env, span, lambda line, g: {
        "stale": int(g == victim and line > fail_line), "no_stats": 0, "host": 0})
    for res in model.lines[first:]:
        assert res.seg_banks[victim].run is kept, (res.line, res.seg_banks[victim].run)
        for g in others:
            run = res.seg_banks[g].run
            assert run.block == res.block - 1 and run.outcome == "ok", (res.line, g, run.block)
        result = kept.result
        for p, d in zip(pixels, rm.score_vectors(res.x[pixels], result.wm, result.ew, result.mu)):
            got = seen[(res.line, p)]["score"]
            assert int(got, 16) == rm.d_to_binary32(d), \
                f"line {res.line} pixel {p}: score {got}, expected {rm.d_to_binary32(d):08x}"
    dut._log.info("segment %d: good half of block %d kept after the failed run of line %d, "
                  "runs %s", victim, kept.block, fail_line, seg_runs(env))


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_low_count(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    victim = 1
    masked = [5] + seg_pixels(probe, victim)
    lines = bl * (wb + 5)
    env, scene = await seg_up(dut, lines, mask=masked)
    b = env.build
    model = env.model

    # The victim's window holds no pixel, so its run ends on a low count and
    # restarts that segment alone at the next line
    await send_rows(env, scene, range(2, 2 + fill_lines(b) - bl + 2))
    await after_runs(env)
    lows = [(k, g) for k, g, o in seg_runs(env) if o == "low_count"]
    assert lows == [(wb, victim)], seg_runs(env)

    # Every unmasked pixel is flagged from the restart line until the victim
    # scores again, after a refill of WINDOW_BLOCKS blocks and one run
    restart = len(model.lines)
    back = bl * (wb + 4)
    await env.set_thresholds(0, EXCL_D)
    await send_rows(env, scene, [2 + len(model.lines)])
    assert model.seg_restarts == [(model.lines[-1].line, victim)], model.seg_restarts
    await after_runs(env)
    await env.drain()
    await check_segment_registers(env, "after the segment restart")
    await env.check_window(read_words=False)
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_LOW_COUNT, f"IRQ_STATUS 0x{irq:x}"

    # The mask is lifted, so the victim refills from the next block
    await env.load_mask([5])
    while len(model.lines) < lines:
        if len(model.lines) == back + 1:
            await env.set_thresholds(FLAG_D, EXCL_D)
        await send_rows(env, scene, [2 + len(model.lines)])
    await after_runs(env)
    await finish_seg(env)
    pixels = seg_pixels(b, victim)
    scored = [res.line for res in model.lines if not res.pixel_no_stats[pixels].any()]
    others = [res.line for res in model.lines
              if not res.pixel_no_stats[[p for p in range(b.pixels) if p not in pixels]].any()]
    dut._log.info("runs %s, victim scored from line %s, others from line %s",
                  seg_runs(env), scored[:1], others[:1])
    assert others and others[0] == fill_lines(b)
    assert scored and scored[0] == back, f"the victim scored again from line {scored[:1]}"
    assert model.counters["low_counts"] == 1

    # No statistics in the victim alone once the window has filled, pixel by
    # pixel. The restart line falls in the fill, which no segment scores.
    fill = fill_lines(b)
    check_pixel_bits(env, range(restart, back + 1), lambda line, g: {
        "no_stats": int(line < fill or (g == victim and line < back)), "stale": 0, "host": 0})


@cocotb.test(timeout_time=8 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_restart_at_block_start(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    victim = last_row_segment(probe)
    lines = bl * (2 * wb + 4) + 1
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    pixels = seg_pixels(b, victim)
    others = [p for p in range(b.pixels) if p not in pixels]

    # The victim's pixels are masked in blocks 1 to WINDOW_BLOCKS, so its run
    # of block WINDOW_BLOCKS is good and its run of the next block, in the
    # block's last line, sees an empty window
    await send_rows(env, scene, range(2, 2 + bl))
    await env.load_mask([5] + pixels)
    await send_rows(env, scene, range(2 + bl, 2 + bl * (wb + 1)))
    await env.load_mask([5])
    await send_rows(env, scene, range(2 + bl * (wb + 1), 2 + bl * (wb + 2)))
    await after_runs(env)
    assert block_outcomes(env, wb) == ["ok"] * b.segments, seg_runs(env)
    assert block_outcomes(env, wb + 1) == ["low_count" if g == victim else "ok"
                                           for g in range(b.segments)], seg_runs(env)
    assert model.active_bank(victim).valid and not model.seg_restarts
    await check_segment_registers(env, "after the low count")

    # The segment restart lands on the first line of the next block, with
    # the swaps of the other segments and the run of segment 0
    await send_rows(env, scene, [2 + len(model.lines)])
    res = model.lines[-1]
    assert res.block == wb + 2 and res.line == bl * (wb + 2), (res.line, res.block)
    assert model.seg_restarts == [(res.line, victim)], model.seg_restarts
    restart_cycle = res.last_cycle + rm.INGEST_LAT
    assert res.pixel_no_stats[pixels].all() and not res.pixel_no_stats[others].any(), \
        lost_slots(b, res)
    await after_runs(env)
    await check_segment_registers(env, "after the segment restart")
    status = await read_seg_status(env, victim)
    assert not status & (SEG_VALID | SEG_PENDING | SEG_FILLED) and not status >> 8 & 0xF, \
        f"SEG_STATUS_{victim} 0x{status:x}"
    for g in range(b.segments):
        if g != victim:
            status = await read_seg_status(env, g)
            assert status & SEG_VALID and status & SEG_FILLED and status >> 8 & 0xF == wb, \
                f"SEG_STATUS_{g} 0x{status:x}"
    await env.check_window()

    # The block of the restart line completes with the victim's region dead
    await send_rows(env, scene, range(2 + len(model.lines), 2 + bl * (wb + 3)))
    await after_runs(env)
    assert model.region_dead(wb + 2, victim)
    await env.check_window()

    # The victim refills from the block after the restart's, the others swap
    # at every block
    await send_rows(env, scene, range(2 + len(model.lines), 2 + lines))
    await after_runs(env)
    await finish_seg(env)
    last = 2 * wb + 3
    for block in range(wb + 2, last + 1):
        want = [None if g == victim and block < last else "ok" for g in range(b.segments)]
        assert block_outcomes(env, block) == want, (block, seg_runs(env))
    for res in model.lines[bl * (wb + 1):]:
        victim_lost = wb + 2 <= res.block <= last
        assert res.pixel_no_stats[pixels].all() == victim_lost, (res.line, lost_slots(b, res))
        assert res.pixel_no_stats[pixels].any() == victim_lost, (res.line, lost_slots(b, res))
        assert not res.pixel_no_stats[others].any(), (res.line, lost_slots(b, res))
    assert not model.lines[-1].no_stats and model.lines[-1].block == last + 1
    assert model.counters["low_counts"] == 1 and model.seg_restarts == [(bl * (wb + 2), victim)]
    dut._log.info("segment %d restarted at cycle %d, line %d (block %d), scored again from "
                  "line %d; runs %s", victim, restart_cycle, bl * (wb + 2), wb + 2,
                  model.lines[-1].line, seg_runs(env))


# ============================================================================
# Uncorrectable ring words in one region
# ============================================================================
async def accumulating_entry(env, seg):
    """the entry of the accumulating pair that the segment's next slot reads"""
    b = env.build
    model = env.model
    table = await env.ring_table()
    pair = [t["entry"] for t in table if t["state"] == rm.ENTRY_ACCUMULATING]
    assert len(pair) == 2, table
    word = seg * b.ring_words + b.ring_words - 1
    want = model.block_stats(model.current_block, seg).ring_words()[-1]
    heads = [e for e in pair if await env.ring_word(e, word) == want]
    assert len(heads) == 1, f"segment {seg} partial sums in entries {heads} of {pair}"
    return heads[0]


async def check_ring_log(env, words):
    counts = await env.error_counts(RING_MEM)
    status, log = await env.error_log()
    ring_log = [e for e in log if e["mem"] == RING_MEM]
    env.dut._log.info("ring errors %s, log (LOG_STATUS 0x%x) %s", counts, status, ring_log)
    logged = {(e["inst"], e["addr"]) for e in ring_log if e["dbl"]}
    assert counts["uncorrectable"] == len(words), counts
    assert logged == set(words), f"logged {sorted(logged)}, injected {sorted(words)}"


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_ring_upsets(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = bl * (wb + 4)
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    top, paths = ring_rams(env)

    # Region 2 of block 1, complete, before any run reads it
    await send_rows(env, scene, range(2, 2 + bl * wb))
    await env.drain()
    await after_schedule(env)
    table = await env.ring_table()
    entry = next(t["entry"] for t in table
                 if t["state"] == rm.ENTRY_COMPLETE and t["block"] == 1)
    word = 2 * b.ring_words
    stored = read_word(top, paths[entry], word)
    assert stored is not None and stored & ((1 << 192) - 1) == \
        recompute_block(model, 1, 2).ring_words()[0], f"entry {entry} does not hold block 1"
    inject(env, "ring", paths[entry], word)
    model.kill_block(1, seg=2)
    injected = [(entry, word)]
    await env.cycles(4 * (2 * b.entry_words + b.det_bands))

    # Region 1 of the accumulating pair, between two lines of block 3
    await send_rows(env, scene, range(2 + bl * wb, 2 + bl * (wb + 1) + 2))
    await env.drain()
    await after_schedule(env)
    head = await accumulating_entry(env, 1)
    word = b.ring_words
    inject(env, "ring", paths[head], word)
    model.accumulating_error(seg=1)
    injected.append((head, word))

    while len(model.lines) < lines:
        await send_rows(env, scene, [2 + len(model.lines)])
    await after_runs(env)
    await finish_seg(env)
    await check_ring_log(env, injected)

    masks = {(r.block, r.segment): r.mask for r in model.runs}
    dut._log.info("run masks %s", masks)
    assert masks[(wb, 2)] == 0b01 and masks[(wb, 1)] == 0b11
    assert masks[(wb + 2, 1)] == 0b01 and masks[(wb + 2, 0)] == 0b11
    assert all(o == "ok" for _, _, o in seg_runs(env))


# ============================================================================
# Uncorrectable W and mu words of one segment
# ============================================================================
@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_bank_upsets(dut):
    probe = env_mod.build_from_env(dut)
    fill = fill_lines(probe)
    lines = fill + 2 * probe.block_lines
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    top, rams = coef_rams(env)
    await send_rows(env, scene, range(2, 2 + fill + 1))
    await after_runs(env)
    await env.drain()

    # W of segment 2 and mu of segment 3, found by their walkers between lines
    w_seg, mu_seg = 2 % b.segments, 3 % b.segments
    w_path = holder(top, rams["W bank"], w_word(model.active_bank(w_seg), 0),
                    (1 << 96) - 1)
    mu_path = holder(top, rams["mu bank"], model.active_bank(mu_seg).mu[0], (1 << 32) - 1)
    # The log takes one event a cycle, so the second upset waits for the
    # first to be found
    injected = [(W_MEM, 2 * w_seg + model.seg_active[w_seg]),
                (MU_MEM, 2 * mu_seg + model.seg_active[mu_seg])]
    inject(env, "W bank", w_path, 0)
    model.invalidate_active_bank(w_seg)
    await env.cycles(32 * b.slot_cycles)
    inject(env, "mu bank", mu_path, 0)
    model.invalidate_active_bank(mu_seg)
    await env.cycles(32 * b.slot_cycles)

    while len(model.lines) < lines:
        await send_rows(env, scene, [2 + len(model.lines)])
    await after_runs(env)
    await finish_seg(env)

    # The two segments lose their statistics until the next swap
    hit = seg_pixels(b, w_seg) + seg_pixels(b, mu_seg)
    for res in model.lines[fill + 1:]:
        lost = res.pixel_no_stats
        if res.block == model.lines[fill].block:
            assert lost[hit].all() and lost.sum() == len(hit), lost_slots(b, res)
        else:
            assert not lost.any(), lost_slots(b, res)
    status, log = await env.error_log()
    logged = {(e["mem"], e["inst"]) for e in log if e["dbl"]}
    dut._log.info("log (LOG_STATUS 0x%x) %s", status, log)
    assert logged == set(injected), f"logged {sorted(logged)}, expected {injected}"
    for mem in (W_MEM, MU_MEM):
        counts = await env.error_counts(mem)
        assert counts["uncorrectable"] == 1, counts


# ============================================================================
# Abort of one segment's run
# ============================================================================
def work_ram(env):
    top, rams = ram_table(env.dut)
    paths = rams.get("work RAM", [])
    assert len(paths) == 1, f"work RAM paths {paths}"
    return top, paths[0]


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_segment_run_abort(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    assert probe.segments > 1, "no segment above 0"
    victim = min(2, probe.segments - 1)
    run_block = wb + 1
    run_line = bl * run_block + probe.run_place(victim)[0]
    lines = bl * (run_block + 2) + 1
    env, scene = await seg_up(dut, lines)
    b = env.build
    model = env.model
    top, path = work_ram(env)
    mu_base = 2 * b.tri
    pixels = seg_pixels(b, victim)
    others = [p for p in range(b.pixels) if p not in pixels]
    await send_rows(env, scene, range(2, 2 + run_line))
    await after_runs(env)
    await env.drain()
    assert model.active_bank(victim).valid

    # The victim's run of its second block: a mean word goes bad after
    # step 2 has written it, and step 5 reads it
    previous = [read_word(top, path, mu_base + j) for j in range(b.det_bands)]
    task = await env.line_in_background(scene.beats(2 + run_line))
    run = next(r for r in model.runs if r.segment == victim and r.line is model.lines[-1])
    assert run.block == run_block and run.epoch == model.epoch
    count, sums, packed = model.window_sums(run.live, victim)
    expected = factor_model.factorize(count, sums, packed, b.det_bands, run.load_shift,
                                      run.min_count)
    assert expected.status == "ok", expected.status
    band = next(j for j in range(b.det_bands)
                if previous[j] is None or previous[j] & WORK_DATA != expected.mu[j])
    limit = run.start + b.factor_cycles
    while True:
        await FallingEdge(dut.clk)
        word = read_word(top, path, mu_base + band)
        if word is not None and word & WORK_DATA == expected.mu[band]:
            break
        assert env.cycle < limit, f"mu of band {band} never reached the work RAM"
    upset = env.cycle
    inject(env, "work RAM", path, mu_base + band)
    model.work_ram_error()
    await task
    await after_runs(env)
    dut._log.info("segment %d run of block %d: start %d, work RAM upset at %d", victim,
                  run_block, run.start, upset)
    assert run.outcome == "abort", seg_runs(env)

    # Outcome and bank of the victim before the next run moves FACT_STATUS
    await check_segment_registers(env, "after the abort")
    fact = await env.read(env_mod.REG_FACT_STATUS)
    want = rm.FACT_OUTCOME["abort"] | victim << 8
    assert fact & 0x7FF == want, f"FACT_STATUS 0x{fact:x}, expected 0x{want:x}"
    status = await read_seg_status(env, victim)
    assert status & (SEG_VALID | SEG_STALE) == SEG_VALID | SEG_STALE, f"0x{status:x}"
    assert not status & SEG_PENDING and status >> 12 == rm.FACT_OUTCOME["abort"], \
        f"SEG_STATUS_{victim} 0x{status:x}"
    counts = await env.error_counts(MEM_ID["work RAM"])
    assert counts["uncorrectable"] == 1, counts
    _, log = await env.error_log()
    assert any(e["dbl"] and e["mem"] == MEM_ID["work RAM"] for e in log), log

    # The victim keeps its half, stale, until its next good run swaps in
    await send_rows(env, scene, range(2 + len(model.lines), 2 + lines))
    await after_runs(env)
    await finish_seg(env)
    assert block_outcomes(env, run_block) == ["abort" if g == victim else "ok"
                                              for g in range(b.segments)], seg_runs(env)
    assert block_outcomes(env, run_block + 1) == ["ok"] * b.segments, seg_runs(env)
    for res in model.lines[run_line + 1:]:
        stale = res.block <= run_block + 1
        assert not res.pixel_no_stats.any(), (res.line, lost_slots(b, res))
        assert res.pixel_stale[pixels].all() == stale and res.pixel_stale[pixels].any() == stale
        assert not res.pixel_stale[others].any() and res.stale == stale, res.line
    line = model.lines[bl * (run_block + 1)]
    assert line.seg_banks[victim].run.block == run_block - 1
    assert all(line.seg_banks[g].run.block == run_block for g in range(b.segments)
               if g != victim)
    assert model.counters["fact_aborts"] == 1


# ============================================================================
# Changes of mode
# ============================================================================
async def ctrl_before_first_beat(env, scene, row, value, offset):
    """a CTRL write accepted offset cycles ahead of a line's first beat"""
    model = env.model
    segmented = bool(value & env_mod.CTRL_SEGMENTED)
    host = bool(value & env_mod.CTRL_HOST_MODE)

    # Write latency of the register port, measured on a harmless register
    start = env.cycle
    accepted, resp = await env.raw_write(env_mod.REG_LOAD_SHIFT, model.load_shift)
    latency = accepted - start - 1
    assert resp == env_mod.RESP_OKAY and 0 <= latency < 8, (accepted, start, resp)

    def on_accept():
        model.set_ctrl(True, host, segmented, cycle=env.cycle)

    await env.space_for(env.build.beats_per_line)
    first, (cycle, resp) = await env.drive_line(scene.beats(row), latency + offset,
                                                (env_mod.REG_CTRL, value, on_accept))
    assert resp == env_mod.RESP_OKAY
    env.dut._log.info("CTRL 0x%x accepted at cycle %d, first beat at %d", value, cycle, first)
    return first - cycle


@cocotb.test(timeout_time=8 * TIMEOUT_MS, timeout_unit="ms")
async def test_mode_changes(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    env, scene = await seg_up(dut, 6 * bl * (wb + 2), segmented=False, host=True)
    b = env.build
    model = env.model
    row = iter(range(2, scene.lines))

    def fit(seg=None):
        pixels = seg_pixels(b, seg) if seg is not None else list(range(b.pixels))
        return fit_host_coefficients(scene.x[:2, pixels].reshape(-1, b.det_bands),
                                     load_shift=8)[:3]

    # Global mode with a host bank
    await env.upload(*fit())
    await send_rows(env, scene, [next(row), next(row)])
    assert model.lines[-1].host and not model.lines[-1].segmented

    # Segmented mode set, segments 1 and 2 uploaded before a line sees it
    await env.set_ctrl(True, True, segmented=True)
    for g in (1, 2):
        await env.set_upload_seg(g)
        await env.upload(*fit(g))
    await env.set_upload_seg(0)
    await send_rows(env, scene, [next(row)])
    res = model.lines[-1]
    assert res.mode_change and res.segmented
    assert [bool(res.pixel_host[seg_pixels(b, g)].all()) for g in range(b.segments)] == \
        [g in (1, 2) for g in range(b.segments)]
    await finish_seg(env, window=False)

    # On-board statistics, then back to the global mode during a run
    await env.set_ctrl(True, False)
    while not any(r.line is model.lines[-1] for r in model.runs):
        await send_rows(env, scene, [next(row)])
    await env.wait_cycle(model.prev_last + rm.INGEST_LAT + 40)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_FACT_RUN, f"no run in progress, STATUS 0x{status:x}"
    await env.set_ctrl(True, False, segmented=False)
    await send_rows(env, scene, [next(row)])
    res = model.lines[-1]
    assert res.mode_change and not res.segmented and res.no_stats
    assert not any(bank.valid for halves in model.seg_banks for bank in halves)
    await finish_seg(env)

    # Global fill, run and swap
    while model.lines[-1].no_stats:
        await send_rows(env, scene, [next(row)])
    await after_runs(env)
    await finish_seg(env)
    assert [(r.segment, r.outcome) for r in model.runs if r.epoch == model.epoch] \
        == [(0, "ok"), (0, "ok")]

    # A change one cycle short of the lead is seen one line late, one at the
    # lead at once, and one written back is never seen
    value = env_mod.CTRL_ENABLE | env_mod.CTRL_SEGMENTED
    lead = await ctrl_before_first_beat(env, scene, next(row), value, rm.RESTART_LEAD - 1)
    assert lead == rm.RESTART_LEAD - 1 and not model.lines[-1].restart
    await send_rows(env, scene, [next(row)])
    assert model.lines[-1].mode_change and model.segmented
    lead = await ctrl_before_first_beat(env, scene, next(row), env_mod.CTRL_ENABLE,
                                        rm.RESTART_LEAD)
    assert lead == rm.RESTART_LEAD and model.lines[-1].mode_change and not model.segmented
    value = env_mod.CTRL_ENABLE | env_mod.CTRL_SEGMENTED
    await ctrl_before_first_beat(env, scene, next(row), value, rm.RESTART_LEAD)
    assert model.lines[-1].mode_change and model.segmented
    await env.set_ctrl(True, False, segmented=False)
    await env.set_ctrl(True, False, segmented=True)
    await send_rows(env, scene, [next(row)])
    assert not model.lines[-1].restart
    await finish_seg(env)

    # Statistics restart and band-map commit in the segmented mode
    epoch = model.epoch
    await env.write(env_mod.REG_CMD, env_mod.CMD_STATS_RESTART)
    model.stats_restart()
    await send_rows(env, scene, [next(row)])
    assert model.lines[-1].restart and model.epoch == epoch + 1
    await finish_seg(env)
    accepted, _ = await env.load_bandmap(scene.bandmap)
    assert accepted
    await send_rows(env, scene, [next(row)])
    assert model.lines[-1].restart and model.epoch == epoch + 2 and model.segmented
    fill = len(model.lines) - 1 + fill_lines(b)
    while len(model.lines) < fill + 1:
        await send_rows(env, scene, [next(row)])
    await after_runs(env)
    await finish_seg(env)
    assert not model.lines[-1].no_stats
    dut._log.info("runs %s", [(r.epoch, r.block, r.segment, r.outcome) for r in model.runs])


async def change_during_run(env, scene, row, segmented):
    """a change of CTRL.SEGMENTED written while the last line's run is in
    progress, a line dropped as an overrun during the run, and the next line
    at the shortest period; returns that line, the run and its end cycle"""
    model = env.model
    dut = env.dut
    await env.send_line(scene.beats(next(row)))
    run = model.runs[-1]
    assert run.line is model.lines[-1], "the line started no run"
    await env.wait_cycle(run.start + 40)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_FACT_RUN, f"no run in progress, STATUS 0x{status:x}"
    await env.set_ctrl(True, False, segmented=segmented)
    written = env.cycle
    await env.cycles(4)

    # The dropped line's first beat sees the new mode, which stays out of force
    overruns = model.counters["overrun"]
    await env.send_line(scene.beats(next(row)), spacing=False)
    dropped = env.last_beat
    assert model.counters["overrun"] == overruns + 1
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_FACT_RUN, \
        f"run ended before the dropped line's last beat, STATUS 0x{status:x}"
    assert bool(status & env_mod.ST_SEGMENTED) == (not segmented), f"STATUS 0x{status:x}"
    end = await run_end(env, run)

    # The finished run has written its half, which the change drops
    seg = run.segment
    status = await read_seg_status(env, seg)
    assert status & SEG_PENDING, f"SEG_STATUS_{seg} 0x{status:x} after the run"
    await env.send_line(scene.beats(next(row)))
    res = model.lines[-1]
    start = res.last_cycle + rm.INGEST_LAT
    dut._log.info("segment %d run of block %d: start %d, CTRL written at %d, dropped line's "
                  "last beat at %d, run end seen at %d, restart line's cycle 0 at %d "
                  "(%d cycles after the end)", seg, run.block, run.start, written, dropped,
                  end, start, start - end)
    assert res.mode_change and res.restart and res.segmented == segmented, res.line
    assert res.no_stats and res.block == 0
    assert run.outcome == "ok" and model.counters["fact_abandons"] == 0, seg_runs(env)
    assert not any(bank.valid or bank.pending for halves in model.seg_banks
                   for bank in halves)
    return res, run


@cocotb.test(timeout_time=8 * TIMEOUT_MS, timeout_unit="ms")
async def test_mode_change_during_run(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    env, scene = await seg_up(dut, 3 * bl * (wb + 1), segmented=False)
    b = env.build
    model = env.model
    row = iter(range(2, scene.lines))

    # Global to segmented during the run of block WINDOW_BLOCKS
    await send_rows(env, scene, [next(row) for _ in range(bl * wb)])
    _, run = await change_during_run(env, scene, row, True)
    assert run.segment == 0 and not run.segmented and run.block == wb
    await after_runs(env)
    await check_segment_registers(env, "after the change to the segmented mode")
    for g in range(b.segments):
        status = await read_seg_status(env, g)
        assert not status & (SEG_VALID | SEG_PENDING | SEG_FILLED), \
            f"SEG_STATUS_{g} 0x{status:x}"

    # Segmented fill up to the last run of block WINDOW_BLOCKS, then back to
    # the global mode during it, where the restart line would have swapped
    # every segment
    last = max(range(b.segments), key=lambda g: b.run_place(g))
    first_line = len(model.lines) - 1
    await send_rows(env, scene, [next(row) for _ in range(bl * wb + b.run_place(last)[0] - 1)])
    assert len(model.lines) - first_line == bl * wb + b.run_place(last)[0]
    res, run = await change_during_run(env, scene, row, False)
    assert run.segment == last and run.segmented and run.block == wb
    assert block_outcomes(env, wb) == [None] * b.segments
    previous = [r for r in model.runs if r.epoch == (model.epoch - 1) & 0xF]
    assert [(r.block, r.segment, r.outcome) for r in previous] == \
        [(wb, g, "ok") for g in range(b.segments)], seg_runs(env)
    assert not res.pixel_host.any()

    # Global lines without statistics after the change
    await send_rows(env, scene, [next(row), next(row)])
    await after_runs(env)
    assert all(r.no_stats and not r.segmented for r in model.lines[-3:])
    await finish_seg(env)
    assert model.counters["fact_abandons"] == 0
    assert model.counters["fact_starts"] == 1 + b.segments


# ============================================================================
# Host upload by segment
# ============================================================================
@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_upload_by_segment(dut):
    probe = env_mod.build_from_env(dut)
    env, scene = await seg_up(dut, 3 * probe.block_lines, segmented=False, host=True)
    b = env.build
    model = env.model

    def fit(seg):
        pixels = seg_pixels(b, seg)
        return fit_host_coefficients(scene.x[:2, pixels].reshape(-1, b.det_bands),
                                     load_shift=8)[:3]

    # A segment that the global mode does not use is uploaded and never swapped
    idle = b.segments - 1
    await env.set_upload_seg(idle)
    await env.upload(*fit(idle))
    await env.send_line(scene.beats(2))
    status = await env.read(env_mod.REG_SEG_STATUS + 4 * idle)
    assert status & SEG_PENDING and not status & SEG_VALID, f"0x{status:x}"
    assert model.lines[-1].no_stats

    # Refused selects leave UPLOAD_SEG as it is
    await env.set_ctrl(True, True, segmented=True)
    assert not await env.set_upload_seg(b.segments)
    assert not await env.set_upload_seg(8)
    assert await env.read(env_mod.REG_UPLOAD_SEG) == idle
    await env.set_upload_seg(0)
    wm, ew, mu = fit(0)
    await env.upload_begin(wm, ew, mu)
    if b.segments > 1:
        assert not await env.set_upload_seg(1)
    assert await env.set_upload_seg(0)
    assert await env.read(env_mod.REG_UPLOAD_SEG) == 0
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_UPLOAD_OPEN, f"STATUS 0x{status:x}"
    await env.upload(wm, ew, mu)

    # The latched segment takes UPLOAD_DONE
    uploaded = [0]
    for g in range(1, b.segments - 1, 2):
        await env.set_upload_seg(g)
        await env.upload(*fit(g))
        uploaded.append(g)
    await env.set_upload_seg(0)
    for g in range(b.segments):
        status = await env.read(env_mod.REG_SEG_STATUS + 4 * g)
        assert bool(status & SEG_PENDING) == (g in uploaded or g == idle), \
            f"SEG_STATUS_{g} 0x{status:x}"

    # The change of mode drops the half loaded under the global mode
    await env.send_line(scene.beats(3))
    res = model.lines[-1]
    assert res.mode_change
    for g in range(b.segments):
        host = res.pixel_host[seg_pixels(b, g)]
        assert host.all() if g in uploaded else not host.any(), (g, uploaded)
    await env.send_line(scene.beats(4))
    await finish_seg(env, window=False)


# ============================================================================
# Walker and diagnostic window
# ============================================================================
class RingWalkers:
    """walker reads of every ring entry RAM, sampled every cycle: the highest
    address, and each swept word's wait for its next read against a period"""

    def __init__(self, env):
        self.env = env
        top, paths = ring_rams(env)
        self.wrappers = [p.rpartition(".")[0] for p in paths]
        handles = [self.resolve(top, w) for w in self.wrappers]
        self.go = [h.walk_go for h in handles]
        self.addr = [h.walk_addr for h in handles]
        self.enable = [h.i_sweep_en for h in handles]
        self.highest = -1
        self.reads = 0
        self.running = False

    @staticmethod
    def resolve(top, path):
        handle = top
        for part in path.split("."):
            if "[" in part:
                name, index = part[:-1].split("[")
                handle = getattr(handle, name)[int(index)]
            else:
                handle = getattr(handle, part)
        return handle

    # Sweep windows, opened while the entry is swept
    def open(self, ram, cycle):
        self.since[ram] = cycle
        self.last[ram] = [cycle - 1] * self.words

    def close(self, ram, cycle):
        for addr, last in enumerate(self.last[ram]):
            self.note(ram, addr, last, cycle)
        if cycle - self.since[ram] >= self.period:
            self.checked += 1
        self.since[ram] = None

    def note(self, ram, addr, last, cycle):
        if cycle - last > self.period:
            self.misses.append((self.wrappers[ram], addr, last + 1, cycle - 1))

    def sample(self, ram, cycle):
        enabled = int(self.enable[ram].value)
        if enabled and self.since[ram] is None:
            self.open(ram, cycle)
        elif not enabled and self.since[ram] is not None:
            self.close(ram, cycle)
        if not int(self.go[ram].value):
            return
        addr = int(self.addr[ram].value)
        self.reads += 1
        self.highest = max(self.highest, addr)
        if self.since[ram] is None:
            self.unswept += 1
            return
        if addr >= self.words:
            self.strays.append((self.wrappers[ram], addr, cycle))
            return
        last = self.last[ram][addr]
        if last >= self.since[ram]:
            self.worst = max(self.worst, cycle - last)
        self.note(ram, addr, last, cycle)
        self.last[ram][addr] = cycle

    async def _run(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            if not self.running:
                break
            for ram in range(len(self.go)):
                self.sample(ram, self.env.cycle)

    def start(self, words, period):
        self.words = words
        self.period = period
        self.since = [None] * len(self.go)
        self.last = [None] * len(self.go)
        self.highest = -1
        self.reads = 0
        self.worst = 0
        self.checked = 0
        self.unswept = 0
        self.misses = []
        self.strays = []
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False
        for ram, since in enumerate(self.since):
            if since is not None:
                self.close(ram, self.env.cycle)

    def problems(self, label):
        """reads of entries not swept or past the swept words, and words left
        unread past the period"""
        found = []
        for wrapper, addr, first, last in self.misses[:4]:
            found.append(f"{label}: expected {wrapper} word {addr} read by its walker within "
                         f"{self.period} cycles; seen: no walker read from cycle {first} "
                         f"to {last}")
        for wrapper, addr, cycle in self.strays[:4]:
            found.append(f"{label}: {wrapper} walker read of word {addr} at cycle {cycle}, "
                         f"outside words 0 to {self.words - 1} of a swept entry")
        if self.unswept:
            found.append(f"{label}: {self.unswept} walker reads of entries whose sweep was "
                         f"not enabled")
        if not self.checked:
            found.append(f"{label}: no entry swept for a full period of {self.period} cycles")
        return found


async def check_no_ring_errors(env):
    counts = await env.error_counts(RING_MEM)
    status, log = await env.error_log()
    assert counts == {"corrected": 0, "uncorrectable": 0, "not_written": 0}, counts
    assert not [e for e in log if e["mem"] == RING_MEM], log


@cocotb.test(timeout_time=6 * TIMEOUT_MS, timeout_unit="ms")
async def test_walker_global_mode(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = bl * (wb + 2)
    extra = max(1, wb * bl + 1 - 2 * bl)
    rows = max(2 * lines, 2 + lines + 3 * bl + extra + 1)
    env, scene = await seg_up(dut, rows, segmented=False)
    b = env.build
    walkers = RingWalkers(env)

    # Global mode: region 0 only, never-written regions never read
    problems = []
    walkers.start(b.ring_words, 2 * b.ring_words + b.det_bands)
    await send_rows(env, scene, range(2, 2 + lines))
    await env.cycles(b.line_min)
    walkers.stop()
    sweeps = walkers.reads // b.ring_words
    dut._log.info("global mode: %d walker reads (%d sweeps of region 0), highest word %d, "
                  "longest wait %d of %d cycles, %d reads while not swept", walkers.reads,
                  sweeps, walkers.highest, walkers.worst, walkers.period, walkers.unswept)
    assert sweeps >= 100 and walkers.highest == b.ring_words - 1
    problems += walkers.problems("global mode")
    await check_no_ring_errors(env)
    await finish_seg(env, window=False)

    # Segmented mode: every region once the entries are complete again, and
    # the full-sweep period over the lines up to the first run
    await env.set_ctrl(True, False, segmented=True)
    first = 2 + lines
    await send_rows(env, scene, range(first, first + 2 * bl))
    walkers.start(b.entry_words, (b.segments + 1) * b.ring_words + b.det_bands)
    watched = env.cycle
    await send_rows(env, scene, range(first + 2 * bl, first + 2 * bl + extra))
    await after_runs(env)
    walkers.stop()
    runs = [r for r in env.model.runs if watched <= r.start < env.cycle]
    dut._log.info("segmented mode: %d walker reads, highest word %d, longest wait %d of %d "
                  "cycles, %d reads while not swept, runs watched %s", walkers.reads,
                  walkers.highest, walkers.worst, walkers.period, walkers.unswept,
                  [(r.block, r.segment) for r in runs])
    assert runs, "no run started while the walkers were watched"
    assert walkers.highest == b.entry_words - 1
    problems += walkers.problems("segmented mode")
    await check_no_ring_errors(env)
    await finish_seg(env)

    # Global mode again: a walker left past region 0 wraps without a read
    await env.set_ctrl(True, False, segmented=False)
    first += 2 * bl + extra
    await send_rows(env, scene, range(first, first + bl))
    walkers.start(b.ring_words, 2 * b.ring_words + b.det_bands)
    await send_rows(env, scene, range(first + bl, first + bl + 1))
    await env.cycles(b.line_min)
    walkers.stop()
    dut._log.info("global mode again: %d walker reads, highest word %d, longest wait %d of "
                  "%d cycles, %d reads while not swept", walkers.reads, walkers.highest,
                  walkers.worst, walkers.period, walkers.unswept)
    assert walkers.highest == b.ring_words - 1
    problems += walkers.problems("global mode again")
    for text in problems[:16]:
        dut._log.error(text)
    assert not problems, f"{len(problems)} walker problems"
    await check_no_ring_errors(env)
    await finish_seg(env)


@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_diagnostic_window_regions(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    env, scene = await seg_up(dut, bl * (wb + 1))
    b = env.build
    await send_rows(env, scene, range(2, 2 + bl * (wb + 1)))
    await after_runs(env)
    await finish_seg(env)

    # The last word of the last region, then selects past either end
    table = await env.ring_table()
    entry = next(t["entry"] for t in table if t["state"] == rm.ENTRY_COMPLETE)
    last = await env.ring_word(entry, b.entry_words - 1)
    block = table[entry]["block"]
    want = recompute_block(env.model, block, b.segments - 1).ring_words()[-1]
    assert last == want, f"last word {last:x}, expected {want:x}"
    for select in (entry | b.entry_words << 16, b.ring_entries,
                   entry | (b.entry_words + b.ring_words) << 16, entry | 0xFFF << 16):
        resp = await env.write(env_mod.REG_DIAG + env_mod.DIAG_SEL, select, expect=None)
        assert resp == env_mod.RESP_SLVERR, f"DIAG_SEL 0x{select:x}: response {resp}"
        await env.cycles(8)
        data = 0
        for k in range(6):
            data |= (await env.read(env_mod.REG_DIAG + env_mod.DIAG_DATA + 4 * k)) << (32 * k)
        assert data == last, f"DIAG_SEL 0x{select:x} started a read"
    for g in range(b.segments):
        count = await env.read(env_mod.REG_DIAG + env_mod.DIAG_SEG_COUNT + 32 * entry + 4 * g)
        assert count == recompute_block(env.model, block, g).count
