# ============================================================================
# test_coef_seg.py : coefficient bank tests in the segmented mode
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from coef_bench import evt_fields, evt_port, setup
from coef_model import WIN_EXP, WIN_MU, WIN_W
from tmr_upsets import CopyUpsets

MEM_WBANK = 3
MEM_MUBANK = 4


def seg_slots(slots, segments, seg):
    return slots // segments + (1 if seg < slots % segments else 0)


def slot_segments(slots, segments):
    """Segment of every pixel slot of a line."""
    owner = []
    for seg in range(segments):
        owner += [seg] * seg_slots(slots, segments, seg)
    return owner


def random_words(bench, rng):
    w_words = [rng.getrandbits(96) for _ in range(bench.words)]
    mu_words = [rng.getrandbits(32) for _ in range(bench.det_bands)]
    return w_words, mu_words


async def segmented_setup(dut, seed):
    """Bench in the segmented mode after its mode-change line."""
    bench, rng = await setup(dut, seed)
    bench.segmented = 1
    bench.set_cfg_mode(1)
    await bench.line_start(block_first=True, restart=True, mode_change=True)
    bench.check_status()
    return bench, rng


async def check_every_segment(bench):
    bench.check_status()
    for seg in range(bench.segments):
        await bench.check_reads(seg=seg)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_seg_runs_swap_alone(dut):
    """Run results of some segments swap in at the block start, the others stay."""
    bench, rng = await segmented_setup(dut, 31)
    chosen = [seg for seg in range(bench.segments) if seg % 2 == 1] or [0]
    for seg in chosen:
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg + 3, 0x10 + seg, w_words, mu_words, seg=seg)
    bench.check_status()
    await bench.line_start(block_first=False)
    bench.check_status()
    await bench.line_start(block_first=True)
    bench.check_status()
    for seg in range(bench.segments):
        assert bench.model.seg_status(seg)["valid"] == int(seg in chosen)
    await check_every_segment(bench)

    # The other segments follow a block later, the first ones keep their half
    others = [seg for seg in range(bench.segments) if seg not in chosen]
    for seg in others:
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(-seg, 0x40 + seg, w_words, mu_words, seg=seg)
    banks_before = int(dut.o_seg_bank.value)
    await bench.line_start(block_first=True)
    await check_every_segment(bench)
    for seg in chosen:
        assert (int(dut.o_seg_bank.value) >> seg) & 1 == (banks_before >> seg) & 1


@cocotb.test()
async def test_seg_fail_marks_own_segment(dut):
    """A failed run of segment g marks only segment g's active half stale."""
    bench, rng = await segmented_setup(dut, 32)
    for seg in range(bench.segments):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg, seg, w_words, mu_words, seg=seg)
    await bench.line_start(block_first=True)
    last = bench.segments - 1
    await bench.fact_fail(seg=last)
    bench.check_status()
    assert (int(dut.o_seg_stale.value) >> last) & 1 == 1
    assert int(dut.o_seg_stale.value) == 1 << last

    # A good run of that segment clears the flag at its swap
    w_words, mu_words = random_words(bench, rng)
    await bench.fact_run(7, 0x77, w_words, mu_words, seg=last)
    await bench.line_start(block_first=True)
    await check_every_segment(bench)
    assert int(dut.o_seg_stale.value) == 0


@cocotb.test()
async def test_seg_uploads(dut):
    """Uploads of several segments, each on the segment latched at its first write."""
    bench, rng = await segmented_setup(dut, 33)
    await bench.set_host_mode(True)
    targets = sorted({bench.segments - 1, 0, bench.segments // 2})
    for seg in targets:
        bench.set_upload_seg(seg)
        w_entries, mu = bench.random_coefficients(rng)
        await bench.host(1, WIN_EXP, 0x20 + seg)

        # A changed segment input after the first write does not move the upload
        bench.set_upload_seg((seg + 1) % bench.segments)
        for band, value in enumerate(mu):
            await bench.host(1, WIN_MU + 4 * band, value)
        for entry, value in enumerate(w_entries):
            await bench.host(1, WIN_W + 4 * entry, value)
        assert int(dut.o_upload_open.value) == 1
        await bench.upload_done()
        bench.check_status()
        assert (int(dut.o_seg_pending.value) >> seg) & 1 == 1
    await bench.line_start(block_first=True)
    await check_every_segment(bench)
    assert int(dut.o_seg_host.value) == sum(1 << seg for seg in targets)

    # A new upload over a pending half of another segment clears only that one
    bench.set_upload_seg(targets[-1])
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(9, w_entries, mu)
    await bench.upload_done()
    bench.set_upload_seg(targets[0])
    await bench.host(1, WIN_MU, 5)
    bench.check_status()
    if len(targets) > 1:
        assert (int(dut.o_seg_pending.value) >> targets[-1]) & 1 == 1
    await bench.set_host_mode(False)
    await bench.line_start(block_first=True)
    await check_every_segment(bench)


@cocotb.test()
async def test_seg_unused_segment_waits(dut):
    """An upload to a segment the global mode does not use swaps once the mode uses it."""
    bench, rng = await setup(dut, 34)
    if bench.segments < 2:
        return
    await bench.set_host_mode(True)
    seg = bench.segments - 1
    bench.set_upload_seg(seg)
    bench.set_cfg_mode(1)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(3, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    bench.check_status()
    assert (int(dut.o_seg_pending.value) >> seg) & 1 == 1
    assert (int(dut.o_seg_valid.value) >> seg) & 1 == 0

    # The mode-change line keeps the half, recorded under the new mode, and swaps it
    bench.segmented = 1
    await bench.line_start(block_first=True, restart=True, mode_change=True)
    bench.check_status()
    assert (int(dut.o_seg_valid.value) >> seg) & 1 == 1
    await bench.check_reads(seg=seg)


@cocotb.test()
async def test_mode_change_invalidates(dut):
    """A mode change drops on-board halves and host halves recorded under the old mode."""
    bench, rng = await setup(dut, 35)
    segs = bench.segments

    # On-board active and pending halves of segment 0
    for _ in range(2):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(1, 0x3, w_words, mu_words)
        await bench.line_start(block_first=True)
    w_words, mu_words = random_words(bench, rng)
    await bench.fact_run(2, 0x6, w_words, mu_words)

    # Host halves of the other segments under both modes, some swapped in
    # through a segmented stretch
    await bench.set_host_mode(True)
    for seg in range(1, segs):
        for step in range(2):
            bench.set_upload_seg(seg)
            bench.set_cfg_mode((seg + step) % 2)
            w_entries, mu = bench.random_coefficients(rng)
            await bench.upload(seg + step, w_entries, mu)
            await bench.upload_done()
            if step == 0:
                bench.segmented = 1
                await bench.line_start(block_first=True, restart=True, mode_change=True)
                bench.segmented = 0
                await bench.line_start(block_first=False, restart=True, mode_change=True)
    bench.check_status()

    # Into the segmented mode: the halves recorded under mode 1 survive
    bench.set_cfg_mode(1)
    bench.segmented = 1
    await bench.line_start(block_first=True, restart=True, mode_change=True)
    await check_every_segment(bench)
    for seg in range(segs):
        for bank in bench.model.segs[seg].banks:
            assert not bank.valid or (bank.host and bank.mode == 1)

    # And back: every half recorded under mode 1 goes too
    bench.segmented = 0
    await bench.line_start(block_first=False, restart=True, mode_change=True)
    await check_every_segment(bench)
    assert int(dut.o_seg_valid.value) == 0
    assert int(dut.o_seg_pending.value) == 0


@cocotb.test()
async def test_segment_restart(dut):
    """A segment restart drops that segment's on-board halves, host halves stay."""
    bench, rng = await segmented_setup(dut, 36)
    segs = bench.segments
    for seg in range(segs):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg, 0x80 | seg, w_words, mu_words, seg=seg)
    await bench.line_start(block_first=True)
    for seg in range(segs):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg + 1, 0x90 | seg, w_words, mu_words, seg=seg)
    bench.check_status()

    # Restart of the last segment at a block start: its pending half is not swapped
    target = segs - 1
    await bench.line_start(block_first=True, seg_restart=1 << target)
    await check_every_segment(bench)
    assert (int(dut.o_seg_valid.value) >> target) & 1 == 0
    assert (int(dut.o_seg_pending.value) >> target) & 1 == 0
    assert int(dut.o_seg_valid.value) == ((1 << segs) - 1) & ~(1 << target)

    # A host half of segment 0 survives its segment restart
    await bench.set_host_mode(True)
    bench.set_upload_seg(0)
    w_entries, mu = bench.random_coefficients(rng)
    await bench.upload(4, w_entries, mu)
    await bench.upload_done()
    await bench.line_start(block_first=True)
    await bench.line_start(block_first=False, seg_restart=1)
    await check_every_segment(bench)
    assert int(dut.o_seg_host.value) & 1 == 1
    assert int(dut.o_seg_valid.value) & 1 == 1


@cocotb.test()
async def test_seg_bad_word(dut):
    """A bad word in one segment's active half leaves the other segments valid."""
    bench, rng = await segmented_setup(dut, 37)
    segs = bench.segments
    for seg in range(segs):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg, 0x20 | seg, w_words, mu_words, seg=seg)
    await bench.line_start(block_first=True)
    target = segs // 2
    active = (int(dut.o_seg_bank.value) >> target) & 1
    bench.flip(active, "w", 1, [0, 7], seg=target)
    events = []

    async def watch():
        while True:
            await FallingEdge(dut.i_clk)
            for port in range(4 * segs):
                word = evt_port(dut, port)
                if evt_fields(word)["dbl"]:
                    events.append((port, evt_fields(word)))

    watcher = cocotb.start_soon(watch())
    got = await bench.read_all("w", seg=target)
    bench.model.uncorrectable(active, seg=target)
    assert got[1] == (0, 0) and got[0][1] == 1
    await check_every_segment(bench)
    watcher.cancel()
    assert len(events) == 1, events
    port, fields = events[0]
    assert port == 4 * target + active
    assert (fields["mem"], fields["inst"], fields["addr"]) == (MEM_WBANK, 2 * target + active, 1)

    # The walker of another segment's mu RAM reports under that segment's number
    if segs == 1:
        return
    other = (target + 1) % segs
    active = (int(dut.o_seg_bank.value) >> other) & 1
    bench.flip(active, "mu", 2, [3, 9], seg=other)
    events.clear()
    watcher = cocotb.start_soon(watch())
    await bench.idle(4 * (bench.words + bench.det_bands))
    watcher.cancel()
    bench.model.uncorrectable(active, seg=other)
    await check_every_segment(bench)
    assert [(p, f["mem"], f["inst"]) for p, f in events] == \
        [(4 * other + 2 + active, MEM_MUBANK, 2 * other + active)]


@cocotb.test()
async def test_seg_line_reads(dut):
    """A line of slots that crosses every segment, with run writes beside the reads."""
    bench, rng = await segmented_setup(dut, 38)
    segs = bench.segments
    slots = 3 * segs + 1 if segs > 1 else 5
    owner = slot_segments(slots, segs)
    for seg in range(segs):
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(seg - 4, 0x50 | seg, w_words, mu_words, seg=seg)
    await bench.line_start(block_first=True)
    bench.check_status()

    # Slot q reads mu of pixel slot q and W of pixel slot q - 1, and a run
    # writes the inactive half of the last segment meanwhile
    dut.i_fact_seg.value = segs - 1
    run_w, run_mu = random_words(bench, rng)
    # Reads fill every slot to its last cycle, so returns cross into the next slot
    cycle_len = max(bench.words, bench.det_bands)
    expect = []
    got = []
    write = 0
    for q in range(slots + 1):
        for cyc in range(cycle_len):
            feed = owner[q] if q < slots else 0
            score = owner[q - 1] if q >= 1 else 0
            bench.drive_seg(score_seg=score, feed_seg=feed)
            w_rd = q >= 1 and cyc < bench.words
            mu_rd = q < slots and cyc < bench.det_bands
            dut.i_w_rd.value = int(w_rd)
            dut.i_w_addr.value = cyc if w_rd else 0
            dut.i_mu_rd.value = int(mu_rd)
            dut.i_mu_addr.value = cyc if mu_rd else 0
            if w_rd:
                expect.append(("w", score, cyc))
            if mu_rd:
                expect.append(("mu", feed, cyc))
            dut.i_fact_wr.value = 0
            dut.i_fact_mu_wr.value = 0
            dut.i_fact_const_wr.value = 0
            if write < bench.words:
                dut.i_fact_wr.value = 1
                dut.i_fact_w_addr.value = write
                dut.i_fact_w_data.value = run_w[write]
                bench.model.fact_w(write, run_w[write], segs - 1)
            elif write < bench.words + bench.det_bands:
                band = write - bench.words
                dut.i_fact_mu_wr.value = 1
                dut.i_fact_mu_addr.value = band
                dut.i_fact_mu_data.value = run_mu[band]
                bench.model.fact_mu(band, run_mu[band], segs - 1)
            elif write < bench.words + bench.det_bands + bench.targets:
                target = write - bench.words - bench.det_bands
                dut.i_fact_const_wr.value = 1
                dut.i_fact_const_target.value = target
                dut.i_fact_const_data.value = run_mu[target] << 20
                bench.model.fact_const(target, run_mu[target] << 20, segs - 1)
            write += 1
            await FallingEdge(dut.i_clk)
            got.append((int(dut.o_w_ok.value), int(dut.o_w_rdata.value),
                        int(dut.o_w_exp.value), int(dut.o_mu_ok.value),
                        int(dut.o_mu_rdata.value)))
    dut.i_w_rd.value = 0
    dut.i_mu_rd.value = 0
    dut.i_fact_wr.value = 0
    dut.i_fact_mu_wr.value = 0
    dut.i_fact_const_wr.value = 0
    bench.drive_seg()
    for _ in range(2):
        await FallingEdge(dut.i_clk)
        got.append((int(dut.o_w_ok.value), int(dut.o_w_rdata.value),
                    int(dut.o_w_exp.value), int(dut.o_mu_ok.value),
                    int(dut.o_mu_rdata.value)))

    # Each read answers two cycles later, W with the exponent of its segment
    w_returns = [(g[0], g[1], g[2]) for g in got]
    mu_returns = [(g[3], g[4]) for g in got]
    cycle = 0
    for q in range(slots + 1):
        for cyc in range(cycle_len):
            at = cycle + 1
            if q >= 1 and cyc < bench.words:
                seg = owner[q - 1]
                data, ok = bench.model.read_w(cyc, seg)
                assert w_returns[at] == (ok, data, bench.model.w_exp(seg)), \
                    f"slot {q} W word {cyc} of segment {seg}: {w_returns[at]}"
            if q < slots and cyc < bench.det_bands:
                seg = owner[q]
                data, ok = bench.model.read_mu(cyc, seg)
                assert mu_returns[at] == (ok, data), \
                    f"slot {q} mu word {cyc} of segment {seg}: {mu_returns[at]}"
            cycle += 1
    dut._log.info("%d slots over %d segments, %d reads", slots, segs, len(expect))

    # The written half comes in whole at the next block
    await bench.idle(2)
    dut.i_fact_done.value = 1
    dut.i_fact_exp.value = 0x33
    dut.i_fact_window.value = 0x0F
    await bench.idle()
    dut.i_fact_done.value = 0
    bench.model.fact_done(0x33, 0x0F, segs - 1)
    await bench.line_start(block_first=True)
    await check_every_segment(bench)


@cocotb.test()
async def test_seg_copy_upsets(dut):
    """One flipped copy of a steering register in any segment changes no word."""
    bench, rng = await segmented_setup(dut, 39)
    names = ("u_request", "u_active", "u_return")
    registers = [getattr(dut, name) for name in
                 ("u_host_write", "u_write_addr", "u_upload_open", "u_upload_seg", "u_exp_seg")]
    for seg in range(bench.segments):
        registers += [getattr(dut.g_seg[seg].u_seg, name) for name in names]
    upsets = CopyUpsets(dut, rng, registers)
    cocotb.start_soon(upsets.run())

    rounds = 0
    while rounds < 1 or upsets.flips < len(upsets.targets):
        seg = rounds % bench.segments
        await bench.set_host_mode(False)
        w_words, mu_words = random_words(bench, rng)
        await bench.fact_run(-2, 0x11, w_words, mu_words, seg=seg)
        await bench.set_host_mode(True)
        bench.set_upload_seg((seg + 1) % bench.segments)
        w_entries, mu_host = bench.random_coefficients(rng)
        await bench.upload(5, w_entries, mu_host)
        await bench.upload_done()
        await bench.line_start(block_first=True)
        await check_every_segment(bench)
        rounds += 1
    upsets.running = False
    dut._log.info("%d flips over %d bits of the copies in %d rounds", upsets.flips,
                  len(upsets.targets), rounds)
