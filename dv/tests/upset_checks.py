# ============================================================================
# upset_checks.py : shared upset steps of the top-level tests
# ============================================================================

import rxd_env as env_mod
from ram_paths import MEM_ID, flip_bits, ram_table, ram_words, read_word
from rxd_env import bring_up, finish, fit_host_coefficients, send_scene

RECORD_MASK = (1 << 128) - 1

# Bit offsets of the records that an event FIFO word can hold
FIFO_OFFSETS = (0, 9, 128, 137, 146)


# ============================================================================
# Injection and reports
# ============================================================================
def inject(env, kind, path, addr, bits, label="upset"):
    top = env.dut.u_dut
    assert flip_bits(top, path, addr, list(bits)) is not None, \
        f"{kind} word {addr} of {path} holds no data"
    env.dut._log.info("%s: %s %s word %d bits %s at cycle %d", label, kind, path, addr,
                      list(bits), env.cycle)


async def expect_uncorrectable(env, kind, least=1, irq_line=True):
    """error counter, IRQ_STATUS and error log show an uncorrectable word"""
    counts = await env.error_counts(MEM_ID[kind])
    assert counts["uncorrectable"] >= least, f"{kind}: {counts}"
    irq = await env.read(env_mod.REG_IRQ_STATUS)
    assert irq & env_mod.IRQ_UNCORR, f"IRQ_STATUS 0x{irq:x}"
    status, log = await env.error_log()
    assert any(e["dbl"] and e["mem"] == MEM_ID[kind] for e in log), \
        f"no uncorrectable {kind} entry in the log (LOG_STATUS 0x{status:x}, {log})"
    if irq_line:
        assert int(env.dut.irq.value) == 1
    return counts


# ============================================================================
# Coefficient bank upsets
# ============================================================================
def w_word0(bank):
    """W word 0 of a bank as stored, four 24-bit entries"""
    packed = 0
    for n in range(4):
        packed |= (bank.wm[n] & 0xFFFFFF) << (24 * n)
    return packed


async def bank_upset_up(dut):
    """host bring-up with the first line sent and drained

    The scene covers a whole block after the two lines that fill it.
    """
    probe = env_mod.build_from_env(dut)
    env, scene, _ = await bring_up(dut, lines=probe.block_lines + 4, flag=0)
    await env.write(env_mod.REG_IRQ_ENABLE, env_mod.IRQ_UNCORR)
    await env.send_line(scene.beats(2))
    await env.drain()
    return env, scene


async def upload_at_next_block(env, scene):
    """rest of block 0 without statistics, then a new upload from block 1"""
    b = env.build
    await send_scene(env, scene, 3, b.block_lines - 1)
    wm, ew, mu, _, _ = fit_host_coefficients(scene.x[2:4].reshape(-1, b.det_bands),
                                             load_shift=8)
    await env.upload(wm, ew, mu)
    await send_scene(env, scene, 2 + b.block_lines, 2)
    await finish(env)


# ============================================================================
# Event FIFO upsets
# ============================================================================
async def hold_in_fifo(env, scene, first, count):
    """send lines with the memory port held, so their records wait in the FIFO

    Returns the records, the FIFO path and (word, bit offset, record) of the
    newest queued record but the last two.
    """
    env.ram.aw_channel.pause = True
    await send_scene(env, scene, first, count)
    await env.drain()
    records = [r for _, r in sorted(env.model.tap)]
    top, rams = ram_table(env.dut)
    path = rams["event FIFO"][0]
    victim = None
    for addr in range(ram_words(top, path)):
        stored = read_word(top, path, addr)
        if stored is None:
            continue
        for offset in FIFO_OFFSETS:
            value = (stored >> offset) & RECORD_MASK
            if value in records[:-2] and (victim is None
                                          or records.index(value) > records.index(victim[2])):
                victim = (addr, offset, value)
    assert victim, "no queued record found in the FIFO storage"
    return records, path, victim
