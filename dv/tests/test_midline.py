# ============================================================================
# test_midline.py : active bank word found bad in mid-line
# ============================================================================

import re

import cocotb
import numpy as np

import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, flip_bits, ram_table, read_word
from rxd_env import bring_up, finish, fit_host_coefficients, send_scene

TIMEOUT_MS = 40

# Stored bits of the double-bit upset
UPSET_BITS = {"W bank": (5, 40), "mu bank": (4, 17)}


# ============================================================================
# Helpers
# ============================================================================
def victim_read(build, kind):
    """pixel slot and word of the bad read, well inside the line

    The mu band is the first whose read comes after the last W read of the
    slot in transform, so the slot ahead keeps its statistics by one cycle.
    Where every band is read before that, the middle band is used.
    """
    b = build
    if kind == "W bank":
        return b.slots // 2 - 1, b.w_words // 2
    late = [band for band in range(b.det_bands)
            if band * b.words_per_band > b.w_words - 1]
    return b.slots // 2, late[0] if late else b.det_bands // 2


def line_bank(model):
    """the bank that the next line reads, after the swap of its cycle 0"""
    other = model.banks[1 - model.active]
    if model.block_line % model.build.block_lines == 0 and other.pending:
        return other
    return model.banks[model.active]


def active_owner(env, kind, index):
    """RAM path and bank instance that hold the next line's word alone"""
    bank = line_bank(env.model)
    assert bank.valid, "the next line reads an invalid bank"
    if kind == "W bank":
        want = 0
        for n in range(4):
            entry = 4 * index + n
            value = bank.wm[entry] if entry < len(bank.wm) else 0
            want |= (value & 0xFFFFFF) << (24 * n)
        width = 96
    else:
        want, width = bank.mu[index] & 0xFFFFFFFF, 32
    top, rams = ram_table(env.dut)
    owners = [p for p in rams[kind]
              if (read_word(top, p, index) or 0) & ((1 << width) - 1) == want]
    assert len(owners) == 1, f"{kind} word {index} 0x{want:x} held by {owners}"
    instance = int(re.search(r"g_bank\[(\d+)\]", owners[0]).group(1))
    return top, owners[0], instance


async def line_with_upset(env, beats, kind):
    """send a line whose score engine reads a freshly upset active bank word"""
    b = env.build
    slot, index = victim_read(b, kind)
    await env.space_for(len(beats))
    top, path, instance = active_owner(env, kind, index)
    env.model.bank_upset(kind, slot, index)
    task = await env.line_in_background(beats)
    start = env.last_beat + rm.INGEST_LAT
    read = start + b.bank_read_cycle(kind, slot, index)

    # The word is flipped after the walker's last chance at it. W reads and
    # mu reads at one word a band take back-to-back cycles, so one cycle of
    # margin is left there. With WPB above 1 the walker owns the cycles
    # between the mu reads, so the flip comes at the start of the read cycle.
    back_to_back = kind == "W bank" or b.words_per_band == 1
    await env.wait_cycle(read - 1 if back_to_back else read)
    assert flip_bits(top, path, index, list(UPSET_BITS[kind])) is not None
    env.dut._log.info("double-bit upset in %s word %d of %s at cycle %d, read by pixel "
                      "slot %d at cycle %d", kind, index, path, env.cycle, slot, read)
    await task
    return slot, index, instance


async def check_bad_word(env, kind, index, instance):
    """one count and one log entry, found by the owner's read and not the walker"""
    counts = await env.error_counts(MEM_ID[kind])
    assert counts["uncorrectable"] == 1, f"{kind}: {counts}"
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_UNCORR, f"IRQ_STATUS 0x{irq:x}"
    assert int(env.dut.irq.value) == 1
    status, log = await env.error_log()
    bad = [e for e in log if e["dbl"]]
    want = {"dbl": 1, "lost": 0, "sweep": 0, "mem": MEM_ID[kind], "inst": instance,
            "addr": index}
    assert len(bad) == 1 and {k: bad[0][k] for k in want} == want, \
        f"log (LOG_STATUS 0x{status:x}) {log}, expected one entry {want}"


def check_upset_line(env, result, slot, kind, host):
    """pixel slots without statistics from the first that had not read every word"""
    b = env.build
    found = b.bank_read_cycle(kind, slot, victim_read(b, kind)[1])
    first = next(s for s in range(b.slots) if b.last_bank_read(s) >= found)
    lost = np.array([p // b.lanes >= first for p in range(b.pixels)])
    assert 0 < first < b.slots, f"first slot without statistics {first}"
    assert (result.pixel_no_stats == lost).all(), list(result.pixel_no_stats)
    assert result.host == host
    pixels = [rm.decode_record(r) for _, r in result.records]
    pixels = [f for f in pixels if f["type"] == "pixel"]
    assert all(f["no_stats"] == int(lost[f["pixel"]])
               and f["host"] == int(host and not lost[f["pixel"]]) for f in pixels)
    assert any(f["no_stats"] for f in pixels) and any(not f["no_stats"] for f in pixels)
    env.dut._log.info("line %d: pixel slots %d to %d scored without statistics, "
                      "%d pixel records", result.line, first, b.slots - 1, len(pixels))


async def active_status(env):
    status = await env.read(env_mod.REG_STATUS)
    return bool(status & env_mod.ST_ACTIVE_VALID), bool(status & env_mod.ST_ACTIVE_HOST)


# ============================================================================
# Host-loaded bank
# ============================================================================
async def midline_host(dut, kind):
    probe = env_mod.build_from_env(dut)
    bl = probe.block_lines
    env, scene, _ = await bring_up(dut, lines=3 * bl + 2, flag=0)
    b = env.build
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    await send_scene(env, scene, 2, 1)

    # Bad word read in the second line of block 0, rest of the block after it
    slot, index, instance = await line_with_upset(env, scene.beats(3), kind)
    upset = env.model.lines[-1]
    await env.drain()
    assert await active_status(env) == (False, True)
    await send_scene(env, scene, 4, bl - 2)

    # Block 1 from a new upload in the other bank, block 2 from an upload
    # that rewrites the bad bank
    vectors = scene.x[2:4].reshape(-1, b.det_bands)
    for load_shift, first in ((8, 2 + bl), (7, 2 + 2 * bl)):
        wm, ew, mu, _, _ = fit_host_coefficients(vectors, load_shift=load_shift)
        await env.upload(wm, ew, mu)
        await send_scene(env, scene, first, bl)
        await env.drain()
        assert await active_status(env) == (True, True)

    # Counters, log and line status first, so that a record mismatch on the
    # tap does not hide them
    check_upset_line(env, upset, slot, kind, host=True)
    rest = [res.no_stats and not res.host for res in env.model.lines[2:bl]]
    assert all(rest), rest
    after = [res.no_stats or not res.host for res in env.model.lines[bl:]]
    assert not any(after), after
    await check_bad_word(env, kind, index, instance)
    await env.check_counters()
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_midline_w_bank_host(dut):
    await midline_host(dut, "W bank")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_midline_mu_bank_host(dut):
    await midline_host(dut, "mu bank")


# ============================================================================
# On-board statistics
# ============================================================================
async def midline_onboard(dut, kind):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    fill = (wb + 1) * bl
    lines = fill + 3 * bl
    env, scene, _ = await bring_up(dut, host=False, lines=lines + 2, flag=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    await env.set_engine(load_shift=8, min_count=0)

    # Window fill, then the first run's bank, swapped in at line `fill`,
    # goes bad during that line
    await send_scene(env, scene, 2, fill)
    slot, index, instance = await line_with_upset(env, scene.beats(2 + fill), kind)
    upset = env.model.lines[-1]
    await env.drain()
    assert await active_status(env) == (False, False)

    # Rest of the block, then the next run's bank and the bad bank rewritten
    # by the run after it
    await send_scene(env, scene, 3 + fill, 3 * bl - 1)
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT + env.build.factor_cycles + 16)
    await finish(env)
    assert await active_status(env) == (True, False)

    runs = [(run.block, run.outcome) for run in env.model.runs]
    assert all(outcome == "ok" for _, outcome in runs), runs
    assert upset.block == wb + 1 and upset.bank_run is not None
    check_upset_line(env, upset, slot, kind, host=False)
    rest = [res.no_stats for res in env.model.lines[fill + 1:fill + bl]]
    assert all(rest), rest
    after = [res.no_stats for res in env.model.lines[fill + bl:]]
    assert not any(after), after
    await check_bad_word(env, kind, index, instance)
    await env.check_window()


@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_midline_w_bank_onboard(dut):
    await midline_onboard(dut, "W bank")


@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_midline_mu_bank_onboard(dut):
    await midline_onboard(dut, "mu bank")
