"""Clock and reset helpers shared by the library unit tests."""

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 10


async def start(dut, reset=True):
    """Start the clock and hold reset for a few cycles, ending on a falling edge."""
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    if reset:
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
    else:
        await FallingEdge(dut.clk)
