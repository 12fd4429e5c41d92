"""Sharing one slice between PARTIDs: the R channel."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.env.bench import TestFailure, run  # noqa: E402


def report(bench, text):
    bench.log.info(text)
    print(text)


class RSampler:
    """RVALID and RID of one slice, cycle by cycle, while running."""

    def __init__(self, bench, slice_index):
        self.bench = bench
        self.slice_index = slice_index
        self.presented = {}
        self.stop = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.bench.dut
        width = len(dut.s_axi_rid) // self.bench.variant.num_slices
        while not self.stop:
            await RisingEdge(dut.clk)
            if (int(dut.s_axi_rvalid.value) >> self.slice_index) & 1:
                rid = (int(dut.s_axi_rid.value) >> (self.slice_index * width)) & ((1 << width) - 1)
                self.presented[self.bench.cycle()] = rid
            else:
                self.presented[self.bench.cycle()] = None


async def r_round_robin(bench):
    port = bench.ports[0]
    r_channel = port.master.read_if.r_channel
    stream, tenant = 3, 1
    stream_ids = range(16)
    rounds = 4
    bench.memory[0].set_latency(read=(20, 20))

    # the tenant's lines are resident before the rounds start
    tenant_lines = [bench.address(0, 40 + k, 0) for k in range(rounds)]
    for addr in tenant_lines:
        await port.read(addr, 64, arid=20, partid=tenant)
    await bench.wait_quiet()

    sampler = RSampler(bench, 0)
    waits = []
    for round_index in range(rounds):
        # RREADY low while 32 stream misses come back, so 16 ROB heads of the
        # stream have data, then the tenant's hit joins them
        r_channel.pause = True
        reads_before = len(bench.memory_read_log)
        events = [port.start_read(bench.address(0, 200 + 32 * round_index + k, 1 + n), 64, arid=ident,
                                  partid=stream)
                  for n in range(2) for k, ident in enumerate(stream_ids)]
        await bench.until(lambda: len([r for r in bench.memory_read_log[reads_before:]
                                       if "last_r_cycle" in r]) >= len(events),
                          limit=4000, what="every stream read answered by memory")
        await bench.cycles(100)
        hit = port.start_read(tenant_lines[round_index], 64, arid=20 + round_index, partid=tenant)
        await bench.until(lambda: any(t.addr == tenant_lines[round_index] and t.arid == 20 + round_index
                                      for t in bench.read_log[-8:]), limit=200, what="tenant AR handshake")
        ar_cycle = [t.ar_cycle for t in bench.read_log if t.arid == 20 + round_index][-1]
        await bench.cycles(200)
        on_channel = sampler.presented.get(ar_cycle, sampler.presented.get(ar_cycle - 1))
        released = bench.cycle()
        r_channel.pause = False
        await hit.wait()
        for event in events:
            await event.wait()

        # R bursts after the release in the order of their first beat. The burst
        # already presented at the tenant's AR cannot be withdrawn, so it is not
        # counted against the bound.
        bursts = sorted((t.beats[0][0], t.user & 0x1F, t.arid) for t in bench.read_log
                        if t.beats and t.beats[0][0] >= released)
        tenant_first = [c for c, p, ident in bursts if p == tenant]
        if not tenant_first:
            raise TestFailure(f"round {round_index}: the tenant's hit never returned")
        ahead = [(c, ident) for c, p, ident in bursts if p == stream and c < tenant_first[0]]
        counted = ahead[1:] if ahead and on_channel is not None and ahead[0][1] == on_channel else ahead
        waits.append(len(counted))
        runs = []
        for _, partid, _ in bursts:
            if runs and runs[-1][0] == partid:
                runs[-1][1] += 1
            else:
                runs.append([partid, 1])
        order = ", ".join(f"PARTID {p} x{n}" for p, n in runs)
        report(bench, f"round {round_index}: {len(ahead)} stream bursts before the tenant's hit, "
                      f"{len(ahead) - len(counted)} of them on the channel at its AR. R after the release: {order}")
        bench.expect(len(counted) <= 1,
                     f"round {round_index}: the tenant's read hit waited for {len(counted)} stream bursts "
                     f"after its AR, at most one is allowed with the PARTIDs served round-robin on R")
        await bench.wait_quiet()
    sampler.stop.append(True)
    report(bench, f"stream bursts ahead of the tenant's hit per round: {waits}, worst {max(waits)}")


@cocotb.test()
async def test_r_partid_round_robin(dut):
    await run(dut, r_round_robin, budget=20000)
