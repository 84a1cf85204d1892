# ============================================================================
# test_mul.py : pipelined multiplier against Python integers
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


def as_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@cocotb.test()
async def random_products(dut):
    a_w, b_w = len(dut.i_a), len(dut.i_b)
    signed = int(dut.SIGNED.value)
    latency = int(dut.LATENCY.value)
    p_w = a_w + b_w
    rng = random.Random(cocotb.RANDOM_SEED + a_w * 64 + b_w)
    cocotb.start_soon(Clock(dut.i_clk, 2, "ns").start())
    corners_a = [0, 1, (1 << a_w) - 1, 1 << (a_w - 1), (1 << (a_w - 1)) - 1]
    corners_b = [0, 1, (1 << b_w) - 1, 1 << (b_w - 1), (1 << (b_w - 1)) - 1]
    stimulus = [(a, b) for a in corners_a for b in corners_b]
    stimulus += [(rng.getrandbits(a_w), rng.getrandbits(b_w)) for _ in range(3000)]
    expected = []
    for cycle, (a, b) in enumerate(stimulus + [(0, 0)] * latency):
        dut.i_a.value = a
        dut.i_b.value = b
        if signed:
            product = as_signed(a, a_w) * as_signed(b, b_w)
        else:
            product = a * b
        expected.append(product & ((1 << p_w) - 1))
        await FallingEdge(dut.i_clk)
        if cycle >= latency - 1:
            want = expected[cycle - (latency - 1)]
            got = int(dut.o_p.value)
            assert got == want, f"cycle {cycle}: {got:x} != {want:x}"
