# ============================================================================
# test_regs.py : register file unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

TIMEOUT = 64
WINDOWS = ("bandmap", "mask", "coef", "diag", "log")
STATUS_BITS = ("ready", "bandmap_busy", "mask_busy", "bandmap_refused", "table_err", "writer_err",
               "writer_wait", "active_valid", "active_host", "active_bank", "pending", "stale",
               "upload_open")
COUNTERS = ("line_acc", "drop_short", "drop_long", "drop_overrun", "drop_table", "rec_drop_full",
            "rec_drop_uncorr", "rec_written", "pivot_fail")
COMMANDS = ("stats_restart", "bandmap_commit", "mask_commit", "upload_done", "writer_clear",
            "log_clear")
PULSES = COUNTERS + ("line_done", "log_uncorr")


# ============================================================================
# Build constants, from the formulas of the specification
# ============================================================================
def ceil_div(num, den):
    return -(-num // den)


def build(dut):
    p = {name: int(getattr(dut, name).value) for name in
         ("PIXELS", "IN_BANDS", "DET_BANDS", "LANES", "BLOCK_LINES", "WINDOW_BLOCKS")}
    d, lanes, pixels = p["DET_BANDS"], p["LANES"], p["PIXELS"]
    tri = d * (d + 1) // 2
    w_words = ceil_div(tri, 4)
    wpb = max(ceil_div((s * lanes) % 4 + lanes, 4) for s in range(4))
    sc = max(w_words + d // 4 + 4, w_words + d // 4 + 5, d * wpb + 6 + 4)
    lane_d = w_words + d // 4 + 8
    rec_base = 10 + 2 * sc + 3 + lane_d + 3
    scatter_offset = 3 + lane_d + lanes + 2 + 2
    sched = (ceil_div(pixels, lanes) + 2) * sc + scatter_offset + 8
    factor = d ** 3 // 3 + 16 * tri + 4096
    p.update(TRI=tri, SC=sc, REC_BASE=rec_base, LINE_MIN=max(sched, factor),
             MASK_WORDS=ceil_div(pixels, 32))
    return p


# ============================================================================
# Environment
# ============================================================================
class Env:
    def __init__(self, dut):
        self.dut = dut
        self.requests = {name: [] for name in WINDOWS}
        self.delay = {name: 3 for name in WINDOWS}
        self.refuse = {name: False for name in WINDOWS}
        self.data = {name: {} for name in WINDOWS}
        self.pulses = {name: 0 for name in COMMANDS}
        self.cycle = 0

    async def start(self, hold_reset=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in STATUS_BITS + PULSES:
            getattr(dut, name).value = 0
        for name in ("line_period", "busy_cycles", "ring_head"):
            getattr(dut, name).value = 0
        for name in WINDOWS:
            getattr(dut, f"{name}_ack").value = 0
            getattr(dut, f"{name}_err").value = 0
            getattr(dut, f"{name}_rdata").value = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        await ClockCycles(dut.clk, hold_reset)
        dut.rst_n.value = 1
        for name in WINDOWS:
            cocotb.start_soon(self.unit(name))
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    async def unit(self, name):
        """Window of one unit: acknowledges after a set delay, or never."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(getattr(dut, f"{name}_req").value):
                continue
            we = int(getattr(dut, f"{name}_we").value)
            addr = int(getattr(dut, f"{name}_addr").value)
            wdata = int(getattr(dut, f"{name}_wdata").value)
            self.requests[name].append((we, addr, wdata))
            if self.delay[name] is None:
                continue
            await ClockCycles(dut.clk, self.delay[name])
            getattr(dut, f"{name}_ack").value = 1
            getattr(dut, f"{name}_err").value = int(self.refuse[name])
            if we:
                self.data[name][addr] = wdata
                getattr(dut, f"{name}_rdata").value = 0
            else:
                getattr(dut, f"{name}_rdata").value = self.data[name].get(addr, 0x5A000000 | addr)
            await RisingEdge(dut.clk)
            getattr(dut, f"{name}_ack").value = 0
            getattr(dut, f"{name}_err").value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            for name in COMMANDS:
                self.pulses[name] += int(getattr(dut, name).value)

    async def write(self, addr, value, strobe_bytes=None):
        if strobe_bytes is None:
            result = await self.axil.write(addr, value.to_bytes(4, "little"))
        else:
            lo, hi = strobe_bytes
            result = await self.axil.write(addr + lo, value.to_bytes(4, "little")[lo:hi])
        return result.resp

    async def read(self, addr):
        result = await self.axil.read(addr, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def pulse(self, name):
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0


OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR

RW_REGS = {  # offset: (reset, mask)
    0x20: (0, 0x3),
    0x30: (0x3FFF, 0xFFFF),
    0x34: (0, 0xFFFFFFFF),
    0x38: (0xFFFF, 0xFFFF),
    0x3C: (0, 0xFFFFFFFF),
    0x40: (0xFFFF, 0xFFFF),
    0x44: (8, 0x3F),
    0x48: (0, 0xFFFFFFFF),
    0x50: (0, 0xFFFFFFF0),
    0x54: (0, 0xFFFFFFFF),
    0x5C: (0, 0xFFFFFFFF),
    0x64: (0, 0xFF),
}


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_values(dut):
    """Identification, build constants and reset values."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    expected = {
        0x00: 0x494E5244,
        0x04: p["DET_BANDS"] | p["LANES"] << 8 | p["BLOCK_LINES"] << 12 | p["WINDOW_BLOCKS"] << 17,
        0x08: p["PIXELS"] | p["IN_BANDS"] << 16,
        0x0C: p["SC"],
        0x10: p["REC_BASE"],
        0x14: p["LINE_MIN"],
        0x24: 0,
        0x28: 0,
        0x58: 0,
        0x60: 0,
    }
    expected.update({offset: reset for offset, (reset, _) in RW_REGS.items()})
    expected.update({0x70 + 4 * k: 0 for k in range(11)})
    for offset, value in expected.items():
        data, resp = await env.read(offset)
        assert resp == OKAY, hex(offset)
        assert data == value, f"{offset:#x}: {data:#x} != {value:#x}"
    assert int(dut.sat_level.value) == 0x3FFF
    assert int(dut.flag_thr.value) == 0xFFFF << 32
    assert int(dut.excl_thr.value) == 0xFFFF << 32
    assert int(dut.load_shift.value) == 8
    assert int(dut.enable.value) == 0 and int(dut.irq.value) == 0


@cocotb.test()
async def test_read_write_access(dut):
    """RW registers, strobes, RO and unmapped addresses, command pulses."""
    env = Env(dut)
    await env.start()
    values = {}
    for offset, (_, mask) in RW_REGS.items():
        value = random.getrandbits(32)
        assert await env.write(offset, value) == OKAY
        values[offset] = value & mask
    for offset, value in values.items():
        assert await env.read(offset) == (value, OKAY), hex(offset)

    # outputs follow the registers
    assert int(dut.enable.value) == values[0x20] & 1
    assert int(dut.host_mode.value) == values[0x20] >> 1
    assert int(dut.flag_thr.value) == values[0x38] << 32 | values[0x34]
    assert int(dut.excl_thr.value) == values[0x40] << 32 | values[0x3C]
    assert int(dut.ring_base.value) == values[0x50]
    assert int(dut.ring_size.value) == values[0x54]
    assert int(dut.ring_tail.value) == values[0x5C]
    assert int(dut.min_count.value) == values[0x48]

    # byte strobes
    assert await env.write(0x48, 0xAB00, strobe_bytes=(1, 2)) == OKAY
    expected = (values[0x48] & ~0xFF00) | 0xAB00
    assert await env.read(0x48) == (expected, OKAY)

    # read-only and unmapped
    dut.ring_head.value = 0x1234
    dut.busy_cycles.value = 77
    dut.line_period.value = 99
    for offset in (0x00, 0x04, 0x0C, 0x28, 0x58, 0x70, 0x94, 0x98, 0x100, 0x200):
        before = await env.read(offset)
        assert await env.write(offset, 0xFFFFFFFF) == SLVERR, hex(offset)
        assert await env.read(offset) == before
    assert (await env.read(0x58)) == (0x1234, OKAY)
    assert (await env.read(0x94)) == (77, OKAY)
    assert (await env.read(0x98)) == (99, OKAY)
    assert not env.requests["log"][-1][0]
    for offset in (0x18, 0x2C, 0x4C, 0x68, 0x9C, 0xFC, 0x404, 0x0800, 0x3000, 0xFFFC):
        assert await env.read(offset) == (0, SLVERR), hex(offset)
        assert await env.write(offset, 1) == SLVERR, hex(offset)

    # commands pulse once per written bit
    for bit, name in enumerate(COMMANDS):
        assert await env.write(0x24, 1 << bit) == OKAY
    assert await env.write(0x24, 0x3F) == OKAY
    await ClockCycles(dut.clk, 3)
    assert all(count == 2 for count in env.pulses.values()), env.pulses
    assert await env.read(0x24) == (0, OKAY)


@cocotb.test()
async def test_status_and_counters(dut):
    """STATUS bits, counters and a read in the cycle of an increment."""
    env = Env(dut)
    await env.start()
    for bit, name in enumerate(STATUS_BITS):
        getattr(dut, name).value = 1
        await RisingEdge(dut.clk)
        assert await env.read(0x28) == (1 << bit, OKAY), name
        getattr(dut, name).value = 0

    counts = {}
    for index, name in enumerate(COUNTERS):
        count = random.randint(1, 6)
        counts[index] = count
        for _ in range(count):
            await env.pulse(name)
    for index, count in counts.items():
        assert await env.read(0x70 + 4 * index) == (count, OKAY)

    # an increment in the cycle the read samples returns the old value
    read = cocotb.start_soon(env.read(0x70))
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_regs.rd_state_r.value) == 1:
            break
    dut.line_acc.value = 1
    await FallingEdge(dut.clk)
    dut.line_acc.value = 0
    assert await read == (counts[0], OKAY)
    assert await env.read(0x70) == (counts[0] + 1, OKAY)


@cocotb.test()
async def test_interrupts(dut):
    """IRQ_STATUS sources, W1C, enable, and set winning over a clear."""
    env = Env(dut)
    await env.start()
    sources = ("line_done", "drop_overrun", "log_uncorr", "writer_err", "pivot_fail",
               "rec_drop_uncorr", "bandmap_refused", "table_err")
    for bit, name in enumerate(sources):
        await env.pulse(name)
        await RisingEdge(dut.clk)
        assert await env.read(0x60) == (1 << bit, OKAY), name
        assert await env.write(0x60, 1 << bit) == OKAY
        assert await env.read(0x60) == (0, OKAY)

    # a level source raises its bit on the rising edge only
    dut.table_err.value = 1
    await ClockCycles(dut.clk, 3)
    assert await env.write(0x60, 0xFF) == OKAY
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x60) == (0, OKAY)
    dut.table_err.value = 0

    # the other drop sources share bits 1 and 5
    for name in ("drop_short", "drop_long", "drop_table", "rec_drop_full"):
        await env.pulse(name)
    await RisingEdge(dut.clk)
    assert await env.read(0x60) == (0x22, OKAY)

    # irq follows status and enable
    assert int(dut.irq.value) == 0
    assert await env.write(0x64, 0x20) == OKAY
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await env.write(0x60, 0x20) == OKAY
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0
    assert await env.write(0x60, 0xFF) == OKAY

    # hardware set in the cycle of the host clear leaves the bit set
    await env.pulse("pivot_fail")
    await RisingEdge(dut.clk)
    write = cocotb.start_soon(env.write(0x60, 0x10))
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_regs.wr_irq_status.value):
            break
    dut.pivot_fail.value = 1
    await FallingEdge(dut.clk)
    dut.pivot_fail.value = 0
    assert await write == OKAY
    assert await env.read(0x60) == (0x10, OKAY)


@cocotb.test()
async def test_tmr_config(dut):
    """An upset in one copy of a configuration register is outvoted and repaired."""
    env = Env(dut)
    await env.start()
    assert await env.write(0x30, 0x1234) == OKAY
    victim = dut.u_regs.u_sat_level.u_copy_0.q_r
    await FallingEdge(dut.clk)
    victim.value = 0x1234 ^ 0x00F0
    await FallingEdge(dut.clk)
    assert int(dut.sat_level.value) == 0x1234
    await ClockCycles(dut.clk, 2)
    assert int(victim.value) == 0x1234
    assert await env.read(0x30) == (0x1234, OKAY)


@cocotb.test()
async def test_windows(dut):
    """Window forwarding, offsets, refusal and timeout."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    d = p["DET_BANDS"]
    writes = [
        (0x0400, 0xFFFFFFF9, "coef", 0x0000),
        (0x1000 + 4 * 3, 0x103, "bandmap", 12),
        (0x1000 + 4 * (d - 1), 0x2FF, "bandmap", 4 * (d - 1)),
        (0x1400, 0xDEADBEEF, "mask", 0),
        (0x1400 + 4 * (p["MASK_WORDS"] - 1), 0xF, "mask", 4 * (p["MASK_WORDS"] - 1)),
        (0x4000 + 4 * 5, 0x00123456, "coef", 0x4014),
        (0x8000 + 4 * (p["TRI"] - 1), 0x00ABCDEF, "coef", 0x8000 + 4 * (p["TRI"] - 1)),
    ]
    for addr, value, unit, offset in writes:
        assert await env.write(addr, value) == OKAY, hex(addr)
        assert env.requests[unit][-1] == (1, offset, value), hex(addr)
    total = sum(len(v) for v in env.requests.values())
    assert total == len(writes)

    reads = [
        (0x0400, "coef", 0x0000),
        (0x1000 + 4 * 3, "bandmap", 12),
        (0x1400, "mask", 0),
        (0x2000 + 0x3FC, "diag", 0x3FC),
        (0x0100, "log", 0x000),
        (0x0240 + 8 * 15 + 4, "log", 0x240 + 8 * 15 + 4 - 0x100),
    ]
    for addr, unit, offset in reads:
        expected = env.data[unit].get(offset, 0x5A000000 | offset)
        assert await env.read(addr) == (expected, OKAY), hex(addr)
        assert env.requests[unit][-1][:2] == (0, offset), hex(addr)

    # out of range, write-only and read-only windows
    total = sum(len(v) for v in env.requests.values())
    assert await env.write(0x1000 + 4 * d, 1) == SLVERR
    assert await env.write(0x1400 + 4 * p["MASK_WORDS"], 1) == SLVERR
    assert await env.write(0x4000 + 4 * d, 1) == SLVERR
    assert await env.write(0x8000 + 4 * p["TRI"], 1) == SLVERR
    assert await env.read(0x4000) == (0, OKAY)
    assert await env.read(0x8000) == (0, OKAY)
    assert await env.write(0x0100, 1) == SLVERR
    assert sum(len(v) for v in env.requests.values()) == total

    # the ring diagnostic window takes writes (DIAG_SEL)
    assert await env.write(0x2100, 0x00050002) == OKAY
    assert env.requests["diag"][-1] == (1, 0x100, 0x00050002)

    # refusal
    env.refuse["mask"] = True
    assert await env.write(0x1404, 5) == SLVERR
    assert await env.read(0x1404) == (0, SLVERR)
    env.refuse["mask"] = False

    # timeout
    env.delay["diag"] = None
    start = env.cycle
    assert await env.read(0x2010) == (0, SLVERR)
    elapsed = env.cycle - start
    assert TIMEOUT <= elapsed <= TIMEOUT + 8, elapsed
    env.delay["diag"] = 3
    assert (await env.read(0x2010))[1] == OKAY

    # a read and a write to windows at the same time both complete
    env.delay["bandmap"] = 10
    write = cocotb.start_soon(env.write(0x1008, 0x77))
    read = cocotb.start_soon(env.read(0x1400))
    assert await write == OKAY
    assert await read == (env.data["mask"][0], OKAY)
    assert env.data["bandmap"][8] == 0x77


@cocotb.test()
async def test_access_after_reset(dut):
    """Nothing is accepted in reset; an access in the first cycle after it completes."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in STATUS_BITS + PULSES:
        getattr(dut, name).value = 0
    for name in WINDOWS:
        getattr(dut, f"{name}_ack").value = 0
        getattr(dut, f"{name}_err").value = 0
        getattr(dut, f"{name}_rdata").value = 0
    dut.s_axil_araddr.value = 0x30
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awvalid.value = 1
    dut.s_axil_awaddr.value = 0x44
    dut.s_axil_wvalid.value = 1
    dut.s_axil_wdata.value = 0x15
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_bready.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.s_axil_arready.value) == 0
        assert int(dut.s_axil_awready.value) == 0
        assert int(dut.s_axil_wready.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    got_read = got_write = False
    fired = {}
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_rvalid.value) and not got_read:
            assert int(dut.s_axil_rdata.value) == 0x3FFF
            assert int(dut.s_axil_rresp.value) == 0
            got_read = True
        if int(dut.s_axil_bvalid.value) and not got_write:
            assert int(dut.s_axil_bresp.value) == 0
            got_write = True
        await FallingEdge(dut.clk)
        for channel in ("ar", "aw", "w"):
            valid = getattr(dut, f"s_axil_{channel}valid")
            if fired.get(channel):
                valid.value = 0
            fired[channel] = int(valid.value) and int(getattr(dut, f"s_axil_{channel}ready").value)
    assert got_read and got_write
    assert int(dut.load_shift.value) == 0x15
