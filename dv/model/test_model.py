# ============================================================================
# test_model.py : model self-checks against the float64 reference
# ============================================================================

import struct
from fractions import Fraction

import numpy as np
import pytest

import mf_model as mf
import rx_float
import rxd_model as rm
import scene as sc
from scene import Scene, bil_beats, target_spectrum

SMALL = rm.Build(pixels=16, in_bands=12, det_bands=8, lanes=2,
                 block_lines=2, window_blocks=2)


# ============================================================================
# Build constants
# ============================================================================
def test_default_build_constants():
    b = rm.Build()
    assert b.slot_cycles == 542
    assert b.rec_base == 1646
    assert b.sched_cycles == 140401
    assert b.line_min == 140401
    assert b.beats_per_line == 65536
    assert b.w_words == 520 and b.ring_words == 536


def test_small_build_constants():
    b = rm.Build(pixels=16, in_bands=8, det_bands=8, lanes=1,
                 block_lines=2, window_blocks=2)
    assert b.line_min == 4842
    assert b.slot_cycles == 18


@pytest.mark.parametrize("lanes, words", [(1, 1), (2, 1), (3, 2), (4, 1),
                                          (5, 2), (6, 2), (7, 3), (8, 2)])
def test_words_per_band(lanes, words):
    assert rm.Build(lanes=lanes).words_per_band == words


def test_record_schedule_order():
    for lanes in range(1, 9):
        b = rm.Build(pixels=32, in_bands=8, det_bands=8, lanes=lanes)
        cycles = [b.t_rec(p) for p in range(b.pixels)]
        assert cycles == sorted(set(cycles))
        assert b.summary_cycle > cycles[-1]
        assert b.summary_cycle < b.sched_cycles + rm.INGEST_LAT


# ============================================================================
# Binning
# ============================================================================
def random_bandmap(rng, in_bands, det_bands):
    while True:
        widths = rng.integers(1, 5, size=det_bands)
        spare = in_bands - int(widths.sum())
        if spare >= 0:
            break
    gaps = np.diff(np.sort(rng.integers(0, spare + 1, size=det_bands + 1)))
    bandmap, pos = [], int(rng.integers(0, spare - int(gaps.sum()) + 1))
    for width, gap in zip(widths, gaps):
        pos += int(gap)
        bandmap.append((pos, int(width)))
        pos += int(width)
    return bandmap


@pytest.mark.parametrize("seed", range(6))
def test_binning_against_numpy(seed):
    rng = np.random.default_rng(seed)
    in_bands, det_bands, pixels = 64, 16, 32
    bandmap = random_bandmap(rng, in_bands, det_bands)
    assert rm.bandmap_valid(bandmap, in_bands)
    raw = rng.integers(0, 0x4000, size=(in_bands, pixels))
    raw[rng.integers(0, in_bands, 6), rng.integers(0, pixels, 6)] = 0xFFFF
    raw[rng.integers(0, in_bands, 6), rng.integers(0, pixels, 6)] = 0x4000
    sat_level = int(rng.integers(0x3000, 0x4000))

    select = np.zeros((det_bands, in_bands), dtype=np.int64)
    for b, (first, width) in enumerate(bandmap):
        select[b, first:first + width] = 1
    expect_x = (select @ raw).T % 65536
    hot = ((raw >= sat_level) | (raw > 0x3FFF)).astype(np.int64)
    expect_sat = (select @ hot).sum(axis=0) > 0

    x, sat = rm.bin_line(raw, bandmap, sat_level)
    assert np.array_equal(x, expect_x)
    assert np.array_equal(sat, expect_sat)


def test_bandmap_rules():
    assert rm.bandmap_valid([(0, 1), (1, 4), (9, 2)], 11)
    assert not rm.bandmap_valid([(0, 2), (1, 1)], 8)
    assert not rm.bandmap_valid([(4, 1), (2, 1)], 8)
    assert not rm.bandmap_valid([(0, 1), (7, 2)], 8)
    assert not rm.bandmap_valid([(0, 0), (1, 1)], 8)


def test_bil_round_trip():
    rng = np.random.default_rng(3)
    raw = rng.integers(0, 65536, size=(8, 16))
    beats = bil_beats(raw)
    assert len(beats) == 8 * 16 // 4
    assert beats[1] & 0xFFFF == raw[0, 4]
    assert np.array_equal(rm.beats_to_raw(beats, rm.Build(pixels=16, in_bands=8,
                                                          det_bands=8)), raw)


# ============================================================================
# Number formats
# ============================================================================
def binary32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def test_binary32_against_struct():
    rng = np.random.default_rng(5)
    values = [0, 1, 2, 65535, 65536, rm.D_MAX, (1 << 24) - 1, (1 << 24) + 1,
              (1 << 25) + 1, (1 << 25) + 3, (1 << 25) + 2, (1 << 26) + 2]
    for shift in range(25, 48):
        for m in (0xFFFFFF, 0x800001, 0xABCDEF):
            base = m << (shift - 24)
            half = 1 << (shift - 25)
            values += [base + half, base + half + 1, base + half - 1,
                       base + (half << 1) - 1]
    values += [int(v) for v in rng.integers(0, 1 << 48, size=4000, dtype=np.int64)]
    values += [int(v) for v in rng.integers(0, 1 << 30, size=2000, dtype=np.int64)]
    for d in values:
        d = min(d, rm.D_MAX)
        assert rm.d_to_binary32(d) == binary32_bits(d / 65536.0), hex(d)


def test_quantize_coefficients():
    rng = np.random.default_rng(7)
    for scale in (1e-6, 1e-3, 0.37, 5.0, 300.0):
        weights = np.tril(rng.standard_normal((8, 8))) * scale
        mean = rng.uniform(0, 60000, 8)
        wm, ew, mu = rm.quantize_coefficients(weights, mean)
        peak = max(abs(v) for v in wm)
        assert 1 << 22 <= peak <= 1 << 23
        assert all(-(1 << 23) <= v < 1 << 23 for v in wm)
        error = np.abs(rm.dequantize_weights(wm, ew, 8) - np.tril(weights))
        assert error.max() <= 2.0 ** (ew - 1)
        assert np.abs(np.array(mu) / 65536.0 - mean).max() <= 2.0 ** -17


def test_score_exact_small_case():
    # W = 2^-4 I, mu = 100, x = 104 gives y = 0.25 per band, d = D / 16
    det = 8
    wm = [0] * (det * (det + 1) // 2)
    for i in range(det):
        wm[rm.tri_index(i, i)] = 1 << 22
    x = np.full((1, det), 104)
    mu = [100 << 16] * det
    assert rm.score_vectors(x, wm, -26, mu) == [det * 65536 // 16]
    assert rm.score_vectors(np.full((1, det), 100), wm, -26, mu) == [0]


def test_score_saturates():
    det = 8
    wm = [0] * (det * (det + 1) // 2)
    for i in range(det):
        wm[rm.tri_index(i, i)] = (1 << 23) - 1
    d = rm.score_vectors(np.full((1, det), 65535), wm, 20, [0] * det)
    assert d == [rm.D_MAX]


# ============================================================================
# Accuracy against float64
# ============================================================================
def fitted_case(cond, det_bands=64, pixels=1024, seed=11):
    bandmap = rm.identity_bandmap(det_bands)
    scene = Scene(pixels, det_bands, bandmap, lines=2, cond=cond,
                  sigma_max=800.0, level=4000, seed=seed)
    spectrum = target_spectrum(det_bands)
    for k in range(12):
        scene.implant(1, 40 * k + 3, spectrum, 150.0 * (k + 1))
    train = scene.x[0]
    mean, cov = rx_float.mean_covariance(train)
    test = scene.x[1]
    return scene, mean, cov, test


@pytest.mark.parametrize("cond", [1.0, 1e2, 1e4, 1e5])
def test_score_accuracy(cond):
    scene, mean, cov, test = fitted_case(cond)
    loaded = rx_float.condition_number(cov)
    assert loaded >= 0.5 * cond
    weights = rx_float.whitener(cov)
    wm, ew, mu = rm.quantize_coefficients(weights, mean)
    fixed = np.array(rm.score_vectors(test, wm, ew, mu), dtype=np.float64) / 65536.0
    exact = rx_float.rx_scores(test, mean, cov)
    rel = np.abs(fixed - exact) / exact
    print(f"cond {loaded:.3g}: max rel err 2^{np.log2(rel.max()):.2f}, "
          f"median 2^{np.log2(np.median(rel)):.2f}")
    assert rel.max() <= 2.0 ** -10


@pytest.mark.parametrize("cond", [1e2, 1e5])
def test_flag_agreement(cond):
    scene, mean, cov, test = fitted_case(cond, seed=21)
    weights = rx_float.whitener(cov)
    wm, ew, mu = rm.quantize_coefficients(weights, mean)
    fixed = np.array(rm.score_vectors(test, wm, ew, mu), dtype=np.int64)
    exact = rx_float.rx_scores(test, mean, cov)
    threshold = float(np.percentile(exact, 97))
    thr_fixed = int(round(threshold * 65536))
    model_flag = fixed >= thr_fixed
    float_flag = exact >= threshold
    clear = np.abs(exact - threshold) > 0.01 * threshold
    disagree = np.flatnonzero(clear & (model_flag != float_flag))
    near = np.flatnonzero(~clear & (model_flag != float_flag))
    for p in disagree:
        print(f"pixel {p}: float {exact[p]:.6f} fixed {fixed[p] / 65536:.6f} "
              f"threshold {threshold:.6f}")
    print(f"{int(model_flag.sum())} flagged, {len(near)} disagreements within 1 %")
    assert len(disagree) == 0


# ============================================================================
# Framing
# ============================================================================
def feed(model, beats, start, tag, last=True, first=True):
    result = None
    for k, beat in enumerate(beats):
        is_last = last and k == len(beats) - 1
        out = model.feed_beat(start + k, beat, first and k == 0, is_last, tag)
        result = out or result
    return result, start + len(beats) - 1


def test_framing_drops_and_resync():
    b = SMALL
    model = rm.RxdModel(b)
    model.set_ctrl(True, False)
    beats = [0x0001000100010001] * b.beats_per_line
    cycle = 100
    res, last = feed(model, beats, cycle, 0xA0)
    assert res.line == 0 and res.time_tag == 0xA0
    cycle = last + b.line_min

    # short by tlast
    res, _ = feed(model, beats[:5], cycle, 0xA1)
    assert res is None and model.counters["short"] == 1
    # cut by a new first beat
    feed(model, beats[:7], cycle + 10, 0xA2, last=False)
    res, last2 = feed(model, beats, cycle + 20, 0xA3)
    assert model.counters["short"] == 2
    assert res is not None and res.line == 1 and res.time_tag == 0xA3

    # long line, then stray beats without a first beat are ignored
    cycle = last2 + b.line_min
    res, _ = feed(model, beats + beats[:3], cycle, 0xA4)
    assert res is None and model.counters["long"] == 1
    feed(model, beats[:4], cycle + 500, 0xA5, first=False)

    # overrun by one cycle, then exactly LINE_MIN
    start = last2 + b.line_min - b.beats_per_line
    res, _ = feed(model, beats, start, 0xA6)
    assert res is None and model.counters["overrun"] == 1
    res, last3 = feed(model, beats, start + 1, 0xA7)
    assert res.line == 2 and last3 - last2 == b.line_min
    assert model.period == b.line_min
    assert model.counters["accepted"] == 3


def test_disabled_lines_not_counted():
    model = rm.RxdModel(SMALL)
    beats = [0] * SMALL.beats_per_line
    res, _ = feed(model, beats[:3], 0, 1)
    res, _ = feed(model, beats, 10, 1)
    assert res is None
    assert all(v == 0 for v in model.counters.values())


# ============================================================================
# Records, flags and block statistics
# ============================================================================
def host_run(build, lines, seed=5):
    bandmap = random_bandmap(np.random.default_rng(seed), build.in_bands,
                             build.det_bands)
    scene = Scene(build.pixels, build.in_bands, bandmap, lines, cond=1e3,
                  sigma_max=150.0, level=2000, seed=seed)
    scene.implant(1, 3, target_spectrum(build.det_bands), 600.0)
    scene.implant(lines - 1, 9, target_spectrum(build.det_bands, "plume"), 900.0)
    scene.saturate(2, 5, bandmap[1][0])
    scene.saturate(lines - 1, 6, bandmap[0][0], 0x4000)
    scene.bad_column(11)
    mean, cov = rx_float.mean_covariance(scene.x.reshape(-1, build.det_bands),
                                         load_shift=8)
    wm, ew, mu = rm.quantize_coefficients(rx_float.whitener(cov), mean)

    model = rm.RxdModel(build)
    model.set_ctrl(True, True)
    for b, (first, width) in enumerate(bandmap):
        model.write_bandmap(b, first, width)
    assert model.commit_bandmap()
    model.write_mask_word(0, 1 << 11)
    model.commit_mask()
    model.set_flag_threshold(30 << 16)
    model.set_excl_threshold(20 << 16)
    assert model.host_upload(wm, ew, mu)
    cycle = 1000
    for line in range(lines):
        res, last = feed(model, scene.beats(line), cycle, 0x5000 + line)
        assert res is not None
        cycle = last + build.line_min + 17
    return model, scene


def test_records_and_summary():
    model, scene = host_run(SMALL, 4)
    first = model.lines[1]
    assert first.host and not first.no_stats
    pixel_records = [r for _, r in first.records if rm.record_type(r) == rm.REC_PIXEL]
    assert len(pixel_records) == int(first.flagged.sum())
    summary = rm.decode_record(first.records[-1][1])
    assert summary["type"] == "summary" and summary["line_low"] == 1
    assert summary["host"] == 1 and summary["window"] == 0
    assert summary["flagged"] == int(first.flagged.sum())
    assert not first.flagged[11]
    cycles = [c for c, _ in model.tap]
    assert cycles == sorted(cycles)
    for res in model.lines:
        for cycle, record in res.records:
            info = rm.decode_record(record)
            if info["type"] == "pixel":
                assert cycle == res.last_cycle + SMALL.t_rec(info["pixel"])
                assert info["score"] == f"{rm.d_to_binary32(res.scores[info['pixel']]):08x}"


def test_no_statistics_without_upload():
    model = rm.RxdModel(SMALL)
    model.set_ctrl(True, False)
    model.set_flag_threshold(0)
    res, _ = feed(model, [0x0100010001000100] * SMALL.beats_per_line, 0, 7)
    assert res.no_stats and all(d == 0 for d in res.scores)
    assert len(res.records) == SMALL.pixels + 1
    assert all(rm.decode_record(r)["no_stats"] == 1 for _, r in res.records)


def test_window_statistics_recompute():
    build = SMALL
    model, scene = host_run(build, 7)
    assert model.complete_blocks() == [1, 2]
    select = np.zeros((build.det_bands, build.in_bands), dtype=np.int64)
    for b, (first, width) in enumerate(scene.bandmap):
        select[b, first:first + width] = 1
    for block in model.complete_blocks():
        count, sums = 0, [0] * build.det_bands
        outer = [[0] * build.det_bands for _ in range(build.det_bands)]
        for line in range(block * build.block_lines, (block + 1) * build.block_lines):
            raw = scene.raw(line)
            x = ((select @ raw) % 65536).T
            hot = (select @ ((raw >= 0x3FFF) | (raw > 0x3FFF))).sum(axis=0) > 0
            scores = model.lines[line].scores
            for p in range(build.pixels):
                if hot[p] or p == 11 or scores[p] >= (20 << 16):
                    continue
                count += 1
                vec = [int(v) for v in x[p]]
                for i in range(build.det_bands):
                    sums[i] += vec[i]
                    for j in range(i + 1):
                        outer[i][j] += vec[i] * vec[j]
        stats = model.block_stats(block)
        assert stats.count == count
        values = [outer[i][j] for i, j in rm.tri_pairs(build.det_bands)]
        values += [0] * (-len(values) % 4) + sums
        words = [sum(values[4 * w + n] << (48 * n) for n in range(4))
                 for w in range(len(values) // 4)]
        assert stats.ring_words() == words
        assert len(words) == build.ring_words
    assert rm.window_blocks(10, 8) == list(range(1, 9))


def test_bandmap_change_restarts_blocks():
    model, scene = host_run(SMALL, 3)
    assert model.lines[-1].block == 1
    model.write_bandmap(0, 0, 2)
    model.write_bandmap(1, 1, 1)
    assert not model.commit_bandmap()
    model.write_bandmap(1, 2, 1)
    model.write_bandmap(2, 3, 1)
    for b in range(3, SMALL.det_bands):
        model.write_bandmap(b, b + 1, 1)
    assert model.commit_bandmap()
    beats = [0x0800080008000800] * SMALL.beats_per_line
    res, _ = feed(model, beats, 10 ** 6, 0)
    assert res.block == 0 and res.line == 3 and res.host
    assert model.epoch == 2


def valid_shifted_bandmap(model):
    model.write_bandmap(0, 0, 2)
    for band in range(1, model.build.det_bands):
        model.write_bandmap(band, band + 1, 1)


def test_bandmap_refused_status_and_event():
    b = SMALL
    beats = [0x0800080008000800] * b.beats_per_line
    model = rm.RxdModel(b)
    model.set_ctrl(True, False)
    feed(model, beats, 100, 0)

    # Invalid map: status and event
    model.write_bandmap(1, 0, 1)
    assert not model.commit_bandmap()
    assert model.bandmap_refused and "bandmap_refused" in model.irq_events

    # A commit taken for checking clears the status, not the event
    valid_shifted_bandmap(model)
    start = 10 ** 5
    assert model.commit_bandmap(start - b.bandmap_commit_lead)
    assert not model.bandmap_refused and "bandmap_refused" in model.irq_events
    model.clear_irq("bandmap_refused")
    assert "bandmap_refused" not in model.irq_events

    # Commit while the first waits for its first beat: refused, first kept
    assert not model.commit_bandmap(start - 4)
    assert model.bandmap_refused and "bandmap_refused" in model.irq_events
    res, last = feed(model, beats, start, 0)
    assert res is not None
    assert model.bandmap_active[0] == (0, 2) and model.bandmap_active[1] == (2, 1)
    assert model.bandmap_refused

    # Idle again: the next commit is checked and accepted
    model.clear_irq("bandmap_refused")
    for band in range(b.det_bands):
        model.write_bandmap(band, band, 1)
    assert model.commit_bandmap()
    assert not model.bandmap_refused and not model.irq_events
    feed(model, beats, last + b.line_min + 4, 0)
    assert model.bandmap_active[0] == (0, 1)

    model.reset()
    assert not model.bandmap_refused and not model.irq_events


def test_commit_lead():
    b = SMALL
    beats = [0x0800080008000800] * b.beats_per_line
    for lead, applied in ((rm.MASK_COMMIT_LEAD - 1, False), (rm.MASK_COMMIT_LEAD, True)):
        model = rm.RxdModel(b)
        model.set_ctrl(True, False)
        model.write_mask_word(0, 1 << 4)
        model.commit_mask(1000 - lead)
        res, last = feed(model, beats, 1000, 0)
        assert bool(res.masked[4]) == applied, lead
        res, _ = feed(model, beats, last + b.line_min + 4, 0)
        assert res.masked[4]

    assert b.bandmap_commit_lead == rm.BANDMAP_COMMIT_BASE + b.det_bands
    for lead, applied in ((b.bandmap_commit_lead - 1, False), (b.bandmap_commit_lead, True)):
        model = rm.RxdModel(b)
        model.set_ctrl(True, False)
        feed(model, beats, 100, 0)
        epoch = model.epoch
        model.write_bandmap(0, 0, 2)
        for band in range(1, b.det_bands):
            model.write_bandmap(band, band + 1, 1)
        assert model.commit_bandmap(10 ** 5 - lead)
        res, _ = feed(model, beats, 10 ** 5, 0)
        assert res is not None
        assert (model.bandmap_active[0] == (0, 2)) == applied, lead
        assert (model.epoch != epoch) == applied, lead


def test_restart_with_bandmap_commit_lead():
    b = SMALL
    beats = [0x0800080008000800] * b.beats_per_line
    step = b.line_min + 4
    cases = ((rm.RESTART_LEAD - 1, 0, 1), (rm.RESTART_LEAD, 1, 1),
             (b.bandmap_commit_lead - 1, 1, 1), (b.bandmap_commit_lead, 1, 0))
    for lead, restart_here, restart_next in cases:
        model = rm.RxdModel(b)
        model.set_ctrl(True, False)
        feed(model, beats, 100, 0)
        model.write_bandmap(0, 0, 2)
        for band in range(1, b.det_bands):
            model.write_bandmap(band, band + 1, 1)
        assert model.commit_bandmap(10 ** 5 - lead)
        model.stats_restart(10 ** 5 - lead)
        epochs = [model.epoch]
        for k in range(2):
            res, _ = feed(model, beats, 10 ** 5 + k * step, 0)
            assert res is not None
            epochs.append(model.epoch)
        assert [epochs[1] - epochs[0], epochs[2] - epochs[1]] == [restart_here, restart_next], lead
        assert model.bandmap_active[0] == (0, 2)


def test_ring_retention():
    model = rm.RxdModel(rm.Build(16, 12, 8, 2, 2, 2, 256))
    cases = [(0, []), (1, []), (2, [0]), (3, [0]), (4, [0, 1]), (6, [0, 1, 2]),
             (7, [1, 2]), (8, [1, 2, 3]), (9, [2, 3])]
    for lines, blocks in cases:
        model.block_line = lines
        assert model.retained_blocks() == blocks, lines
    model.kill_block(2)
    assert model.complete_blocks() == [3] and model.held_dead_blocks() == [2]


# ============================================================================
# Host bank rules
# ============================================================================
def test_host_bit_needs_valid_bank():
    model, scene = host_run(SMALL, 3)
    model.set_flag_threshold(0)
    model.invalidate_active_bank()
    res, _ = feed(model, scene.beats(0), model.prev_last + SMALL.line_min + 5, 0x6000)
    assert res.no_stats and not res.host
    fields = [rm.decode_record(r) for _, r in res.records]
    assert all(f["no_stats"] == 1 and f["host"] == 0 for f in fields)


ODD = rm.Build(pixels=20, in_bands=13, det_bands=12, lanes=3,
               block_lines=3, window_blocks=3)


@pytest.mark.parametrize("build, kind, slot, index, first", [
    (SMALL, "W bank", 3, 4, 3),
    (SMALL, "mu bank", 3, 4, 2),
    (SMALL, "mu bank", 0, 0, 0),
    (ODD, "W bank", 2, 10, 2),
    (ODD, "mu bank", 4, 9, 3),
    (ODD, "mu bank", 4, 10, 4),
])
def test_bank_word_bad_mid_line(build, kind, slot, index, first):
    # A mu read in slot q comes while the transform of slot q - 1 still
    # reads W, and that slot keeps its statistics only if its last W read
    # came before the bad word was read
    model, scene = host_run(build, 2)
    model.set_flag_threshold(0)
    model.bank_upset(kind, slot, index)
    res, _ = feed(model, scene.beats(0), model.prev_last + build.line_min + 5, 0x6000)
    lost = [p // build.lanes >= first for p in range(build.pixels)]
    assert list(res.pixel_no_stats) == lost
    assert res.no_stats and res.host and not model.banks[model.active].valid
    assert all(res.scores[p] == 0 for p in range(build.pixels) if lost[p])
    assert any(res.scores[p] for p in range(build.pixels) if not lost[p]) or first == 0
    for _, record in res.records:
        fields = rm.decode_record(record)
        if fields["type"] == "pixel":
            assert fields["no_stats"] == int(lost[fields["pixel"]])
            assert fields["host"] == int(not lost[fields["pixel"]])
        else:
            assert fields["no_stats"] == 1
            assert fields["host"] == int(first > 0)

    # The rest of the block has no statistics and no host bit
    res, _ = feed(model, scene.beats(1), model.prev_last + build.line_min + 5, 0x6001)
    assert res.pixel_no_stats.all() and not res.host


def test_upload_over_pending_bank():
    model, scene = host_run(SMALL, SMALL.block_lines)
    inactive = model.banks[1 - model.active]
    assert model.host_upload(inactive.wm, inactive.ew, inactive.mu)
    assert inactive.pending and inactive.valid
    assert model.upload_write()
    assert not inactive.pending and not inactive.valid
    active = model.active
    feed(model, scene.beats(0), model.prev_last + SMALL.line_min + 5, 0x6100)
    assert model.active == active and model.lines[-1].block == 1
    assert model.upload_done() and inactive.pending


def test_lost_record_in_next_summary():
    model, scene = host_run(SMALL, 3)
    model.record_lost(2)
    res, _ = feed(model, scene.beats(0), model.prev_last + SMALL.line_min + 5, 0x6200)
    assert rm.decode_record(res.records[-1][1])["dropped"] == 2
    res, _ = feed(model, scene.beats(0), model.prev_last + SMALL.line_min + 5, 0x6300)
    assert rm.decode_record(res.records[-1][1])["dropped"] == 0


# ============================================================================
# Uncorrectable row accumulator and transposer words
# ============================================================================
def test_word_layouts():
    row = rm.row_word([1, 2, 3, 0xFFFF], [True, False, False, True], uncorr=True)
    assert row == (1 | 1 << 16 | 2 << 17 | 3 << 34 | 0xFFFF << 51 | 1 << 67 | 1 << 68)
    assert row < 1 << rm.ROW_DATA_BITS
    assert rm.row_fields(row) == ([1, 2, 3, 0xFFFF], [True, False, False, True])
    word = rm.transposer_word([5, 6, 7, 8], [False, True, False, False],
                              [False, False, True, False], [True, False, False, True])
    assert word == (5 | 6 << 16 | 7 << 32 | 8 << 48 | 1 << 65 | 1 << 70 | 1 << 72 | 1 << 75)
    assert word < 1 << rm.TP_DATA_BITS
    assert rm.transposer_fields(word) == ([5, 6, 7, 8], [False, True, False, False],
                                          [True, False, False, True])


def line_after(model, scene, line, tag):
    res, _ = feed(model, scene.beats(line), model.prev_last + SMALL.line_min + 5, tag)
    assert res is not None
    return res


def test_transposer_word_used_as_read():
    model, scene = host_run(SMALL, 3)
    model.set_flag_threshold(0)
    bank = model.banks[model.active]
    raw = scene.raw(2)
    x, sat_bins = rm.bin_bands(raw, scene.bandmap, rm.SAT_RESET)
    assert sat_bins[5, 1] and not sat_bins[5, [0] + list(range(2, SMALL.det_bands))].any()

    # Band 1, word 1: sample bit 3 of pixel 4, the saturated bit of pixel 5
    # (set, cleared by the flip), the mask bit of pixel 6, the uncorrectable
    # bit of pixel 7 and one check bit
    flips = (1 << 3) | (1 << (rm.TP_SAT_LSB + 1)) | (1 << (rm.TP_MASK_LSB + 2)) \
        | (1 << (rm.TP_UNC_LSB + 3)) | (1 << (rm.TP_DATA_BITS + 5))
    model.transposer_upset(1, 1, flips)
    # Band 0, word 2: the mask bit of the bad column 11 cleared in one band only
    model.transposer_upset(0, 2, 1 << (rm.TP_MASK_LSB + 3))
    res = line_after(model, scene, 2, 0x7000)

    x[4, 1] ^= 1 << 3
    want = rm.score_vectors(x, bank.wm, bank.ew, bank.mu)
    assert res.scores == want
    assert list(np.flatnonzero(res.uncorr)) == [4, 5, 6, 7, 8, 9, 10, 11]
    assert not res.sat[5] and res.masked[6] and res.masked[11]
    fields = {f["pixel"]: f for f in (rm.decode_record(r) for _, r in res.records[:-1])}
    assert 6 not in fields and 11 not in fields
    assert fields[4]["score"] == f"{rm.d_to_binary32(want[4]):08x}"
    assert all(fields[p]["uncorr"] for p in (4, 5, 7, 8, 9, 10))
    assert fields[5]["sat"] == 0
    summary = rm.decode_record(res.records[-1][1])
    assert summary["flagged"] == SMALL.pixels - 2
    assert summary["saturated"] == int(res.sat.sum())
    assert summary["excluded"] >= 8


def test_row_accumulator_word_used_as_read():
    model, scene = host_run(SMALL, 3)
    model.set_flag_threshold(0)
    bank = model.banks[model.active]
    band = next(b for b, (_, width) in enumerate(scene.bandmap) if width >= 2)
    first, width = scene.bandmap[band]
    raw = scene.raw(2)
    x, sat_bins = rm.bin_bands(raw, scene.bandmap, rm.SAT_RESET)

    # Word 0 read by the bin's second band: sum bit 15 of pixel 1, the
    # saturated bit of pixel 2, the uncorrectable flag and a check bit
    flips = (1 << (rm.ROW_LANE_BITS + 15)) | (1 << rm.row_sat_bit(2)) \
        | (1 << rm.ROW_UNC_BIT) | (1 << (rm.ROW_DATA_BITS + 1))
    model.row_accumulator_upset(band, 0, 1, flips)
    res = line_after(model, scene, 2, 0x7100)

    head = int(raw[first, 1]) ^ (1 << 15)
    x[1, band] = (head + int(raw[first + 1:first + width, 1].sum())) & rm.X_MASK
    assert res.scores == rm.score_vectors(x, bank.wm, bank.ew, bank.mu)
    assert list(np.flatnonzero(res.uncorr)) == [0, 1, 2, 3]
    assert res.sat[2]
    assert list(np.flatnonzero(res.sat)) == sorted(set(np.flatnonzero(sat_bins.any(axis=1)))
                                                   | {2})


# ============================================================================
# Stale flag of each bank
# ============================================================================
def test_stale_flag_of_an_invalid_bank():
    b = SMALL
    model = rm.RxdModel(b)
    model.set_ctrl(True, False)
    model.set_flag_threshold(0)
    beats = [0x0800080008000800] * b.beats_per_line
    cycle = 100

    def line():
        nonlocal cycle
        res, last = feed(model, beats, cycle, cycle)
        cycle = last + b.line_min + 3
        return res

    # A uniform window fails its pivot while the active bank is invalid
    for _ in range(b.block_lines * b.window_blocks + 1):
        res = line()
        assert res.no_stats and not res.stale
    assert model.runs[-1].outcome is None
    res = line()
    assert model.runs[-1].outcome == "pivot"
    assert res.no_stats and res.stale and model.stale
    assert all(rm.decode_record(r)["stale"] == 1 for _, r in res.records)

    # An invalid bank keeps the flag through a restart and an upset
    model.stats_restart()
    res = line()
    assert res.no_stats and res.stale and res.epoch == 1
    model.invalidate_active_bank()
    assert line().stale

    # A failed run while HOST_MODE is set changes no flag, and an upload
    # swapped in clears it
    model.set_ctrl(True, True)
    model.stale = False
    for _ in range(b.block_lines * b.window_blocks + 2):
        line()
    assert model.runs[-1].outcome == "pivot" and not model.stale
    model.stale = True
    wm = [1 << 20 if i == j else 0 for i, j in rm.tri_pairs(b.det_bands)]
    assert model.host_upload(wm, -20, [0] * b.det_bands)
    while not model.lines[-1].host:
        res = line()
    assert not res.stale and not model.stale and model.banks[1 - model.active].stale


def test_stale_taken_at_cycle_one():
    b = SMALL
    model = rm.RxdModel(b)
    model.set_ctrl(True, False)
    model.set_flag_threshold(0)
    beats = [0x0800080008000800] * b.beats_per_line
    cycle = 100
    while model.run is None:
        res, last = feed(model, beats, cycle, cycle)
        cycle = last + b.line_min + 3
    run = model.run
    assert run.line is res and not res.stale

    # The pivot failure of the uniform window comes before the line's
    # summary, from step 3 at cycle 173 of the run on (D = 8)
    summary_cycle = res.records[-1][0]
    assert summary_cycle > run.start + 3 + 170
    model.tick(run.start + b.factor_cycles)
    assert run.outcome == "pivot" and model.stale
    assert all(rm.decode_record(r)["stale"] == 0 for _, r in res.records)

    res, _ = feed(model, beats, cycle, cycle)
    assert res.stale
    assert all(rm.decode_record(r)["stale"] == 1 for _, r in res.records)


# ============================================================================
# Segmented statistics
# ============================================================================
SEG4 = rm.Build(pixels=32, in_bands=16, det_bands=8, lanes=4, block_lines=4,
                window_blocks=2, segments=4)
RUNS3 = rm.Build(pixels=1024, in_bands=8, det_bands=8, lanes=1, block_lines=2,
                 window_blocks=2, segments=5)


def test_segment_constants():
    assert rm.Build().entry_words == 2144 and rm.Build().runs_per_line == 1
    odd = rm.Build(pixels=20, in_bands=13, det_bands=12, lanes=3, block_lines=3,
                   window_blocks=3, segments=3)
    assert [odd.seg_slots(g) for g in range(3)] == [3, 2, 2]
    assert [odd.seg_first_slot(g) for g in range(3)] == [0, 3, 5]
    assert list(odd.seg_pixels(2)) == [15, 16, 17, 18, 19]
    assert [odd.seg_of_slot(s) for s in range(7)] == [0, 0, 0, 1, 1, 2, 2]
    assert RUNS3.factor_cycles == 4842 and RUNS3.runs_per_line == 3
    assert [RUNS3.seg_slots(g) for g in range(5)] == [205, 205, 205, 205, 204]
    assert [RUNS3.run_place(g) for g in range(5)] == [(0, 0), (0, 1), (0, 2), (1, 0), (1, 1)]
    assert not RUNS3.check() and not SEG4.check()
    assert rm.Build(pixels=16, in_bands=16, det_bands=8, lanes=4, block_lines=2,
                    window_blocks=2, segments=4).check()
    assert rm.Build(pixels=16, in_bands=8, det_bands=8, lanes=4, block_lines=8,
                    window_blocks=2, segments=5).check()
    assert rm.Build(segments=9).check() and rm.Build(segments=0).check()


class Stream:
    """accepted lines at LINE_MIN for the model alone"""

    def __init__(self, build, lines=40, seed=3, segmented=True, host=False, flag=18 << 16):
        self.build = build
        self.model = rm.RxdModel(build)
        self.model.set_ctrl(True, host, segmented=segmented)
        self.model.set_flag_threshold(flag)
        self.bandmap = [(2 * i, 2) for i in range(build.det_bands)]
        for band, (first, width) in enumerate(self.bandmap):
            self.model.write_bandmap(band, first, width)
        assert self.model.commit_bandmap()
        self.scene = Scene(build.pixels, build.in_bands, self.bandmap, lines, cond=1e3,
                           sigma_max=150.0, level=2000, seed=seed)
        self.cycle = 100
        self.next = 0

    def line(self, rows=None):
        rows = self.next if rows is None else rows
        self.next += 1
        res, last = feed(self.model, self.scene.beats(rows), self.cycle, rows)
        self.cycle = last + self.build.line_min + 5
        self.model.tick(self.cycle)
        return res

    def lines(self, count):
        return [self.line() for _ in range(count)]


def test_segmented_window_fill_and_swaps():
    b = SEG4
    stream = Stream(b)
    model = stream.model
    fill = b.block_lines * (b.window_blocks + 1)
    lines = stream.lines(fill + b.block_lines)
    assert lines[0].restart and lines[0].mode_change and lines[0].segmented
    assert all(res.no_stats for res in lines[:fill])
    assert not any(res.no_stats for res in lines[fill:])

    # One run per segment, in line g of each block
    first = [r for r in model.runs if r.block == b.window_blocks]
    assert [(r.segment, r.outcome) for r in first] == [(g, "ok") for g in range(4)]
    for g, run in enumerate(first):
        assert run.line is lines[b.block_lines * b.window_blocks + g]
        assert run.start == run.line.last_cycle + rm.INGEST_LAT
        assert run.blocks == [0, 1] and run.mask == 0b11

    # Every pixel scored with its own segment's statistics
    res = lines[fill]
    for g in range(4):
        pixels = list(b.seg_pixels(g))
        bank = model.active_bank(g)
        assert bank.run is first[g]
        want = rm.score_vectors(res.x[pixels], bank.wm, bank.ew, bank.mu)
        assert [res.scores[p] for p in pixels] == want
        count, _, _ = model.window_sums([0, 1], g)
        assert count == sum(model.block_stats(k, g).count for k in (0, 1))
    assert len({tuple(model.active_bank(g).mu) for g in range(4)}) == 4
    summary = rm.decode_record(res.records[-1][1])
    assert summary["window"] == 0b11 and not summary["host"]
    assert [model.seg_status(g) & 0x21 for g in range(4)] == [0x21] * 4


def test_global_mode_unchanged_by_segments():
    base = rm.Build(pixels=32, in_bands=16, det_bands=8, lanes=4, block_lines=4,
                    window_blocks=2, segments=1)
    one, four = Stream(base, segmented=False), Stream(SEG4, segmented=False)
    for _ in range(base.block_lines * 4):
        a, b = one.line(), four.line()
        assert a.records == b.records and not b.mode_change
    assert one.model.fact_status == four.model.fact_status
    assert [(r.block, r.outcome) for r in one.model.runs] == \
        [(r.block, r.outcome) for r in four.model.runs]


def test_runs_in_run_slots():
    b = RUNS3
    model = rm.RxdModel(b)
    model.set_ctrl(True, False, segmented=True)
    beats = [0x0800080008000800] * b.beats_per_line
    cycle = 100
    for _ in range(b.block_lines * b.window_blocks + 2):
        res, last = feed(model, beats, cycle, cycle)
        cycle = last + b.line_min + 3

    # The engine settles the runs of a line in turn
    assert model.run is not None and model.run.segment == 3
    model.tick(model.run.start + b.factor_cycles)
    assert model.run.segment == 4 and model.counters["fact_starts"] == 5
    model.settle_run()
    starts = [(r.segment, r.start - r.line.last_cycle - rm.INGEST_LAT, r.line.line)
              for r in model.runs]
    assert starts == [(0, 0, 4), (1, 4842, 4), (2, 9684, 4), (3, 0, 5), (4, 4842, 5)]
    assert model.fact_status == rm.FACT_OUTCOME["pivot"] | 4 << 8


def test_mode_change_lead_and_drops():
    b = SEG4
    model = rm.RxdModel(b)
    model.set_ctrl(True, False)
    beats = [0x0100010001000100] * b.beats_per_line
    res, last = feed(model, beats, 100, 0)
    assert not res.restart

    # Written one cycle ahead of the first beat: the line after sees it
    model.set_ctrl(True, False, segmented=True, cycle=last + b.line_min - 1)
    res, last = feed(model, beats, last + b.line_min, 1)
    assert not res.restart and not model.segmented
    res, last = feed(model, beats, last + b.line_min, 2)
    assert res.restart and res.mode_change and model.segmented and res.epoch == 1

    # A dropped line leaves the mode, and a bit written back is never seen
    model.set_ctrl(True, False, segmented=False)
    res, _ = feed(model, beats[:3], last + b.line_min, 3)
    assert res is None and model.segmented
    res, last = feed(model, beats, last + 2 * b.line_min, 4)
    assert res.mode_change and not res.segmented and res.epoch == 2
    model.set_ctrl(True, False, segmented=True, cycle=last + 10)
    model.set_ctrl(True, False, segmented=False, cycle=last + 20)
    res, last = feed(model, beats, last + b.line_min, 5)
    assert not res.restart and res.epoch == 2


def test_mode_change_keeps_host_halves_of_the_new_mode():
    b = SEG4
    model = rm.RxdModel(b)
    model.set_ctrl(True, True)
    wm = [1 << 20 if i == j else 0 for i, j in rm.tri_pairs(b.det_bands)]
    mu = [0] * b.det_bands
    beats = [0x0100010001000100] * b.beats_per_line

    # Segment 0 uploaded in the global mode, then segments 1 and 2 after
    # the bit is set
    assert model.host_upload(wm, -20, mu)
    model.set_ctrl(True, True, segmented=True)
    for g in (1, 2):
        assert model.set_upload_seg(g)
        assert model.host_upload(wm, -20, mu)
    res, last = feed(model, beats, 100, 0)
    assert res.mode_change
    assert [model.active_bank(g).valid for g in range(4)] == [False, True, True, False]
    assert [bool(res.pixel_host[b.seg_pixels(g)[0]]) for g in range(4)] == \
        [False, True, True, False]
    assert rm.decode_record(res.records[-1][1])["host"] == 1

    # Back to the global mode: segment 0 has no half of that mode
    model.set_ctrl(True, True, segmented=False)
    res, _ = feed(model, beats, last + b.line_min, 1)
    assert res.mode_change and res.no_stats and not res.host
    assert not any(bank.valid for halves in model.seg_banks for bank in halves)


def test_upload_segment_register():
    model = rm.RxdModel(SEG4)
    model.set_ctrl(True, True, segmented=True)
    assert not model.set_upload_seg(4) and model.upload_seg == 0
    assert model.set_upload_seg(3) and model.upload_write()
    assert not model.set_upload_seg(1) and model.upload_seg == 3
    assert model.set_upload_seg(3)
    assert model.upload_done()
    bank = model.inactive_bank(3)
    assert bank.valid and bank.pending and bank.host and bank.mode
    assert not model.inactive_bank(0).pending
    assert model.set_upload_seg(1)


def test_segment_low_count_restarts_one_segment():
    b = SEG4
    stream = Stream(b)
    model = stream.model

    # Segment 1 masked from the start, so its window count is 0
    for p in b.seg_pixels(1):
        model.mask_shadow[p] = 1
    model.commit_mask()
    fill = b.block_lines * (b.window_blocks + 1)
    lines = stream.lines(fill + 2 * b.block_lines)
    outcomes = [(r.block, r.segment, r.outcome) for r in model.runs]
    assert (2, 1, "low_count") in outcomes and (3, 1, "low_count") not in outcomes
    assert model.seg_restarts[0] == (b.block_lines * b.window_blocks + 2, 1)
    assert model.counters["low_counts"] == 1 and model.low_count_status is False
    assert "low_count" in model.irq_events

    # The others keep scoring, segment 1 waits for a refill
    for res in lines[fill:]:
        assert not res.pixel_no_stats[list(b.seg_pixels(0))].any()
        assert res.pixel_no_stats[list(b.seg_pixels(1))].all()
    assert all(model.region_dead(k, 1) for k in (0, 1, 2))
    assert model.fill[1] == 1 and model.fill[0] == b.window_blocks


def test_segment_pivot_failure_marks_one_segment():
    b = SEG4
    stream = Stream(b)
    model = stream.model
    uniform = b.seg_pixels(2)
    stream.scene.x[:, list(uniform)] = stream.scene.mean.astype(np.int64)
    fill = b.block_lines * (b.window_blocks + 1)
    lines = stream.lines(fill + b.block_lines)
    assert [(r.segment, r.outcome) for r in model.runs[:4]] == \
        [(0, "ok"), (1, "ok"), (2, "pivot"), (3, "ok")]
    assert model.fact_status == rm.FACT_OUTCOME["pivot"] | 2 << 8 or \
        model.runs[-1].segment != 2
    res = lines[fill]
    assert res.pixel_no_stats[list(uniform)].all() and res.pixel_stale[list(uniform)].all()
    assert not res.pixel_stale[list(b.seg_pixels(0))].any()
    summary = rm.decode_record(res.records[-1][1])
    assert summary["stale"] == 1 and summary["no_stats"] == 1
    assert summary["window"] == 0
    assert model.seg_status(2) >> 12 == rm.FACT_OUTCOME["pivot"]


def test_summary_window_fewest_blocks():
    b = SEG4
    stream = Stream(b)
    model = stream.model
    fill = b.block_lines * (b.window_blocks + 1)
    stream.lines(fill - 2)

    # Region 3 of block 0 dies before segment 3's run, so its mask has one
    # block and the summary names it
    model.kill_block(0, seg=3)
    lines = stream.lines(2 + b.block_lines)
    assert [r.mask for r in model.runs[:4]] == [0b11, 0b11, 0b11, 0b10]
    assert lines[2].window == 0b10
    assert rm.decode_record(lines[2].records[-1][1])["window"] == 0b10
    assert model.dead_flags(0) == 0b1000 and not model.entry_dead(0)


def test_bank_word_bad_in_one_segment():
    b = SEG4
    stream = Stream(b)
    model = stream.model
    fill = b.block_lines * (b.window_blocks + 1)
    stream.lines(fill)
    first = b.seg_first_slot(2)
    model.bank_upset("W bank", first, 0)
    res = stream.line()
    lost = [s for s in range(b.slots) if res.pixel_no_stats[s * b.lanes]]
    assert lost == [first, first + 1]
    assert not model.active_bank(2).valid and model.active_bank(1).valid
    assert not res.pixel_host.any()
    res = stream.line()
    assert [s for s in range(b.slots) if res.pixel_no_stats[s * b.lanes]] == [first, first + 1]


# ============================================================================
# Matched filter: f_k to binary32
# ============================================================================
def nearest_binary32(value):
    """binary32 bits nearest to an exact Fraction, ties to an even significand"""
    guess = np.float32(float(value))
    candidates = {guess, np.nextafter(guess, np.float32(np.inf)),
                  np.nextafter(guess, np.float32(-np.inf))}
    best = None
    for cand in candidates:
        bits = int(np.array(cand, dtype=np.float32).view(np.uint32))
        key = (abs(Fraction(float(cand)) - value), bits & 1)
        if best is None or key < best[0]:
            best = (key, bits)
    return best[1]


def numpy_binary32(value):
    """single rounding by numpy, valid where float(value) is exact"""
    return int(np.array(np.float32(float(value)), dtype=np.float32).view(np.uint32))


def test_mf_binary32_against_numpy():
    rng = np.random.default_rng(31)
    cases = []
    for ev in (mf.EV_MIN, -17, -1, 0, mf.EV_MAX):
        for shift in range(1, 29):
            for mant in (0x800000, 0x800001, 0xFFFFFF, 0xABCDEF):
                base = mant << shift
                half = 1 << (shift - 1)
                for big_f in (base + half, base + half + 1, base + half - 1,
                              base + (half << 1) - 1):
                    cases += [(big_f, ev), (-big_f, ev)]
    for _ in range(4000):
        big_f = int(rng.integers(-(1 << 52), 1 << 52))
        cases.append((big_f, int(rng.integers(mf.EV_MIN, mf.EV_MAX + 1))))
    for big_f, ev in cases:
        value = mf.f_value(big_f, ev)
        assert abs(big_f) < 1 << 53
        assert mf.f_to_binary32(big_f, ev) == numpy_binary32(value), (big_f, ev)
    print(f"{len(cases)} values against numpy.float32")


def test_mf_binary32_wide_values():
    rng = np.random.default_rng(32)
    cases = [(int(v) << int(s), int(e)) for v, s, e in
             zip(rng.integers(-(1 << 40), 1 << 40, size=3000),
                 rng.integers(13, 23, size=3000),
                 rng.integers(mf.EV_MIN, mf.EV_MAX + 1, size=3000))]
    cases += [(f + 1, ev) for f, ev in cases[:500]]
    for big_f, ev in cases:
        assert mf.f_to_binary32(big_f, ev) == nearest_binary32(mf.f_value(big_f, ev))

    # Through float64 this rounds twice, to a tie and then down
    big_f = (1 << 60) + (1 << 36) + 1
    once = mf.f_to_binary32(big_f, 0)
    assert once == nearest_binary32(mf.f_value(big_f, 0))
    assert once != numpy_binary32(float(mf.f_value(big_f, 0)))
    assert once == ((127 + 28) << 23) | 1


@pytest.mark.parametrize("ev", [mf.EV_MIN, mf.EV_MAX])
def test_mf_binary32_extremes(ev):
    assert mf.f_to_binary32(0, ev) == 0
    for big_f in (1 << 62, -(1 << 62), 1, -1, (1 << 63) - 1, -(1 << 63)):
        bits = mf.f_to_binary32(big_f, ev)
        assert bits == nearest_binary32(mf.f_value(big_f, ev))
        exponent = (bits >> 23) & 0xFF
        assert 0 < exponent < 0xFF
    assert mf.f_to_binary32(1 << 62, ev) == (127 + 30 + ev) << 23
    assert mf.f_to_binary32(-(1 << 62), ev) == (1 << 31) | (127 + 30 + ev) << 23
    assert mf.f_to_binary32((1 << 63) - 1, ev) == (127 + 31 + ev) << 23


# ============================================================================
# Matched filter: compares and the best target
# ============================================================================
def test_mf_threshold_edges():
    thresholds = [0, 1, -1, 1 << 16, -(1 << 16), 0x7FFFFFFF, -(1 << 31), 12345, -54321]
    for ev in range(mf.EV_MIN, mf.EV_MAX + 1):
        for thr in thresholds:
            edge = thr << (16 - ev)
            assert mf.f_value(edge, ev) == Fraction(thr, 1 << 16)
            assert mf.f_at_least(edge, ev, thr)
            assert not mf.f_at_least(edge - 1, ev, thr)
            assert mf.f_at_least(edge + 1, ev, thr)
    rng = np.random.default_rng(33)
    for _ in range(3000):
        big_f = int(rng.integers(-(1 << 62), 1 << 62)) >> int(rng.integers(0, 60))
        ev = int(rng.integers(mf.EV_MIN, mf.EV_MAX + 1))
        thr = int(rng.integers(-(1 << 31), 1 << 31))
        exact = mf.f_value(big_f, ev) >= Fraction(thr, 1 << 16)
        assert mf.f_at_least(big_f, ev, thr) == exact


def test_mf_best_target_ties_across_exponents():
    # 3 x 2^5 x 2^-10 equals 3 x 2^-5: the lower index wins either way round
    assert mf.best_target([3 << 5, 3], [-10, -5], [True, True]) == 0
    assert mf.best_target([3, 3 << 5], [-5, -10], [True, True]) == 0
    assert mf.best_target([-(3 << 5), -3], [-10, -5], [True, True]) == 0
    assert mf.best_target([1, 3 << 5, 3], [0, -10, -5], [False, True, True]) == 1
    assert mf.best_target([5, (5 << 7) + 1], [2, -5], [True, True]) == 1
    assert mf.best_target([0, -1], [0, mf.EV_MIN], [True, True]) == 0
    assert mf.best_target([-1, 0], [mf.EV_MIN, 0], [True, True]) == 1
    assert mf.best_target([7, 9], [0, 0], [False, False]) is None

    rng = np.random.default_rng(34)
    for _ in range(3000):
        count = int(rng.integers(1, 9))
        big_f = [int(rng.integers(-(1 << 62), 1 << 62)) >> int(rng.integers(0, 62))
                 for _ in range(count)]
        ev = [int(rng.integers(mf.EV_MIN, mf.EV_MAX + 1)) for _ in range(count)]
        if count > 1 and rng.random() < 0.3:
            step = int(rng.integers(0, 8))
            if ev[0] - step >= mf.EV_MIN and abs(big_f[0]) < 1 << 55:
                big_f[1], ev[1] = big_f[0] << step, ev[0] - step
        passing = [bool(p) for p in rng.random(count) < 0.7]
        values = [mf.f_value(f, e) for f, e in zip(big_f, ev)]
        order = [k for k in range(count) if passing[k]]
        expect = max(order, key=lambda k: (values[k], -k)) if order else None
        assert mf.best_target(big_f, ev, passing) == expect


# ============================================================================
# Matched filter: lane, constants and mu words
# ============================================================================
def test_mf_lane_exact():
    rng = np.random.default_rng(35)
    for det_bands, targets in ((8, 1), (12, 3), (64, 8)):
        for _ in range(20):
            x = rng.integers(0, 1 << 16, size=det_bands)
            mu = rng.integers(0, 1 << 32, size=det_bands, dtype=np.int64)
            vm = rng.integers(-(1 << 23), 1 << 23, size=(targets, det_bands))
            consts = mf.mf_consts(vm.tolist(), mu.tolist())
            big_f = mf.lane_f(x.tolist(), vm.tolist(), consts)
            for k in range(targets):
                direct = sum(int(v) * (int(xb) * 65536 - int(m))
                             for v, xb, m in zip(vm[k], x, mu))
                assert big_f[k] == direct

    # The widths at D = 64 with every operand at its end
    low = [[-(1 << 23)] * 64]
    acc = mf.lane_acc([0xFFFF] * 64, low)[0]
    assert acc == -(1 << 23) * 0xFFFF * 64 and mf.fits_signed(acc, mf.MF_ACC_W)
    c = mf.mf_const(low[0], [(1 << 32) - 1] * 64)
    assert abs(c) < 1 << 61
    assert mf.lane_f([0] * 64, low, [c]) == [-c]


def test_mu_word_layout():
    assert [mf.mu_data_w(t) for t in (0, 1, 2, 3, 4, 8)] == [32, 64, 80, 104, 128, 224]
    assert mf.mu_words(64, 4) == 68
    word = mf.pack_mu_word(0x89ABCDEF, [0x123456, -1, -(1 << 23)], 3)
    assert word & 0xFFFFFFFF == 0x89ABCDEF
    assert (word >> 32) & 0xFFFFFF == 0x123456
    assert (word >> 56) & 0xFFFFFF == 0xFFFFFF
    assert (word >> 80) & 0xFFFFFF == 0x800000
    assert word >> 104 == 0
    assert mf.pack_const_word(-2) == (1 << 64) - 2
    assert mf.unpack_const_word((1 << 64) - 2) == -2

    rng = np.random.default_rng(36)
    for targets in range(1, 9):
        det_bands = 12
        mu = [int(v) for v in rng.integers(0, 1 << 32, size=det_bands, dtype=np.int64)]
        vm = rng.integers(-(1 << 23), 1 << 23, size=(targets, det_bands)).tolist()
        image = mf.mu_ram_image(mu, vm, targets)
        assert len(image) == det_bands + targets
        assert all(w >> mf.mu_data_w(targets) == 0 for w in image)
        assert all(w >> 64 == 0 for w in image[det_bands:])
        back_mu, back_vm, consts = mf.unpack_mu_ram(image, det_bands, targets)
        assert back_mu == mu and back_vm == vm and consts == mf.mf_consts(vm, mu)
        x = rng.integers(0, 1 << 16, size=det_bands).tolist()
        assert (mf.lane_f_from_mu_words(x, image, det_bands, targets)
                == mf.lane_f(x, vm, mf.mf_consts(vm, mu)))


def test_quantize_filter():
    rng = np.random.default_rng(37)
    for scale in (2.0 ** -30, 1e-6, 1e-3, 0.37, 5.0, 3e4):
        values = rng.standard_normal(16) * scale
        vm, ev = mf.quantize_filter(values)
        assert mf.EV_MIN <= ev <= mf.EV_MAX
        assert all(mf.fits_signed(v, mf.VM_W) for v in vm)
        if ev > mf.EV_MIN:
            assert max(abs(v) for v in vm) >= 1 << 22
        error = np.abs(np.array(vm) * 2.0 ** (ev - 16) - values)
        assert error.max() <= 2.0 ** (ev - 17)
    with pytest.raises(ValueError):
        mf.quantize_filter([1e8])


# ============================================================================
# Matched filter: records and modes
# ============================================================================
def test_target_record_layout():
    record = mf.pack_target_record(0x7FF, 7, 0x7FF, 0xFFFFFFFF, (1 << 64) - 1,
                                   1, 1, 1, 1, 1)
    assert record == (1 << 128) - 1
    assert mf.pack_target_record(0, 0, 0, 0, 0) == 3 << 126
    fields = {"line": (115, 11), "target": (112, 3), "sat": (111, 1), "uncorr": (110, 1),
              "no_stats": (109, 1), "stale": (108, 1), "host": (107, 1),
              "pixel": (96, 11), "f_bits": (64, 32), "time_tag": (0, 64)}
    for name, (low, width) in fields.items():
        args = dict(line=0, target=0, pixel=0, f_bits=0, time_tag=0)
        args[name] = 1
        assert mf.pack_target_record(**args) == (3 << 126) | (1 << low), name
    record = mf.pack_target_record(0x1234, 5, 1000, 0x3F800000, 0xDEADBEEF, sat=1,
                                   stale=1)
    decoded = rm.decode_record(record)
    assert decoded["type"] == "target" and decoded["line_low"] == 0x234
    assert decoded["target"] == 5 and decoded["pixel"] == 1000
    assert decoded["sat"] == 1 and decoded["stale"] == 1 and decoded["host"] == 0
    assert decoded["score"] == "3f800000"


def one(value):
    """F_k for f_k = value at ev = 0"""
    return int(value * (1 << 32))


def test_detect_modes():
    thr, excl = [1 << 15] * 2, [1 << 13] * 2
    ev = [0, 0]
    hit = [one(0.75), one(0.9)]
    weak = [one(0.2), one(0.1)]
    flag = 100 << 16
    args = dict(flag_threshold=flag, ev=ev, mask=0b11, stats=True, masked=False,
                mf_thresholds=thr)
    # RX mode never looks at f_k
    assert mf.pixel_decision(mf.DETECT_RX, 0, big_f=hit, **args) == (mf.KIND_NONE, None)
    assert mf.pixel_decision(mf.DETECT_RX, flag, big_f=hit, **args) == (mf.KIND_PIXEL, None)
    # MF mode: best target, no pixel records
    assert mf.pixel_decision(mf.DETECT_MF, flag, big_f=hit, **args) == (mf.KIND_TARGET, 1)
    assert mf.pixel_decision(mf.DETECT_MF, flag, big_f=weak, **args) == (mf.KIND_NONE, None)
    # RX and MF: a target record first, otherwise the pixel record
    assert mf.pixel_decision(mf.DETECT_RX_MF, flag, big_f=hit, **args) == (mf.KIND_TARGET, 1)
    assert mf.pixel_decision(mf.DETECT_RX_MF, flag, big_f=weak, **args) == (mf.KIND_PIXEL, None)
    # Mask bits, masked pixels and pixels without statistics
    assert mf.pixel_decision(mf.DETECT_MF, 0, big_f=hit,
                             **dict(args, mask=0b01)) == (mf.KIND_TARGET, 0)
    assert mf.pixel_decision(mf.DETECT_MF, 0, big_f=hit,
                             **dict(args, masked=True)) == (mf.KIND_NONE, None)
    assert mf.pixel_decision(mf.DETECT_RX_MF, flag, big_f=hit,
                             **dict(args, masked=True)) == (mf.KIND_NONE, None)
    assert mf.pixel_decision(mf.DETECT_MF, 0, big_f=hit,
                             **dict(args, stats=False)) == (mf.KIND_NONE, None)
    with pytest.raises(ValueError):
        mf.pixel_decision(3, 0, big_f=hit, **args)

    # Exclusion by f_k in the MF modes only, for valid targets
    for detect, expect in ((mf.DETECT_RX, False), (mf.DETECT_MF, True), (mf.DETECT_RX_MF, True)):
        assert mf.pixel_excluded(detect, False, False, False, True, 0, 1 << 40,
                                 weak, ev, 0b11, excl) == expect
    assert not mf.pixel_excluded(mf.DETECT_MF, False, False, False, True, 0, 1 << 40,
                                 weak, ev, 0b10, excl)
    assert not mf.pixel_excluded(mf.DETECT_MF, False, False, False, False, 0, 1 << 40,
                                 weak, ev, 0b11, excl)
    assert mf.pixel_excluded(mf.DETECT_RX, True, False, False, True, 0, 1 << 40,
                             weak, ev, 0, excl)


def test_mf_line_records_and_counts():
    # Pixel 0 passes both targets, 1 passes none but flags, 2 is masked,
    # 3 has no statistics, 4 is only above the exclusion threshold
    thr, excl = [1 << 15] * 2, [1 << 13] * 2
    big_f = [[one(0.75), one(0.75) >> 1], [0, 0], [one(2.0), 0], [one(2.0), one(2.0)],
             [one(0.2), 0]]
    ev = [0, 1]
    d = [0, 200 << 16, 200 << 16, 0, 0]
    common = dict(line=9, time_tag=77, d=d, big_f=big_f, ev=ev, mask=0b11,
                  flag_threshold=100 << 16, excl_threshold=150 << 16,
                  mf_thresholds=thr, mf_excl_thresholds=excl,
                  masked=[0, 0, 1, 0, 0], stats=[1, 1, 1, 0, 1], host=1)
    records, flagged, excluded = rm.mf_line_records(mf.DETECT_RX_MF, **common)
    assert flagged == 2 and excluded == 4
    assert [rm.record_type(r) for r in records] == [rm.REC_TARGET, rm.REC_PIXEL]
    target = rm.decode_record(records[0])
    assert target["target"] == 0 and target["pixel"] == 0 and target["host"] == 1
    assert target["score"] == "3f400000"
    records, flagged, excluded = rm.mf_line_records(mf.DETECT_MF, **common)
    assert flagged == 1 and excluded == 4
    records, flagged, excluded = rm.mf_line_records(mf.DETECT_RX, **common)
    assert flagged == 1 and excluded == 2
    assert rm.decode_record(records[0])["pixel"] == 1


# ============================================================================
# Matched filter: accuracy against float64
# ============================================================================
def mf_case(cond, contrast=0.6, det_bands=64, pixels=1024, targets=4, seed=41):
    bandmap = rm.identity_bandmap(det_bands)
    scene = sc.mf_scene(pixels, det_bands, bandmap, lines=2, targets=targets,
                        cond=cond, sigma_max=800.0, level=4000, contrast=contrast,
                        seed=seed)
    mean, cov = rx_float.mean_covariance(scene.x[0])
    return scene, mean, cov, scene.x[1]


def model_f(test, half):
    big_f = [mf.lane_f(row.tolist(), half["vm"], half["consts"]) for row in test]
    return np.array([[float(mf.f_value(f, e)) for f, e in zip(row, half["ev"])]
                     for row in big_f])


@pytest.mark.parametrize("contrast", [0.6, 0.01])
@pytest.mark.parametrize("cond", [1e2, 1e3, 1e4, 1e5])
def test_mf_accuracy(cond, contrast):
    # A faint signature needs larger coefficients and exponents
    scene, mean, cov, test = mf_case(cond, contrast)
    loaded = rx_float.condition_number(cov)
    assert loaded >= 0.5 * cond
    half = rx_float.host_filters(cov, mean, scene.signatures)
    assert all(mf.EV_MIN <= e <= mf.EV_MAX for e in half["ev"])
    fixed = model_f(test, half)
    exact = rx_float.mf_scores(test, mean, half["filters"])
    error = np.abs(fixed - exact) / np.maximum(1.0, np.abs(exact))
    print(f"cond {loaded:.3g}, contrast {contrast}: {error.size} f_k compared, worst error "
          f"2^{np.log2(error.max()):.2f}, exponents {half['ev']}")
    assert error.max() <= 2.0 ** -10

    # Implanted abundances come back near their values
    if contrast < 0.1:
        return
    for line, pixel, k, abundance in scene.abundances:
        assert abs(exact[pixel, k] - abundance) < 0.1 + 0.1 * abundance


def test_mf_float_reference():
    rng = np.random.default_rng(42)
    cov = sc.covariance(8, 1e3, 50.0, 5)
    mean = rng.uniform(1000, 2000, 8)
    sig = mean + rng.uniform(-300, 300, size=(3, 8))
    filters = rx_float.matched_filters(cov, mean, sig)
    inv = np.linalg.inv(cov)
    for k in range(3):
        a = sig[k] - mean
        assert np.allclose(filters[k], inv @ a / (a @ inv @ a), rtol=1e-9)
        assert abs(filters[k] @ a - 1.0) < 1e-12
    scores = rx_float.mf_scores(sig, mean, filters)
    assert np.allclose(np.diag(scores), 1.0, atol=1e-12)
    assert abs(rx_float.mf_scores(mean[None, :], mean, filters)).max() == 0.0


def test_weak_plume_scene():
    det_bands, pixels = 16, 256
    low, high = 0.15, 0.4
    scene = sc.weak_plume_scene(pixels, det_bands, rm.identity_bandmap(det_bands),
                                lines=2, excl_threshold=low, threshold=high,
                                cond=1e3, sigma_max=300.0, seed=43)
    mean, cov = rx_float.mean_covariance(scene.x[0])
    half = rx_float.host_filters(cov, mean, scene.signatures)
    plume = [p for line, p, k, a in scene.abundances if line == 1]
    fixed = model_f(scene.x[1], half)
    thr = [int(high * 65536)]
    excl = [int(low * 65536)]
    big_f = [mf.lane_f(scene.x[1][p].tolist(), half["vm"], half["consts"]) for p in plume]
    passed = [mf.target_passes(f, half["ev"], 1, True, False, thr)[0] for f in big_f]
    kept_out = [mf.mf_excluded(mf.DETECT_MF, f, half["ev"], 1, True, excl) for f in big_f]
    print(f"{len(plume)} plume pixels: {sum(passed)} pass, {sum(kept_out)} excluded, "
          f"f from {fixed[plume, 0].min():.3f} to {fixed[plume, 0].max():.3f}")
    assert all(low <= a < high for _, _, _, a in scene.abundances)
    assert sum(kept_out) >= 0.9 * len(plume)
    assert sum(passed) <= 0.1 * len(plume)


@pytest.mark.parametrize("build, slot, target, first", [
    (SMALL, 3, 0, 2),
    (SMALL, 3, 1, 3),
    (ODD, 4, 0, 4),
])
def test_mu_constant_word_bad_mid_line(build, slot, target, first):
    # A constant word counts as a mu read of its slot, after the band words,
    # and takes slot q - 1 too while that slot's transform still reads W
    assert (build.bank_read_cycle("mu const", slot, target)
            == slot * build.slot_cycles + build.det_bands * build.words_per_band + target)
    model, scene = host_run(build, 2)
    model.bank_upset("mu const", slot, target)
    res, _ = feed(model, scene.beats(0), model.prev_last + build.line_min + 5, 0x6000)
    lost = [p // build.lanes >= first for p in range(build.pixels)]
    assert list(res.pixel_no_stats) == lost
