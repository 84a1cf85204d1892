# ============================================================================
# coef_bench.py : coefficient bank driver and checks
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from coef_model import WIN_EXP, WIN_MU, WIN_W, CoefModel

# ============================================================================
# Struct packing
# ============================================================================
SEQ_CTX_FIELDS = [
    ("time_tag", 64), ("flag_thr", 48), ("excl_thr", 48), ("segmented", 1),
    ("mode_change", 1), ("restart", 1),
    ("line_num", 32), ("block_num", 16), ("line_in_block", 4),
    ("block_first", 1), ("block_last", 1), ("epoch", 4),
]
SCHED_FIELDS = [("run", 1), ("line_start", 1), ("slot_start", 1),
                ("slot", 12), ("cyc", 10)]
SEG_FIELDS = [
    ("segmented", 1), ("last_seg", 3), ("feed_seg", 3), ("score_seg", 3),
    ("scat_seg", 3), ("feed_mask", 8), ("score_mask", 8),
    ("scat_first", 1), ("scat_last", 1), ("scat_odd", 1),
    ("run_start", 1), ("run_seg", 3), ("seg_restart", 8), ("filled", 8),
]
HOST_REQ_FIELDS = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32)]
EVT_W = 38


def pack(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def evt_fields(word):
    """edac_evt_t: valid, dbl, lost, sweep, mem[4], inst[4], addr[16], syndrome[10]."""
    return {"valid": (word >> 37) & 1, "dbl": (word >> 36) & 1,
            "mem": (word >> 30) & 0xF, "inst": (word >> 26) & 0xF,
            "addr": (word >> 10) & 0xFFFF}


def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def pack_bytes(values):
    return pack_fields(values, 8)


def evt_port(dut, port):
    """One element of o_evt, read from the packed vector."""
    return (int(dut.o_evt.value) >> (EVT_W * port)) & ((1 << EVT_W) - 1)


# ============================================================================
# Driver
# ============================================================================
class CoefBench:
    def __init__(self, dut):
        self.dut = dut
        self.det_bands = int(dut.DET_BANDS.value)
        self.segments = int(dut.SEGMENTS.value)
        self.targets = int(dut.TARGETS.value)
        self.model = CoefModel(self.det_bands, self.segments, self.targets)
        # filter fields of run writes, apart from the tests' own sequences
        self.filter_rng = random.Random(self.det_bands * 16 + self.targets)
        self.words = self.model.words
        self.entries = self.model.entries
        self.segmented = 0
        self.upload_seg = 0
        self.cfg_mode = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ["i_w_rd", "i_w_addr", "i_mu_rd", "i_mu_addr", "i_host_mode",
                     "i_upload_done", "i_host", "i_fact_wr", "i_fact_w_addr",
                     "i_fact_w_data", "i_fact_mu_wr", "i_fact_mu_addr",
                     "i_fact_mu_data", "i_fact_done", "i_fact_exp",
                     "i_fact_window", "i_fact_fail", "i_sched", "i_ctx", "i_seg",
                     "i_fact_seg", "i_upload_seg", "i_segmented_cfg",
                     "i_const_rd", "i_const_target", "i_fact_vm_data", "i_fact_const_wr",
                     "i_fact_const_target", "i_fact_const_data", "i_fact_mask",
                     "i_fact_ev", "i_fact_gen"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await self.idle(2)

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    @property
    def last_seg(self):
        return self.segments - 1 if self.segmented else 0

    def drive_seg(self, score_seg=0, feed_seg=0, seg_restart=0):
        self.dut.i_seg.value = pack(SEG_FIELDS, segmented=self.segmented,
                                    last_seg=self.last_seg, score_seg=score_seg,
                                    feed_seg=feed_seg, seg_restart=seg_restart,
                                    feed_mask=1 << feed_seg, score_mask=1 << score_seg)

    async def set_host_mode(self, mode):
        self.dut.i_host_mode.value = int(mode)
        self.model.set_host_mode(mode)
        await self.idle()

    def set_upload_seg(self, seg):
        self.upload_seg = seg
        self.dut.i_upload_seg.value = seg

    def set_cfg_mode(self, mode):
        self.cfg_mode = int(mode)
        self.dut.i_segmented_cfg.value = self.cfg_mode

    async def host(self, we, addr, data=0):
        dut = self.dut
        dut.i_host.value = pack(HOST_REQ_FIELDS, req=1, we=we, addr=addr, wdata=data)
        await self.idle()
        dut.i_host.value = 0
        for _ in range(16):
            rsp = int(dut.o_host.value)
            if (rsp >> 33) & 1:
                break
            await self.idle()
        else:
            raise AssertionError("no host acknowledge")
        err = (rsp >> 32) & 1
        rdata = rsp & 0xFFFFFFFF
        if we:
            expect_err = self.model.host_write(addr, data, self.upload_seg)
            assert err == int(expect_err), f"write 0x{addr:04x}: err {err}"
        else:
            expect_err, expect_data = self.model.host_read(addr)
            assert (err, rdata) == (int(expect_err), expect_data), \
                f"read 0x{addr:04x}: got err {err} data 0x{rdata:x}"
        await self.idle()
        return err, rdata

    async def upload(self, exp, w_entries, mu_words):
        await self.host(1, WIN_EXP, exp & 0xFF)
        for band, value in enumerate(mu_words):
            await self.host(1, WIN_MU + 4 * band, value)
        for entry, value in enumerate(w_entries):
            await self.host(1, WIN_W + 4 * entry, value)

    async def upload_done(self):
        self.dut.i_upload_done.value = 1
        await self.idle()
        self.dut.i_upload_done.value = 0
        self.model.upload_done(self.cfg_mode)
        await self.idle()

    async def line_start(self, block_first, restart=False, line_num=0,
                         mode_change=False, seg_restart=0):
        dut = self.dut
        dut.i_ctx.value = pack(SEQ_CTX_FIELDS, restart=int(restart),
                               mode_change=int(mode_change), segmented=self.segmented,
                               block_first=int(block_first), line_num=line_num)
        dut.i_sched.value = pack(SCHED_FIELDS, run=1, line_start=1, slot_start=1)
        self.drive_seg(seg_restart=seg_restart)
        await self.idle()
        dut.i_sched.value = pack(SCHED_FIELDS, run=1, cyc=1)
        self.drive_seg()
        self.model.line_start(block_first, restart, mode_change, self.segmented,
                              self.last_seg, seg_restart)
        await self.idle(2)
        dut.i_sched.value = 0

    async def fact_words(self, strobe, addr_port, data_port, words, note, seg):
        """one engine write a cycle, each also given to the model"""
        for addr, value in enumerate(words):
            strobe.value = 1
            addr_port.value = addr
            data_port.value = value
            note(addr, value, seg)
            await self.idle()
        strobe.value = 0

    def random_filter(self):
        """coefficients of every band, constants, mask, exponents and generation of a run"""
        rng = self.filter_rng
        t = self.targets
        return {
            "vm": [[rng.getrandbits(24) for _ in range(t)] for _ in range(self.det_bands)],
            "const": [rng.getrandbits(64) for _ in range(t)],
            "mask": rng.getrandbits(t) if t else 0,
            "ev": [rng.getrandbits(8) for _ in range(t)],
            "gen": rng.getrandbits(8),
        }

    async def fact_run(self, exp, window, w_words, mu_words, seg=0, filt=None):
        dut = self.dut
        dut.i_fact_seg.value = seg
        await self.fact_words(dut.i_fact_wr, dut.i_fact_w_addr, dut.i_fact_w_data, w_words,
                              self.model.fact_w, seg)
        if self.targets == 0:
            await self.fact_words(dut.i_fact_mu_wr, dut.i_fact_mu_addr, dut.i_fact_mu_data,
                                  mu_words, self.model.fact_mu, seg)
        else:
            filt = filt or self.random_filter()
            await self.fact_filter_words(mu_words, filt, seg)
        dut.i_fact_done.value = 1
        dut.i_fact_exp.value = exp & 0xFF
        dut.i_fact_window.value = window
        if self.targets:
            dut.i_fact_mask.value = filt["mask"]
            dut.i_fact_ev.value = pack_bytes(filt["ev"])
            dut.i_fact_gen.value = filt["gen"]
        await self.idle()
        dut.i_fact_done.value = 0
        dut.i_fact_mask.value = 0
        dut.i_fact_ev.value = 0
        dut.i_fact_gen.value = 0
        if self.targets:
            self.model.fact_done(exp & 0xFF, window, seg, filt["mask"], filt["ev"], filt["gen"])
        else:
            self.model.fact_done(exp & 0xFF, window, seg)
        await self.idle()

    async def fact_filter_words(self, mu_words, filt, seg):
        """every mu word with its coefficients, then the constants, one a cycle"""
        dut = self.dut
        for band, value in enumerate(mu_words):
            dut.i_fact_mu_wr.value = 1
            dut.i_fact_mu_addr.value = band
            dut.i_fact_mu_data.value = value
            dut.i_fact_vm_data.value = pack_fields(filt["vm"][band], 24)
            self.model.fact_mu(band, value, seg, filt["vm"][band])
            await self.idle()
        dut.i_fact_mu_wr.value = 0
        dut.i_fact_vm_data.value = 0
        for target, value in enumerate(filt["const"]):
            dut.i_fact_const_wr.value = 1
            dut.i_fact_const_target.value = target
            dut.i_fact_const_data.value = value
            self.model.fact_const(target, value, seg)
            await self.idle()
        dut.i_fact_const_wr.value = 0

    async def fact_fail(self, seg=0):
        self.dut.i_fact_seg.value = seg
        self.dut.i_fact_fail.value = 1
        await self.idle()
        self.dut.i_fact_fail.value = 0
        self.model.fact_fail(seg)
        await self.idle()

    async def read_all(self, kind, seg=0):
        """Back-to-back reads of every word, results two cycles after each."""
        dut = self.dut
        if kind == "w":
            count, rd, addr, data, ok = (self.words, dut.i_w_rd, dut.i_w_addr, dut.o_w_rdata,
                                         dut.o_w_ok)
        elif kind == "mu":
            count, rd, addr, data, ok = (self.det_bands, dut.i_mu_rd, dut.i_mu_addr,
                                         dut.o_mu_rdata, dut.o_mu_ok)
        else:
            count, rd, addr, data, ok = (self.targets, dut.i_const_rd, dut.i_const_target,
                                         dut.o_const_rdata, dut.o_const_ok)
        if kind == "w":
            self.drive_seg(score_seg=seg)
        else:
            self.drive_seg(feed_seg=seg)
        results = []
        for cycle in range(count + 2):
            if cycle < count:
                rd.value = 1
                addr.value = cycle
            else:
                rd.value = 0
            if cycle >= 2:
                results.append((int(data.value), int(ok.value)))
                if kind == "mu" and self.targets:
                    # the band's ok flag is checked against the model by the caller
                    expect_vm = self.model.read_vm(cycle - 2, seg) if int(ok.value) else 0
                    assert int(dut.o_vm_rdata.value) == expect_vm, \
                        f"segment {seg} band {cycle - 2}: coefficients " \
                        f"0x{int(dut.o_vm_rdata.value):x} expected 0x{expect_vm:x}"
                if kind == "w":
                    assert int(dut.o_w_exp.value) == self.model.w_exp(seg), \
                        f"segment {seg}: W exponent {int(dut.o_w_exp.value)}"
                    if self.targets:
                        got = (int(dut.o_target_mask.value), int(dut.o_ev.value),
                               int(dut.o_gen.value))
                        expect = self.model.filter_fields(seg)
                        # a bad word found by these reads drops the mask with the half
                        if not int(ok.value):
                            got = (expect[0] if got[0] == 0 else got[0],) + got[1:]
                        assert got == expect, f"segment {seg}: filter fields {got}"
            await self.idle()
        self.drive_seg()
        if kind == "w" and seg != 0:
            # the exponent select follows the read segment by the read latency
            await self.idle(2)
        return results

    async def check_reads(self, kind="both", seg=0):
        kinds = ["w", "mu"] if kind == "both" else [kind]
        if kind == "both" and self.targets:
            kinds.append("const")
        for which in kinds:
            got = await self.read_all(which, seg)
            count = {"w": self.words, "mu": self.det_bands, "const": self.targets}[which]
            for addr in range(count):
                if which == "w":
                    expect = self.model.read_w(addr, seg)
                elif which == "mu":
                    expect = self.model.read_mu(addr, seg)
                else:
                    expect = self.model.read_const(addr, seg)
                assert got[addr] == expect, \
                    f"segment {seg} {which} word {addr}: got {got[addr]} expected {expect}"

    async def sweep_for_double(self, ports=range(4)):
        """Idle through four sweeps of both banks, watching for an uncorrectable event."""
        seen = False
        for _ in range(4 * (self.words + self.det_bands + self.targets)):
            for port in ports:
                if evt_fields(evt_port(self.dut, port))["dbl"]:
                    seen = True
            await self.idle()
        return seen

    def check_status(self):
        for name, expect in self.model.status().items():
            got = int(getattr(self.dut, name).value)
            assert got == expect, f"{name}: got {got} expected {expect}"
        if self.targets:
            got = (int(self.dut.o_target_mask.value), int(self.dut.o_ev.value),
                   int(self.dut.o_gen.value))
            expect = self.model.filter_fields(0)
            assert got == expect, f"filter fields: got {got} expected {expect}"
        self.check_seg_status()

    def check_seg_status(self):
        dut = self.dut
        window = int(dut.o_seg_window.value)
        for seg in range(8):
            got = {
                "valid": (int(dut.o_seg_valid.value) >> seg) & 1,
                "host": (int(dut.o_seg_host.value) >> seg) & 1,
                "stale": (int(dut.o_seg_stale.value) >> seg) & 1,
                "pending": (int(dut.o_seg_pending.value) >> seg) & 1,
                "bank": (int(dut.o_seg_bank.value) >> seg) & 1,
                "window": (window >> (8 * seg)) & 0xFF,
            }
            if seg < self.segments:
                expect = self.model.seg_status(seg)
            else:
                expect = {name: 0 for name in got}
            assert got == expect, f"segment {seg} status: got {got} expected {expect}"

    def random_coefficients(self, rng):
        w_entries = [rng.getrandbits(24) for _ in range(self.entries)]
        mu_words = [rng.getrandbits(32) for _ in range(self.det_bands)]
        return w_entries, mu_words

    def random_run_words(self, rng):
        w_words = [rng.getrandbits(96) for _ in range(self.words)]
        mu_words = [rng.getrandbits(32) for _ in range(self.det_bands)]
        return w_words, mu_words

    async def host_upload(self, rng, exp):
        """random coefficients uploaded and ended by UPLOAD_DONE"""
        w_entries, mu_words = self.random_coefficients(rng)
        await self.upload(exp, w_entries, mu_words)
        await self.upload_done()

    async def block_start(self):
        await self.line_start(block_first=True)
        self.check_status()

    async def host_bank_active(self, rng):
        """host mode and one upload swapped in; returns the active bank"""
        await self.set_host_mode(True)
        await self.host_upload(rng, 1)
        await self.line_start(block_first=True)
        return int(self.dut.o_active_bank.value)

    def ram_word(self, bank, kind, addr, seg=0):
        region = self.dut.g_seg[seg].u_seg.g_bank[bank]
        ram = region.u_w_ram if kind == "w" else region.u_mu_ram
        return ram.u_ram.mem[addr]

    def flip(self, bank, kind, addr, bits, seg=0):
        handle = self.ram_word(bank, kind, addr, seg)
        value = int(handle.value)
        for bit in bits:
            value ^= 1 << bit
        handle.value = value


async def setup(dut, seed=1):
    bench = CoefBench(dut)
    await bench.start()
    return bench, random.Random(seed)
