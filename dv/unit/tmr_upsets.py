# ============================================================================
# tmr_upsets.py : single-copy upsets of triplicated registers
# ============================================================================

from collections import Counter

from cocotb.triggers import ClockCycles, FallingEdge


class CopyUpsets:
    """Flips one bit of one copy at a time, every bit of every copy in turn.

    A copy is refreshed one cycle after its upset, and the TMR register's own
    assertions check that, so flips are at least two cycles apart. The flips
    come every gap cycles, or, with gap a (least, most) pair, after a number
    of cycles drawn from rng. The fixed gap draws nothing, so that it leaves
    the test's own random sequence as it is.

    The labels that classify returns at each flip are counted in labels, to
    show the conditions that the flips land in (a FIFO's fill, stalls, wraps).
    hits counts the flips of each target by its index in targets.
    """

    def __init__(self, dut, rng, registers, clock=None, gap=2, classify=None):
        self.dut = dut
        self.rng = rng
        self.clock = dut.i_clk if clock is None else clock
        self.gap = gap
        self.classify = classify
        self.targets = []
        for tmr in registers:
            width = len(tmr.o_q)
            for copy in range(3):
                storage = getattr(tmr, f"u_copy_{copy}").q_r
                self.targets += [(storage, bit) for bit in range(width)]
        rng.shuffle(self.targets)
        self.flips = 0
        self.hits = Counter()
        self.labels = Counter()
        self.running = True

    def next_gap(self):
        if isinstance(self.gap, tuple):
            return self.rng.randint(*self.gap)
        return self.gap

    async def run(self, cycles=None):
        """Flips until running is cleared, and with cycles given, only within
        that many cycles of the start."""
        cycle = 0
        while self.running:
            gap = self.next_gap()
            cycle += gap
            if cycles is not None and cycle >= cycles:
                break
            await ClockCycles(self.clock, gap, FallingEdge)
            index = self.flips % len(self.targets)
            storage, bit = self.targets[index]
            if self.classify is not None:
                self.labels.update(self.classify())
            storage.value = int(storage.value) ^ (1 << bit)
            self.flips += 1
            self.hits[index] += 1
