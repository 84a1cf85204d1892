# ============================================================================
# test_coef_filter.py : matched-filter fields of the coefficient banks
# ============================================================================

import os

import cocotb

from coef_bench import setup
from coef_model import WIN_CONST, WIN_EV, WIN_MASK, WIN_MU, WIN_VM, WIN_W
from tmr_upsets import CopyUpsets

HOST_FILTER_MASK_BIT = 3


def vm_addr(target, band):
    return WIN_VM + 0x100 * target + 4 * band


def const_addr(target, high):
    return WIN_CONST + 8 * target + (4 if high else 0)


async def run_half_active(bench, rng, seg=0):
    """one run written and swapped in"""
    w_words, mu_words = bench.random_run_words(rng)
    await bench.fact_run(rng.randrange(-8, 8), 0x3C, w_words, mu_words, seg=seg)
    await bench.block_start()
    return int(bench.dut.o_active_bank.value)


async def filter_upload(bench, rng):
    """a full filter upload, every band's coefficients ahead of its MU write"""
    t = bench.targets
    w_entries, mu = bench.random_coefficients(rng)
    await bench.host(1, 0, rng.getrandbits(8))
    for band, value in enumerate(mu):
        for target in range(t):
            await bench.host(1, vm_addr(target, band), rng.getrandbits(32))
        await bench.host(1, WIN_MU + 4 * band, value)
    for entry, value in enumerate(w_entries):
        await bench.host(1, WIN_W + 4 * entry, value)
    for target in range(t):
        await bench.host(1, const_addr(target, False), rng.getrandbits(32))
        await bench.host(1, const_addr(target, True), rng.getrandbits(32))
        await bench.host(1, WIN_EV + 4 * target, rng.getrandbits(32))
    await bench.host(1, WIN_MASK, rng.getrandbits(32))
    await bench.upload_done()


# ============================================================================
# Run writes and reads
# ============================================================================
@cocotb.test()
async def test_run_words_and_reads(dut):
    """Run writes of mu words, constants and fields reach the feed and constant reads."""
    bench, rng = await setup(dut, 41)
    for _ in range(3):
        await run_half_active(bench, rng)
        await bench.check_reads()

    # A slot's pattern: the bands, then the constants in the free cycles
    dut.i_mu_rd.value = 0
    got = []
    total = bench.det_bands + bench.targets
    for cycle in range(total + 2):
        dut.i_mu_rd.value = int(cycle < bench.det_bands)
        dut.i_mu_addr.value = cycle if cycle < bench.det_bands else 0
        const = bench.det_bands <= cycle < total
        dut.i_const_rd.value = int(const)
        dut.i_const_target.value = cycle - bench.det_bands if const else 0
        await bench.idle()
        got.append((int(dut.o_mu_ok.value), int(dut.o_mu_rdata.value),
                    int(dut.o_vm_rdata.value), int(dut.o_const_ok.value),
                    int(dut.o_const_rdata.value)))
    dut.i_mu_rd.value = 0
    dut.i_const_rd.value = 0
    for cycle in range(total):
        at = cycle + 1
        if cycle < bench.det_bands:
            data, ok = bench.model.read_mu(cycle)
            expect = (ok, data, bench.model.read_vm(cycle), 0, 0)
        else:
            data, ok = bench.model.read_const(cycle - bench.det_bands)
            expect = (0, 0, 0, ok, data)
        assert got[at] == expect, f"cycle {cycle}: got {got[at]} expected {expect}"


# ============================================================================
# Host uploads
# ============================================================================
@cocotb.test()
async def test_upload_orders(dut):
    """Coefficients before MU_b, MU_b alone and coefficients after MU_b."""
    bench, rng = await setup(dut, 42)
    await bench.set_host_mode(True)
    t = bench.targets
    w_entries, mu = bench.random_coefficients(rng)
    await bench.host(1, 0, 0x11)
    for band, value in enumerate(mu):
        order = band % 3
        if order == 2:
            # every coefficient ahead of the band's MU write
            for target in range(t):
                await bench.host(1, vm_addr(target, band), rng.getrandbits(32))
        elif order == 1:
            # one of them, with the one staged after the last MU write
            await bench.host(1, vm_addr(t - 1, band), rng.getrandbits(32))
        await bench.host(1, WIN_MU + 4 * band, value)
        if order == 0:
            # staged for the next MU write, whatever its band
            await bench.host(1, vm_addr(0, band), rng.getrandbits(32))

    # Staged after the last MU write of the upload, for the next upload
    await bench.host(1, vm_addr(t - 1, 0), 0xABCDEF)
    for entry, value in enumerate(w_entries):
        await bench.host(1, WIN_W + 4 * entry, value)

    # Constants: both halves, the high half alone, and a low half that the
    # next target's high half takes
    for target in range(t):
        if target % 3 == 0:
            await bench.host(1, const_addr(target, False), rng.getrandbits(32))
            await bench.host(1, const_addr(target, True), rng.getrandbits(32))
        elif target % 3 == 1:
            await bench.host(1, const_addr(target, True), rng.getrandbits(32))
            await bench.host(1, const_addr(target, False), rng.getrandbits(32))
        await bench.host(1, WIN_EV + 4 * target, rng.getrandbits(32))
    await bench.host(1, WIN_MASK, rng.getrandbits(32))
    await bench.upload_done()
    await bench.block_start()
    await bench.check_reads()
    assert int(dut.o_target_mask.value) == bench.model.filter_fields()[0]

    # The next upload's first MU write takes the staged coefficients
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(3, w_entries, mu)
    await bench.upload_done()
    await bench.block_start()
    await bench.check_reads()
    assert bench.model.read_vm(0) == 0xABCDEF << (24 * (t - 1))
    assert all(bench.model.read_vm(band) == 0 for band in range(1, bench.det_bands))


@cocotb.test()
async def test_release_one_upload(dut):
    """W, mu and the exponent alone: zero coefficients and constants, no target valid."""
    bench, rng = await setup(dut, 43)
    await run_half_active(bench, rng)
    await bench.set_host_mode(True)
    await filter_upload(bench, rng)
    await bench.block_start()
    await bench.check_reads()

    # A filter upload ends and waits, and a plain upload over the same half
    # clears its mask when it opens
    await filter_upload(bench, rng)
    assert int(dut.o_pending.value) == 1
    await bench.host_upload(rng, 5)
    await bench.block_start()
    await bench.check_reads()
    assert int(dut.o_active_valid.value) == 1
    assert int(dut.o_target_mask.value) == 0
    for band in range(bench.det_bands):
        assert bench.model.read_vm(band) == 0
    for target in range(bench.targets):
        assert bench.model.read_const(target) == (0, 1)


@cocotb.test()
async def test_filter_window_decode(dut):
    """Filter windows past the targets or bands are refused, and every one reads with err."""
    bench, _ = await setup(dut, 44)
    await bench.set_host_mode(True)
    t = bench.targets
    bad = [WIN_MASK + 4, const_addr(t, False) if t < 8 else WIN_CONST + 0x40,
           WIN_EV + 4 * t if t < 8 else WIN_EV + 0x20,
           WIN_VM + 0x100 * t if t < 8 else WIN_VM + 0x800, WIN_VM + 2]
    if bench.det_bands < 64:
        bad.append(vm_addr(0, bench.det_bands))
    for addr in bad:
        err, _ = await bench.host(1, addr, 0x55)
        assert err == 1, f"0x{addr:04x} accepted"
    assert int(dut.o_upload_open.value) == 0
    for addr in [WIN_MASK, const_addr(0, True), WIN_EV, vm_addr(t - 1, 0)]:
        err, _ = await bench.host(0, addr)
        assert err == 1


# ============================================================================
# Memory upsets
# ============================================================================
@cocotb.test()
async def test_single_flips_in_filter_fields(dut):
    """Single flips in coefficients and constants are corrected."""
    bench, rng = await setup(dut, 45)
    active = await run_half_active(bench, rng)
    d = bench.det_bands
    stored = [int(bench.ram_word(active, "mu", addr).value) for addr in range(d + bench.targets)]
    for band in range(d):
        bench.flip(active, "mu", band, [32 + rng.randrange(24 * bench.targets)])
    for target in range(bench.targets):
        bench.flip(active, "mu", d + target, [rng.randrange(64)])
    await bench.check_reads()
    bench.check_status()
    assert int(dut.o_active_valid.value) == 1

    # and again after the walker has swept the written-back words, which
    # hold every field as it was written
    await bench.idle(4 * (d + bench.targets))
    await bench.check_reads()
    assert int(dut.o_active_valid.value) == 1
    for addr, word in enumerate(stored):
        assert int(bench.ram_word(active, "mu", addr).value) == word, f"mu word {addr}"


@cocotb.test()
async def test_double_in_coefficient(dut):
    """A double flip in a coefficient drops the half for the rest of the block."""
    bench, rng = await setup(dut, 46)
    active = await run_half_active(bench, rng)
    band = bench.det_bands // 2
    base = 32 + 24 * (bench.targets - 1)
    bench.flip(active, "mu", band, [base + 3, base + 17])
    got = await bench.read_all("mu")
    bench.model.uncorrectable(active)
    assert got[band] == (0, 0) and got[band - 1][1] == 1
    bench.check_status()
    await bench.check_reads()
    await bench.line_start(block_first=False)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0
    assert int(dut.o_target_mask.value) == 0


@cocotb.test()
async def test_double_in_constant(dut):
    """A double flip in a constant word, found by a constant read or by the walker."""
    bench, rng = await setup(dut, 47)
    active = await run_half_active(bench, rng)
    target = bench.targets - 1
    bench.flip(active, "mu", bench.det_bands + target, [0, 63])
    got = await bench.read_all("const")
    bench.model.uncorrectable(active)
    assert got[target] == (0, 0)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0

    # The walker alone finds the next one
    active = await run_half_active(bench, rng)
    active = await run_half_active(bench, rng)
    bench.flip(active, "mu", bench.det_bands, [5, 40])
    assert await bench.sweep_for_double()
    bench.model.uncorrectable(active)
    bench.check_status()
    assert int(dut.o_active_valid.value) == 0


# ============================================================================
# Register upsets
# ============================================================================
def filter_registers(dut, segments):
    registers = [dut.g_filter_host.u_host_filter, dut.g_const_clear.u_const_clear]
    for seg in range(segments):
        unit = dut.g_seg[seg].u_seg
        registers.append(unit.g_word_return.u_const_return)
        for half in range(2):
            block = unit.g_filter.g_half[half]
            registers += [block.u_mask, block.u_ev, block.u_gen]
    return registers


@cocotb.test()
async def test_filter_copy_upsets(dut):
    """One flipped copy of any new triplicated register, every bit of every copy, is invisible."""
    bench, rng = await setup(dut, 48)
    upsets = CopyUpsets(dut, rng, filter_registers(dut, bench.segments))
    cocotb.start_soon(upsets.run())
    rounds = 0
    while rounds < 1 or upsets.flips < len(upsets.targets):
        await bench.set_host_mode(False)
        await run_half_active(bench, rng)
        await bench.check_reads()
        await bench.set_host_mode(True)
        await filter_upload(bench, rng)
        await bench.block_start()
        await bench.check_reads()
        rounds += 1
    upsets.running = False
    dut._log.info("%d flips over %d bits of the copies in %d rounds", upsets.flips,
                  len(upsets.targets), rounds)


def flip_all_copies(tmr, bit):
    for copy in range(3):
        storage = getattr(tmr, f"u_copy_{copy}").q_r
        storage.value = int(storage.value) ^ (1 << bit)


# The TMR register's own assertions report an upset of every copy, so this
# test runs only in the build without them
UNCHECKED = os.environ.get("COEF_ASSERTIONS_OFF") == "1"


@cocotb.skipif(not UNCHECKED, reason="runs without the design's assertions, build "
               "coef_d8_t4_unchecked of run_coef.sh")
@cocotb.test()
async def test_filter_triple_flips(dut):
    """The same bit flipped in all three copies of each new register is seen."""
    assert UNCHECKED, "the design's assertions are on in this build"
    bench, rng = await setup(dut, 49)
    await run_half_active(bench, rng)
    active = await run_half_active(bench, rng)
    half = dut.g_seg[0].u_seg.g_filter.g_half[active]

    # Active half fields
    for tmr, port, width in [(half.u_mask, dut.o_target_mask, bench.targets),
                             (half.u_ev, dut.o_ev, 8 * bench.targets),
                             (half.u_gen, dut.o_gen, 8)]:
        bit = rng.randrange(width)
        before = int(port.value)
        flip_all_copies(tmr, bit)
        await bench.idle(2)
        assert int(port.value) == before ^ (1 << bit), f"{tmr._name} bit {bit} not seen"
        flip_all_copies(tmr, bit)
        await bench.idle(2)
        assert int(port.value) == before

    # Return tag: a band read comes back as a constant
    dut.i_mu_rd.value = 1
    dut.i_mu_addr.value = 1
    await bench.idle()
    dut.i_mu_rd.value = 0
    flip_all_copies(dut.g_seg[0].u_seg.g_word_return.u_const_return, 0)
    await bench.idle()
    assert (int(dut.o_mu_ok.value), int(dut.o_const_ok.value)) == (0, 1)
    await bench.idle(2)

    # Constant clear: zeroes a constant word of the idle half
    await bench.set_host_mode(True)
    idle = 1 - active
    word = bench.ram_word(idle, "mu", bench.det_bands)
    assert int(word.value) != 0
    flip_all_copies(dut.g_const_clear.u_const_clear, 0)
    await bench.idle(4)
    assert int(word.value) == 0

    # Host filter write: a mask write out of nothing opens an upload
    flip_all_copies(dut.g_filter_host.u_host_filter, HOST_FILTER_MASK_BIT)
    await bench.idle(2)
    assert int(dut.o_upload_open.value) == 1
