# ============================================================================
# test_ram_sp.py : single-port RAM read latency and output hold
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


@cocotb.test()
async def random_access_and_hold(dut):
    words = int(dut.WORDS.value)
    width = int(dut.WIDTH.value)
    rng = random.Random(cocotb.RANDOM_SEED + words)
    cocotb.start_soon(Clock(dut.i_clk, 2, "ns").start())
    model = {}
    last_read = None
    dut.i_rst_n.value = 0
    dut.i_en.value = 0
    dut.i_we.value = 0
    for _ in range(2):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for cycle in range(3000):
        kind = rng.choice(["read", "read", "write", "idle"])
        addr = rng.randrange(words)
        if kind == "read" and addr not in model:
            kind = "write"
        dut.i_en.value = int(kind != "idle")
        dut.i_we.value = int(kind == "write")
        dut.i_addr.value = addr
        data = rng.getrandbits(width)
        dut.i_wdata.value = data
        await FallingEdge(dut.i_clk)
        if kind == "write":
            model[addr] = data
        elif kind == "read":
            last_read = model[addr]
        if last_read is not None:
            got = int(dut.o_rdata.value)
            assert got == last_read, f"cycle {cycle} {kind} addr {addr}: {got:x} != {last_read:x}"
