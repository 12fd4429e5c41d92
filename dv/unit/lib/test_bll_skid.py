"""bll_skid against a two-entry queue model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from lib_support import start


async def run_traffic(dut, cycles, push_rate, pop_rate):
    width = int(dut.WIDTH.value)
    model = deque()
    pending = None
    moved = 0
    for _ in range(cycles):
        assert int(dut.s_ready.value) == (len(model) < 2)
        assert int(dut.m_valid.value) == (len(model) > 0)
        if model:
            assert int(dut.m_data.value) == model[0], "data out of order"

        if pending is None and random.random() < push_rate:
            pending = random.getrandbits(width)
        ready = random.random() < pop_rate
        dut.s_valid.value = int(pending is not None)
        dut.s_data.value = pending if pending is not None else 0
        dut.m_ready.value = int(ready)

        push = pending is not None and len(model) < 2
        if ready and model:
            model.popleft()
            moved += 1
        if push:
            model.append(pending)
            pending = None
        await FallingEdge(dut.clk)
    return moved


@cocotb.test()
async def test_random_backpressure(dut):
    """Order is kept under random valid and ready."""
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    await start(dut)

    # Ready rises on the first clock edge after reset ends
    assert int(dut.s_ready.value) == 0
    await FallingEdge(dut.clk)
    await run_traffic(dut, 3000, 0.6, 0.5)


@cocotb.test()
async def test_full_throughput(dut):
    """With ready always high one beat moves every cycle."""
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    await start(dut)

    # Ready rises on the first clock edge after reset ends
    assert int(dut.s_ready.value) == 0
    await FallingEdge(dut.clk)
    moved = await run_traffic(dut, 500, 1.0, 1.0)
    assert moved >= 498
