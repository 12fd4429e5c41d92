"""bll_secded_dec on clean, single-flip and double-flip codewords."""

import random

import cocotb
from cocotb.triggers import Timer

import secded_model


async def apply(dut, data, flip):
    width = int(dut.DATA_W.value)
    dut.data.value = data
    dut.flip.value = flip
    await Timer(1, unit="ns")
    codeword = (secded_model.encode(data, width) << width | data) ^ flip
    expected = secded_model.decode(codeword & ((1 << width) - 1), codeword >> width, width)
    assert int(dut.corrected_data.value) == expected[0], "corrected data"
    assert int(dut.syndrome.value) == expected[1], "syndrome"
    assert int(dut.single_error.value) == expected[2], "single error flag"
    assert int(dut.double_error.value) == expected[3], "double error flag"
    return expected


@cocotb.test()
async def test_clean(dut):
    """Clean codewords pass through with no flag."""
    width = int(dut.DATA_W.value)
    for _ in range(200):
        data = random.getrandbits(width)
        result = await apply(dut, data, 0)
        assert result == (data, 0, False, False)


@cocotb.test()
async def test_single_flips(dut):
    """Every single-bit flip, data or check, is corrected."""
    width = int(dut.DATA_W.value)
    total = width + len(dut.check)
    for data in [0, (1 << width) - 1] + [random.getrandbits(width) for _ in range(6)]:
        for bit in range(total):
            result = await apply(dut, data, 1 << bit)
            assert result[0] == data and result[2] and not result[3]


@cocotb.test()
async def test_double_flips(dut):
    """Random double-bit flips are flagged and never corrected."""
    width = int(dut.DATA_W.value)
    total = width + len(dut.check)
    for _ in range(3000):
        first, second = random.sample(range(total), 2)
        result = await apply(dut, random.getrandbits(width), (1 << first) | (1 << second))
        assert result[3] and not result[2]
