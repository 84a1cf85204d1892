# ============================================================================
# test_corners.py : memory upsets, FIFO stalls, uploads and wide bins
# ============================================================================

import copy
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, flip_bits, ram_table, ram_words, read_word, storage
from rxd_env import bring_up, finish, fit_host_coefficients, send_scene, small_bandmap
from upset_checks import bank_upset_up, expect_uncorrectable, hold_in_fifo, upload_at_next_block

TIMEOUT_MS = 40

# Memories whose owner reads words in consecutive cycles
BACK_TO_BACK = ("transposer", "ring", "W bank", "mu bank")
TABLES = ("band map", "mask")


# ============================================================================
# Helpers
# ============================================================================
def wide_bandmap(build):
    """bins of three and four input bands with a gap, then single bands"""
    bandmap = [(0, 3), (4, 4)]
    pos = 8
    for _ in range(build.det_bands - 2):
        bandmap.append((pos, 1))
        pos += 1
    assert pos <= build.in_bands, f"{build.in_bands} input bands hold no bins of 3 and 4"
    return bandmap


def holds_row_word(value, expected):
    """the stored word holds the expected data bits of a row accumulator word"""
    return value is not None and value & ((1 << rm.ROW_DATA_BITS) - 1) == expected


def upset_every_word(top, paths, rng):
    """one flipped bit in every readable word of the given RAMs"""
    count = 0
    for path in paths:
        width = len(storage(top, path)[0])
        for addr in range(ram_words(top, path)):
            if flip_bits(top, path, addr, [rng.randrange(width)]) is not None:
                count += 1
    return count


async def catch_partial_sum(env, beats, band, word, flip):
    """send a line and call flip(path, addr) once the row accumulator holds
    the partial sums of the given input band and word, before the next band
    reads them; returns whether the word was seen"""
    dut, b = env.dut, env.build
    raw = rm.beats_to_raw(beats, b)
    samples = [int(raw[band, 4 * word + n]) & 0xFFFF for n in range(4)]
    want = rm.row_word(samples, rm.sample_saturated(samples, env.model.sat_level))
    top, rams = ram_table(dut)
    places = [(p, a) for p in rams["row accumulator"] for a in range(ram_words(top, p))]
    before = {place: read_word(top, *place) for place in places}
    await env.space_for(len(beats))
    lines = len(env.model.lines)
    task = cocotb.start_soon(env.send_line(beats, spacing=False))
    found = None
    while found is None and not task.done() and len(env.model.lines) == lines:
        await FallingEdge(dut.clk)
        for place in places:
            value = read_word(top, *place)
            if holds_row_word(value, want) and not holds_row_word(before[place], want):
                found = place
                break
            before[place] = value
    if found is not None and len(env.model.lines) == lines:
        flip(found[0], found[1])
    else:
        found = None
    await task
    return found is not None


def unique_word(beats, build, band):
    """a word of the band whose four samples no other word repeats"""
    raw = rm.beats_to_raw(beats, build)
    words = [tuple(int(raw[band, 4 * w + n]) for n in range(4))
             for w in range(build.pixels // 4)]
    unique = [w for w in range(len(words)) if words.count(words[w]) == 1]
    assert unique, f"every word of band {band} repeats"
    return unique[len(unique) // 2]


# ============================================================================
# Bins of three and four input bands
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bins_of_three_and_four(dut):
    probe = env_mod.build_from_env(dut)
    bandmap = wide_bandmap(probe)
    env, scene, _ = await bring_up(dut, lines=3, flag=0, bandmap=bandmap)
    await send_scene(env, scene, 2, 3)
    await finish(env)
    assert env.model.bandmap_active[:2] == [(0, 3), (4, 4)]
    await env.check_window()


# ============================================================================
# Row accumulator upsets between two bands of a bin
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_row_accumulator_upsets(dut):
    probe = env_mod.build_from_env(dut)
    bandmap = wide_bandmap(probe)
    env, scene, _ = await bring_up(dut, lines=4, flag=0, bandmap=bandmap)
    b = env.build
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    top, _ = ram_table(dut)
    band = bandmap[1][0]

    # A single-bit upset is corrected and changes nothing
    beats = scene.beats(2)
    word = unique_word(beats, b, band)
    hits = []

    def single(path, addr):
        flip_bits(top, path, addr, [3])
        hits.append((path, addr, env.cycle))

    assert await catch_partial_sum(env, beats, band, word, single), \
        f"partial sums of band {band} word {word} never seen"
    await env.drain()
    counts = await env.error_counts(MEM_ID["row accumulator"])
    dut._log.info("single-bit upset %s, counts %s", hits, counts)
    assert counts["corrected"] >= 1 and counts["uncorrectable"] == 0, counts

    # A double-bit upset marks the word's pixels, whose partial sums and
    # saturated bits are used as read: sum bit 9 of the first pixel and the
    # saturated bit of the third
    beats = scene.beats(3)
    word = unique_word(beats, b, band)
    bits = [9, rm.row_sat_bit(2)]

    def double(path, addr):
        flip_bits(top, path, addr, bits)
        env.model.row_accumulator_upset(1, word, 1, sum(1 << bit for bit in bits))
        hits.append((path, addr, env.cycle))

    assert await catch_partial_sum(env, beats, band, word, double), \
        f"partial sums of band {band} word {word} never seen"
    await send_scene(env, scene, 4, 1)
    await env.drain()
    env.check_tap()
    await env.check_memory()
    await env.check_counters()
    await expect_uncorrectable(env, "row accumulator", irq_line=False)
    await env.check_window()


# ============================================================================
# Double-bit upset in a mu bank word
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_mu_bank(dut):
    env, scene = await bank_upset_up(dut)
    b = env.build

    # The word of the active bank's mu that no other bank holds
    bank = env.model.banks[env.model.active]
    top, rams = ram_table(dut)
    victim = None
    for band in range(b.det_bands):
        owners = [p for p in rams["mu bank"]
                  if (read_word(top, p, band) or 0) & 0xFFFFFFFF == bank.mu[band] & 0xFFFFFFFF]
        if len(owners) == 1:
            victim = (owners[0], band)
            break
    assert victim, "no mu word of the active bank is held by one RAM alone"
    flip_bits(top, victim[0], victim[1], [4, 17])
    dut._log.info("double-bit upset in mu word %d of %s at cycle %d", victim[1], victim[0],
                  env.cycle)
    env.model.invalidate_active_bank()
    await upload_at_next_block(env, scene)
    await expect_uncorrectable(env, "mu bank", irq_line=False)
    no_stats = [res.no_stats for res in env.model.lines]
    assert no_stats == [False] + [True] * (b.block_lines - 1) + [False, False], no_stats
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_VALID and status & env_mod.ST_ACTIVE_HOST, \
        f"STATUS 0x{status:x}"


# ============================================================================
# Single-bit upset in a queued FIFO word
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_single_bit_fifo(dut):
    probe = env_mod.build_from_env(dut)
    masked = range(8, probe.pixels)
    env, scene, _ = await bring_up(dut, lines=2, flag=0, mask=masked)
    _, path, victim = await hold_in_fifo(env, scene, 2, 1)
    flip_bits(dut.u_dut, path, victim[0], [victim[1] + 5])
    dut._log.info("single-bit upset in FIFO word %d, bit %d", victim[0], victim[1] + 5)
    env.ram.aw_channel.pause = False

    await send_scene(env, scene, 3, 1)
    await finish(env)
    counters = await env.counters()
    assert counters["drop_uncorr"] == 0 and counters["drop_full"] == 0, counters
    counts = await env.error_counts(MEM_ID["event FIFO"])
    assert counts["corrected"] >= 1 and counts["uncorrectable"] == 0, counts


# ============================================================================
# FIFO through half and full while the memory port stalls
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_fifo_fill_under_stall(dut):
    probe = env_mod.build_from_env(dut)
    per_line = probe.pixels
    lines = (2 * probe.fifo_words + 4) // per_line + 2
    env, scene, _ = await bring_up(dut, host=True, lines=lines + 1, flag=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_REC_DROP)

    # Address and data channels held low through the lines
    env.ram.aw_channel.pause = True
    env.ram.w_channel.pause = True
    await send_scene(env, scene, 2, lines)
    await env.drain()
    assert env.ram.write_log == [], "records written while the memory port was held"
    counters = await env.counters()
    dropped = counters["drop_full"]
    formed = len(env.model.tap)
    assert dropped > 0, f"no record dropped, {formed} formed into {probe.fifo_words} words"
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_REC_DROP
    dut._log.info("%d records formed while stalled, %d dropped", formed, dropped)

    # Released: the kept records arrive in order, then the next line's
    env.ram.aw_channel.pause = False
    env.ram.w_channel.pause = False
    await send_scene(env, scene, 2 + lines, 1)
    await env.drain()
    env.check_tap(mask=rm.SUMMARY_DROPPED_MASK)
    tap = [r for _, r in sorted(env.seen)]
    kept = formed - dropped
    count = kept + len(env.model.lines[-1].records)
    start = env.cycle
    while await env.read(env_mod.REG_RING_HEAD) != count:
        assert env.cycle - start < 50_000, "ring head never reached the kept records"
        await env.cycles(64)
    written = [env.ram.record(k) for k in range(count)]
    expected = tap[:kept] + tap[formed:]
    bad = [k for k in range(count) if written[k] != expected[k]]
    assert not bad, (f"ring records {bad[:4]} differ: first "
                     f"{rm.decode_record(written[bad[0]])}, expected "
                     f"{rm.decode_record(expected[bad[0]])}")

    # The next summary counts the drops from the previous summary on,
    # that summary's own drop included
    summaries = [k for k in range(formed) if rm.record_type(tap[k]) == rm.REC_SUMMARY]
    previous = summaries[-1]
    lost = sum(1 for k in range(previous, formed) if k >= kept)
    summary = rm.decode_record(tap[-1])
    dut._log.info("summary after the stall reports %d dropped, %d dropped from the "
                  "previous summary on", summary["dropped"], lost)
    assert summary["type"] == "summary" and summary["dropped"] == min(lost, 255), summary
    assert not env.ram.faults, env.ram.faults[:4]
    counters = await env.check_counters()
    assert counters["drop_full"] == dropped, counters


# ============================================================================
# HOST_MODE cleared while an upload is open
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_host_mode_clear_during_upload(dut):
    probe = env_mod.build_from_env(dut)
    bl = probe.block_lines
    env, scene, _ = await bring_up(dut, lines=bl + 3, flag=0)
    b = env.build
    await env.send_line(scene.beats(2))
    await env.cycles(rm.INGEST_LAT + 4)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_HOST and not status & env_mod.ST_PENDING, \
        f"STATUS 0x{status:x}"

    # An upload opens, then HOST_MODE falls
    fit = fit_host_coefficients(scene.x[2:4].reshape(-1, b.det_bands), load_shift=6)
    await env.upload_begin(*fit[:3])
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_UPLOAD_OPEN, f"STATUS 0x{status:x}"
    await env.set_ctrl(True, False)
    status = await env.read(env_mod.REG_STATUS)
    assert not status & (env_mod.ST_UPLOAD_OPEN | env_mod.ST_PENDING), f"STATUS 0x{status:x}"

    # UPLOAD_DONE and bank writes are refused or ignored without HOST_MODE
    await env.write(env_mod.REG_MU, 0x10000, expect=env_mod.RESP_SLVERR)
    await env.write(env_mod.REG_CMD, env_mod.CMD_UPLOAD_DONE)
    status = await env.read(env_mod.REG_STATUS)
    assert not status & (env_mod.ST_UPLOAD_OPEN | env_mod.ST_PENDING), f"STATUS 0x{status:x}"

    # The next block start swaps nothing in, and the host bank stays
    await send_scene(env, scene, 3, bl + 1)
    await finish(env)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_HOST and not status & env_mod.ST_PENDING, \
        f"STATUS 0x{status:x}"
    assert all(res.host for res in env.model.lines), [res.host for res in env.model.lines]
    assert env.model.lines[-1].block == 1


# ============================================================================
# Second correction while the first waits for its write-back
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_second_correction_lost(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    run_line = 2 + bl * wb
    env, scene, _ = await bring_up(dut, lines=bl * wb + 3, flag=0)
    b = env.build
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    rng = random.Random(17)
    top, rams = ram_table(dut)
    flipped = {}
    await env.send_line(scene.beats(2))

    async def upset_before_schedule(line, kinds):
        """every word of the kinds two cycles ahead of the line's schedule,
        so that the walkers cannot mend them first"""
        task = await env.line_in_background(scene.beats(line))
        await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT - 2)
        await FallingEdge(dut.clk)
        for kind in kinds:
            flipped[kind] = upset_every_word(top, rams[kind], rng)
        await task

    # Banks and transposer, read back to back by the feed and the lanes
    await upset_before_schedule(3, ("transposer", "W bank", "mu bank"))
    await send_scene(env, scene, 4, run_line - 4)

    # Complete ring entries, read back to back by the run of the next block
    assert env.model.block_line % bl == 0
    await upset_before_schedule(run_line, ("ring",))
    assert env.model.runs and env.model.runs[-1].line is env.model.lines[-1], \
        "no run started at the block start"

    # Every table word at the first beat that swaps in committed copies
    for band, (first, width) in enumerate(env.model.bandmap_active):
        await env.write(env_mod.REG_BANDMAP + 4 * band, first | ((width - 1) << 8))
        env.model.write_bandmap(band, first, width)
    for w in range((b.pixels + 31) // 32):
        bits = sum(1 << k for k in range(32)
                   if 32 * w + k < b.pixels and env.model.mask_active[32 * w + k])
        await env.write(env_mod.REG_MASK + 4 * w, bits)
        env.model.write_mask_word(w, bits)
    await env.write(env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT | env_mod.CMD_MASK_COMMIT)
    assert env.model.commit_bandmap()
    env.model.commit_mask()
    await env.space_for(b.beats_per_line)
    beats_before = len(env.beats)
    task = cocotb.start_soon(env.send_line(scene.beats(run_line + 1), spacing=False))
    while len(env.beats) == beats_before:
        await FallingEdge(dut.clk)
    for kind in TABLES:
        flipped[kind] = upset_every_word(top, rams[kind], rng)
    await task
    await send_scene(env, scene, run_line + 2, 1)
    await finish(env)
    await env.check_window()

    counts = {kind: await env.error_counts(MEM_ID[kind]) for kind in BACK_TO_BACK + TABLES}
    dut._log.info("words upset %s", flipped)
    for kind, count in counts.items():
        dut._log.info("%-10s %s", kind, count)
    assert not any(c["uncorrectable"] for c in counts.values()), counts
    assert all(c["corrected"] for c in counts.values()), counts
    lost = [kind for kind in BACK_TO_BACK + TABLES if not counts[kind]["not_written"]]
    assert not lost, f"no correction left unwritten in {lost}: {counts}"


# ============================================================================
# Mask commit accepted a few cycles ahead of a first beat
# ============================================================================
def masked_on_tap(env, line):
    """pixels without a record on the tap in a line with a zero flag threshold"""
    flagged = set()
    for _, record in env.seen:
        fields = rm.decode_record(record)
        if fields["type"] == "pixel" and fields["line_low"] == line & 0x3FFF:
            flagged.add(fields["pixel"])
    return set(range(env.build.pixels)) - flagged


def commit_offsets(lead):
    """both sides of the commit lead, one cycle ahead and well ahead"""
    return sorted({1, lead - 1, lead, lead + 1, 2 * lead + 6})


async def write_lead(env):
    """cycles from presenting a register write to its acceptance"""
    start = env.cycle
    accepted, resp = await env.raw_write(env_mod.REG_IRQ_ENABLE, 0)
    lead = accepted - start - 1
    assert resp == env_mod.RESP_OKAY and 0 <= lead < 8, (accepted, start, resp)
    return lead


async def write_shadow_bandmap(env, bandmap):
    for band, (first, width) in enumerate(bandmap):
        await env.write(env_mod.REG_BANDMAP + 4 * band, first | ((width - 1) << 8))
        env.model.write_bandmap(band, first, width)


async def write_shadow_mask(env, pixels):
    words = [0] * ((env.build.pixels + 31) // 32)
    for p in pixels:
        words[p // 32] |= 1 << (p % 32)
    for w, bits in enumerate(words):
        await env.write(env_mod.REG_MASK + 4 * w, bits)
        env.model.write_mask_word(w, bits)


async def wait_not_busy(env, busy, message):
    """poll STATUS until the given busy bits clear"""
    for _ in range(100):
        if not await env.read(env_mod.REG_STATUS) & busy:
            return
    raise AssertionError(message)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_commit_just_before_first_beat(dut):
    offsets = commit_offsets(rm.MASK_COMMIT_LEAD)
    env, scene, _ = await bring_up(dut, lines=2 * len(offsets) + 1, flag=0)
    b = env.build
    await env.send_line(scene.beats(2))

    lead = await write_lead(env)

    # A commit accepted at least MASK_COMMIT_LEAD cycles ahead takes effect
    # at that first beat, and a later one at the following first beat. A
    # second line lets a late commit land before the next one.
    applied, wanted = {}, {}
    for k, offset in enumerate(offsets):
        mask = {(3 * k + 1) % b.pixels, (7 * k + 2) % b.pixels}
        await write_shadow_mask(env, mask)
        await env.space_for(b.beats_per_line)
        first, (accepted, resp) = await env.drive_line(
            scene.beats(3 + 2 * k), lead + offset,
            (env_mod.REG_CMD, env_mod.CMD_MASK_COMMIT,
             lambda: env.model.commit_mask(env.cycle)))
        assert resp == env_mod.RESP_OKAY
        assert accepted == first - offset, \
            f"commit accepted at cycle {accepted}, first beat at {first}, wanted {offset} ahead"
        line = env.model.lines[-1].line
        await env.send_line(scene.beats(4 + 2 * k))
        await env.drain()
        if masked_on_tap(env, line) == mask:
            applied[offset] = "at that first beat"
        elif masked_on_tap(env, line + 1) == mask:
            applied[offset] = "one line late"
        else:
            applied[offset] = "never"
        wanted[offset] = ("at that first beat" if offset >= rm.MASK_COMMIT_LEAD
                          else "one line late")
        dut._log.info("mask commit accepted %d cycles ahead of the first beat at cycle %d: "
                      "applied %s, specified %s", offset, first, applied[offset], wanted[offset])
        await wait_not_busy(env, env_mod.ST_MASK_BUSY,
                            f"MASK_BUSY still set after offset {offset}")
    assert applied == wanted, f"mask commits applied {applied}, specified {wanted}"
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bandmap_commit_lead_with_host_read(dut):
    probe = env_mod.build_from_env(dut)
    needed = probe.bandmap_commit_lead
    env, scene, _ = await bring_up(dut, lines=5, flag=0)
    b = env.build
    maps = [small_bandmap(b, widths=(2, 1)), small_bandmap(b)]
    await env.send_line(scene.beats(2))

    lead = await write_lead(env)

    async def read_later(cycles):
        await env.cycles(cycles)
        await env.read(env_mod.REG_BANDMAP)

    # One band-map read started with the write reaches the table in the
    # middle of the check and adds a cycle to the lead
    problems = []
    for k, offset in enumerate((needed + 1, needed)):
        bandmap = maps[k % 2]
        await write_shadow_bandmap(env, bandmap)
        await env.space_for(b.beats_per_line)
        reader = cocotb.start_soon(read_later(b.det_bands // 2))
        commits = []
        first, (accepted, resp) = await env.drive_line(
            rendered(scene, bandmap, 3 + 2 * k), lead + offset,
            (env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT,
             lambda: commits.append(env.model.commit_bandmap(env.cycle + 1))))
        await reader
        assert resp == env_mod.RESP_OKAY and commits == [True]
        assert accepted == first - offset, \
            f"commit accepted at cycle {accepted}, first beat at {first}, wanted {offset} ahead"
        late = env.model.bandmap_commit
        for result, differ in await commit_lines_differ(env, rendered(scene, bandmap, 4 + 2 * k)):
            if differ:
                problems.append(f"offset {offset} with a read, line {result.line}: "
                                f"{len(differ)} of {len(result.records)} records differ")
        dut._log.info("band-map commit %d cycles ahead of a first beat with a host read: "
                      "specified %s", offset, "one line late" if late else "at that first beat")
        await wait_not_busy(env, env_mod.ST_BANDMAP_BUSY,
                            f"BANDMAP_BUSY still set after offset {offset}")
    for text in problems:
        dut._log.error(text)
    assert not problems, f"{len(problems)} lines differ from a lead of DET_BANDS + 6"
    await finish(env)


# ============================================================================
# Restart and both commits in one CMD write
# ============================================================================
async def block_entry_problems(env, result, offset):
    """a restart shows only in the epoch and block of the line's ring entry"""
    table = await env.ring_table()
    live = {(t["block"], t["epoch"]) for t in table
            if t["state"] in (rm.ENTRY_ACCUMULATING, rm.ENTRY_COMPLETE)}
    if (result.block, result.epoch) in live:
        return []
    return [f"offset {offset}, line {result.line}: no ring entry of block {result.block} "
            f"in epoch {result.epoch}, live entries {sorted(live)}"]


@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_restart_and_commits_in_one_write(dut):
    probe = env_mod.build_from_env(dut)
    map_lead = probe.bandmap_commit_lead
    offsets = sorted({0, rm.RESTART_LEAD - 1, rm.RESTART_LEAD, rm.MASK_COMMIT_LEAD,
                      map_lead - 1, map_lead})
    env, scene, _ = await bring_up(dut, lines=2 * len(offsets) + 1, flag=0)
    b = env.build
    maps = [small_bandmap(b, widths=(2, 1)), small_bandmap(b)]
    await env.send_line(scene.beats(2))

    lead = await write_lead(env)

    def on_accept():
        env.model.stats_restart(env.cycle)
        assert env.model.commit_bandmap(env.cycle)
        env.model.commit_mask(env.cycle)

    # Each side of the restart, mask and band-map leads, with the line of the
    # first beat and the one after it
    command = env_mod.CMD_STATS_RESTART | env_mod.CMD_BANDMAP_COMMIT | env_mod.CMD_MASK_COMMIT
    seen, wanted, problems = {}, {}, []
    for k, offset in enumerate(offsets):
        bandmap = maps[k % 2]
        await write_shadow_bandmap(env, bandmap)
        mask = {(5 * k + 3) % b.pixels}
        await write_shadow_mask(env, mask)
        before = env.model.lines[-1]
        await env.space_for(b.beats_per_line)
        first, (accepted, resp) = await env.drive_line(
            rendered(scene, bandmap, 3 + 2 * k), lead + offset, (env_mod.REG_CMD, command, on_accept))
        assert resp == env_mod.RESP_OKAY
        assert accepted == first - offset, \
            f"write accepted at cycle {accepted}, first beat at {first}, wanted {offset} ahead"
        here = env.model.lines[-1]
        await env.drain()
        problems += await block_entry_problems(env, here, offset)
        await env.send_line(rendered(scene, bandmap, 4 + 2 * k))
        after = env.model.lines[-1]
        await env.drain()
        problems += await block_entry_problems(env, after, offset)
        seen[offset] = (here.epoch != before.epoch, after.epoch != here.epoch,
                        set(np.flatnonzero(here.masked)) == mask)
        wanted[offset] = (offset >= rm.RESTART_LEAD,
                          offset < map_lead,
                          offset >= rm.MASK_COMMIT_LEAD)
        dut._log.info("write %d cycles ahead of a first beat: model restarts (that line, next "
                      "line, mask there) %s, specified %s", offset, seen[offset], wanted[offset])
        await wait_not_busy(env, env_mod.ST_BANDMAP_BUSY | env_mod.ST_MASK_BUSY,
                            f"a table still busy after offset {offset}")
    for text in problems:
        dut._log.error(text)
    assert seen == wanted, f"model {seen}, specified {wanted}"
    assert not problems, f"{len(problems)} lines without their block entry"
    await finish(env)
    await env.check_window()


# ============================================================================
# Failed run while a host bank is active and HOST_MODE is clear
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_stale_host_bank(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = bl * (wb + 2)
    env, scene, _ = await bring_up(dut, lines=lines, flag=0)
    await env.set_engine(min_count=0)
    await env.set_ctrl(True, False)

    # Every pixel the same, so every run fails on a zero pivot
    scene.x[2:] = scene.x[2, 0]
    scene.overrides = []
    await send_scene(env, scene, 2, lines)
    await finish(env)
    outcomes = [run.outcome for run in env.model.runs]
    assert outcomes and all(o == "pivot" for o in outcomes), outcomes
    stale = [(res.host, res.stale) for res in env.model.lines]
    assert all(host for host, _ in stale) and stale[-1][1], stale
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_HOST and status & env_mod.ST_STALE, \
        f"STATUS 0x{status:x}"


# ============================================================================
# Band-map commit accepted a few cycles ahead of a first beat
# ============================================================================
def rendered(scene, bandmap, line):
    """beats of a scene line laid out by another band map"""
    other = copy.copy(scene)
    other.bandmap = bandmap
    return other.beats(line)


async def commit_lines_differ(env, beats):
    """the last line and one more, each with its records that differ from the tap"""
    results = [env.model.lines[-1]]
    await env.send_line(beats)
    results.append(env.model.lines[-1])
    await env.drain()
    seen = dict(env.seen)
    return [(result, [(cycle, record) for cycle, record in result.records
                      if seen.get(cycle) != record])
            for result in results]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bandmap_commit_just_before_first_beat(dut):
    probe = env_mod.build_from_env(dut)
    needed = probe.bandmap_commit_lead
    offsets = commit_offsets(needed)
    env, scene, _ = await bring_up(dut, lines=2 * len(offsets) + 1, flag=0)
    b = env.build
    maps = [small_bandmap(b, widths=(2, 1)), small_bandmap(b)]
    assert maps[0] != maps[1], maps
    await env.send_line(scene.beats(2))

    lead = await write_lead(env)

    # A commit accepted at least DET_BANDS + 5 cycles ahead takes effect at
    # that first beat, a later one at the following first beat. The model
    # follows the same rule, so both lines must match it record for record,
    # and the two maps differ, so a commit on the wrong side shows.
    applied, wanted, problems = {}, {}, []
    for k, offset in enumerate(offsets):
        bandmap = maps[k % 2]
        await write_shadow_bandmap(env, bandmap)
        await env.space_for(b.beats_per_line)
        commits = []
        first, (accepted, resp) = await env.drive_line(
            rendered(scene, bandmap, 3 + 2 * k), lead + offset,
            (env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT,
             lambda: commits.append(env.model.commit_bandmap(env.cycle))))
        assert resp == env_mod.RESP_OKAY and commits == [True]
        assert accepted == first - offset, \
            f"commit accepted at cycle {accepted}, first beat at {first}, wanted {offset} ahead"
        applied[offset] = ("one line late" if env.model.bandmap_commit
                           else "at that first beat")
        wanted[offset] = "at that first beat" if offset >= needed else "one line late"
        for result, differ in await commit_lines_differ(env, rendered(scene, bandmap, 4 + 2 * k)):
            if differ:
                cycle, record = differ[0]
                got = dict(env.seen).get(cycle)
                problems.append(f"offset {offset}, line {result.line}: {len(differ)} of "
                                f"{len(result.records)} records differ, first expected "
                                f"{rm.decode_record(record)}, seen {got and rm.decode_record(got)}")
        dut._log.info("band-map commit accepted %d cycles ahead of the first beat at cycle "
                      "%d: model applies it %s, specified %s", offset, first,
                      applied[offset], wanted[offset])
        await wait_not_busy(env, env_mod.ST_BANDMAP_BUSY,
                            f"BANDMAP_BUSY still set after offset {offset}")
    for text in problems:
        dut._log.error(text)
    assert applied == wanted, f"model applies band-map commits {applied}, specified {wanted}"
    assert not problems, f"{len(problems)} lines differ from the specified commit rule"
    await finish(env)
