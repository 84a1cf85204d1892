# ============================================================================
# test_event_writer.py : event writer unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

REC_BYTES = 16
PAGE_BYTES = 4096
MAX_BURST = 16
MAX_FLIGHT = 4
RAM_BYTES = 1 << 20
RAM_PATH = ("u_writer", "u_fifo", "u_edac_ram", "u_ram", "mem")


# ============================================================================
# Records
# ============================================================================
def pixel_record(seq):
    """Pixel record (type 1) carrying its sequence number."""
    return (1 << 126) | ((seq & 0xFFFF) << 96) | (random.getrandbits(32) << 64) | random.getrandbits(64)


class FailingRam(AxiRamWrite):
    """Memory that answers SLVERR for writes inside a byte range."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.bad_range = None

    async def _write(self, address, data):
        if self.bad_range and self.bad_range[0] <= address < self.bad_range[1]:
            raise ValueError("refused")
        await super()._write(address, data)


# ============================================================================
# Environment
# ============================================================================
class Env:
    def __init__(self, dut, ram_class=AxiRamWrite):
        self.dut = dut
        self.ram = ram_class(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                             reset_active_level=False, size=RAM_BYTES)
        self.base = 0
        self.size = 0
        self.tail = 0
        self.sent = []
        self.received = []
        self.drop_full = 0
        self.drop_uncorr = 0
        self.written = 0
        self.events = {"single": 0, "double": 0}
        self.bursts = []
        self.issue_ptr = 0
        self.cycle = 0
        self.host_period = (1, 20)
        self.host_on = False

    async def start(self, base, size, tail=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.rec_valid.value = 0
        dut.rec_data.value = 0
        dut.clear_err.value = 0
        dut.sum_taken.value = 0
        self.set_ring(base, size, tail)
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)

    def set_ring(self, base, size, tail):
        self.base, self.size, self.tail = base, size, tail
        self.dut.ring_base.value = base
        self.dut.ring_size.value = size
        self.dut.ring_tail.value = tail

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            self.drop_full += int(dut.drop_full.value)
            self.drop_uncorr += int(dut.drop_uncorr.value)
            self.written += int(dut.rec_written.value)
            valid, double = int(dut.evt_valid.value), int(dut.evt_dbl.value)
            self.events["double"] += bin(valid & double).count("1")
            self.events["single"] += bin(valid & ~double).count("1")
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.check_burst(int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
            flight = sum(1 for burst in self.bursts if not burst["done"])
            assert flight <= MAX_FLIGHT
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                next(burst for burst in self.bursts if not burst["done"])["done"] = True

    def check_burst(self, addr, length):
        start = (addr - self.base) // REC_BYTES
        assert start == self.issue_ptr, f"burst at record {start}, expected {self.issue_ptr}"
        assert addr % PAGE_BYTES + length * REC_BYTES <= PAGE_BYTES, "burst crosses 4 KB"
        assert start + length <= self.size, "burst crosses the ring end"
        free = (self.tail - self.issue_ptr - 1) % self.size
        assert length <= free, f"burst of {length} with {free} free"
        self.issue_ptr = (start + length) % self.size
        self.bursts.append({"addr": addr, "len": length, "cycle": self.cycle, "done": False})

    async def push(self, records, gap=lambda: 0):
        dut = self.dut
        for record in records:
            dut.rec_valid.value = 1
            dut.rec_data.value = record
            self.sent.append(record)
            await RisingEdge(dut.clk)
            dut.rec_valid.value = 0
            for _ in range(gap()):
                await RisingEdge(dut.clk)
        dut.rec_valid.value = 0

    def slot(self, index):
        return int.from_bytes(self.ram.read(self.base + index * REC_BYTES, REC_BYTES), "little")

    def head(self):
        return int(self.dut.ring_head.value)

    def consume(self):
        head = self.head()
        while self.tail != head:
            self.received.append(self.slot(self.tail))
            self.tail = (self.tail + 1) % self.size
        self.dut.ring_tail.value = self.tail

    async def host(self):
        self.host_on = True
        while self.host_on:
            await ClockCycles(self.dut.clk, random.randint(*self.host_period))
            self.consume()

    async def drain(self, expected, limit=20000):
        for _ in range(limit // 10):
            if len(self.received) >= expected:
                break
            await ClockCycles(self.dut.clk, 10)
        self.host_on = False
        await ClockCycles(self.dut.clk, 40)
        self.consume()


def pause_pattern(fraction):
    while True:
        yield random.random() < fraction


def ram_word(dut, address):
    handle = dut
    for name in RAM_PATH:
        handle = getattr(handle, name)
    return handle[address]


def find_record(dut, record, words):
    """FIFO RAM address whose low codeword holds the record."""
    mask = (1 << 128) - 1
    for address in range(words):
        value = ram_word(dut, address).value
        if value.is_resolvable and (int(value) & mask) == record:
            return address
    return None


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_order_wrap_backpressure(dut):
    """Records land in order across 4 KB boundaries and the ring end."""
    env = Env(dut)
    env.ram.aw_channel.set_pause_generator(pause_pattern(0.3))
    env.ram.w_channel.set_pause_generator(pause_pattern(0.3))
    env.ram.b_channel.set_pause_generator(pause_pattern(0.3))
    await env.start(base=0x13F40, size=100)
    cocotb.start_soon(env.host())
    records = [pixel_record(i) for i in range(600)]
    for start in range(0, len(records), 6):
        await env.push(records[start:start + 6])
        await ClockCycles(dut.clk, random.randint(0, 30))
    await env.drain(len(records))
    assert env.drop_full == 0 and env.drop_uncorr == 0
    assert env.received == records
    assert env.written == len(records)
    pages = {burst["addr"] // PAGE_BYTES for burst in env.bursts}
    assert len(pages) >= 2, "no 4 KB boundary exercised"
    assert any(burst["addr"] == env.base for burst in env.bursts[1:]), "ring never wrapped"


@cocotb.test()
async def test_back_to_back(dut):
    """A record every cycle is absorbed without drops when memory keeps up."""
    env = Env(dut)
    await env.start(base=0x2000, size=4096)
    env.host_period = (1, 4)
    cocotb.start_soon(env.host())
    records = [pixel_record(i) for i in range(400)]
    await env.push(records)
    await env.drain(len(records))
    assert env.drop_full == 0
    assert env.received == records
    assert env.written == len(records)


@cocotb.test()
async def test_full_ring(dut):
    """Full ring: writer waits, FIFO fills, drops counted, resumes in order."""
    env = Env(dut)
    size = 40
    await env.start(base=0x8000, size=size, tail=0)
    sentinel = bytes([0xA5]) * REC_BYTES
    env.ram.write(env.base, sentinel * size)
    records = [pixel_record(i) for i in range(400)]
    await env.push(records)
    await ClockCycles(dut.clk, 100)

    # ring holds size - 1 records and the rest waits or is dropped
    assert int(dut.wait_space.value) == 1
    assert env.head() == size - 1
    assert env.ram.read(env.base + (size - 1) * REC_BYTES, REC_BYTES) == sentinel
    assert [env.slot(i) for i in range(size - 1)] == records[:size - 1]
    accepted = len(records) - env.drop_full
    assert accepted >= size - 1 + 2 * int(dut.FIFO_WORDS.value)
    assert int(dut.dropped_since.value) == min(255, env.drop_full)

    # a drop in the cycle of the summary counts toward the next one
    dut.rec_valid.value = 1
    dut.rec_data.value = pixel_record(999)
    await RisingEdge(dut.clk)
    dut.rec_valid.value = 0
    dut.sum_taken.value = 1
    await RisingEdge(dut.clk)
    dut.sum_taken.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.dropped_since.value) == 1

    # freeing space a little at a time keeps the order
    env.host_period = (5, 40)
    cocotb.start_soon(env.host())
    await env.drain(accepted)
    assert env.received == records[:accepted]
    assert int(dut.wait_space.value) == 0


@cocotb.test()
async def test_slave_error(dut):
    """SLVERR stops the writer until the error is cleared."""
    env = Env(dut, ram_class=FailingRam)
    await env.start(base=0x4000, size=512)
    env.ram.bad_range = (0x4000 + 40 * REC_BYTES, 0x4000 + 41 * REC_BYTES)
    records = [pixel_record(i) for i in range(70)]
    cocotb.start_soon(env.host())
    await env.push(records[:40])
    await ClockCycles(dut.clk, 100)
    assert int(dut.err.value) == 0
    await env.push(records[40:60])
    await ClockCycles(dut.clk, 100)
    assert int(dut.err.value) == 1
    issued = len(env.bursts)
    await env.push(records[60:])
    await ClockCycles(dut.clk, 200)
    assert len(env.bursts) == issued, "burst issued while stopped"
    assert int(dut.err.value) == 1

    env.ram.bad_range = None
    dut.clear_err.value = 1
    await RisingEdge(dut.clk)
    dut.clear_err.value = 0
    await env.drain(len(records))
    assert int(dut.err.value) == 0

    # the refused burst holds the records of slots 40 onward up to its end
    failed = next(burst for burst in env.bursts if burst["addr"] <= 0x4000 + 40 * REC_BYTES
                  < burst["addr"] + burst["len"] * REC_BYTES)
    first = (failed["addr"] - 0x4000) // REC_BYTES
    lost = range(first, first + failed["len"])
    expected = [record for index, record in enumerate(records) if index not in lost]
    kept = [record for index, record in enumerate(env.received) if index not in lost]
    assert env.drop_full == 0
    assert kept == expected
    assert env.written == len(records) - failed["len"]


@cocotb.test()
async def test_uncorrectable_word(dut):
    """A double flip inside an issued burst gives a void record; a single flip is invisible."""
    env = Env(dut)
    await env.start(base=0x1000, size=256, tail=1)
    records = [pixel_record(i) for i in range(24)]
    await env.push(records)
    await ClockCycles(dut.clk, 20)
    assert env.head() == 0 and not env.bursts

    words = int(dut.FIFO_WORDS.value)
    double_at = find_record(dut, records[12], words)
    single_at = find_record(dut, records[16], words)
    assert double_at is not None and single_at is not None
    word = ram_word(dut, double_at)
    word.value = int(word.value) ^ 0b11
    word = ram_word(dut, single_at)
    word.value = int(word.value) ^ (1 << 37)

    env.tail = 0
    dut.ring_tail.value = 0
    await ClockCycles(dut.clk, 200)
    assert env.head() == len(records)
    ring = [env.slot(i) for i in range(len(records))]
    expected = list(records)
    expected[12] = 0
    assert ring == expected
    assert env.drop_uncorr == 1
    assert env.events == {"single": 1, "double": 1}
    assert env.written == len(records) - 1
    assert int(dut.dropped_since.value) == 1
    assert env.bursts[0]["len"] == MAX_BURST


@cocotb.test()
async def test_size_zero_idle(dut):
    """RING_SIZE 0 holds the writer idle; records are written once it is set."""
    env = Env(dut)
    await env.start(base=0x3000, size=0)
    records = [pixel_record(i) for i in range(10)]
    await env.push(records)
    await ClockCycles(dut.clk, 50)
    assert not env.bursts and env.head() == 0
    env.set_ring(0x3000, 64, 0)
    await ClockCycles(dut.clk, 100)
    assert env.head() == len(records)
    assert [env.slot(i) for i in range(len(records))] == records
