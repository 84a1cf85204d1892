# ============================================================================
# test_top_default.py : default build, two lines in host-loaded mode
# ============================================================================

import cocotb
import numpy as np

import rxd_env as env_mod
from rxd_env import RxdEnv, fit_host_coefficients, float_accuracy
from scene import Scene, target_spectrum

NOMINAL_LINE = 177_667


@cocotb.test(timeout_time=40, timeout_unit="sec")
async def test_default_two_lines(dut):
    env = RxdEnv(dut, tag_per_cycle=False, max_cycles=3_000_000)
    b = env.build
    await env.reset()
    width = b.in_bands // b.det_bands
    bandmap = [(width * k, width) for k in range(b.det_bands)]
    scene = Scene(b.pixels, b.in_bands, bandmap, lines=4, cond=1e4,
                  sigma_max=300.0, level=2500, seed=17)
    rng = np.random.default_rng(17)
    for line in (2, 3):
        for pixel in rng.choice(b.pixels, 6, replace=False):
            scene.implant(line, int(pixel), target_spectrum(b.det_bands), 1500.0)
    scene.saturate(2, 100, bandmap[7][0])
    scene.bad_column(513)

    await env.set_ring(8192)
    accepted, _ = await env.load_bandmap(bandmap)
    assert accepted
    await env.load_mask([513])
    await env.set_thresholds(100 << 16, 90 << 16)
    await env.set_ctrl(True, True)
    wm, ew, mu, mean, cov = fit_host_coefficients(
        scene.x[:2].reshape(-1, b.det_bands), load_shift=8)
    await env.upload(wm, ew, mu)

    start_stalls = env.stalls
    for line in (2, 3):
        env.tag = 0x5A00_0000_0000_0000 + line
        dut.time_tag.value = env.tag
        await env.send_line(scene.beats(line))
    assert env.stalls == start_stalls, f"tready low for {env.stalls} beats"

    await env.drain()
    env.check_tap()
    await env.check_memory()
    counters = await env.check_counters()
    assert counters["period"] == env.model.period
    busy = counters["busy"]
    dut._log.info("lane utilization: BUSY_CYCLES %d / %d = %.1f %%", busy,
                  NOMINAL_LINE, 100.0 * busy / NOMINAL_LINE)
    dut._log.info("line period %d cycles, LINE_MIN %d", counters["period"], b.line_min)
    float_accuracy(env, mean, cov, dut._log)
    assert await env.read(env_mod.REG_LINE_MIN) == b.line_min
