# ============================================================================
# test_coef_bank.py : coefficient bank unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from coef_model import WIN_EXP, WIN_MU, WIN_W, CoefModel

# ============================================================================
# Struct packing
# ============================================================================
SEQ_CTX_FIELDS = [
    ("time_tag", 64), ("flag_thr", 48), ("excl_thr", 48), ("restart", 1),
    ("line_num", 32), ("block_num", 16), ("line_in_block", 4),
    ("block_first", 1), ("block_last", 1), ("epoch", 4),
]
SCHED_FIELDS = [("run", 1), ("line_start", 1), ("slot_start", 1),
                ("slot", 12), ("cyc", 10)]
HOST_REQ_FIELDS = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32)]


def pack(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def evt_fields(word):
    """edac_evt_t: valid, dbl, lost, sweep, mem[4], inst[4], addr[16], syndrome[10]."""
    return {"valid": (word >> 37) & 1, "dbl": (word >> 36) & 1}


# ============================================================================
# Driver
# ============================================================================
class CoefBench:
    def __init__(self, dut):
        self.dut = dut
        self.det_bands = int(dut.DET_BANDS.value)
        self.model = CoefModel(self.det_bands)
        self.words = self.model.words
        self.entries = self.model.entries

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ["i_w_rd", "i_w_addr", "i_mu_rd", "i_mu_addr", "i_host_mode",
                     "i_upload_done", "i_host", "i_fact_wr", "i_fact_w_addr",
                     "i_fact_w_data", "i_fact_mu_wr", "i_fact_mu_addr",
                     "i_fact_mu_data", "i_fact_done", "i_fact_exp",
                     "i_fact_window", "i_fact_fail", "i_sched", "i_ctx"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await self.idle(2)

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    async def set_host_mode(self, mode):
        self.dut.i_host_mode.value = int(mode)
        self.model.set_host_mode(mode)
        await self.idle()

    async def host(self, we, addr, data=0):
        dut = self.dut
        dut.i_host.value = pack(HOST_REQ_FIELDS, req=1, we=we, addr=addr, wdata=data)
        await self.idle()
        dut.i_host.value = 0
        for _ in range(16):
            rsp = int(dut.o_host.value)
            if (rsp >> 33) & 1:
                break
            await self.idle()
        else:
            raise AssertionError("no host acknowledge")
        err = (rsp >> 32) & 1
        rdata = rsp & 0xFFFFFFFF
        if we:
            expect_err = self.model.host_write(addr, data)
            assert err == int(expect_err), f"write 0x{addr:04x}: err {err}"
        else:
            expect_err, expect_data = self.model.host_read(addr)
            assert (err, rdata) == (int(expect_err), expect_data), \
                f"read 0x{addr:04x}: got err {err} data 0x{rdata:x}"
        await self.idle()
        return err, rdata

    async def upload(self, exp, w_entries, mu_words):
        await self.host(1, WIN_EXP, exp & 0xFF)
        for band, value in enumerate(mu_words):
            await self.host(1, WIN_MU + 4 * band, value)
        for entry, value in enumerate(w_entries):
            await self.host(1, WIN_W + 4 * entry, value)

    async def upload_done(self):
        self.dut.i_upload_done.value = 1
        await self.idle()
        self.dut.i_upload_done.value = 0
        self.model.upload_done()
        await self.idle()

    async def line_start(self, block_first, restart=False, line_num=0):
        dut = self.dut
        dut.i_ctx.value = pack(SEQ_CTX_FIELDS, restart=int(restart),
                               block_first=int(block_first), line_num=line_num)
        dut.i_sched.value = pack(SCHED_FIELDS, run=1, line_start=1, slot_start=1)
        await self.idle()
        dut.i_sched.value = pack(SCHED_FIELDS, run=1, cyc=1)
        self.model.line_start(block_first, restart)
        await self.idle(2)
        dut.i_sched.value = 0

    async def fact_run(self, exp, window, w_words, mu_words):
        dut = self.dut
        for addr, value in enumerate(w_words):
            dut.i_fact_wr.value = 1
            dut.i_fact_w_addr.value = addr
            dut.i_fact_w_data.value = value
            self.model.fact_w(addr, value)
            await self.idle()
        dut.i_fact_wr.value = 0
        for addr, value in enumerate(mu_words):
            dut.i_fact_mu_wr.value = 1
            dut.i_fact_mu_addr.value = addr
            dut.i_fact_mu_data.value = value
            self.model.fact_mu(addr, value)
            await self.idle()
        dut.i_fact_mu_wr.value = 0
        dut.i_fact_done.value = 1
        dut.i_fact_exp.value = exp & 0xFF
        dut.i_fact_window.value = window
        await self.idle()
        dut.i_fact_done.value = 0
        self.model.fact_done(exp & 0xFF, window)
        await self.idle()

    async def fact_fail(self):
        self.dut.i_fact_fail.value = 1
        await self.idle()
        self.dut.i_fact_fail.value = 0
        self.model.fact_fail()
        await self.idle()

    async def read_all(self, kind):
        """Back-to-back reads of every word, results two cycles after each."""
        dut = self.dut
        count = self.words if kind == "w" else self.det_bands
        rd, addr = (dut.i_w_rd, dut.i_w_addr) if kind == "w" else (dut.i_mu_rd, dut.i_mu_addr)
        data, ok = (dut.o_w_rdata, dut.o_w_ok) if kind == "w" else (dut.o_mu_rdata, dut.o_mu_ok)
        results = []
        for cycle in range(count + 2):
            if cycle < count:
                rd.value = 1
                addr.value = cycle
            else:
                rd.value = 0
            if cycle >= 2:
                results.append((int(data.value), int(ok.value)))
            await self.idle()
        return results

    async def check_reads(self, kind="both"):
        kinds = ["w", "mu"] if kind == "both" else [kind]
        for which in kinds:
            got = await self.read_all(which)
            count = self.words if which == "w" else self.det_bands
            for addr in range(count):
                expect = self.model.read_w(addr) if which == "w" else self.model.read_mu(addr)
                assert got[addr] == expect, \
                    f"{which} word {addr}: got {got[addr]} expected {expect}"

    async def sweep_for_double(self):
        """Idle through four sweeps of both banks, watching for an uncorrectable event."""
        seen = False
        for _ in range(4 * (self.words + self.det_bands)):
            for port in range(4):
                if evt_fields(int(self.dut.o_evt[port].value))["dbl"]:
                    seen = True
            await self.idle()
        return seen

    def check_status(self):
        for name, expect in self.model.status().items():
            got = int(getattr(self.dut, name).value)
            assert got == expect, f"{name}: got {got} expected {expect}"

    def random_coefficients(self, rng):
        w_entries = [rng.getrandbits(24) for _ in range(self.entries)]
        mu_words = [rng.getrandbits(32) for _ in range(self.det_bands)]
        return w_entries, mu_words

    def ram_word(self, bank, kind, addr):
        region = self.dut.g_bank[bank]
        ram = region.u_w_ram if kind == "w" else region.u_mu_ram
        return ram.u_ram.mem[addr]

    def flip(self, bank, kind, addr, bits):
        handle = self.ram_word(bank, kind, addr)
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value


async def setup(dut, seed=1):
    bench = CoefBench(dut)
    await bench.start()
    return bench, random.Random(seed)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_host_upload_and_swap(dut):
    """Host upload, UPLOAD_DONE, swap at the next block-first line start."""
    bench, rng = await setup(dut, 11)
    bench.check_status()
    await bench.check_reads()

    await bench.set_host_mode(True)
    w_entries, mu_words = bench.random_coefficients(rng)
    await bench.upload(-5, w_entries, mu_words)
    bench.check_status()
    assert int(dut.o_upload_open.value) == 1
    await bench.host(0, WIN_EXP)
    await bench.upload_done()
    bench.check_status()
    assert int(dut.o_pending.value) == 1

    # A line that is not the first of its block leaves the banks alone
    await bench.line_start(block_first=False)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0

    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 1
    assert int(dut.o_active_host.value) == 1
    assert int(dut.o_pending.value) == 0
    await bench.check_reads()

    # The bank is used once only
    await bench.line_start(block_first=True)
    bench.check_status()
    await bench.check_reads()


@cocotb.test()
async def test_window_decode(dut):
    """Write-only words read as 0 with err, bad addresses are refused."""
    bench, _ = await setup(dut, 12)
    await bench.set_host_mode(True)
    for addr in [WIN_MU, WIN_W, WIN_MU + 4 * bench.det_bands,
                 WIN_W + 4 * bench.entries, 0x0004, WIN_W + 2, 0xC000]:
        await bench.host(0, addr)
    for addr in [WIN_MU + 4 * bench.det_bands, WIN_W + 4 * bench.entries,
                 0x0004, WIN_W + 2, 0xC000]:
        err, _ = await bench.host(1, addr, 0x1234)
        assert err == 1
    assert int(dut.o_upload_open.value) == 0
    await bench.host(1, WIN_EXP, 0x1FE)
    await bench.host(0, WIN_EXP)
    bench.check_status()


@cocotb.test()
async def test_upload_refused_outside_host_mode(dut):
    """Every write is refused while host mode is off."""
    bench, rng = await setup(dut, 13)
    w_entries, mu_words = bench.random_coefficients(rng)
    await bench.host(1, WIN_EXP, 3)
    await bench.host(1, WIN_MU, mu_words[0])
    await bench.host(1, WIN_W + 12, w_entries[3])
    assert int(dut.o_upload_open.value) == 0
    await bench.upload_done()
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0

    # Leaving host mode abandons an open upload
    await bench.set_host_mode(True)
    await bench.host(1, WIN_MU, 7)
    assert int(dut.o_upload_open.value) == 1
    await bench.set_host_mode(False)
    await bench.idle()
    bench.check_status()
    await bench.upload_done()
    bench.check_status()


@cocotb.test()
async def test_second_upload_clears_pending(dut):
    """A new upload over a pending bank clears pending, so no mix is swapped in."""
    bench, rng = await setup(dut, 14)
    await bench.set_host_mode(True)
    first_w, first_mu = bench.random_coefficients(rng)
    await bench.upload(2, first_w, first_mu)
    await bench.upload_done()
    assert int(dut.o_pending.value) == 1

    second_w, second_mu = bench.random_coefficients(rng)
    await bench.host(1, WIN_W, second_w[0])
    bench.check_status()
    assert int(dut.o_pending.value) == 0
    assert int(dut.o_upload_open.value) == 1
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0

    # Finishing the second upload installs it whole
    await bench.upload(4, second_w, second_mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    bench.check_status()
    await bench.check_reads()


@cocotb.test()
async def test_factorization_port(dut):
    """Run writes reach the inactive bank, done makes it pending, host mode discards."""
    bench, rng = await setup(dut, 15)
    w_words = [rng.getrandbits(96) for _ in range(bench.words)]
    mu_words = [rng.getrandbits(32) for _ in range(bench.det_bands)]
    await bench.fact_run(-9, 0xA5, w_words, mu_words)
    bench.check_status()
    assert int(dut.o_pending.value) == 1
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_window.value) == 0xA5
    assert int(dut.o_active_host.value) == 0
    await bench.check_reads()

    # A failed run marks the active coefficients stale until the next swap
    await bench.fact_fail()
    bench.check_status()
    assert int(dut.o_active_stale.value) == 1
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_stale.value) == 1
    w_words = [rng.getrandbits(96) for _ in range(bench.words)]
    await bench.fact_run(3, 0x0F, w_words, mu_words)
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_stale.value) == 0
    await bench.check_reads()

    # Host mode discards run results
    await bench.set_host_mode(True)
    await bench.fact_run(1, 0x33, [0] * bench.words, [0] * bench.det_bands)
    bench.check_status()
    assert int(dut.o_pending.value) == 0
    await bench.line_start(block_first=True)
    bench.check_status()
    await bench.check_reads()


@cocotb.test()
async def test_restart_invalidates_onboard(dut):
    """Restart invalidates on-board banks, host banks stay."""
    bench, rng = await setup(dut, 16)
    w_words = [rng.getrandbits(96) for _ in range(bench.words)]
    mu_words = [rng.getrandbits(32) for _ in range(bench.det_bands)]
    await bench.fact_run(0, 0xFF, w_words, mu_words)
    await bench.line_start(block_first=True)
    await bench.fact_run(1, 0x7F, w_words, mu_words)
    assert int(dut.o_pending.value) == 1

    # Neither the active nor the pending on-board bank survives
    await bench.line_start(block_first=True, restart=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0
    assert int(dut.o_pending.value) == 0
    await bench.check_reads()

    # A host bank, active or pending, survives a restart
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(6, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(7, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=False, restart=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 1
    assert int(dut.o_pending.value) == 1
    await bench.line_start(block_first=True, restart=True)
    bench.check_status()
    assert int(dut.o_w_exp.value) == 7
    await bench.check_reads()


@cocotb.test()
async def test_uncorrectable_invalidates(dut):
    """Two flipped bits in the active W bank invalidate it, one flip changes nothing."""
    bench, rng = await setup(dut, 17)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    active = int(dut.o_active_bank.value)

    # Single flips in W and mu are corrected
    bench.flip(active, "w", 2, [5])
    bench.flip(active, "mu", 1, [30])
    await bench.check_reads()
    bench.check_status()
    assert int(dut.o_active_valid.value) == 1

    # A double flip: the owner read or the walker finds it
    bench.flip(active, "w", bench.words - 1, [0, 1])
    got = await bench.read_all("w")
    bench.model.uncorrectable(active)
    assert got[bench.words - 1] == (0, 0)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0
    assert int(dut.o_active_bank.value) == active
    await bench.check_reads()

    # A new upload swaps in at the next block
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(2, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 1
    await bench.check_reads()


@cocotb.test()
async def test_walker_finds_double(dut):
    """The walker alone finds a double flip in the idle cycles of a valid bank."""
    bench, rng = await setup(dut, 18)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    active = int(dut.o_active_bank.value)
    bench.flip(active, "mu", bench.det_bands - 2, [3, 17])
    seen_dbl = await bench.sweep_for_double()
    bench.model.uncorrectable(active)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0
    assert seen_dbl


@cocotb.test()
async def test_write_in_swap_cycle(dut):
    """A host write in the cycle of a swap lands in the bank left inactive."""
    bench, rng = await setup(dut, 19)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    old_active = int(dut.o_active_bank.value)

    # The write is applied one cycle after its request: line start there
    dut.i_host.value = pack(HOST_REQ_FIELDS, req=1, we=1, addr=WIN_MU + 4, wdata=0xDEAD)
    await bench.idle()
    dut.i_host.value = 0
    dut.i_ctx.value = pack(SEQ_CTX_FIELDS, block_first=1)
    dut.i_sched.value = pack(SCHED_FIELDS, run=1, line_start=1, slot_start=1)
    bench.model.line_start(True, False)
    bench.model.host_write(WIN_MU + 4, 0xDEAD)
    await bench.idle()
    dut.i_sched.value = 0
    await bench.idle(2)
    bench.check_status()
    assert int(dut.o_active_bank.value) != old_active
    assert int(dut.o_upload_open.value) == 1
    await bench.check_reads()
    word = bench.ram_word(old_active, "mu", 1)
    assert int(word.value) & 0xFFFFFFFF == 0xDEAD


@cocotb.test()
async def test_double_in_pending_bank(dut):
    """A double flip found in the pending inactive bank keeps it from the swap."""
    bench, rng = await setup(dut, 19)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    active = int(dut.o_active_bank.value)

    # Second upload waits in the inactive bank
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(2, w_entries, mu)
    await bench.upload_done()
    bench.check_status()
    assert int(dut.o_pending.value) == 1

    # The walker finds the double flip before the next block
    bench.flip(1 - active, "w", 1, [2, 9])
    seen_dbl = await bench.sweep_for_double()
    bench.model.uncorrectable(1 - active)
    bench.check_status()
    assert seen_dbl
    assert int(dut.o_pending.value) == 0

    # No swap at the block start, the first upload stays in force
    await bench.line_start(block_first=True)
    bench.check_status()
    assert int(dut.o_active_bank.value) == active
    assert int(dut.o_active_valid.value) == 1
    await bench.check_reads()



class DoubleCounter:
    """Counts uncorrectable events on every port, one sample per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            for port in range(4):
                if evt_fields(int(self.dut.o_evt[port].value))["dbl"]:
                    self.count += 1


@cocotb.test()
async def test_double_counted_once(dut):
    """A bad word is reported once over owner reads and sweeps, and again after a rewrite."""
    bench, rng = await setup(dut, 21)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    active = int(dut.o_active_bank.value)
    period = bench.words + bench.det_bands
    counter = DoubleCounter(dut)

    # Owner reads and four sweeps after the first report
    bench.flip(active, "w", 3, [4, 11])
    await bench.read_all("w")
    await bench.idle(4 * period)
    await bench.read_all("w")
    await bench.idle(4 * period)
    bench.model.uncorrectable(active)
    bench.check_status()
    assert counter.count == 1, f"{counter.count} reports of one bad word"

    # The bad bank is rewritten by the second of two uploads and swapped in
    bad_bank = active
    for upload in (2, 3):
        w_entries, mu = bench.random_coefficients(rng)
        await bench.upload(upload, w_entries, mu)
        await bench.upload_done()
        await bench.line_start(block_first=True)
        bench.check_status()
    active = int(dut.o_active_bank.value)
    assert active == bad_bank and int(dut.o_active_valid.value) == 1

    # Bad again: one more report
    await bench.idle(2 * period)
    assert counter.count == 1
    bench.flip(active, "w", 3, [5, 12])
    await bench.idle(4 * period)
    await bench.read_all("w")
    await bench.idle(4 * period)
    bench.model.uncorrectable(active)
    bench.check_status()
    assert counter.count == 2, f"{counter.count - 1} reports after the rewrite"


class DoublesByWord:
    """Uncorrectable events per port and word address, one sample per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.seen = {}
        cocotb.start_soon(self.watch())

    async def watch(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            for port in range(4):
                word = int(self.dut.o_evt[port].value)
                if evt_fields(word)["dbl"]:
                    key = (port, (word >> 10) & 0xFFFF)
                    self.seen[key] = self.seen.get(key, 0) + 1

    def counts(self):
        """counts by word address, for a test whose doubles sit in one RAM"""
        assert len({port for port, _ in self.seen}) <= 1, self.seen
        return {addr: n for (_, addr), n in self.seen.items()}


@cocotb.test()
async def test_doubles_held_together(dut):
    """Two bad words of one W RAM read back to back: each reported once, again after a rewrite."""
    bench, rng = await setup(dut, 23)
    await bench.set_host_mode(True)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(1, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    active = int(dut.o_active_bank.value)
    period = bench.words + bench.det_bands
    counter = DoublesByWord(dut)

    # The bank turns invalid at its first bad word and is then neither read
    # nor swept, so the two words are adjacent and met by one pass of reads
    first = rng.randrange(bench.words - 1)
    bad = [first, first + 1]
    for addr in bad:
        bench.flip(active, "w", addr, [1, 6])
    await bench.read_all("w")
    await bench.idle(4 * period)
    await bench.read_all("w")
    bench.model.uncorrectable(active)
    bench.check_status()
    assert counter.counts() == {a: 1 for a in bad}, counter.counts()

    # The bank is rewritten by the second of two uploads, and both go bad again
    bad_bank = active
    for upload in (2, 3):
        w_entries, mu = bench.random_coefficients(rng)
        await bench.upload(upload, w_entries, mu)
        await bench.upload_done()
        await bench.line_start(block_first=True)
        bench.check_status()
    active = int(dut.o_active_bank.value)
    assert active == bad_bank and int(dut.o_active_valid.value) == 1
    await bench.idle(2 * period)
    assert counter.counts() == {a: 1 for a in bad}, counter.counts()
    for addr in bad:
        bench.flip(active, "w", addr, [3, 8])
    await bench.read_all("w")
    await bench.idle(4 * period)
    bench.model.uncorrectable(active)
    bench.check_status()
    assert counter.counts() == {a: 2 for a in bad}, counter.counts()
# ============================================================================
# Upsets in the write steering copies
# ============================================================================
COEF_TMR = ("u_host_write", "u_write_addr", "u_request", "u_active", "u_upload_open")


class CopyUpsets:
    """Flips one bit of one copy every second cycle, every bit of every copy in turn."""

    def __init__(self, dut, rng, registers):
        self.dut = dut
        self.targets = []
        for tmr in registers:
            width = len(tmr.o_q)
            for copy in range(3):
                storage = getattr(tmr, f"u_copy_{copy}").q_r
                for bit in range(width):
                    self.targets.append((storage, bit))
        rng.shuffle(self.targets)
        self.flips = 0
        self.running = True

    async def run(self):
        while self.running:
            await FallingEdge(self.dut.i_clk)
            await FallingEdge(self.dut.i_clk)
            storage, bit = self.targets[self.flips % len(self.targets)]
            storage.value = int(storage.value) ^ (1 << bit)
            self.flips += 1


@cocotb.test()
async def test_write_copy_upsets(dut):
    """One flipped copy of a write steering register every second cycle changes no word."""
    bench, rng = await setup(dut, 23)
    upsets = CopyUpsets(dut, rng, [getattr(dut, name) for name in COEF_TMR])
    cocotb.start_soon(upsets.run())

    # Run writes, then a host upload into the other bank, until every bit
    # of every copy has been hit
    rounds = 0
    while rounds < 1 or upsets.flips < len(upsets.targets):
        await bench.set_host_mode(False)
        w_words = [rng.getrandbits(96) for _ in range(bench.words)]
        mu_words = [rng.getrandbits(32) for _ in range(bench.det_bands)]
        await bench.fact_run(-4, 0x5A, w_words, mu_words)
        await bench.line_start(block_first=True)
        bench.check_status()
        await bench.check_reads()

        await bench.set_host_mode(True)
        w_entries, mu_host = bench.random_coefficients(rng)
        await bench.upload(7, w_entries, mu_host)
        await bench.upload_done()
        await bench.line_start(block_first=True)
        bench.check_status()
        assert int(dut.o_active_host.value) == 1
        await bench.check_reads()
        rounds += 1
    upsets.running = False
    dut._log.info("%d flips over %d bits of the copies in %d rounds", upsets.flips,
                  len(upsets.targets), rounds)
