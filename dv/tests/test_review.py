# ============================================================================
# test_review.py : concurrent requests, restart, reset and memory stalls
# ============================================================================

import copy
import itertools
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import rxd_env as env_mod
import rxd_model as rm
from rxd_env import (EXCL_D, FLAG_D, bring_up, configure, finish, fit_host_coefficients,
                     send_scene, small_bandmap)

TIMEOUT_MS = 40
AXI_BOUNDARY = 4096
MAX_BEATS = 16
MAX_BURSTS = 4


# ============================================================================
# Helpers
# ============================================================================
def mask_words(build, pixels):
    words = [0] * ((build.pixels + 31) // 32)
    for p in pixels:
        words[p // 32] |= 1 << (p % 32)
    return words


def bandmap_word(first, width):
    return first | ((width - 1) << 8)


async def write_mask_shadow(env, pixels):
    for w, bits in enumerate(mask_words(env.build, pixels)):
        await env.write(env_mod.REG_MASK + 4 * w, bits)
        env.model.write_mask_word(w, bits)


async def write_bandmap_shadow(env, bandmap):
    for band, (first, width) in enumerate(bandmap):
        await env.write(env_mod.REG_BANDMAP + 4 * band, bandmap_word(first, width))
        env.model.write_bandmap(band, first, width)


async def wait_status_clear(env, bits, limit=4000):
    start = env.cycle
    while True:
        status = await env.read(env_mod.REG_STATUS)
        if not status & bits:
            return status
        assert env.cycle - start < limit, f"STATUS 0x{status:x} still busy after {limit} cycles"


def rendered(scene, bandmap, line):
    """beats of a scene line laid out by another band map"""
    other = copy.copy(scene)
    other.bandmap = bandmap
    return other.beats(line)


def masked_pixels(result):
    return {int(p) for p in np.flatnonzero(result.masked)}


class WriteChannelChecker:
    """burst rules and bursts in flight on the memory port"""

    def __init__(self, env):
        self.env = env
        self.faults = []
        self.bursts = 0
        self.in_flight = 0
        self.peak = 0
        self.address_lengths = []
        self.data_lengths = []
        self.data_beats = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if self.env.in_reset:
                self.in_flight = 0
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._address(dut)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self._data(dut)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.in_flight -= 1

    def _address(self, dut):
        env = self.env
        addr = int(dut.m_axi_awaddr.value)
        beats = int(dut.m_axi_awlen.value) + 1
        self.bursts += 1
        self.in_flight += 1
        self.peak = max(self.peak, self.in_flight)
        self.address_lengths.append(beats)
        end = env.ring_base + env_mod.RECORD_BYTES * env.ring_size
        if int(dut.m_axi_awid.value) != 0:
            self.faults.append(f"AWID {int(dut.m_axi_awid.value)}")
        if int(dut.m_axi_awburst.value) != 1 or int(dut.m_axi_awsize.value) != 4:
            self.faults.append(f"burst type {int(dut.m_axi_awburst.value)} size "
                               f"{int(dut.m_axi_awsize.value)} at 0x{addr:x}")
        if beats > MAX_BEATS:
            self.faults.append(f"{beats} beats at 0x{addr:x}")
        if addr % AXI_BOUNDARY + env_mod.RECORD_BYTES * beats > AXI_BOUNDARY:
            self.faults.append(f"burst of {beats} at 0x{addr:x} crosses 4 KB")
        if addr + env_mod.RECORD_BYTES * beats > end:
            self.faults.append(f"burst of {beats} at 0x{addr:x} passes the ring end")
        if self.in_flight > MAX_BURSTS:
            self.faults.append(f"{self.in_flight} bursts in flight")

    def _data(self, dut):
        strobes = (1 << env_mod.RECORD_BYTES) - 1
        if int(dut.m_axi_wstrb.value) != strobes:
            self.faults.append(f"WSTRB 0x{int(dut.m_axi_wstrb.value):x}")
        self.data_beats += 1
        if int(dut.m_axi_wlast.value):
            self.data_lengths.append(self.data_beats)
            self.data_beats = 0

    def check(self):
        count = len(self.data_lengths)
        if self.address_lengths[:count] != self.data_lengths:
            self.faults.append(f"WLAST after {self.data_lengths}, AWLEN gave "
                               f"{self.address_lengths[:count]}")
        return self.faults


async def raw_read(env, addr):
    """drive AR alone; returns the acceptance cycle, data and RRESP"""
    dut = env.dut
    dut.s_axil_araddr.value = addr
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            break
    dut.s_axil_arvalid.value = 0
    accepted = env.cycle
    response = await env.axil.read_if.r_channel.recv()
    return accepted, int(response.rdata), int(response.rresp)


async def write_at(env, cycle, addr, value):
    """a raw write presented in the given cycle; returns its acceptance cycle and BRESP"""
    await env.wait_cycle(cycle)
    return await env.raw_write(addr, value)


async def expect_reset_state(env):
    """Counters, ring and interrupts as after a reset, SAT_LEVEL as written then"""
    assert await env.read(env_mod.REG_SAT_LEVEL) == 0x3FF0
    env.model.sat_level = 0x3FF0
    counters = await env.counters()
    assert all(counters[k] == 0 for k in ("accepted", "short", "long", "records")), counters
    assert await env.read(env_mod.REG_RING_HEAD) == 0
    assert not await env.read(env_mod.REG_IRQ_STATUS)


async def host_reader(env, collected, rng, stop):
    """read records from TAIL up to HEAD at random times and move TAIL"""
    tail = 0
    while not stop[0]:
        await env.cycles(rng.randrange(50, 1200))
        head = await env.read(env_mod.REG_RING_HEAD)
        if head == tail:
            continue
        available = (head - tail) % env.ring_size
        take = rng.randrange(1, available + 1)
        for _ in range(take):
            collected.append(env.ram.record(tail))
            tail = (tail + 1) % env.ring_size
        await env.set_tail(tail)
    return tail


# ============================================================================
# Host upload while the inactive bank is pending
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_upload_while_pending(dut):
    probe = env_mod.build_from_env(dut)
    bl = probe.block_lines
    env, scene, _ = await bring_up(dut, lines=2 * bl + 2, flag=0)
    b = env.build
    model = env.model
    await send_scene(env, scene, 2, bl)
    status = await env.read(env_mod.REG_STATUS)
    bank_before = status & env_mod.ST_ACTIVE_BANK

    # Upload A completes, then B starts
    first = fit_host_coefficients(scene.x[2:4].reshape(-1, b.det_bands), load_shift=8)
    second = fit_host_coefficients(scene.x[4:6].reshape(-1, b.det_bands), load_shift=6)
    await env.upload(*first[:3])
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_PENDING and not status & env_mod.ST_UPLOAD_OPEN, \
        f"after upload A: STATUS 0x{status:x}"
    await env.upload_begin(*second[:3])
    status = await env.read(env_mod.REG_STATUS)
    assert not status & env_mod.ST_PENDING and status & env_mod.ST_UPLOAD_OPEN, \
        f"after the first writes of upload B: STATUS 0x{status:x}"

    # Block start with B still open: nothing is swapped in
    await env.send_line(scene.beats(2 + bl))
    await env.cycles(rm.INGEST_LAT + 4)
    status = await env.read(env_mod.REG_STATUS)
    assert (status & env_mod.ST_ACTIVE_BANK) == bank_before, \
        f"bank swapped at the block start with an upload open, STATUS 0x{status:x}"
    assert not status & env_mod.ST_PENDING and status & env_mod.ST_UPLOAD_OPEN, \
        f"at the block start: STATUS 0x{status:x}"

    # B completes and alone is swapped in at the next block start
    await env.upload(*second[:3])
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_PENDING and not status & env_mod.ST_UPLOAD_OPEN, \
        f"after UPLOAD_DONE of B: STATUS 0x{status:x}"
    await send_scene(env, scene, 3 + bl, bl)
    await env.cycles(rm.INGEST_LAT + 4)
    status = await env.read(env_mod.REG_STATUS)
    assert (status & env_mod.ST_ACTIVE_BANK) != bank_before and not status & env_mod.ST_PENDING, \
        f"B not swapped in at block 2, STATUS 0x{status:x}"
    await finish(env)

    initial = fit_host_coefficients(scene.x[:2].reshape(-1, b.det_bands), load_shift=8)
    for res in model.lines[:2 * bl]:
        assert res.scores == rm.score_vectors(res.x, *initial[:3])
    for res in model.lines[2 * bl:]:
        assert res.block == 2 and not res.no_stats
        assert res.scores == rm.score_vectors(res.x, *second[:3])


# ============================================================================
# Table writes and commits while busy
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_table_busy_refusals(dut):
    env, scene, _ = await bring_up(dut, lines=4, flag=0)
    b = env.build
    model = env.model
    await env.send_line(scene.beats(2))

    # Commits that stay busy until the next first beat
    first_mask = [3 % b.pixels, 9 % b.pixels]
    await write_mask_shadow(env, first_mask)
    await env.write(env_mod.REG_CMD, env_mod.CMD_MASK_COMMIT)
    model.commit_mask()
    new_map = small_bandmap(b, widths=(2, 1))
    await write_bandmap_shadow(env, new_map)
    await env.write(env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT)
    assert model.commit_bandmap()
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_MASK_BUSY and status & env_mod.ST_BANDMAP_BUSY, \
        f"STATUS 0x{status:x}"

    # Writes are refused with SLVERR. A band-map commit is refused and
    # reported, a mask commit is ignored, and neither touches a table.
    mask_word = mask_words(b, first_mask)[0]
    map_word = bandmap_word(*new_map[0])
    problems = []
    for name, addr, value in (("MASK_0", env_mod.REG_MASK, mask_word ^ 0x10),
                              ("BANDMAP_0", env_mod.REG_BANDMAP, bandmap_word(0, 1) ^ 0x100)):
        resp = await env.write(addr, value, expect=None)
        if resp != env_mod.RESP_SLVERR:
            problems.append(f"{name} write while busy: response {resp}, expected SLVERR")
    for name, command in (("MASK_COMMIT", env_mod.CMD_MASK_COMMIT),
                          ("BANDMAP_COMMIT", env_mod.CMD_BANDMAP_COMMIT)):
        resp = await env.write(env_mod.REG_CMD, command, expect=None)
        dut._log.info("%s while busy answered with response %d", name, resp)
    for name, addr, want in (("MASK_0", env_mod.REG_MASK, mask_word),
                             ("BANDMAP_0", env_mod.REG_BANDMAP, map_word)):
        got = await env.read(addr)
        if got != want:
            problems.append(f"{name} reads 0x{got:x} after refused requests, expected 0x{want:x}")
    status = await env.read(env_mod.REG_STATUS)
    if not status & env_mod.ST_MASK_BUSY or not status & env_mod.ST_BANDMAP_BUSY:
        problems.append(f"busy bits dropped by refused requests, STATUS 0x{status:x}")

    # Wrong outcomes fail the test at its end, so the traffic below still
    # shows whether a refused request took effect.
    for text in problems:
        dut._log.error(text)

    # The first beat swaps, the background copy ends, and the shadows follow
    await env.send_line(rendered(scene, new_map, 3))
    status = await wait_status_clear(env, env_mod.ST_MASK_BUSY | env_mod.ST_BANDMAP_BUSY)
    if not status & env_mod.ST_BANDMAP_REFUSED:
        problems.append(f"BANDMAP_REFUSED clear after a commit while busy, STATUS 0x{status:x}")
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    if not irq & env_mod.IRQ_BANDMAP_REFUSED:
        problems.append(f"IRQ_STATUS.BANDMAP_REFUSED clear after a commit while busy, 0x{irq:x}")
    assert await env.read(env_mod.REG_MASK) == mask_word
    assert await env.read(env_mod.REG_BANDMAP) == map_word

    # Writes land again and a commit takes effect at the next line
    second_mask = [7 % b.pixels]
    await write_mask_shadow(env, second_mask)
    await env.write(env_mod.REG_CMD, env_mod.CMD_MASK_COMMIT)
    model.commit_mask()
    await env.send_line(rendered(scene, new_map, 4))
    await env.send_line(rendered(scene, new_map, 5))
    await finish(env)
    lines = model.lines
    assert masked_pixels(lines[0]) == {5}
    assert masked_pixels(lines[1]) == set(first_mask)
    assert masked_pixels(lines[2]) == set(second_mask)
    assert lines[1].block == 0 and lines[2].block == 0
    assert not problems, problems


# ============================================================================
# Band-map commit refused while an accepted commit is busy
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_bandmap_refusal_kept(dut):
    probe = env_mod.build_from_env(dut)
    lead = probe.bandmap_commit_lead

    # Second commit in every cycle from the earliest through the end of the
    # check, and once while the accepted commit waits for its first beat. The
    # register port takes the next write 4 cycles after the last one at the
    # earliest, because it holds one write until its response is taken.
    offsets = tuple(range(4, lead + 2)) + (4 * lead,)
    env, scene, _ = await bring_up(dut, lines=len(offsets) + 2, flag=0)
    b = env.build
    model = env.model
    maps = (small_bandmap(b, widths=(2, 1)), small_bandmap(b))
    await env.send_line(scene.beats(2))

    problems = []
    for k, offset in enumerate(offsets):
        new_map = maps[k % 2]
        await write_bandmap_shadow(env, new_map)
        second = []

        def follow(offset=offset, second=second):
            second.append(cocotb.start_soon(write_at(env, env.cycle + offset, env_mod.REG_CMD,
                                                     env_mod.CMD_BANDMAP_COMMIT)))

        first, resp = await env.raw_write(env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT, follow)
        assert resp == env_mod.RESP_OKAY
        assert model.commit_bandmap()
        refused, resp = await second[0]
        assert resp == env_mod.RESP_OKAY
        assert refused == first + offset, \
            f"second commit accepted at cycle {refused}, {offset} cycles after {first} wanted"

        # The first beat swaps in the first commit's table
        await env.send_line(rendered(scene, new_map, 3 + k))
        status = await wait_status_clear(env, env_mod.ST_BANDMAP_BUSY)
        irq = await env.read(env_mod.REG_IRQ_STATUS)
        if not status & env_mod.ST_BANDMAP_REFUSED:
            problems.append(f"commits at cycles {first} and {refused} (+{offset}): "
                            f"STATUS 0x{status:x} once BANDMAP_BUSY is clear, "
                            f"BANDMAP_REFUSED expected")
        if not irq & env_mod.IRQ_BANDMAP_REFUSED:
            problems.append(f"commits at cycles {first} and {refused} (+{offset}): "
                            f"IRQ_STATUS 0x{irq:x}, BANDMAP_REFUSED expected")
        await env.write(env_mod.REG_IRQ_STATUS, env_mod.IRQ_BANDMAP_REFUSED)

    # An accepted commit alone clears the bit
    last_map = maps[len(offsets) % 2]
    await write_bandmap_shadow(env, last_map)
    await env.write(env_mod.REG_CMD, env_mod.CMD_BANDMAP_COMMIT)
    assert model.commit_bandmap()
    await env.send_line(rendered(scene, last_map, 3 + len(offsets)))
    status = await wait_status_clear(env, env_mod.ST_BANDMAP_BUSY)
    if status & env_mod.ST_BANDMAP_REFUSED:
        problems.append(f"STATUS 0x{status:x} after an accepted commit, "
                        f"BANDMAP_REFUSED clear expected")

    for text in problems:
        dut._log.error(text)
    await finish(env)
    assert await env.read(env_mod.REG_BANDMAP) == bandmap_word(*last_map[0])
    assert not problems, f"{len(problems)} refusals lost: {problems[0]}"


# ============================================================================
# Commit in the cycle of a first beat
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_commit_at_first_beat(dut):
    env, scene, _ = await bring_up(dut, lines=5, flag=0)
    b = env.build
    model = env.model
    await env.send_line(scene.beats(2))

    # Cycles from presenting a write to its acceptance
    start = env.cycle
    accepted, resp = await env.raw_write(env_mod.REG_IRQ_ENABLE, 0)
    lead = accepted - start - 1
    assert resp == env_mod.RESP_OKAY and 0 <= lead < 8, (accepted, start, resp)
    dut._log.info("register write accepted %d cycles after it is presented", lead)

    async def line_with_commit(line, command, commit):
        await env.space_for(b.beats_per_line)
        first, (accepted, resp) = await env.drive_line(
            scene.beats(line), lead, (env_mod.REG_CMD, command, commit))
        assert resp == env_mod.RESP_OKAY
        assert accepted == first, \
            f"commit accepted at cycle {accepted}, first beat at {first}: setup missed"
        return first

    # Mask commit with line 1's first beat takes effect at line 2
    new_mask = [2, 11 % b.pixels]
    await write_mask_shadow(env, new_mask)
    await line_with_commit(3, env_mod.CMD_MASK_COMMIT, model.commit_mask)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_MASK_BUSY, f"mask commit not pending, STATUS 0x{status:x}"

    # Band-map commit with line 2's first beat takes effect at line 3
    new_map = small_bandmap(b, widths=(2, 1))
    await write_bandmap_shadow(env, new_map)
    accepted_map = []
    await line_with_commit(4, env_mod.CMD_BANDMAP_COMMIT,
                           lambda: accepted_map.append(model.commit_bandmap()))
    assert accepted_map == [True]
    await env.send_line(rendered(scene, new_map, 5))
    await env.send_line(rendered(scene, new_map, 6))
    await finish(env)

    lines = model.lines
    assert [masked_pixels(r) for r in lines] == [{5}, {5}] + [set(new_mask)] * 3
    assert [r.block for r in lines] == [0, 0, 2 // b.block_lines, 0, 0]
    assert lines[2].epoch == lines[0].epoch and lines[3].epoch != lines[2].epoch
    await env.check_window()


# ============================================================================
# Statistics restart mid-stream
# ============================================================================
@cocotb.test(timeout_time=2 * TIMEOUT_MS, timeout_unit="ms")
async def test_stats_restart_midstream(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    before, after = 2 * bl + 1, bl * (wb + 1)
    env, scene, _ = await bring_up(dut, lines=before + after)
    b = env.build
    model = env.model
    await send_scene(env, scene, 2, before)
    await env.drain()
    await env.check_window(read_words=False)
    old_epoch = {t["epoch"] for t in await env.ring_table() if t["state"] != rm.ENTRY_FREE}
    assert len(old_epoch) == 1

    # Restart, then a short line that must not take the restart
    await env.write(env_mod.REG_CMD, env_mod.CMD_STATS_RESTART)
    model.stats_restart()
    await env.space_for(8)
    await env.send_line(scene.beats(2 + before)[:8], spacing=False)

    # The next accepted line starts block 0 in an emptied ring
    task = await env.line_in_background(scene.beats(2 + before))
    restart_line = model.lines[-1]
    await env.wait_cycle(model.prev_last + rm.INGEST_LAT + 2)
    table = await env.ring_table()
    await task
    states = sorted(t["state"] for t in table)
    assert states == [rm.ENTRY_FREE] * (b.ring_entries - 2) + [rm.ENTRY_ACCUMULATING] * 2, \
        f"ring at the restart line's schedule start: {table}"
    for t in table:
        if t["state"] == rm.ENTRY_ACCUMULATING:
            assert t["block"] == 0 and t["epoch"] not in old_epoch, t

    await send_scene(env, scene, 3 + before, after - 1)
    await finish(env)
    assert restart_line.block == 0 and restart_line.line == before
    assert [r.block for r in model.lines[before:]] == [k // bl for k in range(after)]
    assert not any(r.no_stats for r in model.lines)
    await env.check_window()
    counters = await env.counters()
    assert counters["short"] == 1


# ============================================================================
# Reset in mid-traffic and the first cycle after it
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_first_cycle(dut):
    env, scene, _ = await bring_up(dut, lines=5, flag=0, ring=64)
    b = env.build
    rng = random.Random(23)
    env.ram.b_channel.set_pause_generator(rng.random() < 0.8 for _ in itertools.count())
    await send_scene(env, scene, 2, 2)

    # Reset with a line half in and records queued for memory
    await env.space_for(b.beats_per_line)
    frame = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(scene.beats(4)),
                                   tuser=[1] * 8 + [0] * (8 * b.beats_per_line - 8))
    await env.axis.send(frame)
    await env.cycles(b.beats_per_line // 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.in_reset = True
    quiet = ["s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
             "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "rec_valid", "irq"]
    for _ in range(8):
        await FallingEdge(dut.clk)
        high = [name for name in quiet if int(getattr(dut, name).value)]
        assert not high, f"high in reset: {high}"
    await env.axis.wait()
    env.ram.b_channel.clear_pause_generator()
    env.ram.b_channel.pause = False

    # Every port is offered a transfer in the first cycle out of reset
    beats = scene.beats(5)
    env.release_reset()
    dut.s_axis_tdata.value = beats[0]
    dut.s_axis_tuser.value = 1
    dut.s_axis_tlast.value = 0
    dut.s_axis_tvalid.value = 1
    released = env.cycle
    read = cocotb.start_soon(raw_read(env, env_mod.REG_STATUS))
    write = cocotb.start_soon(env.raw_write(env_mod.REG_SAT_LEVEL, 0x3FF0))

    tready = []
    while True:
        await RisingEdge(dut.clk)
        tready.append(int(dut.s_axis_tready.value))
        if tready[-1]:
            break
        assert len(tready) < 200_000, "tready never rose"
    first_beat = env.cycle
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tuser.value = 0
    read_cycle, status, read_resp = await read
    accepted, resp = await write
    assert tready[0] == 0, "tready high in the first cycle after reset"
    assert read_resp == env_mod.RESP_OKAY and resp == env_mod.RESP_OKAY
    if read_cycle < first_beat - 2:
        assert not status & env_mod.ST_READY, \
            f"STATUS 0x{status:x} read at cycle {read_cycle}, tready rose at {first_beat}"
    if read_cycle > first_beat + 2:
        assert status & env_mod.ST_READY, \
            f"STATUS 0x{status:x} read at cycle {read_cycle}, tready rose at {first_beat}"
    dut._log.info("tready rose %d cycles after reset, read accepted at +%d, write at +%d",
                  first_beat - released, read_cycle - released, accepted - released)

    # The held beat goes in with the sweep done, and the line is not counted
    rest = env_mod.AxiStreamFrame(tdata=env_mod.beats_to_bytes(beats[1:]), tuser=0)
    await env.axis.send(rest)
    await env.axis.wait()
    assert env.beats and env.beats[0][0] == first_beat and env.beats[0][1] == 1
    await expect_reset_state(env)

    # Normal traffic after reset
    await env.set_ring(512)
    accepted, _ = await env.load_bandmap(scene.bandmap)
    assert accepted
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
# Resets of one and two cycles during a scatter
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_short_reset_in_scatter(dut):
    env, scene, _ = await bring_up(dut, lines=6, flag=0)
    b = env.build

    # Five cycles into the scatter of pixel slot 0
    into_scatter = rm.INGEST_LAT + 2 * b.slot_cycles + b.scatter_offset + 5
    line = 2
    for cycles in (1, 2):
        task = await env.line_in_background(scene.beats(line))
        await env.wait_cycle(env.last_beat + into_scatter)
        await task
        start = env.cycle
        dut.rst_n.value = 0
        env.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)

        # A read and a write are offered as the reset ends
        env.release_reset()
        released = env.cycle
        read = cocotb.start_soon(raw_read(env, env_mod.REG_ID))
        write = cocotb.start_soon(env.raw_write(env_mod.REG_SAT_LEVEL, 0x3FF0))
        read_cycle, value, read_resp = await read
        accepted, resp = await write
        dut._log.info("%d-cycle reset from cycle %d, schedule cycle %d of line %d",
                      cycles, start, start - env.last_beat - rm.INGEST_LAT, line)
        assert read_cycle == released + 1 and accepted == released + 1, \
            (f"reset ended in cycle {released}: read accepted in cycle {read_cycle}, "
             f"write in cycle {accepted}, both expected in cycle {released + 1}")
        assert value == env_mod.ID_VALUE and read_resp == env_mod.RESP_OKAY, (value, read_resp)
        assert resp == env_mod.RESP_OKAY

        # Registers as after any reset, then normal traffic
        await env.wait_ready()
        await expect_reset_state(env)
        await configure(env, scene, flag=0, ring=512)
        await send_scene(env, scene, line + 1, 2)
        await finish(env)
        line += 3


# ============================================================================
# Memory port in reset with a write response due
# ============================================================================
@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_with_response_due(dut):
    env, scene, _ = await bring_up(dut, lines=4, flag=0)
    reset_cycles = 4

    # Bursts written with their responses held back
    env.ram.b_channel.pause = True
    await env.send_line(scene.beats(2))
    start = env.cycle
    while not env.ram.b_channel.count():
        assert env.cycle - start < 4000, "no burst completed its data"
        await env.cycles(8)

    # The memory model is reset with the block and drops its responses, so
    # the response that was due is driven here in every reset cycle.
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.in_reset = True
    await Timer(1, "ns")
    dut.m_axi_bid.value = 0
    dut.m_axi_bresp.value = 0
    dut.m_axi_bvalid.value = 1
    bready = []
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk)
        bready.append(int(dut.m_axi_bready.value))
    await FallingEdge(dut.clk)
    dut.m_axi_bvalid.value = 0
    env.release_reset()
    env.ram.b_channel.pause = False

    # The first reset edge still sees the outputs of before the reset
    problems = []
    if any(bready[1:]):
        problems.append(f"o_m_axi_bready {bready} at the {reset_cycles} edges that sample "
                        f"i_rst_n low with BVALID high, 0 expected from the second")
    for text in problems:
        dut._log.error(text)

    # The ring is written as after any reset
    checker = WriteChannelChecker(env)
    await env.wait_ready()
    await configure(env, scene, flag=0, ring=512)
    await send_scene(env, scene, 3, 2)
    await finish(env)
    assert checker.bursts and not checker.check(), checker.faults[:6]
    assert not problems, problems[0]


# ============================================================================
# Random memory-port stalls over a longer run
# ============================================================================
@cocotb.test(timeout_time=3 * TIMEOUT_MS, timeout_unit="ms")
async def test_axi_random_backpressure(dut):
    probe = env_mod.build_from_env(dut)
    lines = 10
    ring = 100 + 3 * probe.pixels
    env, scene, _ = await bring_up(dut, lines=lines, flag=0, ring=ring)
    await env.set_ring(ring, base=2 * AXI_BOUNDARY - 5 * env_mod.RECORD_BYTES)
    checker = WriteChannelChecker(env)
    rng = random.Random(41)

    def stalls(chance, longest):
        while True:
            if rng.random() < chance:
                for _ in range(rng.randrange(1, longest + 1)):
                    yield 1
            else:
                yield 0

    env.ram.aw_channel.set_pause_generator(stalls(0.3, 12))
    env.ram.w_channel.set_pause_generator(stalls(0.4, 6))
    env.ram.b_channel.set_pause_generator(stalls(0.3, 40))
    collected, stop = [], [False]
    reader = cocotb.start_soon(host_reader(env, collected, random.Random(43), stop))

    await send_scene(env, scene, 2, lines)
    await env.drain()
    env.check_tap()
    records = [r for _, r in sorted(env.model.tap)]
    start = env.cycle
    while len(collected) < len(records) and env.cycle - start < 400_000:
        await env.cycles(500)
    stop[0] = True
    await reader

    assert not env.ram.faults, env.ram.faults[:4]
    assert not checker.check(), checker.faults[:6]
    assert len(collected) == len(records), \
        f"{len(collected)} of {len(records)} records reached the host"
    bad = [k for k, (got, want) in enumerate(zip(collected, records)) if got != want]
    for k in bad[:6]:
        dut._log.error("record %d: expected %s, seen %s", k, rm.decode_record(records[k]),
                       rm.decode_record(collected[k]))
    assert not bad, f"{len(bad)} records differ or are out of order"
    counters = await env.check_counters()
    assert counters["drop_full"] == 0 and counters["drop_uncorr"] == 0
    assert counters["records"] == len(records)
    dut._log.info("%d records in %d bursts, up to %d in flight, ring of %d wrapped %d times",
                  len(records), checker.bursts, checker.peak, ring, len(records) // ring)
