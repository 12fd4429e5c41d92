"""Top-level test for the synthesized bll_top at the netlist size."""

import os
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import run  # noqa: E402
from dv.model import variant as variants  # noqa: E402

# The netlist size is not one of the shipped variants, so it is added to the
# model's table under its own name from the parameters the Makefile passes
NETLIST_VARIANT = "min"


def netlist_variant():
    params = dict(item.split("=") for item in os.environ["BLL_NETLIST_PARAMS"].split())
    return variants.Variant(NETLIST_VARIANT, int(params["NUM_SLICES"]), int(params["SET_W"]),
                            int(params["DATA_W"]), int(params["PARTID_W"]),
                            bool(int(params["HAS_PCTL"])))


variants.VARIANTS[NETLIST_VARIANT] = netlist_variant()
os.environ["BLL_VARIANT"] = NETLIST_VARIANT

async def check_reset_configuration(bench):
    r = bench.regs
    v = bench.variant
    expected = {
        "GUARANTEE": 0,
        "CEILING": v.total_lines,
        "MSHR": r.PART_MSHR_RESET,
        "FILL_BW": r.PART_BW_RESET,
        "WB_BW": r.PART_BW_RESET,
        "STASH_QUOTA": 0,
        "WEIGHT": r.PART_WEIGHT_RESET,
        "OUTSTANDING": r.PART_OUTSTANDING_RESET,
    }

    # The PARTIDs of the test and the last one, because every APB read costs
    # several cycles of the netlist
    for partid in (0, 1, v.num_partids - 1):
        for active in (False, True):
            for field, value in expected.items():
                seen = await bench.apb.part_cfg(partid, field, active=active)
                copy = "PART_ACTIVE" if active else "PART_CFG"
                bench.expect(seen == value, f"{copy}[{partid}].{field} reads {seen:#x} after reset, "
                                            f"expected {value:#x}")


async def netlist_hit_miss(bench):
    port = bench.ports[0]
    first, second, third = (bench.address(0, set_index, 0) for set_index in (5, 6, 7))
    await check_reset_configuration(bench)

    # Read miss, then hit
    missed = await port.read(first, 64, arid=1, partid=0)
    bench.expect([addr for _, addr, _, _ in bench.memory_reads] == [first],
                 "read miss did not fetch its line from memory once")
    hit = await port.read(first, 64, arid=2, partid=0)
    bench.expect(hit.data == missed.data, "read hit differs from the miss that filled the line")
    bench.expect(len(bench.memory_reads) == 1, "read hit went to memory")

    # Full-line write miss allocates without a memory read
    data = bench.random_bytes(64)
    await port.write(second, data, awid=3, partid=1)
    back = await port.read(second, 64, arid=4, partid=1)
    bench.expect(back.data == data, "read after a full-line write miss does not return the line")
    bench.expect(len(bench.memory_reads) == 1, "full-line write miss or its read went to memory")

    # Partial write hit across two words
    patch = bench.random_bytes(7)
    await port.write(first + 13, patch, awid=3, partid=0)
    back = await port.read(first, 64, arid=1, partid=0)
    merged = missed.data[:13] + patch + missed.data[20:]
    bench.expect(back.data == merged, "read after a partial write hit does not return the merge")

    # Partial write miss goes through to memory, and a read miss brings it back
    patch = bench.random_bytes(5)
    await port.write(third + 9, patch, awid=5, partid=1)
    await bench.wait_quiet()
    through = [write for write in bench.memory_writes if write["addr"] == third]
    bench.expect(len(through) == 1 and not through[0]["full"],
                 f"partial write miss should reach memory once with byte strobes, saw {through}")
    back = await port.read(third, 64, arid=6, partid=1)
    bench.expect(back.data[9:14] == patch, "read miss after a write-through lost the written bytes")
    bench.expect(len(bench.memory_reads) == 2, "read after the write-through did not miss")

    sb = bench.model.scoreboard
    bench.expect(sb.reads_checked == len(bench.read_log),
                 f"{sb.reads_checked} of {len(bench.read_log)} reads compared with the model")


@cocotb.test()
async def test_netlist_hit_miss(dut):
    await run(dut, netlist_hit_miss, budget=6000, check_occupancy=False)
