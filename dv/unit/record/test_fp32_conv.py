# ============================================================================
# test_fp32_conv.py : score converter against the host float cast
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from rec_model import D_MAX, to_binary32

CONV_LAT = 3


def corner_values(rng):
    values = [0, 1, 2, 3, D_MAX, D_MAX - 1, 1 << 47, (1 << 24) - 1, 1 << 24,
              (1 << 25) - 1, (1 << 25) + 1, (1 << 25) + 3, 0xFFFFFF800000]
    for bits in range(1, 49):
        values.append(1 << (bits - 1))
        values.append((1 << bits) - 1)
        values.append(rng.getrandbits(bits) | (1 << (bits - 1)))
    # Exact halfway cases with even and odd mantissas, and their neighbours
    for _ in range(400):
        shift = rng.randrange(1, 25)
        mant = rng.getrandbits(23) | (1 << 23)
        tie = (mant << shift) | (1 << (shift - 1))
        values.extend([tie, tie - 1, tie + 1])
    return values


async def run_values(dut, values):
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    await FallingEdge(dut.i_clk)
    sent = []
    for value in values + [0] * CONV_LAT:
        # The output read at a falling edge belongs to the input set CONV_LAT edges earlier
        if len(sent) >= CONV_LAT:
            expect_in = sent[-CONV_LAT]
            got = int(dut.o_float.value)
            expect = to_binary32(expect_in)
            assert got == expect, f"d=0x{expect_in:012x}: got 0x{got:08x} expected 0x{expect:08x}"
        dut.i_value.value = value
        sent.append(value)
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def test_corners(dut):
    """Powers of two, all-ones, halfway cases and the largest d."""
    rng = random.Random(31)
    await run_values(dut, corner_values(rng))


@cocotb.test()
async def test_random(dut):
    """Random d over every bit length."""
    rng = random.Random(32)
    values = [rng.getrandbits(rng.randrange(1, 49)) for _ in range(6000)]
    await run_values(dut, values)
