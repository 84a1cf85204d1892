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


@dataclass
class Bank:
    words: int
    bands: int
    w: list = field(default_factory=list)
    mu: list = field(default_factory=list)
    valid: bool = False
    host: bool = False
    pending: bool = False
    stale: bool = False
    exp: int = 0
    window: int = 0
    mode: int = 0

    def __post_init__(self):
        self.w = [None] * self.words
        self.mu = [None] * self.bands


class Segment:
    """The two halves of one segment and its active select."""

    def __init__(self, words, bands):
        self.banks = [Bank(words, bands), Bank(words, bands)]
        self.active = 0

    @property
    def idle(self):
        return 1 - self.active


class CoefModel:
    """Transaction-level bank state, one method per event. Segment 0 stands
    for the whole swath in the global mode."""

    def __init__(self, det_bands, segments=1):
        self.det_bands = det_bands
        self.entries = tri_entries(det_bands)
        self.words = w_words(det_bands)
        self.segments = segments
        self.segs = [Segment(self.words, det_bands) for _ in range(segments)]
        self.upload_open = False
        self.upload_seg = 0
        self.host_exp = 0
        self.stage = [0, 0, 0, 0]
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
            self.upload_open = True
        seg = self.segs[self.upload_seg]
        bank = seg.banks[seg.idle]
        if kind == "exp":
            self.host_exp = data & 0xFF
        elif kind == "mu":
            bank.mu[index] = data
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
            self.upload_open = False

    # Factorization engine
    def fact_w(self, addr, data, seg=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = False
        bank.pending = False
        bank.w[addr] = data

    def fact_mu(self, addr, data, seg=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = False
        bank.pending = False
        bank.mu[addr] = data

    def fact_done(self, exp, window, seg=0):
        if self.host_mode:
            return
        bank = self.segs[seg].banks[self.segs[seg].idle]
        bank.valid = True
        bank.pending = True
        bank.host = False
        bank.stale = False
        bank.exp = exp
        bank.window = window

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
        return (bank.mu[addr], 1) if bank.valid else (0, 0)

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
