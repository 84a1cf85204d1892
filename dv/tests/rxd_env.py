# ============================================================================
# rxd_env.py : top-level cocotb environment for the flagger
# ============================================================================

import logging
import os
import sys
import warnings

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import convert, get_sim_time
from cocotb.triggers import Event, FallingEdge, First, ReadWrite, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiStreamBus,
                           AxiStreamFrame, AxiStreamSource, AxiWriteBus)

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import rx_float                                   # noqa: E402
import rxd_model as rm                            # noqa: E402
from scene import Scene, beats_to_bytes, target_spectrum  # noqa: E402

CLOCK_NS = 10
SAMPLE_LEAD_NS = 1
TIME_BITS = 64

warnings.filterwarnings("ignore", category=DeprecationWarning)

# ============================================================================
# Register map
# ============================================================================
REG_ID          = 0x0000
REG_BUILD0      = 0x0004
REG_BUILD1      = 0x0008
REG_SLOT_CYCLES = 0x000C
REG_REC_BASE    = 0x0010
REG_LINE_MIN    = 0x0014
REG_BUILD2      = 0x0018
REG_CTRL        = 0x0020
REG_CMD         = 0x0024
REG_STATUS      = 0x0028
REG_SAT_LEVEL   = 0x0030
REG_FLAG_LO     = 0x0034
REG_FLAG_HI     = 0x0038
REG_EXCL_LO     = 0x003C
REG_EXCL_HI     = 0x0040
REG_LOAD_SHIFT  = 0x0044
REG_MIN_COUNT   = 0x0048
REG_RING_BASE   = 0x0050
REG_RING_SIZE   = 0x0054
REG_RING_HEAD   = 0x0058
REG_RING_TAIL   = 0x005C
REG_IRQ_STATUS  = 0x0060
REG_IRQ_ENABLE  = 0x0064
REG_FACT_STATUS = 0x00BC
REG_W_EXP       = 0x0400
REG_UPLOAD_SEG  = 0x0404
REG_SEG_STATUS  = 0x0500
REG_BANDMAP     = 0x1000
REG_MASK        = 0x1400
REG_DIAG        = 0x2000
REG_MU          = 0x4000
REG_W           = 0x8000

DIAG_TABLE      = 0x000
DIAG_COUNT      = 0x040
DIAG_SEL        = 0x100
DIAG_STATUS     = 0x104
DIAG_DATA       = 0x108
DIAG_DEAD       = 0x180
DIAG_SEG_COUNT  = 0x400

COUNTERS = {
    "accepted": 0x70, "short": 0x74, "long": 0x78, "overrun": 0x7C,
    "table_err": 0x80, "drop_full": 0x84, "drop_uncorr": 0x88,
    "records": 0x8C, "pivot_fails": 0x90, "busy": 0x94, "period": 0x98,
    "fact_aborts": 0x9C, "low_counts": 0xA0, "fact_runs": 0xA4,
}

FACTOR_COUNTERS = ("pivot_fails", "fact_aborts", "low_counts", "fact_runs")

CTRL_ENABLE     = 1 << 0
CTRL_HOST_MODE  = 1 << 1
CTRL_SEGMENTED  = 1 << 2

CMD_STATS_RESTART  = 1 << 0
CMD_BANDMAP_COMMIT = 1 << 1
CMD_MASK_COMMIT    = 1 << 2
CMD_UPLOAD_DONE    = 1 << 3
CMD_WRITER_CLEAR   = 1 << 4
CMD_LOG_CLEAR      = 1 << 5

ST_READY           = 1 << 0
ST_BANDMAP_BUSY    = 1 << 1
ST_MASK_BUSY       = 1 << 2
ST_BANDMAP_REFUSED = 1 << 3
ST_TABLE_ERR       = 1 << 4
ST_WRITER_ERR      = 1 << 5
ST_WRITER_WAIT     = 1 << 6
ST_ACTIVE_VALID    = 1 << 7
ST_ACTIVE_HOST     = 1 << 8
ST_ACTIVE_BANK     = 1 << 9
ST_PENDING         = 1 << 10
ST_STALE           = 1 << 11
ST_UPLOAD_OPEN     = 1 << 12
ST_FACT_RUN        = 1 << 13
ST_LOW_COUNT       = 1 << 14
ST_SEGMENTED       = 1 << 15

IRQ_LINE_DONE      = 1 << 0
IRQ_LINE_DROP      = 1 << 1
IRQ_UNCORR         = 1 << 2
IRQ_WRITER_ERR     = 1 << 3
IRQ_PIVOT          = 1 << 4
IRQ_REC_DROP       = 1 << 5
IRQ_BANDMAP_REFUSED = 1 << 6
IRQ_TABLE_ERR      = 1 << 7
IRQ_LOW_COUNT      = 1 << 8

REG_LOG_STATUS  = 0x0200
REG_LOG         = 0x0240

RESP_OKAY   = 0
RESP_SLVERR = 2

FLAG_D = 18 << 16
EXCL_D = 14 << 16

ID_VALUE = 0x494E5244
RECORD_BYTES = 16

# Stale bits of a pixel record and of a summary
PIXEL_STALE_BIT   = 108
SUMMARY_STALE_BIT = 117


def build_from_env(dut):
    """build parameters, from INO_BUILD or the wrapper's parameters"""
    text = os.environ.get("INO_BUILD")
    if text:
        values = [int(v) for v in text.split(",")]

        # A list without SEGMENTS takes it from the wrapper
        if len(values) == 7:
            values.append(int(dut.SEGMENTS.value))
        return rm.Build(*values)
    names = ["PIXELS", "IN_BANDS", "DET_BANDS", "LANES", "BLOCK_LINES",
             "WINDOW_BLOCKS", "FIFO_WORDS", "SEGMENTS"]
    return rm.Build(*[int(getattr(dut, n).value) for n in names])


# ============================================================================
# Memory with ring checks and error injection
# ============================================================================
class RingMemory(AxiRamWrite):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.base = 0
        self.records = 0
        self.tail = 0
        self.unread = set()
        self.fail_records = set()
        self.faults = []
        self.write_log = []

    def configure(self, base, records):
        self.base = base
        self.records = records
        self.tail = 0
        self.unread = set()

    def move_tail(self, tail):
        index = self.tail
        while index != tail:
            self.unread.discard(index)
            index = (index + 1) % self.records
        self.tail = tail

    async def _write(self, address, data):
        offset = address - self.base
        index = offset // RECORD_BYTES
        if offset < 0 or index >= self.records or offset % RECORD_BYTES:
            self.faults.append(f"write outside the ring at 0x{address:08x}")
        elif index in self.unread:
            self.faults.append(f"unread record {index} overwritten")
        if index in self.fail_records:
            self.fail_records.discard(index)
            raise OSError("injected write error")
        self.unread.add(index)
        self.write_log.append(index)
        self.write(address % self.size, data)

    def record(self, index):
        data = self.read((self.base + RECORD_BYTES * index) % self.size, RECORD_BYTES)
        return int.from_bytes(data, "little")


# ============================================================================
# Environment
# ============================================================================
class RxdEnv:
    def __init__(self, dut, build=None, tag_per_cycle=True, max_cycles=2_000_000):
        self.dut = dut
        self.build = build or build_from_env(dut)
        self.model = rm.RxdModel(self.build)
        self.tag_per_cycle = tag_per_cycle
        self.tag_base = 0x7A6B_0000_0000_0000
        self._tag = self.tag_base
        self.max_cycles = max_cycles
        self.seen = []
        self.beats = []
        self.stalls = 0
        self.in_reset = True
        self.line_done = Event()
        self.last_line = None
        self.ring_size = 0
        self.ring_base = 0x1000

        # Clock timing in simulator steps
        self._period = convert(CLOCK_NS, "ns", to="step")
        self._half = self._period // 2
        self._lead = convert(SAMPLE_LEAD_NS, "ns", to="step")

        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tdata.value = 0

        # The wrapper adds its falling-edge count to the tag, offset here so
        # that cycle n of this environment carries tag_base + n
        if tag_per_cycle:
            count = int(dut.cycle_count.value)
            dut.time_tag.value = (self.tag_base - count) % (1 << TIME_BITS)
            dut.tag_count.value = 1
        else:
            dut.time_tag.value = self.tag_base
            dut.tag_count.value = 0

        # Frames flushed by a reset are expected and would flood the log
        for bus in ("s_axis", "s_axil", "m_axi"):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.ERROR)
        self._start = get_sim_time("step")
        cocotb.start_soon(self._start_clock())
        self.axis = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                    dut.rst_n, reset_active_level=False)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk,
                                  dut.rst_n, reset_active_level=False)
        self.ram = RingMemory(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk,
                              dut.rst_n, reset_active_level=False, size=1 << 20)
        cocotb.start_soon(self._observe())
        cocotb.start_soon(self._watchdog())

    async def _start_clock(self):
        # The simulator's clock rises at once, so the reset and the idle
        # stream are written first to keep the ports known at that edge
        await ReadWrite()
        Clock(self.dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()

    # ------------------------------------------------------------------
    # Cycle count and time tag
    # ------------------------------------------------------------------
    # Cycle n starts at the n-th falling edge after the clock starts. The
    # observer samples each cycle SAMPLE_LEAD_NS ahead of its falling edge,
    # so that the model holds the cycle's beat before any task woken by that
    # edge runs. The count already reads n at the sample point.
    @property
    def cycle(self):
        elapsed = get_sim_time("step") - self._start + self._lead - self._half
        return elapsed // self._period + 1 if elapsed >= 0 else 0

    def _sample_time(self, cycle):
        return self._start + self._half + (cycle - 1) * self._period - self._lead

    @property
    def tag(self):
        if self.tag_per_cycle:
            return self.tag_base + self.cycle
        return self._tag

    @tag.setter
    def tag(self, value):
        self._tag = value

    # ------------------------------------------------------------------
    # Observer of beats, record tap and run budget
    # ------------------------------------------------------------------
    # The observer sleeps while the stream and the tap are idle and no run
    # of the model is due, and samples every cycle otherwise. Within a cycle
    # the run budget is settled first, then the beat and then the record.
    async def _observe(self):
        dut = self.dut
        valid = dut.s_axis_tvalid
        rec_valid = dut.rec_valid
        rec_data = dut.rec_data
        activity = dut.activity
        cycle = 1
        await Timer(self._sample_time(cycle) - get_sim_time("step"), unit="step")
        while True:
            busy = self.in_reset
            if not self.in_reset:
                self.model.tick(cycle)
                if int(valid.value):
                    busy = True
                    if int(dut.s_axis_tready.value):
                        self._beat(dut, cycle)
                    else:
                        self.stalls += 1
                if int(rec_valid.value):
                    busy = True
                    self.seen.append((cycle, int(rec_data.value)))

            # Next cycle to sample
            if busy:
                cycle += 1
            else:
                due = self._run_due()
                if due is not None and due <= cycle + 1:
                    cycle += 1
                else:
                    edge = RisingEdge(activity)
                    if due is None:
                        fired = await edge
                    else:
                        timer = Timer(self._sample_time(due) - get_sim_time("step"),
                                      unit="step")
                        fired = await First(edge, timer)
                    if fired is edge:
                        cycle = max(cycle + 1, self._next_cycle())
                    else:
                        cycle = due
            wait = self._sample_time(cycle) - get_sim_time("step")
            if wait > 0:
                await Timer(wait, unit="step")

    def _run_due(self):
        run = self.model.run
        if run is None:
            return None
        return run.start + self.build.factor_cycles

    def _next_cycle(self):
        """the cycle of the first sample point after now"""
        elapsed = get_sim_time("step") - self._sample_time(1)
        return elapsed // self._period + 2 if elapsed >= 0 else 1

    async def _watchdog(self):
        while True:
            limit = self.max_cycles + 1
            wait = self._sample_time(limit) - get_sim_time("step")
            if wait > 0:
                await Timer(wait, unit="step")
            if self.cycle > self.max_cycles:
                raise AssertionError(f"watchdog: {self.max_cycles} cycles passed")

    def _beat(self, dut, cycle):
        data = int(dut.s_axis_tdata.value)
        first = int(dut.s_axis_tuser.value) & 1
        last = int(dut.s_axis_tlast.value)
        self.beats.append((cycle, first, last))
        tag = self.tag_base + cycle if self.tag_per_cycle else self._tag
        result = self.model.feed_beat(cycle, data, first, last, tag)
        if last:
            self.last_beat = cycle
            self.line_done.set()
        if result is not None:
            self.last_line = result

    async def cycles(self, count):
        """return at the count-th rising edge from now"""
        clk = self.dut.clk
        if count <= 0:
            return
        await RisingEdge(clk)
        if count > 3:
            # At a rising edge now, so the last one is a whole number of
            # periods away
            await Timer((count - 1) * self._period - self._half + self._lead, unit="step")
            await RisingEdge(clk)
        else:
            for _ in range(count - 1):
                await RisingEdge(clk)

    async def wait_cycle(self, cycle):
        """return at the falling edge that starts the cycle"""
        if self.cycle >= cycle:
            return
        wait = self._sample_time(cycle) - self._lead - get_sim_time("step")
        if wait > 0:
            await Timer(wait, unit="step")
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    async def reset(self, cycles=8, wait_ready=True):
        self.dut.rst_n.value = 0
        self.in_reset = True
        await self.cycles(cycles)
        self.model.reset()
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.in_reset = False
        if wait_ready:
            await self.wait_ready()

    def release_reset(self):
        """i_rst_n high now, with the model and the seen records and beats cleared"""
        self.model.reset()
        self.seen = []
        self.beats = []
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def wait_ready(self, limit=200_000):
        start = self.cycle
        while not (await self.read(REG_STATUS)) & ST_READY:
            if self.cycle - start > limit:
                raise AssertionError("STATUS.READY never rose")
            await self.cycles(16)

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    async def write(self, addr, value, expect=RESP_OKAY):
        resp = await self.axil.write(addr, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        if expect is not None and int(resp.resp) != expect:
            raise AssertionError(f"write 0x{addr:04x}: response {int(resp.resp)}, "
                                 f"expected {expect}")
        return int(resp.resp)

    async def read(self, addr, expect=RESP_OKAY):
        resp = await self.axil.read(addr, 4)
        if expect is not None and int(resp.resp) != expect:
            raise AssertionError(f"read 0x{addr:04x}: response {int(resp.resp)}, "
                                 f"expected {expect}")
        return int.from_bytes(resp.data, "little")

    async def error_counts(self, mem):
        base = 0x100 + 16 * mem
        return {"corrected": await self.read(base), "uncorrectable": await self.read(base + 4),
                "not_written": await self.read(base + 8)}

    async def error_log(self):
        status = await self.read(REG_LOG_STATUS)
        entries = []
        for i in range(status & 0x1F):
            word = await self.read(REG_LOG + 8 * i)
            entries.append({"dbl": word >> 31, "lost": (word >> 30) & 1,
                            "sweep": (word >> 29) & 1, "mem": (word >> 24) & 0xF,
                            "inst": (word >> 20) & 0xF, "syndrome": word & 0x3FF,
                            "addr": await self.read(REG_LOG + 8 * i + 4)})
        return status, entries

    async def counters(self):
        return {name: await self.read(addr) for name, addr in COUNTERS.items()}

    async def set_thresholds(self, flag, excl):
        await self.write(REG_FLAG_LO, flag & 0xFFFFFFFF)
        await self.write(REG_FLAG_HI, flag >> 32)
        await self.write(REG_EXCL_LO, excl & 0xFFFFFFFF)
        await self.write(REG_EXCL_HI, excl >> 32)
        self.model.set_flag_threshold(flag)
        self.model.set_excl_threshold(excl)

    async def set_engine(self, load_shift=None, min_count=None):
        if load_shift is not None:
            await self.write(REG_LOAD_SHIFT, load_shift)
            self.model.set_load_shift(load_shift)
        if min_count is not None:
            await self.write(REG_MIN_COUNT, min_count)
            self.model.set_min_count(min_count)

    async def set_ctrl(self, enable=True, host=False, segmented=None):
        """CTRL write; segmented None keeps CTRL.SEGMENTED as it is"""
        if segmented is None:
            segmented = self.model.ctrl_segmented
        await self.write(REG_CTRL, (CTRL_ENABLE if enable else 0)
                         | (CTRL_HOST_MODE if host else 0)
                         | (CTRL_SEGMENTED if segmented else 0))
        self.model.set_ctrl(enable, host, segmented)

    async def set_upload_seg(self, seg):
        """UPLOAD_SEG write, refused with SLVERR where the model refuses it"""
        accepted = self.model.set_upload_seg(seg)
        await self.write(REG_UPLOAD_SEG, seg, expect=RESP_OKAY if accepted else RESP_SLVERR)
        return accepted

    async def set_ring(self, records, base=None):
        self.ring_base = self.ring_base if base is None else base
        self.ring_size = records
        await self.write(REG_RING_BASE, self.ring_base)
        await self.write(REG_RING_SIZE, records)
        await self.write(REG_RING_TAIL, 0)
        self.ram.configure(self.ring_base, records)

    async def set_tail(self, tail):
        self.ram.move_tail(tail)
        await self.write(REG_RING_TAIL, tail)

    async def load_bandmap(self, bandmap, settle=48):
        for band, (first, width) in enumerate(bandmap):
            await self.write(REG_BANDMAP + 4 * band, first | ((width - 1) << 8))
            self.model.write_bandmap(band, first, width)
        await self.write(REG_CMD, CMD_BANDMAP_COMMIT)
        accepted = self.model.commit_bandmap()

        # REFUSED is valid once BUSY is clear. An accepted commit stays busy
        # until the next first beat, so BUSY is polled for a bounded time.
        for _ in range(settle):
            status = await self.read(REG_STATUS)
            if not status & ST_BANDMAP_BUSY:
                return accepted, status
        if not accepted:
            raise AssertionError(f"refused band map still busy, STATUS 0x{status:x}")
        return accepted, status & ~ST_BANDMAP_REFUSED

    async def load_mask(self, pixels):
        words = [0] * ((self.build.pixels + 31) // 32)
        for p in pixels:
            words[p // 32] |= 1 << (p % 32)
        for w, bits in enumerate(words):
            await self.write(REG_MASK + 4 * w, bits)
            self.model.write_mask_word(w, bits)
        await self.write(REG_CMD, CMD_MASK_COMMIT)
        self.model.commit_mask()

    async def upload_begin(self, wm, ew, mu, mu_count=4):
        """the first writes of an upload, W exponent, some mu and one W word"""
        await self.write(REG_W_EXP, ew & 0xFF)
        assert self.model.upload_write()
        for band in range(mu_count):
            await self.write(REG_MU + 4 * band, mu[band])
        for entry in range(4):
            await self.write(REG_W + 4 * entry, wm[entry] & 0xFFFFFF)

    async def upload(self, wm, ew, mu):
        await self.write(REG_W_EXP, ew & 0xFF)
        for band, value in enumerate(mu):
            await self.write(REG_MU + 4 * band, value)
        for entry, value in enumerate(wm):
            await self.write(REG_W + 4 * entry, value & 0xFFFFFF)
        await self.write(REG_CMD, CMD_UPLOAD_DONE)
        assert self.model.host_upload(wm, ew, mu)

    # ------------------------------------------------------------------
    # Sensor stream
    # ------------------------------------------------------------------
    async def send_line(self, beats, spacing=True):
        """one well-formed line, placed at least LINE_MIN after the last one"""
        if spacing:
            await self.space_for(len(beats))
        frame = AxiStreamFrame(tdata=beats_to_bytes(beats),
                               tuser=[1] * 8 + [0] * (8 * len(beats) - 8))
        self.line_done.clear()
        await self.axis.send(frame)
        await self.axis.wait()
        await self.line_done.wait()
        await self.cycles(2)

    async def line_in_background(self, beats):
        """start a spaced line and return at its last beat, with the sender task"""
        await self.space_for(len(beats))
        self.line_done.clear()
        task = cocotb.start_soon(self.send_line(beats, spacing=False))
        await self.line_done.wait()
        return task

    async def space_for(self, count, extra=0):
        if self.model.prev_last is not None:
            start = self.model.prev_last + self.build.line_min - count + 4 + extra
            await self.wait_cycle(start)

    async def drive_beats(self, beats):
        """raw beats (data, first, last) for framing errors"""
        dut = self.dut
        await RisingEdge(dut.clk)
        for data, first, last in beats:
            dut.s_axis_tdata.value = data
            dut.s_axis_tuser.value = first
            dut.s_axis_tlast.value = last
            dut.s_axis_tvalid.value = 1
            await RisingEdge(dut.clk)
            while not int(dut.s_axis_tready.value):
                await RisingEdge(dut.clk)
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        await self.cycles(2)

    async def raw_write(self, addr, value, on_accept=None):
        """drive AW and W together; returns the cycle both were accepted and BRESP

        on_accept runs in the cycle of the later handshake, after the observer
        has taken that cycle's beat, so a model update lands behind the beat.
        """
        dut = self.dut
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awprot.value = 0
        dut.s_axil_wdata.value = value & 0xFFFFFFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        address_done = data_done = False
        while not (address_done and data_done):
            await RisingEdge(dut.clk)
            if not address_done and int(dut.s_axil_awready.value):
                address_done = True
                dut.s_axil_awvalid.value = 0
            if not data_done and int(dut.s_axil_wready.value):
                data_done = True
                dut.s_axil_wvalid.value = 0
        accepted = self.cycle
        if on_accept:
            on_accept()
        response = await self.axil.write_if.b_channel.recv()
        return accepted, int(response.bresp)

    async def drive_line(self, beats, lead=0, write=None):
        """one line at one beat a cycle; write = (addr, value, on_accept) starts lead cycles ahead"""
        dut = self.dut
        self.line_done.clear()
        await RisingEdge(dut.clk)
        task = cocotb.start_soon(self.raw_write(*write)) if write else None
        for _ in range(lead):
            await RisingEdge(dut.clk)
        first_cycle = None
        for k, data in enumerate(beats):
            dut.s_axis_tdata.value = data
            dut.s_axis_tuser.value = int(k == 0)
            dut.s_axis_tlast.value = int(k == len(beats) - 1)
            dut.s_axis_tvalid.value = 1
            await RisingEdge(dut.clk)
            while not int(dut.s_axis_tready.value):
                await RisingEdge(dut.clk)
            if k == 0:
                first_cycle = self.cycle
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        await self.line_done.wait()
        result = await task if task else None
        await self.cycles(2)
        return first_cycle, result

    async def drain(self):
        """wait until every scheduled record of the lines sent has left the tap"""
        if self.model.tap:
            await self.wait_cycle(max(c for c, _ in self.model.tap) + 4)
        await self.cycles(8)

    # ------------------------------------------------------------------
    # Scoreboard
    # ------------------------------------------------------------------
    def check_tap(self, mask=0, label="tap", mask_for=None):
        expected = sorted(self.model.tap)
        seen = sorted(self.seen)
        problems = compare_records(expected, seen, self.model, mask, mask_for)
        for text in problems[:12]:
            self.dut._log.error("%s: %s", label, text)
        assert not problems, f"{len(problems)} record mismatches on the {label}"
        self.dut._log.info("%s: %d records at their scheduled cycles", label, len(seen))

    async def check_memory(self, count=None, timeout=50_000, mask_for=None, lost=()):
        tap = sorted(self.model.tap)
        records = [0 if r in lost else r for _, r in tap]
        count = len(records) if count is None else count
        start = self.cycle
        while True:
            head = await self.read(REG_RING_HEAD)
            if head == count % self.ring_size or self.cycle - start > timeout:
                break
            await self.cycles(64)
        assert head == count % self.ring_size, \
            f"RING_HEAD {head}, expected {count % self.ring_size}"
        bad = []
        for k in range(count):
            got = self.ram.record(k % self.ring_size)
            ignore = mask_for(records[k]) if mask_for else 0
            if (got & ~ignore) != (records[k] & ~ignore):
                bad.append(f"ring record {k}: expected {rm.decode_record(records[k])}, "
                           f"seen {rm.decode_record(got)}")
        for text in bad[:8]:
            self.dut._log.error(text)
        assert not bad, f"{len(bad)} ring records differ"
        assert not self.ram.faults, self.ram.faults[:4]

    async def check_counters(self):
        values = await self.counters()
        model = self.model.counters
        for name in ("accepted", "short", "long", "overrun", "table_err") + FACTOR_COUNTERS:
            assert values[name] == model[name], \
                f"counter {name}: expected {model[name]}, seen {values[name]}"
        return values

    # ------------------------------------------------------------------
    # Ring diagnostic window
    # ------------------------------------------------------------------
    async def ring_table(self):
        table = []
        for e in range(self.build.ring_entries):
            word = await self.read(REG_DIAG + DIAG_TABLE + 4 * e)
            count = await self.read(REG_DIAG + DIAG_COUNT + 4 * e)
            table.append({"entry": e, "state": word >> 30, "epoch": (word >> 26) & 0xF,
                          "block": word & 0xFFFF, "count": count})
        return table

    async def ring_word(self, entry, word, limit=400):
        resp = await self.write(REG_DIAG + DIAG_SEL, entry | (word << 16), expect=None)
        assert resp == RESP_OKAY, \
            f"DIAG_SEL of entry {entry} word {word}: response {resp}, expected {RESP_OKAY}"
        for _ in range(limit):
            status = await self.read(REG_DIAG + DIAG_STATUS)
            if status & 1:
                break
        else:
            raise AssertionError(f"diagnostic read of entry {entry} word {word} hung")
        if status & 2:
            raise AssertionError(f"diagnostic read of entry {entry} word {word} failed")
        value = 0
        for k in range(6):
            value |= (await self.read(REG_DIAG + DIAG_DATA + 4 * k)) << (32 * k)
        return value

    async def check_window(self, read_words=True):
        """complete ring entries against an exact recompute of their blocks

        Every region of an active segment that is not dead is checked, with
        its count and dead flag. In the global mode the counts of the other
        segments must read 0.
        """
        model = self.model
        table = await self.ring_table()
        complete = {t["block"]: t for t in table if t["state"] == rm.ENTRY_COMPLETE}
        expected = model.complete_blocks()
        assert sorted(complete) == expected, \
            f"complete blocks {sorted(complete)}, expected {expected}"
        dead = sorted(t["block"] for t in table if t["state"] == rm.ENTRY_DEAD)
        assert dead == model.held_dead_blocks(), \
            f"dead blocks {dead}, expected {model.held_dead_blocks()}"
        segments = model.active_segments
        active = sum(1 << g for g in segments)
        for block in expected:
            entry = complete[block]
            e = entry["entry"]
            flags = await self.read(REG_DIAG + DIAG_DEAD + 4 * e)
            assert flags & active == model.dead_flags(block) & active, \
                f"block {block}: dead flags 0x{flags:x}, expected 0x{model.dead_flags(block):x}"
            for g in range(self.build.segments):
                count = await self.read(REG_DIAG + DIAG_SEG_COUNT + 32 * e + 4 * g)
                if g not in segments:
                    assert count == 0, f"block {block}: count {count} in idle segment {g}"
                    continue
                if model.region_dead(block, g):
                    continue
                stats = recompute_block(model, block, g)
                assert count == stats.count, \
                    f"block {block} segment {g}: count {count}, expected {stats.count}"
                if g == 0:
                    assert entry["count"] == stats.count, \
                        f"block {block}: count {entry['count']}, expected {stats.count}"
                if not read_words:
                    continue
                base = g * self.build.ring_words
                for w, want in enumerate(stats.ring_words()):
                    got = await self.ring_word(e, base + w)
                    assert got == want, (f"block {block} segment {g} word {w}: expected "
                                         f"{want:048x}, seen {got:048x}")
        return expected


# ============================================================================
# Helpers
# ============================================================================
def compare_records(expected, seen, model, mask=0, mask_for=None):
    problems = []
    line_of = {}
    for res in model.lines:
        for cycle, _ in res.records:
            line_of[cycle] = res
    for k in range(max(len(expected), len(seen))):
        want = expected[k] if k < len(expected) else None
        got = seen[k] if k < len(seen) else None
        ignore = mask | (mask_for(want[1]) if want and mask_for else 0)
        res = line_of.get(want[0]) if want else None
        if want and got and want[0] == got[0] and (want[1] & ~ignore) == (got[1] & ~ignore):
            continue
        stimulus = (f"line {res.line} (last beat at cycle {res.last_cycle}, "
                    f"tag 0x{res.time_tag:x})" if res else "none")
        problems.append(
            f"stimulus {stimulus}; expected "
            f"{(want[0], rm.decode_record(want[1])) if want else None}; seen "
            f"{(got[0], rm.decode_record(got[1])) if got else None}")
    return problems


def stale_bit(record):
    kind = rm.record_type(record)
    if kind == rm.REC_PIXEL:
        return 1 << PIXEL_STALE_BIT
    if kind == rm.REC_SUMMARY:
        return 1 << SUMMARY_STALE_BIT
    return 0


def recompute_block(model, block, seg=0):
    """exact block statistics of a segment from the binned lines and their exclusions"""
    b = model.build
    stats = rm.BlockStats(b.det_bands)
    epoch_lines = [res for res in model.lines
                   if res.block == block and res.epoch == model.epoch]
    count = 0
    sums = [0] * b.det_bands
    outer = np.zeros((b.det_bands, b.det_bands), dtype=object)
    for res in epoch_lines:
        for p in range(b.pixels):
            if res.pixel_seg[p] != seg:
                continue
            if res.sat[p] or res.masked[p]:
                continue
            if res.uncorr is not None and res.uncorr[p]:
                continue
            if not res.pixel_no_stats[p] and res.scores[p] >= res.excl_thr:
                continue
            vec = [int(v) for v in res.x[p]]
            count += 1
            for i in range(b.det_bands):
                sums[i] += vec[i]
            outer += np.outer(np.array(vec, dtype=object), np.array(vec, dtype=object))
    stats.count = count
    stats.sums = np.array(sums, dtype=np.int64)
    stats.outer = np.array(outer, dtype=np.int64)
    return stats


def fit_host_coefficients(vectors, load_shift=None):
    mean, cov = rx_float.mean_covariance(vectors, load_shift=load_shift)
    weights = rx_float.whitener(cov)
    wm, ew, mu = rm.quantize_coefficients(weights, mean)
    return wm, ew, mu, mean, cov


def float_accuracy(env, mean, cov, log):
    """relative score error of the records against float64"""
    worst = 0.0
    for res in env.model.lines:
        if res.no_stats:
            continue
        exact = rx_float.rx_scores(res.x, mean, cov)
        fixed = np.array(res.scores, dtype=np.float64) / 65536.0
        ok = exact > 0
        rel = np.abs(fixed[ok] - exact[ok]) / exact[ok]
        worst = max(worst, float(rel.max()))
    log.info("float64 accuracy: worst relative score error %.3g (2^%.2f)",
             worst, np.log2(worst) if worst else -99)
    return worst


def small_bandmap(build, widths=(1, 2)):
    """runs of alternating widths that fit the input bands"""
    bandmap, pos = [], 0
    for b in range(build.det_bands):
        width = widths[b % len(widths)]
        remaining = build.det_bands - b - 1
        if pos + width + remaining > build.in_bands:
            width = 1
        bandmap.append((pos, width))
        pos += width
    return bandmap


def make_scene(build, bandmap, lines, seed=3, cond=1e3, targets=True):
    scene = Scene(build.pixels, build.in_bands, bandmap, lines + 2, cond=cond,
                  sigma_max=150.0, level=2000, seed=seed)
    if targets:
        rng = np.random.default_rng(seed)
        for line in range(2, lines + 2):
            pixel = int(rng.integers(0, build.pixels))
            kind = ("fire", "plume")[line % 2]
            scene.implant(line, pixel, target_spectrum(build.det_bands, kind), 900.0)
    return scene


# ============================================================================
# Common set-up
# ============================================================================
async def bring_up(dut, host=True, lines=8, mask=(5,), flag=FLAG_D, excl=EXCL_D,
                   ring=2048, seed=3, bandmap=None):
    env = RxdEnv(dut)
    await env.reset()
    b = env.build
    bandmap = bandmap or small_bandmap(b)
    scene = make_scene(b, bandmap, lines, seed=seed)
    scene.saturate(3, 1, bandmap[0][0])
    scene.saturate(4, 2 % b.pixels, bandmap[-1][0] + bandmap[-1][1] - 1, 0x4001)
    fit = await configure(env, scene, host, mask, flag, excl, ring)
    return env, scene, fit


async def configure(env, scene, host=True, mask=(5,), flag=FLAG_D, excl=EXCL_D, ring=2048):
    """ring, tables, thresholds, CTRL and upload after a reset; the fit for host mode"""
    b = env.build
    await env.set_ring(ring)
    accepted, status = await env.load_bandmap(scene.bandmap)
    assert accepted and not status & ST_BANDMAP_REFUSED
    await env.load_mask(mask)
    await env.set_thresholds(flag, excl)
    await env.set_ctrl(True, host)
    if not host:
        return None
    wm, ew, mu, mean, cov = fit_host_coefficients(
        scene.x[:2].reshape(-1, b.det_bands), load_shift=8)
    await env.upload(wm, ew, mu)
    return mean, cov


async def send_scene(env, scene, first, count):
    for line in range(first, first + count):
        await env.send_line(scene.beats(line))


async def finish(env, memory=True):
    await env.drain()
    env.check_tap()
    if memory:
        await env.check_memory()
    return await env.check_counters()
