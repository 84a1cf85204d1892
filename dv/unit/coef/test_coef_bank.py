# ============================================================================
# test_coef_bank.py : coefficient bank unit tests
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from coef_bench import HOST_REQ_FIELDS, SCHED_FIELDS, SEQ_CTX_FIELDS, evt_fields, pack, setup
from coef_model import WIN_EXP, WIN_MU, WIN_W
from tmr_upsets import CopyUpsets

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

    await bench.block_start()
    assert int(dut.o_active_valid.value) == 1
    assert int(dut.o_active_host.value) == 1
    assert int(dut.o_pending.value) == 0
    await bench.check_reads()

    # The bank is used once only
    await bench.block_start()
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
    await bench.block_start()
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
    await bench.host_upload(rng, 2)
    assert int(dut.o_pending.value) == 1

    second_w, second_mu = bench.random_coefficients(rng)
    await bench.host(1, WIN_W, second_w[0])
    bench.check_status()
    assert int(dut.o_pending.value) == 0
    assert int(dut.o_upload_open.value) == 1
    await bench.block_start()
    assert int(dut.o_active_valid.value) == 0

    # Finishing the second upload installs it whole
    await bench.upload(4, second_w, second_mu)
    await bench.upload_done()
    await bench.block_start()
    await bench.check_reads()


@cocotb.test()
async def test_factorization_port(dut):
    """Run writes reach the inactive bank, done makes it pending, host mode discards."""
    bench, rng = await setup(dut, 15)
    w_words, mu_words = bench.random_run_words(rng)
    await bench.fact_run(-9, 0xA5, w_words, mu_words)
    bench.check_status()
    assert int(dut.o_pending.value) == 1
    await bench.block_start()
    assert int(dut.o_active_window.value) == 0xA5
    assert int(dut.o_active_host.value) == 0
    await bench.check_reads()

    # A failed run marks the active coefficients stale until the next swap
    await bench.fact_fail()
    bench.check_status()
    assert int(dut.o_active_stale.value) == 1
    await bench.block_start()
    assert int(dut.o_active_stale.value) == 1
    w_words = [rng.getrandbits(96) for _ in range(bench.words)]
    await bench.fact_run(3, 0x0F, w_words, mu_words)
    await bench.block_start()
    assert int(dut.o_active_stale.value) == 0
    await bench.check_reads()

    # Host mode discards run results
    await bench.set_host_mode(True)
    await bench.fact_run(1, 0x33, [0] * bench.words, [0] * bench.det_bands)
    bench.check_status()
    assert int(dut.o_pending.value) == 0
    await bench.block_start()
    await bench.check_reads()


@cocotb.test()
async def test_failed_run_keeps_pending_host(dut):
    """A failed run leaves a host upload that waits for its swap."""
    bench, rng = await setup(dut, 17)
    w_words, mu_words = bench.random_run_words(rng)
    await bench.fact_run(0, 0xFF, w_words, mu_words)
    await bench.block_start()

    # Upload ended and HOST_MODE cleared while a run is still going
    await bench.set_host_mode(True)
    await bench.host_upload(rng, 9)
    await bench.set_host_mode(False)
    assert int(dut.o_pending.value) == 1

    await bench.fact_fail()
    bench.check_status()
    assert int(dut.o_active_stale.value) == 1
    assert int(dut.o_pending.value) == 1

    await bench.block_start()
    assert int(dut.o_active_valid.value) == 1
    assert int(dut.o_active_host.value) == 1
    assert int(dut.o_w_exp.value) == 9
    await bench.check_reads()


@cocotb.test()
async def test_restart_invalidates_onboard(dut):
    """Restart invalidates on-board banks, host banks stay."""
    bench, rng = await setup(dut, 16)
    w_words, mu_words = bench.random_run_words(rng)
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
    await bench.host_upload(rng, 6)
    await bench.line_start(block_first=True)
    await bench.host_upload(rng, 7)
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
    active = await bench.host_bank_active(rng)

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
    await bench.host_upload(rng, 2)
    await bench.block_start()
    assert int(dut.o_active_valid.value) == 1
    await bench.check_reads()


async def read_pair(bench, w_addr, mu_addr):
    """One W and one mu read issued in the same cycle, results two cycles on."""
    dut = bench.dut
    bench.drive_seg()
    dut.i_w_rd.value = 1
    dut.i_w_addr.value = w_addr
    dut.i_mu_rd.value = 1
    dut.i_mu_addr.value = mu_addr
    await bench.idle()
    dut.i_w_rd.value = 0
    dut.i_mu_rd.value = 0
    await bench.idle()
    result = int(dut.o_w_ok.value), int(dut.o_mu_ok.value), int(dut.o_w_rdata.value)
    await bench.idle()
    return result


@cocotb.test()
async def test_read_beside_bad_word(dut):
    """A read issued in the cycle of the read that finds a bad word gets no data."""
    bench, rng = await setup(dut, 19)

    # Bad mu word, W read beside it
    active = await bench.host_bank_active(rng)
    bench.flip(active, "mu", 1, [3, 9])
    w_ok, mu_ok, w_data = await read_pair(bench, 2, 1)
    bench.model.uncorrectable(active)
    assert (w_ok, mu_ok, w_data) == (0, 0, 0)
    bench.check_status()

    # Bad W word, mu read beside it
    await bench.host_upload(rng, 3)
    await bench.block_start()
    active = int(dut.o_active_bank.value)
    bench.flip(active, "w", 2, [0, 40])
    w_ok, mu_ok, _ = await read_pair(bench, 2, 1)
    bench.model.uncorrectable(active)
    assert (w_ok, mu_ok) == (0, 0)
    bench.check_status()


@cocotb.test()
async def test_walker_finds_double(dut):
    """The walker alone finds a double flip in the idle cycles of a valid bank."""
    bench, rng = await setup(dut, 18)
    active = await bench.host_bank_active(rng)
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
    await bench.host_upload(rng, 1)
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
    active = await bench.host_bank_active(rng)

    # Second upload waits in the inactive bank
    await bench.host_upload(rng, 2)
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
    await bench.block_start()
    assert int(dut.o_active_bank.value) == active
    assert int(dut.o_active_valid.value) == 1
    await bench.check_reads()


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

    @property
    def count(self):
        return sum(self.seen.values())

    def counts(self):
        """counts by word address, for a test whose doubles sit in one RAM"""
        assert len({port for port, _ in self.seen}) <= 1, self.seen
        return {addr: n for (_, addr), n in self.seen.items()}


async def rewrite_bad_bank(bench, rng, bad_bank):
    """two uploads, so the second rewrites the bad bank and swaps it in"""
    for upload in (2, 3):
        await bench.host_upload(rng, upload)
        await bench.block_start()
    active = int(bench.dut.o_active_bank.value)
    assert active == bad_bank and int(bench.dut.o_active_valid.value) == 1
    return active


@cocotb.test()
async def test_double_counted_once(dut):
    """A bad word is reported once over owner reads and sweeps, and again after a rewrite."""
    bench, rng = await setup(dut, 21)
    active = await bench.host_bank_active(rng)
    period = bench.words + bench.det_bands
    counter = DoublesByWord(dut)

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
    active = await rewrite_bad_bank(bench, rng, active)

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


@cocotb.test()
async def test_doubles_held_together(dut):
    """Two bad words of one W RAM read back to back: each reported once, again after a rewrite."""
    bench, rng = await setup(dut, 23)
    active = await bench.host_bank_active(rng)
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
    active = await rewrite_bad_bank(bench, rng, active)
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
COEF_TMR = ("u_host_write", "u_write_addr", "u_upload_open", "u_upload_seg")
COEF_SEG_TMR = ("u_request", "u_active", "u_return")


@cocotb.test()
async def test_write_copy_upsets(dut):
    """One flipped copy of a write steering register every second cycle changes no word."""
    bench, rng = await setup(dut, 23)
    registers = [getattr(dut, name) for name in COEF_TMR]
    registers += [getattr(dut.g_seg[0].u_seg, name) for name in COEF_SEG_TMR]
    upsets = CopyUpsets(dut, rng, registers)
    cocotb.start_soon(upsets.run())

    # Run writes, then a host upload into the other bank, until every bit
    # of every copy has been hit
    rounds = 0
    while rounds < 1 or upsets.flips < len(upsets.targets):
        await bench.set_host_mode(False)
        w_words, mu_words = bench.random_run_words(rng)
        await bench.fact_run(-4, 0x5A, w_words, mu_words)
        await bench.block_start()
        await bench.check_reads()

        await bench.set_host_mode(True)
        await bench.host_upload(rng, 7)
        await bench.block_start()
        assert int(dut.o_active_host.value) == 1
        await bench.check_reads()
        rounds += 1
    upsets.running = False
    dut._log.info("%d flips over %d bits of the copies in %d rounds", upsets.flips,
                  len(upsets.targets), rounds)
