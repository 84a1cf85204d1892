# ============================================================================
# test_transposer.py : feed values and timing against the schedule rules
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from sched_model import Build, FEED_OUT_LAT, INGEST_LAT, ACC_LAT
from tmr_upsets import CopyUpsets

TP_W = 76
SAT_LSB = 64
UNC_LSB = 68
MASK_LSB = 72
NO_BAD_BAND = 63
START_AFTER_ACC = INGEST_LAT - ACC_LAT


# ============================================================================
# Reference
# ============================================================================
def mu_of(band):
    return (((band + 1) << 16) ^ (band * 0x1357)) & 0xFFFFFFFF


def random_line(rng, build):
    """Words per band, status bits sparse so the OR over bands varies."""
    words = []
    for _ in range(build.det_bands):
        band = []
        for _ in range(build.pixels // 4):
            word = rng.getrandbits(64)
            for lsb in (SAT_LSB, UNC_LSB, MASK_LSB):
                for n in range(4):
                    if rng.random() < 0.04:
                        word |= 1 << (lsb + n)
            band.append(word)
        words.append(band)
    return words


def pixel_status(word, n):
    sat = (word >> (SAT_LSB + n)) & 1
    unc = (word >> (UNC_LSB + n)) & 1
    mask = (word >> (MASK_LSB + n)) & 1
    return (mask << 2) | (unc << 1) | sat


def expected_line(build, words, bad_band, uncorr_words=frozenset()):
    """Feed outputs, bank reads and mean reads keyed by schedule cycle."""
    lanes = build.lanes
    band_words = build.pixels // 4
    feed, reads, mu_reads = {}, {}, {}
    for q in range(build.slots):
        base = q * lanes // 4
        stat = [0] * lanes
        for b in range(build.det_bands):
            start = q * build.sc + b * build.wpb
            mu_reads[start] = b
            for i in range(build.wpb):
                if base + i < band_words:
                    reads[start + i] = b * band_words + base + i
            xs, pix = [], []
            for k in range(lanes):
                p = q * lanes + k
                if p >= build.pixels:
                    xs.append(0)
                    pix.append(0)
                    continue
                w, n = divmod(p, 4)
                word = words[b][w]
                s = pixel_status(word, n)
                x = (word >> (16 * n)) & 0xFFFF
                if (b, w) in uncorr_words:
                    s |= 2
                    x = None
                stat[k] |= s
                xs.append(x)
                pix.append(1)
            feed[start + FEED_OUT_LAT] = dict(
                band=b, first=int(b == 0), last=int(b == build.det_bands - 1),
                x=xs, mu=mu_of(b), mu_ok=int(b != bad_band), pix=pix,
                stat=list(stat))
    return feed, reads, mu_reads


# ============================================================================
# Harness
# ============================================================================
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build(int(dut.PIXELS.value), int(dut.DET_BANDS.value),
                           int(dut.LANES.value))
        self.cycle = 0
        self.errors = []
        self.rng = random.Random(cocotb.RANDOM_SEED ^ (self.build.pixels << 8)
                                 ^ (self.build.det_bands << 4) ^ self.build.lanes)
        self.writes = []
        self.acc = None
        self.window = None
        self.lines = 0
        self.beats = 0
        dut._log.info("PIXELS %d D %d LANES %d: WPB %d SC %d SLOTS %d",
                      self.build.pixels, self.build.det_bands, self.build.lanes,
                      self.build.wpb, self.build.sc, self.build.slots)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        self.idle_inputs()
        dut.i_bad_band.value = NO_BAD_BAND
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    def idle_inputs(self):
        dut = self.dut
        dut.i_tp_wr.value = 0
        dut.i_tp_wr_bank.value = 0
        dut.i_tp_wr_addr.value = 0
        dut.i_tp_wr_data.value = 0
        dut.i_line_acc.value = 0
        dut.i_line_bank.value = 0

    def queue_line(self, bank, words):
        band_words = self.build.pixels // 4
        for b, band in enumerate(words):
            for w, word in enumerate(band):
                self.writes.append((bank, b * band_words + w, word))

    async def step(self):
        """Drive one cycle, then check what the design showed in it."""
        dut = self.dut
        self.idle_inputs()
        if self.writes:
            bank, addr, word = self.writes.pop(0)
            dut.i_tp_wr.value = 1
            dut.i_tp_wr_bank.value = bank
            dut.i_tp_wr_addr.value = addr
            dut.i_tp_wr_data.value = word
        if self.acc is not None and self.acc[0] == self.cycle:
            dut.i_line_acc.value = 1
            dut.i_line_bank.value = self.acc[1]
        await RisingEdge(dut.i_clk)
        self.check()
        self.cycle += 1

    def check(self):
        dut = self.dut
        build = self.build
        rel = None
        feed, reads, mu_reads = {}, {}, {}
        read_bank = None
        if self.window is not None:
            start, read_bank, feed, reads, mu_reads = self.window
            rel = self.cycle - start

        line_start = int(dut.o_line_start.value)
        if line_start != int(rel == 0):
            self.error(f"line_start {line_start}, schedule cycle {rel}")

        # Mean reads
        mu_rd = int(dut.o_mu_rd.value)
        want = mu_reads.get(rel)
        if mu_rd != int(want is not None):
            self.error(f"mu_rd {mu_rd}, expected {want is not None} at {rel}")
        elif mu_rd and int(dut.o_mu_addr.value) != want:
            self.error(f"mu_addr {int(dut.o_mu_addr.value)}, expected {want}")

        # Bank reads
        for bank, ram in ((0, dut.u_transposer.u_bank0),
                          (1, dut.u_transposer.u_bank1)):
            rd = int(ram.i_req.value) and not int(ram.i_we.value)
            want = reads.get(rel) if bank == read_bank else None
            if rd != (want is not None):
                self.error(f"bank {bank} read {rd}, expected {want} at {rel}")
            elif rd and int(ram.i_addr.value) != want:
                self.error(f"bank {bank} addr {int(ram.i_addr.value)}, "
                           f"expected {want} at {rel}")

        # Feed
        valid = int(dut.o_feed_valid.value)
        want = feed.get(rel)
        if valid != int(want is not None):
            self.error(f"feed_valid {valid} at schedule cycle {rel}")
            return
        if not valid:
            return
        got_x = int(dut.o_feed_x.value)
        got_stat = int(dut.o_feed_stat.value)
        got_pix = int(dut.o_feed_pix.value)
        fields = dict(band=int(dut.o_feed_band.value),
                      first=int(dut.o_feed_first.value),
                      last=int(dut.o_feed_last.value),
                      mu=int(dut.o_feed_mu.value),
                      mu_ok=int(dut.o_feed_mu_ok.value))
        for name, value in fields.items():
            if value != want[name]:
                self.error(f"{name} {value:#x}, expected {want[name]:#x} "
                           f"at {rel}")
        for k in range(build.lanes):
            x = (got_x >> (16 * k)) & 0xFFFF
            if want["x"][k] is not None and x != want["x"][k]:
                self.error(f"lane {k} band {want['band']} x {x:#06x}, "
                           f"expected {want['x'][k]:#06x} at {rel}")
            if ((got_pix >> k) & 1) != want["pix"][k]:
                self.error(f"lane {k} pix at {rel}")
            if want["last"]:
                stat = (got_stat >> (3 * k)) & 7
                if stat != want["stat"][k]:
                    self.error(f"lane {k} stat {stat:#x}, expected "
                               f"{want['stat'][k]:#x} at {rel}")

    async def run_line(self, bank, words, bad_band=NO_BAD_BAND,
                       uncorr_words=frozenset(), during=None):
        """Accept a line in bank and check its whole schedule."""
        open_cycles = 0
        while self.writes or open_cycles < ACC_LAT + 1:
            await self.step()
            open_cycles = open_cycles + 1 if int(self.dut.o_gap_ok.value) else 0
        self.dut.i_bad_band.value = bad_band
        acc = self.cycle
        self.acc = (acc, bank)
        feed, reads, mu_reads = expected_line(self.build, words, bad_band,
                                              uncorr_words)
        self.window = (acc + START_AFTER_ACC, bank, feed, reads, mu_reads)
        if during is not None:
            self.queue_line(*during)
        for _ in range(START_AFTER_ACC + 1 + self.build.sched_cycles + 4):
            await self.step()
        self.window = None
        self.acc = None
        self.lines += 1
        self.beats += len(feed)


def find_storage(ram):
    """The behavioural storage array below a RAM wrapper."""
    try:
        return ram.u_ram.mem
    except AttributeError:
        pass
    pending = [ram]
    while pending:
        handle = pending.pop(0)
        for child in handle:
            name = child._name.split(".")[-1]
            if name == "mem":
                return child
            if not name.startswith(("i_", "o_")):
                try:
                    iter(child)
                    pending.append(child)
                except TypeError:
                    pass
    raise AttributeError("no storage array below the RAM wrapper")


def flip(mem, addr, bits):
    word = int(mem[addr].value)
    for bit in bits:
        word ^= 1 << bit
    mem[addr].value = word


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def feed_double_buffer(dut):
    """Three accepted lines, a dropped line, single-bit flips in the storage."""
    bench = Bench(dut)
    rng = bench.rng
    build = bench.build
    await bench.start()

    line_a = random_line(rng, build)
    line_b = random_line(rng, build)
    line_c = random_line(rng, build)

    # Line A in bank 0, with a corrected upset in a few words
    bench.queue_line(0, line_a)
    while bench.writes:
        await bench.step()
    # The bank takes a write one cycle after ingest presents it
    for _ in range(2):
        await bench.step()
    mem0 = find_storage(dut.u_transposer.u_bank0)
    words = build.det_bands * build.pixels // 4
    for addr in rng.sample(range(words), min(4, words)):
        flip(mem0, addr, [rng.randrange(TP_W)])

    # A is fed while the dropped line B fills bank 1
    await bench.run_line(0, line_a, bad_band=rng.randrange(build.det_bands),
                         during=(1, line_b))
    # C in bank 1
    bench.queue_line(1, line_c)
    await bench.run_line(1, line_c)
    # Bank 0 again, untouched by B and C
    await bench.run_line(0, line_a)

    dut._log.info("%d lines, %d feed beats checked", bench.lines, bench.beats)
    assert not bench.errors, f"{len(bench.errors)} mismatches"


@cocotb.test()
async def feed_uncorrectable(dut):
    """A double-bit upset marks every pixel of the word uncorrectable."""
    bench = Bench(dut)
    rng = bench.rng
    build = bench.build
    await bench.start()

    line = random_line(rng, build)
    bench.queue_line(1, line)
    while bench.writes:
        await bench.step()
    # The bank takes a write one cycle after ingest presents it
    for _ in range(2):
        await bench.step()
    mem1 = find_storage(dut.u_transposer.u_bank1)
    band = rng.randrange(build.det_bands)
    word = rng.randrange(build.pixels // 4)
    # Sample bits only, so the stored status stays exact
    flip(mem1, band * build.pixels // 4 + word, rng.sample(range(SAT_LSB), 2))

    seen_dbl = 0

    async def watch():
        nonlocal seen_dbl
        while True:
            await RisingEdge(dut.i_clk)
            seen_dbl += (int(dut.o_evt_dbl.value) >> 1) & int(dut.o_evt_valid.value) >> 1

    cocotb.start_soon(watch())
    await bench.run_line(1, line, uncorr_words=frozenset({(band, word)}))

    dut._log.info("%d lines, %d feed beats checked", bench.lines, bench.beats)
    assert not bench.errors, f"{len(bench.errors)} mismatches"
    assert seen_dbl >= 1, "no uncorrectable event from bank 1"


# ============================================================================
# Upsets in the bank port copies
# ============================================================================
@cocotb.test()
async def feed_port_copy_upsets(dut):
    """One flipped copy of a bank port register every second cycle changes no feed beat."""
    bench = Bench(dut)
    rng = bench.rng
    build = bench.build
    await bench.start()
    upsets = CopyUpsets(dut, rng, [dut.u_transposer.u_port_reg])
    cocotb.start_soon(upsets.run())

    line_a = random_line(rng, build)
    line_b = random_line(rng, build)
    bench.queue_line(0, line_a)
    await bench.run_line(0, line_a, during=(1, line_b))
    await bench.run_line(1, line_b, during=(0, line_a))
    await bench.run_line(0, line_a)
    while upsets.flips < len(upsets.targets):
        await bench.run_line(1, line_b)
    upsets.running = False

    dut._log.info("%d lines, %d feed beats checked, %d flips over %d bits of the copies",
                  bench.lines, bench.beats, upsets.flips, len(upsets.targets))
    assert not bench.errors, f"{len(bench.errors)} mismatches"
