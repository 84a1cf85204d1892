# ============================================================================
# test_tmr_reg.py : triplicated register vote and refresh
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer


def copies(dut):
    return [dut.u_copy_0.q_r, dut.u_copy_1.q_r, dut.u_copy_2.q_r]


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2, "ns").start())
    dut.i_rst_n.value = 0
    dut.i_en.value = 0
    dut.i_d.value = 0
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_q.value) == int(dut.RESET_VALUE.value)
    dut.i_rst_n.value = 1


@cocotb.test()
async def upset_voted_out_and_refreshed(dut):
    await start(dut)
    width = len(dut.o_q)
    rng = random.Random(cocotb.RANDOM_SEED)
    value = int(dut.RESET_VALUE.value)
    for trial in range(60):
        if rng.random() < 0.3:
            value = rng.getrandbits(width)
            dut.i_en.value = 1
            dut.i_d.value = value
            await FallingEdge(dut.i_clk)
            dut.i_en.value = 0
            dut.i_d.value = rng.getrandbits(width)
        victim = trial % 3
        upset = value ^ (rng.getrandbits(width) | 1)
        copies(dut)[victim].value = upset
        await Timer(1, "ps")
        assert int(copies(dut)[victim].value) == upset
        assert int(dut.o_q.value) == value, "upset reached the output"
        await FallingEdge(dut.i_clk)
        assert [int(c.value) for c in copies(dut)] == [value] * 3, "copy not refreshed"
        assert int(dut.o_q.value) == value


@cocotb.test()
async def load_while_upset(dut):
    await start(dut)
    width = len(dut.o_q)
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    for victim in range(3):
        copies(dut)[victim].value = rng.getrandbits(width)
        value = rng.getrandbits(width)
        dut.i_en.value = 1
        dut.i_d.value = value
        await FallingEdge(dut.i_clk)
        dut.i_en.value = 0
        assert [int(c.value) for c in copies(dut)] == [value] * 3
        assert int(dut.o_q.value) == value
