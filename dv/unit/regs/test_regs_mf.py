# ============================================================================
# test_regs_mf.py : matched-filter registers of the register file
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from test_regs import (OKAY, REG_BUILD2, REG_CTRL, REG_SEG_STATUS, SLVERR, Env, build,
                       drive_segments, header_defines, header_field, seg_word)

# Register map, Inowroclaw-RXD Interface Specification, section 4.7
REG_CMD           = 0x0024
REG_SIG_STATUS    = 0x0600
REG_TARGET_EN     = 0x0604
REG_MF_THR        = 0x0620
REG_MF_EXCL_THR   = 0x0640
REG_MF_COUNTERS   = 0x0680
SIG_BASE          = 0x3800
MF_THR_RESET      = 0x7FFFFFFF
CMD_SIG_COMMIT    = 1 << 6
DETECT_SHIFT      = 3
MAX_TARGETS       = 8
MAX_SEGMENTS      = 8

# Signature table window offsets
WIN_TARGET_EN     = 0x0800

# Outcome counters of target k at REG_MF_COUNTERS + 16k + 4c, by strobe
MF_EVENTS = ("tgt_disabled", "tgt_low_q", "tgt_range", "tgt_sig_uncorr")


def thr_addr(k):
    return REG_MF_THR + 4 * k


def excl_addr(k):
    return REG_MF_EXCL_THR + 4 * k


def count_addr(k, c):
    return REG_MF_COUNTERS + 16 * k + 4 * c


class MfEnv(Env):
    """Register file environment with the signature table window and its strobe."""

    def __init__(self, dut):
        super().__init__(dut)
        for table in (self.requests, self.data):
            table["sig"] = [] if table is self.requests else {}
        self.delay["sig"] = 2
        self.refuse["sig"] = False
        self.commits = 0
        self.commit_cycles = []

    async def start(self, hold_reset=5):
        await super().start(hold_reset)
        cocotb.start_soon(self.unit("sig"))
        cocotb.start_soon(self.commit_monitor())

    async def commit_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.sig_commit.value):
                self.commits += 1
                self.commit_cycles.append(self.cycle)

    async def line_first(self):
        """One first-beat strobe."""
        await FallingEdge(self.dut.clk)
        self.dut.line_first.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.line_first.value = 0


def ctx_thr(dut, k):
    return (int(dut.mf_thr.value) >> (32 * k)) & 0xFFFFFFFF


def ctx_excl(dut, k):
    return (int(dut.mf_excl_thr.value) >> (32 * k)) & 0xFFFFFFFF


def mf_unmapped(p):
    """Addresses of the matched-filter block and window that the build leaves unmapped."""
    t, d = p["TARGETS"], p["DET_BANDS"]
    addrs = [0x0608, 0x061C, 0x0660, 0x067C]
    addrs += [thr_addr(k) for k in range(t, MAX_TARGETS)]
    addrs += [excl_addr(k) for k in range(t, MAX_TARGETS)]
    addrs += [count_addr(k, c) for k in range(t, MAX_TARGETS) for c in (0, 3)]
    if t * d < 512:  # the largest table ends at the mu window
        addrs += [SIG_BASE + 4 * t * d, 0x3FFC]
    return sorted(set(addrs))


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_mf_reset_values(dut):
    """Reset values of the matched-filter registers and of the sampled line context."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]
    assert await env.read(REG_BUILD2) == (p["BUILD2"], OKAY)
    assert (p["BUILD2"] >> 8) & 0xF == t
    assert await env.read(REG_CTRL) == (0, OKAY)
    assert await env.read(REG_SIG_STATUS) == (0, OKAY)
    for k in range(t):
        assert await env.read(thr_addr(k)) == (MF_THR_RESET, OKAY), k
        assert await env.read(excl_addr(k)) == (MF_THR_RESET, OKAY), k
        for c in range(len(MF_EVENTS)):
            assert await env.read(count_addr(k, c)) == (0, OKAY), (k, c)
    assert int(dut.mf_detect.value) == 0
    for k in range(MAX_TARGETS):
        expected = MF_THR_RESET if k < t else 0
        assert ctx_thr(dut, k) == expected and ctx_excl(dut, k) == expected, k
    assert int(dut.sig_commit.value) == 0 and int(dut.sig_req.value) == 0


@cocotb.test()
async def test_mf_read_write(dut):
    """Thresholds read back, take byte strobes, and the read-only and free words refuse."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]
    values = {}
    for k in range(t):
        for addr in (thr_addr(k), excl_addr(k)):
            values[addr] = random.getrandbits(32)
            assert await env.write(addr, values[addr]) == OKAY, hex(addr)
    for addr, value in values.items():
        assert await env.read(addr) == (value, OKAY), hex(addr)

    # byte strobes merge into the threshold
    addr = excl_addr(t - 1)
    assert await env.write(addr, 0x00CD0000, strobe_bytes=(2, 3)) == OKAY
    values[addr] = (values[addr] & ~0x00FF0000) | 0x00CD0000
    assert await env.read(addr) == (values[addr], OKAY)

    # read-only words keep their value
    for addr in [REG_SIG_STATUS] + [count_addr(k, c) for k in range(t) for c in range(4)]:
        before = await env.read(addr)
        assert await env.write(addr, 0xFFFFFFFF) == SLVERR, hex(addr)
        assert await env.read(addr) == before, hex(addr)

    # free words and targets past TARGETS are unmapped, nothing is forwarded
    forwarded = len(env.requests["sig"])
    for addr in mf_unmapped(p):
        assert await env.read(addr) == (0, SLVERR), hex(addr)
        assert await env.write(addr, 0x12345678) == SLVERR, hex(addr)
    assert len(env.requests["sig"]) == forwarded
    for addr, value in values.items():
        assert await env.read(addr) == (value, OKAY), hex(addr)


@cocotb.test()
async def test_detect(dut):
    """CTRL.DETECT takes 0 to 2, and a CTRL write holding 3 is refused whole."""
    env = MfEnv(dut)
    await env.start()
    for detect in (1, 2, 0, 2):
        value = detect << DETECT_SHIFT | random.getrandbits(3)
        assert await env.write(REG_CTRL, value) == OKAY
        assert await env.read(REG_CTRL) == (value, OKAY)
        assert int(dut.enable.value) == value & 1
        assert int(dut.segmented.value) == (value >> 2) & 1
    held = value

    # DETECT 3 with other fields changed: SLVERR, CTRL and its outputs unchanged
    for value in (3 << DETECT_SHIFT, 3 << DETECT_SHIFT | 0x7, 0xFFFFFFFF):
        assert await env.write(REG_CTRL, value) == SLVERR, hex(value)
        assert await env.read(REG_CTRL) == (held, OKAY)
        assert int(dut.enable.value) == held & 1
        assert int(dut.host_mode.value) == (held >> 1) & 1

    # a refused write never reaches the line context
    await env.line_first()
    assert int(dut.mf_detect.value) == held >> DETECT_SHIFT

    # bits above DETECT read as zero, and a write without byte 0 keeps the field
    assert await env.write(REG_CTRL, 0xFFFFFFE1 | 1 << DETECT_SHIFT) == OKAY
    assert await env.read(REG_CTRL) == (1 << DETECT_SHIFT | 1, OKAY)
    assert await env.write(REG_CTRL, 0, strobe_bytes=(1, 2)) == OKAY
    assert await env.read(REG_CTRL) == (1 << DETECT_SHIFT | 1, OKAY)


@cocotb.test()
async def test_first_beat_sampling(dut):
    """DETECT and the thresholds reach the line context at a first beat only."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]

    async def program(detect):
        values = {"detect": detect, "thr": [], "excl": []}
        assert await env.write(REG_CTRL, detect << DETECT_SHIFT) == OKAY
        for k in range(t):
            values["thr"].append(random.getrandbits(32))
            values["excl"].append(random.getrandbits(32))
            assert await env.write(thr_addr(k), values["thr"][k]) == OKAY
            assert await env.write(excl_addr(k), values["excl"][k]) == OKAY
        return values

    def check(values):
        assert int(dut.mf_detect.value) == values["detect"]
        for k in range(MAX_TARGETS):
            thr = values["thr"][k] if k < t else 0
            excl = values["excl"][k] if k < t else 0
            assert ctx_thr(dut, k) == thr, k
            assert ctx_excl(dut, k) == excl, k

    reset = {"detect": 0, "thr": [MF_THR_RESET] * t, "excl": [MF_THR_RESET] * t}
    first = await program(1)
    check(reset)
    await env.line_first()
    check(first)

    # writes in mid-line wait for the next line
    second = await program(2)
    await ClockCycles(dut.clk, 5)
    check(first)
    await env.line_first()
    check(second)

    # a write accepted in the cycle of the first beat is seen from the line after
    write = cocotb.start_soon(env.write(thr_addr(0), 0x00012345))
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_regs.u_config.wr_local.value):
            break
    dut.line_first.value = 1
    await FallingEdge(dut.clk)
    dut.line_first.value = 0
    assert await write == OKAY
    check(second)
    await env.line_first()
    second["thr"][0] = 0x00012345
    check(second)


@cocotb.test()
async def test_sig_commit(dut):
    """CMD.SIG_COMMIT gives one strobe of one cycle, beside the other commands."""
    env = MfEnv(dut)
    await env.start()
    assert await env.write(REG_CMD, CMD_SIG_COMMIT) == OKAY
    await ClockCycles(dut.clk, 3)
    assert env.commits == 1
    assert all(count == 0 for count in env.pulses.values()), env.pulses

    assert await env.write(REG_CMD, 0x7F) == OKAY
    await ClockCycles(dut.clk, 3)
    assert env.commits == 2
    assert all(count == 1 for count in env.pulses.values()), env.pulses
    assert env.commit_cycles[1] - env.commit_cycles[0] > 1

    # without byte 0 strobed the command is not given
    assert await env.write(REG_CMD, CMD_SIG_COMMIT, strobe_bytes=(1, 2)) == OKAY
    await ClockCycles(dut.clk, 3)
    assert env.commits == 2
    assert await env.read(REG_CMD) == (0, OKAY)


@cocotb.test()
async def test_sig_status(dut):
    """SIG_STATUS shows the table's pending commit, table error and generation."""
    env = MfEnv(dut)
    await env.start()
    for pending, error, generation in ((1, 0, 0), (0, 1, 0), (0, 0, 0xA5), (1, 1, 0xFF),
                                       (0, 0, 0)):
        dut.sig_pending.value = pending
        dut.sig_table_err.value = error
        dut.sig_gen.value = generation
        await RisingEdge(dut.clk)
        expected = pending | error << 1 | generation << 8
        assert await env.read(REG_SIG_STATUS) == (expected, OKAY)


@cocotb.test()
async def test_sig_window(dut):
    """Signature words and TARGET_EN are forwarded to the signature table."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t, d = p["TARGETS"], p["DET_BANDS"]
    picks = {(0, 0), (0, d - 1), (t - 1, 0), (t - 1, d - 1), (t // 2, d // 2)}
    for k, b in sorted(picks):
        offset = 4 * (k * d + b)
        value = random.getrandbits(32)
        assert await env.write(SIG_BASE + offset, value) == OKAY
        assert env.requests["sig"][-1] == (1, offset, value)
        assert await env.read(SIG_BASE + offset) == (value, OKAY)
        assert env.requests["sig"][-1][:2] == (0, offset)

    # TARGET_EN lives in the table, at its own window offset
    enable = random.getrandbits(t) | 1
    assert await env.write(REG_TARGET_EN, enable) == OKAY
    assert env.requests["sig"][-1] == (1, WIN_TARGET_EN, enable)
    assert await env.read(REG_TARGET_EN) == (enable, OKAY)
    assert env.requests["sig"][-1][:2] == (0, WIN_TARGET_EN)

    # the whole data word is passed, whatever the strobes
    assert await env.write(REG_TARGET_EN, 0x0300, strobe_bytes=(1, 2)) == OKAY
    assert env.requests["sig"][-1] == (1, WIN_TARGET_EN, 0x0300)

    # a refusal of the table and a table that does not answer end with SLVERR
    env.refuse["sig"] = True
    assert await env.write(SIG_BASE, 1) == SLVERR
    assert await env.read(REG_TARGET_EN) == (0, SLVERR)
    env.refuse["sig"] = False
    env.delay["sig"] = None
    assert await env.write(REG_TARGET_EN, 1) == SLVERR
    env.delay["sig"] = 2
    await ClockCycles(dut.clk, 4)
    assert await env.read(SIG_BASE + 4 * (t * d - 1)) == (env.data["sig"].get(
        4 * (t * d - 1), 0x5A000000 | 4 * (t * d - 1)), OKAY)


@cocotb.test()
async def test_seg_status_targets(dut):
    """SEG_STATUS_g carries the target mask and signature generation of the segment."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]
    fields = [dict({name: random.getrandbits(1) for name in
                    ("valid", "host", "stale", "pending", "bank", "filled")},
                   live=random.randrange(16)) for _ in range(MAX_SEGMENTS)]
    masks = [random.getrandbits(8) for _ in range(MAX_SEGMENTS)]
    generations = [random.getrandbits(8) for _ in range(MAX_SEGMENTS)]
    drive_segments(dut, fields)
    dut.seg_targets.value = sum(m << (8 * g) for g, m in enumerate(masks))
    dut.seg_gen.value = sum(v << (8 * g) for g, v in enumerate(generations))
    await RisingEdge(dut.clk)
    for g in range(p["SEGMENTS"]):
        expected = (seg_word(fields[g]) | (masks[g] & ((1 << t) - 1)) << 16
                    | generations[g] << 24)
        assert await env.read(REG_SEG_STATUS + 4 * g) == (expected, OKAY), g
    for g in range(p["SEGMENTS"], MAX_SEGMENTS):
        assert await env.read(REG_SEG_STATUS + 4 * g) == (0, SLVERR), g


@cocotb.test()
async def test_mf_counters(dut):
    """Per-target outcome counters count their strobes, wrap, and clear at reset."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]
    counts = [[0] * len(MF_EVENTS) for _ in range(t)]
    for _ in range(12):
        strobes = [random.getrandbits(t) for _ in MF_EVENTS]
        await FallingEdge(dut.clk)
        for c, name in enumerate(MF_EVENTS):
            getattr(dut, name).value = strobes[c]
            for k in range(t):
                counts[k][c] += (strobes[c] >> k) & 1
        await FallingEdge(dut.clk)
        for name in MF_EVENTS:
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, random.randrange(3))
    for k in range(t):
        for c in range(len(MF_EVENTS)):
            assert await env.read(count_addr(k, c)) == (counts[k][c], OKAY), (k, c)

    # every strobe of every target in one cycle
    await FallingEdge(dut.clk)
    for name in MF_EVENTS:
        getattr(dut, name).value = (1 << t) - 1
    await FallingEdge(dut.clk)
    for name in MF_EVENTS:
        getattr(dut, name).value = 0
    for k in range(t):
        for c in range(len(MF_EVENTS)):
            assert await env.read(count_addr(k, c)) == (counts[k][c] + 1, OKAY), (k, c)

    # a counter wraps from 2^32 - 1 to 0
    k, c = t - 1, len(MF_EVENTS) - 1
    # The counter is loaded directly, so the assertions of the register file
    # are held off for that cycle.
    counters = dut.u_regs.u_status.g_mf.u_mf_status.count_r
    await FallingEdge(dut.clk)
    dut.checks_off.value = 1
    counters.value = int(counters.value) | 0xFFFFFFFF << (32 * (4 * k + c))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.checks_off.value = 0
    assert await env.read(count_addr(k, c)) == (0xFFFFFFFF, OKAY)
    await FallingEdge(dut.clk)
    getattr(dut, MF_EVENTS[c]).value = 1 << k
    await FallingEdge(dut.clk)
    getattr(dut, MF_EVENTS[c]).value = 0
    assert await env.read(count_addr(k, c)) == (0, OKAY)

    # reset clears them
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    for k in range(t):
        for c in range(len(MF_EVENTS)):
            assert await env.read(count_addr(k, c)) == (0, OKAY), (k, c)


@cocotb.test()
async def test_mf_tmr(dut):
    """An upset in one copy of a matched-filter register is outvoted and repaired."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    t = p["TARGETS"]
    config = dut.u_regs.u_config.g_mf
    assert await env.write(REG_CTRL, 2 << DETECT_SHIFT) == OKAY
    registers = [(config.u_detect, 2, REG_CTRL, DETECT_SHIFT)]
    for k in range(t):
        value = random.getrandbits(32)
        assert await env.write(thr_addr(k), value) == OKAY
        registers.append((config.g_target[k].u_thr, value, thr_addr(k), 0))
        value = random.getrandbits(32)
        assert await env.write(excl_addr(k), value) == OKAY
        registers.append((config.g_target[k].u_excl_thr, value, excl_addr(k), 0))
    for index, (register, value, addr, shift) in enumerate(registers):
        victim = getattr(register, f"u_copy_{index % 3}").q_r
        await FallingEdge(dut.clk)
        victim.value = value ^ (1 << random.randrange(2 if shift else 32))
        await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 2)
        assert int(victim.value) == value, addr
        data, resp = await env.read(addr)
        assert resp == OKAY and data >> shift == value, hex(addr)
    await env.line_first()
    assert int(dut.mf_detect.value) == 2
    for k in range(t):
        assert ctx_thr(dut, k) == registers[1 + 2 * k][1], k
        assert ctx_excl(dut, k) == registers[2 + 2 * k][1], k

    # a set copy of the commit strobe gives no commit
    for copy in range(3):
        victim = getattr(config.u_sig_commit, f"u_copy_{copy}").q_r
        await RisingEdge(dut.clk)
        victim.value = 1
        await ClockCycles(dut.clk, 3)
        assert env.commits == 0, copy
        assert int(victim.value) == 0, copy
    assert await env.write(REG_CMD, CMD_SIG_COMMIT) == OKAY
    await ClockCycles(dut.clk, 2)
    assert env.commits == 1


@cocotb.test()
async def test_mf_c_header(dut):
    """The C header's matched-filter offsets and fields read what the register file returns."""
    env = MfEnv(dut)
    await env.start()
    p = build(dut)
    h = header_defines()
    t, d = p["TARGETS"], p["DET_BANDS"]
    data, _ = await env.read(h["INO_BUILD2"])
    assert header_field(h, "INO_BUILD2_TARGETS", data) == t
    assert h["INO_TARGETS_MAX"] == MAX_TARGETS

    ctrl = h["INO_CTRL_ENABLE"] | h["INO_DETECT_RX_MF"] << h["INO_CTRL_DETECT_SHIFT"]
    assert await env.write(h["INO_CTRL"], ctrl) == OKAY
    data, _ = await env.read(h["INO_CTRL"])
    assert header_field(h, "INO_CTRL_DETECT", data) == h["INO_DETECT_RX_MF"]
    await env.line_first()
    assert int(dut.mf_detect.value) == 2
    assert (h["INO_DETECT_RX"], h["INO_DETECT_MF"]) == (0, 1)

    for k in range(t):
        assert await env.read(h["INO_MF_THRESHOLD"](k)) == (h["INO_MF_THR_RESET"], OKAY)
        assert await env.read(h["INO_MF_EXCL_THRESHOLD"](k)) == (h["INO_MF_THR_RESET"], OKAY)
    assert await env.write(h["INO_MF_THRESHOLD"](t - 1), 3 << h["INO_MF_THR_FRAC"]) == OKAY
    await env.line_first()
    assert ctx_thr(dut, t - 1) == 0x00030000

    assert await env.write(h["INO_CMD"], h["INO_CMD_SIG_COMMIT"]) == OKAY
    await ClockCycles(dut.clk, 2)
    assert env.commits == 1

    dut.sig_pending.value = 1
    dut.sig_table_err.value = 1
    dut.sig_gen.value = 0x3C
    await RisingEdge(dut.clk)
    data, _ = await env.read(h["INO_SIG_STATUS"])
    assert data & h["INO_SIG_PENDING"] and data & h["INO_SIG_TABLE_ERR"]
    assert header_field(h, "INO_SIG_GENERATION", data) == 0x3C

    names = {"tgt_disabled": "INO_MF_NOT_ENABLED", "tgt_low_q": "INO_MF_LOW_Q",
             "tgt_range": "INO_MF_RANGE", "tgt_sig_uncorr": "INO_MF_SIG_UNCORR"}
    for c, (strobe, name) in enumerate(names.items()):
        for _ in range(c + 1):
            await env.pulse(strobe)
        assert h[name](0) == h["INO_MF_COUNT"](0, c)
        assert await env.read(h[name](0)) == (c + 1, OKAY), name

    last = p["SEGMENTS"] - 1
    dut.seg_targets.value = 1 << (8 * last + t - 1)
    dut.seg_gen.value = 0x81 << (8 * last)
    await RisingEdge(dut.clk)
    data, _ = await env.read(h["INO_SEG_STATUS"](last))
    assert header_field(h, "INO_SEG_TARGETS", data) == 1 << (t - 1)
    assert header_field(h, "INO_SEG_GENERATION", data) == 0x81

    assert h["INO_SIG"](t - 1, d - 1, d) == SIG_BASE + 4 * (t * d - 1)
    assert await env.write(h["INO_SIG"](t - 1, 1, d), 0xBEEF) == OKAY
    assert env.requests["sig"][-1] == (1, 4 * ((t - 1) * d + 1), 0xBEEF)
    assert await env.write(h["INO_TARGET_EN"], 1) == OKAY
    assert env.requests["sig"][-1] == (1, WIN_TARGET_EN, 1)
