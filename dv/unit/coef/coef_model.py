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

    def __post_init__(self):
        self.w = [None] * self.words
        self.mu = [None] * self.bands


class CoefModel:
    """Transaction-level bank state, one method per event."""

    def __init__(self, det_bands):
        self.det_bands = det_bands
        self.entries = tri_entries(det_bands)
        self.words = w_words(det_bands)
        self.banks = [Bank(self.words, det_bands), Bank(self.words, det_bands)]
        self.active = 0
        self.upload_open = False
        self.host_exp = 0
        self.stage = [0, 0, 0, 0]
        self.host_mode = False

    @property
    def idle(self):
        return 1 - self.active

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

    def host_write(self, addr, data):
        kind, index = self.decode(addr)
        if kind is None or not self.host_mode:
            return True
        bank = self.banks[self.idle]
        if not self.upload_open:
            bank.valid = False
            bank.pending = False
            self.upload_open = True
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

    def upload_done(self):
        if self.upload_open and self.host_mode:
            bank = self.banks[self.idle]
            bank.valid = True
            bank.pending = True
            bank.host = True
            bank.stale = False
            bank.exp = self.host_exp
            bank.window = 0
            self.upload_open = False

    # Factorization engine
    def fact_w(self, addr, data):
        if self.host_mode:
            return
        bank = self.banks[self.idle]
        bank.valid = False
        bank.pending = False
        bank.w[addr] = data

    def fact_mu(self, addr, data):
        if self.host_mode:
            return
        bank = self.banks[self.idle]
        bank.valid = False
        bank.pending = False
        bank.mu[addr] = data

    def fact_done(self, exp, window):
        if self.host_mode:
            return
        bank = self.banks[self.idle]
        bank.valid = True
        bank.pending = True
        bank.host = False
        bank.stale = False
        bank.exp = exp
        bank.window = window

    def fact_fail(self):
        if self.host_mode:
            return
        self.banks[self.idle].valid = False
        self.banks[self.idle].pending = False
        self.banks[self.active].stale = True

    # Schedule
    def line_start(self, block_first, restart):
        if restart:
            for bank in self.banks:
                if not bank.host:
                    bank.valid = False
                    bank.pending = False
        if block_first and self.banks[self.idle].pending:
            self.active = self.idle
            self.banks[self.active].pending = False

    def uncorrectable(self, bank_index):
        self.banks[bank_index].valid = False
        self.banks[bank_index].pending = False

    # Reads and status
    def read_w(self, addr):
        bank = self.banks[self.active]
        return (bank.w[addr], 1) if bank.valid else (0, 0)

    def read_mu(self, addr):
        bank = self.banks[self.active]
        return (bank.mu[addr], 1) if bank.valid else (0, 0)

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
