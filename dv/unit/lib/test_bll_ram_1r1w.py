"""bll_ram_1r1w against a list model."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from lib_support import start


@cocotb.test()
async def test_random_access(dut):
    """Random reads and writes, same-address collisions return old data."""
    await start(dut, reset=False)
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    dut.we.value = 0
    dut.re.value = 0

    model = [int(dut.g_flops.mem[address].value) for address in range(depth)]
    assert len(set(model)) > 1, "RAM did not start from random contents"

    expected = None
    collisions = 0
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(dut.rdata.value) == expected, "read data mismatch"
        write = random.random() < 0.5
        read = random.random() < 0.7
        write_address = random.randrange(depth)
        read_address = write_address if random.random() < 0.2 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.we.value = int(write)
        dut.waddr.value = write_address
        dut.wdata.value = data
        dut.re.value = int(read)
        dut.raddr.value = read_address
        expected = model[read_address] if read else None
        if write and read and read_address == write_address:
            collisions += 1
        if write:
            model[write_address] = data
    assert collisions > 50


@cocotb.test()
async def test_backdoor_flip(dut):
    """A bit flipped through VPI is seen by the next port read."""
    await start(dut, reset=False)
    width = int(dut.WIDTH.value)
    address = int(dut.DEPTH.value) - 1
    data = random.getrandbits(width)

    dut.re.value = 0
    dut.we.value = 1
    dut.waddr.value = address
    dut.wdata.value = data
    await FallingEdge(dut.clk)
    dut.we.value = 0
    await FallingEdge(dut.clk)

    flip = 1 << random.randrange(width)
    dut.g_flops.mem[address].value = data ^ flip
    await FallingEdge(dut.clk)

    dut.re.value = 1
    dut.raddr.value = address
    await FallingEdge(dut.clk)
    dut.re.value = 0
    assert int(dut.rdata.value) == data ^ flip
