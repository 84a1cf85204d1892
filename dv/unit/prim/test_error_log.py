# ============================================================================
# test_error_log.py : event counters, log order and overflow, register window
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

EVT_W = 38
MEM_KINDS = 9
LOG_DEPTH = 16
LOG_STATUS = 0x100
LOG_BASE = 0x140
ACK_TIMEOUT = 16


def pack_event(dbl=0, lost=0, sweep=0, mem=0, inst=0, addr=0, syndrome=0):
    return ((1 << 37) | (dbl << 36) | (lost << 35) | (sweep << 34) | (mem << 30)
            | (inst << 26) | (addr << 10) | syndrome)


def log_word(event):
    valid_bits = event & ((1 << 37) - 1)
    dbl = (valid_bits >> 36) & 1
    lost = (valid_bits >> 35) & 1
    sweep = (valid_bits >> 34) & 1
    mem = (valid_bits >> 30) & 0xF
    inst = (valid_bits >> 26) & 0xF
    addr = (valid_bits >> 10) & 0xFFFF
    syndrome = valid_bits & 0x3FF
    word0 = (dbl << 31) | (lost << 30) | (sweep << 29) | (mem << 24) | (inst << 20) | syndrome
    return word0, addr


class ErrorLog:
    def __init__(self, dut):
        self.dut = dut
        self.n_src = int(dut.N_SRC.value)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.counts = [[0, 0, 0] for _ in range(MEM_KINDS)]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2, "ns").start())
        self.dut.i_rst_n.value = 0
        self.dut.i_evt.value = 0
        self.dut.i_clear.value = 0
        self.dut.i_host.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def random_event(self):
        dbl = int(self.rng.random() < 0.3)
        return pack_event(dbl=dbl, lost=int(not dbl and self.rng.random() < 0.3),
                          sweep=self.rng.getrandbits(1), mem=self.rng.randrange(MEM_KINDS),
                          inst=self.rng.getrandbits(4), addr=self.rng.getrandbits(16),
                          syndrome=self.rng.getrandbits(10))

    def count(self, event):
        mem = (event >> 30) & 0xF
        if (event >> 36) & 1:
            self.counts[mem][1] += 1
        else:
            self.counts[mem][0] += 1
        if (event >> 35) & 1:
            self.counts[mem][2] += 1

    async def cycle(self, events=None, clear=0):
        """Drive one cycle of events (source index -> packed event)."""
        events = events or {}
        word = 0
        for src, event in events.items():
            word |= event << (EVT_W * src)
            self.count(event)
        self.dut.i_evt.value = word
        self.dut.i_clear.value = clear
        await FallingEdge(self.dut.i_clk)
        self.dut.i_evt.value = 0
        self.dut.i_clear.value = 0
        return int(self.dut.o_corr.value), int(self.dut.o_uncorr.value)

    async def access(self, addr, we=0, wdata=0):
        self.dut.i_host.value = (1 << 49) | (we << 48) | (addr << 32) | wdata
        await FallingEdge(self.dut.i_clk)
        self.dut.i_host.value = 0
        for _ in range(ACK_TIMEOUT):
            rsp = int(self.dut.o_host.value)
            if rsp >> 33:
                return (rsp >> 32) & 1, rsp & 0xFFFFFFFF
            await FallingEdge(self.dut.i_clk)
        raise AssertionError(f"no ack for 0x{addr:x}")

    async def read(self, addr):
        err, data = await self.access(addr)
        assert not err, f"read 0x{addr:x} refused"
        return data

    async def settle(self):
        for _ in range(6):
            await self.cycle()

    async def check_counters(self):
        for mem in range(MEM_KINDS):
            for kind in range(3):
                got = await self.read(16 * mem + 4 * kind)
                assert got == self.counts[mem][kind] & 0xFFFFFFFF, \
                    f"mem {mem} counter {kind}: {got} != {self.counts[mem][kind]}"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def simultaneous_events_counted(dut):
    log = ErrorLog(dut)
    await log.start()
    pulses = []
    expected = []
    for _ in range(300):
        sources = log.rng.sample(range(log.n_src), log.rng.randrange(log.n_src + 1))
        events = {s: log.random_event() for s in sources}
        expected.append((int(any(not (e >> 36) & 1 for e in events.values())),
                         int(any((e >> 36) & 1 for e in events.values()))))
        pulses.append(await log.cycle(events))
    # every source at once, all one kind
    for mem in range(MEM_KINDS):
        events = {s: pack_event(mem=mem, lost=1) for s in range(log.n_src)}
        expected.append((1, 0))
        pulses.append(await log.cycle(events))
    await log.settle()
    await log.check_counters()
    # pulses follow the events by one more edge than the input register
    assert pulses[1:] == expected[:-1], "corrected or uncorrectable pulse mismatch"


@cocotb.test()
async def log_order_and_overflow(dut):
    log = ErrorLog(dut)
    await log.start()
    logged = []
    for step in range(10):
        sources = sorted(log.rng.sample(range(log.n_src), 1 + (step % 2)))
        events = {s: log.random_event() for s in sources}
        logged.append(events[sources[0]])
        await log.cycle(events)
        if step == 0:
            await log.settle()
            status = await log.read(LOG_STATUS)
            assert status == 1, "single event must not overflow"
    await log.settle()
    status = await log.read(LOG_STATUS)
    assert status & 0x1F == 10 and status >> 8 & 1, f"status {status:x}"
    for i, event in enumerate(logged):
        word0, addr = log_word(event)
        assert await log.read(LOG_BASE + 8 * i) == word0, f"entry {i} word 0"
        assert await log.read(LOG_BASE + 8 * i + 4) == addr, f"entry {i} address"
    assert await log.read(LOG_BASE + 8 * 10) == 0, "empty entry reads 0"

    # clear keeps counters, then fill past the end
    await log.cycle(clear=1)
    await log.settle()
    assert await log.read(LOG_STATUS) == 0
    logged = []
    for _ in range(LOG_DEPTH):
        event = log.random_event()
        logged.append(event)
        await log.cycle({log.n_src - 1: event})
    await log.settle()
    assert await log.read(LOG_STATUS) == LOG_DEPTH, "full log, no overflow yet"
    await log.cycle({0: log.random_event()})
    await log.settle()
    assert await log.read(LOG_STATUS) == LOG_DEPTH | 0x100
    for i, event in enumerate(logged):
        assert await log.read(LOG_BASE + 8 * i) == log_word(event)[0]
    await log.check_counters()


@cocotb.test()
async def window_refusals(dut):
    log = ErrorLog(dut)
    await log.start()
    for addr in [0x000, 0x100, 0x140]:
        err, data = await log.access(addr, we=1, wdata=0xFFFFFFFF)
        assert err == 1 and data == 0, f"write 0x{addr:x} accepted"
    for addr in [0x00C, 0x08C, 0x090, 0x0FC, 0x104, 0x13C, 0x1C0, 0x002, 0xFFFC]:
        err, data = await log.access(addr)
        assert err == 1 and data == 0, f"read 0x{addr:x} not refused"
    assert await log.read(0x088) == 0
