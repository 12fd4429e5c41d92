"""bll_ram_sp against a dictionary model."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from lib_support import start


def memory_image(dut):
    depth = int(dut.DEPTH.value)
    return [int(dut.g_flops.mem[address].value) for address in range(depth)]


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, including read-first on a write."""
    await start(dut, reset=False)
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    dut.en.value = 0
    dut.we.value = 0

    # Random initial state comes from the Verilator plusargs
    model = memory_image(dut)
    assert len(set(model)) > 1, "RAM did not start from random contents"

    expected = None
    checked = 0
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.rdata.value) == expected, "read data mismatch"
            checked += 1
        enable = random.random() < 0.8
        write = enable and random.random() < 0.5
        address = random.randrange(depth)
        data = random.getrandbits(width)
        dut.en.value = int(enable)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wdata.value = data
        expected = model[address] if enable else None
        if write:
            model[address] = data
    assert checked > 1000


@cocotb.test()
async def test_backdoor_flip(dut):
    """A bit flipped through VPI is seen by the next port read."""
    await start(dut, reset=False)
    width = int(dut.WIDTH.value)
    address = 7
    data = random.getrandbits(width)

    dut.en.value = 1
    dut.we.value = 1
    dut.addr.value = address
    dut.wdata.value = data
    await FallingEdge(dut.clk)
    dut.we.value = 0
    dut.en.value = 0
    await FallingEdge(dut.clk)

    assert int(dut.g_flops.mem[address].value) == data
    flip = 1 << random.randrange(width)
    dut.g_flops.mem[address].value = data ^ flip
    await FallingEdge(dut.clk)

    dut.en.value = 1
    await FallingEdge(dut.clk)
    dut.en.value = 0
    assert int(dut.rdata.value) == data ^ flip
