"""bll_rr_arb against a rotating-priority model."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from lib_support import start


def model_grant(request, pointer, width):
    for step in range(width):
        index = (pointer + step) % width
        if (request >> index) & 1:
            return index
    return None


@cocotb.test()
async def test_random_requests(dut):
    """Grant follows the model, and priority moves only on advance."""
    width = int(dut.N.value)
    dut.request.value = 0
    dut.advance.value = 0
    await start(dut)

    pointer = 0
    wins = [0] * width
    for _ in range(3000):
        request = random.getrandbits(width) if random.random() < 0.9 else 0
        if random.random() < 0.3:
            request = (1 << width) - 1
        advance = random.random() < 0.7
        dut.request.value = request
        dut.advance.value = int(advance)
        await Timer(1, unit="ns")

        winner = model_grant(request, pointer, width)
        if winner is None:
            assert int(dut.grant.value) == 0
        else:
            assert int(dut.grant.value) == 1 << winner
            assert int(dut.grant_index.value) == winner
            if advance:
                wins[winner] += 1
                pointer = (winner + 1) % width
        await FallingEdge(dut.clk)
    assert min(wins) > 0


@cocotb.test()
async def test_fair_under_full_load(dut):
    """All requesters asserted with advance gives strict rotation."""
    width = int(dut.N.value)
    dut.request.value = 0
    dut.advance.value = 0
    await start(dut)

    dut.request.value = (1 << width) - 1
    dut.advance.value = 1
    for cycle in range(4 * width):
        await Timer(1, unit="ns")
        assert int(dut.grant_index.value) == cycle % width
        await FallingEdge(dut.clk)
