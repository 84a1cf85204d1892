# ============================================================================
# register_port.py : host traffic in varied channel order
# ============================================================================

from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

from rxd_env import RESP_OKAY

# Transfer phases, as the handshakes of the port show them
ADDRESS_ONLY   = "address only"
DATA_ONLY      = "data only"
WRITE_RESPONSE = "write response"
READ           = "read"
PHASES = (ADDRESS_ONLY, DATA_ONLY, WRITE_RESPONSE, READ)

# Order of the AW and W handshakes of one write
TOGETHER      = "together"
ADDRESS_FIRST = "address first"
DATA_FIRST    = "data first"
ORDERS = (TOGETHER, ADDRESS_FIRST, DATA_FIRST)


class RegisterPort:
    """env.write and env.read in varied channel order, with a handshake monitor

    A write drives AW and W together or holds one of them back for a few
    cycles, and some writes and reads hold BREADY or RREADY low for a while.
    The monitor follows the five handshakes, so that an upset can be given
    the phases of the transfers in flight. It sleeps while no access is
    open, because every access of the test starts here.
    """

    LEAD = (1, 8)
    HOLD = (1, 8)
    WRITE_HOLD_SHARE = 0.3
    READ_HOLD_SHARE = 0.1

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.clk = env.dut.clk
        master = env.axil
        self.aw_channel = master.write_if.aw_channel
        self.w_channel = master.write_if.w_channel
        self.b_channel = master.write_if.b_channel
        self.r_channel = master.read_if.r_channel
        self.address_taken = False
        self.data_taken = False
        self.read_open = False
        self.first = None
        self.open_writes = 0
        self.open_reads = 0
        self.wake = Event()
        self.orders = Counter()
        self.asked = Counter()
        self.held = Counter()
        self.reads = 0
        self.writes = 0

        # Every register access of the environment goes through here
        self._write = env.write
        self._read = env.read
        env.write = self.write
        env.read = self.read
        self.monitor = cocotb.start_soon(self._monitor())

    @property
    def phases(self):
        """phases in flight after the last clock edge"""
        found = []
        if self.address_taken and self.data_taken:
            found.append(WRITE_RESPONSE)
        elif self.address_taken:
            found.append(ADDRESS_ONLY)
        elif self.data_taken:
            found.append(DATA_ONLY)
        if self.read_open:
            found.append(READ)
        return found

    # ------------------------------------------------------------------
    # Accesses
    # ------------------------------------------------------------------
    async def write(self, addr, value, expect=RESP_OKAY):
        order = self.rng.choice(ORDERS)
        lead = self.rng.randint(*self.LEAD)
        hold = self.rng.randint(*self.HOLD) if self.rng.random() < self.WRITE_HOLD_SHARE else 0
        later = {ADDRESS_FIRST: self.w_channel, DATA_FIRST: self.aw_channel}.get(order)
        self.asked[order] += 1
        if later is not None:
            later.pause = True
        if hold:
            self.b_channel.pause = True
        release = cocotb.start_soon(self._release(later, lead, hold))
        self.open_writes += 1
        self.wake.set()
        try:
            response = await self._write(addr, value, expect)
        finally:
            self.open_writes -= 1
        await release
        return response

    async def read(self, addr, expect=RESP_OKAY):
        release = None
        if self.rng.random() < self.READ_HOLD_SHARE:
            self.r_channel.pause = True
            release = cocotb.start_soon(self._release_r(self.rng.randint(*self.HOLD)))
        self.open_reads += 1
        self.wake.set()
        try:
            value = await self._read(addr, expect)
        finally:
            self.open_reads -= 1
        if release is not None:
            await release
        return value

    async def _release(self, later, lead, hold):
        await ClockCycles(self.clk, lead)
        if later is not None:
            later.pause = False
        if hold:
            await ClockCycles(self.clk, hold)
            self.b_channel.pause = False

    async def _release_r(self, hold):
        await ClockCycles(self.clk, hold)
        self.r_channel.pause = False

    # ------------------------------------------------------------------
    # Handshake monitor
    # ------------------------------------------------------------------
    # A response is taken ahead of a new request of the same edge, because
    # the port holds one read and one write at a time.
    async def _monitor(self):
        dut = self.env.dut
        awvalid, awready = dut.s_axil_awvalid, dut.s_axil_awready
        wvalid, wready = dut.s_axil_wvalid, dut.s_axil_wready
        bvalid, bready = dut.s_axil_bvalid, dut.s_axil_bready
        arvalid, arready = dut.s_axil_arvalid, dut.s_axil_arready
        rvalid, rready = dut.s_axil_rvalid, dut.s_axil_rready
        edge = RisingEdge(self.clk)
        while True:
            writing = self.open_writes or self.address_taken or self.data_taken
            reading = self.open_reads or self.read_open
            if not (writing or reading):
                self.wake.clear()
                await self.wake.wait()
                continue
            await edge
            if writing:
                if int(bvalid.value):
                    if int(bready.value):
                        self.address_taken = self.data_taken = False
                        self.orders[self.first] += 1
                        self.writes += 1
                    else:
                        self.held["B"] += 1
                address = int(awvalid.value) and int(awready.value)
                data = int(wvalid.value) and int(wready.value)
                if address and data:
                    self.first = TOGETHER
                elif address:
                    self.first = DATA_FIRST if self.data_taken else ADDRESS_FIRST
                elif data:
                    self.first = ADDRESS_FIRST if self.address_taken else DATA_FIRST
                self.address_taken |= bool(address)
                self.data_taken |= bool(data)
            if reading:
                if int(rvalid.value):
                    if int(rready.value):
                        self.read_open = False
                        self.reads += 1
                    else:
                        self.held["R"] += 1
                if int(arvalid.value) and int(arready.value):
                    self.read_open = True

    def figures(self):
        return {"writes": self.writes, "reads": self.reads,
                "orders asked": dict(self.asked), "orders seen": dict(self.orders),
                "cycles held": dict(self.held)}
