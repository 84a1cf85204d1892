# ============================================================================
# test_gl_reset.py : control outputs known after reset from unknown state
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, Timer

import rxd_env as env_mod
from rxd_env import RxdEnv

TIMEOUT_MS = 20

RESET_CYCLES = 8
IDLE_CYCLES = 256

# Outputs that steer a handshake or a host
CONTROL_OUTPUTS = (
    "s_axis_tready",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "irq",
    "rec_valid",
)


class KnownMonitor:
    """samples the control outputs at every falling edge once armed"""

    def __init__(self, dut):
        self.dut = dut
        self.armed = False
        self.cycle = 0
        self.samples = 0
        self.unknown = []

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if not self.armed:
                continue
            self.samples += 1
            for name in CONTROL_OUTPUTS:
                value = getattr(self.dut, name).value
                if not value.is_resolvable and len(self.unknown) < 50:
                    self.unknown.append((self.cycle, name, str(value)))


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def test_reset_from_unknown(dut):
    # Unknown outputs before the first edge show that the run starts from X
    await Timer(1, "ps")
    at_start = [name for name in CONTROL_OUTPUTS
                if not getattr(dut, name).value.is_resolvable]
    dut._log.info("unknown before the first edge: %s", " ".join(at_start) or "none")
    assert at_start, "every control output is known before the first edge"

    env = RxdEnv(dut)
    monitor = KnownMonitor(dut)
    cocotb.start_soon(monitor.run())

    # Synchronous reset, so the outputs are judged from the second edge on.
    # The model stays idle, so no record is checked here.
    dut.rst_n.value = 0
    await env.cycles(2)
    monitor.armed = True
    await env.cycles(RESET_CYCLES - 2)
    in_reset = monitor.samples
    dut.rst_n.value = 1

    await env.cycles(IDLE_CYCLES)
    await env.wait_ready()
    status = await env.read(env_mod.REG_STATUS)
    assert status & env_mod.ST_READY

    for cycle, name, value in monitor.unknown:
        dut._log.error("cycle %d: %s is %s", cycle, name, value)
    dut._log.info("%d outputs sampled over %d cycles (%d in reset), %d unknown",
                  len(CONTROL_OUTPUTS), monitor.samples, in_reset, len(monitor.unknown))
    assert not monitor.unknown, "a control output is unknown after reset"
