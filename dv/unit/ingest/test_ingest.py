# ============================================================================
# test_ingest.py : ino_ingest unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import ingest_ref as ref
from tmr_upsets import CopyUpsets

# Packed layouts of the package structs
HOST_REQ_BIT = 49
HOST_WE_BIT = 48
HOST_ADDR_LSB = 32
RSP_ACK_BIT = 33
RSP_ERR_BIT = 32
CTX_TIME_LSB = 99
CTX_FLAG_LSB = 51
CTX_EXCL_LSB = 3
CTX_SEGMENTED_BIT = 2
CTX_MODE_CHANGE_BIT = 1

ACC_LAT = 2
INGEST_LAT = 10
DEFAULT_SAT = 0x3FFF


class Env:
    """Drives the stream and host windows and checks every transposer write."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed * 1000003 + cocotb.RANDOM_SEED)
        self.pixels = int(dut.PIXELS.value)
        self.in_bands = int(dut.IN_BANDS.value)
        self.det_bands = int(dut.DET_BANDS.value)
        self.per_band = self.pixels // 4
        self.cycle = 0
        self.ready_seen = False
        self.shadow = [dict(), dict()]
        self.expected = []
        self.accepted = []
        self.last_beat_cycles = []
        self.drops = {"short": 0, "long": 0, "overrun": 0, "table": 0}
        self.errors = []
        self.time_tag = 0
        self.runs = ref.identity_map(self.det_bands)
        self.mask_bits = [0] * self.pixels
        self.sat_level = DEFAULT_SAT

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_s_axis_tdata.value = 0
        dut.i_s_axis_tvalid.value = 0
        dut.i_s_axis_tlast.value = 0
        dut.i_s_axis_tuser.value = 0
        dut.i_time_tag.value = 0
        dut.i_enable.value = 1
        dut.i_sat_level.value = DEFAULT_SAT
        dut.i_flag_thr.value = 0
        dut.i_excl_thr.value = 0
        dut.i_stats_restart.value = 0
        dut.i_segmented.value = 0
        dut.i_bandmap_commit.value = 0
        dut.i_mask_commit.value = 0
        dut.i_bandmap_host.value = 0
        dut.i_mask_host.value = 0
        dut.i_gap_ok.value = 1
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    # ------------------------------------------------------------------
    # Monitor
    # ------------------------------------------------------------------
    async def monitor(self):
        dut = self.dut
        checks = []
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            ready = int(dut.o_s_axis_tready.value)
            if self.ready_seen and not ready:
                self.errors.append(f"tready dropped at cycle {self.cycle}")
            self.ready_seen |= bool(ready)
            if ready and int(dut.i_s_axis_tvalid.value) and int(dut.i_s_axis_tlast.value):
                self.last_beat_cycles.append(self.cycle)
            if int(dut.o_tp_wr.value):
                bank = int(dut.o_tp_wr_bank.value)
                self.shadow[bank][int(dut.o_tp_wr_addr.value)] = int(dut.o_tp_wr_data.value)
            for name in self.drops:
                if int(getattr(dut, f"o_drop_{name}").value):
                    self.drops[name] += 1
            if int(dut.o_line_acc.value):
                if self.cycle - ACC_LAT not in self.last_beat_cycles:
                    self.errors.append(f"line_acc at {self.cycle} not {ACC_LAT} after a last beat")
                ctx = int(dut.o_line_ctx.value)
                checks.append((self.cycle + INGEST_LAT - ACC_LAT, int(dut.o_line_bank.value), ctx))
            while checks and checks[0][0] <= self.cycle:
                _, bank, ctx = checks.pop(0)
                self.check_line(bank, ctx)

    def check_line(self, bank, ctx):
        if not self.expected:
            self.errors.append("accepted line that should have been dropped")
            return
        exp = self.expected.pop(0)
        got = self.shadow[bank]
        bad = 0
        loose = exp.get("loose", {})
        for addr, word in exp["words"].items():
            have = got.get(addr)
            if addr in loose and have is not None:
                have &= loose[addr]
                word &= loose[addr]
            if have != word:
                if bad < 4:
                    have = got.get(addr)
                    have_text = "none" if have is None else f"{have:019x}"
                    self.errors.append(
                        f"line {exp['tag']} addr {addr}: got {have_text} want {word:019x}")
                bad += 1
        if bad:
            self.errors.append(f"line {exp['tag']}: {bad} wrong transposer words")
        self.shadow[bank] = dict()
        time_tag = (ctx >> CTX_TIME_LSB) & ((1 << 64) - 1)
        flag = (ctx >> CTX_FLAG_LSB) & ((1 << 48) - 1)
        excl = (ctx >> CTX_EXCL_LSB) & ((1 << 48) - 1)
        restart = ctx & 1
        mode = ((ctx >> CTX_SEGMENTED_BIT) & 1, (ctx >> CTX_MODE_CHANGE_BIT) & 1)
        if (time_tag, flag, excl) != (exp["time"], exp["flag"], exp["excl"]):
            self.errors.append(f"line {exp['tag']}: context mismatch")
        if restart != exp["restart"]:
            self.errors.append(f"line {exp['tag']}: restart {restart} want {exp['restart']}")
        want_mode = (exp.get("segmented", 0), exp.get("mode_change", 0))
        if mode != want_mode:
            self.errors.append(f"line {exp['tag']}: segmented, mode_change {mode} "
                               f"want {want_mode}")
        self.accepted.append(exp["tag"])

    # ------------------------------------------------------------------
    # Stream driver
    # ------------------------------------------------------------------
    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)

    async def send(self, beats, first=True, last_index=None, gap=0.0,
                   gap_ok_at_last=1, flag=0, excl=0, hooks=None):
        """Send beats; tlast on last_index (default the final beat).

        hooks maps a beat index i to a call made at the clock edge that
        opens the cycle presenting beat i (the first beat's cycle is i = 0).
        """
        dut = self.dut
        if last_index is None:
            last_index = len(beats) - 1
        start_time = None
        for i, beat in enumerate(beats):
            while gap and self.rng.random() < gap:
                dut.i_s_axis_tvalid.value = 0
                dut.i_s_axis_tuser.value = 0
                dut.i_s_axis_tlast.value = 0
                await RisingEdge(dut.i_clk)
            if hooks and i in hooks:
                hooks[i]()
            self.time_tag += 1
            if i == 0 and first:
                start_time = self.time_tag
            dut.i_time_tag.value = self.time_tag
            dut.i_flag_thr.value = flag
            dut.i_excl_thr.value = excl
            dut.i_s_axis_tdata.value = beat
            dut.i_s_axis_tvalid.value = 1
            dut.i_s_axis_tuser.value = int(i == 0 and first)
            dut.i_s_axis_tlast.value = int(i == last_index)
            dut.i_gap_ok.value = gap_ok_at_last if i == last_index else 1
            await RisingEdge(dut.i_clk)
        dut.i_s_axis_tvalid.value = 0
        dut.i_s_axis_tuser.value = 0
        dut.i_s_axis_tlast.value = 0
        dut.i_gap_ok.value = 1
        return start_time

    async def good_line(self, tag, gap=0.0, restart=0, flag=0, excl=0,
                        segmented=0, mode_change=0, hooks=None):
        samples = ref.random_line(self.rng, self.pixels, self.in_bands, self.sat_level)
        words = ref.transposer_words(samples, self.runs, self.mask_bits,
                                     self.sat_level, self.pixels)
        entry = {"tag": tag, "words": words, "restart": restart, "flag": flag,
                 "excl": excl, "time": None, "segmented": segmented,
                 "mode_change": mode_change}
        self.expected.append(entry)
        entry["time"] = await self.send(ref.line_beats(samples, self.pixels), gap=gap,
                                        flag=flag, excl=excl, hooks=hooks)

    def random_beats(self, count):
        return [self.rng.getrandbits(64) & 0x3FFF3FFF3FFF3FFF for _ in range(count)]

    # ------------------------------------------------------------------
    # Host windows
    # ------------------------------------------------------------------
    async def host(self, window, addr, write=False, data=0):
        dut = self.dut
        req = getattr(dut, f"i_{window}_host")
        rsp = getattr(dut, f"o_{window}_rsp")
        await RisingEdge(dut.i_clk)
        req.value = (1 << HOST_REQ_BIT) | (int(write) << HOST_WE_BIT) \
            | (addr << HOST_ADDR_LSB) | data
        await RisingEdge(dut.i_clk)
        req.value = 0
        for _ in range(20):
            await FallingEdge(dut.i_clk)
            value = int(rsp.value)
            if (value >> RSP_ACK_BIT) & 1:
                return (value >> RSP_ERR_BIT) & 1, value & 0xFFFFFFFF
        raise AssertionError("host window gave no ack within 20 cycles")

    async def pulse(self, name):
        sig = getattr(self.dut, name)
        await RisingEdge(self.dut.i_clk)
        sig.value = 1
        await RisingEdge(self.dut.i_clk)
        sig.value = 0

    async def wait_ready(self):
        for _ in range(1000):
            await RisingEdge(self.dut.i_clk)
            if int(self.dut.o_s_axis_tready.value):
                return
        raise AssertionError("tready never rose")

    async def load_bandmap(self, runs):
        for b, (first, width) in enumerate(runs):
            err, _ = await self.host("bandmap", 4 * b, True, ref.encode_entry(first, width))
            assert not err, f"band map write {b} refused"
        await self.pulse("i_bandmap_commit")

    async def load_mask(self, bits):
        for w, value in enumerate(ref.mask_table(bits)):
            err, _ = await self.host("mask", 4 * w, True, value)
            assert not err, f"mask write {w} refused"
        await self.pulse("i_mask_commit")

    async def wait_not_busy(self, name, limit=400):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if not int(getattr(self.dut, f"o_{name}_busy").value):
                return
        raise AssertionError(f"{name} stayed busy")

    async def load_tables(self, runs, mask_bits=None):
        """commit a band map, and a mask when given, and wait for the band map to apply"""
        self.runs = runs
        await self.load_bandmap(runs)
        if mask_bits is not None:
            self.mask_bits = mask_bits
            await self.load_mask(mask_bits)
        await self.idle(self.det_bands + 8)

    async def check_shadow_mask(self, message):
        """every shadow mask word against the committed mask, message formatted with its index"""
        for w, value in enumerate(ref.mask_table(self.mask_bits)):
            err, got = await self.host("mask", 4 * w)
            assert not err and got == value, message.format(w)

    async def finish(self):
        await self.idle(INGEST_LAT + 6)
        assert not self.errors, "\n".join(self.errors[:12])
        assert not self.expected, f"lines not accepted: {[e['tag'] for e in self.expected]}"


async def ready_env(dut, seed):
    """an environment out of reset with tready up after the table sweep"""
    env = Env(dut, seed=seed)
    await env.start()
    await env.wait_ready()
    return env


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_sweep_then_ready(dut):
    """tready stays low through the table sweep, and the reset tables read back."""
    env = Env(dut)
    await env.start()
    low = 0
    while not int(dut.o_s_axis_tready.value):
        await RisingEdge(dut.i_clk)
        low += 1
        assert low < 500, "sweep never ended"
    assert low >= env.det_bands, f"tready rose after {low} cycles, before the sweep"
    assert not int(dut.o_bandmap_busy.value)
    assert not int(dut.o_mask_busy.value)
    assert not int(dut.o_bandmap_refused.value), "band map refused out of reset"
    assert not int(dut.o_table_err.value), "table error out of reset"
    for b in range(env.det_bands):
        err, value = await env.host("bandmap", 4 * b)
        assert not err and value == b, f"band map {b} reads {value:#x}"
    for w in range((env.pixels + 31) // 32):
        err, value = await env.host("mask", 4 * w)
        assert not err and value == 0, f"mask {w} reads {value:#x}"
    err, _ = await env.host("bandmap", 4 * env.det_bands)
    assert err, "read past the band map was not refused"
    await env.good_line("identity", restart=0)
    await env.finish()


@cocotb.test()
async def test_random_binning(dut):
    """Random band maps and masks, back-to-back beats and random gaps."""
    env = await ready_env(dut, 7)
    small = env.pixels * env.in_bands <= 4096
    rounds = 3 if small else 1
    for r in range(rounds):
        runs = ref.random_map(env.rng, env.det_bands, env.in_bands)
        mask_bits = ref.random_mask(env.rng, env.pixels)
        env.sat_level = env.rng.choice([DEFAULT_SAT, 0x2000, 0x3000])
        dut.i_sat_level.value = env.sat_level
        await env.load_tables(runs, mask_bits)
        assert not int(dut.o_bandmap_refused.value), "valid band map refused"
        assert int(dut.o_bandmap_busy.value), "band map not pending after commit"
        err, _ = await env.host("bandmap", 0, True, 0)
        assert err, "write to a busy band map was not refused"
        await env.good_line(f"r{r}a", gap=0.0, restart=1, flag=r + 1, excl=2 * r + 1)
        await env.good_line(f"r{r}b", gap=0.3, restart=0)
        if small:
            await env.good_line(f"r{r}c", gap=0.05, restart=0)
        await env.wait_not_busy("bandmap")
        await env.wait_not_busy("mask")
    await env.finish()
    assert env.drops == {"short": 0, "long": 0, "overrun": 0, "table": 0}, env.drops


@cocotb.test()
async def test_framing_drops(dut):
    """Short, cut, long and overrun lines are dropped, counted and resynced."""
    env = await ready_env(dut, 3)
    nbeats = env.per_band * env.in_bands

    # tlast early, then a good line
    await env.send(env.random_beats(nbeats), last_index=nbeats // 2)
    await env.good_line("after_short")

    # a new first beat inside a line
    await env.send(env.random_beats(nbeats // 3), last_index=-1)
    await env.good_line("after_cut")

    # count passed without tlast, stray beats, then a good line
    await env.send(env.random_beats(nbeats + 5), last_index=-1)
    await env.send(env.random_beats(7), first=False)
    await env.good_line("after_long", gap=0.1)

    # overrun, then a good line
    await env.send(env.random_beats(nbeats), gap_ok_at_last=0)
    await env.good_line("after_overrun")

    # disabled lines are discarded without counts
    dut.i_enable.value = 0
    await env.send(env.random_beats(nbeats), last_index=3)
    await env.send(env.random_beats(nbeats))
    dut.i_enable.value = 1
    await env.good_line("after_disabled")

    await env.finish()
    assert env.drops == {"short": 2, "long": 1, "overrun": 1, "table": 0}, env.drops
    assert env.accepted == ["after_short", "after_cut", "after_long",
                            "after_overrun", "after_disabled"], env.accepted


def count_refusals(dut):
    """Band-map refusal pulses, counted in element 0 from now on"""
    refusals = [0]

    async def count():
        while True:
            await RisingEdge(dut.i_clk)
            refusals[0] += int(dut.o_bandmap_refuse.value)

    cocotb.start_soon(count())
    return refusals


@cocotb.test()
async def test_bandmap_refused(dut):
    """Invalid maps are refused at commit and the previous map stays."""
    env = await ready_env(dut, 11)
    refusals = count_refusals(dut)
    d = env.det_bands
    good = ref.random_map(env.rng, d, env.in_bands)
    await env.load_tables(good)
    await env.good_line("good", restart=1)
    await env.wait_not_busy("bandmap")

    overlap = list(good)
    first, width = overlap[1]
    overlap[1] = (overlap[0][0] + overlap[0][1] - 1, width)
    beyond = list(good)
    beyond[-1] = (env.in_bands - 1, 2)
    backward = list(good)
    backward[0], backward[1] = backward[1], backward[0]
    for name, runs in (("overlap", overlap), ("beyond", beyond), ("backward", backward)):
        assert not ref.map_is_valid(runs, env.in_bands), name
        await env.load_bandmap(runs)
        await env.wait_not_busy("bandmap", limit=d + 20)
        assert int(dut.o_bandmap_refused.value), f"{name} map accepted"
        # one event for every refusal, also while the status is still set
        assert refusals[0] == 1 + ("overlap", "beyond", "backward").index(name), refusals
        await env.good_line(f"kept_{name}", restart=0)
        # restore the shadow so the next invalid map differs in one place only
        for b, (f, w) in enumerate(good):
            await env.host("bandmap", 4 * b, True, ref.encode_entry(f, w))

    await env.load_tables(ref.identity_map(d))
    assert not int(dut.o_bandmap_refused.value), "valid map refused"
    assert refusals[0] == 3, refusals
    await env.good_line("identity_again", restart=1)
    await env.finish()


async def commit_twice(env, second):
    """Commit the band map, then commit again while the first is busy.

    second is the cycle count from the first commit, or "last" for the final
    cycle of the first commit's check.
    """
    dut = env.dut
    await RisingEdge(dut.i_clk)
    dut.i_bandmap_commit.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_bandmap_commit.value = 0
    if second == "last":
        for _ in range(4 * env.det_bands):
            await FallingEdge(dut.i_clk)
            if int(dut.u_bandmap.chk_done.value):
                break
        else:
            raise AssertionError("band map check never ended")
    else:
        for _ in range(second - 1):
            await RisingEdge(dut.i_clk)
    dut.i_bandmap_commit.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_bandmap_commit.value = 0


@cocotb.test()
async def test_bandmap_refused_kept(dut):
    """A commit refused while the table is busy stays refused after the swap."""
    env = await ready_env(dut, 13)
    refusals = count_refusals(dut)
    d = env.det_bands
    pending = d + 20
    for second in (1, 5, 10, "last", pending):
        runs = ref.random_map(env.rng, d, env.in_bands)
        for b, (first, width) in enumerate(runs):
            err, _ = await env.host("bandmap", 4 * b, True, ref.encode_entry(first, width))
            assert not err, f"band map write {b} refused"
        before = refusals[0]
        await commit_twice(env, second)
        await env.idle(2)
        assert int(dut.o_bandmap_refused.value), f"second commit at {second} not refused"
        await env.idle(d + 8)
        env.runs = runs
        await env.good_line(f"second_{second}", restart=1)
        await env.wait_not_busy("bandmap")
        assert refusals[0] == before + 1, \
            f"second commit at {second}: {refusals[0] - before} refusal events"
        assert int(dut.o_bandmap_refused.value), \
            f"second commit at {second}: BANDMAP_REFUSED clear once the table is idle"

    # A commit that passes its check clears the refusal
    await env.load_tables(ref.identity_map(d))
    assert int(dut.o_bandmap_busy.value), "valid map refused"
    await env.good_line("identity", restart=1)
    await env.wait_not_busy("bandmap")
    assert not int(dut.o_bandmap_refused.value), "valid map refused"
    await env.finish()


@cocotb.test()
async def test_restart_pending(dut):
    """A statistics restart survives a dropped line and marks one line."""
    env = await ready_env(dut, 5)
    nbeats = env.per_band * env.in_bands
    await env.good_line("plain", restart=0)
    await env.pulse("i_stats_restart")
    await env.send(env.random_beats(nbeats), gap_ok_at_last=0)
    await env.good_line("restarted", restart=1)
    await env.good_line("next", restart=0)
    await env.finish()
    assert env.drops["overrun"] == 1, env.drops


@cocotb.test()
async def test_busy_mask(dut):
    """A mask commit holds the table busy until the swap and copy end."""
    env = await ready_env(dut, 9)
    env.mask_bits = ref.random_mask(env.rng, env.pixels, density=0.5)
    await env.load_mask(env.mask_bits)
    await env.idle(4)
    assert int(dut.o_mask_busy.value), "mask not busy after commit"
    err, _ = await env.host("mask", 0, True, 0)
    assert err, "write to a busy mask was not refused"
    await env.pulse("i_mask_commit")
    await env.good_line("masked", restart=0, gap=0.2)
    await env.wait_not_busy("mask")
    await env.check_shadow_mask("shadow mask word {} not refreshed")
    await env.good_line("masked_again", restart=0)
    await env.finish()


def flip_two_bits(handle, index):
    """Turn a stored word uncorrectable by flipping data bits 0 and 1."""
    word = handle.u_edac.u_ram.mem[index]
    word.value = int(word.value) ^ 0b11


STATUS_ONLY = ((1 << 8) - 1) << ref.TP_UNC_LSB


@cocotb.test()
async def test_upsets(dut):
    """Uncorrectable row accumulator and mask words mark or drop the line."""
    env = await ready_env(dut, 13)
    d = env.det_bands
    assert env.in_bands > d, "the test needs one two-band bin"
    runs = [(0, 2)] + [(2 + b, 1) for b in range(d - 1)]
    await env.load_tables(runs)

    # Row accumulator word 0 of band 0, hit between its write and its read
    samples = ref.random_line(env.rng, env.pixels, env.in_bands, env.sat_level)
    words = ref.transposer_words(samples, runs, env.mask_bits, env.sat_level, env.pixels)
    words[0] |= 0xF << ref.TP_UNC_LSB
    beats = ref.line_beats(samples, env.pixels)
    entry = {"tag": "row_upset", "words": words, "restart": 1, "flag": 0, "excl": 0,
             "time": None, "loose": {0: STATUS_ONLY}}
    env.expected.append(entry)
    entry["time"] = await env.send(beats[:env.per_band], last_index=-1)
    await env.idle(12)
    flip_two_bits(dut.u_row_accum.g_ram[0], 0)
    await env.send(beats[env.per_band:], first=False)
    await env.idle(INGEST_LAT + 4)
    assert not env.errors, "\n".join(env.errors[:12])
    assert env.accepted == ["row_upset"], env.accepted

    # Mask word 0 of the active copy
    flip_two_bits(dut.u_mask.g_copy[0], 0)
    await env.send(env.random_beats(env.per_band * env.in_bands))
    await env.idle(INGEST_LAT)
    assert env.drops["table"] == 1, env.drops
    assert int(dut.o_table_err.value), "table error not raised"
    await env.load_mask(env.mask_bits)
    await env.good_line("after_mask_commit", restart=0)
    await env.finish()


EVT_W = 38
MEM_MASK = 8


class TableReports:
    """Uncorrectable events of one table kind by instance and word address."""

    def __init__(self, dut, mem):
        self.dut = dut
        self.mem = mem
        self.seen = {}
        self.ports = len(dut.o_evt.value) // EVT_W
        cocotb.start_soon(self.watch())

    async def watch(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            word = int(self.dut.o_evt.value)
            for port in range(self.ports):
                evt = word >> (EVT_W * port)
                valid, dbl, mem = evt >> 37 & 1, evt >> 36 & 1, evt >> 30 & 0xF
                if valid and dbl and mem == self.mem:
                    key = (evt >> 26 & 0xF, evt >> 10 & 0xFFFF)
                    self.seen[key] = self.seen.get(key, 0) + 1

    @property
    def count(self):
        return sum(self.seen.values())

    def counts(self):
        """counts by word address, for a test whose doubles sit in one copy"""
        assert len({inst for inst, _ in self.seen}) <= 1, self.seen
        return {addr: n for (_, addr), n in self.seen.items()}


@cocotb.test()
async def test_table_word_counted_once(dut):
    """A bad mask word is reported once over sweeps and lines, and again after a commit."""
    env = await ready_env(dut, 17)
    await env.idle(env.det_bands + 8)
    reports = TableReports(dut, MEM_MASK)
    sweeps = 8 * (env.pixels // 32 + env.det_bands + 2)

    # Walker sweeps and two dropped lines after the first report
    flip_two_bits(dut.u_mask.g_copy[0], 0)
    await env.idle(sweeps)
    for _ in range(2):
        await env.send(env.random_beats(env.per_band * env.in_bands))
        await env.idle(INGEST_LAT)
    await env.idle(sweeps)
    assert env.drops["table"] == 2, env.drops
    assert int(dut.o_table_err.value), "table error not raised"
    assert reports.count == 1, f"{reports.count} reports of one bad word"

    # A commit and its background copy rewrite the word, a new upset counts again
    await env.load_mask(env.mask_bits)
    await env.good_line("after_commit", restart=0)
    await env.wait_not_busy("mask")
    await env.idle(sweeps)
    assert reports.count == 1
    flip_two_bits(dut.u_mask.g_copy[0], 0)
    await env.idle(sweeps)
    assert reports.count == 2, f"{reports.count - 1} reports after the rewrite"
    await env.finish()


# ============================================================================
# Upsets in the tables' triplicated registers
# ============================================================================
TABLES = ("u_bandmap", "u_mask")
TABLE_TMR = ("u_active", "u_ctl_reg", "u_port_reg", "u_own_tag_reg", "u_copy_reg", "u_host_reg")


async def finish_upsets(env, upsets, rounds):
    """stop the upsets, then every line accepted and none dropped"""
    upsets.running = False
    await env.finish()
    assert env.drops == {"short": 0, "long": 0, "overrun": 0, "table": 0}, env.drops
    env.dut._log.info("%d flips over %d bits of the copies in %d rounds",
                      upsets.flips, len(upsets.targets), rounds)


@cocotb.test()
async def test_table_copy_upsets(dut):
    """One flipped copy of a table register each cycle misdirects no access."""
    env = Env(dut, seed=19)
    await env.start()
    tables = [getattr(getattr(dut, table), name) for table in TABLES for name in TABLE_TMR]
    upsets = CopyUpsets(dut, env.rng, tables)
    cocotb.start_soon(upsets.run())
    await env.wait_ready()
    d = env.det_bands
    rounds = 0
    while rounds < 2 or upsets.flips < 2 * len(upsets.targets):
        runs = ref.random_map(env.rng, d, env.in_bands)
        await env.load_tables(runs, ref.random_mask(env.rng, env.pixels))
        await env.good_line(f"u{rounds}a", restart=1, gap=0.1)
        await env.good_line(f"u{rounds}b", restart=0)
        await env.wait_not_busy("bandmap")
        await env.wait_not_busy("mask")

        # The background copy leaves the shadow copies equal to the active ones
        for b, (first, width) in enumerate(env.runs):
            err, got = await env.host("bandmap", 4 * b)
            assert not err and got == ref.encode_entry(first, width), f"band map word {b}"
        await env.check_shadow_mask("mask word {}")
        rounds += 1
    await finish_upsets(env, upsets, rounds)
    assert not int(dut.o_table_err.value), "table error raised"
    assert not int(dut.o_bandmap_refused.value), "valid band map refused"
MEM_BANDMAP = 7
HELD_WORDS = 4



@cocotb.test()
async def test_table_words_held_together(dut):
    """Bad words of the shadow band map: each once, rewritten in any order, a full table."""
    env = await ready_env(dut, 19)
    await env.idle(env.det_bands + 8)
    reports = TableReports(dut, MEM_BANDMAP)
    sweeps = 8 * (env.pixels // 32 + env.det_bands + 2)
    shadow = dut.u_bandmap.g_copy[1]
    bad = env.rng.sample(range(env.det_bands), HELD_WORDS + 1)
    stored = {}
    for word in bad:
        err, stored[word] = await env.host("bandmap", 4 * word)
        assert not err

    async def rewrite(word):
        err, _ = await env.host("bandmap", 4 * word, True, stored[word])
        assert not err, f"band map write {word} refused"

    # Two bad words in the shadow copy, each reported once over many sweeps
    for word in bad[:2]:
        flip_two_bits(shadow, word)
    await env.idle(sweeps)
    assert reports.counts() == {w: 1 for w in bad[:2]}, reports.counts()

    # The second is rewritten first and goes bad again, then the first
    await rewrite(bad[1])
    await env.idle(sweeps)
    assert reports.counts() == {w: 1 for w in bad[:2]}, reports.counts()
    flip_two_bits(shadow, bad[1])
    await env.idle(sweeps)
    assert reports.counts() == {bad[0]: 1, bad[1]: 2}, reports.counts()
    await rewrite(bad[0])
    flip_two_bits(shadow, bad[0])
    await env.idle(sweeps)
    assert reports.counts() == {bad[0]: 2, bad[1]: 2}, reports.counts()

    # Three more fill the table, the one left over is reported on every sweep
    for word in bad[2:]:
        flip_two_bits(shadow, word)
    await env.idle(sweeps)
    counts = reports.counts()
    new = sorted(counts[w] for w in bad[2:])
    assert new[:2] == [1, 1] and new[2] >= 3, counts
    extra = [w for w in bad[2:] if counts[w] > 1][0]

    # A rewrite frees an entry, which the left-over word takes at its next read
    await rewrite(bad[0])
    before = reports.counts()[extra]
    await env.idle(sweeps)
    after = reports.counts()[extra]
    assert after - before <= 1, f"{after - before} reports of word {extra} with a free entry"
    await env.idle(sweeps)
    assert reports.counts()[extra] == after, "the left-over word was not held"
    assert reports.counts()[bad[0]] == 2
    await env.finish()


@cocotb.test()
async def test_row_accum_copy_upsets(dut):
    """One flipped copy of the row accumulator's write steering misdirects no write."""
    env = Env(dut, seed=29)
    await env.start()
    upsets = CopyUpsets(dut, env.rng, [dut.u_row_accum.u_steer_reg])
    cocotb.start_soon(upsets.run())
    await env.wait_ready()
    rounds = 0
    while rounds < 2 or upsets.flips < 2 * len(upsets.targets):
        await env.load_tables(ref.random_map(env.rng, env.det_bands, env.in_bands))
        await env.good_line(f"s{rounds}a", restart=1, gap=0.0)
        await env.good_line(f"s{rounds}b", restart=0, gap=0.2)
        await env.wait_not_busy("bandmap")
        rounds += 1
    await finish_upsets(env, upsets, rounds)


# ============================================================================
# Segment mode
# ============================================================================
# The register file drives CTRL and the CMD pulses three cycles after the
# AXI write handshake. A write accepted `ahead` cycles before the cycle of a
# first beat therefore reaches the ingest in beat cycle 3 - ahead.
CTRL_REACH = 3
MODE_LEAD = 2


def setter(dut, name, value):
    def apply():
        getattr(dut, name).value = value
    return apply


@cocotb.test()
async def test_mode_change_lead(dut):
    """A CTRL.SEGMENTED change has the lead of CMD.STATS_RESTART."""
    env = await ready_env(dut, 31)
    await env.good_line("global")
    mode = 0
    for ahead in (MODE_LEAD, MODE_LEAD - 1, MODE_LEAD + 1, MODE_LEAD - 1, MODE_LEAD):
        new = 1 - mode
        beat = CTRL_REACH - ahead
        hooks = {beat: setter(dut, "i_segmented", new)}
        if ahead >= MODE_LEAD:
            await env.good_line(f"change_{ahead}", segmented=new, mode_change=1, restart=1,
                                hooks=hooks)
            await env.good_line(f"after_{ahead}", segmented=new)
        else:
            await env.good_line(f"late_{ahead}", segmented=mode, hooks=hooks)
            await env.good_line(f"change_next_{ahead}", segmented=new, mode_change=1,
                                restart=1)
        mode = new

    # The restart command at the same distances, for comparison
    for ahead in (MODE_LEAD, MODE_LEAD - 1):
        beat = CTRL_REACH - ahead
        hooks = {beat: setter(dut, "i_stats_restart", 1),
                 beat + 1: setter(dut, "i_stats_restart", 0)}
        on_time = int(ahead >= MODE_LEAD)
        await env.good_line(f"restart_{ahead}", segmented=mode, restart=on_time, hooks=hooks)
        await env.good_line(f"restart_next_{ahead}", segmented=mode, restart=1 - on_time)
    await env.finish()


@cocotb.test()
async def test_mode_dropped_line(dut):
    """A dropped line keeps the mode in force, and the next line changes it."""
    env = await ready_env(dut, 37)
    nbeats = env.per_band * env.in_bands
    await env.good_line("global")
    dut.i_segmented.value = 1
    await env.send(env.random_beats(nbeats), last_index=nbeats // 2)
    await env.send(env.random_beats(nbeats), gap_ok_at_last=0)
    await env.good_line("segmented", segmented=1, mode_change=1, restart=1)
    await env.good_line("segmented_again", segmented=1)

    # Disabled lines see the new value and are discarded
    dut.i_segmented.value = 0
    dut.i_enable.value = 0
    await env.send(env.random_beats(nbeats))
    dut.i_enable.value = 1
    await env.good_line("global_again", segmented=0, mode_change=1, restart=1)
    await env.finish()
    assert env.drops == {"short": 1, "long": 0, "overrun": 1, "table": 0}, env.drops


@cocotb.test()
async def test_mode_written_back(dut):
    """A change written back before any first beat saw it gives no restart."""
    env = await ready_env(dut, 41)
    await env.good_line("global")
    await env.pulse("i_segmented")
    await env.good_line("still_global")

    # Written back in the beat cycle before the sample
    hooks = {CTRL_REACH - MODE_LEAD - 1: setter(dut, "i_segmented", 1),
             CTRL_REACH - MODE_LEAD: setter(dut, "i_segmented", 0)}
    await env.good_line("global_hooked", hooks=hooks)

    dut.i_segmented.value = 1
    await env.good_line("segmented", segmented=1, mode_change=1, restart=1)
    dut.i_segmented.value = 0
    await env.idle(3)
    dut.i_segmented.value = 1
    await env.good_line("segmented_kept", segmented=1)

    # A restart command and a mode change in one line give one restart
    dut.i_segmented.value = 0
    await env.pulse("i_stats_restart")
    await env.good_line("both", segmented=0, mode_change=1, restart=1)
    await env.good_line("after_both", segmented=0)
    await env.finish()


@cocotb.test()
async def test_mode_copy_upsets(dut):
    """One flipped copy of the mode register changes no line context."""
    env = Env(dut, seed=43)
    await env.start()
    upsets = CopyUpsets(dut, env.rng, [dut.u_mode_tmr])
    cocotb.start_soon(upsets.run())
    await env.wait_ready()
    mode = 0
    for n in range(6):
        change = n % 2
        if change:
            mode = 1 - mode
            dut.i_segmented.value = mode
        await env.good_line(f"line_{n}", segmented=mode, mode_change=change, restart=change)
    upsets.running = False
    await env.finish()
    assert upsets.flips >= 2 * len(upsets.targets), upsets.flips
