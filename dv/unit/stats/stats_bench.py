# ============================================================================
# stats_bench.py : drivers, monitors and checks of the statistics bench
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from stats_model import EXCL_LAT, LANE_BASE, WIN_W, Build, unpack_word
from tmr_upsets import CopyUpsets

ADDR_COUNT = 0x040
ADDR_DIAG_SEL = 0x100
ADDR_DIAG_STATUS = 0x104
ADDR_DIAG_DATA = 0x108
ADDR_DEAD = 0x180
ADDR_SEG_COUNT = 0x400

STATE_FREE = 0
STATE_ACCUM = 1
STATE_COMPLETE = 2
STATE_DEAD = 3

COUNT_W = 16
MAX_SEGMENTS = 8
EDAC_RD_LAT = 2

# Ring entry RAM: codeword width, event layout and held bad words
RING_CODE_W = 192
EVT_W = 38
EVT_ADDR_LSB = 10
HELD_WORDS = 4

# Every input of the bench but the clock and the reset
INPUTS = ("i_line_go", "i_block_last", "i_line_start", "i_block_num", "i_block_first",
          "i_restart", "i_segmented", "i_seg_restart", "i_lane_d_valid", "i_lane_pix",
          "i_lane_x", "i_incl_valid", "i_incl", "i_scat_rd", "i_scat_rd_sel", "i_scat_rd_addr",
          "i_scat_rd_seg", "i_scat_wr", "i_scat_wr_sel", "i_scat_wr_addr", "i_scat_wr_data",
          "i_block_done", "i_block_sel", "i_block_count", "i_win_start", "i_win_seg",
          "i_win_rd", "i_win_addr", "i_host_req", "i_host_we", "i_host_addr", "i_host_wdata",
          "i_checks_off")


# ----------------------------------------------------------------------------
# Clock and reset
# ----------------------------------------------------------------------------
async def start(dut):
    """Clock, inputs held low, and four cycles of reset."""
    cocotb.start_soon(Clock(dut.i_clk, 1876, unit="ps").start())
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)


# ----------------------------------------------------------------------------
# Lanes and the line schedule
# ----------------------------------------------------------------------------
async def drive_lanes(dut, build, rng, xs, incl):
    """d and include strobes of one line, from the cycle after i_line_go.

    Lanes of slots past the last pixel carry noise with i_lane_pix low.
    """
    b = build
    events = {}
    for q in range(2, b.slots + 2):
        for k in range(b.lanes):
            p = (q - 2) * b.lanes + k
            c = q * b.sc + LANE_BASE + k + b.lane_d_cycle
            events.setdefault(c, []).append(("d", k, p))
            events.setdefault(c + EXCL_LAT, []).append(("i", k, p))
    cycles = sorted(set(events) | {c + 1 for c in events})
    lane_bits = b.bands * 16
    xbus = 0
    now = 0
    for c in cycles:
        await ClockCycles(dut.i_clk, c - now)
        now = c
        d_valid = pix = incl_valid = incl_bits = 0
        for kind, k, p in events.get(c, []):
            exists = p < b.pixels
            if kind == "d":
                d_valid |= 1 << k
                pix |= int(exists) << k
                vec = xs[p] if exists else [rng.randrange(1 << 16) for _ in range(b.bands)]
                word = 0
                for j, v in enumerate(vec):
                    word |= v << (16 * j)
                mask = ((1 << lane_bits) - 1) << (lane_bits * k)
                xbus = (xbus & ~mask) | (word << (lane_bits * k))
            else:
                incl_valid |= 1 << k
                bit = incl[p] if exists else rng.random() < 0.5
                incl_bits |= int(bit) << k
        dut.i_lane_d_valid.value = d_valid
        dut.i_lane_pix.value = pix
        dut.i_lane_x.value = xbus
        dut.i_incl_valid.value = incl_valid
        dut.i_incl.value = incl_bits


async def run_schedule(dut, build, rng, xs, incl, during=None):
    """One line: i_line_go for a cycle, the lanes, and the end of the schedule.

    A coroutine given as `during` starts in the cycle after i_line_go, and its task
    is returned.
    """
    dut.i_line_go.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_line_go.value = 0
    task = cocotb.start_soon(during) if during is not None else None
    await drive_lanes(dut, build, rng, xs, incl)
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if not int(dut.o_run.value):
            break
    return task


# ----------------------------------------------------------------------------
# Host window
# ----------------------------------------------------------------------------
async def host_access(dut, addr, we=0, wdata=0, wait=16):
    """One request; the ack must come within `wait` cycles. Returns (err, rdata)."""
    dut.i_host_req.value = 1
    dut.i_host_we.value = we
    dut.i_host_addr.value = addr
    dut.i_host_wdata.value = wdata
    await RisingEdge(dut.i_clk)
    dut.i_host_req.value = 0
    for _ in range(wait):
        await ReadOnly()
        if int(dut.o_host_ack.value):
            err = int(dut.o_host_err.value)
            rdata = int(dut.o_host_rdata.value)
            await RisingEdge(dut.i_clk)
            return err, rdata
        await RisingEdge(dut.i_clk)
    raise AssertionError(f"no host ack at 0x{addr:03x}")


async def diag_read(host, entry, word):
    """Diagnostic read of one ring word through `host`. Returns (uncorrectable, word)."""
    err, _ = await host(ADDR_DIAG_SEL, 1, (word << 16) | entry)
    assert err == 0, f"select of entry {entry} word {word} refused"
    for _ in range(64):
        err, status = await host(ADDR_DIAG_STATUS)
        if status & 1:
            break
    else:
        raise AssertionError("diagnostic read never done")
    value = 0
    for piece in range(6):
        err, data = await host(ADDR_DIAG_DATA + 4 * piece)
        assert err == 0
        value |= data << (32 * piece)
    return (status >> 1) & 1, value


async def entry_rows(host, build, regions=False):
    """State word and count of every ring entry, with the dead flags and the
    count of every segment when `regions` is set."""
    rows = []
    for e in range(build.entries):
        err, word = await host(4 * e)
        assert err == 0
        err, count = await host(ADDR_COUNT + 4 * e)
        assert err == 0
        row = {"state": word >> 30, "epoch": (word >> 26) & 0xF, "block": word & 0xFFFF,
               "count": count}
        if regions:
            err, dead = await host(ADDR_DEAD + 4 * e)
            assert err == 0
            counts = []
            for g in range(build.segments):
                err, seg_count = await host(ADDR_SEG_COUNT + 32 * e + 4 * g)
                assert err == 0
                counts.append(seg_count)
            assert counts[0] == count, f"entry {e}: count {count} and segment 0 {counts[0]}"
            assert dead >> build.segments == 0, f"entry {e}: dead flags {dead:#x}"
            row.update(counts=counts, dead=dead)
        rows.append(row)
    return rows


# ----------------------------------------------------------------------------
# Window read-out
# ----------------------------------------------------------------------------
async def window_run(dut, ring_words, seg=None, start=True):
    """Snapshot at the current cycle, then read every word once."""
    if seg is not None:
        dut.i_win_seg.value = seg
    if start:
        dut.i_win_start.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_win_start.value = 0
    words = []
    flags = {"err": 0}

    async def collect():
        while len(words) < ring_words:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_win_valid.value):
                words.append(unpack_word(int(dut.o_win_data.value), WIN_W))
                flags["err"] |= int(dut.o_win_err.value)

    collector = cocotb.start_soon(collect())
    for w in range(ring_words):
        dut.i_win_rd.value = 1
        dut.i_win_addr.value = w
        await RisingEdge(dut.i_clk)
    dut.i_win_rd.value = 0
    await ReadOnly()
    summary = (int(dut.o_win_count.value), int(dut.o_win_mask.value),
               int(dut.o_win_blocks.value))
    await RisingEdge(dut.i_clk)
    await collector
    await RisingEdge(dut.i_clk)
    return {"words": words, "count": summary[0], "mask": summary[1],
            "blocks": summary[2], "err": flags["err"]}


# ----------------------------------------------------------------------------
# Ring events
# ----------------------------------------------------------------------------
class EventLog(list):
    """Events of the ring entry RAMs, each with its entry, word address, double and
    sweep flags."""

    def __init__(self, dut, entries):
        super().__init__()
        self.dut = dut
        self.entries = entries

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            valid = int(dut.o_evt_valid.value)
            if not valid:
                continue
            dbl = int(dut.o_evt_dbl.value)
            sweep = int(dut.o_evt_sweep.value)
            bus = int(dut.evt.value)
            for e in range(self.entries):
                if valid >> e & 1:
                    word = (bus >> (EVT_W * e + EVT_ADDR_LSB)) & 0xFFFF
                    self.append({"entry": e, "word": word, "dbl": dbl >> e & 1,
                                 "sweep": sweep >> e & 1})

    def doubles(self):
        """Uncorrectable events of each entry"""
        counts = [0] * self.entries
        for ev in self:
            counts[ev["entry"]] += ev["dbl"]
        return counts

    def singles(self):
        """Corrected events of each entry"""
        counts = [0] * self.entries
        for ev in self:
            counts[ev["entry"]] += 1 - ev["dbl"]
        return counts

    def doubles_by_word(self, entry):
        seen = {}
        for ev in self:
            if ev["entry"] == entry and ev["dbl"]:
                seen[ev["word"]] = seen.get(ev["word"], 0) + 1
        return seen


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class StatsBench:
    """Build, random source, reset, host window and ring RAM access of the bench."""

    # cycles within which the host window must answer
    host_wait = 16

    def __init__(self, dut):
        self.dut = dut
        self.build = Build()
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.events = EventLog(dut, self.build.entries)

    @classmethod
    async def started(cls, dut):
        bench = cls(dut)
        await bench.start()
        return bench

    async def start(self):
        await start(self.dut)

    @property
    def ring(self):
        return self.dut.g_ring.u_ring

    @property
    def accum(self):
        return self.dut.g_scatter.u_accum

    async def host(self, addr, we=0, wdata=0):
        return await host_access(self.dut, addr, we, wdata, wait=self.host_wait)

    async def diag_read(self, entry, word):
        return await diag_read(self.host, entry, word)

    def flip(self, entry, word, bits):
        """Flips the given bits of a codeword in a ring entry RAM."""
        mem = self.ring.g_entry[entry].u_entry_ram.u_ram.mem[word]
        value = int(mem.value)
        for bit in bits:
            value ^= 1 << bit
        mem.value = value

    def upset(self, entry, word, bits=2):
        self.flip(entry, word, self.rng.sample(range(RING_CODE_W), bits))


# ----------------------------------------------------------------------------
# Scatter traffic
# ----------------------------------------------------------------------------
class AccessLog:
    """Reads, writes and block ends of the pair, as runs of adjacent cycles."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.block_ends = []
        self.cycle = 0
        self.running = True

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.scat_wr.value):
                self.writes.append((self.cycle, int(dut.scat_wr_sel.value),
                                    int(dut.scat_wr_addr.value), None))
            if int(dut.scat_rd.value):
                self.reads.append((self.cycle, int(dut.scat_rd_sel.value),
                                   int(dut.scat_rd_addr.value), int(dut.scat_rd_seg.value)))
            if int(dut.block_done.value):
                value = int(dut.block_count.value)
                counts = [(value >> (COUNT_W * g)) & ((1 << COUNT_W) - 1)
                          for g in range(MAX_SEGMENTS)]
                self.block_ends.append((int(dut.block_sel.value), counts))

    @staticmethod
    def runs(accesses):
        runs = []
        last = None
        for cycle, sel, addr, seg in accesses:
            if last is None or cycle != last + 1:
                runs.append([])
            runs[-1].append((sel, addr, seg))
            last = cycle
        return runs

    def clear(self):
        self.reads.clear()
        self.writes.clear()
        self.block_ends.clear()

    def check_global(self, build, blocks):
        """Global mode: slot n of a block writes entry n mod 2 and reads the other."""
        b = build
        per_block = b.slots * b.block_lines
        writes = self.runs(self.writes)
        assert len(writes) == blocks * per_block, \
            f"{len(writes)} write runs for {blocks * per_block} slots"
        for n, run in enumerate(writes):
            place = n % per_block
            expect = [(place % 2, w, None) for w in range(b.ring_words)]
            assert run == expect, f"slot {place} of block {n // per_block}: " \
                f"writes {run[:4]}... differ from {expect[:4]}..."
        reads = self.runs(self.reads)
        places = [p for p in range(per_block) if p != 0]
        assert len(reads) == blocks * len(places), \
            f"{len(reads)} read runs for {blocks * len(places)} slots"
        for n, run in enumerate(reads):
            expect = [(1 - places[n % len(places)] % 2, w, 0) for w in range(b.ring_words)]
            assert run == expect, f"read run {n}: {run[:4]}... differ from {expect[:4]}..."
        end_sel = (per_block - 1) % 2
        ends = [sel for sel, _ in self.block_ends]
        assert ends == [end_sel] * blocks, f"block ends {ends}"
