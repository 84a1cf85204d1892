# ============================================================================
# stats_bench.py : drivers and monitors of the scatter and ring benches
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from stats_model import EXCL_LAT, LANE_BASE, WIN_W, unpack_word
from tmr_upsets import CopyUpsets

ADDR_DIAG_SEL = 0x100
ADDR_DIAG_STATUS = 0x104
ADDR_DIAG_DATA = 0x108

COUNT_W = 16
MAX_SEGMENTS = 8


# ----------------------------------------------------------------------------
# Clock and reset
# ----------------------------------------------------------------------------
async def start(dut, inputs):
    """Clock, inputs held low, and four cycles of reset."""
    cocotb.start_soon(Clock(dut.i_clk, 1876, unit="ps").start())
    for name in inputs:
        getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)


# ----------------------------------------------------------------------------
# Lanes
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
