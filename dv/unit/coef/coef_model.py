# ============================================================================
# coef_model.py : reference model of the coefficient banks
# ============================================================================

from dataclasses import dataclass, field


def tri_entries(det_bands):
    return det_bands * (det_bands + 1) // 2


def w_words(det_bands):
    return (tri_entries(det_bands) + 3) // 4


WIN_EXP = 0x0000
WIN_MU = 0x4000
WIN_W = 0x8000
MANT_MASK = (1 << 24) - 1

# Filter windows of a build with targets
WIN_CONST = 0x4400   # + 8k low half, + 8k + 4 high half
WIN_EV = 0x4500      # + 4k
WIN_MASK = 0x4580
WIN_VM = 0x4800      # + 0x100 k + 4b
VM_W = 24
MU_W = 32
CONST_MASK = (1 << 64) - 1


def mu_word(mu, coefficients):
    """mu RAM word of a band: mu_b in bits 31:0, vm_kb at 32 + 24k."""
    word = mu & 0xFFFFFFFF
    for k, value in enumerate(coefficients):
        word |= (value & MANT_MASK) << (MU_W + VM_W * k)
    return word


@dataclass
class Bank:
    words: int
    bands: int
    targets: int = 0
    w: list = field(default_factory=list)
    mu: list = field(default_factory=list)
    valid: bool = False
    host: bool = False
    pending: bool = False
    stale: bool = False
    exp: int = 0
    window: int = 0
    mode: int = 0
    mask: int = 0
    ev: list = field(default_factory=list)
    gen: int = 0

    def __post_init__(self):
        self.w = [None] * self.words
        # band words, then one constant word a target
        self.mu = [None] * (self.bands + self.targets)
        self.ev = [0] * self.targets


class Segment:
    """The two halves of one segment and its active select."""

    def __init__(self, words, bands, targets=0):
        self.banks = [Bank(words, bands, targets), Bank(words, bands, targets)]
        self.active = 0

    @property
    def idle(self):
        return 1 - self.active


class CoefModel:
    """Transaction-level bank state, one method per event. Segment 0 stands
    for the whole swath in the global mode."""

    def __init__(self, det_bands, segments=1, targets=0):
        self.det_bands = det_bands
        self.entries = tri_entries(det_bands)
        self.words = w_words(det_bands)
        self.segments = segments
        self.targets = targets
        self.segs = [Segment(self.words, det_bands, targets) for _ in range(segments)]
        self.upload_open = False
        self.upload_seg = 0
        self.host_exp = 0
        self.stage = [0, 0, 0, 0]
        self.vm_stage = [0] * targets
        self.const_stage = 0
        self.host_mode = False

    # Segment 0
    @property
    def banks(self):
        return self.segs[0].banks

    @property
    def active(self):
        return self.segs[0].active

    @property
    def idle(self):
        return self.segs[0].idle

    # Host window
    def decode(self, addr):
        if addr == WIN_EXP:
            return ("exp", 0)
        if addr & 3:
            return (None, 0)
        index = (addr & 0x3FFF) >> 2
        if addr & 0xC000 == WIN_MU and index < self.det_bands:
            return ("mu", index)
        if addr & 0xC000 == WIN_W and index < self.entries:
            return ("w", index)
        if addr & 0xC000 == WIN_MU and self.targets:
            return self.decode_filter(addr)
        return (None, 0)

    def decode_filter(self, addr):
        t = self.targets
        if WIN_CONST <= addr < WIN_CONST + 8 * t:
            k = (addr - WIN_CONST) // 8
            return ("const_high" if addr & 4 else "const_low", k)
        if WIN_EV <= addr < WIN_EV + 4 * t:
            return ("ev", (addr - WIN_EV) // 4)
        if addr == WIN_MASK:
            return ("mask", 0)
        if WIN_VM <= addr < WIN_VM + 0x100 * t:
            k, band = divmod(addr - WIN_VM, 0x100)
            if band // 4 < self.det_bands:
                return ("vm", k)
        return (None, 0)

    def host_write(self, addr, data, upload_seg=0):
        kind, index = self.decode(addr)
        if kind is None or not self.host_mode:
            return True
        if not self.upload_open:
            self.upload_seg = upload_seg
            seg = self.segs[upload_seg]
            seg.banks[seg.idle].valid = False
            seg.banks[seg.idle].pending = False
            seg.banks[seg.idle].mask = 0
            # constants the host does not write are zeroed after the open
            for k in range(self.targets):
                seg.banks[seg.idle].mu[self.det_bands + k] = 0
            self.upload_open = True
        seg = self.segs[self.upload_seg]
        bank = seg.banks[seg.idle]
        if kind == "exp":
            self.host_exp = data & 0xFF
        elif kind == "mu":
            bank.mu[index] = mu_word(data, self.vm_stage)
            self.vm_stage = [0] * self.targets
        elif kind == "vm":
            self.vm_stage[index] = data & MANT_MASK
        elif kind == "const_low":
            self.const_stage = data & 0xFFFFFFFF
        elif kind == "const_high":
            bank.mu[self.det_bands + index] = ((data & 0xFFFFFFFF) << 32) | self.const_stage
            self.const_stage = 0
        elif kind == "ev":
            bank.ev[index] = data & 0xFF
        elif kind == "mask":
            bank.mask = data & ((1 << self.targets) - 1)
        else:
            lane = index % 4
            self.stage[lane] = data & MANT_MASK
            if lane == 3 or index == self.entries - 1:
                word = 0
                for slot in range(lane + 1):
                    word |= self.stage[slot] << (24 * slot)
                bank.w[index // 4] = word
        return False

    def host_read(self, addr):
        kind, _ = self.decode(addr)
        if kind == "exp":
            return (False, self.host_exp)
        return (True, 0)

    def set_host_mode(self, mode):
        self.host_mode = mode
        if not mode:
            self.upload_open = False

    def upload_done(self, mode=0):
        if self.upload_open and self.host_mode:
            seg = self.segs[self.upload_seg]
            bank = seg.banks[seg.idle]
            bank.valid = True
            bank.pending = True
            bank.host = True
            bank.stale = False
            bank.exp = self.host_exp
            bank.window = 0
            bank.mode = mode
            bank.gen = 0
            self.upload_open = False

    # Factorization engine
    def fact_w(self, addr, data, seg=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = False
        bank.pending = False
        bank.mask = 0
        bank.w[addr] = data

    def fact_mu(self, addr, data, seg=0, coefficients=()):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = False
        bank.pending = False
        bank.mask = 0
        bank.mu[addr] = mu_word(data, coefficients)

    def fact_const(self, target, data, seg=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = False
        bank.pending = False
        bank.mask = 0
        bank.mu[self.det_bands + target] = data & CONST_MASK

    def fact_done(self, exp, window, seg=0, mask=0, ev=None, gen=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = True
        bank.pending = True
        bank.host = False
        bank.stale = False
        bank.exp = exp
        bank.window = window
        bank.mask = mask
        bank.ev = list(ev) if ev is not None else [0] * self.targets
        bank.gen = gen

    def fact_fail(self, seg=0):
        if self.host_mode:
            return
        part = self.segs[seg]
        if not part.banks[part.idle].pending:
            part.banks[part.idle].valid = False
        part.banks[part.active].stale = True

    # Schedule
    def line_start(self, block_first, restart, mode_change=False, new_mode=0,
                   last_seg=0, seg_restart=0):
        for g, seg in enumerate(self.segs):
            onboard_drop = restart or bool((seg_restart >> g) & 1)
            for bank in seg.banks:
                drop = (onboard_drop and not bank.host) or \
                       (restart and mode_change and bank.host and bank.mode != new_mode)
                if drop:
                    bank.valid = False
                    bank.pending = False
            if block_first and g <= last_seg and seg.banks[seg.idle].pending:
                seg.active = seg.idle
                seg.banks[seg.active].pending = False

    def uncorrectable(self, bank_index, seg=0):
        self.segs[seg].banks[bank_index].valid = False
        self.segs[seg].banks[bank_index].pending = False

    # Reads and status
    def read_w(self, addr, seg=0):
        bank = self.segs[seg].banks[self.segs[seg].active]
        return (bank.w[addr], 1) if bank.valid else (0, 0)

    def read_mu(self, addr, seg=0):
        bank = self.segs[seg].banks[self.segs[seg].active]
        return (bank.mu[addr] & 0xFFFFFFFF, 1) if bank.valid else (0, 0)

    def read_vm(self, addr, seg=0):
        """coefficients of a band read, packed as on o_vm_rdata"""
        bank = self.segs[seg].banks[self.segs[seg].active]
        return bank.mu[addr] >> MU_W if bank.valid else 0

    def read_const(self, target, seg=0):
        bank = self.segs[seg].banks[self.segs[seg].active]
        return (bank.mu[self.det_bands + target], 1) if bank.valid else (0, 0)

    def filter_fields(self, seg=0):
        """target mask, packed exponents and generation of the active half"""
        bank = self.segs[seg].banks[self.segs[seg].active]
        ev = 0
        for k, value in enumerate(bank.ev):
            ev |= (value & 0xFF) << (8 * k)
        return (bank.mask if bank.valid else 0, ev, bank.gen)

    def w_exp(self, seg=0):
        return self.segs[seg].banks[self.segs[seg].active].exp

    def status(self):
        bank = self.banks[self.active]
        return {
            "o_active_valid": int(bank.valid),
            "o_active_host": int(bank.host),
            "o_active_stale": int(bank.stale),
            "o_active_window": bank.window if bank.valid else 0,
            "o_active_bank": self.active,
            "o_pending": int(self.banks[self.idle].pending),
            "o_upload_open": int(self.upload_open),
            "o_w_exp": bank.exp,
        }

    def seg_status(self, seg):
        part = self.segs[seg]
        bank = part.banks[part.active]
        return {
            "valid": int(bank.valid),
            "host": int(bank.host),
            "stale": int(bank.stale),
            "pending": int(part.banks[part.idle].pending),
            "bank": part.active,
            "window": bank.window if bank.valid else 0,
        }
