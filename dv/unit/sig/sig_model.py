# ============================================================================
# sig_model.py : cycle model of the signature table
# ============================================================================

GEN_MASK = 0xFF
TARGET_EN_ADDR = 0x0800
COPY_WRITE_LAG = 3


class SigTableModel:
    """Signature table as the specification describes it, one cycle a step.

    The two copies are kept by physical index, so that upsets planted in a
    RAM copy can be followed across swaps. bad holds the (copy, word) pairs
    that carry an uncorrectable word.
    """

    def __init__(self, targets, det_bands):
        self.targets = targets
        self.words = det_bands * max(targets, 1)
        self.copies = [[0] * self.words, [0] * self.words]
        self.bad = set()
        self.active = 0
        self.sweep_left = self.words
        self.pend = False
        self.gen = 0
        self.err = False
        self.en_shadow = 0
        self.en_active = 0
        self.copying = False
        self.copy_next = 0
        self.copy_writes = {}
        self.copy_last_write = None
        self.host_held = None
        self.reads = {}
        self.cycle = 0
        self.responses = []

    @property
    def shadow(self):
        return 1 - self.active

    def host_refused(self, addr, write, commit):
        table = addr % 4 == 0 and addr // 4 < self.words
        if not table and addr != TARGET_EN_ADDR:
            return True
        if table and self.sweep_left > 0:
            return True
        idle = self.sweep_left == 0 and not self.copying
        return write and (not idle or self.pend or commit)

    def step(self, rd=None, block_start=False, commit=False, host=None):
        """Advances one cycle. rd is a word address or None, host a tuple
        (addr, write, data) or None. Returns the outputs of the cycle."""
        c = self.cycle
        sweep = self.sweep_left > 0
        swap = self.pend and not sweep and not self.copying and block_start
        out = {"swap": int(swap), "pending": int(self.pend), "gen": self.gen,
               "busy": int(self.copying), "ready": int(not sweep), "err": int(self.err)}
        en_before = self.en_shadow
        if swap:
            self.active = self.shadow
            self.en_active = self.en_shadow
            self.gen = (self.gen + 1) & GEN_MASK
        out["target_en"] = self.en_active

        # Run read, answered two cycles later
        if rd is not None:
            assert not sweep, "run read in the reset sweep"
            self.reads[c + 2] = (self.copies[self.active][rd], (self.active, rd) in self.bad)
        out["rd"] = self.reads.pop(c, None)
        rd_err = out["rd"] is not None and out["rd"][1]

        # Background copy: write, then issue
        copy_write = self.copy_writes.pop(c, None)
        if copy_write is not None:
            addr, value = copy_write
            self.copies[self.shadow][addr] = value
            self.bad.discard((self.shadow, addr))
        host_go = self.host_held is not None and copy_write is None and not sweep
        if self.copying and self.copy_next < self.words and rd is None \
                and self.host_held is None:
            addr = self.copy_next
            assert (self.active, addr) not in self.bad, "copy of an uncorrectable word"
            self.copy_writes[c + COPY_WRITE_LAG] = (addr, self.copies[self.active][addr])
            if addr == self.words - 1:
                self.copy_last_write = c + COPY_WRITE_LAG
            self.copy_next += 1

        # Held host access
        if host_go:
            addr, write, data = self.host_held
            word = addr // 4
            if write:
                self.copies[self.shadow][word] = data
                self.bad.discard((self.shadow, word))
            else:
                self.responses.append(
                    (0 if (self.shadow, word) not in self.bad else 1,
                     self.copies[self.shadow][word]))
            self.host_held = None

        # New host request
        if host is not None:
            addr, write, data = host
            if self.host_refused(addr, write, commit):
                self.responses.append((1, None))
            elif addr == TARGET_EN_ADDR:
                if write:
                    self.en_shadow = data & ((1 << self.targets) - 1)
                    self.responses.append((0, None))
                else:
                    self.responses.append((0, en_before))
            else:
                self.host_held = (addr, write, data)
                if write:
                    self.responses.append((0, None))

        # Registers of the next cycle
        if self.copying and self.copy_last_write == c:
            self.copying = False
            self.copy_last_write = None
        if swap:
            self.copying = True
            self.copy_next = 0
        if sweep:
            self.sweep_left -= 1
        self.pend = not swap and (self.pend or commit)
        if rd_err:
            self.err = True
        elif swap:
            self.err = False
        self.cycle += 1
        return out
