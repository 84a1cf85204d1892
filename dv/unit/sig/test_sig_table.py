# ============================================================================
# test_sig_table.py : signature table unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sig_model import GEN_MASK, TARGET_EN_ADDR, SigTableModel
from tmr_upsets import CopyUpsets

HOST_REQ_BIT = 49
HOST_WE_BIT = 48
HOST_ADDR_LSB = 32
RSP_ACK_BIT = 33
RSP_ERR_BIT = 32

EVT_W = 38
MEM_BANDMAP = 7
SIG_INST = (2, 3)


class Env:
    """Drives the table one cycle at a time and compares every output with
    the model in the same cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed * 1000003 + cocotb.RANDOM_SEED)
        self.targets = int(dut.TARGETS.value)
        self.det_bands = int(dut.DET_BANDS.value)
        self.model = SigTableModel(self.targets, self.det_bands)
        self.words = self.model.words
        self.errors = []
        self.events = []
        self.acks = []
        self.host_busy = False
        self.compare = True

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        self.drive(None, False, False, None)
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self, rd, block_start, commit, host):
        dut = self.dut
        dut.i_rd.value = int(rd is not None)
        dut.i_rd_addr.value = 0 if rd is None else rd
        dut.i_block_start.value = int(block_start)
        dut.i_commit.value = int(commit)
        if host is None:
            dut.i_host.value = 0
        else:
            addr, write, data = host
            dut.i_host.value = (1 << HOST_REQ_BIT) | (int(write) << HOST_WE_BIT) \
                | (addr << HOST_ADDR_LSB) | data

    def check(self, name, got, want):
        if got != want and len(self.errors) < 40:
            self.errors.append(f"cycle {self.model.cycle}: {name} {got:#x}, expected {want:#x}")

    async def cycle(self, rd=None, block_start=False, commit=False, host=None):
        """One clock cycle with the inputs given; the caller is at a falling edge."""
        dut = self.dut
        if host is not None:
            assert not self.host_busy, "one host request at a time"
            self.host_busy = True
        self.drive(rd, block_start, commit, host)
        want = self.model.step(rd, block_start, commit, host)
        await ReadOnly()
        if self.compare:
            for name in ("swap", "pending", "gen", "busy", "ready", "err", "target_en"):
                self.check(name, int(getattr(dut, f"o_{name}").value), want[name])
            valid = int(dut.o_rd_valid.value)
            self.check("rd_valid", valid, int(want["rd"] is not None))
            if want["rd"] is not None and valid:
                data, bad = want["rd"]
                self.check("rd_err", int(dut.o_rd_err.value), int(bad))
                if not bad:
                    self.check("rd_data", int(dut.o_rd_data.value), data)
        rsp = int(dut.o_host.value)
        if (rsp >> RSP_ACK_BIT) & 1:
            self.acks.append(((rsp >> RSP_ERR_BIT) & 1, rsp & 0xFFFFFFFF))
            self.host_busy = False
        evt = int(dut.o_evt.value)
        for port in range(2):
            word = evt >> (EVT_W * port)
            if word >> 37 & 1:
                self.events.append({"dbl": word >> 36 & 1, "sweep": word >> 34 & 1,
                                    "mem": word >> 30 & 0xF, "inst": word >> 26 & 0xF,
                                    "addr": word >> 10 & 0xFFFF})
        await FallingEdge(dut.i_clk)

    async def idle(self, cycles, rd_rate=0.0, block_every=None):
        for n in range(cycles):
            rd = self.rng.randrange(self.words) if self.rng.random() < rd_rate else None
            start = block_every is not None and self.model.cycle % block_every == 0
            await self.cycle(rd=rd, block_start=start)

    async def host(self, addr, write=False, data=0, rd_rate=0.0, commit=False):
        """One host access; returns (err, rdata) and checks it with the model."""
        rd = self.rng.randrange(self.words) if self.rng.random() < rd_rate else None
        await self.cycle(rd=rd, host=(addr, write, data), commit=commit)
        for _ in range(40):
            if not self.host_busy:
                break
            rd = self.rng.randrange(self.words) if self.rng.random() < rd_rate else None
            await self.cycle(rd=rd)
        assert not self.host_busy, "host access gave no ack within 40 cycles"
        got = self.acks.pop(0)
        want = self.model.responses.pop(0)
        if want[0]:
            assert got[0] == 1, f"host access {addr:#x} accepted, expected SLVERR"
        else:
            assert got[0] == 0, f"host access {addr:#x} refused"
            if want[1] is not None:
                assert got[1] == want[1], f"host read {addr:#x}: {got[1]:#x}, expected {want[1]:#x}"
        return got

    async def ready(self):
        while not self.model.sweep_left == 0:
            await self.cycle()
        await self.idle(2)

    async def write_table(self, values, rd_rate=0.0):
        for word, value in enumerate(values):
            err, _ = await self.host(4 * word, True, value, rd_rate=rd_rate)
            assert err == 0, f"write of word {word} refused"

    async def commit_and_swap(self, block_every=None, lead=3):
        await self.cycle(commit=True)
        await self.idle(lead)
        await self.cycle(block_start=True)
        while self.model.copying:
            await self.cycle()

    def random_table(self):
        return [self.rng.getrandbits(32) for _ in range(self.words)]

    def finish(self):
        assert not self.errors, "\n".join(self.errors)
        assert not self.model.responses and not self.acks, (self.model.responses, self.acks)


async def ready_env(dut, seed):
    env = Env(dut, seed)
    await env.start()
    await env.ready()
    return env


def ram_word(dut, copy):
    return dut.g_copy[copy].u_edac.u_ram.mem


def flip(dut, copy, word, bits):
    handle = ram_word(dut, copy)[word]
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value


@cocotb.test()
async def test_host_window(dut):
    """Shadow words and TARGET_EN read back, out-of-range and unaligned
    accesses are refused, and the active copy is unchanged by host writes."""
    env = await ready_env(dut, 1)
    table = env.random_table()
    await env.write_table(table)
    for word in env.rng.sample(range(env.words), min(env.words, 16)):
        await env.host(4 * word)
    await env.host(TARGET_EN_ADDR, True, 0xFFFFFFFF)
    await env.host(TARGET_EN_ADDR)
    await env.host(4 * env.words, True, 1)
    await env.host(4 * env.words)
    await env.host(2, True, 1)
    await env.host(TARGET_EN_ADDR + 4)
    for word in range(env.words):
        await env.cycle(rd=word)
    await env.idle(4)
    env.finish()


@cocotb.test()
async def test_commit_timing(dut):
    """A commit in mid-block takes effect at the next block start only, and a
    second commit while one waits is the same commit."""
    env = await ready_env(dut, 2)
    block = 40
    table = env.random_table()
    await env.write_table(table)
    await env.host(TARGET_EN_ADDR, True, env.rng.getrandbits(env.targets) | 1)

    # Mid-block commits with run reads in every other cycle. The second joins
    # the first, and so does the one in the swap cycle. The last comes
    # during the copy and waits for the first block start after it.
    commits = (block + 7, block + 20, 2 * block, 2 * block + 9)
    swaps = []
    n = 0
    while n < 4 * block or env.model.pend or env.model.copying:
        start = n % block == 0
        if start and env.model.pend and not env.model.copying:
            swaps.append(n)
        await env.cycle(rd=n % env.words if n % 2 == 0 else None, block_start=start,
                        commit=n in commits)
        n += 1
    assert swaps[0] == 2 * block and len(swaps) == 2, swaps
    assert swaps[1] % block == 0 and swaps[1] > 2 * block, swaps
    assert env.model.gen == 2, env.model.gen
    for word in range(env.words):
        await env.cycle(rd=word)

    # Writes while a commit waits are refused and leave the shadow
    await env.cycle(commit=True)
    err, _ = await env.host(0, True, 0x1234)
    assert err == 1
    err, _ = await env.host(TARGET_EN_ADDR, True, 0)
    assert err == 1
    await env.cycle(block_start=True)
    await env.idle(env.words + 8)
    assert env.model.gen == 3
    env.finish()


@cocotb.test()
async def test_copy_with_host(dut):
    """Host accesses during the background copy: writes are refused and
    reads wait; the shadow equals the active copy when the copy ends."""
    env = await ready_env(dut, 3)
    for round_ in range(3):
        await env.write_table(env.random_table())
        await env.host(TARGET_EN_ADDR, True, env.rng.getrandbits(env.targets))
        await env.cycle(commit=True)
        await env.idle(2)
        await env.cycle(block_start=True, rd=0)
        refused = 0
        first = True
        while env.model.copying:
            word = env.rng.randrange(env.words)
            write = first or env.rng.random() < 0.5
            first = False
            err, _ = await env.host(4 * word, write, env.rng.getrandbits(32), rd_rate=0.5)
            refused += err
        assert refused > 0, "no write met the copy"
        for word in range(env.words):
            await env.host(4 * word)
        assert env.model.copies[0] == env.model.copies[1]
    env.finish()


@cocotb.test()
async def test_reads_every_cycle(dut):
    """Run reads in every cycle across swaps, with the copy waiting for gaps."""
    env = await ready_env(dut, 4)
    for round_ in range(3):
        await env.write_table(env.random_table(), rd_rate=1.0)
        await env.cycle(commit=True, rd=0)
        for n in range(env.words + 20):
            await env.cycle(rd=env.rng.randrange(env.words), block_start=(n == 5))
        assert env.model.copying, "copy ended under reads in every cycle"
        while env.model.copying:
            await env.cycle(rd=env.rng.randrange(env.words) if env.rng.random() < 0.7 else None)
    env.finish()


@cocotb.test()
async def test_single_upsets(dut):
    """Single-bit upsets in both copies are invisible to run and host reads,
    and the walker reports each as corrected."""
    env = await ready_env(dut, 5)
    await env.write_table(env.random_table())
    await env.commit_and_swap()
    await env.write_table(env.random_table())
    flipped = set()
    for copy in (0, 1):
        for word in env.rng.sample(range(env.words), min(4, env.words)):
            flip(dut, copy, word, [env.rng.randrange(32)])
            flipped.add((copy, word))
    for word in range(env.words):
        await env.cycle(rd=word)
        await env.host(4 * word)
    await env.idle(3 * env.words + 20)
    env.events = [e for e in env.events if e["mem"] == MEM_BANDMAP]
    assert all(e["dbl"] == 0 for e in env.events), env.events
    seen = {(e["inst"] - SIG_INST[0], e["addr"]) for e in env.events}
    assert flipped <= seen, (flipped, seen)
    env.events.clear()
    await env.idle(2 * env.words + 20)
    assert not env.events, f"corrected words reported again: {env.events}"
    env.finish()


@cocotb.test()
async def test_double_upset(dut):
    """A double-bit upset in the active copy gives the uncorrectable flag and
    the error status, which holds until the host rewrites and commits."""
    env = await ready_env(dut, 6)
    table = env.random_table()
    await env.write_table(table)
    await env.commit_and_swap()
    # A host read of an uncorrectable shadow word is refused
    shadow = env.model.shadow
    other = env.rng.randrange(env.words)
    flip(dut, shadow, other, [2, 5])
    env.model.bad.add((shadow, other))
    err, _ = await env.host(4 * other)
    assert err == 1, "uncorrectable shadow word read without SLVERR"
    assert not env.model.err, "host read set the table error"
    await env.host(4 * other, True, table[other])

    word = env.rng.randrange(env.words)
    active = env.model.active
    flip(dut, active, word, [0, 1])
    env.model.bad.add((active, word))
    await env.cycle(rd=word)
    await env.idle(4)
    assert env.model.err
    await env.idle(2 * env.words + 10)
    sweep_dbl = [e for e in env.events if e["mem"] == MEM_BANDMAP and e["dbl"]
                 and e["inst"] == SIG_INST[active] and e["addr"] == word]
    assert sweep_dbl, f"walker did not report the word: {env.events}"
    await env.write_table(table)
    await env.cycle(rd=word)
    await env.idle(4)
    assert env.model.err, "error cleared before the commit"
    await env.commit_and_swap()
    assert not env.model.err
    for n in range(env.words):
        await env.cycle(rd=n)
    await env.idle(4)
    env.finish()


@cocotb.test()
async def test_register_upsets(dut):
    """Flips of every copy of every triplicated register are invisible."""
    env = await ready_env(dut, 7)
    registers = [dut.u_ctl_reg, dut.u_copy_reg, dut.u_host_reg, dut.u_own_tag_reg]
    upsets = CopyUpsets(dut, env.rng, registers, gap=2)
    cocotb.start_soon(upsets.run())
    rounds = 0
    while rounds < 2 or upsets.flips < len(upsets.targets):
        await env.write_table(env.random_table(), rd_rate=0.3)
        await env.host(TARGET_EN_ADDR, True, env.rng.getrandbits(env.targets))
        await env.cycle(commit=True)
        for n in range(env.words + 30):
            await env.cycle(rd=env.rng.randrange(env.words) if env.rng.random() < 0.5 else None,
                            block_start=(n == 10))
        while env.model.copying:
            await env.cycle(rd=env.rng.randrange(env.words) if env.rng.random() < 0.5 else None)
        rounds += 1
    upsets.running = False
    await env.idle(4)
    dut._log.info("%d flips over %d bits in %d rounds", upsets.flips, len(upsets.targets), rounds)
    env.finish()


def flip_all(register, bit):
    for copy in range(3):
        storage = getattr(register, f"u_copy_{copy}").q_r
        storage.value = int(storage.value) ^ (1 << bit)


@cocotb.test()
async def test_triple_flip_seen(dut):
    """All three copies of the copy select or generation flipped are seen."""
    env = await ready_env(dut, 8)
    await env.write_table([w ^ 0x5A5A5A5A for w in range(env.words)])
    await env.commit_and_swap()
    await env.write_table([w for w in range(env.words)])
    ctl = dut.u_ctl_reg
    width = len(ctl.o_q)
    en_w = max(env.targets, 1)

    # ctl_t from the low end: en_active, en_shadow, gen, active
    gen_lsb = 2 * en_w
    active_bit = gen_lsb + 8
    flip_all(ctl, gen_lsb)
    await env.idle(2)
    assert any("gen" in e for e in env.errors), "generation flip not seen"
    env.errors.clear()
    env.model.gen ^= 1
    assert active_bit < width
    flip_all(ctl, active_bit)
    for word in range(env.words):
        await env.cycle(rd=word)
    await env.idle(3)
    assert any("rd_data" in e for e in env.errors), "copy select flip not seen"
    env.errors.clear()
    env.model.gen &= GEN_MASK
