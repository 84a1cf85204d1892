# ============================================================================
# test_regs.py : register file unit tests
# ============================================================================

import os
import random
import re
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import rxd_model as rm  # noqa: E402

TIMEOUT = 64
WINDOWS = ("bandmap", "mask", "coef", "diag", "log")
STATUS_BITS = ("ready", "bandmap_busy", "mask_busy", "bandmap_refused", "table_err", "writer_err",
               "writer_wait", "active_valid", "active_host", "active_bank", "pending", "stale",
               "upload_open", "fact_running")
COUNTERS = {  # event: offset
    "line_acc":        0x70,
    "drop_short":      0x74,
    "drop_long":       0x78,
    "drop_overrun":    0x7C,
    "drop_table":      0x80,
    "rec_drop_full":   0x84,
    "rec_drop_uncorr": 0x88,
    "rec_written":     0x8C,
    "pivot_fail":      0x90,
    "fact_abort":      0x9C,
    "low_count":       0xA0,
    "fact_run_done":   0xA4,
    "range_fail":      0xA8,
    "discard":         0xAC,
    "stop":            0xB0,
    "abandon":         0xB4,
    "fact_start":      0xB8,
}
ALSO_COUNTS = {"range_fail": 0x90}  # a range failure is counted in PIVOT_FAILS too
# Run outcomes reach the register file as one code a cycle, as FACT_STATUS.OUTCOME
OUTCOME_CODES = {"fact_run_done": 1, "low_count": 2, "pivot_fail": 3, "range_fail": 4,
                 "fact_abort": 5, "discard": 6, "stop": 7, "abandon": 8}
COMMANDS = ("stats_restart", "bandmap_commit", "mask_commit", "upload_done", "writer_clear",
            "log_clear")
PIN_COUNTERS = tuple(name for name in COUNTERS if name not in OUTCOME_CODES)
PULSES = PIN_COUNTERS + ("line_done", "log_uncorr", "bandmap_refuse")
REG_FACT_STATUS = 0xBC

REG_BUILD2     = 0x18
REG_CTRL       = 0x20
REG_STATUS     = 0x28
REG_IRQ_STATUS = 0x60
REG_IRQ_ENABLE = 0x64
ST_FACT_RUN    = 1 << 13
ST_LOW_COUNT   = 1 << 14
IRQ_PIVOT      = 1 << 4
IRQ_LOW_COUNT  = 1 << 8
IRQ_ALL        = 0x1FF
HANDSHAKE_LIMIT = 20

MAX_SEGMENTS    = 8
REG_UPLOAD_SEG  = 0x404
REG_SEG_STATUS  = 0x500
CTRL_SEGMENTED  = 1 << 2
ST_SEGMENTED    = 1 << 15
SEG_FLAGS       = ("valid", "host", "stale", "pending", "bank", "filled")  # SEG_STATUS bits 0 to 5
SEG_INPUTS      = tuple(f"seg_{name}" for name in SEG_FLAGS) + ("seg_live",)
DIAG_SEL        = 0x2100
MF_INPUTS       = ("line_first", "sig_ack", "sig_err", "sig_rdata", "sig_pending", "sig_gen",
                   "sig_table_err", "seg_targets", "seg_gen", "tgt_disabled", "tgt_low_q",
                   "tgt_range", "tgt_sig_uncorr")
CTRL_DETECT     = 3  # CTRL bits 4:3 when TARGETS > 0
HEADER          = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "sw",
                               "ino_rxd_regs.h")


# ============================================================================
# Build constants, from the model
# ============================================================================
def build(dut):
    p = {name: int(getattr(dut, name).value) for name in
         ("PIXELS", "IN_BANDS", "DET_BANDS", "LANES", "BLOCK_LINES", "WINDOW_BLOCKS",
          "SEGMENTS", "TARGETS")}
    b = rm.Build(pixels=p["PIXELS"], in_bands=p["IN_BANDS"], det_bands=p["DET_BANDS"],
                 lanes=p["LANES"], block_lines=p["BLOCK_LINES"],
                 window_blocks=p["WINDOW_BLOCKS"])
    p.update(TRI=b.tri, SC=b.slot_cycles, REC_BASE=b.rec_base, LINE_MIN=b.line_min,
             MASK_WORDS=rm.ceil_div(b.pixels, 32),
             RUNS_PER_LINE=b.line_min // b.factor_cycles)
    p["BUILD2"] = p["SEGMENTS"] | p["RUNS_PER_LINE"] << 4 | p["TARGETS"] << 8
    return p


def ctrl_mask(p):
    """Bits of CTRL that a build stores: DETECT only with targets."""
    return 0x1F if p["TARGETS"] else 0x7


def ctrl_refused(p, value):
    """A CTRL write that holds the reserved DETECT value 3 is refused."""
    return p["TARGETS"] > 0 and (value >> CTRL_DETECT) & 0x3 == 3


def rw_value(p, offset, value):
    """A random RW value that the register takes, DETECT 3 turned into 2."""
    if offset == REG_CTRL and ctrl_refused(p, value):
        value &= ~(1 << (CTRL_DETECT + 0))
    return value


# ============================================================================
# Environment
# ============================================================================
class Env:
    def __init__(self, dut, master=True):
        self.dut = dut
        self.master = master
        self.axil = None
        self.requests = {name: [] for name in WINDOWS}
        self.delay = {name: 3 for name in WINDOWS}
        self.refuse = {name: False for name in WINDOWS}
        self.data = {name: {} for name in WINDOWS}
        self.pulses = {name: 0 for name in COMMANDS}
        self.cycle = 0

    def power_up(self):
        """Clock running, reset asserted, every input idle."""
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in (STATUS_BITS + PULSES + SEG_INPUTS
                     + ("mode", "fact_outcome", "fact_cause", "fact_seg") + MF_INPUTS):
            getattr(dut, name).value = 0
        for name in ("line_period", "busy_cycles", "ring_head"):
            getattr(dut, name).value = 0
        for name in WINDOWS:
            getattr(dut, f"{name}_ack").value = 0
            getattr(dut, f"{name}_err").value = 0
            getattr(dut, f"{name}_rdata").value = 0
        for channel in ("ar", "aw", "w"):
            getattr(dut, f"s_axil_{channel}valid").value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_awprot.value = 0
        dut.checks_off.value = 0
        dut.s_axil_rready.value = 1
        dut.s_axil_bready.value = 1
        if self.master:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                      reset_active_level=False)

    async def start(self, hold_reset=5):
        dut = self.dut
        self.power_up()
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
        if self.axil is None:
            assert strobe_bytes is None
            return (await self.raw_write(addr, value))[0]
        if strobe_bytes is None:
            result = await self.axil.write(addr, value.to_bytes(4, "little"))
        else:
            lo, hi = strobe_bytes
            result = await self.axil.write(addr + lo, value.to_bytes(4, "little")[lo:hi])
        return result.resp

    async def read(self, addr):
        if self.axil is None:
            data, resp, _ = await self.raw_read(addr)
            return data, resp
        result = await self.axil.read(addr, 4)
        return int.from_bytes(result.data, "little"), result.resp

    # ------------------------------------------------------------------------
    # Pin-level accesses, for tests that hold the port across a reset
    # ------------------------------------------------------------------------
    async def handshake(self, channels):
        """Holds each valid until the edge that takes it; returns that edge's number."""
        dut = self.dut
        taken = {}
        edge = 0
        while len(taken) < len(channels):
            ready = [c for c in channels
                     if c not in taken and int(getattr(dut, f"s_axil_{c}ready").value)]
            await RisingEdge(dut.clk)
            edge += 1
            for channel in ready:
                taken[channel] = edge
            await FallingEdge(dut.clk)
            for channel in ready:
                getattr(dut, f"s_axil_{channel}valid").value = 0
            assert edge < HANDSHAKE_LIMIT, f"{channels} not taken, ready never seen"
        return taken

    async def response(self, channel):
        dut = self.dut
        for _ in range(HANDSHAKE_LIMIT + 2 * TIMEOUT):
            if int(getattr(dut, f"s_axil_{channel}valid").value):
                break
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"no {channel} response")
        if channel == "r":
            payload = int(dut.s_axil_rdata.value), AxiResp(int(dut.s_axil_rresp.value))
        else:
            payload = AxiResp(int(dut.s_axil_bresp.value))
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        return payload

    def drive_read(self, addr):
        self.dut.s_axil_araddr.value = addr
        self.dut.s_axil_arvalid.value = 1

    def drive_write(self, addr, value):
        dut = self.dut
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1

    async def raw_read(self, addr, driven=False):
        """Read with ready held high; starts and ends on a falling edge."""
        if not driven:
            await FallingEdge(self.dut.clk)
            self.drive_read(addr)
        taken = await self.handshake(("ar",))
        data, resp = await self.response("r")
        return data, resp, taken["ar"]

    async def raw_write(self, addr, value, driven=False):
        if not driven:
            await FallingEdge(self.dut.clk)
            self.drive_write(addr, value)
        taken = await self.handshake(("aw", "w"))
        resp = await self.response("b")
        return resp, max(taken.values())

    async def reset_with_access(self, read_addr, write_addr, value, cycles=4):
        """Reset with a read and a write held on the port, then release it.

        Edge 1 samples the release and leaves the reset state, so an access in
        the first cycle after reset is taken at edge 2 at the latest.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_read(read_addr)
        self.drive_write(write_addr, value)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            high = [name for name in ("arready", "awready", "wready", "rvalid", "bvalid")
                    if int(getattr(dut, f"s_axil_{name}").value)]
            assert not high, f"high in reset: {high}"
            assert int(dut.irq.value) == 0, "irq high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        read = cocotb.start_soon(self.raw_read(read_addr, driven=True))
        write = cocotb.start_soon(self.raw_write(write_addr, value, driven=True))
        return await read, await write

    def set_event(self, name, high, cause=0):
        """Drives an event pin, or the outcome code and cause of a run outcome."""
        dut = self.dut
        if name in OUTCOME_CODES:
            dut.fact_outcome.value = OUTCOME_CODES[name] if high else 0
            dut.fact_cause.value = cause if high else 0
        else:
            getattr(dut, name).value = int(high)

    async def pulse(self, name, cause=0):
        await FallingEdge(self.dut.clk)
        self.set_event(name, True, cause)
        await FallingEdge(self.dut.clk)
        self.set_event(name, False)


OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR

RW_REGS = {  # offset: (reset, mask)
    0x20: (0, 0x7),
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
    0x64: (0, IRQ_ALL),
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
    expected.update({offset: 0 for offset in COUNTERS.values()})
    expected.update({0x94: 0, 0x98: 0, REG_FACT_STATUS: 0})
    expected.update({REG_BUILD2: p["BUILD2"], REG_UPLOAD_SEG: 0})
    expected.update({REG_SEG_STATUS + 4 * g: 0 for g in range(p["SEGMENTS"])})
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
    p = build(dut)
    values = {}
    for offset, (_, mask) in RW_REGS.items():
        if offset == REG_CTRL:
            mask = ctrl_mask(p)
        value = rw_value(p, offset, random.getrandbits(32))
        assert await env.write(offset, value) == OKAY
        values[offset] = value & mask
    for offset, value in values.items():
        assert await env.read(offset) == (value, OKAY), hex(offset)

    # outputs follow the registers
    assert int(dut.enable.value) == values[0x20] & 1
    assert int(dut.host_mode.value) == (values[0x20] >> 1) & 1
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
    for offset in (0x00, 0x04, 0x0C, 0x28, 0x58, 0x70, 0x94, 0x98, 0x9C, 0xA0, 0xA4, 0xA8,
                   0xB8, REG_FACT_STATUS, 0x100, 0x200, REG_BUILD2, REG_SEG_STATUS):
        before = await env.read(offset)
        assert await env.write(offset, 0xFFFFFFFF) == SLVERR, hex(offset)
        assert await env.read(offset) == before
    assert (await env.read(0x58)) == (0x1234, OKAY)
    assert (await env.read(0x94)) == (77, OKAY)
    assert (await env.read(0x98)) == (99, OKAY)
    assert not env.requests["log"][-1][0]
    for offset in (0x1C, 0x2C, 0x4C, 0x68, 0xC0, 0xFC, 0x408, 0x4FC, 0x520, 0x0800, 0x2600,
                   0x3000, 0xFFFC):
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
        assert await env.read(REG_STATUS) == (1 << bit, OKAY), name
        getattr(dut, name).value = 0
    await RisingEdge(dut.clk)
    assert await env.read(REG_STATUS) == (0, OKAY)

    # distinct counts, so a swapped or shared counter shows
    counts = dict(zip(COUNTERS, random.sample(range(1, 40), len(COUNTERS))))
    for name, count in counts.items():
        for _ in range(count):
            await env.pulse(name)

    def expected(name):
        return counts[name] + sum(counts[other] for other, offset in ALSO_COUNTS.items()
                                  if offset == COUNTERS[name])

    for name in counts:
        assert await env.read(COUNTERS[name]) == (expected(name), OKAY), name

    # every counter takes its own event when all arrive together, with one
    # run outcome, since the engine gives one at a time
    together = PIN_COUNTERS + ("fact_abort",)
    await FallingEdge(dut.clk)
    for name in together:
        env.set_event(name, True)
    await ClockCycles(dut.clk, 3, rising=False)
    for name in together:
        env.set_event(name, False)
    for name in together:
        counts[name] += 3
    for name in counts:
        assert await env.read(COUNTERS[name]) == (expected(name), OKAY), name

    # counters are read-only
    for name, offset in COUNTERS.items():
        for value in (0, 0xFFFFFFFF):
            assert await env.write(offset, value) == SLVERR, name
        assert await env.read(offset) == (expected(name), OKAY), name

    # an increment in the cycle the read samples returns the old value
    for name in ("line_acc", "fact_run_done", "discard", "fact_start"):
        read = cocotb.start_soon(env.read(COUNTERS[name]))
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_regs.u_status.rd_state_r.value) == 1:
                break
        env.set_event(name, True, cause=1)
        await FallingEdge(dut.clk)
        env.set_event(name, False)
        assert await read == (counts[name], OKAY), name
        counts[name] += 1
        assert await env.read(COUNTERS[name]) == (counts[name], OKAY), name


@cocotb.test()
async def test_low_count_status(dut):
    """FACT_RUN follows its input; LOW_COUNT holds from a low count to the next run start."""
    env = Env(dut)
    await env.start()

    async def status():
        await RisingEdge(dut.clk)
        data, resp = await env.read(REG_STATUS)
        assert resp == OKAY
        return data

    # run in progress, then ended on a low count
    await env.pulse("fact_start")
    dut.fact_running.value = 1
    assert await status() == ST_FACT_RUN
    await FallingEdge(dut.clk)
    dut.fact_running.value = 0
    await env.pulse("low_count")
    assert await status() == ST_LOW_COUNT

    # nothing but a run start clears it
    await ClockCycles(dut.clk, 10)
    for name in ("fact_abort", "fact_run_done", "pivot_fail", "line_done", "log_uncorr"):
        await env.pulse(name)
    assert await env.write(0x24, 0x3F) == OKAY
    assert await env.write(REG_IRQ_STATUS, IRQ_ALL) == OKAY
    dut.fact_running.value = 1
    assert await status() == ST_FACT_RUN | ST_LOW_COUNT
    dut.fact_running.value = 0
    assert await status() == ST_LOW_COUNT

    # the next run start clears it
    await FallingEdge(dut.clk)
    dut.fact_start.value = 1
    dut.fact_running.value = 1
    await FallingEdge(dut.clk)
    dut.fact_start.value = 0
    assert await status() == ST_FACT_RUN
    dut.fact_running.value = 0
    assert await status() == 0

    # a run that ends normally leaves it clear
    await env.pulse("fact_start")
    await env.pulse("fact_run_done")
    assert await status() == 0

    # a second low count sets it again
    await env.pulse("fact_start")
    await env.pulse("low_count")
    assert await status() == ST_LOW_COUNT


@cocotb.test()
async def test_fact_outcomes(dut):
    """FACT_STATUS, the outcome counters and their interrupts and status for each outcome."""
    env = Env(dut)
    await env.start()
    assert await env.read(REG_FACT_STATUS) == (0, OKAY)
    irq_of = {"pivot_fail": IRQ_PIVOT, "range_fail": IRQ_PIVOT, "low_count": IRQ_LOW_COUNT}
    counts = {name: 0 for name in COUNTERS}
    order = list(OUTCOME_CODES) * 2
    random.shuffle(order)
    for name in order:
        cause = random.randrange(1, 8)
        await env.pulse(name, cause)
        counts[name] += 1
        await RisingEdge(dut.clk)
        field = cause if name == "discard" else 0
        assert await env.read(REG_FACT_STATUS) == (OUTCOME_CODES[name] | field << 4, OKAY), name
        assert await env.read(0x60) == (irq_of.get(name, 0), OKAY), name
        status = (await env.read(REG_STATUS))[0]
        assert bool(status & ST_LOW_COUNT) == (name == "low_count"), f"{name} {status:#x}"
        assert await env.write(0x60, IRQ_ALL) == OKAY

        # a run start clears LOW_COUNT and keeps the last outcome
        await env.pulse("fact_start")
        counts["fact_start"] += 1
        assert await env.read(REG_FACT_STATUS) == (OUTCOME_CODES[name] | field << 4, OKAY), name
        assert not (await env.read(REG_STATUS))[0] & ST_LOW_COUNT, name

    for name in COUNTERS:
        expected = counts[name] + sum(counts[o] for o, off in ALSO_COUNTS.items()
                                      if off == COUNTERS[name])
        assert await env.read(COUNTERS[name]) == (expected, OKAY), name

    # an outcome in the cycle of a run start: both count, LOW_COUNT is set
    await FallingEdge(dut.clk)
    env.set_event("low_count", True)
    dut.fact_start.value = 1
    await FallingEdge(dut.clk)
    env.set_event("low_count", False)
    dut.fact_start.value = 0
    assert await env.read(COUNTERS["low_count"]) == (counts["low_count"] + 1, OKAY)
    assert await env.read(COUNTERS["fact_start"]) == (counts["fact_start"] + 1, OKAY)
    assert await env.read(REG_FACT_STATUS) == (OUTCOME_CODES["low_count"], OKAY)
    assert (await env.read(REG_STATUS))[0] & ST_LOW_COUNT

    # a cause without an outcome changes nothing
    await FallingEdge(dut.clk)
    dut.fact_cause.value = 7
    await FallingEdge(dut.clk)
    dut.fact_cause.value = 0
    assert await env.read(REG_FACT_STATUS) == (OUTCOME_CODES["low_count"], OKAY)


@cocotb.test()
async def test_interrupts(dut):
    """IRQ_STATUS sources, W1C, enable, and set winning over a clear."""
    env = Env(dut)
    await env.start()
    sources = ("line_done", "drop_overrun", "log_uncorr", "writer_err", "pivot_fail",
               "rec_drop_uncorr", "bandmap_refuse", "table_err", "low_count")
    for bit, name in enumerate(sources):
        await env.pulse(name)
        await RisingEdge(dut.clk)
        assert await env.read(0x60) == (1 << bit, OKAY), name
        assert await env.write(0x60, 1 << bit) == OKAY
        assert await env.read(0x60) == (0, OKAY)

    # run start, end and progress raise nothing
    await env.pulse("fact_start")
    await env.pulse("fact_run_done")
    dut.fact_running.value = 1
    await ClockCycles(dut.clk, 3)
    dut.fact_running.value = 0
    await RisingEdge(dut.clk)
    assert await env.read(0x60) == (0, OKAY)

    # every refusal raises its bit, also while the refused status holds
    dut.bandmap_refused.value = 1
    for _ in range(2):
        await env.pulse("bandmap_refuse")
        await RisingEdge(dut.clk)
        assert await env.read(0x60) == (1 << 6, OKAY)
        assert await env.write(0x60, 1 << 6) == OKAY
    dut.bandmap_refused.value = 0

    # a level source raises its bit on the rising edge only
    dut.table_err.value = 1
    await ClockCycles(dut.clk, 3)
    assert await env.write(0x60, IRQ_ALL) == OKAY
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
    assert await env.write(0x60, IRQ_ALL) == OKAY

    # LOW_COUNT raises irq through its own enable bit only
    assert await env.write(REG_IRQ_ENABLE, IRQ_ALL & ~IRQ_LOW_COUNT) == OKAY
    await env.pulse("low_count")
    await ClockCycles(dut.clk, 3)
    assert await env.read(0x60) == (IRQ_LOW_COUNT, OKAY)
    assert int(dut.irq.value) == 0
    assert await env.write(REG_IRQ_ENABLE, IRQ_LOW_COUNT) == OKAY
    assert await env.read(REG_IRQ_ENABLE) == (IRQ_LOW_COUNT, OKAY)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await env.write(0x60, IRQ_ALL & ~IRQ_LOW_COUNT) == OKAY
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await env.write(0x60, IRQ_LOW_COUNT) == OKAY
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 0
    assert await env.read(0x60) == (0, OKAY)
    assert await env.write(REG_IRQ_ENABLE, 0) == OKAY

    # hardware set in the cycle of the host clear leaves the bit set
    for name, bit in (("pivot_fail", IRQ_PIVOT), ("low_count", IRQ_LOW_COUNT)):
        await env.pulse(name)
        await RisingEdge(dut.clk)
        write = cocotb.start_soon(env.write(0x60, bit))
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_regs.u_config.wr_irq_status.value):
                break
        env.set_event(name, True)
        await FallingEdge(dut.clk)
        env.set_event(name, False)
        assert await write == OKAY
        assert await env.read(0x60) == (bit, OKAY), name
        assert await env.write(0x60, bit) == OKAY


@cocotb.test()
async def test_tmr_config(dut):
    """An upset in one copy of a configuration register is outvoted and repaired."""
    env = Env(dut)
    await env.start()
    assert await env.write(0x30, 0x1234) == OKAY
    victim = dut.u_regs.u_config.u_sat_level.u_copy_0.q_r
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
        (0x2000 + 0x5FC, "diag", 0x5FC),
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
    """Nothing is accepted in reset; an access in the first cycle after it is answered."""
    env = Env(dut, master=False)
    env.power_up()
    (data, rresp, read_edge), (bresp, write_edge) = await env.reset_with_access(0x30, 0x44, 0x15)
    dut._log.info("read taken at edge %d, write at edge %d", read_edge, write_edge)
    assert (data, rresp) == (0x3FFF, OKAY)
    assert bresp == OKAY
    assert read_edge <= 2 and write_edge <= 2, (read_edge, write_edge)
    assert int(dut.load_shift.value) == 0x15


@cocotb.test()
async def test_reset_mid_run(dut):
    """A reset clears the engine status, counters and interrupts; the first access is answered."""
    env = Env(dut, master=False)
    await env.start()
    for name in COUNTERS:
        await env.pulse(name, cause=2)
    await env.pulse("fact_start")
    await env.pulse("low_count")
    dut.fact_running.value = 1
    assert await env.write(REG_IRQ_ENABLE, IRQ_ALL) == OKAY
    await RisingEdge(dut.clk)
    assert await env.read(REG_STATUS) == (ST_FACT_RUN | ST_LOW_COUNT, OKAY)
    assert await env.read(COUNTERS["low_count"]) == (2, OKAY)
    assert (await env.read(REG_IRQ_STATUS))[0] & IRQ_LOW_COUNT
    assert int(dut.irq.value) == 1

    # the engine stops with the reset
    await FallingEdge(dut.clk)
    dut.fact_running.value = 0
    reg_low = COUNTERS["low_count"]
    (data, rresp, read_edge), (bresp, write_edge) = await env.reset_with_access(
        reg_low, REG_IRQ_ENABLE, IRQ_LOW_COUNT)
    dut._log.info("read taken at edge %d, write at edge %d", read_edge, write_edge)
    assert (data, rresp) == (0, OKAY)
    assert bresp == OKAY
    assert read_edge <= 2 and write_edge <= 2, (read_edge, write_edge)

    assert await env.read(REG_STATUS) == (0, OKAY)
    assert await env.read(REG_IRQ_STATUS) == (0, OKAY)
    assert await env.read(REG_IRQ_ENABLE) == (IRQ_LOW_COUNT, OKAY)
    for name, offset in COUNTERS.items():
        assert await env.read(offset) == (0, OKAY), name
    assert await env.read(REG_FACT_STATUS) == (0, OKAY)
    assert int(dut.irq.value) == 0

    # engine status and interrupt work again
    await env.pulse("low_count")
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1
    assert await env.read(REG_STATUS) == (ST_LOW_COUNT, OKAY)
    assert await env.read(reg_low) == (1, OKAY)


# ============================================================================
# Segmented statistics
# ============================================================================
def seg_word(fields, outcome=0):
    """SEG_STATUS value of one segment from its input bits and last outcome."""
    word = sum(fields[name] << bit for bit, name in enumerate(SEG_FLAGS))
    return word | fields["live"] << 8 | outcome << 12


def drive_segments(dut, fields):
    """Drives the per-segment inputs from a list of MAX_SEGMENTS field dicts."""
    for name in SEG_FLAGS:
        getattr(dut, f"seg_{name}").value = sum(f[name] << g for g, f in enumerate(fields))
    dut.seg_live.value = sum(f["live"] << 4 * g for g, f in enumerate(fields))


def random_segments():
    return [dict({name: random.getrandbits(1) for name in SEG_FLAGS},
                 live=random.getrandbits(4)) for _ in range(MAX_SEGMENTS)]


async def check_seg_status(env, fields, outcomes):
    segments = build(env.dut)["SEGMENTS"]
    for g in range(MAX_SEGMENTS):
        data = await env.read(REG_SEG_STATUS + 4 * g)
        if g < segments:
            assert data == (seg_word(fields[g], outcomes[g]), OKAY), f"segment {g}"
        else:
            assert data == (0, SLVERR), f"segment {g}"


@cocotb.test()
async def test_build2(dut):
    """BUILD2 gives SEGMENTS and the run slots of a line, and is read-only."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    value = p["BUILD2"]
    dut._log.info("SEGMENTS %d, RUNS_PER_LINE %d, TARGETS %d", p["SEGMENTS"],
                  p["RUNS_PER_LINE"], p["TARGETS"])
    assert await env.read(REG_BUILD2) == (value, OKAY)
    assert await env.write(REG_BUILD2, 0xFFFFFFFF) == SLVERR
    assert await env.read(REG_BUILD2) == (value, OKAY)


@cocotb.test()
async def test_ctrl_segmented(dut):
    """CTRL.SEGMENTED reaches its output, takes byte strobes and outvotes an upset copy."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    assert int(dut.segmented.value) == 0
    for value in (CTRL_SEGMENTED, CTRL_SEGMENTED | 1, 0x3, 0x0, 0xFFFFFFFF, 0xFFFFFFFB):
        value = rw_value(p, REG_CTRL, value)
        assert await env.write(REG_CTRL, value) == OKAY
        assert await env.read(REG_CTRL) == (value & ctrl_mask(p), OKAY), hex(value)
        assert int(dut.segmented.value) == (value >> 2) & 1
        assert int(dut.enable.value) == value & 1
        assert int(dut.host_mode.value) == (value >> 1) & 1

    # a write without byte 0 keeps the field
    assert await env.write(REG_CTRL, CTRL_SEGMENTED) == OKAY
    assert await env.write(REG_CTRL, 0, strobe_bytes=(1, 2)) == OKAY
    assert await env.read(REG_CTRL) == (CTRL_SEGMENTED, OKAY)

    # the bit does not move the mode in force, which comes from the sequencer
    assert await env.read(REG_STATUS) == (0, OKAY)

    # one upset copy of the bit is outvoted and repaired
    victim = dut.u_regs.u_config.u_ctrl.u_copy_1.q_r
    await FallingEdge(dut.clk)
    victim.value = int(victim.value) ^ CTRL_SEGMENTED
    await FallingEdge(dut.clk)
    assert int(dut.segmented.value) == 1
    await ClockCycles(dut.clk, 2)
    assert int(victim.value) == CTRL_SEGMENTED
    assert await env.read(REG_CTRL) == (CTRL_SEGMENTED, OKAY)


@cocotb.test()
async def test_upload_seg(dut):
    """UPLOAD_SEG takes a segment below SEGMENTS and holds while an upload is open."""
    env = Env(dut)
    await env.start()
    segments = build(dut)["SEGMENTS"]
    assert await env.read(REG_UPLOAD_SEG) == (0, OKAY)
    assert int(dut.upload_seg.value) == 0

    # every segment of the build, in a shuffled order
    order = list(range(segments)) * 2
    random.shuffle(order)
    for g in order:
        assert await env.write(REG_UPLOAD_SEG, g) == OKAY, g
        assert await env.read(REG_UPLOAD_SEG) == (g, OKAY), g
        assert int(dut.upload_seg.value) == g

    # values from SEGMENTS up, high bits included, are refused
    held = segments - 1
    assert await env.write(REG_UPLOAD_SEG, held) == OKAY
    for value in list(range(segments, MAX_SEGMENTS + 1)) + [0x10, 0x100, 0x80000000,
                                                            0xFFFFFFF8 | held]:
        assert await env.write(REG_UPLOAD_SEG, value) == SLVERR, hex(value)
        assert await env.read(REG_UPLOAD_SEG) == (held, OKAY), hex(value)
        assert int(dut.upload_seg.value) == held

    # byte strobes merge with the held value before the check
    assert await env.write(REG_UPLOAD_SEG, 0x0100, strobe_bytes=(1, 2)) == SLVERR
    assert await env.write(REG_UPLOAD_SEG, 0, strobe_bytes=(1, 2)) == OKAY
    assert await env.read(REG_UPLOAD_SEG) == (held, OKAY)

    # while an upload is open only the held value is taken
    dut.upload_open.value = 1
    for g in range(segments):
        resp = await env.write(REG_UPLOAD_SEG, g)
        assert resp == (OKAY if g == held else SLVERR), g
        assert await env.read(REG_UPLOAD_SEG) == (held, OKAY), g
    assert await env.write(REG_UPLOAD_SEG, MAX_SEGMENTS) == SLVERR
    assert int(dut.upload_seg.value) == held

    # after the upload ends the register takes a new segment again
    dut.upload_open.value = 0
    assert await env.write(REG_UPLOAD_SEG, 0) == OKAY
    assert await env.read(REG_UPLOAD_SEG) == (0, OKAY)

    # a refusal reaches no window and pulses no command
    total = sum(len(v) for v in env.requests.values())
    pulses = dict(env.pulses)
    assert await env.write(REG_UPLOAD_SEG, MAX_SEGMENTS) == SLVERR
    assert sum(len(v) for v in env.requests.values()) == total
    assert env.pulses == pulses

    # one upset copy is outvoted and repaired
    if segments > 1:
        assert await env.write(REG_UPLOAD_SEG, 1) == OKAY
        victim = dut.u_regs.u_config.u_upload_seg.u_copy_2.q_r
        await FallingEdge(dut.clk)
        victim.value = 0
        await FallingEdge(dut.clk)
        assert int(dut.upload_seg.value) == 1
        await ClockCycles(dut.clk, 2)
        assert int(victim.value) == 1


@cocotb.test()
async def test_upload_open_edge(dut):
    """An upload that opens or closes next to the write's decode cycle."""
    env = Env(dut)
    await env.start()
    segments = build(dut)["SEGMENTS"]
    if segments == 1:
        # nothing else to write: a different value is always out of range
        dut.upload_open.value = 1
        assert await env.write(REG_UPLOAD_SEG, 0) == OKAY
        assert await env.write(REG_UPLOAD_SEG, 1) == SLVERR
        return
    for open_at_decode in (1, 0):
        dut.upload_open.value = 0
        assert await env.write(REG_UPLOAD_SEG, 0) == OKAY
        dut.upload_open.value = 1 - open_at_decode
        write = cocotb.start_soon(env.write(REG_UPLOAD_SEG, 1))
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_regs.u_config.wr_state_r.value) == 1:
                break
        # the decode cycle samples upload_open
        dut.upload_open.value = open_at_decode
        await FallingEdge(dut.clk)
        dut.upload_open.value = 1 - open_at_decode
        resp = await write
        dut.upload_open.value = 0
        held = 0 if open_at_decode else 1
        assert resp == (SLVERR if open_at_decode else OKAY), open_at_decode
        assert await env.read(REG_UPLOAD_SEG) == (held, OKAY), open_at_decode


@cocotb.test()
async def test_short_reset_with_upload_open(dut):
    """Resets of one and two cycles clear UPLOAD_SEG while an upload is open."""
    env = Env(dut, master=False)
    await env.start()
    top = build(dut)["SEGMENTS"] - 1
    for cycles in (1, 2):
        assert await env.write(REG_UPLOAD_SEG, top) == OKAY
        dut.upload_open.value = 1
        await ClockCycles(dut.clk, 3)

        # the bank's upload flag falls with the reset, one edge late
        reset = cocotb.start_soon(env.reset_with_access(REG_UPLOAD_SEG, REG_UPLOAD_SEG, 0, cycles))
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.upload_open.value = 0
        (data, rresp, _), (bresp, _) = await reset
        assert (data, rresp) == (0, OKAY), cycles
        assert bresp == OKAY, cycles
        assert int(dut.upload_seg.value) == 0, cycles


@cocotb.test()
async def test_mode_status(dut):
    """STATUS.SEGMENTED follows the mode in force, not CTRL."""
    env = Env(dut)
    await env.start()
    for mode, ctrl in ((1, 0), (1, CTRL_SEGMENTED), (0, CTRL_SEGMENTED), (0, 0)):
        assert await env.write(REG_CTRL, ctrl) == OKAY
        dut.mode.value = mode
        await RisingEdge(dut.clk)
        assert await env.read(REG_STATUS) == (ST_SEGMENTED * mode, OKAY), (mode, ctrl)

    # the other bits keep their places beside it
    dut.mode.value = 1
    for bit, name in enumerate(STATUS_BITS):
        getattr(dut, name).value = 1
        await RisingEdge(dut.clk)
        assert await env.read(REG_STATUS) == (ST_SEGMENTED | 1 << bit, OKAY), name
        getattr(dut, name).value = 0
    dut.mode.value = 0


@cocotb.test()
async def test_seg_status(dut):
    """SEG_STATUS_g fields for every segment, unmapped words and read-only access."""
    env = Env(dut)
    await env.start()
    segments = build(dut)["SEGMENTS"]
    none = [0] * MAX_SEGMENTS
    quiet = [dict({name: 0 for name in SEG_FLAGS}, live=0) for _ in range(MAX_SEGMENTS)]
    await check_seg_status(env, quiet, none)

    # one input bit at a time, so that a swapped bit or segment shows
    for g in range(MAX_SEGMENTS):
        for name in SEG_FLAGS + ("live",):
            values = [1 << k for k in range(4)] if name == "live" else [1]
            for value in values:
                fields = [dict(f) for f in quiet]
                fields[g][name] = value
                drive_segments(dut, fields)
                await RisingEdge(dut.clk)
                await check_seg_status(env, fields, none)

    # random fields in every segment at once
    for _ in range(6):
        fields = random_segments()
        drive_segments(dut, fields)
        await RisingEdge(dut.clk)
        await check_seg_status(env, fields, none)

    # read-only, and nothing unmapped reaches a window
    total = sum(len(v) for v in env.requests.values())
    for g in range(MAX_SEGMENTS + 2):
        before = await env.read(REG_SEG_STATUS + 4 * g)
        assert await env.write(REG_SEG_STATUS + 4 * g, 0xFFFFFFFF) == SLVERR, g
        assert await env.read(REG_SEG_STATUS + 4 * g) == before, g
        if g >= segments:
            assert before == (0, SLVERR), g
    assert sum(len(v) for v in env.requests.values()) == total


@cocotb.test()
async def test_segment_outcomes(dut):
    """FACT_STATUS.SEGMENT and the outcome of each segment's last run."""
    env = Env(dut)
    await env.start()
    segments = build(dut)["SEGMENTS"]
    fields = random_segments()
    drive_segments(dut, fields)
    outcomes = [0] * MAX_SEGMENTS
    counts = {name: 0 for name in OUTCOME_CODES}
    order = [(name, random.randrange(segments)) for name in list(OUTCOME_CODES) * 3]
    random.shuffle(order)
    for name, g in order:
        cause = random.randrange(1, 8)
        await FallingEdge(dut.clk)
        env.set_event(name, True, cause)
        dut.fact_seg.value = g
        await FallingEdge(dut.clk)
        env.set_event(name, False)
        # the segment is taken with the outcome only
        dut.fact_seg.value = (g + 1) % segments
        counts[name] += 1
        outcomes[g] = OUTCOME_CODES[name]
        field = cause if name == "discard" else 0
        await RisingEdge(dut.clk)
        expected = OUTCOME_CODES[name] | field << 4 | g << 8
        assert await env.read(REG_FACT_STATUS) == (expected, OKAY), (name, g)
        await check_seg_status(env, fields, outcomes)
    dut.fact_seg.value = 0

    # counted as before, whatever the segment
    for name, count in counts.items():
        extra = counts["range_fail"] if name == "pivot_fail" else 0
        assert await env.read(COUNTERS[name]) == (count + extra, OKAY), name

    # a segment without an outcome changes nothing
    last = await env.read(REG_FACT_STATUS)
    await FallingEdge(dut.clk)
    dut.fact_seg.value = segments - 1
    await ClockCycles(dut.clk, 3, rising=False)
    dut.fact_seg.value = 0
    assert await env.read(REG_FACT_STATUS) == last
    await check_seg_status(env, fields, outcomes)

    # a reset clears the segment and every outcome
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3, rising=False)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert await env.read(REG_FACT_STATUS) == (0, OKAY)
    await check_seg_status(env, fields, [0] * MAX_SEGMENTS)


@cocotb.test()
async def test_global_reads_unchanged(dut):
    """With the segment inputs busy and the global mode in force, every release 1.0 register
    reads as with them quiet."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    offsets = ([0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x24, 0x28, 0x58, 0x60, 0x94, 0x98]
               + list(RW_REGS) + list(COUNTERS.values()) + [REG_FACT_STATUS])
    for offset, (_, mask) in RW_REGS.items():
        value = random.getrandbits(32) & mask
        if offset == REG_CTRL:
            value &= 0x3
        assert await env.write(offset, value) == OKAY
    for name in COUNTERS:
        for _ in range(random.randrange(1, 4)):
            await env.pulse(name, cause=random.randrange(1, 8))
    for bit, name in enumerate(STATUS_BITS):
        getattr(dut, name).value = random.getrandbits(1)

    quiet = {}
    for offset in offsets:
        quiet[offset] = await env.read(offset)

    # only segment 0 runs in the global mode, so outcomes carry segment 0
    drive_segments(dut, random_segments())
    dut.fact_seg.value = 0
    await env.pulse("fact_run_done")
    await RisingEdge(dut.clk)
    quiet[COUNTERS["fact_run_done"]] = (quiet[COUNTERS["fact_run_done"]][0] + 1, OKAY)
    quiet[REG_FACT_STATUS] = (OUTCOME_CODES["fact_run_done"], OKAY)
    for offset in offsets:
        assert await env.read(offset) == quiet[offset], hex(offset)
    assert await env.read(REG_BUILD2) == (p["BUILD2"], OKAY)


@cocotb.test()
async def test_diag_window_extent(dut):
    """The ring diagnostic window reaches offset 0x5FC and passes the ring's refusal."""
    env = Env(dut)
    await env.start()
    reads = [0x000, 0x03C, 0x040, 0x104, 0x11C, 0x180, 0x1A4, 0x400, 0x41C, 0x420, 0x5E0,
             0x5FC]
    for offset in reads:
        expected = env.data["diag"].get(offset, 0x5A000000 | offset)
        assert await env.read(0x2000 + offset) == (expected, OKAY), hex(offset)
        assert env.requests["diag"][-1][:2] == (0, offset), hex(offset)

    # DIAG_SEL with a word field up to bit 28
    for value in (0x1FFF000F, 0x10BF0007, 0x08590003):
        assert await env.write(DIAG_SEL, value) == OKAY
        assert env.requests["diag"][-1] == (1, 0x100, value)

    # a select or offset that the ring refuses ends with SLVERR
    env.refuse["diag"] = True
    assert await env.write(DIAG_SEL, 0x0FFF000F) == SLVERR
    assert env.requests["diag"][-1] == (1, 0x100, 0x0FFF000F)
    for offset in (0x5FC, 0x180, 0x400):
        assert await env.read(0x2000 + offset) == (0, SLVERR), hex(offset)
        assert env.requests["diag"][-1][:2] == (0, offset), hex(offset)
    env.refuse["diag"] = False

    # past the window nothing is forwarded
    total = len(env.requests["diag"])
    for addr in (0x2600, 0x2604, 0x27FC):
        assert await env.read(addr) == (0, SLVERR), hex(addr)
        assert await env.write(addr, 1) == SLVERR, hex(addr)
    assert len(env.requests["diag"]) == total


# ============================================================================
# C header
# ============================================================================
def header_defines():
    """Macros of the C header that evaluate to a number or take numeric arguments."""
    found = {}
    pattern = re.compile(r"^#define\s+(\w+)(\(([\w, ]*)\))?\s+(.+?)\s*(/\*.*)?$")
    with open(HEADER) as header:
        for line in header:
            match = pattern.match(line)
            if not match:
                continue
            name, params, expr = match.group(1), match.group(3), match.group(4)
            expr = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expr.replace("(uint32_t)", ""))
            try:
                found[name] = eval(f"lambda {params}: {expr}" if params is not None else expr)
            except (NameError, SyntaxError):
                continue
    return found


def header_field(defines, name, value):
    return (value & defines[f"{name}_MASK"]) >> defines[f"{name}_SHIFT"]


@cocotb.test()
async def test_c_header(dut):
    """The C header's offsets, bits and fields read what the register file returns."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    h = header_defines()
    assert await env.read(h["INO_ID"]) == (h["INO_ID_VALUE"], OKAY)

    # build constants
    fields = {"INO_BUILD0": ("DET_BANDS", "LANES", "BLOCK_LINES", "WINDOW_BLOCKS"),
              "INO_BUILD1": ("PIXELS", "IN_BANDS"),
              "INO_BUILD2": ("SEGMENTS", "RUNS_PER_LINE", "TARGETS")}
    for register, names in fields.items():
        data, resp = await env.read(h[register])
        assert resp == OKAY, register
        for name in names:
            assert header_field(h, f"{register}_{name}", data) == p[name], name
    for name, key in (("INO_SLOT_CYCLES", "SC"), ("INO_REC_BASE", "REC_BASE"),
                      ("INO_LINE_MIN", "LINE_MIN")):
        assert await env.read(h[name]) == (p[key], OKAY), name

    # reset values of the value registers
    resets = {"INO_SAT_LEVEL": 0x3FFF, "INO_FLAG_THR_HI": 0xFFFF, "INO_EXCL_THR_HI": 0xFFFF,
              "INO_LOAD_SHIFT": 8}
    for name, value in resets.items():
        assert await env.read(h[name]) == (value, OKAY), name

    # CTRL and UPLOAD_SEG
    ctrl = h["INO_CTRL_ENABLE"] | h["INO_CTRL_SEGMENTED"]
    assert await env.write(h["INO_CTRL"], ctrl) == OKAY
    assert int(dut.enable.value) == 1 and int(dut.segmented.value) == 1
    assert int(dut.host_mode.value) == 0
    last = p["SEGMENTS"] - 1
    assert await env.write(h["INO_UPLOAD_SEG"], last) == OKAY
    data, _ = await env.read(h["INO_UPLOAD_SEG"])
    assert header_field(h, "INO_UPLOAD_SEG", data) == last

    # STATUS bits
    names = {name: name.upper() for name in STATUS_BITS}
    names.update(fact_running="FACT_RUN", mode="SEGMENTED")
    for name, bit in names.items():
        getattr(dut, name).value = 1
        await RisingEdge(dut.clk)
        assert await env.read(h["INO_STATUS"]) == (h[f"INO_STATUS_{bit}"], OKAY), name
        getattr(dut, name).value = 0

    # SEG_STATUS fields and FACT_STATUS of the last segment
    quiet = [dict({name: 0 for name in SEG_FLAGS}, live=0) for _ in range(MAX_SEGMENTS)]
    bits = dict(zip(SEG_FLAGS, ("VALID", "HOST", "STALE", "PENDING", "ACTIVE_BANK", "FILLED")))
    for name, bit in bits.items():
        values = [dict(f) for f in quiet]
        values[last][name] = 1
        drive_segments(dut, values)
        await RisingEdge(dut.clk)
        assert await env.read(h["INO_SEG_STATUS"](last)) == (h[f"INO_SEG_{bit}"], OKAY), name
    values = [dict(f) for f in quiet]
    values[last]["live"] = 9
    drive_segments(dut, values)
    await FallingEdge(dut.clk)
    env.set_event("discard", True, 0b101)
    dut.fact_seg.value = last
    await FallingEdge(dut.clk)
    env.set_event("discard", False)
    dut.fact_seg.value = 0
    data, _ = await env.read(h["INO_SEG_STATUS"](last))
    assert header_field(h, "INO_SEG_LIVE_BLOCKS", data) == 9
    assert header_field(h, "INO_SEG_OUTCOME", data) == h["INO_OUTCOME_DISCARD"]
    data, _ = await env.read(h["INO_FACT_STATUS"])
    assert header_field(h, "INO_FACT_OUTCOME", data) == h["INO_OUTCOME_DISCARD"]
    assert header_field(h, "INO_FACT_SEGMENT", data) == last
    causes = h["INO_FACT_CAUSE_HOST_MODE"] | h["INO_FACT_CAUSE_PENDING"]
    assert data & h["INO_FACT_CAUSE_MASK"] == causes

    # the DIAG_SEL word field holds the last word of the largest ring entry
    largest = rm.Build(segments=8).entry_words
    select = (largest - 1) << h["INO_DIAG_SEL_WORD_SHIFT"] | 2
    assert header_field(h, "INO_DIAG_SEL_WORD", select) == largest - 1, hex(select)
    assert header_field(h, "INO_DIAG_SEL_ENTRY", select) == 2
    assert await env.write(h["INO_RING_DIAG_SEL"], select) == OKAY
    assert env.requests["diag"][-1] == (1, 0x100, select)
    offsets = {"INO_RING_DIAG": (0x000, 4), "INO_RING_DIAG_COUNT": (0x040, 4),
               "INO_RING_DIAG_WORD": (0x108, 4), "INO_RING_DIAG_DEAD": (0x180, 4)}
    for name, (base, step) in offsets.items():
        for index in (0, 5):
            assert h[name](index) == 0x2000 + base + step * index, name
    assert h["INO_RING_DIAG_STATUS"] == 0x2104
    assert h["INO_RING_DIAG_SEG_COUNT"](9, 7) == 0x2000 + 0x400 + 32 * 9 + 4 * 7


@cocotb.test()
async def test_window_strobes(dut):
    """A unit window takes the whole data word of a write, whatever its byte strobes."""
    env = Env(dut)
    await env.start()

    # the master drives the bytes it does not strobe as zero
    assert await env.write(0x1000, 0x0201, strobe_bytes=(1, 2)) == OKAY
    assert env.requests["bandmap"][-1] == (1, 0, 0x0200)
    assert await env.write(0x1400, 0xA5A5A5A5, strobe_bytes=(0, 1)) == OKAY
    assert env.requests["mask"][-1] == (1, 0, 0x000000A5)
    assert await env.write(DIAG_SEL, 0x10BF0002, strobe_bytes=(2, 4)) == OKAY
    assert env.requests["diag"][-1] == (1, 0x100, 0x10BF0000)


@cocotb.test()
async def test_tmr_commands(dut):
    """An upset in one copy of the command register gives no command pulse."""
    env = Env(dut)
    await env.start()
    for bit, name in enumerate(COMMANDS):
        pulses = dict(env.pulses)
        victim = getattr(dut.u_regs.u_config.u_cmd, f"u_copy_{bit % 3}").q_r
        await RisingEdge(dut.clk)
        victim.value = 1 << bit
        await ClockCycles(dut.clk, 3)
        assert env.pulses == pulses, name
        assert int(victim.value) == 0, name

        # a host write still gives exactly one pulse
        assert await env.write(0x24, 1 << bit) == OKAY
        await ClockCycles(dut.clk, 2)
        pulses[name] += 1
        assert env.pulses == pulses, name


# ============================================================================
# Matched-filter block by build
# ============================================================================
@cocotb.test()
async def test_targets_map(dut):
    """A build without targets leaves the matched-filter block, DETECT and SIG_COMMIT
    unmapped, and a build with targets maps no word past its last target."""
    env = Env(dut)
    await env.start()
    p = build(dut)
    t, d = p["TARGETS"], p["DET_BANDS"]
    assert (p["BUILD2"] >> 8) & 0xF == t
    assert await env.read(REG_BUILD2) == (p["BUILD2"], OKAY)
    if t == 0:
        unmapped = [0x0600, 0x0604, 0x0620, 0x063C, 0x0640, 0x065C, 0x0680, 0x06FC, 0x3800,
                    0x3FFC]
    else:
        unmapped = ([0x0620 + 4 * k for k in range(t, 8)] + [0x0640 + 4 * k for k in range(t, 8)]
                    + [0x0680 + 16 * k for k in range(t, 8)])
        if t * d < 512:  # the largest table ends at the mu window
            unmapped.append(0x3800 + 4 * t * d)
    requests = {name: len(log) for name, log in env.requests.items()}
    for addr in unmapped:
        assert await env.read(addr) == (0, SLVERR), hex(addr)
        assert await env.write(addr, 0xFFFFFFFF) == SLVERR, hex(addr)
    assert {name: len(log) for name, log in env.requests.items()} == requests

    # the high half of SEG_STATUS follows the target inputs only with targets
    dut.seg_targets.value = (1 << 64) - 1
    dut.seg_gen.value = (1 << 64) - 1
    await RisingEdge(dut.clk)
    high = ((1 << t) - 1) << 16 | 0xFF << 24 if t else 0
    for g in range(p["SEGMENTS"]):
        assert await env.read(REG_SEG_STATUS + 4 * g) == (high, OKAY), g
    dut.seg_targets.value = 0
    dut.seg_gen.value = 0

    # without targets DETECT is no field of CTRL and CMD bit 6 gives nothing
    if t == 0:
        assert await env.write(REG_CTRL, 0x1F) == OKAY
        assert await env.read(REG_CTRL) == (0x7, OKAY)
        dut.line_first.value = 1
        assert await env.write(0x24, 0x40) == OKAY
        dut.line_first.value = 0
        await ClockCycles(dut.clk, 3)
        assert all(count == 0 for count in env.pulses.values()), env.pulses
        assert int(dut.sig_commit.value) == 0 and int(dut.mf_detect.value) == 0
        assert int(dut.mf_thr.value) == 0 and int(dut.mf_excl_thr.value) == 0
