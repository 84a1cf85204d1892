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
        self.dut.i_sweep_last.value = self.words - 1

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
async def sweep_stops_at_last_word(dut):
    """a lowered sweep end leaves the words above it alone until it rises"""
    ram = await setup(dut)
    if not ram.sweep or ram.words < 8:
        return
    last = ram.words // 2 - 1
    low = ram.rng.randrange(last + 1)
    high = ram.rng.randrange(last + 1, ram.words)
    await ram.flip(low, ram.rng.randrange(ram.data_w))
    await ram.flip(high, ram.rng.randrange(ram.data_w))
    dut.i_sweep_last.value = last
    found = set()
    for _ in range(4 * ram.words):
        out = await ram.tick(free=1)
        found |= {e["addr"] for e in out["evt"] if e["valid"] and e["sweep"]}
    assert found == {low}, f"sweep to word {last} found {sorted(found)}"
    assert ram.stored(high) != ram.encode(ram.model[high])

    # The full range again
    dut.i_sweep_last.value = ram.words - 1
    for _ in range(4 * ram.words):
        out = await ram.tick(free=1)
        found |= {e["addr"] for e in out["evt"] if e["valid"] and e["sweep"]}
    assert found == {low, high}, f"full sweep found {sorted(found)}"
    assert ram.stored(high) == ram.encode(ram.model[high])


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


# ============================================================================
# Upsets in the triplicated registers
# ============================================================================
# Cycles of traffic for each copy bit, so that every bit finds cycles in
# which its register is in use
TRAFFIC_PER_BIT = 30
HOT_WORDS = 8


class Storage:
    """Stored codewords, in the flop array or in the macros of the tiling."""

    def __init__(self, dut, ram_w):
        self.ram_w = ram_w
        try:
            tiling = dut.u_ram.g_macros
        except AttributeError:
            self.mem = dut.u_ram.mem
            self.rows = None
            return
        self.macro_words = int(tiling.MACRO_WORDS.value)
        self.macro_width = int(tiling.MACRO_WIDTH.value)
        rows = int(tiling.ROWS.value)
        columns = int(tiling.COLUMNS.value)
        self.rows = [[tiling.g_row[r].g_column[c].u_macro.g_macro.u_macro.mem
                      for c in range(columns)] for r in range(rows)]

    def read(self, addr):
        if self.rows is None:
            return int(self.mem[addr].value)
        row, offset = divmod(addr, self.macro_words)
        word = 0
        for column, mem in enumerate(self.rows[row]):
            word |= int(mem[offset].value) << (column * self.macro_width)
        return word & ((1 << self.ram_w) - 1)

    def write(self, addr, word):
        if self.rows is None:
            self.mem[addr].value = word
            return
        row, offset = divmod(addr, self.macro_words)
        mask = (1 << self.macro_width) - 1
        for column, mem in enumerate(self.rows[row]):
            mem[offset].value = (word >> (column * self.macro_width)) & mask


def triplicated(dut):
    """Triplicated registers of the wrapper and of its macro tiling, each
    with the signal of the cycles in which it is in use and the signal of
    those in which a flip of all its copies must show: a correction on its
    way, a held correction or a write-back, a read from the macros."""
    if not int(dut.WRITE_BACK.value):
        registers = [(dut.u_read_reg, dut.read_valid, dut.read_valid)]
    else:
        registers = [(dut.u_read_reg, dut.want_writeback, dut.want_writeback),
                     (dut.g_hold.u_hold_valid_reg, dut.hold_valid_r, dut.writeback_go),
                     (dut.g_hold.u_hold_addr_reg, dut.hold_valid_r, dut.writeback_go)]
    try:
        tiling = dut.u_ram.g_macros
    except AttributeError:
        return registers
    slices = int(tiling.SLICES.value)
    return registers + [(tiling.g_slice[s].u_select_reg, dut.read_valid, dut.read_valid)
                        for s in range(slices)]


def draw_traffic(ram, rng, cycles):
    """Owner stretches and free stretches, rewrites of words just read, and
    single-bit RAM upsets, mostly in a few hot words that the owner reads"""
    hot = rng.sample(range(ram.words), min(HOT_WORDS, ram.words))
    ram_w = ram.data_w + ram.split * ram.code.check_w
    steps = []
    reads = []
    busy, left, sweep_en = False, 0, 1
    for _ in range(cycles):
        if left == 0:
            busy = rng.random() < 0.55
            left = rng.randint(1, 10)
            sweep_en = int(rng.random() < 0.9)
        left -= 1
        step = {"req": 0, "we": 0, "addr": 0, "wdata": 0, "free": 0, "sweep_en": sweep_en,
                "upset": None}
        if busy:
            kind = rng.random()
            addr = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(ram.words)
            if kind < 0.15 and reads:
                step.update(req=1, we=1, addr=rng.choice(reads[-2:]))
            elif kind < 0.4:
                step.update(req=1, we=1, addr=addr)
            else:
                step.update(req=1, addr=addr)
                reads.append(addr)
            if step["we"]:
                step["wdata"] = rng.getrandbits(ram.data_w)
        else:
            step["free"] = 1
        if rng.random() < 0.1:
            addr = rng.choice(hot) if rng.random() < 0.7 else rng.randrange(ram.words)
            step["upset"] = (addr, rng.randrange(ram_w))
        steps.append(step)
    return steps


def port_outputs(dut):
    """Outputs of a cycle, read data only with its valid"""
    rvalid = int(dut.o_rvalid.value)
    return (rvalid, resolved(dut.o_rdata.value) if rvalid else None, resolved(dut.o_rerr.value),
            resolved(dut.o_evt.value), resolved(dut.o_sweep_dbl.value))


async def replay(ram, storage, fill, traffic, flips=(), watch=(), cycles=None):
    """Reset, fill and run the traffic, or its first cycles, flipping copy
    bits at the falling edge that opens their cycle. A RAM upset lands only
    on a word that holds its codeword, so no word takes two. Returns the
    output of every cycle, every RAM write, the stored words at the end and
    the cycles in which each watched signal was set."""
    dut = ram.dut
    flips_at = {}
    for cycle, storage_bits, mask in flips:
        flips_at.setdefault(cycle, []).append((storage_bits, mask))

    ram.idle_inputs()
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    ram.model = {}
    for addr, data in enumerate(fill):
        await ram.tick(req=1, we=1, addr=addr, wdata=data)

    outputs, writes = [], []
    busy = [[] for _ in watch]
    port = dut.u_ram
    for cycle, step in enumerate(traffic[:cycles]):
        if step["upset"] is not None:
            addr, bit = step["upset"]
            word = storage.read(addr)
            if word == ram.encode(ram.model[addr]):
                storage.write(addr, word ^ (1 << bit))
        for storage_bits, mask in flips_at.get(cycle, ()):
            storage_bits.value = int(storage_bits.value) ^ mask
        dut.i_req.value = step["req"]
        dut.i_we.value = step["we"]
        dut.i_addr.value = step["addr"]
        dut.i_wdata.value = step["wdata"]
        dut.i_free.value = step["free"]
        dut.i_sweep_en.value = step["sweep_en"]
        if step["req"] and step["we"]:
            ram.model[step["addr"]] = step["wdata"]
        await Timer(1, "ps")
        if int(port.i_en.value) and int(port.i_we.value):
            writes.append((cycle, resolved(port.i_addr.value), resolved(port.i_wdata.value)))
        for index, signal in enumerate(watch):
            if resolved(signal.value):
                busy[index].append(cycle)
        await FallingEdge(dut.i_clk)
        outputs.append(port_outputs(dut))
    ram.idle_inputs(free=1)
    for _ in range(LATENCY_TICKS + 1):
        await FallingEdge(dut.i_clk)
        outputs.append(port_outputs(dut))
    words = [storage.read(addr) for addr in range(ram.words)]
    return {"outputs": outputs, "writes": writes, "words": words, "busy": busy,
            "model": dict(ram.model)}


def check_reference(ram, run, fill_words, traffic):
    """Owner reads return the written data, and every word holds its codeword
    with at most one flip in each part"""
    model = dict(enumerate(fill_words))
    pending = {}
    for cycle, step in enumerate(traffic):
        if step["req"] and not step["we"]:
            pending[cycle + LATENCY_TICKS] = model[step["addr"]]
        if step["req"] and step["we"]:
            model[step["addr"]] = step["wdata"]
    for cycle, out in enumerate(run["outputs"]):
        due = pending.pop(cycle, None)
        assert out[0] == int(due is not None), f"cycle {cycle}: rvalid {out[0]}"
        if due is not None:
            assert out[1] == due and out[2] == 0, f"cycle {cycle}: read {out[1]} != {due:x}"
    assert model == run["model"]
    part_masks = []
    for p in range(ram.split):
        data_mask = ((1 << ram.part_w) - 1) << (p * ram.part_w)
        check_mask = ((1 << ram.code.check_w) - 1) << (ram.data_w + p * ram.code.check_w)
        part_masks.append(data_mask | check_mask)
    for addr, word in enumerate(run["words"]):
        diff = word ^ ram.encode(model[addr])
        for mask in part_masks:
            assert bin(diff & mask).count("1") <= 1, f"word {addr}: {word:x}, model {model[addr]:x}"


def first_difference(reference, run):
    """Where a run leaves the reference, or None. A run of the first cycles
    of the traffic is compared over its own length, without its words."""
    whole = len(run["outputs"]) == len(reference["outputs"])
    last = len(run["outputs"]) if whole else len(run["outputs"]) - LATENCY_TICKS - 1
    for cycle, (want, got) in enumerate(zip(reference["outputs"], run["outputs"][:last])):
        if want != got:
            return f"outputs of cycle {cycle}: {got} for {want}"
    writes = [write for write in reference["writes"] if whole or write[0] < last]
    for want, got in zip(writes, run["writes"]):
        if want != got:
            return f"RAM write {got} for {want}"
    if len(writes) != len(run["writes"]):
        return f"{len(run['writes'])} RAM writes for {len(writes)}"
    if not whole:
        return None
    for addr, (want, got) in enumerate(zip(reference["words"], run["words"])):
        if want != got:
            return f"word {addr}: {got:x} for {want:x}"
    return None


async def reference_run(dut):
    """The wrapper after reset, its traffic and the run without upsets"""
    ram = EdacRam(dut)
    await ram.start()
    storage = Storage(dut, ram.data_w + ram.split * ram.code.check_w)
    fill = [ram.rng.getrandbits(ram.data_w) for _ in range(ram.words)]
    registers = triplicated(dut)
    bits = sum(3 * len(tmr.o_q) for tmr, _, _ in registers)
    traffic = draw_traffic(ram, ram.rng, TRAFFIC_PER_BIT * bits)
    watch = [in_use for _, in_use, _ in registers] + [shown for _, _, shown in registers]
    reference = await replay(ram, storage, fill, traffic, watch=watch)
    check_reference(ram, reference, fill, traffic)
    return ram, storage, fill, traffic, registers, reference


@cocotb.test()
async def copy_upsets_invisible(dut):
    """Every bit of every copy flipped alone changes no port, RAM write or word."""
    ram, storage, fill, traffic, registers, reference = await reference_run(dut)
    rng = ram.rng

    # Each copy bit once at a random cycle and once in a cycle where its
    # register is in use. One flip per cycle, and none in the cycle next to
    # another flip of the same register, because a copy is refreshed one
    # cycle after its upset and the TMR register's assertions check that.
    taken = set()
    flips = []
    for index, (tmr, _, _) in enumerate(registers):
        busy = reference["busy"][index]
        assert busy, f"{tmr._path} never in use"
        own = set()

        def free(cycle):
            return cycle not in taken and cycle - 1 not in own and cycle + 1 not in own

        for copy in range(3):
            storage_bits = getattr(tmr, f"u_copy_{copy}").q_r
            for bit in range(len(tmr.o_q)):
                for cycles in (range(len(traffic)), busy):
                    choices = [c for c in cycles if free(c)]
                    assert choices, f"{tmr._path}: no cycle left for a flip"
                    cycle = rng.choice(choices)
                    taken.add(cycle)
                    own.add(cycle)
                    flips.append((cycle, storage_bits, 1 << bit))
    run = await replay(ram, storage, fill, traffic, flips)
    difference = first_difference(reference, run)
    assert difference is None, difference
    check_reference(ram, run, fill, traffic)
    writebacks = sum(1 for cycle, _, _ in reference["writes"] if not traffic[cycle]["req"])
    assert writebacks or not ram.write_back, "no write-back in the traffic"
    dut._log.info("%d flips over %d copy bits of %d registers, half of them in a cycle of use, "
                  "%d RAM writes compared, %d of them write-backs", len(flips),
                  sum(3 * len(tmr.o_q) for tmr, _, _ in registers), len(registers),
                  len(reference["writes"]), writebacks)
