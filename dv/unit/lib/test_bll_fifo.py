"""bll_fifo against a deque model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from lib_support import start


async def run_traffic(dut, model, cycles, push_rate, pop_rate):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    pending = None
    full_seen = False
    for _ in range(cycles):
        assert int(dut.count.value) == len(model)
        assert int(dut.s_ready.value) == (len(model) < depth)
        assert int(dut.m_valid.value) == (len(model) > 0)
        if model:
            assert int(dut.m_data.value) == model[0], "data out of order"
        full_seen |= len(model) == depth

        # Upstream holds a beat until it is taken
        if pending is None and random.random() < push_rate:
            pending = random.getrandbits(width)
        ready = random.random() < pop_rate
        dut.s_valid.value = int(pending is not None)
        dut.s_data.value = pending if pending is not None else 0
        dut.m_ready.value = int(ready)

        push = pending is not None and len(model) < depth
        pop = ready and len(model) > 0
        if pop:
            model.popleft()
        if push:
            model.append(pending)
            pending = None
        await FallingEdge(dut.clk)
    return full_seen


@cocotb.test()
async def test_order_and_count(dut):
    """Random push and pop rates keep order and count."""
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    await start(dut)
    model = deque()
    assert await run_traffic(dut, model, 1500, 0.7, 0.4), "FIFO never filled"
    await run_traffic(dut, model, 1500, 0.4, 0.8)


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in mid-traffic empties the FIFO."""
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    await start(dut)
    await run_traffic(dut, deque(), 200, 0.9, 0.2)
    assert int(dut.count.value) > 0
    dut.s_valid.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await run_traffic(dut, deque(), 300, 0.6, 0.6)
