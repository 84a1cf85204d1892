# ============================================================================
# test_edac_ram.py : SECDED RAM wrapper, latency, write-back and sweep
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from secded_model import Code

EVT_W = 38
LATENCY_TICKS = 1


# ============================================================================
# Harness
# ============================================================================
def decode_event(word):
    return {
        "valid": (word >> 37) & 1,
        "dbl": (word >> 36) & 1,
        "lost": (word >> 35) & 1,
        "sweep": (word >> 34) & 1,
        "mem": (word >> 30) & 0xF,
        "inst": (word >> 26) & 0xF,
        "addr": (word >> 10) & 0xFFFF,
        "syndrome": word & 0x3FF,
    }


def resolved(value):
    return int(value) if value.is_resolvable else None


class EdacRam:
    def __init__(self, dut):
        self.dut = dut
        self.words = int(dut.WORDS.value)
        self.data_w = int(dut.DATA_W.value)
        self.split = int(dut.SPLIT.value)
        self.write_back = int(dut.WRITE_BACK.value)
        self.sweep = int(dut.SWEEP.value)
        self.part_w = self.data_w // self.split
        self.code = Code(self.part_w)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.model = {}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2, "ns").start())
        self.dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(3):
            await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def idle_inputs(self, free=0, sweep_en=1):
        self.dut.i_req.value = 0
        self.dut.i_we.value = 0
        self.dut.i_addr.value = 0
        self.dut.i_wdata.value = 0
        self.dut.i_free.value = free
        self.dut.i_sweep_en.value = sweep_en

    async def tick(self, req=0, we=0, addr=0, wdata=0, free=0, sweep_en=1):
        """Apply inputs for one rising edge and return the outputs after it."""
        self.dut.i_req.value = req
        self.dut.i_we.value = we
        self.dut.i_addr.value = addr
        self.dut.i_wdata.value = wdata
        self.dut.i_free.value = free
        self.dut.i_sweep_en.value = sweep_en
        if req and we:
            self.model[addr] = wdata
        await FallingEdge(self.dut.i_clk)
        evt = int(self.dut.o_evt.value)
        return {
            "rvalid": int(self.dut.o_rvalid.value),
            "rdata": resolved(self.dut.o_rdata.value),
            "rerr": int(self.dut.o_rerr.value),
            "evt": [decode_event(evt >> (EVT_W * p)) for p in range(self.split)],
            "sweep_dbl": int(self.dut.o_sweep_dbl.value),
        }

    # Stored word {check bits of each part, data}
    def encode(self, data):
        mask = (1 << self.part_w) - 1
        checks = 0
        for p in range(self.split):
            checks |= self.code.check((data >> (p * self.part_w)) & mask) << (p * self.code.check_w)
        return (checks << self.data_w) | data

    def data_bit(self, part, bit):
        return part * self.part_w + bit

    def stored(self, addr):
        return int(self.dut.u_ram.mem[addr].value)

    async def flip(self, addr, *bits):
        """Upset stored bits; the write lands before the next edge."""
        word = self.stored(addr)
        for bit in bits:
            word ^= 1 << bit
        self.dut.u_ram.mem[addr].value = word
        await Timer(1, "ps")

    async def fill(self):
        for addr in range(self.words):
            await self.tick(req=1, we=1, addr=addr, wdata=self.rng.getrandbits(self.data_w))
        await self.tick()

    async def read(self, addr, free_after=0):
        """One owner read, then idle ticks, returning the output tick list."""
        outs = [await self.tick(req=1, addr=addr)]
        for _ in range(LATENCY_TICKS):
            outs.append(await self.tick(free=free_after))
        return outs


async def setup(dut):
    ram = EdacRam(dut)
    await ram.start()
    await ram.fill()
    return ram


def expect_read(ram, outs, addr, data, rerr=0):
    assert outs[0]["rvalid"] == 0, "read data one cycle early"
    last = outs[LATENCY_TICKS]
    assert last["rvalid"] == 1, "read data not at request + 2"
    assert last["rdata"] == data, f"addr {addr}: {last['rdata']:x} != {data:x}"
    assert last["rerr"] == rerr


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def clean_latency(dut):
    ram = await setup(dut)
    addrs = [ram.rng.randrange(ram.words) for _ in range(200)]
    pending = []
    for cycle, addr in enumerate(addrs + [None] * (LATENCY_TICKS + 1)):
        out = await ram.tick(req=int(addr is not None), addr=addr or 0)
        pending.append(addr)
        due = pending[-1 - LATENCY_TICKS] if len(pending) > LATENCY_TICKS else None
        assert out["rvalid"] == int(due is not None), f"cycle {cycle}"
        if due is not None:
            assert out["rdata"] == ram.model[due]
            assert out["rerr"] == 0
            assert not any(e["valid"] for e in out["evt"])


@cocotb.test()
async def single_and_double_latency(dut):
    ram = await setup(dut)
    for _ in range(40):
        addr = ram.rng.randrange(ram.words)
        part = ram.rng.randrange(ram.split)
        bit = ram.rng.randrange(ram.code.code_w)
        cell = ram.data_bit(part, bit) if bit < ram.part_w else \
            ram.data_w + part * ram.code.check_w + bit - ram.part_w
        await ram.flip(addr, cell)
        outs = await ram.read(addr)
        expect_read(ram, outs, addr, ram.model[addr])
        evt = outs[LATENCY_TICKS]["evt"][part]
        assert evt["valid"] and not evt["dbl"] and not evt["sweep"]
        assert evt["addr"] == addr and evt["mem"] == int(dut.MEM.value)
        assert evt["inst"] == int(dut.INST.value)
        assert evt["syndrome"] == ram.code.bit_column(bit)
        await ram.flip(addr, cell)
    for _ in range(20):
        addr = ram.rng.randrange(ram.words)
        part = ram.rng.randrange(ram.split)
        a, b = ram.rng.sample(range(ram.part_w), 2)
        await ram.flip(addr, ram.data_bit(part, a), ram.data_bit(part, b))
        outs = await ram.read(addr)
        assert outs[LATENCY_TICKS]["rvalid"] == 1 and outs[0]["rvalid"] == 0
        assert outs[LATENCY_TICKS]["rerr"] == 1 << part
        evt = outs[LATENCY_TICKS]["evt"][part]
        assert evt["valid"] and evt["dbl"] and not evt["lost"]
        # rewrite, so the next uncorrectable word is reported again
        await ram.tick(req=1, we=1, addr=addr, wdata=ram.model[addr])


@cocotb.test()
async def writeback_in_next_free_cycle(dut):
    ram = await setup(dut)
    addr, other = 5, 9
    await ram.flip(addr, 3)
    await ram.tick(req=1, addr=addr)
    for _ in range(6):
        out = await ram.tick(req=1, addr=other)
        assert ram.stored(addr) != ram.encode(ram.model[addr]), "written back while busy"
    assert out["evt"][0]["lost"] == 0
    await ram.tick(free=1)
    if ram.write_back:
        assert ram.stored(addr) == ram.encode(ram.model[addr]), "not written back"
    else:
        for _ in range(4):
            await ram.tick(free=1)
        assert ram.stored(addr) != ram.encode(ram.model[addr]), "written back with WRITE_BACK 0"


@cocotb.test()
async def owner_write_cancels_writeback(dut):
    ram = await setup(dut)
    addr = 7
    await ram.flip(addr, 1)
    await ram.tick(req=1, addr=addr)
    await ram.tick(req=1, addr=0)
    await ram.tick(req=1, addr=0)
    await ram.tick(req=1, we=1, addr=addr, wdata=0x5A5A5A5A & ((1 << ram.data_w) - 1))
    for _ in range(4):
        await ram.tick(free=1)
    assert ram.stored(addr) == ram.encode(ram.model[addr]), "stale write-back"
    # write in the decode cycle of the read
    await ram.flip(addr, 2)
    await ram.tick(req=1, addr=addr)
    await ram.tick(req=1, we=1, addr=addr, wdata=0x0F0F & ((1 << ram.data_w) - 1))
    for _ in range(4):
        await ram.tick(free=1)
    assert ram.stored(addr) == ram.encode(ram.model[addr]), "stale write-back"


@cocotb.test()
async def second_correction_lost(dut):
    ram = await setup(dut)
    first, second = 3, 4
    await ram.flip(first, 0)
    await ram.flip(second, 0)
    outs = [await ram.tick(req=1, addr=first), await ram.tick(req=1, addr=second)]
    outs += [await ram.tick(req=1, addr=0), await ram.tick(req=1, addr=0)]
    assert outs[1]["evt"][0]["valid"] and outs[1]["evt"][0]["addr"] == first
    assert outs[2]["evt"][0]["valid"] and outs[2]["evt"][0]["addr"] == second
    assert outs[1]["evt"][0]["lost"] == 0
    assert outs[2]["evt"][0]["lost"] == ram.write_back
    await ram.tick(free=1)
    await ram.tick(free=1)
    assert (ram.stored(first) == ram.encode(ram.model[first])) == bool(ram.write_back)
    assert ram.stored(second) != ram.encode(ram.model[second])


@cocotb.test()
async def sweep_corrects_in_free_cycles(dut):
    ram = await setup(dut)
    if not ram.sweep:
        for _ in range(2 * ram.words):
            out = await ram.tick(free=1)
            assert not any(e["valid"] for e in out["evt"])
        return
    flipped = ram.rng.sample(range(ram.words), 6)
    for addr in flipped:
        await ram.flip(addr, ram.rng.randrange(ram.data_w))
    bad = ram.rng.choice([a for a in range(ram.words) if a not in flipped])
    await ram.flip(bad, 0, 1)
    events = []
    dbl_pulses = 0
    # sweep disabled: nothing happens
    for _ in range(ram.words):
        out = await ram.tick(free=1, sweep_en=0)
        assert not any(e["valid"] for e in out["evt"])
    # owner busy every other cycle
    for cycle in range(4 * ram.words):
        busy = cycle % 2 == 0
        out = await ram.tick(req=int(busy), addr=flipped[0] if busy else 0, free=int(not busy))
        events += [e for e in out["evt"] if e["valid"] and e["sweep"]]
        dbl_pulses += out["sweep_dbl"]
    for addr in flipped:
        assert ram.stored(addr) == ram.encode(ram.model[addr]), f"addr {addr} not scrubbed"
    sweep_singles = {e["addr"] for e in events if not e["dbl"]}
    assert set(flipped[1:]) <= sweep_singles
    assert dbl_pulses >= 1 and all(e["addr"] == bad for e in events if e["dbl"])
    assert not any(e["lost"] for e in events)


@cocotb.test()
async def split_reports_each_part(dut):
    ram = await setup(dut)
    if ram.split != 2:
        return
    addr = 11
    await ram.flip(addr, ram.data_bit(0, 4))
    await ram.flip(addr, ram.data_bit(1, 0), ram.data_bit(1, 9))
    outs = await ram.read(addr, free_after=1)
    last = outs[LATENCY_TICKS]
    assert last["rerr"] == 0b10
    low_mask = (1 << ram.part_w) - 1
    assert last["rdata"] & low_mask == ram.model[addr] & low_mask
    assert last["evt"][0]["valid"] and not last["evt"][0]["dbl"]
    assert last["evt"][0]["lost"] == ram.write_back
    assert last["evt"][1]["valid"] and last["evt"][1]["dbl"]
    addr = 12
    await ram.flip(addr, ram.data_bit(1, 5))
    outs = await ram.read(addr)
    expect_read(ram, outs, addr, ram.model[addr])
    last = outs[LATENCY_TICKS]
    assert not last["evt"][0]["valid"]
    assert last["evt"][1]["valid"] and not last["evt"][1]["dbl"]
    assert last["evt"][1]["syndrome"] == ram.code.bit_column(5)


async def count_double_events(ram, cycles, addr, owner_every=0, sweep_en=1):
    """Run with the owner reading addr every owner_every cycles, else free."""
    events, rerrs, sweep_dbls = [], 0, 0
    for cycle in range(cycles):
        busy = owner_every and cycle % owner_every == 0
        out = await ram.tick(req=int(bool(busy)), addr=addr if busy else 0,
                             free=int(not busy), sweep_en=sweep_en)
        events += [e for e in out["evt"] if e["valid"] and e["dbl"]]
        rerrs += int(out["rerr"] != 0)
        sweep_dbls += out["sweep_dbl"]
    return events, rerrs, sweep_dbls


@cocotb.test()
async def bad_word_reported_once(dut):
    ram = await setup(dut)
    addr = ram.words // 2 + 1
    await ram.flip(addr, ram.data_bit(0, 2), ram.data_bit(0, 7))
    sweeps = 4
    events, rerrs, sweep_dbls = await count_double_events(
        ram, sweeps * 2 * ram.words, addr, owner_every=2)
    assert rerrs >= sweeps and rerrs == sweeps * ram.words, "owner lost an error"
    if not ram.sweep:
        # unswept memories report every read
        assert len(events) == rerrs and sweep_dbls == 0
        return
    assert sweep_dbls >= sweeps - 1, "walker lost an error"
    assert len(events) == 1, f"{len(events)} reports of one bad word"
    assert events[0]["addr"] == addr
    # an owner write re-arms the report, a new upset is reported once more
    await ram.tick(req=1, we=1, addr=addr, wdata=ram.model[addr])
    events, _, _ = await count_double_events(ram, 2 * ram.words, addr, owner_every=3)
    assert not events, "rewritten word reported"
    await ram.flip(addr, ram.data_bit(0, 1), ram.data_bit(0, 3))
    events, _, _ = await count_double_events(ram, 2 * ram.words, addr, owner_every=3)
    assert len(events) == 1 and events[0]["addr"] == addr


@cocotb.test()
async def bad_word_back_to_back_reads(dut):
    ram = await setup(dut)
    if not ram.sweep:
        return
    addr, other = 6, 9
    await ram.flip(addr, ram.data_bit(0, 0), ram.data_bit(0, 5))
    # two reads of the word in consecutive cycles give one report
    outs = [await ram.tick(req=1, addr=addr), await ram.tick(req=1, addr=addr)]
    outs += [await ram.tick(req=1, addr=other) for _ in range(3)]
    assert sum(1 for o in outs for e in o["evt"] if e["valid"] and e["dbl"]) == 1
    assert sum(1 for o in outs if o["rerr"]) == 2
    # a second bad word is reported while the first is held, and neither again
    await ram.flip(other, ram.data_bit(0, 1), ram.data_bit(0, 4))
    outs = [await ram.tick(req=1, addr=other) for _ in range(4)]
    reports = [e for o in outs for e in o["evt"] if e["valid"] and e["dbl"]]
    assert len(reports) == 1 and reports[0]["addr"] == other
    outs = [await ram.tick(req=1, addr=a) for a in (addr, other, addr, other, 0, 0)]
    assert not any(e["valid"] and e["dbl"] for o in outs for e in o["evt"])
    # rewriting the first leaves the second held
    await ram.tick(req=1, we=1, addr=addr, wdata=ram.model[addr])
    outs = [await ram.tick(req=1, addr=other) for _ in range(4)]
    assert not any(e["valid"] and e["dbl"] for o in outs for e in o["evt"])
    # a write in the cycle after the reporting read leaves nothing armed
    await ram.tick(req=1, we=1, addr=other, wdata=ram.model[other])
    await ram.flip(addr, ram.data_bit(0, 2), ram.data_bit(0, 3))
    await ram.tick(req=1, addr=addr)
    await ram.tick(req=1, we=1, addr=addr, wdata=ram.model[addr])
    await ram.tick(req=1, addr=other)
    await ram.flip(addr, ram.data_bit(0, 6), ram.data_bit(0, 8))
    outs = [await ram.tick(req=1, addr=addr) for _ in range(4)]
    reports = [e for o in outs for e in o["evt"] if e["valid"] and e["dbl"]]
    assert len(reports) == 1 and reports[0]["addr"] == addr


def double_reports(outs):
    return [e["addr"] for o in outs for e in o["evt"] if e["valid"] and e["dbl"]]


async def read_in_turn(ram, addrs):
    """Owner reads of addrs back to back, then idle; addresses reported."""
    outs = [await ram.tick(req=1, addr=a) for a in addrs]
    outs += [await ram.tick() for _ in range(LATENCY_TICKS + 2)]
    return double_reports(outs)


@cocotb.test()
async def bad_words_held_together(dut):
    ram = await setup(dut)
    if not ram.sweep:
        return
    held = int(dut.HELD_WORDS.value)
    bad = ram.rng.sample(range(ram.words), held)
    for addr in bad:
        await ram.flip(addr, ram.data_bit(0, 0), ram.data_bit(0, 6))

    async def sweep_and_count(sweeps):
        """Walker in free cycles, owner reading the bad words in turn."""
        outs = []
        for cycle in range(sweeps * 2 * ram.words):
            busy = cycle % 3 == 0
            addr = bad[(cycle // 3) % held]
            outs.append(await ram.tick(req=int(busy), addr=addr if busy else 0,
                                       free=int(not busy)))
        return double_reports(outs)

    # every bad word once over several sweeps
    reports = await sweep_and_count(4)
    assert sorted(reports) == sorted(bad), f"reports {reports}, bad words {bad}"

    # the second is rewritten first, goes bad again and is reported once more
    await ram.tick(req=1, we=1, addr=bad[1], wdata=ram.model[bad[1]])
    assert await sweep_and_count(2) == []
    await ram.flip(bad[1], ram.data_bit(0, 2), ram.data_bit(0, 3))
    reports = await sweep_and_count(3)
    assert reports == [bad[1]], f"reports {reports} after rewriting {bad[1]}"

    # then the first
    await ram.tick(req=1, we=1, addr=bad[0], wdata=ram.model[bad[0]])
    await ram.flip(bad[0], ram.data_bit(0, 4), ram.data_bit(0, 5))
    reports = await sweep_and_count(3)
    assert reports == [bad[0]], f"reports {reports} after rewriting {bad[0]}"


@cocotb.test()
async def held_table_full_reports_every_read(dut):
    ram = await setup(dut)
    if not ram.sweep:
        return
    held = int(dut.HELD_WORDS.value)
    bad = ram.rng.sample(range(ram.words), held + 1)
    extra = bad[held]
    for addr in bad:
        await ram.flip(addr, ram.data_bit(0, 1), ram.data_bit(0, 7))

    async def reads(addrs):
        outs = [await ram.tick(req=1, addr=a, sweep_en=0) for a in addrs]
        outs += [await ram.tick(sweep_en=0) for _ in range(LATENCY_TICKS + 2)]
        return double_reports(outs)

    # a full table keeps its words, one more bad word is reported on each read
    assert await reads(bad[:held]) == bad[:held]
    assert await reads([extra]) == [extra]
    assert await reads([extra, extra]) == [extra, extra]
    assert await reads(bad[:held]) == [], "a held word reported again"

    # a rewrite frees an entry, which the next report of the extra word takes
    freed = bad[held // 2]
    await ram.tick(req=1, we=1, addr=freed, wdata=ram.model[freed], sweep_en=0)
    assert await reads([extra]) == [extra]
    assert await reads([extra] + bad[:held]) == []

    # the rewritten word goes bad again with the table full
    await ram.flip(freed, ram.data_bit(0, 2), ram.data_bit(0, 5))
    assert await reads([freed, freed]) == [freed, freed]
