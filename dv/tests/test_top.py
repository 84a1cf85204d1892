# ============================================================================
# test_top.py : top-level tests on small builds
# ============================================================================

import itertools
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import rxd_env as env_mod
import rxd_model as rm
from ram_paths import MEM_ID, RAM_LEAF, UpsetInjector, discover, ram_table, ram_words, read_word
from rxd_env import (EXCL_D, FLAG_D, RxdEnv, bring_up, finish, fit_host_coefficients,
                     float_accuracy, send_scene, small_bandmap)
from scene import Scene
from upset_checks import (bank_upset_up, expect_uncorrectable, hold_in_fifo, inject,
                          upload_at_next_block, w_word0)

TIMEOUT_MS = 40


# ============================================================================
# End to end
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_host_end_to_end(dut):
    env, scene, fit = await bring_up(dut, lines=8)
    b = env.build
    assert await env.read(env_mod.REG_ID) == env_mod.ID_VALUE
    assert await env.read(env_mod.REG_SLOT_CYCLES) == b.slot_cycles
    assert await env.read(env_mod.REG_REC_BASE) == b.rec_base
    assert await env.read(env_mod.REG_LINE_MIN) == b.line_min
    build0 = await env.read(env_mod.REG_BUILD0)
    assert build0 == (b.det_bands | b.lanes << 8 | b.block_lines << 12
                      | b.window_blocks << 17)
    assert await env.read(env_mod.REG_BUILD1) == b.pixels | b.in_bands << 16

    await send_scene(env, scene, 2, 8)
    counters = await finish(env)
    assert counters["period"] == env.model.period
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_VALID and status & env_mod.ST_ACTIVE_HOST
    assert any(res.flagged.any() for res in env.model.lines)
    float_accuracy(env, *fit, dut._log)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_no_statistics(dut):
    env, scene, _ = await bring_up(dut, host=False, lines=3, flag=0)
    await send_scene(env, scene, 2, 3)
    await finish(env)
    pixels = [rm.decode_record(r) for _, r in env.seen]
    pixels = [r for r in pixels if r["type"] == "pixel"]
    assert len(pixels) == 3 * (env.build.pixels - 1)
    assert all(r["no_stats"] and r["score"] == "00000000" and not r["host"]
               for r in pixels)


# ============================================================================
# Framing
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_short_then_good(dut):
    env, scene, _ = await bring_up(dut, lines=4)
    await env.send_line(scene.beats(2))

    # tlast early
    await env.space_for(8)
    await env.send_line(scene.beats(3)[:8], spacing=False)
    await env.send_line(scene.beats(3))

    # cut short by a new first beat inside one frame
    cut = scene.beats(4)[:7]
    await env.space_for(len(cut) + env.build.beats_per_line)
    frame_beats = cut + scene.beats(5)
    frame = env_mod.AxiStreamFrame(
        tdata=env_mod.beats_to_bytes(frame_beats),
        tuser=[1] * 8 + [0] * (8 * len(cut) - 8) + [1] * 8
        + [0] * (8 * env.build.beats_per_line - 8))
    env.line_done.clear()
    await env.axis.send(frame)
    await env.axis.wait()
    await env.line_done.wait()
    counters = await finish(env)
    assert counters["short"] == 2 and counters["accepted"] == 3


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_long_line(dut):
    env, scene, _ = await bring_up(dut, lines=4)
    await env.send_line(scene.beats(2))
    await env.send_line(scene.beats(3) + scene.beats(3)[:5])

    # stray beats without a first beat are discarded
    frame = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(scene.beats(4)[:9]),
                                   tuser=0)
    await env.axis.send(frame)
    await env.axis.wait()
    await env.send_line(scene.beats(4))
    counters = await finish(env)
    assert counters["long"] == 1 and counters["accepted"] == 2


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_overrun_line(dut):
    env, scene, _ = await bring_up(dut, lines=4)
    b = env.build
    await env.send_line(scene.beats(2))
    early = env.model.prev_last + b.line_min - 60 - b.beats_per_line
    await env.wait_cycle(early)
    await env.send_line(scene.beats(3), spacing=False)
    assert env.last_beat < env.model.prev_last + b.line_min
    await env.send_line(scene.beats(4))
    await env.send_line(scene.beats(5))
    counters = await finish(env)
    assert counters["overrun"] == 1 and counters["accepted"] == 3


# ============================================================================
# Configuration changes
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_invalid_bandmap_refused(dut):
    env, scene, _ = await bring_up(dut, lines=4)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_BANDMAP_REFUSED)
    await send_scene(env, scene, 2, 2)
    bad = list(scene.bandmap)
    bad[1] = (bad[0][0], 1)
    accepted, status = await env.load_bandmap(bad)
    assert not accepted
    assert status & env_mod.ST_BANDMAP_REFUSED, f"STATUS 0x{status:x}"
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_BANDMAP_REFUSED
    assert int(dut.irq.value) == 1
    await env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_BANDMAP_REFUSED)
    await send_scene(env, scene, 4, 2)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bandmap_change_midstream(dut):
    env, scene, _ = await bring_up(dut, lines=3)
    b = env.build
    await send_scene(env, scene, 2, 3)
    new_map = small_bandmap(b, widths=(2, 1))
    accepted, status = await env.load_bandmap(new_map)
    assert accepted and not status & env_mod.ST_BANDMAP_REFUSED
    other = Scene(b.pixels, b.in_bands, new_map, 2 * b.block_lines * 3, cond=1e2,
                  sigma_max=150.0, level=2000, seed=9)
    for line in range(2 * b.block_lines + b.block_lines * b.window_blocks):
        await env.send_line(other.beats(line))
    await finish(env)
    assert env.model.lines[3].block == 0
    await env.check_window()
    table = await env.ring_table()
    epochs = {t["epoch"] for t in table if t["state"] == rm.ENTRY_COMPLETE}
    assert len(epochs) == 1


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_mask_change_keeps_statistics(dut):
    b_lines = 2 * 4
    env, scene, _ = await bring_up(dut, lines=b_lines + 4)
    b = env.build
    await send_scene(env, scene, 2, b.block_lines + 1)
    await env.load_mask([0, 7 % b.pixels, b.pixels - 1])
    first_after = len(env.model.lines)
    rest = b.window_blocks * b.block_lines - 1
    await send_scene(env, scene, 3 + b.block_lines, rest)
    await finish(env)
    assert env.model.lines[first_after].block == env.model.lines[first_after - 1].block
    blocks = await env.check_window()
    assert blocks[0] * b.block_lines < first_after


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_time_tags(dut):
    env, scene, _ = await bring_up(dut, lines=3)
    await send_scene(env, scene, 2, 3)
    await finish(env, memory=False)
    firsts = [c for c, first, _ in env.beats if first]
    for res in env.model.lines:
        tags = [rm.decode_record(r)["time_tag"] for c, r in env.seen
                if res.last_cycle < c <= res.last_cycle + env.build.summary_cycle]
        assert tags and all(int(t, 16) == res.time_tag for t in tags)
        assert res.time_tag - env.tag_base in firsts


# ============================================================================
# Output ring and memory port
# ============================================================================
@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_full_output_ring(dut):
    ring = 16
    env, scene, _ = await bring_up(dut, host=False, lines=40, flag=0, ring=ring)
    b = env.build
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_REC_DROP)
    per_line = b.pixels
    lines = min(38, (2 * b.fifo_words + ring + 8) // per_line + 2)
    for line in range(2, 2 + lines):
        await env.send_line(scene.beats(line))
    await env.drain()
    env.check_tap(mask=rm.SUMMARY_DROPPED_MASK)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_WRITER_WAIT, f"STATUS 0x{status:x}"
    counters = await env.counters()
    assert counters["drop_full"] > 0
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_REC_DROP
    assert not env.ram.faults, env.ram.faults[:4]

    # Drain the ring by moving TAIL
    collected, tail, idle = [], 0, 0
    while idle < 4:
        head = await env.read(env_mod.REG_RING_HEAD)
        if head == tail:
            idle += 1
            await env.cycles(400)
            continue
        idle = 0
        while tail != head:
            collected.append(env.ram.record(tail))
            tail = (tail + 1) % ring
        await env.set_tail(tail)
    assert not env.ram.faults, env.ram.faults[:4]

    tap = [r for _, r in sorted(env.seen)]
    position, present = 0, []
    for record in collected:
        while position < len(tap) and tap[position] != record:
            position += 1
        assert position < len(tap), f"ring record out of order: {rm.decode_record(record)}"
        present.append(position)
        position += 1
    missing = len(tap) - len(present)
    counters = await env.counters()
    dut._log.info("full ring: %d records formed, %d written, %d dropped (counter %d)",
                  len(tap), len(present), missing, counters["drop_full"])
    assert missing == counters["drop_full"] + counters["drop_uncorr"]

    # Drops reported by summaries that reached memory
    summaries = [k for k in present if rm.record_type(tap[k]) == rm.REC_SUMMARY]
    kept = set(present)
    for before, after in zip(summaries, summaries[1:]):
        if any(rm.record_type(tap[k]) == rm.REC_SUMMARY for k in range(before + 1, after)):
            continue
        lost = sum(1 for k in range(before + 1, after) if k not in kept)
        reported = rm.decode_record(tap[after])["dropped"]
        assert reported == min(lost, 255), \
            f"summary at tap {after}: dropped {reported}, expected {min(lost, 255)}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_axi_backpressure(dut):
    env, scene, _ = await bring_up(dut, lines=5, flag=4 << 16)
    rng = random.Random(5)
    env.ram.aw_channel.set_pause_generator(itertools.cycle([1, 1, 0, 1, 0, 0, 1]))
    env.ram.w_channel.set_pause_generator(rng.random() < 0.6 for _ in itertools.count())
    env.ram.b_channel.set_pause_generator(itertools.cycle([1, 1, 1, 0]))
    await send_scene(env, scene, 2, 5)
    await env.drain()
    env.check_tap()
    await env.check_memory(timeout=200_000)
    counters = await env.counters()
    assert counters["drop_full"] == 0


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_axi_error_response(dut):
    env, scene, _ = await bring_up(dut, host=False, lines=4, flag=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_WRITER_ERR)
    env.ram.fail_records = {3}
    await send_scene(env, scene, 2, 1)
    await env.drain()
    await env.cycles(200)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_WRITER_ERR, f"STATUS 0x{status:x}"
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_WRITER_ERR
    assert int(dut.irq.value) == 1
    head = await env.read(env_mod.REG_RING_HEAD)
    writes = len(env.ram.write_log)
    await send_scene(env, scene, 3, 1)
    await env.drain()
    await env.cycles(200)
    assert len(env.ram.write_log) == writes, "writer kept writing after an error"
    assert await env.read(env_mod.REG_RING_HEAD) == head

    await env.write(env_mod.REG_CMD, env_mod.CMD_WRITER_CLEAR)
    await env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_WRITER_ERR)
    await send_scene(env, scene, 4, 1)
    await env.drain()
    await env.cycles(400)
    assert not (await env.read(env_mod.REG_STATUS)) & env_mod.ST_WRITER_ERR
    assert len(env.ram.write_log) > writes, "writer did not resume"
    env.check_tap()


# ============================================================================
# Reset
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    env, scene, _ = await bring_up(dut, lines=5)
    b = env.build
    await send_scene(env, scene, 2, 2)

    # Reset in the middle of a line
    await env.space_for(b.beats_per_line)
    frame = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(scene.beats(4)),
                                   tuser=[1] * 8 + [0] * (8 * b.beats_per_line - 8))
    await env.axis.send(frame)
    await env.cycles(b.beats_per_line // 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.in_reset = True
    for _ in range(6):
        await FallingEdge(dut.clk)
        quiet = [dut.s_axis_tready, dut.s_axil_awready, dut.s_axil_wready,
                 dut.s_axil_arready, dut.m_axi_awvalid, dut.m_axi_wvalid,
                 dut.rec_valid]
        assert all(int(s.value) == 0 for s in quiet[:1] + quiet[4:])

    # Every port is offered a transfer in the first cycle out of reset
    env.model.reset()
    env.seen = []
    beats = scene.beats(5)
    tail = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(beats[1:]), tuser=0)
    await env.axis.send(tail)
    dut.rst_n.value = 1
    env.in_reset = False
    dut.s_axis_tdata.value = beats[0]
    dut.s_axis_tuser.value = 1
    dut.s_axis_tlast.value = 0
    dut.s_axis_tvalid.value = 1
    dut.s_axil_araddr.value = env_mod.REG_ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = env_mod.REG_SAT_LEVEL
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x3FF0
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    read = await env.axil.read_if.r_channel.recv()
    assert int(read.rdata) == env_mod.ID_VALUE and int(read.rresp) == 0
    write = await env.axil.write_if.b_channel.recv()
    assert int(write.bresp) == 0
    await env.axis.wait()
    await env.wait_ready()
    assert await env.read(env_mod.REG_SAT_LEVEL) == 0x3FF0
    env.model.sat_level = 0x3FF0
    counters = await env.counters()
    assert counters["accepted"] == 0 and counters["short"] == 0

    # Normal traffic after reset
    await env.set_ring(512)
    accepted, _ = await env.load_bandmap(scene.bandmap)
    await env.load_mask([5])
    await env.set_thresholds(FLAG_D, EXCL_D)
    await env.set_ctrl(True, True)
    wm, ew, mu, _, _ = fit_host_coefficients(scene.x[:2].reshape(-1, b.det_bands),
                                             load_shift=8)
    await env.upload(wm, ew, mu)
    await send_scene(env, scene, 2, 3)
    await finish(env)
    assert env.model.lines[0].line == 0


# ============================================================================
# Window statistics
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_window_statistics(dut):
    probe = env_mod.build_from_env(dut)
    lines = probe.block_lines * (probe.window_blocks + 2) + 1
    env, scene, _ = await bring_up(dut, lines=lines, mask=(2, 9 % probe.pixels),
                                   flag=22 << 16, excl=12 << 16)
    await send_scene(env, scene, 2, lines)
    await finish(env)
    excluded_by_score = sum(int(((np.array(r.scores) >= r.excl_thr)
                                 & ~r.sat & ~r.masked).sum()) for r in env.model.lines)
    excluded_by_sat = sum(int(r.sat.sum()) for r in env.model.lines)
    assert excluded_by_score > 0 and excluded_by_sat > 0
    blocks = await env.check_window()
    dut._log.info("window blocks %s equal the recompute", blocks)


# ============================================================================
# Upsets
# ============================================================================
@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_single_bit_upsets(dut):
    probe = env_mod.build_from_env(dut)
    lines = probe.block_lines * (probe.window_blocks + 2)
    env, scene, _ = await bring_up(dut, lines=lines, flag=10 << 16)
    injector = UpsetInjector(dut, seed=11)
    assert injector.paths, "no RAM instances found"
    dut._log.info("upsets over %d RAMs of %d kinds", len(injector.paths),
                  len(injector.kinds))

    async def upsets():
        while True:
            await env.cycles(37)
            await FallingEdge(dut.clk)
            injector.inject()

    task = cocotb.start_soon(upsets())
    await send_scene(env, scene, 2, lines)
    await env.drain()
    task.cancel()
    dut._log.info("%d single-bit upsets injected, per kind %s", len(injector.log),
                  injector.per_kind())
    assert all(injector.per_kind().values()), injector.per_kind()
    env.check_tap(label="tap under upsets")
    await env.check_memory()
    await env.check_window()
    await env.check_counters()
    corrected, uncorrectable = {}, {}
    for kind, mem in MEM_ID.items():
        counts = await env.error_counts(mem)
        corrected[kind] = counts["corrected"]
        uncorrectable[kind] = counts["uncorrectable"]
    dut._log.info("corrected per memory %s", corrected)
    assert not any(uncorrectable.values()), f"uncorrectable events {uncorrectable}"
    assert sum(corrected.values()) > 0
    for path in sorted(injector.paths):
        assert ram_words(injector.top, path) > 0


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_host_upload_refused_without_mode(dut):
    env = RxdEnv(dut)
    await env.reset()
    await env.write(env_mod.REG_MU, 0x10000, expect=env_mod.RESP_SLVERR)
    await env.write(env_mod.REG_W, 0x400000, expect=env_mod.RESP_SLVERR)
    await env.read(0x0FF0, expect=env_mod.RESP_SLVERR)
    await env.write(env_mod.REG_ID, 1, expect=env_mod.RESP_SLVERR)
    await RisingEdge(dut.clk)
    env.check_tap()


# ============================================================================
# RAM inventory
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_ram_inventory(dut):
    env = RxdEnv(dut)
    await env.reset(wait_ready=False)
    top, table = ram_table(dut)
    listed = sorted(p for paths in table.values() for p in paths)
    walked = sorted(discover(top))
    for kind, paths in table.items():
        dut._log.info("%-16s %d x %d words", kind, len(paths), ram_words(top, paths[0]))
    assert all(table.values()), {k: len(v) for k, v in table.items()}
    assert listed == walked, (f"not in the table {sorted(set(walked) - set(listed))}, "
                              f"not found {sorted(set(listed) - set(walked))}")
    assert all(p.endswith(RAM_LEAF) for p in listed)


# ============================================================================
# Corner cases
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_uniform_scene(dut):
    probe = env_mod.build_from_env(dut)
    lines = probe.block_lines * (probe.window_blocks + 1)
    env, scene, _ = await bring_up(dut, host=False, lines=lines, flag=0)
    b = env.build

    # Every pixel carries the same vector, so the covariance is singular
    scene.x[:] = scene.x[2, 0]
    scene.overrides = []
    await send_scene(env, scene, 2, lines)
    await finish(env)
    pixels = [rm.decode_record(r) for _, r in env.seen]
    summaries = [r for r in pixels if r["type"] == "summary"]
    pixels = [r for r in pixels if r["type"] == "pixel"]
    assert len(pixels) == lines * (b.pixels - 1)
    assert all(r["no_stats"] and r["score"] == "00000000" for r in pixels)
    assert len(summaries) == lines and all(r["no_stats"] for r in summaries)
    blocks = await env.check_window()
    assert blocks, "no complete block to check"


async def inject_double(env, kind, path, addr, bits=(0, 1)):
    inject(env, kind, path, addr, bits, label="double-bit upset")


@cocotb.test(timeout_time=3 * TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_ring_at_swap(dut):
    probe = env_mod.build_from_env(dut)
    wb, bl = probe.window_blocks, probe.block_lines
    lines = bl * (2 * wb + 2)
    env, scene, _ = await bring_up(dut, lines=lines)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    await send_scene(env, scene, 2, bl * wb)
    await env.drain()
    await env.check_window(read_words=False)

    # Victim: block 1, complete and inside the next window
    table = await env.ring_table()
    entry = next(t["entry"] for t in table
                 if t["state"] == rm.ENTRY_COMPLETE and t["block"] == 1)
    top, rams = ram_table(dut)
    path = rams["ring"][entry]
    stored = read_word(top, path, 0)
    want = env_mod.recompute_block(env.model, 1).ring_words()[0]
    assert stored is not None and stored & ((1 << 192) - 1) == want, \
        f"ring entry {entry} ({path}) does not hold block 1"

    # Upset at cycle 0 of the first line of the next block
    task = await env.line_in_background(scene.beats(2 + bl * wb))
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT)
    await inject_double(env, "ring", path, 0)
    await task
    await env.drain()
    env.model.kill_block(1)
    await expect_uncorrectable(env, "ring")
    await env.check_window(read_words=False)

    # The dead entry leaves with its block and the window moves on
    await send_scene(env, scene, 3 + bl * wb, bl * (wb + 1))
    await finish(env)
    await env.check_window(read_words=False)
    table = await env.ring_table()
    assert not any(t["state"] == rm.ENTRY_DEAD for t in table), table


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_transposer(dut):
    env, scene, _ = await bring_up(dut, lines=4, flag=0)
    b = env.build
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    await env.send_line(scene.beats(2))

    # Band 0 of the last four pixels, read late in the schedule. The word is
    # used as read, so the first pixel is scored with sample bits 0 and 1
    # inverted.
    word = b.pixels // 4 - 1
    top, rams = ram_table(dut)
    env.model.transposer_upset(0, word, 0b11)
    task = await env.line_in_background(scene.beats(3))
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT + b.slot_cycles)
    for path in rams["transposer"]:
        await inject_double(env, "transposer", path, word)
    await task
    await send_scene(env, scene, 4, 1)
    await env.drain()
    env.check_tap()
    await env.check_memory()
    await env.check_counters()
    await expect_uncorrectable(env, "transposer")
    await env.check_window()


@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_w_bank(dut):
    env, scene = await bank_upset_up(dut)
    b = env.build

    # The active bank holds the upload
    packed = w_word0(env.model.banks[env.model.active])
    top, rams = ram_table(dut)
    owners = [p for p in rams["W bank"]
              if (read_word(top, p, 0) or 0) & ((1 << 96) - 1) == packed]
    assert len(owners) == 1, f"W word 0 {packed:024x} found in {owners}"
    await inject_double(env, "W bank", owners[0], 0)
    env.model.invalidate_active_bank()
    await upload_at_next_block(env, scene)
    await expect_uncorrectable(env, "W bank")
    no_stats = [res.no_stats for res in env.model.lines]
    assert no_stats == [False] + [True] * (b.block_lines - 1) + [False, False]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_fifo(dut):
    env, scene, _ = await bring_up(dut, lines=3, flag=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    records, path, victim = await hold_in_fifo(env, scene, 2, 2)
    addr, offset, lost = victim
    await inject_double(env, "event FIFO", path, addr, (offset, offset + 1))
    env.ram.aw_channel.pause = False

    # The lost record leaves a void in its place and is counted
    env.check_tap()
    await env.cycles(2000)
    counters = await env.counters()
    assert counters["drop_uncorr"] == 1, counters
    await expect_uncorrectable(env, "event FIFO")
    head = await env.read(env_mod.REG_RING_HEAD)
    written = [env.ram.record(k) for k in range(head)]
    voided = [0 if r == lost else r for r in records]
    assert written == voided, \
        (f"ring holds {[rm.decode_record(r) for r in written]}, lost record "
         f"{rm.decode_record(lost)}")

    # The next summary reports the loss
    env.model.record_lost()
    await send_scene(env, scene, 4, 1)
    await env.drain()
    summary = rm.decode_record(env.model.tap[-1][1])
    assert summary["type"] == "summary" and summary["dropped"] == 1
    env.check_tap()
    await env.check_memory(lost={lost})


async def table_error_case(dut, table):
    env, scene, _ = await bring_up(dut, lines=6)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_TABLE_ERR)
    await env.send_line(scene.beats(2))
    top, rams = ram_table(dut)
    for path in rams[table]:
        await inject_double(env, table, path, 0)
    env.model.table_error(table)
    await env.send_line(scene.beats(3))
    await env.drain()
    counters = await env.check_counters()
    assert counters["table_err"] == 1, counters
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_TABLE_ERR, f"STATUS 0x{status:x}"
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_TABLE_ERR and int(dut.irq.value) == 1, f"IRQ 0x{irq:x}"
    await expect_uncorrectable(env, table)

    # A new commit replaces the bad copy and clears the status
    if table == "band map":
        accepted, _ = await env.load_bandmap(scene.bandmap)
        assert accepted
    else:
        await env.load_mask([5])
    await send_scene(env, scene, 4, 2)
    await finish(env)
    for path in rams[table]:
        assert read_word(top, path, 0) == read_word(top, rams[table][0], 0), \
            f"{table} copies differ after the background copy"

    # The walker can hit the old copy before the background copy repairs it,
    # so a second commit over two clean copies must leave the status clear.
    if table == "band map":
        await env.load_bandmap(scene.bandmap)
    else:
        await env.load_mask([5])
    before = await env.error_counts(MEM_ID[table])
    await send_scene(env, scene, 6, 1)
    await finish(env)
    after = await env.error_counts(MEM_ID[table])
    status = await env.read(env_mod.REG_STATUS)
    assert after["uncorrectable"] == before["uncorrectable"], (before, after)
    assert not status & env_mod.ST_TABLE_ERR, f"STATUS 0x{status:x}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_bandmap(dut):
    await table_error_case(dut, "band map")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_double_bit_mask(dut):
    await table_error_case(dut, "mask")


# ============================================================================
# Registers and interrupts
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_counter_read_while_counting(dut):
    env, scene, _ = await bring_up(dut, lines=3, flag=0)
    samples = {"accepted": [], "records": []}
    stop = False

    async def poll():
        while not stop:
            for name in samples:
                samples[name].append(await env.read(env_mod.COUNTERS[name]))

    task = cocotb.start_soon(poll())
    await send_scene(env, scene, 2, 2)
    await env.drain()
    await env.cycles(1000)
    stop = True
    await task
    counters = await env.counters()
    for name, values in samples.items():
        steps = [b - a for a, b in zip(values, values[1:])]
        assert all(s >= 0 for s in steps), f"{name} went back: {values}"
        assert values[-1] == counters[name], f"{name}: {values[-1]} then {counters[name]}"
        dut._log.info("%s read %d times while counting, %d changes", name, len(values),
                      sum(1 for s in steps if s))
    assert counters["accepted"] == 2
    assert counters["records"] == len(env.model.tap)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_irq(dut):
    env, scene, _ = await bring_up(dut, lines=4)
    b = env.build
    assert int(dut.irq.value) == 0
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_LINE_DONE)
    rises = []

    async def watch():
        previous = 0
        while True:
            await FallingEdge(dut.clk)
            now = int(dut.irq.value)
            if now and not previous:
                rises.append(env.cycle)
            previous = now

    watcher = cocotb.start_soon(watch())
    await env.send_line(scene.beats(2))
    last = env.model.prev_last
    await env.wait_cycle(last + rm.INGEST_LAT + b.sched_cycles + 16)
    assert rises, "LINE_DONE never raised o_irq"
    assert last + b.summary_cycle < rises[0] <= last + rm.INGEST_LAT + b.sched_cycles + 8, \
        f"o_irq rose at {rises[0] - last} cycles after the last beat"
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_LINE_DONE

    # Enable gates the output, writing zero clears nothing, writing one clears
    await env.write(env_mod.REG_IRQ_ENABLE, 0)
    await env.cycles(2)
    assert int(dut.irq.value) == 0
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_LINE_DONE | env_mod.IRQ_LINE_DROP)
    await env.cycles(2)
    assert int(dut.irq.value) == 1
    await env.write(env_mod.REG_IRQ_STATUS, 0)
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_LINE_DONE
    await env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_LINE_DONE)
    assert not await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_LINE_DONE
    await env.cycles(2)
    assert int(dut.irq.value) == 0

    # A short line sets LINE_DROP
    await env.space_for(8)
    await env.send_line(scene.beats(3)[:8], spacing=False)
    await env.cycles(20)
    assert await env.read(env_mod.REG_IRQ_STATUS) & env_mod.IRQ_LINE_DROP
    assert int(dut.irq.value) == 1
    await env.write(env_mod.REG_IRQ_STATUS, 0xFF)
    await env.send_line(scene.beats(4))
    await env.drain()
    watcher.cancel()
    await finish(env)
