# ============================================================================
# test_factor_engine.py : factorization engine unit tests
# ============================================================================

import os
import random

import cocotb
import numpy as np
from scipy.linalg import cholesky, solve_triangular

import factor_cases as fc
import factor_model as fm
from factor_bench import (CAUSE_HOST, CAUSE_PENDING, CAUSE_UPLOAD, MEM_WORK, STEP_CYCLES, TAIL,
                          FactorBench, binary_pixels, entry_of, factor_cycles, gain_pixels,
                          gaussian_pixels, run_schedule, total)

PIXELS_PER_BLOCK = 256
SCORE_TOL        = 2.0 ** -10


# ============================================================================
# Helpers
# ============================================================================
def window(bench, rng, cond, pixels=PIXELS_PER_BLOCK, ages=None):
    """one entry of Gaussian pixels per live block age"""
    ages = ages or range(1, bench.window_blocks + 1)
    rows = gaussian_pixels(rng, bench.det_bands, pixels * len(ages), cond)
    return {age: entry_of(rows[k * pixels:(k + 1) * pixels])
            for k, age in enumerate(ages)}


def split(bench, rows, ages=None):
    ages = list(ages or range(1, bench.window_blocks + 1))
    size = len(rows) // len(ages)
    return {age: entry_of(rows[k * size:(k + 1) * size]) for k, age in enumerate(ages)}


def unpack(values, det_bands):
    full = np.zeros((det_bands, det_bands))
    for i in range(det_bands):
        for j in range(i + 1):
            full[i, j] = values[fm.tri_index(i, j)]
    return full


def score_error(bench, res, entries, rng, pixels=None):
    """largest relative error of d against float64 on the loaded covariance"""
    det_bands = bench.det_bands
    am = unpack(res.am, det_bands)
    am = np.tril(am) + np.tril(am, -1).T
    cov = am * 2.0 ** res.e / float(res.n) ** 2
    w_ref = solve_triangular(cholesky(cov, lower=True), np.eye(det_bands), lower=True)
    w_out = unpack(res.wm, det_bands) * 2.0 ** res.ew
    n, s, _ = total(list(entries.values()), det_bands)
    mean_ref = np.asarray(s, dtype=np.float64) / n
    mean_out = np.asarray(res.mu, dtype=np.float64) / 2.0 ** 16
    probes = gaussian_pixels(rng, det_bands, 256, 10.0)
    if pixels is not None:
        probes = np.vstack([probes, pixels])
    d_ref = np.sum(((probes - mean_ref) @ w_ref.T) ** 2, axis=1)
    d_out = np.sum(((probes - mean_out) @ w_out.T) ** 2, axis=1)
    return float(np.max(np.abs(d_out - d_ref) / d_ref))


def fail_on(errors, what):
    shown = errors[:12] + ([f"... {len(errors) - 12} more"] if len(errors) > 12 else [])
    assert not errors, f"{what}:\n  " + "\n  ".join(shown)


async def setup(dut):
    bench = FactorBench(dut)
    await bench.start()
    await bench.fill()
    return bench


def report_length(bench, run, what, repeated=False):
    length = run.done_cycle - run.start
    bench.dut._log.info(f"{what}: o_fact_done {length} cycles after the start, "
                        f"run end {run_schedule(bench.det_bands, repeated)['end']}, "
                        f"limit {factor_cycles(bench.det_bands)}")
    assert 0 < length <= factor_cycles(bench.det_bands), \
        f"{what}: run length {length} over {factor_cycles(bench.det_bands)}"
    return length


async def good_run(bench, entries, what, rng=None, during=None, mask=None,
                   expect_entries=None, repeated=False, pixels=None):
    res = bench.expect(expect_entries or entries)
    assert res.status == "ok", f"{what}: model gives {res.status}"
    run = await bench.run_block(entries, during=during)
    fail_on(bench.check_ok(run, res, bench.mask_of(expect_entries or entries)
                           if mask is None else mask, repeated), what)
    length = report_length(bench, run, what, repeated)
    if rng is not None:
        err = score_error(bench, res, expect_entries or entries, rng, pixels)
        bench.dut._log.info(f"{what}: largest relative score error {err:.3e}")
        assert err < SCORE_TOL, f"{what}: score error {err}"
    return run, res, length


def no_stray(bench):
    assert not bench.stray, f"outputs outside a run: {bench.stray[:8]}"


# ============================================================================
# Normal runs
# ============================================================================
@cocotb.test()
async def test_random_windows(dut):
    """random windows over condition numbers, bit-exact against the model"""
    bench = await setup(dut)
    rng = np.random.default_rng(cocotb.RANDOM_SEED + bench.det_bands)
    lengths = set()
    cases = [(10.0, 10, 16), (1e3, 14, 64), (1e5, 24, 16), (1e5, 20, 1000)]
    for k, (cond, load_shift, min_count) in enumerate(cases):
        bench.set_controls(load_shift=load_shift, min_count=min_count)
        ages = None
        if k == 3:
            ages = [a for a in range(1, bench.window_blocks + 1) if a != 2]
        entries = window(bench, rng, cond, ages=ages)
        res = bench.expect(entries)

        # Controls change after the start and must not matter
        async def change(b, run):
            await b.step(3)
            b.set_controls(load_shift=(load_shift + 7) % 64, min_count=1 << 30)

        run, _, length = await good_run(bench, entries, f"cond {cond:g}", rng,
                                        during=change)
        bench.set_controls(load_shift=load_shift, min_count=min_count)
        lengths.add(length)
        dut._log.info(f"cond {cond:g}: e {res.e} load {res.load} gmin {res.gmin} "
                      f"sh {res.sh} ew {res.ew} reads {run.reads}")
    assert len(lengths) == 1, f"run length depends on the data: {sorted(lengths)}"
    no_stray(bench)


@cocotb.test()
async def test_largest_counts(dut):
    """n = WINDOW_BLOCKS x 2^15 pixels at full scale, the exact 72-bit form"""
    bench = await setup(dut)
    rng = np.random.default_rng(5)
    det_bands = bench.det_bands
    count = bench.window_blocks * (1 << 15)
    bench.set_controls(load_shift=10, min_count=1024)

    entries = split(bench, binary_pixels(rng, det_bands, count))
    res = bench.expect(entries)
    assert res.e >= 30 and max(abs(v) for v in fm.form(
        *total(list(entries.values()), det_bands), det_bands)).bit_length() >= 64
    await good_run(bench, entries, "random full-scale window", rng)

    # Half the pixels at 0 and half at 65535, A at its largest
    rows = np.zeros((count, det_bands), dtype=np.int64)
    rows[0::2] = 65535
    rows[0::4, -1] = 0
    rows[1::4, -1] = 65535
    extreme = split(bench, rows)
    n, s, packed = total(list(extreme.values()), det_bands)
    assert max(abs(v) for v in fm.form(n, s, packed, det_bands)) == (65535 ** 2) * n * n // 4
    bench.set_controls(load_shift=4)
    await good_run(bench, extreme, "saturated window", rng)
    no_stray(bench)


@cocotb.test()
async def test_negative_exponent(dut):
    """few pixels of small spread, so e < 0 and Am is A shifted left"""
    bench = await setup(dut)
    rng = np.random.default_rng(13)
    det_bands = bench.det_bands
    for pixels, spread, load_shift in [(32, 4, 8), (8, 2, 4)]:
        rows = 1000 + rng.integers(0, spread, size=(pixels * bench.window_blocks, det_bands))
        entries = split(bench, rows)
        bench.set_controls(load_shift=load_shift)
        res = bench.expect(entries)
        assert res.e < 0
        _, res, _ = await good_run(bench, entries, f"{pixels} pixels a block, spread {spread}",
                                   rng)
        dut._log.info(f"e {res.e} load {res.load} gmin {res.gmin} sh {res.sh} ew {res.ew}")
    no_stray(bench)


# ============================================================================
# Failures
# ============================================================================
FAIL_PULSES = {"pivot": 1, "o_fact_fail": 1}
RANGE_PULSES = {"range": 1, "o_fact_fail": 1}
ABORT_PULSES = {"abort": 1, "o_fact_fail": 1}


async def check_failure(bench, entries, pulses, what):
    run = await bench.run_block(entries)
    fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, pulses), what)
    return run


@cocotb.test()
async def test_pivot_failure(dut):
    """a uniform window stops at column 0; a gain window at column 1"""
    bench = await setup(dut)
    det_bands = bench.det_bands
    rows = np.full((bench.window_blocks * 64, det_bands), 1234, dtype=np.int64)
    uniform = split(bench, rows)
    assert bench.expect(uniform).status == "pivot"
    await check_failure(bench, uniform, FAIL_PULSES, "uniform window")

    rng = np.random.default_rng(300)
    column = split(bench, gain_pixels(rng, det_bands, 4096, 300, 16, 200))
    bench.set_controls(load_shift=40)
    res = bench.expect(column)
    assert res.status == "pivot" and res.fail_col == 1
    await check_failure(bench, column, FAIL_PULSES, "pivot at column 1")

    bench.set_controls(load_shift=8)
    await good_run(bench, window(bench, np.random.default_rng(1), 100.0), "after failures")
    no_stray(bench)


@cocotb.test()
async def test_range_failure(dut):
    """W[1,0] out of the 32-bit range, with a Qm inside and outside 36 bits"""
    bench = await setup(dut)
    det_bands = bench.det_bands
    bench.set_controls(load_shift=63)

    # Gain 511 is the largest in range; the model test pins the Qm widths
    for gain, status in [(600, "range"), (1500, "range"), (511, "ok")]:
        entries = split(bench, np.asarray(fc.hadamard_pixels(det_bands, gain)))
        res = bench.expect(entries)
        assert res.status == status, f"gain {gain}: model gives {res.status}"
        if status == "range":
            assert res.fail_col == 1
            await check_failure(bench, entries, RANGE_PULSES, f"range, gain {gain}")
        else:
            await good_run(bench, entries, f"gain {gain}, largest Wq in range")

    # Gains of 33 and 65 overflowed five more fraction bits
    bench.set_controls(load_shift=40)
    for gain in (30, 33, 65):
        rng = np.random.default_rng(gain)
        entries = split(bench, gain_pixels(rng, det_bands, 4096, 1000, 500, gain))
        await good_run(bench, entries, f"gain {gain}, in range")
    no_stray(bench)


@cocotb.test()
async def test_low_count(dut):
    """n below MIN_COUNT, and an empty window"""
    bench = await setup(dut)
    rng = np.random.default_rng(4)
    entries = window(bench, rng, 10.0, pixels=32)
    n = sum(e.count for e in entries.values())
    low = {"low_count": 1, "o_restart_req": 1}

    bench.set_controls(min_count=n + 1)
    assert bench.expect(entries).status == "low_count"
    run = await bench.run_block(entries)
    errors = bench.check_nothing_written(run)
    errors += [e for e in bench.check_pulses(run, low) if not e.startswith("o_fact_fail")]
    fail_on(errors, "n below MIN_COUNT")

    # The statistics restart begins block 0 again
    await bench.fill(restart=True)
    bench.set_controls(min_count=n)
    await good_run(bench, entries, "n equal to MIN_COUNT")

    bench.set_controls(min_count=0)
    run = await bench.run_block({})
    errors = bench.check_nothing_written(run)
    errors += [e for e in bench.check_pulses(run, low) if not e.startswith("o_fact_fail")]
    fail_on(errors, "empty window")
    no_stray(bench)


# ============================================================================
# Ring errors
# ============================================================================
@cocotb.test()
async def test_ring_error_restart(dut):
    """one bad ring word restarts steps 1 and 2 without its entry"""
    bench = await setup(dut)
    rng = np.random.default_rng(6)
    bench.set_controls(load_shift=12, min_count=16)

    entries = window(bench, rng, 100.0)
    clean, _, clean_length = await good_run(bench, entries, "clean run")
    reads = clean.reads

    for index, age in [(3, 2), (reads - 1, bench.window_blocks)]:
        entries = window(bench, rng, 100.0)
        bench.err_reads = {index: age}
        remaining = {a: e for a, e in entries.items() if a != age}
        run, _, length = await good_run(bench, entries, f"ring error at read {index}",
                                        rng, expect_entries=remaining, repeated=True)
        assert run.reads == 2 * reads, f"reads {run.reads}, expected {2 * reads}"
        dut._log.info(f"restart adds {length - clean_length} cycles")

    # An entry that dies through another reader changes the mask alone
    entries = window(bench, rng, 100.0)
    remaining = {a: e for a, e in entries.items() if a != 1}

    async def walker_kill(b, run):
        await b.step(reads // 2)
        b.kill_at[1] = b.cycle + 1

    run, _, _ = await good_run(bench, entries, "live entry lost to another reader", rng,
                               during=walker_kill, expect_entries=remaining,
                               repeated=True)
    assert run.reads == 2 * reads, f"reads {run.reads}, expected {2 * reads}"
    no_stray(bench)


@cocotb.test()
async def test_ring_error_twice(dut):
    """a second bad ring word aborts the run"""
    bench = await setup(dut)
    rng = np.random.default_rng(7)
    entries = window(bench, rng, 100.0)
    clean, _, _ = await good_run(bench, entries, "clean run")
    reads = clean.reads

    entries = window(bench, rng, 100.0)
    bench.err_reads = {5: 1, reads + 7: 3}
    run = await bench.run_block(entries)
    fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, ABORT_PULSES),
            "second ring error")

    await good_run(bench, window(bench, rng, 100.0), "after the abort")
    no_stray(bench)


# ============================================================================
# Work RAM upsets
# ============================================================================
def upset_watcher(bench, mem, targets, bits_of, log):
    """flip stored bits of each target word once it holds its expected value"""
    pending = dict(targets)

    def watch(cycle):
        for addr, value in list(pending.items()):
            stored = bench.stored(mem, addr)
            if stored is not None and (stored & 0xFFFFFFFF) == (value & 0xFFFFFFFF):
                bits = bits_of(addr)
                bench.flip(mem, addr, bits)
                log.append((cycle, addr, bits))
                del pending[addr]

    return watch, pending


@cocotb.test()
async def test_work_ram_double(dut):
    """two flipped bits in a stored Am word abort the run with an event"""
    bench = await setup(dut)
    rng = np.random.default_rng(8)
    det_bands = bench.det_bands
    mem = bench.find_work_ram()
    entries = window(bench, rng, 100.0)
    res = bench.expect(entries)
    addr = fm.tri_index(det_bands - 1, 0)
    log = []
    watch, pending = upset_watcher(bench, mem, {addr: res.am[addr]},
                                   lambda a: [3, 17], log)
    bench.watchers.append(watch)
    run = await bench.run_block(entries)
    bench.watchers.remove(watch)
    assert not pending, f"work RAM word {addr} never held Am = {res.am[addr]}"
    errors = bench.check_nothing_written(run) + bench.check_pulses(run, ABORT_PULSES)
    dbl = [e for e in run.evts if e["dbl"]]
    if not dbl:
        errors.append("no uncorrectable work RAM event")
    elif (dbl[0]["mem"], dbl[0]["addr"]) != (MEM_WORK, addr):
        errors.append(f"event mem {dbl[0]['mem']} addr {dbl[0]['addr']}, "
                      f"expected mem {MEM_WORK} addr {addr}")
    fail_on(errors, f"double upset at work RAM word {addr} (cycle {log})")
    dut._log.info(f"double upset at word {addr} in cycle {log[0][0] - run.start} of the run, "
                  f"abort outcome in cycle {run.pulses['abort'][0] - run.start}, event {dbl[0]}")

    await good_run(bench, window(bench, rng, 100.0), "after the abort")
    no_stray(bench)


@cocotb.test()
async def test_work_ram_single(dut):
    """single flipped bits in Am, Lq, Wq and mu words change nothing"""
    bench = await setup(dut)
    rng = np.random.default_rng(9)
    pick = random.Random(9)
    det_bands = bench.det_bands
    tri = bench.tri
    mem = bench.find_work_ram()
    entries = window(bench, rng, 1000.0)
    res = bench.expect(entries)

    # Am of the last row, Lq below the diagonal once Am is replaced, then Wq and mu
    targets = {}
    for j in range(0, det_bands - 1, max(1, det_bands // 6)):
        targets[fm.tri_index(det_bands - 1, j)] = res.am[fm.tri_index(det_bands - 1, j)]
    lq_words = {fm.tri_index(i, 0): res.lq[fm.tri_index(i, 0)]
                for i in range(1, det_bands, max(1, det_bands // 4))}
    wq_words = {tri + fm.tri_index(i, i - 1): res.wq[fm.tri_index(i, i - 1)]
                for i in range(1, det_bands, max(1, det_bands // 4))}
    mu_words = {2 * tri + j: res.mu[j] for j in range(0, det_bands, 5)}
    log = []
    bits = lambda a: [pick.randrange(39)]
    watchers = [upset_watcher(bench, mem, t, bits, log)
                for t in (targets, mu_words, wq_words)]

    # Lq words are watched only after their Am has been replaced
    lq_watch, lq_pending = upset_watcher(
        bench, mem, {a: v for a, v in lq_words.items() if v != res.am[a]}, bits, log)
    for watch, _ in watchers:
        bench.watchers.append(watch)
    bench.watchers.append(lq_watch)
    await good_run(bench, entries, "single upsets", rng)
    for watch, _ in watchers:
        bench.watchers.remove(watch)
    bench.watchers.remove(lq_watch)
    left = [a for _, p in watchers for a in p] + list(lq_pending)
    assert not left, f"work RAM words never held their value: {left}"
    corrected = [e for _, e in bench.evts if not e["dbl"]]
    dut._log.info(f"{len(log)} single upsets in the work RAM, {len(corrected)} corrected events")
    no_stray(bench)


# ============================================================================
# Modes and interruptions
# ============================================================================
CAUSES = {"host_mode": CAUSE_HOST, "upload": CAUSE_UPLOAD, "pending": CAUSE_PENDING}
DISCARD_PULSES = {"discard": 1}
STOP_PULSES = {"stop": 1}


@cocotb.test()
async def test_discard_modes(dut):
    """host mode, a pending bank or an open upload: nothing written, discard outcome"""
    bench = await setup(dut)
    rng = np.random.default_rng(10)
    for names in (["host_mode"], ["pending"], ["upload"], ["host_mode", "upload", "pending"]):
        bench.set_controls(**{name: True for name in names})
        run = await bench.run_block(window(bench, rng, 100.0))
        bench.set_controls(**{name: False for name in names})
        cause = sum(CAUSES[name] for name in names)
        fail_on(bench.check_nothing_written(run)
                + bench.check_pulses(run, DISCARD_PULSES, cause=cause),
                f"{' and '.join(names)} through the run")
    await good_run(bench, window(bench, rng, 100.0), "modes cleared", rng)
    no_stray(bench)


async def pulse_at(bench, run, offset, **controls):
    """controls high in cycle offset of the run alone"""
    target = run.start + offset
    assert bench.cycle < target - 1, f"cycle {offset} of the run already passed"
    await bench.step(target - 1 - bench.cycle)
    bench.set_controls(**{name: True for name in controls})
    await bench.step()
    bench.set_controls(**{name: False for name in controls})
    await bench.step()


def check_ended(bench, run, offset, what, pulses=None):
    """a run ended in step 5 by a control high in cycle offset"""
    sched = run_schedule(bench.det_bands)
    writes = [c - run.start for c in bench.write_cycles(run)]
    errors = bench.check_schedule(run) + bench.check_pulses(run, pulses or STOP_PULSES)
    late = [c for c in writes if c > offset]
    if late:
        errors.append(f"bank writes after cycle {offset} in cycles {late[:8]}")
    bench.dut._log.info(
        f"{what}: step 5 from cycle {sched['step5']}, control in cycle {offset}, "
        f"{len([c for c in writes if c < offset])} bank writes before it, "
        f"{writes.count(offset)} in it, o_running low from cycle {run.end - run.start}")
    fail_on(errors, what)


@cocotb.test()
async def test_step5_interrupt(dut):
    """HOST_MODE or an open upload for one cycle in step 5 ends the run"""
    bench = await setup(dut)
    rng = np.random.default_rng(14)
    sched = run_schedule(bench.det_bands)
    middle = sched["step5"] + STEP_CYCLES[bench.det_bands][3] // 2

    for name in ("host_mode", "upload"):
        async def interrupt(b, run):
            await pulse_at(b, run, middle, **{name: True})

        run = await bench.run_block(window(bench, rng, 100.0), during=interrupt)
        check_ended(bench, run, middle, f"{name} in cycle {middle}")

    # The first cycle of step 5 ends the run before any write
    async def first(b, run):
        await pulse_at(b, run, sched["step5"], host_mode=True)

    run = await bench.run_block(window(bench, rng, 100.0), during=first)
    check_ended(bench, run, sched["step5"], "host_mode in the first cycle of step 5")
    fail_on(bench.check_nothing_written(run), "host_mode in the first cycle of step 5")

    await good_run(bench, window(bench, rng, 100.0), "after step 5 interrupts", rng)
    no_stray(bench)


@cocotb.test()
async def test_discard_sample_cycle(dut):
    """the discard condition is sampled in the last cycle of step 4 alone"""
    bench = await setup(dut)
    rng = np.random.default_rng(15)
    last = run_schedule(bench.det_bands)["step5"] - 1

    for name in ("host_mode", "upload", "pending"):
        async def discard(b, run):
            await pulse_at(b, run, last, **{name: True})

        run = await bench.run_block(window(bench, rng, 100.0), during=discard)
        fail_on(bench.check_nothing_written(run)
                + bench.check_pulses(run, DISCARD_PULSES, cause=CAUSES[name]),
                f"{name} in the last cycle of step 4 (cycle {last})")

    # One cycle earlier is not sampled
    async def early(b, run):
        await pulse_at(b, run, last - 1, host_mode=True)

    await good_run(bench, window(bench, rng, 100.0),
                   f"host_mode in cycle {last - 1}, before the sample", rng, during=early)
    no_stray(bench)


@cocotb.test()
async def test_stop_at_run_end(dut):
    """HOST_MODE in the last cycle of step 5 or in the run end cycle stops the run"""
    bench = await setup(dut)
    rng = np.random.default_rng(18)
    end = run_schedule(bench.det_bands)["end"]

    # In the cycle before the run end the run ends without o_fact_done; in
    # the run end cycle o_fact_done still pulses, and the bank ignores it
    for offset, name, pulses in [
            (end - 1, "host_mode", STOP_PULSES),
            (end - 1, "upload", STOP_PULSES),
            (end, "host_mode", {"o_fact_done": 1, "stop": 1})]:
        async def control(b, run):
            await pulse_at(b, run, offset, **{name: True})

        run = await bench.run_block(window(bench, rng, 100.0), during=control)
        check_ended(bench, run, offset, f"{name} in cycle {offset}", pulses)
        if run.pulses.get("stop") != [run.start + end]:
            fail_on([f"stop outcome in cycles {run.pulses.get('stop')}, expected "
                     f"{run.start + end}"], f"{name} in cycle {offset}")

    # An open upload alone in the run end cycle does not hold the bank back
    async def upload_end(b, run):
        await pulse_at(b, run, end, upload=True)

    await good_run(bench, window(bench, rng, 100.0), f"upload in cycle {end}", rng,
                   during=upload_end)
    no_stray(bench)


@cocotb.test()
async def test_outcome_cycle(dut):
    """every outcome comes in the first cycle after o_running falls"""
    bench = await setup(dut)
    rng = np.random.default_rng(19)
    run, _, _ = await good_run(bench, window(bench, rng, 100.0), "clean run")
    bench.set_controls(host_mode=True)
    discarded = await bench.run_block(window(bench, rng, 100.0))
    bench.set_controls(host_mode=False)
    errors = []
    for what, r in (("good", run), ("discard", discarded)):
        cycles = r.pulses.get(what, [])
        if cycles != [r.end]:
            errors.append(f"{what} outcome in cycles {cycles}, o_running low from {r.end}")
    fail_on(errors, "outcome cycle")
    no_stray(bench)


@cocotb.test()
async def test_abandon(dut):
    """a restart line while running abandons the run and restarts the count"""
    bench = await setup(dut)
    rng = np.random.default_rng(11)
    entries = window(bench, rng, 100.0)
    _, _, length = await good_run(bench, entries, "clean run")

    for fraction in (0.02, 0.6):
        async def restart_line(b, run):
            await b.step(int(length * fraction))
            b.block = 0
            b.drive_line(True, restart=True)
            await b.step(1)

        run = await bench.run_block(entries, during=restart_line)
        fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, {"abandon": 1}),
                f"restart line at {fraction:.0%} of the run")
        for _ in range(1, bench.window_blocks):
            await bench.run_block({}, expect_start=False)
    await good_run(bench, entries, "after the restart", rng)
    no_stray(bench)


@cocotb.test()
async def test_reset_mid_run(dut):
    """reset in the middle of a run, then blocks counted from the reset"""
    bench = await setup(dut)
    rng = np.random.default_rng(12)
    entries = window(bench, rng, 100.0)
    _, _, length = await good_run(bench, entries, "clean run")

    async def reset(b, run):
        await b.step(length // 3)
        await b.reset()

    run = await bench.run_block(entries, during=reset)
    fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, {}),
            "reset during the run")
    assert not int(dut.o_running.value), "o_running after reset"
    await bench.fill()
    await good_run(bench, entries, "after reset", rng)
    no_stray(bench)


@cocotb.test()
async def test_idle_write_upsets(dut):
    """an upset write flag of the output unit between runs writes no bank word"""
    bench = await setup(dut)
    rng = np.random.default_rng(24)
    await good_run(bench, window(bench, rng, 100.0), "clean run")
    # The net is set for one cycle and then given back the idle unit's 0,
    # because a value written to a net holds until its driver changes.
    for name in ("out_fact_wr", "out_fact_mu_wr"):
        await bench.step(2 * TAIL)
        target = bench.cycle + 2

        def upset(cycle, handle=getattr(dut, name), target=target):
            if cycle in (target, target + 1):
                handle.value = int(cycle == target)

        bench.watchers.append(upset)
        await bench.step(4)
        bench.watchers.remove(upset)
    no_stray(bench)


# ============================================================================
# Review windows
# ============================================================================
@cocotb.test()
async def test_review_hadamard(dut):
    """loaded condition number near 1e5 that F = gmin + 26 could not hold"""
    bench = await setup(dut)
    rng = np.random.default_rng(16)
    pixels = np.asarray(fc.hadamard_pixels(bench.det_bands), dtype=np.int64)
    entries = split(bench, pixels)
    for load_shift in (20, 12):
        bench.set_controls(load_shift=load_shift)
        _, res, _ = await good_run(bench, entries, f"Hadamard window, LOAD_SHIFT {load_shift}",
                                   rng, pixels=pixels)
        dut._log.info(f"LOAD_SHIFT {load_shift}: e {res.e} load {res.load} gmin {res.gmin} "
                      f"largest |Wq| {res.wq_max} sh {res.sh} ew {res.ew}")
    no_stray(bench)


@cocotb.test()
async def test_review_lq_range(dut):
    """Lq[2,1] past 32 bits is a range failure, not a wrapped result"""
    bench = await setup(dut)
    entries = split(bench, np.asarray(fc.wrap_pixels(bench.det_bands), dtype=np.int64))
    for load_shift in (30, 63):
        bench.set_controls(load_shift=load_shift)
        res = bench.expect(entries)
        assert res.status == "range" and res.fail_col == 1, \
            f"model gives {res.status} at column {res.fail_col}"
        await check_failure(bench, entries, RANGE_PULSES, f"Lq range, LOAD_SHIFT {load_shift}")
    bench.set_controls(load_shift=8)
    await good_run(bench, window(bench, np.random.default_rng(17), 100.0), "after Lq range")
    no_stray(bench)


# ============================================================================
# Segments
# ============================================================================
def segment_plan(bench):
    """every segment on the small triangles, the first and last on the large"""
    if bench.det_bands <= 12 or bench.segments <= 2:
        return list(range(bench.segments))
    return [0, bench.segments - 1]


def segment_windows(bench, rng, plan, pixels=PIXELS_PER_BLOCK):
    """a window of its own for every segment, segment g without block age g"""
    regions = {}
    for k, seg in enumerate(plan):
        ages = [a for a in range(1, bench.window_blocks + 1) if a != seg or seg == 0]
        regions[seg] = window(bench, rng, [10.0, 100.0][k % 2], pixels=pixels, ages=ages)
    return regions


async def segmented_setup(dut):
    """the bench in the segmented mode after a restart and a window fill"""
    bench = FactorBench(dut)
    await bench.start()
    bench.set_mode(True)
    await bench.fill(restart=True)
    return bench


def check_segment_runs(bench, runs, plan, regions, what):
    errors = []
    for run, seg in zip(runs, plan):
        if run.seg != seg:
            errors.append(f"run of segment {seg} started as segment {run.seg}")
        res = bench.expect(regions[seg])
        assert res.status == "ok", f"{what}: model gives {res.status} for segment {seg}"
        errors += [f"segment {seg}: {e}" for e in bench.check_ok(run, res,
                                                                 bench.mask_of(regions[seg]))]
    fail_on(errors, what)


@cocotb.test()
async def test_segment_runs(dut):
    """runs of several segments in one block, each on its own region"""
    bench = await segmented_setup(dut)
    rng = np.random.default_rng(20)
    plan = segment_plan(bench)

    regions = segment_windows(bench, rng, plan)
    runs = await bench.run_lines(plan, regions)
    check_segment_runs(bench, runs, plan, regions, "one run a line")

    # Two run slots a line, the segments in reverse order
    plan = plan[::-1]
    regions = segment_windows(bench, rng, plan)
    runs = await bench.run_lines(plan, regions, runs_per_line=2)
    check_segment_runs(bench, runs, plan, regions, "two runs a line")
    dut._log.info(f"segments {plan}, runs of line 0 at cycles "
                  f"{[r.start - runs[0].start for r in runs[:2]]}")
    no_stray(bench)


@cocotb.test()
async def test_segment_low_count(dut):
    """a low count in the segmented mode requests a segment restart alone"""
    bench = await segmented_setup(dut)
    rng = np.random.default_rng(21)
    last = bench.segments - 1
    plan = [last, 0] if last else [0]
    regions = segment_windows(bench, rng, plan, pixels=32)
    n = sum(e.count for e in regions[last].values())
    other = sum(e.count for e in regions[0].values())

    # Segment last below MIN_COUNT, segment 0 above it
    min_count = n + 1 if other > n else other + 1
    low_seg = last if other > n else 0
    bench.set_controls(min_count=min_count)
    runs = await bench.run_lines(plan, regions)
    low_run = runs[plan.index(low_seg)]
    errors = bench.check_nothing_written(low_run)
    errors += bench.check_pulses(low_run, {"low_count": 1, "o_seg_restart_req": 1})
    if low_run.pulses.get("o_seg_restart_req") != [low_run.end]:
        errors.append(f"o_seg_restart_req in cycles {low_run.pulses.get('o_seg_restart_req')}, "
                      f"outcome cycle {low_run.end}")
    fail_on(errors, f"segment {low_seg} below MIN_COUNT")
    if len(plan) > 1:
        good = [r for r in runs if r is not low_run][0]
        res = bench.expect(regions[good.seg])
        fail_on(bench.check_ok(good, res, bench.mask_of(regions[good.seg])),
                f"segment {good.seg} beside the low count")
    seg_offset = low_run.end - low_run.start

    # The mode is the one latched at the start, whatever i_seg shows later
    async def flip_mode(b, run, seg):
        await b.step(5)
        b.put("i_seg", 0)

    runs = await bench.run_lines([low_seg], {low_seg: regions[low_seg]}, during=flip_mode)
    fail_on(bench.check_pulses(runs[0], {"low_count": 1, "o_seg_restart_req": 1}),
            "segmented low count with i_seg in the global mode during the run")

    # The global mode pulses o_restart_req in the same cycle of the run
    bench.set_mode(False)

    async def flip_global(b, run):
        await b.step(5)
        b.put("i_seg", b.seg_idle | (1 << 35))

    run = await bench.run_block(regions[low_seg], during=flip_global)
    errors = bench.check_pulses(run, {"low_count": 1, "o_restart_req": 1})
    if run.pulses.get("o_restart_req") != [run.start + seg_offset]:
        errors.append(f"o_restart_req in cycle {run.pulses.get('o_restart_req')}, expected "
                      f"{run.start + seg_offset}")
    fail_on(errors, "global low count with i_seg in the segmented mode during the run")
    no_stray(bench)


@cocotb.test()
async def test_segment_discard_pending(dut):
    """the discard at the end of step 4 reads the pending flag of the run segment"""
    bench = await segmented_setup(dut)
    rng = np.random.default_rng(22)
    every = (1 << 8) - 1
    for seg in segment_plan(bench):
        regions = segment_windows(bench, rng, [seg])
        bench.set_controls(pending=every & ~(1 << seg))
        runs = await bench.run_lines([seg], regions)
        res = bench.expect(regions[seg])
        fail_on(bench.check_ok(runs[0], res, bench.mask_of(regions[seg])),
                f"segment {seg} with every other segment pending")

        bench.set_controls(pending=1 << seg)
        runs = await bench.run_lines([seg], regions)
        fail_on(bench.check_nothing_written(runs[0])
                + bench.check_pulses(runs[0], DISCARD_PULSES, cause=CAUSE_PENDING),
                f"segment {seg} pending")
    bench.set_controls(pending=0)

    # The global mode reads segment 0 alone
    bench.set_mode(False)
    bench.set_controls(pending=every & ~1)
    await good_run(bench, window(bench, rng, 100.0), "global mode, segments 1 to 7 pending")
    bench.set_controls(pending=1)
    run = await bench.run_block(window(bench, rng, 100.0))
    fail_on(bench.check_nothing_written(run)
            + bench.check_pulses(run, DISCARD_PULSES, cause=CAUSE_PENDING),
            "global mode, segment 0 pending")
    bench.set_controls(pending=0)
    no_stray(bench)


@cocotb.test()
async def test_segment_start_guard(dut):
    """a run request while running is ignored, and a restart line abandons"""
    bench = await segmented_setup(dut)
    rng = np.random.default_rng(23)
    first, second = (1, bench.segments - 1) if bench.segments > 1 else (0, 0)
    regions = segment_windows(bench, rng, [first, second])

    async def request(b, run, seg):
        await b.step(run_schedule(b.det_bands)["step3"])
        b.request_run(second)
        await b.step()
        b.start_seg = seg

    runs = await bench.run_lines([first], regions, during=request)
    res = bench.expect(regions[first])
    errors = bench.check_ok(runs[0], res, bench.mask_of(regions[first]))
    if runs[0].count("o_win_start") != 1:
        errors.append(f"o_win_start in cycles {runs[0].pulses['o_win_start']}")
    fail_on(errors, f"segment {first} with a request for segment {second} in step 3")
    runs = await bench.run_lines([second], regions)
    res = bench.expect(regions[second])
    fail_on(bench.check_ok(runs[0], res, bench.mask_of(regions[second])),
            f"segment {second} after the ignored request")

    # A restart line in the run abandons it, and no segment restart is asked for
    async def restart_line(b, run, seg):
        await b.step(run_schedule(b.det_bands)["step4"])
        b.block = 0
        b.drive_line(True, restart=True)
        await b.step(1)

    runs = await bench.run_lines([second], regions, during=restart_line)
    fail_on(bench.check_nothing_written(runs[0]) + bench.check_pulses(runs[0], {"abandon": 1}),
            f"restart line in the run of segment {second}")
    no_stray(bench)


# ============================================================================
# Upsets in the triplicated window count and MIN_COUNT copy
# ============================================================================
OUTPUT_PORTS = ["o_win_start", "o_win_rd", "o_win_addr", "o_fact_wr", "o_fact_w_addr",
                "o_fact_w_data", "o_fact_mu_wr", "o_fact_mu_addr", "o_fact_mu_data",
                "o_fact_done", "o_fact_exp", "o_fact_window", "o_fact_fail", "o_run_seg",
                "o_restart_req", "o_seg_restart_req", "o_running", "o_outcome",
                "o_fact_cause", "o_evt"]
LOW_PULSES = {"low_count": 1, "o_restart_req": 1}
SAMPLE_OFFSET = 4   # run cycle in which the form loads the window count
COPY_TESTS_MAX_BANDS = 12


def copy_test_excluded(unchecked):
    """why a copy upset test is left out of this build, or None"""
    if int(cocotb.top.DET_BANDS.value) > COPY_TESTS_MAX_BANDS:
        return f"runs at D = {COPY_TESTS_MAX_BANDS} and below"
    if unchecked and os.environ.get("FACTOR_ASSERTIONS_OFF") != "1":
        return "runs without the design's assertions, job d8.unchecked of run_factor.sh"
    return None


def count_registers(dut):
    """window count with its triple, low-count flag, MIN_COUNT copy"""
    ctl = dut.u_form.u_ctl
    return {"count": ctl.u_count_reg, "count_low": ctl.u_count_low_reg,
            "min_count": dut.u_min_count_reg}


def copies(tmr):
    return [getattr(tmr, f"u_copy_{copy}").q_r for copy in range(3)]


async def traced_run(bench, entries, during=None):
    """one run block, with every output from the run start to the block end"""
    trace = {}

    def monitor(cycle):
        trace[cycle] = tuple(str(getattr(bench.dut, name).value) for name in OUTPUT_PORTS)

    bench.monitors.append(monitor)
    run = await bench.run_block(entries, during=during)
    bench.monitors.remove(monitor)
    return run, [trace[c] for c in sorted(trace) if c >= run.start]


def trace_errors(trace, reference):
    errors = []
    if len(trace) != len(reference):
        errors.append(f"{len(trace)} cycles traced, {len(reference)} in the reference")
    for offset, (seen, want) in enumerate(zip(trace, reference)):
        for name, a, b in zip(OUTPUT_PORTS, seen, want):
            if a != b:
                errors.append(f"run cycle {offset}: {name} {a}, reference {b}")
    return errors


class CopyFlips:
    """Flips one bit of one copy every cycle, every bit of every copy in each
    phase of the run in turn. Consecutive flips hit different registers, so a
    copy is refreshed before its register is hit again."""

    PHASES = ("early", "decide", "held")

    def __init__(self, bench, registers, rng, decision):
        self.bench = bench
        self.rng = rng
        self.decision = decision
        self.targets = []
        for name, tmr in registers.items():
            width = len(tmr.o_q)
            for copy, storage in enumerate(copies(tmr)):
                self.targets += [(name, copy, storage, bit) for bit in range(width)]
        self.pending = {phase: [] for phase in self.PHASES}
        self.hit = {phase: set() for phase in self.PHASES}
        self.last = None
        self.flips = 0

    def phase(self, cycle):
        """early up to the count's load, decide up to the low-count decision"""
        run = self.bench.run
        if run is None or run.end >= 0:
            return "held"
        offset = cycle - run.start
        if offset <= SAMPLE_OFFSET:
            return "early"
        return "decide" if offset <= self.decision else "held"

    def __call__(self, cycle):
        phase = self.phase(cycle)
        pending = self.pending[phase]
        if not pending:
            pending.extend(self.rng.sample(range(len(self.targets)), len(self.targets)))
        for k, index in enumerate(pending):
            name, _, storage, bit = self.targets[index]
            if name != self.last:
                del pending[k]
                storage.value = int(storage.value) ^ (1 << bit)
                self.hit[phase].add(index)
                self.last = name
                self.flips += 1
                return
        self.last = None

    def covered(self):
        return all(len(self.hit[p]) == len(self.targets) for p in ("decide", "held"))


async def decision_offset(bench, entries):
    """run cycle of the low-count decision, two before the outcome"""
    n = sum(e.count for e in entries.values())
    bench.set_controls(min_count=n + 1)
    run = await bench.run_block(entries)
    fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, LOW_PULSES),
            "low count before the upsets")
    return run.end - run.start - 2


# A test filter runs a skipped test as well, so each of these tests checks
# its build again
@cocotb.skipif(copy_test_excluded(False) is not None, reason=copy_test_excluded(False))
@cocotb.test()
async def test_count_copy_upsets(dut):
    """one flipped copy of the window count, low-count flag or MIN_COUNT copy changes no output"""
    if copy_test_excluded(False):
        dut._log.info(f"left out: {copy_test_excluded(False)}")
        return
    bench = await setup(dut)
    rng = np.random.default_rng(25)
    entries = window(bench, rng, 100.0, pixels=32)
    n = sum(e.count for e in entries.values())
    decision = await decision_offset(bench, entries)
    registers = count_registers(dut)
    flips = CopyFlips(bench, registers, random.Random(25), decision)

    # n equal to MIN_COUNT is a good run and one less is a low count, so an
    # upset that reached either value would change the outcome. The first
    # run of each sets the held outputs (exponent and window) for the others.
    for min_count, pulses in [(n, {"o_fact_done": 1, "good": 1}), (n + 1, LOW_PULSES)]:
        bench.set_controls(min_count=min_count)
        await bench.run_block(entries)
        reference, reference_trace = await traced_run(bench, entries)
        fail_on(bench.check_pulses(reference, pulses), f"MIN_COUNT {min_count}, reference")
        if "good" in pulses:
            fail_on(bench.check_ok(reference, bench.expect(entries), bench.mask_of(entries)),
                    f"MIN_COUNT {min_count}, reference")
        _, again = await traced_run(bench, entries)
        fail_on(trace_errors(again, reference_trace), f"MIN_COUNT {min_count}, second reference")

        flips.hit = {phase: set() for phase in CopyFlips.PHASES}
        before = flips.flips
        bench.watchers.append(flips)
        runs = 0
        while not flips.covered():
            assert runs < 40, f"copy bits not covered after {runs} runs"
            _, trace = await traced_run(bench, entries)
            fail_on(trace_errors(trace, reference_trace),
                    f"MIN_COUNT {min_count}, run {runs} with upsets")
            runs += 1
        bench.watchers.remove(flips)
        dut._log.info(f"MIN_COUNT {min_count}: {runs} runs, {flips.flips - before} flips over "
                      f"{len(flips.targets)} copy bits, decision in run cycle {decision}, "
                      f"{len(flips.hit['early'])} bits also flipped before the sample")
    no_stray(bench)


# The design's own assertions report an upset of every copy, so this test
# runs only in the build without them
@cocotb.skipif(copy_test_excluded(True) is not None, reason=copy_test_excluded(True))
@cocotb.test()
async def test_count_all_copies(dut):
    """the same bit flipped in all three copies of each register is seen"""
    if copy_test_excluded(True):
        dut._log.info(f"left out: {copy_test_excluded(True)}")
        return
    bench = await setup(dut)
    rng = np.random.default_rng(26)
    entries = window(bench, rng, 100.0, pixels=32)
    n = sum(e.count for e in entries.values())
    decision = await decision_offset(bench, entries)
    registers = count_registers(dut)
    triple_w = len(registers["count"].o_q) - 32
    bench.set_controls(min_count=n)
    res = bench.expect(entries)
    await bench.run_block(entries)
    _, reference_trace = await traced_run(bench, entries)

    def flip_all(tmr, bit, offset):
        """the same bit of every copy, in run cycle offset"""
        async def during(b, run):
            def flip(cycle):
                for storage in copies(tmr):
                    storage.value = int(storage.value) ^ (1 << bit)

            await b.step(run.start + offset - 1 - b.cycle)
            b.watchers.append(flip)
            await b.step()
            b.watchers.remove(flip)
        return during

    # Each of these ends a run of n = MIN_COUNT as a low count
    top_bit = n.bit_length() - 1
    cases = [("MIN_COUNT bit 30", registers["min_count"], 30, SAMPLE_OFFSET + 3),
             (f"n bit {top_bit}", registers["count"], triple_w + top_bit, SAMPLE_OFFSET + 3),
             ("low-count flag", registers["count_low"], 0, decision)]
    for what, tmr, bit, offset in cases:
        run = await bench.run_block(entries, during=flip_all(tmr, bit, offset))
        fail_on(bench.check_nothing_written(run) + bench.check_pulses(run, LOW_PULSES),
                f"{what} in all copies")

    # 3n feeds the mean divider alone
    triple_bit = (3 * n).bit_length() - 1
    run, trace = await traced_run(bench, entries,
                                  during=flip_all(registers["count"], triple_bit,
                                                  SAMPLE_OFFSET + 3))
    errors = bench.check_ok(run, res, bench.mask_of(entries))
    assert any(e.startswith("mu[") for e in errors), \
        f"3n bit {triple_bit} in all copies left every mean as the model gives it"
    assert trace_errors(trace, reference_trace), "3n upset in all copies not seen"
    no_stray(bench)
