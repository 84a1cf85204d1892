# ============================================================================
# test_event_writer.py : event writer unit tests
# ============================================================================

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

from tmr_upsets import CopyUpsets

REC_BYTES = 16
PAGE_BYTES = 4096
MAX_BURST = 16
MAX_FLIGHT = 4
RAM_BYTES = 1 << 20
RAM_PATH = ("u_writer", "u_fifo", "u_edac_ram", "u_ram", "mem")
RESET_HOLD = 6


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
        dut.checks_off.value = 0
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
        if head >= self.size:
            # Only an upset of every copy moves HEAD past the ring end
            return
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


@cocotb.test()
async def test_response_in_reset(dut):
    """A response offered in reset is not taken, and the ring runs from the first cycle after."""
    env = Env(dut)
    await env.start(base=0x5000, size=256)
    cocotb.start_soon(env.host())
    before = [pixel_record(i) for i in range(20)]
    await env.push(before)
    await env.drain(len(before))
    assert env.received == before
    assert int(dut.m_axi_bready.value) == 1
    written = env.written

    # Reset in mid-run, with a response offered from its second cycle on
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.set_ring(env.base, env.size, 0)
    for cycle in range(RESET_HOLD):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.m_axi_bready.value) == 0, f"bready high in reset cycle {cycle}"
        await FallingEdge(dut.clk)
        if cycle == 0:
            dut.m_axi_bid.value = 0
            dut.m_axi_bresp.value = 0
            dut.m_axi_bvalid.value = 1
    dut.m_axi_bvalid.value = 0
    dut.rst_n.value = 1

    # Records from the first cycle after reset
    env.issue_ptr = 0
    env.received = []
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.m_axi_bready.value) == 1, "bready low in the first cycle after reset"
    await FallingEdge(dut.clk)
    cocotb.start_soon(env.host())
    after = [pixel_record(i) for i in range(100, 160)]
    await env.push(after)
    await env.drain(len(after))
    assert env.drop_full == 0 and env.drop_uncorr == 0
    assert env.received == after
    assert env.written - written == len(after)
    assert env.head() == len(after)
    assert all(burst["done"] for burst in env.bursts)


# ============================================================================
# Upsets in the FIFO's triplicated registers
# ============================================================================
FIFO_TMR = ("u_lo_valid_reg", "u_wr_ptr_reg", "u_rd_ptr_reg", "u_ram_words_reg", "u_ram_flags_reg",
            "u_read_reg", "u_out_wr_reg", "u_out_rd_reg", "u_out_count_reg", "u_out_bad_reg")
UPSET_GAP = (2, 9)
REPLAY_BASE = 0x6000
REPLAY_RING = 48
TRAFFIC_CYCLES = 5000
DRAIN_CYCLES = 1500
PORTS = ("m_axi_awvalid", "m_axi_awready", "m_axi_wvalid", "m_axi_wready", "m_axi_bvalid",
         "m_axi_bready", "ring_head", "drop_full", "drop_uncorr", "rec_written", "dropped_since",
         "err", "wait_space", "evt_valid", "evt_dbl")

# Payload ports, traced in the cycles of their valid only, because their
# flops keep the last run's values over a reset
PAYLOADS = (("m_axi_awvalid", ("m_axi_awaddr", "m_axi_awlen")),
            ("m_axi_wvalid", ("m_axi_wdata", "m_axi_wlast")))


class Traffic:
    """Pushes, host reads and memory stalls of one run, drawn once and replayed.

    With the host away and records back to back the ring fills, then the FIFO,
    and pushes are dropped. A quick host with lone records keeps the FIFO near
    empty and sends records through the bypass. Mixed stretches lie between.
    The first stretch fills, so every RAM word is written early.
    """

    KINDS = {
        "fill":    {"length": (150, 300), "host": None,    "stall": 0.5, "push": 0.9},
        "trickle": {"length": (300, 700), "host": (1, 4),  "stall": 0.1, "push": 0.04},
        "mixed":   {"length": (300, 700), "host": (5, 40), "stall": 0.4, "push": None},
    }

    def __init__(self, rng, cycles=TRAFFIC_CYCLES, drain=DRAIN_CYCLES):
        self.cycles = cycles + drain
        self.push = [None] * self.cycles
        self.read = [False] * self.cycles
        self.pause = {channel: [False] * self.cycles for channel in ("aw", "w", "b")}
        self.records = []
        cycle = 0
        kind = "fill"
        while cycle < cycles:
            plan = dict(self.KINDS[kind])
            end = min(cycles, cycle + rng.randint(*plan.pop("length")))
            self.stretch(rng, cycle, end, **plan)
            cycle = end
            kind = rng.choice(sorted(self.KINDS))
        self.stretch(rng, cycles, self.cycles, host=(2, 6), stall=0.2, push=0.0)

    def stretch(self, rng, start, end, host, stall, push):
        next_read = start
        burst = 0
        for cycle in range(start, end):
            for channel in self.pause.values():
                channel[cycle] = rng.random() < stall
            if host is not None and cycle >= next_read:
                self.read[cycle] = True
                next_read = cycle + rng.randint(*host)
            if push is None:
                if burst == 0 and rng.random() < 0.08:
                    burst = rng.randint(1, 12)
                take = burst > 0
                burst -= int(take)
            else:
                take = rng.random() < push
            if take:
                seq = len(self.records)
                self.push[cycle] = (1 << 126) | ((seq & 0xFFFF) << 96) | rng.getrandbits(96)
                self.records.append(self.push[cycle])


class CheckedRam(AxiRamWrite):
    """Memory that counts a burst it refuses (a 4 KB crossing or a misplaced
    WLAST) rather than failing the test from its own coroutine, so that a run
    with every copy of a register upset still reaches its comparison. It takes
    no further burst until the next reset."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.refused = 0

    async def _process_write(self):
        try:
            await super()._process_write()
        except AssertionError:
            self.refused += 1


class Trace:
    """Every port in every cycle, the W beats and the records the host read."""

    def __init__(self):
        self.ports = []
        self.beats = []
        self.received = []
        self.drop_full = 0
        self.drop_uncorr = 0
        self.refused = 0


def first_difference(reference, run):
    index = next((i for i, (a, b) in enumerate(zip(reference, run)) if a != b),
                 min(len(reference), len(run)))
    return f"first at {index} of {len(reference)} and {len(run)}"


def differences(reference, run):
    """What a run changed against the reference run, by kind, empty when nothing."""
    found = {}
    if run.beats != reference.beats:
        found["beats"] = f"W beats differ, {first_difference(reference.beats, run.beats)}"
    if run.received != reference.received:
        found["records"] = (f"records read by the host differ, "
                            f"{first_difference(reference.received, run.received)}")
    if (run.drop_full, run.drop_uncorr) != (reference.drop_full, reference.drop_uncorr):
        found["drops"] = (f"drops {run.drop_full} full and {run.drop_uncorr} uncorrectable, "
                          f"{reference.drop_full} and {reference.drop_uncorr} without upsets")
    if run.ports != reference.ports:
        found["ports"] = f"ports differ, cycle {first_difference(reference.ports, run.ports)}"
    if run.refused != reference.refused:
        found["refused"] = f"{run.refused} bursts refused by the memory, {reference.refused} without"
    return found


class ReplayBench:
    """Replays one traffic plan from reset and traces the ports of every cycle."""

    def __init__(self, dut, traffic):
        self.dut = dut
        self.traffic = traffic
        self.ports = [getattr(dut, name) for name in PORTS]
        self.payloads = [(getattr(dut, valid), [getattr(dut, name) for name in payload])
                         for valid, payload in PAYLOADS]
        self.env = Env(dut, ram_class=CheckedRam)
        self.hold_reset()
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    def hold_reset(self, checks_off=False):
        dut = self.dut
        dut.rst_n.value = 0
        dut.rec_valid.value = 0
        dut.rec_data.value = 0
        dut.clear_err.value = 0
        dut.sum_taken.value = 0
        dut.checks_off.value = int(checks_off)
        self.env.set_ring(REPLAY_BASE, REPLAY_RING, 0)

    async def reset(self, checks_off=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.hold_reset(checks_off)
        await ClockCycles(dut.clk, 5)
        ram = self.env.ram
        for channel, name in ((ram.aw_channel, "aw"), (ram.w_channel, "w"), (ram.b_channel, "b")):
            channel.set_pause_generator(itertools.chain(self.traffic.pause[name],
                                                        itertools.repeat(False)))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, upsets=None, checks_off=False):
        """One run of the whole plan from reset, with upsets if given."""
        dut = self.dut
        env = self.env
        traffic = self.traffic
        trace = Trace()
        env.received = trace.received
        await self.reset(checks_off)
        refused = env.ram.refused
        if upsets is not None:
            cocotb.start_soon(upsets.run(traffic.cycles))
        for cycle in range(traffic.cycles):
            record = traffic.push[cycle]
            dut.rec_valid.value = int(record is not None)
            if record is not None:
                dut.rec_data.value = record
            if traffic.read[cycle]:
                env.consume()
            await RisingEdge(dut.clk)
            await ReadOnly()
            sample = [str(port.value) for port in self.ports]
            for valid, payload in self.payloads:
                if int(valid.value):
                    sample += [str(port.value) for port in payload]
            trace.ports.append(tuple(sample))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                trace.beats.append(int(dut.m_axi_wdata.value))
            trace.drop_full += int(dut.drop_full.value)
            trace.drop_uncorr += int(dut.drop_uncorr.value)
            await FallingEdge(dut.clk)
        env.consume()
        trace.refused = env.ram.refused - refused
        return trace


def resolve(root, path):
    """Handle of a dotted path below root, generate block indices included."""
    handle = root
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = getattr(handle, name)[int(index)]
        else:
            handle = getattr(handle, part)
    return handle


def copy_storage(root, name, copy):
    return getattr(resolve(root, name), f"u_copy_{copy}").q_r


def fifo_fill(fifo):
    """The FIFO's fill, as one label."""
    held = (int(fifo.lo_valid_r.value) + 2 * int(fifo.ram_words_r.value)
            + 2 * int(fifo.flight.value) + int(fifo.out_count_r.value))
    if int(fifo.ram_full.value):
        return ("ram full",)
    if held == 0:
        return ("empty",)
    return ("near empty",) if held <= 2 else ("between",)


class TripleUpset:
    """Flips one bit in all three copies of a register once, in the first cycle from
    a given one where the pick finds a bit whose flip must show."""

    def __init__(self, dut, root, name, pick, start):
        self.dut = dut
        self.root = root
        self.name = name
        self.pick = pick
        self.start = start
        self.done = None

    async def run(self, cycles):
        root = self.root
        await ClockCycles(self.dut.clk, self.start, rising=False)
        for cycle in range(self.start, cycles):
            bit = self.pick(root)
            if bit is not None:
                for copy in range(3):
                    storage = copy_storage(root, self.name, copy)
                    storage.value = int(storage.value) ^ (1 << bit)
                self.done = (cycle, bit)
                return
            await FallingEdge(self.dut.clk)


def value(signal):
    return int(signal.value)


# Register, and the bit to flip in a cycle where the flip of all three
# copies must lose, repeat or reorder a record (None to wait)
NEGATIVE_PICKS = (
    ("u_lo_valid_reg", lambda f: 0 if value(f.lo_valid_r) else None),
    ("u_wr_ptr_reg", lambda f: 0 if value(f.ram_words_r) >= 1 else None),
    ("u_rd_ptr_reg", lambda f: 0 if value(f.ram_words_r) >= 2 else None),
    ("u_ram_words_reg", lambda f: 0 if value(f.ram_words_r) >= 1 else None),
    ("u_ram_flags_reg",
     lambda f: 0 if value(f.ram_empty) and value(f.read_room) and not value(f.pair) else None),
    ("u_read_reg", lambda f: 1 if value(f.read_r) == 0 else None),
    ("u_out_wr_reg", lambda f: 0 if value(f.out_count_r) >= 1 else None),
    ("u_out_rd_reg", lambda f: 0 if value(f.out_count_r) >= 2 else None),
    ("u_out_count_reg", lambda f: 0 if value(f.out_count_r) >= 1 else None),
    ("u_out_bad_reg", lambda f: value(f.out_rd_r) if value(f.out_count_r) >= 1 else None),
)


@cocotb.test()
async def test_fifo_copy_upsets(dut):
    """Single copy upsets in the FIFO's control change no port in any cycle."""
    rng = random.Random(random.getrandbits(32))
    bench = ReplayBench(dut, Traffic(rng))
    reference = await bench.run()
    records = bench.traffic.records
    assert reference.drop_uncorr == 0
    assert reference.drop_full > 0, "the FIFO never filled"
    assert len(reference.received) + reference.drop_full == len(records), "records left over"
    kept = iter(records)
    assert all(record in kept for record in reference.received), "records out of push order"

    fifo = dut.u_writer.u_fifo
    upsets = CopyUpsets(dut, rng, [resolve(fifo, name) for name in FIFO_TMR], clock=dut.clk,
                        gap=UPSET_GAP, classify=lambda: fifo_fill(fifo))
    run = await bench.run(upsets)
    dut._log.info("%d records, %d dropped, %d flips over %d bits of the copies, each bit "
                  "%d to %d times, fill at the flips %s", len(records), reference.drop_full,
                  upsets.flips, len(upsets.targets), min(upsets.hits.values()),
                  max(upsets.hits.values()), dict(upsets.labels))
    assert not differences(reference, run), differences(reference, run)
    assert len(upsets.hits) == len(upsets.targets), "some copy bits never flipped"
    assert min(upsets.hits.values()) >= 5
    assert all(upsets.labels[state] >= 20 for state in ("ram full", "empty", "near empty",
                                                         "between")), dict(upsets.labels)


@cocotb.test()
async def test_fifo_triple_upsets_seen(dut):
    """Negative control: one bit flipped in all three copies is seen by the same check."""
    rng = random.Random(random.getrandbits(32))
    bench = ReplayBench(dut, Traffic(rng))
    reference = await bench.run()
    for name, pick in NEGATIVE_PICKS:
        upset = TripleUpset(dut, dut.u_writer.u_fifo, name, pick,
                            start=rng.randint(1500, TRAFFIC_CYCLES - 500))
        run = await bench.run(upset, checks_off=True)
        assert upset.done is not None, f"{name}: no cycle to flip"
        found = differences(reference, run)
        dut._log.info("%s bit %d in all copies at cycle %d: %s", name, upset.done[1],
                      upset.done[0], "; ".join(found.values()))
        assert {"beats", "records", "drops"} & set(found), \
            f"{name}: the record stream and drops did not change"
    await bench.reset()


# ============================================================================
# Upsets in the writer's triplicated registers
# ============================================================================
WRITER_TMR = ("u_rec_valid_reg", "u_ctl_reg", "u_size_reg", "u_sample_reg", "u_span_reg",
              "u_limit_reg", "u_len_reg", "u_issue_ptr_reg", "u_head_reg", "u_avail_reg",
              "u_aw_index_reg", "u_w_index_reg", "u_b_index_reg", "u_beat_reg", "u_bready_reg",
              "u_err_reg", "u_written_reg", "u_dropped_reg") + tuple(
                  f"g_burst[{slot}].{name}" for slot in range(MAX_FLIGHT)
                  for name in ("u_issued_reg", "u_good_reg"))

# Long enough for every copy bit to be flipped at least three times
WRITER_TRAFFIC_CYCLES = 36000
WRITER_FLIPS_LEAST = 3

# Sizing states, the wait flag below the state in the control register, the
# lowest record bit of the burst address in the first sizing stage (above
# the offset and base tops of 14 bits each and the address carry), and the
# lowest size bit of the high halves of the sizing sums
SIZE_HIGH = 1
SIZE_LEN = 3
SIZE_ISSUE = 4
ADDR_LOW_BIT = 29
SIZE_HIGH_BIT = 16
INDEX_MOD = 2 * MAX_FLIGHT
WRITER_CONDITIONS = ("aw stall", "w stall", "b wait", "ring full", "fifo full", "wrap")


def tmr_instances(root, prefix=""):
    """Paths of the ino_tmr_reg instances below root, the FIFO left out."""
    found = []
    for child in root:
        if not isinstance(child, (HierarchyObject, HierarchyArrayObject)) or child._name == "u_fifo":
            continue
        path = f"{prefix}.{child._name}" if prefix else child._name
        if isinstance(child, HierarchyArrayObject):
            for element in child:
                found += tmr_instances(element, f"{prefix}.{element._name}" if prefix
                                       else element._name)
        elif child._def_name == "ino_tmr_reg":
            found.append(path)
        else:
            found += tmr_instances(child, path)
    return found


def size_state(writer):
    return value(writer.ctl_r) >> 1


def slots_from(writer, first, last):
    """Burst slots from index first up to index last, last excluded."""
    start = value(getattr(writer, first))
    count = (value(getattr(writer, last)) - start) % INDEX_MOD
    return [(start + k) % MAX_FLIGHT for k in range(count)]


def writer_conditions(writer):
    """Labels of the conditions that a flip lands in."""
    labels = []
    if value(writer.o_m_axi_awvalid) and not value(writer.i_m_axi_awready):
        labels.append("aw stall")
    if value(writer.o_m_axi_wvalid) and not value(writer.i_m_axi_wready):
        labels.append("w stall")
    if value(writer.w_index_r) != value(writer.b_index_r) and not value(writer.i_m_axi_bvalid):
        labels.append("b wait")
    if value(writer.ctl_r) & 1:
        labels.append("ring full")
    if value(writer.u_fifo.ram_full):
        labels.append("fifo full")
    if value(writer.issue_ptr_r) == 0 and value(writer.in_flight) != 0:
        labels.append("wrap")
    return labels


def limit_pick(writer):
    """A bit of the length limits that shortens the burst about to be issued."""
    if size_state(writer) != SIZE_LEN or not value(writer.issue_go):
        return None
    chosen = value(writer.len_sel)
    limits = value(writer.u_limit_reg.o_q)
    for offset in (11, 6, 0):
        field = (limits >> offset) & 0x1F
        if field and field - (1 << (field.bit_length() - 1)) < chosen:
            return offset + field.bit_length() - 1
    return None


def pass_issues(writer):
    """Free space, room to the ring end and records for a burst in this pass,
    from the TAIL of this cycle, which a sizing pass sampled a cycle before."""
    size = value(writer.size_r)
    pointer = value(writer.issue_ptr_r)
    free = (value(writer.i_ring_tail) - pointer - 1) % size if size else 0
    room = size - pointer
    ready = value(writer.in_flight) < MAX_FLIGHT and not value(writer.err_r)
    return ready, free, room, value(writer.avail_r)


def size_pick(writer):
    """A high bit of the size, in a pass whose burst would end at the ring end
    and that has records and space for a longer one."""
    if size_state(writer) != SIZE_HIGH:
        return None
    ready, free, room, avail = pass_issues(writer)
    return SIZE_HIGH_BIT if ready and room < min(free, avail, MAX_BURST) else None


def sample_pick(writer):
    """The lowest record bit of the burst address, in a pass that issues."""
    if size_state(writer) != SIZE_HIGH:
        return None
    ready, free, _, avail = pass_issues(writer)
    return ADDR_LOW_BIT if ready and free and avail else None


def len_pick(writer):
    """The lowest set bit of a burst length that is not a power of two, while
    the burst is offered, so the length shortens and stays legal."""
    length = value(writer.len_r)
    if size_state(writer) != SIZE_ISSUE or length & (length - 1) == 0:
        return None
    return 1 + (length & -length).bit_length() - 1


def slot_pick(first, last, slot, bit):
    return lambda w: bit if slot in slots_from(w, first, last) else None


# Register, and the bit to flip in a cycle where the flip of all three
# copies should change a port (None to wait). The size and first stage picks
# judge the pass from a TAIL that the host may have moved since the pass
# sampled it, so each register gets a few tries from different cycles.
WRITER_PICKS = (
    ("u_rec_valid_reg", lambda w: 0),
    ("u_ctl_reg", lambda w: 3 if size_state(w) == SIZE_ISSUE else None),
    ("u_size_reg", size_pick),
    ("u_sample_reg", sample_pick),
    ("u_span_reg", lambda w: 4 if size_state(w) == SIZE_ISSUE else None),
    ("u_limit_reg", limit_pick),
    ("u_len_reg", len_pick),
    ("u_issue_ptr_reg", lambda w: 0),
    ("u_head_reg", lambda w: 0),
    ("u_avail_reg", lambda w: 0),
    ("u_aw_index_reg", lambda w: 0),
    ("u_w_index_reg", lambda w: 0),
    ("u_b_index_reg", lambda w: 0),
    ("u_beat_reg", lambda w: 5 if value(w.w_pending) else None),
    ("u_bready_reg", lambda w: 0 if value(w.i_m_axi_bvalid) else None),
    ("u_err_reg", lambda w: 0),
    ("u_written_reg", lambda w: 0 if value(w.written_r) >= 2 else None),
    ("u_dropped_reg", lambda w: 7),
) + tuple((f"g_burst[{slot}].u_issued_reg", slot_pick("b_index_r", "aw_index_r", slot, 0))
          for slot in range(MAX_FLIGHT)) + tuple(
              (f"g_burst[{slot}].u_good_reg", slot_pick("b_index_r", "w_index_r", slot, 0))
              for slot in range(MAX_FLIGHT))
WRITER_TRIES = 4


@cocotb.test()
async def test_writer_copy_upsets(dut):
    """Single copy upsets in the writer's own control change no port in any cycle."""
    rng = random.Random(random.getrandbits(32))
    bench = ReplayBench(dut, Traffic(rng, cycles=WRITER_TRAFFIC_CYCLES))
    writer = dut.u_writer
    found = sorted(tmr_instances(writer))
    assert found == sorted(WRITER_TMR), f"triplicated registers {found}"

    reference = await bench.run()
    records = bench.traffic.records
    assert reference.drop_uncorr == 0
    assert reference.drop_full > 0, "the FIFO never filled"
    assert len(reference.received) + reference.drop_full == len(records), "records left over"
    kept = iter(records)
    assert all(record in kept for record in reference.received), "records out of push order"

    upsets = CopyUpsets(dut, rng, [resolve(writer, name) for name in WRITER_TMR], clock=dut.clk,
                        gap=UPSET_GAP, classify=lambda: writer_conditions(writer))
    run = await bench.run(upsets)
    dut._log.info("%d records, %d dropped, %d flips over %d bits of the copies, each bit "
                  "%d to %d times, conditions at the flips %s", len(records), reference.drop_full,
                  upsets.flips, len(upsets.targets), min(upsets.hits.values()),
                  max(upsets.hits.values()), dict(upsets.labels))
    assert not differences(reference, run), differences(reference, run)
    assert len(upsets.hits) == len(upsets.targets), "some copy bits never flipped"
    assert min(upsets.hits.values()) >= WRITER_FLIPS_LEAST
    assert all(upsets.labels[label] >= 20 for label in WRITER_CONDITIONS), dict(upsets.labels)


@cocotb.test()
async def test_writer_triple_upsets_seen(dut):
    """Negative control: one bit flipped in all three copies of each writer register is seen."""
    rng = random.Random(random.getrandbits(32))
    bench = ReplayBench(dut, Traffic(rng))
    reference = await bench.run()
    writer = dut.u_writer
    assert sorted(name for name, _ in WRITER_PICKS) == sorted(WRITER_TMR)
    for name, pick in WRITER_PICKS:
        for attempt in range(1, WRITER_TRIES + 1):
            upset = TripleUpset(dut, writer, name, pick,
                                start=rng.randint(1500, TRAFFIC_CYCLES - 500))
            run = await bench.run(upset, checks_off=True)
            assert upset.done is not None, f"{name}: no cycle to flip"
            found = differences(reference, run)
            if found:
                break
        dut._log.info("%s bit %d in all copies at cycle %d, try %d: %s", name, upset.done[1],
                      upset.done[0], attempt, "; ".join(found.values()) or "no change")
        assert found, f"{name}: no port changed in {WRITER_TRIES} tries"
    await bench.reset()
