# ============================================================================
# test_range.py : window fill and bank swap at the parameter range ends
# ============================================================================

import cocotb
import numpy as np

import rxd_env as env_mod
import rxd_model as rm
from rxd_env import bring_up, finish, fit_host_coefficients, send_scene

TIMEOUT_MS = 40


# ============================================================================
# Window fill
# ============================================================================
@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_window_fill(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = (wb + 1) * bl + 1

    env, scene, _ = await bring_up(dut, host=False, lines=lines)
    b = env.build

    # Coefficients from every line of the scene, so that few pixels still
    # give a covariance of full rank. The thresholds are set from the scores
    # of the first lines, because their spread grows with D and a fixed
    # threshold would either flag nothing or fill the memory ring.
    vectors = scene.x.reshape(-1, b.det_bands)
    await env.set_ctrl(True, True)
    wm, ew, mu, _, _ = fit_host_coefficients(vectors, load_shift=8)
    scores = np.concatenate([rm.score_vectors(scene.x[line], wm, ew, mu)
                             for line in range(2, 5)])
    flag, excl = (int(np.percentile(scores, share)) for share in (90, 97))
    await env.set_thresholds(flag, excl)
    await env.upload(wm, ew, mu)

    # Blocks 0 to WINDOW_BLOCKS - 1 and the first line of the next
    await send_scene(env, scene, 2, wb * bl + 1)
    await env.drain()
    status = await env.read(env_mod.REG_STATUS)
    bank = bool(status & env_mod.ST_ACTIVE_BANK)
    assert bank == bool(env.model.active), f"STATUS 0x{status:x}, model bank {env.model.active}"

    # A new upload is swapped in at the first line of the block after
    first = wb * bl
    wm, ew, mu, _, _ = fit_host_coefficients(vectors, load_shift=5)
    await env.upload(wm, ew, mu)
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_PENDING, f"STATUS 0x{status:x}"
    await send_scene(env, scene, 3 + first, bl)
    await finish(env)

    status = await env.read(env_mod.REG_STATUS)
    assert bool(status & env_mod.ST_ACTIVE_BANK) != bank, f"no swap, STATUS 0x{status:x}"
    assert not status & env_mod.ST_PENDING, f"STATUS 0x{status:x}"
    assert bool(status & env_mod.ST_ACTIVE_BANK) == bool(env.model.active)
    swapped = env.model.lines[-1]
    assert swapped.block == wb + 1 and swapped.host and not swapped.no_stats
    blocks = await env.check_window()
    assert blocks == list(range(1, wb + 1)), f"window blocks {blocks}"
    flagged = sum(int(res.flagged.sum()) for res in env.model.lines)
    dut._log.info("%d lines, window blocks %s, %d pixels flagged, %d records at their cycles",
                  len(env.model.lines), blocks, flagged, len(env.model.tap))
    assert flagged > 0


# ============================================================================
# Window fill with on-board statistics
# ============================================================================
@cocotb.test(timeout_time=4 * TIMEOUT_MS, timeout_unit="ms")
async def test_window_fill_onboard(dut):
    probe = env_mod.build_from_env(dut)
    bl, wb = probe.block_lines, probe.window_blocks
    lines = (wb + 1) * bl + 1
    env, scene, _ = await bring_up(dut, host=False, lines=lines)
    b = env.build

    # Only the last line is scored with statistics. Its thresholds come from
    # a float fit of the first run's window, as for the host-loaded case.
    window = scene.x[2:2 + wb * bl].reshape(-1, b.det_bands)
    wm, ew, mu, _, _ = fit_host_coefficients(window, load_shift=8)
    scores = np.concatenate([rm.score_vectors(scene.x[line], wm, ew, mu)
                             for line in range(lines - 1, lines + 2)])
    flag, excl = (int(np.percentile(scores, share)) for share in (90, 97))
    await env.set_thresholds(flag, excl)
    await env.set_engine(load_shift=8, min_count=0)

    # Window fill, a run at block WINDOW_BLOCKS and its swap one block later
    await send_scene(env, scene, 2, lines)
    await env.wait_cycle(env.model.prev_last + rm.INGEST_LAT + b.factor_cycles + 16)
    await finish(env)

    runs = [(run.block, run.outcome) for run in env.model.runs]
    assert runs == [(wb, "ok"), (wb + 1, "ok")], f"runs {runs}"
    fill = (wb + 1) * bl
    assert [res.no_stats for res in env.model.lines] == [True] * fill + [False]
    assert not env.model.lines[-1].host
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_ACTIVE_VALID and not status & env_mod.ST_ACTIVE_HOST, \
        f"STATUS 0x{status:x}"
    blocks = await env.check_window()
    assert blocks == list(range(1, wb + 1)), f"window blocks {blocks}"
    flagged = int(env.model.lines[-1].flagged.sum())
    dut._log.info("%d lines, runs %s, window blocks %s, %d pixels flagged in the last line",
                  len(env.model.lines), runs, blocks, flagged)
