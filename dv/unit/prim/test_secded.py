# ============================================================================
# test_secded.py : SECDED encoder and decoder against the reference code
# ============================================================================

import itertools
import random

import cocotb
from cocotb.triggers import Timer

from secded_model import Code

def setup(dut):
    data_w = len(dut.i_data)
    code = Code(data_w)
    assert len(dut.o_code) == code.code_w, "check-bit count"
    return code, random.Random(cocotb.RANDOM_SEED + data_w)


async def decode(dut, word):
    dut.i_code.value = word
    await Timer(1, "ns")
    return (int(dut.o_data.value), int(dut.o_single.value),
            int(dut.o_double.value), int(dut.o_syndrome.value))


@cocotb.test()
async def matrix_is_hsiao(dut):
    code, _ = setup(dut)
    cols = code.cols
    assert len(set(cols)) == len(cols), "columns not distinct"
    assert all(bin(c).count("1") % 2 == 1 and bin(c).count("1") >= 3 for c in cols)
    rows = code.row_weights()
    dut._log.info("DATA_W %d CHECK_W %d rows %s", code.data_w, code.check_w, rows)
    assert max(rows) - min(rows) <= 3, f"rows unbalanced: {rows}"


@cocotb.test()
async def encoder_matches(dut):
    code, rng = setup(dut)
    words = [0, (1 << code.data_w) - 1] + [1 << j for j in range(code.data_w)]
    words += [rng.getrandbits(code.data_w) for _ in range(300)]
    for data in words:
        dut.i_data.value = data
        await Timer(1, "ns")
        got = int(dut.o_code.value)
        assert got == code.encode(data), f"data {data:x}: code {got:x}"


@cocotb.test()
async def clean_word(dut):
    code, rng = setup(dut)
    for _ in range(100):
        data = rng.getrandbits(code.data_w)
        assert await decode(dut, code.encode(data)) == (data, 0, 0, 0)


@cocotb.test()
async def every_single_flip(dut):
    code, rng = setup(dut)
    for _ in range(3):
        data = rng.getrandbits(code.data_w)
        word = code.encode(data)
        for bit in range(code.code_w):
            got = await decode(dut, word ^ (1 << bit))
            assert got == (data, 1, 0, code.bit_column(bit)), f"bit {bit}: {got}"


@cocotb.test()
async def every_double_flip(dut):
    code, rng = setup(dut)
    pairs = list(itertools.combinations(range(code.code_w), 2))
    dut._log.info("%d double flips", len(pairs))
    for a, b in pairs:
        data = rng.getrandbits(code.data_w)
        word = code.encode(data) ^ (1 << a) ^ (1 << b)
        _, single, double, syndrome = await decode(dut, word)
        assert (single, double) == (0, 1), f"bits {a},{b}: single {single} double {double}"
        assert syndrome == code.bit_column(a) ^ code.bit_column(b)
