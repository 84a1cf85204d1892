# ============================================================================
# test_port_upsets.py : register port channel state under copy upsets
# ============================================================================

import random
from collections import namedtuple
from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly

from test_regs import RW_REGS, TIMEOUT, WINDOWS, Env, build

RESET_CYCLES = 3

# Triplicated registers of the port, below u_regs, and the channel whose
# state they are flipped in
PORT_TMR = (
    ("u_config.u_wr_state", "write"),
    ("u_config.u_aw_have", "write"),
    ("u_config.u_w_have", "write"),
    ("u_config.u_aw_addr", "write"),
    ("u_config.u_w_data", "write"),
    ("u_config.u_w_strb", "write"),
    ("u_status.u_rd_state", "read"),
    ("u_status.u_ar_addr", "read"),
    ("u_window.u_busy", "window"),
    ("u_window.u_req", "window"),
    ("u_window.u_select", "window"),
    ("u_window.u_count", "window"),
    ("u_window.u_done", "window"),
    ("u_window.u_we", "window"),
    ("u_window.u_addr", "window"),
    ("u_window.u_wdata", "window"),
    ("u_alive", "reset"),
)

CHANNEL_STATES = {
    "write": ("idle", "idle, address taken", "idle, data taken", "idle, both taken", "decode",
              "window", "response"),
    "read": ("idle", "decode", "window", "response"),
    "window": ("idle", "request", "wait", "done"),
    "reset": ("released",),
}

OUTPUTS = (("s_axil_awready", "s_axil_wready", "s_axil_bresp", "s_axil_bvalid",
            "s_axil_arready", "s_axil_rdata", "s_axil_rresp", "s_axil_rvalid")
           + tuple(f"{unit}_{field}" for unit in WINDOWS for field in ("req", "we", "addr",
                                                                       "wdata"))
           + ("enable", "host_mode", "segmented", "upload_seg", "sat_level", "flag_thr",
              "excl_thr", "load_shift", "min_count", "ring_base", "ring_size", "ring_tail",
              "stats_restart", "bandmap_commit", "mask_commit", "upload_done", "writer_clear",
              "log_clear", "irq"))

# Traffic of the copy upset run: it ends once every copy bit has been
# flipped in every state of its channel, between these bounds
RESET_AT = 48
LEAST_ACCESSES = 2 * RESET_AT
MOST_ACCESSES = 3000
MOST_CYCLES = 60000

# Traffic of the control runs, and the cycles a run goes on after its flip
CONTROL_ACCESSES = 120
CONTROL_RESET_AT = 40
CONTROL_TAIL = 80

# Every request of a unit with this index modulo the period is never
# acknowledged, so that each unit also sees accesses that time out
TIMEOUT_PERIOD = 8
TIMEOUT_INDEX = 5

REG_CMD = 0x24
REG_IRQ_STATUS = 0x60
REG_W_EXP = 0x400
REG_UPLOAD_SEG = 0x404
DIAG_SEL = 0x2100

Write = namedtuple("Write", "queued gap aw_at w_at addr data strb stall")
Read = namedtuple("Read", "queued gap addr stall")


# ============================================================================
# Address map of the windows
# ============================================================================
def windows(p):
    """(base, end) of each window that a write or a read reaches, by direction"""
    bands, words, tri = p["DET_BANDS"], p["MASK_WORDS"], p["TRI"]
    shared = [(REG_W_EXP, REG_W_EXP + 4), (0x1000, 0x1000 + 4 * bands),
              (0x1400, 0x1400 + 4 * words), (0x2000, 0x2600)]
    return {"write": shared + [(0x4000, 0x4000 + 4 * bands), (0x8000, 0x8000 + 4 * tri)],
            "read": shared + [(0x0100, 0x0400)]}


def in_window(ranges, addr):
    return any(base <= addr < end for base, end in ranges)


# ============================================================================
# Traffic
# ============================================================================
class Traffic:
    """Writes and reads drawn in order from their own streams, so that every
    run of one seed drives the same accesses whatever their timing."""

    def __init__(self, p, seed):
        self.p = p
        self.write_rng = random.Random(seed)
        self.read_rng = random.Random(seed + 1)
        self.writes = []
        self.reads = []

    def write(self, index):
        while len(self.writes) <= index:
            self.writes.append(self.draw_write(self.write_rng))
        return self.writes[index]

    def read(self, index):
        while len(self.reads) <= index:
            self.reads.append(self.draw_read(self.read_rng))
        return self.reads[index]

    def draw_write(self, rng):
        p = self.p
        kind = rng.choices(("register", "command", "segment", "irq", "refused", "window"),
                           (6, 1, 1, 1, 1, 8))[0]
        data = rng.getrandbits(32)
        strb = 0xF if rng.random() < 0.7 else rng.getrandbits(4)
        if kind == "register":
            addr = rng.choice(sorted(RW_REGS))
        elif kind == "command":
            addr, data = REG_CMD, rng.getrandbits(6)
        elif kind == "segment":
            addr, data = REG_UPLOAD_SEG, rng.randrange(p["SEGMENTS"] + 2)
        elif kind == "irq":
            addr = REG_IRQ_STATUS
        elif kind == "refused":
            addr = rng.choice((0x00, 0x28, 0x58, 0x70, 0x1C, 0x0100, 0x0600, 0x3000))
        else:
            addr = rng.choice((
                REG_W_EXP, DIAG_SEL,
                0x1000 + 4 * rng.randrange(p["DET_BANDS"]),
                0x1400 + 4 * rng.randrange(p["MASK_WORDS"]),
                0x4000 + 4 * rng.randrange(p["DET_BANDS"]),
                0x8000 + 4 * rng.randrange(p["TRI"])))

        # AW and W together, or either one first
        order = rng.choice(("together", "address first", "data first"))
        lead = rng.randint(1, 4)
        aw_at = lead if order == "data first" else 0
        w_at = lead if order == "address first" else 0
        queued = rng.random() < 0.3
        gap = rng.choice((0, 0, 1, 2, 3))
        stall = rng.choice((0, 0, 1, 2, 4))
        return Write(queued, gap, aw_at, w_at, addr, data, strb, stall)

    def draw_read(self, rng):
        p = self.p
        kind = rng.choices(("register", "window", "write only", "refused"), (6, 8, 1, 1))[0]
        if kind == "register":
            addr = rng.choice(sorted(RW_REGS) + [0x00, 0x04, 0x18, 0x24, 0x28, 0x58, 0x60,
                                                 0x70, 0x9C, 0xBC, REG_UPLOAD_SEG, 0x500])
        elif kind == "window":
            addr = rng.choice((
                REG_W_EXP,
                0x0100 + 4 * rng.randrange(0xC0),
                0x1000 + 4 * rng.randrange(p["DET_BANDS"]),
                0x1400 + 4 * rng.randrange(p["MASK_WORDS"]),
                0x2000 + 4 * rng.randrange(0x180)))
        elif kind == "write only":
            addr = rng.choice((0x4000, 0x8000))
        else:
            addr = rng.choice((0x1C, 0x2C, 0x4C, 0x0600, 0x3000, 0xFFFC))
        queued = rng.random() < 0.3
        gap = rng.choice((0, 0, 1, 2, 3))
        stall = rng.choice((0, 0, 1, 2, 4))
        return Read(queued, gap, addr, stall)


# ============================================================================
# Voted state of the port
# ============================================================================
class Probe:
    def __init__(self, dut):
        regs = dut.u_regs
        self.dut = dut
        self.handles = {
            "wr_state": regs.u_config.wr_state_r,
            "aw_have": regs.u_config.aw_have_r,
            "w_have": regs.u_config.w_have_r,
            "aw_addr": regs.u_config.aw_addr_r,
            "w_data": regs.u_config.w_data_r,
            "w_strb": regs.u_config.w_strb_r,
            "rd_state": regs.u_status.rd_state_r,
            "ar_addr": regs.u_status.ar_addr_r,
            "busy": regs.u_window.busy_r,
            "req": regs.u_window.req_r,
            "done": regs.u_window.done_r,
            "select": regs.u_window.select_r,
            "count": regs.u_window.count_r,
            "alive": regs.alive_r,
        }

    def read(self):
        state = SimpleNamespace(**{name: int(h.value) for name, h in self.handles.items()})
        state.dut = self.dut
        return state


def channel_state(channel, s):
    if channel == "write":
        if s.wr_state == 0:
            return s.aw_have + 2 * s.w_have
        return 3 + s.wr_state
    if channel == "read":
        return s.rd_state
    if channel == "window":
        if s.req:
            return 1
        if s.busy:
            return 2
        return 3 if s.done else 0
    return 0


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.p = build(dut)
        self.seed = seed
        self.windows = windows(self.p)
        self.outputs = [getattr(dut, name) for name in OUTPUTS]
        self.probe = Probe(dut)
        self.regs = {path: self.resolve(path) for path, _ in PORT_TMR}
        Env(dut, master=False).power_up()

    def resolve(self, path):
        handle = self.dut.u_regs
        for name in path.split("."):
            handle = getattr(handle, name)
        return handle

    def copy(self, path, copy):
        return getattr(self.regs[path], f"u_copy_{copy}").q_r

    async def run(self, reset_at, writes=None, reads=None, upsets=None, reference=None,
                  checks_off=False):
        """One run from reset. Without counts the traffic ends when the upsets
        say that they are done. Returns the outputs of every cycle."""
        dut = self.dut
        self.traffic = Traffic(self.p, self.seed)
        self.counts = {"write": writes, "read": reads}
        self.issued = {"write": 0, "read": 0}
        self.answered = {"write": 0, "read": 0}
        self.held = {"write": 0, "read": 0}
        self.reset_at = reset_at
        self.in_reset = Event()
        self.upsets = upsets
        self.reference = reference
        self.samples = []
        self.difference = None
        self.stalled = False
        self.finished = Event()

        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for channel in ("aw", "w", "ar"):
            getattr(dut, f"s_axil_{channel}valid").value = 0
        dut.s_axil_bready.value = 1
        dut.s_axil_rready.value = 1
        for name in WINDOWS:
            getattr(dut, f"{name}_ack").value = 0
        dut.checks_off.value = int(checks_off)
        await ClockCycles(dut.clk, RESET_CYCLES, rising=False)
        dut.rst_n.value = 1

        tasks = [cocotb.start_soon(self.monitor()),
                 cocotb.start_soon(self.issue_writes()),
                 cocotb.start_soon(self.take_responses("write")),
                 cocotb.start_soon(self.issue_reads()),
                 cocotb.start_soon(self.take_responses("read")),
                 cocotb.start_soon(self.mid_reset())]
        tasks += [cocotb.start_soon(self.unit(name)) for name in WINDOWS]
        if upsets is not None:
            tasks.append(cocotb.start_soon(upsets.run(self)))
        await self.finished.wait()
        for task in tasks:
            task.cancel()

        # Leave the design in reset with its assertions on
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for channel in ("aw", "w", "ar"):
            getattr(dut, f"s_axil_{channel}valid").value = 0
        for name in WINDOWS:
            getattr(dut, f"{name}_ack").value = 0
        await ClockCycles(dut.clk, 2, rising=False)
        dut.checks_off.value = 0
        return self.samples

    def stop_issuing(self, channel, index):
        if self.counts[channel] is not None:
            return index >= self.counts[channel]
        if index >= MOST_ACCESSES:
            return True
        return index >= LEAST_ACCESSES and self.upsets.complete()

    # ------------------------------------------------------------------------
    # Host side
    # ------------------------------------------------------------------------
    async def pause_for_reset(self, valids):
        await FallingEdge(self.dut.clk)
        for valid in valids:
            valid.value = 0
        await self.in_reset.wait()

    async def after_response(self, channel, index, valids):
        """Waits for the response to the access before, for an access that
        is not queued behind it."""
        if self.answered[channel] >= index:
            return
        await FallingEdge(self.dut.clk)
        for valid in valids:
            valid.value = 0
        while self.answered[channel] < index:
            await ReadOnly()
            await FallingEdge(self.dut.clk)

    async def issue_writes(self):
        dut = self.dut
        index = 0
        while not self.stop_issuing("write", index):
            t = self.traffic.write(index)
            start = t.gap
            if index == self.reset_at:
                await self.pause_for_reset((dut.s_axil_awvalid, dut.s_axil_wvalid))
                start = 0
            elif not t.queued:
                await self.after_response("write", index,
                                          (dut.s_axil_awvalid, dut.s_axil_wvalid))
            aw_done = w_done = False
            tick = 0
            while not (aw_done and w_done):
                await FallingEdge(dut.clk)
                aw_valid = not aw_done and tick >= start + t.aw_at
                w_valid = not w_done and tick >= start + t.w_at
                dut.s_axil_awvalid.value = int(aw_valid)
                dut.s_axil_wvalid.value = int(w_valid)
                if aw_valid:
                    dut.s_axil_awaddr.value = t.addr
                if w_valid:
                    dut.s_axil_wdata.value = t.data
                    dut.s_axil_wstrb.value = t.strb
                await ReadOnly()
                aw_done |= aw_valid and bool(int(dut.s_axil_awready.value))
                w_done |= w_valid and bool(int(dut.s_axil_wready.value))
                tick += 1
            index += 1
            self.issued["write"] = index
        self.counts["write"] = index
        await FallingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0

    async def issue_reads(self):
        dut = self.dut
        index = 0
        while not self.stop_issuing("read", index):
            t = self.traffic.read(index)
            start = t.gap
            if index == self.reset_at:
                await self.pause_for_reset((dut.s_axil_arvalid,))
                start = 0
            elif not t.queued:
                await self.after_response("read", index, (dut.s_axil_arvalid,))
            tick = 0
            while True:
                await FallingEdge(dut.clk)
                valid = tick >= start
                dut.s_axil_arvalid.value = int(valid)
                if valid:
                    dut.s_axil_araddr.value = t.addr
                await ReadOnly()
                tick += 1
                if valid and int(dut.s_axil_arready.value):
                    break
            index += 1
            self.issued["read"] = index
        self.counts["read"] = index
        await FallingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0

    async def take_responses(self, channel):
        dut = self.dut
        letter = "b" if channel == "write" else "r"
        ready = getattr(dut, f"s_axil_{letter}ready")
        valid = getattr(dut, f"s_axil_{letter}valid")
        index = 0
        while True:
            t = self.traffic.write(index) if channel == "write" else self.traffic.read(index)
            seen = None
            tick = 0
            while True:
                await FallingEdge(dut.clk)
                taking = t.stall == 0 or (seen is not None and tick - seen >= t.stall)
                ready.value = int(taking)
                await ReadOnly()
                if int(valid.value):
                    seen = tick if seen is None else seen
                    if taking:
                        break
                    self.held[channel] += 1
                tick += 1
            index += 1
            self.answered[channel] = index

    async def mid_reset(self):
        """Reset once with an access held on every channel, which is taken
        in the first cycle after the reset."""
        dut = self.dut
        quiet = {self.reset_at}
        while True:
            await FallingEdge(dut.clk)
            if {*self.issued.values(), *self.answered.values()} == quiet:
                break
        dut.rst_n.value = 0
        self.in_reset.set()
        await ClockCycles(dut.clk, RESET_CYCLES + 1, rising=False)
        dut.rst_n.value = 1

    # ------------------------------------------------------------------------
    # Unit windows
    # ------------------------------------------------------------------------
    async def unit(self, name):
        """Acknowledges each request after a delay drawn for it, with an error
        now and then, or never."""
        dut = self.dut
        rng = random.Random(f"{self.seed} {name}")
        req, we, addr, wdata = (getattr(dut, f"{name}_{field}")
                                for field in ("req", "we", "addr", "wdata"))
        ack, err, rdata = (getattr(dut, f"{name}_{field}") for field in ("ack", "err", "rdata"))
        stored = {}
        requests = 0
        cycle = 0
        due = None
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            ack.value = 0
            if due is not None and due[0] == cycle:
                _, refused, data = due
                ack.value = 1
                err.value = int(refused)
                rdata.value = data
                due = None
            await ReadOnly()
            if not int(req.value):
                continue
            delay = rng.choice((1, 1, 2, 3, 5))
            refused = rng.random() < 0.1
            timed_out = requests % TIMEOUT_PERIOD == TIMEOUT_INDEX
            requests += 1
            offset = int(addr.value)
            if int(we.value):
                data = 0
                if not refused:
                    stored[offset] = int(wdata.value)
            else:
                data = 0 if refused else stored.get(offset, 0x5A000000 | offset)
            due = None if timed_out else (cycle + delay, refused, data)

    # ------------------------------------------------------------------------
    # Outputs of every cycle
    # ------------------------------------------------------------------------
    async def monitor(self):
        dut = self.dut
        tail = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            sample = tuple(str(h.value) for h in self.outputs)
            cycle = len(self.samples)
            self.samples.append(sample)
            if self.reference is not None and self.difference is None:
                if cycle >= len(self.reference):
                    self.difference = (cycle, ["the run is longer"])
                elif sample != self.reference[cycle]:
                    names = [n for n, a, b in zip(OUTPUTS, sample, self.reference[cycle])
                             if a != b]
                    self.difference = (cycle, names)
            if self.difference is not None or (self.upsets is not None
                                                and self.upsets.expired(cycle)):
                self.finished.set()
            if tail is None and all(self.counts[c] is not None and self.answered[c] ==
                                    self.counts[c] for c in self.counts):
                tail = cycle + 8
            if tail is not None and cycle >= tail:
                self.finished.set()
            if cycle >= MOST_CYCLES:
                self.stalled = True
                self.finished.set()


# ============================================================================
# Upsets
# ============================================================================
class CopyFlips:
    """Flips one bit of one copy of every register in every cycle, never the
    copy flipped in the cycle before, until each copy bit has been flipped
    in every state of its channel.

    A copy is refreshed at the next clock edge, which the TMR register's own
    assertions check, so a copy is never hit in two cycles in a row.
    """

    def __init__(self, bench, rng):
        self.rng = rng
        self.registers = []
        for path, channel in PORT_TMR:
            width = len(bench.regs[path].o_q)
            states = CHANNEL_STATES[channel]
            pending = [{(copy, bit) for copy in range(3) for bit in range(width)}
                       for _ in states]
            self.registers.append(SimpleNamespace(path=path, channel=channel, width=width,
                                                  pending=pending, last=None))
        self.targets = sum(3 * r.width for r in self.registers)
        self.flips = 0

    def complete(self):
        return not any(any(p) for r in self.registers for p in r.pending)

    def left(self):
        return {f"{r.path} {CHANNEL_STATES[r.channel][s]}": len(p)
                for r in self.registers for s, p in enumerate(r.pending) if p}

    def expired(self, cycle):
        return False

    async def run(self, bench):
        dut = bench.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                for register in self.registers:
                    register.last = None
                continue
            state = bench.probe.read()
            for register in self.registers:
                pending = register.pending[channel_state(register.channel, state)]
                choices = sorted(t for t in pending if t[0] != register.last)
                if choices:
                    copy, bit = self.rng.choice(choices)
                    pending.discard((copy, bit))
                else:
                    copy = self.rng.choice([c for c in range(3) if c != register.last])
                    bit = self.rng.randrange(register.width)
                storage = bench.copy(register.path, copy)
                storage.value = int(storage.value) ^ (1 << bit)
                register.last = copy
                self.flips += 1


class TripleFlip:
    """Flips one bit in all three copies of a register once, in the first
    cycle from a given one where the pick finds a bit whose flip must show."""

    def __init__(self, path, pick, start):
        self.path = path
        self.pick = pick
        self.start = start
        self.done = None

    def complete(self):
        return True

    def expired(self, cycle):
        return self.done is not None and cycle >= self.done[0] + CONTROL_TAIL

    async def run(self, bench):
        dut = bench.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = len(bench.samples)
            if cycle < self.start or not int(dut.rst_n.value):
                continue
            bit = self.pick(bench, bench.probe.read())
            if bit is None:
                continue
            for copy in range(3):
                storage = bench.copy(self.path, copy)
                storage.value = int(storage.value) ^ (1 << bit)
            self.done = (cycle, bit)
            return


# ============================================================================
# Picks of the control: a bit and a cycle where flipping all copies must show
# ============================================================================
WR_IDLE, WR_DECODE = 0, 1
RD_IDLE, RD_DECODE = 0, 1
STATE_DECODE_BIT = 0

# Full-word registers and the output that holds each in its low bits
WORD_OUTPUTS = {0x34: "flag_thr", 0x3C: "excl_thr", 0x48: "min_count", 0x54: "ring_size",
                0x5C: "ring_tail"}


def idle_write(s):
    return s.alive and s.wr_state == WR_IDLE and not s.aw_have and not s.w_have


def window_write(bench, s):
    return s.wr_state == WR_DECODE and in_window(bench.windows["write"], s.aw_addr)


def window_read(bench, s):
    return s.rd_state == RD_DECODE and in_window(bench.windows["read"], s.ar_addr)


def strobe_pick(bench, s):
    """Byte 0 of a full-word register write, when it differs from the held byte"""
    if s.wr_state != WR_DECODE or s.aw_addr not in WORD_OUTPUTS:
        return None
    held = int(getattr(s.dut, WORD_OUTPUTS[s.aw_addr]).value) & 0xFF
    return 0 if held != s.w_data & 0xFF else None


def waiting(s):
    return s.busy and not s.req and not s.done


def count_pick(bench, s):
    """The one bit that brings a timing-out access to its last count at once"""
    last = TIMEOUT - 1
    missing = last ^ s.count
    if not waiting(s) or missing == 0 or missing & (missing - 1):
        return None
    return missing.bit_length() - 1


CONTROL_PICKS = {
    # the write channel leaves IDLE, so AWREADY falls
    "u_config.u_wr_state": lambda b, s: STATE_DECODE_BIT if idle_write(s) else None,
    "u_config.u_aw_have": lambda b, s: 0 if idle_write(s) else None,
    "u_config.u_w_have": lambda b, s: 0 if idle_write(s) else None,
    # the unit window gets another offset or none
    "u_config.u_aw_addr": lambda b, s: 0 if window_write(b, s) else None,
    "u_config.u_w_data": lambda b, s: 0 if window_write(b, s) else None,
    "u_config.u_w_strb": strobe_pick,
    # the read channel leaves IDLE, so ARREADY falls
    "u_status.u_rd_state": lambda b, s: STATE_DECODE_BIT if s.alive and s.rd_state == RD_IDLE
    else None,
    "u_status.u_ar_addr": lambda b, s: 0 if window_read(b, s) else None,
    # the grant of a read is held back
    "u_window.u_busy": lambda b, s: 0 if window_read(b, s) and not s.busy and not s.done
    else None,
    # the request repeats, ends early or loses its unit
    "u_window.u_req": lambda b, s: 0 if waiting(s) else None,
    "u_window.u_select": lambda b, s: s.select.bit_length() - 1 if s.req else None,
    "u_window.u_count": count_pick,
    "u_window.u_done": lambda b, s: 0 if waiting(s) else None,
    "u_window.u_we": lambda b, s: 0 if s.busy else None,
    "u_window.u_addr": lambda b, s: 0 if s.busy else None,
    "u_window.u_wdata": lambda b, s: 0 if s.busy else None,
    "u_alive": lambda b, s: 0 if idle_write(s) else None,
}


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_port_copy_upsets(dut):
    """One flipped copy of every port register in every cycle, in every channel state,
    changes no output in any cycle."""
    seed = random.getrandbits(32)
    bench = Bench(dut, seed)
    upsets = CopyFlips(bench, random.Random(seed + 2))
    flipped = await bench.run(RESET_AT, upsets=upsets)
    assert not bench.stalled, f"the port stopped answering under copy upsets: {bench.answered}"
    writes, reads = bench.counts["write"], bench.counts["read"]
    dut._log.info("seed %d: %d writes, %d reads, %d cycles, %d flips over %d copy bits, "
                  "responses held for %s cycles", seed, writes, reads, len(flipped),
                  upsets.flips, upsets.targets, bench.held)
    assert upsets.complete(), f"copy bits never flipped, by register and state: {upsets.left()}"
    assert all(bench.held.values()), f"responses held by the host: {bench.held}"

    reference = await bench.run(RESET_AT, writes=writes, reads=reads)
    for cycle, (a, b) in enumerate(zip(reference, flipped)):
        names = [n for n, x, y in zip(OUTPUTS, a, b) if x != y]
        assert not names, f"cycle {cycle}: {names} differ under copy upsets"
    assert len(reference) == len(flipped), \
        f"the run took {len(flipped)} cycles under copy upsets, {len(reference)} without"


@cocotb.test()
async def test_port_triple_upsets_seen(dut):
    """Control: one bit flipped in all three copies of each port register is seen."""
    seed = random.getrandbits(32)
    bench = Bench(dut, seed)
    reference = await bench.run(CONTROL_RESET_AT, writes=CONTROL_ACCESSES,
                                reads=CONTROL_ACCESSES)
    rng = random.Random(seed + 3)
    for path, _ in PORT_TMR:
        upset = TripleFlip(path, CONTROL_PICKS[path], start=rng.randrange(8, len(reference) // 3))
        await bench.run(CONTROL_RESET_AT, writes=CONTROL_ACCESSES, reads=CONTROL_ACCESSES,
                        upsets=upset, reference=reference, checks_off=True)
        assert upset.done is not None, f"{path}: no cycle to flip"
        assert bench.difference is not None, \
            f"{path} bit {upset.done[1]} in all copies at cycle {upset.done[0]}: not seen"
        cycle, names = bench.difference
        dut._log.info("%s bit %d in all copies at cycle %d: seen at cycle %d in %s", path,
                      upset.done[1], upset.done[0], cycle, names)
        assert cycle >= upset.done[0], (path, cycle, upset.done)
