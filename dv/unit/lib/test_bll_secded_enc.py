"""bll_secded_enc check bits against the reference code."""

import random

import cocotb
from cocotb.triggers import Timer

import secded_model


@cocotb.test()
async def test_check_bits(dut):
    """Check bits match the model for edge and random data."""
    width = int(dut.DATA_W.value)
    assert len(dut.check) == secded_model.hamming_width(width) + 1
    dut.flip.value = 0
    values = [0, (1 << width) - 1] + [1 << bit for bit in range(width)]
    values += [random.getrandbits(width) for _ in range(1000)]
    for data in values:
        dut.data.value = data
        await Timer(1, unit="ns")
        assert int(dut.check.value) == secded_model.encode(data, width), hex(data)
