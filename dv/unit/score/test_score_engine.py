# ============================================================================
# test_score_engine.py : score engine against the reference model
# ============================================================================
"""The bench plays the sequencer's schedule, the transposer feed and the
coefficient bank (read data two cycles after each request). Every cycle it
checks the W and constant reads and the d_valid pattern, and at each d it
checks d, the status, no_stats, the pixel-exists bit, the x vector and the
matched-filter values, mask and exponents against the model.
"""

import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import score_model as sm

MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1


# ============================================================================
# Build and schedule
# ============================================================================
class Build:
    def __init__(self, dut):
        self.pixels = self._param(dut, "PIXELS")
        self.bands = self._param(dut, "DET_BANDS")
        self.lanes = self._param(dut, "LANES")
        self.targets = self._param(dut, "TARGETS")
        self.target_slots = max(self.targets, 1)
        self.mu_w = sm.mu_data_w(self.targets)
        self.const_cyc = sm.const_cycle(self.bands, self.lanes)
        self.slots = sm.ceil_div(self.pixels, self.lanes)
        self.w_words = sm.w_words(self.bands)
        self.wpb = sm.words_per_band(self.lanes)
        self.sc = sm.slot_cycles(self.bands, self.lanes)
        self.sched = sm.sched_cycles(self.pixels, self.bands, self.lanes)
        self.d_cycle = sm.lane_d_cycle(self.bands)

    @staticmethod
    def _param(dut, name):
        env = os.environ.get(f"SCORE_{name}")
        try:
            value = int(getattr(dut, name).value)
        except (AttributeError, TypeError, ValueError):
            value = None
        if env is not None:
            assert value is None or value == int(env), f"{name} mismatch"
            return int(env)
        assert value is not None, f"{name} unknown"
        return value


def sched_word(run, line_start, slot_start, slot, cyc):
    return (run << 24) | (line_start << 23) | (slot_start << 22) | (slot << 10) | cyc


SEG_FIELDS = [("segmented", 1), ("last_seg", 3), ("feed_seg", 3), ("score_seg", 3),
              ("scat_seg", 3), ("feed_mask", 8), ("score_mask", 8),
    ("scat_first", 1), ("scat_last", 1), ("scat_odd", 1),
              ("run_start", 1), ("run_seg", 3), ("seg_restart", 8), ("filled", 8)]


def seg_word(fields):
    word = 0
    for name, width in SEG_FIELDS:
        word = (word << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return word


def seg_slots(slots, segments, seg):
    return slots // segments + int(seg < slots % segments)


# ============================================================================
# Stimulus
# ============================================================================
class Line:
    """One line: coefficients, mean, pixels and injected bank faults.

    With w_exp "aim" the exponent in -40..10 that leaves the most pixels
    between zero and saturation is taken.
    """

    def __init__(self, build, rng, w_exp="aim", w_bits=None, x_kind="mixed",
                 w_bad=(), mu_bad=(), w_rows=None, mu=None, x_fixed=None,
                 coefs=None, consts=None, const_bad=(), invalid=False):
        self.build = build
        bands = build.bands
        bits = rng.choice([24, 24, 20, 16, 12, 8, 3]) if w_bits is None else w_bits
        if w_rows is None:
            w_rows = [[self._mant(rng, bits) for _ in range(i + 1)] for i in range(bands)]
        self.w_rows = w_rows
        self.words = sm.pack_triangle(self.w_rows)
        self.mu = [self._mu(rng) for _ in range(bands)] if mu is None else mu
        self.w_bad = set(w_bad)
        self.mu_bad = set(mu_bad)
        self.x = []
        self.stat = []
        for p in range(build.slots * build.lanes):
            if x_fixed is not None and p in x_fixed:
                self.x.append(list(x_fixed[p]))
            else:
                kind = rng.choice(["equal", "tiny", "huge", "random", "near"]) \
                    if x_kind == "mixed" else x_kind
                self.x.append([self._x(rng, kind, self.mu[b]) for b in range(bands)])
            self.stat.append(rng.randrange(8))
        self.parts = [sm.transform(self.x[p], self.mu, self.w_rows)
                      for p in range(build.pixels)]
        if w_exp == "aim":
            w_exp = max(range(-40, 11), key=self._mid_count)
        elif w_exp is None:
            w_exp = rng.randint(-40, 10)
        self.w_exp = w_exp
        self.invalid = invalid
        self.const_bad = set(const_bad)
        self._filter(rng, coefs, consts)

    def _filter(self, rng, coefs, consts):
        """Coefficients, constants, target mask and exponents of the half.
        A build without targets draws nothing, so its stimulus is unchanged."""
        targets = self.build.targets
        bands = self.build.bands
        if coefs is None:
            coefs = [[self._mant(rng, 24) for _ in range(bands)] for _ in range(targets)]
        self.coefs = coefs
        if consts is None:
            consts = [self._const(rng, k) for k in range(targets)]
        self.consts = consts
        self.mf_mask = 0
        self.mf_ev = []
        if targets:
            full = (1 << targets) - 1
            self.mf_mask = full if rng.random() < 0.4 else rng.randrange(1 << targets)
            self.mf_ev = [rng.randint(sm.EV_MIN, sm.EV_MAX) for _ in range(targets)]

    def _const(self, rng, k):
        """c_k as a run forms it, or any value of the legal range."""
        pick = rng.random()
        if pick < 0.4:
            return sum(v * m for v, m in zip(self.coefs[k], self.mu))
        if pick < 0.5:
            return rng.choice([sm.CONST_MAX, -sm.CONST_MAX, 0])
        return rng.randint(-sm.CONST_MAX, sm.CONST_MAX)

    def _mid_count(self, w_exp):
        return sum(0 < sm.norm(shift, rows, w_exp) < sm.D_MAX for shift, rows in self.parts)

    @staticmethod
    def _mant(rng, bits):
        pick = rng.random()
        if pick < 0.03:
            return sm.WM_MIN
        if pick < 0.06:
            return sm.WM_MAX
        if pick < 0.10:
            return 0
        return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)

    @staticmethod
    def _mu(rng):
        pick = rng.random()
        if pick < 0.2:
            return rng.randrange(1 << 16) << 16
        if pick < 0.3:
            return rng.choice([0, (1 << 32) - 1])
        return rng.randrange(1 << 32)

    @staticmethod
    def _x(rng, kind, mu):
        base = mu >> 16
        if kind == "equal":
            return base
        if kind == "tiny":
            return min(0xFFFF, max(0, base + rng.randint(-1, 1)))
        if kind == "near":
            return min(0xFFFF, max(0, base + rng.randint(-300, 300)))
        if kind == "huge":
            return rng.choice([0, 0xFFFF, 0x8000, 0xFFFE])
        return rng.randrange(1 << 16)

    # Bank and feed as the bench plays them, one bank for the whole line
    exp_noise = False

    def seg_fields(self, rng, q):
        return 0

    def w_read(self, q, addr):
        ok = int((q, addr) not in self.w_bad and not self.invalid)
        data = self.words[addr] if addr < len(self.words) else 0
        return data, ok, None

    def mu_read(self, q, band):
        return self.mu[band], int((q, band) not in self.mu_bad and not self.invalid)

    def mu_word(self, q, band):
        return sm.mu_word(self.mu[band], [c[band] for c in self.coefs])

    def const_read(self, q, k):
        return self.consts[k], int((q, k) not in self.const_bad and not self.invalid)

    def half(self, q):
        """Target mask and exponents returned with the W words of slot q."""
        return self.mf_mask, self.mf_ev

    def pixel_exists(self, p):
        return p < self.build.pixels

    def slot_bad(self, q):
        """Pixel-slot q used a bad W word (read in slot q+1) or a bad mu."""
        if self.invalid or any(b[0] == q for b in self.mu_bad):
            return True
        return any(w[0] == q + 1 for w in self.w_bad)

    def filter_bad(self, q):
        """Pixel slot q read a bad mu or constant word."""
        return (self.invalid or any(b[0] == q for b in self.mu_bad)
                or any(c[0] == q for c in self.const_bad))

    def expected_filter(self, p):
        q = p // self.build.lanes
        return filter_expect(self, self, p, self.filter_bad(q))

    def expected(self, p):
        q = p // self.build.lanes
        exists = self.pixel_exists(p)
        bad = self.slot_bad(q)
        if exists and not bad:
            d = sm.norm(*self.parts[p], self.w_exp)
        else:
            d = 0
        return d, self.stat[p], int(bad), int(exists), self.x[p]


class SegLine:
    """One line cut into segments of contiguous slots, each with its own W,
    mu and exponent, read from a bank that plays per-segment halves.

    Bad reads are (slot, word) for W and (slot, band) for mu. A bad word
    turns its segment's half invalid from the cycle of the read on, so every
    later read of that segment in the line comes back not ok.
    """

    exp_noise = True

    def __init__(self, build, rng, segments, exps=None, w_bad=(), mu_bad=(),
                 const_bad=(), invalid_segs=()):
        self.build = build
        b = build
        self.segments = segments
        self.owner = []
        for g in range(segments):
            self.owner += [g] * seg_slots(b.slots, segments, g)
        self.coef = [Line(build, rng, w_exp=0) for _ in range(segments)]
        base = self.coef[0]
        self.x = base.x
        self.stat = base.stat
        self.parts = [sm.transform(self.x[p], self.coef[self.owner[p // b.lanes]].mu,
                                   self.coef[self.owner[p // b.lanes]].w_rows)
                      for p in range(b.pixels)]
        if exps is None:
            exps = self._aim(rng)
        self.exps = exps
        self.w_bad = set(w_bad)
        self.mu_bad = set(mu_bad)
        # Line cycle of every read, with its segment
        self.invalid_from = {}
        for q, w in self.w_bad:
            self._invalidate(self.owner[q - 1], self.w_cycle(q, w))
        for q, band in self.mu_bad:
            self._invalidate(self.owner[q], self.mu_cycle(q, band))
        for q, k in const_bad:
            self._invalidate(self.owner[q], self.const_cycle(q, k))
        for seg in invalid_segs:
            self._invalidate(seg, -1)

    def _aim(self, rng):
        """Exponents that leave most d of each segment unsaturated, made
        different from the neighbour's so a boundary shows."""
        exps = []
        for g in range(self.segments):
            pixels = [p for p in range(self.build.pixels)
                      if self.owner[p // self.build.lanes] == g]

            def mid(e, pixels=pixels):
                return sum(0 < sm.norm(*self.parts[p], e) < sm.D_MAX for p in pixels)
            best = max(range(-40, 11), key=mid)
            if exps and best == exps[-1]:
                best += rng.choice([-3, -2, 2])
            exps.append(best)
        return exps

    def _invalidate(self, seg, cycle):
        self.invalid_from[seg] = min(cycle, self.invalid_from.get(seg, cycle))

    def w_cycle(self, q, w):
        return q * self.build.sc + w

    def mu_cycle(self, q, band):
        return q * self.build.sc + band * self.build.wpb

    def const_cycle(self, q, k):
        return q * self.build.sc + self.build.const_cyc + k

    def _ok(self, seg, cycle):
        return int(cycle < self.invalid_from.get(seg, cycle + 1))

    def seg_fields(self, rng, q):
        b = self.build
        fields = {name: rng.getrandbits(width) for name, width in SEG_FIELDS}
        fields["segmented"] = 1
        fields["last_seg"] = self.segments - 1
        if q < b.slots:
            fields["feed_seg"] = self.owner[q]
        if 1 <= q <= b.slots:
            fields["score_seg"] = self.owner[q - 1]
        if 2 <= q < b.slots + 2:
            fields["scat_seg"] = self.owner[q - 2]
        return seg_word(fields)

    def w_read(self, q, addr):
        seg = self.owner[q - 1]
        words = self.coef[seg].words
        data = words[addr] if addr < len(words) else 0
        return data, self._ok(seg, self.w_cycle(q, addr)), self.exps[seg]

    def mu_read(self, q, band):
        seg = self.owner[q]
        return self.coef[seg].mu[band], self._ok(seg, self.mu_cycle(q, band))

    def mu_word(self, q, band):
        return self.coef[self.owner[q]].mu_word(q, band)

    def const_read(self, q, k):
        seg = self.owner[q]
        return self.coef[seg].consts[k], self._ok(seg, self.const_cycle(q, k))

    def half(self, q):
        return self.coef[self.owner[q - 1]].half(q)

    def filter_bad(self, q):
        """Pixel slot q reads its mu and constant words in slot q."""
        b = self.build
        seg = self.owner[q]
        cycles = [self.mu_cycle(q, band) for band in range(b.bands)]
        cycles += [self.const_cycle(q, k) for k in range(b.targets)]
        return not all(self._ok(seg, c) for c in cycles)

    def expected_filter(self, p):
        q = p // self.build.lanes
        return filter_expect(self, self.coef[self.owner[q]], p, self.filter_bad(q))

    def pixel_exists(self, p):
        return p < self.build.pixels

    def slot_bad(self, q):
        """Pixel slot q uses W reads of slot q + 1 and mu reads of slot q,
        all of its own segment. It keeps its statistics only when every one
        of them comes before the segment's half turned invalid."""
        b = self.build
        seg = self.owner[q]
        cycles = [self.w_cycle(q + 1, w) for w in range(b.w_words)]
        cycles += [self.mu_cycle(q, band) for band in range(b.bands)]
        return not all(self._ok(seg, c) for c in cycles)

    def expected(self, p):
        q = p // self.build.lanes
        exists = self.pixel_exists(p)
        bad = self.slot_bad(q)
        if exists and not bad:
            d = sm.norm(*self.parts[p], self.exps[self.owner[q]])
        else:
            d = 0
        return d, self.stat[p], int(bad), int(exists), self.x[p]


def filter_expect(line, coef, p, bad):
    """F_k, target mask and exponents of pixel p. A pixel that read a bad
    mu or constant word, or does not exist, gives F = 0 and no target."""
    if bad or not line.pixel_exists(p):
        values = [0] * len(coef.consts)
        mask = 0
    else:
        values = [sm.filter_value(line.x[p], coef.coefs[k], coef.consts[k])
                  for k in range(len(coef.consts))]
        mask = coef.mf_mask
    return values, mask, coef.mf_ev


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.build = Build(dut)
        self.rng = random.Random(seed)
        # Noise on the filter inputs has a stream of its own
        self.noise = random.Random(seed ^ 0x6D66)
        self.errors = []
        self.checked = 0
        self.saturated = 0
        self.zero = 0
        self.mid = 0
        self.mf_checked = 0
        self.mf_valid = 0
        self.mf_cleared = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_sched.value = 0
        dut.i_w_rdata.value = 0
        dut.i_w_ok.value = 0
        dut.i_w_exp.value = 0
        dut.i_seg.value = 0
        dut.i_const_rdata.value = 0
        dut.i_const_ok.value = 0
        dut.i_mf_mask.value = 0
        dut.i_mf_ev.value = 0
        self._feed_idle()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def _feed_idle(self):
        dut = self.dut
        lanes = self.build.lanes
        dut.i_feed_valid.value = 0
        dut.i_feed_band.value = self.rng.randrange(64)
        dut.i_feed_first.value = self.rng.randrange(2)
        dut.i_feed_last.value = self.rng.randrange(2)
        dut.i_feed_x.value = self.rng.randrange(1 << (16 * lanes))
        dut.i_feed_mu.value = self.rng.randrange(1 << self.build.mu_w)
        dut.i_feed_mu_ok.value = self.rng.randrange(2)
        dut.i_feed_stat.value = self.rng.randrange(1 << (3 * lanes))
        dut.i_feed_pix.value = self.rng.randrange(1 << lanes)

    def _plan(self, lines, gap):
        """Per-cycle schedule, feed beats, reads and expected outputs."""
        b = self.build
        sched = []
        feed = {}
        reads = {}
        creads = {}
        expect = {}
        origin = 0
        for line in lines:
            for c in range(b.sched):
                q, cyc = divmod(c, b.sc)
                sched.append((sched_word(1, int(c == 0), int(cyc == 0), q, cyc), line))
            for q in range(b.slots):
                for band in range(b.bands):
                    feed[origin + q * b.sc + band * b.wpb + sm.FEED_OUT_LAT] = (line, q, band)
            for q in range(1, b.slots + 1):
                for w in range(b.w_words):
                    reads[origin + q * b.sc + w] = (line, q, w)
            for q in range(b.slots):
                for k in range(b.targets):
                    creads[origin + q * b.sc + b.const_cyc + k] = (line, q, k)
            for q in range(2, b.slots + 2):
                for k in range(b.lanes):
                    cycle = origin + q * b.sc + sm.LANE_BASE + k + b.d_cycle
                    expect.setdefault(cycle, {})[k] = (line, (q - 2) * b.lanes + k)
            for _ in range(gap):
                sched.append((0, None))
            origin += b.sched + gap
        for _ in range(b.sc + b.d_cycle + 16):
            sched.append((0, None))
        return sched, feed, reads, creads, expect

    def _drive_feed(self, line, q, band):
        b = self.build
        dut = self.dut
        lanes = b.lanes
        last = band == b.bands - 1
        x_word = 0
        stat_word = 0
        pix_word = 0
        for n in range(lanes):
            p = q * lanes + n
            x_word |= line.x[p][band] << (16 * n)
            stat_word |= line.stat[p] << (3 * n)
            pix_word |= int(line.pixel_exists(p)) << n
        if not last:
            # status and pixel bits only count with the last band
            stat_word = self.rng.randrange(1 << (3 * lanes))
            pix_word = self.rng.randrange(1 << lanes)
        dut.i_feed_valid.value = 1
        dut.i_feed_band.value = band
        dut.i_feed_first.value = int(band == 0)
        dut.i_feed_last.value = int(last)
        dut.i_feed_x.value = x_word
        _, mu_ok = line.mu_read(q, band)
        dut.i_feed_mu.value = line.mu_word(q, band)
        dut.i_feed_mu_ok.value = mu_ok
        dut.i_feed_stat.value = stat_word
        dut.i_feed_pix.value = pix_word

    def _error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    def _check_outputs(self, cycle, valid, expect):
        b = self.build
        dut = self.dut
        want = expect.get(cycle, {})
        want_mask = sum(1 << k for k in want)
        if valid != want_mask:
            self._error(f"cycle {cycle}: d_valid {valid:#x}, expected {want_mask:#x}")
            return
        if not want:
            return
        d_all = int(dut.o_lane_d.value)
        stat_all = int(dut.o_lane_stat.value)
        ns_all = int(dut.o_lane_no_stats.value)
        pix_all = int(dut.o_lane_pix.value)
        x_bits = str(dut.o_lane_x.value)
        width = len(x_bits)
        for k, (line, p) in want.items():
            d_want, stat_want, ns_want, pix_want, x_want = line.expected(p)
            got = (d_all >> (48 * k)) & MASK48
            stat = (stat_all >> (3 * k)) & 7
            ns = (ns_all >> k) & 1
            pix = (pix_all >> k) & 1
            tag = f"cycle {cycle} lane {k} pixel {p}"
            if pix != pix_want:
                self._error(f"{tag}: pix {pix}, expected {pix_want}")
            if got != d_want:
                self._error(f"{tag}: d {got:#x}, expected {d_want:#x}")
            self._check_filter(tag, k, line, p)
            if not pix_want:
                continue
            if stat != stat_want:
                self._error(f"{tag}: stat {stat}, expected {stat_want}")
            if ns != ns_want:
                self._error(f"{tag}: no_stats {ns}, expected {ns_want}")
            for band in range(b.bands):
                lsb = (k * b.bands + band) * 16
                field = x_bits[width - lsb - 16:width - lsb]
                if field != format(x_want[band], "016b"):
                    self._error(f"{tag}: x[{band}] {field}, expected {x_want[band]:#06x}")
                    break
            self.checked += 1
            self.saturated += int(d_want == sm.D_MAX)
            self.zero += int(d_want == 0)
            self.mid += int(0 < d_want < sm.D_MAX)

    def _check_filter(self, tag, lane, line, p):
        """F_k, mask and exponents of the pixel, all zero without targets."""
        b = self.build
        dut = self.dut
        slots = b.target_slots
        f_bits = str(dut.o_lane_mf_f.value)
        mask_bits = str(dut.o_lane_mf_mask.value)
        ev_bits = str(dut.o_lane_mf_ev.value)
        if b.targets:
            values, mask, evs = line.expected_filter(p)
        else:
            values, mask, evs = [0], 0, [0]

        def field(bits, index, width):
            lsb = (lane * slots + index) * width
            return bits[len(bits) - lsb - width:len(bits) - lsb]

        for k in range(slots):
            got = field(f_bits, k, sm.MF_F_W)
            if got != format(values[k] & MASK64, "064b"):
                self._error(f"{tag}: F[{k}] {got}, expected {values[k] & MASK64:#018x}")
            got = field(mask_bits, k, 1)
            if got != str((mask >> k) & 1):
                self._error(f"{tag}: mask[{k}] {got}, expected {(mask >> k) & 1}")
            got = field(ev_bits, k, sm.EV_W)
            if got != format(evs[k] & 0xFF, "08b"):
                self._error(f"{tag}: ev[{k}] {got}, expected {evs[k] & 0xFF:#04x}")
        self.mf_checked += 1
        self.mf_valid += bin(mask).count("1")
        self.mf_cleared += int(b.targets > 0 and mask == 0)

    def _drive_half(self, half):
        dut = self.dut
        b = self.build
        if half is None:
            dut.i_mf_mask.value = self.noise.randrange(1 << b.target_slots)
            dut.i_mf_ev.value = self.noise.randrange(1 << (8 * b.target_slots))
            return
        mask, evs = half
        dut.i_mf_mask.value = mask
        dut.i_mf_ev.value = sum((e & 0xFF) << (8 * k) for k, e in enumerate(evs))

    def _const_cycle(self, cycle, creads, creturns):
        """Constant reads against the plan, and their returns."""
        b = self.build
        dut = self.dut
        ret = creturns.pop(cycle, None)
        if ret is not None:
            dut.i_const_rdata.value = ret[0] & MASK64
            dut.i_const_ok.value = ret[1]
        elif b.targets:
            dut.i_const_rdata.value = self.noise.randrange(1 << 64)
            dut.i_const_ok.value = self.noise.randrange(2)
        rd = int(dut.o_const_rd.value)
        planned = creads.get(cycle)
        if rd != int(planned is not None):
            self._error(f"cycle {cycle}: const_rd {rd}, expected {int(planned is not None)}")
        if rd and planned is not None:
            c_line, q, k = planned
            addr = int(dut.o_const_addr.value)
            if addr != b.bands + k:
                self._error(f"cycle {cycle}: const_addr {addr}, expected {b.bands + k}")
            value, ok = c_line.const_read(q, k)
            if not ok:
                value = self.noise.randrange(1 << 64)
            creturns[cycle + sm.EDAC_RD_LAT] = (value, ok)

    async def run(self, lines, gap=3):
        b = self.build
        dut = self.dut
        sched, feed, reads, creads, expect = self._plan(lines, gap)
        returns = {}
        creturns = {}
        exp_line = None
        seg_slot = None
        for cycle, (word, line) in enumerate(sched):
            await FallingEdge(dut.i_clk)
            dut.i_sched.value = word
            if line is not None and line is not exp_line and not line.exp_noise:
                dut.i_w_exp.value = line.w_exp & 0xFF
                exp_line = line
            if line is not None and line.exp_noise:
                dut.i_w_exp.value = self.rng.randrange(256)
            slot = (word >> 10) & 0xFFF if line is not None else None
            if (line, slot) != seg_slot:
                dut.i_seg.value = line.seg_fields(self.rng, slot) if line is not None else 0
                seg_slot = (line, slot)
            beat = feed.get(cycle)
            if beat is not None:
                self._drive_feed(*beat)
            elif cycle - 1 in feed:
                self._feed_idle()
            ret = returns.pop(cycle, None)
            self._drive_half(ret[3] if ret is not None else None)
            if ret is not None:
                dut.i_w_rdata.value = ret[0]
                dut.i_w_ok.value = ret[1]
                if ret[2] is not None:
                    dut.i_w_exp.value = ret[2] & 0xFF
            else:
                dut.i_w_rdata.value = self.rng.randrange(1 << 96)
                dut.i_w_ok.value = self.rng.randrange(2)
            rd = int(dut.o_w_rd.value)
            planned = reads.get(cycle)
            if rd != int(planned is not None):
                self._error(f"cycle {cycle}: w_rd {rd}, expected {int(planned is not None)}")
            if rd:
                addr = int(dut.o_w_addr.value)
                if planned is not None:
                    r_line, q, w = planned
                    if addr != w:
                        self._error(f"cycle {cycle}: w_addr {addr}, expected {w}")
                    data, ok, exp = r_line.w_read(q, addr)
                    if not ok:
                        data = self.rng.randrange(1 << 96)
                    returns[cycle + sm.EDAC_RD_LAT] = (data, ok, exp, r_line.half(q))
            self._const_cycle(cycle, creads, creturns)
            self._check_outputs(cycle, int(dut.o_lane_d_valid.value), expect)

    def finish(self, min_checked):
        self.dut._log.info(f"{self.checked} pixels checked, {self.saturated} saturated, "
                           f"{self.zero} zero, {self.mid} between")
        self.dut._log.info(f"filter: {self.build.targets} targets, {self.mf_checked} pixels, "
                           f"{self.mf_valid} valid targets, {self.mf_cleared} pixels cleared")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        assert self.checked >= min_checked, f"only {self.checked} pixels checked"


def seed_of(name):
    return zlib.crc32(f"{name}:{os.environ.get('COCOTB_RANDOM_SEED', '1')}".encode())


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_random_lines(dut):
    """Random W, mu and x, three lines back to back."""
    bench = Bench(dut, seed_of("random"))
    await bench.reset()
    lines = [Line(bench.build, bench.rng),
             Line(bench.build, bench.rng, w_exp=None),
             Line(bench.build, bench.rng)]
    await bench.run(lines)
    bench.finish(bench.build.pixels * 3)
    assert bench.mid > bench.build.pixels, "too few d between zero and saturation"


@cocotb.test()
async def test_exponent_range(dut):
    """Bank exponent from -40 to +10 with tiny and huge z."""
    bench = Bench(dut, seed_of("exponent"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    lines = [
        Line(b, rng, w_exp=-40, w_bits=24, x_kind="huge"),
        Line(b, rng, w_exp=-17, x_kind="tiny"),
        Line(b, rng, w_exp=0, w_bits=8, x_kind="near"),
        Line(b, rng, w_exp=10, w_bits=3, x_kind="tiny"),
        Line(b, rng, w_exp=-28, w_bits=20, x_kind="random"),
    ]
    await bench.run(lines, gap=0)
    bench.finish(b.pixels * len(lines))


@cocotb.test()
async def test_corners(dut):
    """Largest accumulator, ym = -2^24 and the largest pixel shift."""
    bench = Bench(dut, seed_of("corners"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    bands = b.bands
    # |acc_i| = (i + 1) * 2^47, so row D-1 at D = 64 has t = 30
    w_min = [[sm.WM_MIN] * (i + 1) for i in range(bands)]
    mu_max = [(1 << 32) - 1] * bands
    # -31 * 1082401 = 1 - 2^25 gives t = 1 and ym = -2^24
    w_diag = [[-31 if j == i else 0 for j in range(i + 1)] for i in range(bands)]
    mu_diag = [100 * 65536 - 1082401] * bands
    lines = [
        Line(b, rng, w_exp=-40, w_rows=w_min, mu=mu_max, x_kind="equal",
             x_fixed={0: [0] * bands, 1: [0xFFFF] * bands}),
        Line(b, rng, w_exp=-10, w_rows=w_diag, mu=mu_diag,
             x_fixed={p: [100] * bands for p in range(0, b.pixels, 3)}),
        Line(b, rng, w_exp=7, w_rows=w_diag, mu=mu_diag,
             x_fixed={p: [100] * bands for p in range(0, b.pixels, 2)}),
    ]
    big = sm.transform([0] * bands, mu_max, w_min)[1][-1]
    assert big[1] == sm.bitlen(bands << 47) - sm.MANT_BITS, big
    low = sm.transform([100] * bands, mu_diag, w_diag)[1][0]
    assert low == (-(1 << 24), 1), low
    await bench.run(lines)
    bench.finish(b.pixels * len(lines))


@cocotb.test()
async def test_bank_errors(dut):
    """One W word and one mu read come back bad, in different slots."""
    bench = Bench(dut, seed_of("errors"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    w_slot = rng.randrange(1, b.slots + 1)
    w_word = rng.randrange(b.w_words)
    mu_slot = rng.randrange(b.slots)
    mu_band = rng.randrange(b.bands)
    lines = [
        Line(b, rng, w_bad=[(w_slot, w_word)], mu_bad=[(mu_slot, mu_band)]),
        Line(b, rng, w_bad=[(b.slots, b.w_words - 1)], mu_bad=[(0, b.bands - 1)]),
        Line(b, rng),
    ]
    await bench.run(lines)
    bench.finish(b.pixels * 3)
    assert bench.zero >= 2 * b.lanes, "bad-bank pixels not seen"


@cocotb.test()
async def test_saturation(dut):
    """Large exponents saturate d at 2^48 - 1."""
    bench = Bench(dut, seed_of("saturation"))
    await bench.reset()
    lines = [
        Line(bench.build, bench.rng, w_exp=10, w_bits=24, x_kind="huge"),
        Line(bench.build, bench.rng, w_exp=-6, w_bits=24, x_kind="random"),
    ]
    await bench.run(lines)
    bench.finish(bench.build.pixels * 2)
    assert bench.saturated > 0, "no saturated d"


# ============================================================================
# Segmented mode
# ============================================================================
def segment_counts(build):
    """Two segments, and up to four where the slots allow, one of them a
    count that leaves the slots unevenly split where possible."""
    counts = [2, min(4, build.slots)]
    if build.slots % 3 and build.slots >= 3:
        counts.append(3)
    return sorted(set(counts))


@cocotb.test()
async def test_segments(dut):
    """Each segment with its own W, mu and exponent, lines back to back.
    The bank exponent is noise outside the return of W word 0 and the words
    after it, so a slot must keep the exponent its reads brought."""
    bench = Bench(dut, seed_of("segments"))
    await bench.reset()
    b = bench.build
    lines = [SegLine(b, bench.rng, count) for count in segment_counts(b)]
    lines.append(SegLine(b, bench.rng, 2, exps=[-40, 10]))
    await bench.run(lines, gap=0)
    bench.finish(b.pixels * len(lines))
    assert bench.mid > b.pixels, "too few d between zero and saturation"


@cocotb.test()
async def test_segment_errors(dut):
    """A bad W or mu word takes the statistics from its own segment only."""
    bench = Bench(dut, seed_of("segment_errors"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    first = [sum(seg_slots(b.slots, 2, g) for g in range(s)) for s in range(2)]
    q1 = first[1]
    lines = []

    # mu word of the first slot of segment 1, band 0: the last slot of
    # segment 0 still reads W in that slot and keeps its statistics
    line = SegLine(b, rng, 2, mu_bad=[(q1, 0)])
    assert not line.slot_bad(q1 - 1) and line.slot_bad(q1)
    assert all(line.slot_bad(q) for q in range(q1, b.slots))
    lines.append(line)

    # last W word read for the last slot of segment 0: segment 1 keeps its
    # statistics although its mu reads run past the finding read
    line = SegLine(b, rng, 2, w_bad=[(q1, b.w_words - 1)])
    assert line.slot_bad(q1 - 1) and not any(line.slot_bad(q) for q in range(q1, b.slots))
    assert not any(line.slot_bad(q) for q in range(q1 - 1))
    lines.append(line)

    # mu word inside a segment: the slot before it, in the same segment,
    # loses its statistics too, while the other segments keep theirs
    count = min(4, b.slots)
    owner = SegLine(b, rng, count).owner
    q = next((s for s in range(1, b.slots) if owner[s] == owner[s - 1]), None)
    if q is not None:
        line = SegLine(b, rng, count, mu_bad=[(q, 0)])
        assert line.slot_bad(q - 1) and line.slot_bad(q)
        assert not any(line.slot_bad(s) for s in range(b.slots) if owner[s] != owner[q])
        lines.append(line)

    # one bad word in every segment, at random
    line = SegLine(b, rng, count)
    w_bad = []
    mu_bad = []
    for g in range(count):
        slots = [s for s in range(b.slots) if line.owner[s] == g]
        if rng.randrange(2):
            w_bad.append((rng.choice(slots) + 1, rng.randrange(b.w_words)))
        else:
            mu_bad.append((rng.choice(slots), rng.randrange(b.bands)))
    lines.append(SegLine(b, rng, count, w_bad=w_bad, mu_bad=mu_bad))

    await bench.run(lines)
    bench.finish(b.pixels * len(lines))
    assert bench.zero >= 2 * b.lanes, "bad-bank pixels not seen"


# ============================================================================
# Matched filter
# ============================================================================
@cocotb.test()
async def test_filter_ranges(dut):
    """Ends of the ranges: vm = -2^23 and 2^23 - 1 with x = 0xFFFF and 0,
    c_k at +-(2^61 - 1) and 0, and the largest |F| of the build. A build
    without targets must read no constant and give zero values and masks."""
    bench = Bench(dut, seed_of("filter_ranges"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    bands = b.bands
    targets = b.targets
    lanes = b.slots * b.lanes
    ones = {p: [0xFFFF] * bands for p in range(lanes) if p % 3 != 2}
    ends = {p: [rng.choice([0, 0xFFFF]) for _ in range(bands)] for p in range(lanes)}
    vm_min = [[sm.WM_MIN] * bands for _ in range(targets)]
    vm_max = [[sm.WM_MAX] * bands for _ in range(targets)]
    vm_mixed = [[[sm.WM_MIN, sm.WM_MAX][(k + j) % 2] for j in range(bands)]
                for k in range(targets)]
    lines = [
        Line(b, rng, x_fixed=ones, coefs=vm_min, consts=[sm.CONST_MAX] * targets),
        Line(b, rng, x_fixed=ones, coefs=vm_max, consts=[-sm.CONST_MAX] * targets),
        Line(b, rng, x_fixed=ends, coefs=vm_mixed,
             consts=[[sm.CONST_MAX, -sm.CONST_MAX, 0][k % 3] for k in range(targets)]),
        Line(b, rng, x_kind="huge"),
    ]
    for line in lines[:3]:
        line.mf_mask = (1 << targets) - 1
    if targets:
        low = sm.filter_value([0xFFFF] * bands, vm_min[0], sm.CONST_MAX)
        high = sm.filter_value([0xFFFF] * bands, vm_max[0], -sm.CONST_MAX)
        assert low == -(bands * (1 << 23) * 0xFFFF << 16) - sm.CONST_MAX, low
        assert high == (bands * sm.WM_MAX * 0xFFFF << 16) + sm.CONST_MAX, high
    await bench.run(lines, gap=0)
    bench.finish(b.pixels * len(lines))
    if targets:
        assert bench.mf_valid >= 3 * b.pixels * targets, "too few valid targets"


@cocotb.test()
async def test_filter_errors(dut):
    """Uncorrectable constant and mu words, an invalid half, and a segment
    whose half is invalid beside one that a bad constant word invalidates."""
    bench = Bench(dut, seed_of("filter_errors"))
    await bench.reset()
    b = bench.build
    rng = bench.rng
    targets = b.targets
    const_bad = []
    if targets:
        const_bad = [(rng.randrange(b.slots), rng.randrange(targets)), (0, targets - 1),
                     (b.slots - 1, 0)]
    lines = [
        Line(b, rng, const_bad=const_bad, mu_bad=[(rng.randrange(b.slots), b.bands - 1)]),
        Line(b, rng, invalid=True),
    ]
    if b.slots >= 2:
        last = seg_slots(b.slots, 2, 0) - 1
        bad = [(last, targets - 1)] if targets else []
        lines.append(SegLine(b, rng, 2, invalid_segs=[1], const_bad=bad))
        lines.append(SegLine(b, rng, 2, invalid_segs=[0]))
    lines.append(Line(b, rng))
    for line in lines:
        if isinstance(line, Line):
            line.mf_mask = (1 << targets) - 1
    await bench.run(lines)
    bench.finish(b.pixels * len(lines))
    if targets:
        assert bench.mf_cleared >= b.pixels + 3 * b.lanes, "too few cleared pixels"
        assert bench.mf_valid > 0, "no valid target"
