"""Controller updates at the register block, racing software accesses."""

import cocotb

from regs_env import watchdog
from test_regs import check_all_registers, make_bench, set_epoch_len


class PortWatch:
    """Samples the update handshake and the APB signals in every cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.samples = []
        self.running = True

    async def run(self):
        bench = self.bench
        dut = bench.dut
        while self.running:
            await bench.next_cycle()
            self.samples.append((bench.cycle, int(dut.upd_grant.value), int(dut.commit_pending.value),
                                 int(dut.s_apb_psel.value), int(dut.upd_req.value)))

    def check(self):
        """A grant rises only while no COMMIT is pending and no APB access is in progress."""
        bench = self.bench
        for (_, grant_before, pending_before, psel_before, _), (cycle, grant, _, psel, _) in zip(
                self.samples, self.samples[1:]):
            if grant and not grant_before:
                bench.check.true("grant rising in cycle %d with no COMMIT pending before it" % cycle,
                                 not pending_before, "PENDING clear", "PENDING set")
                bench.check.true("grant rising in cycle %d outside an APB access" % cycle,
                                 not (psel_before and psel), "PSEL low", "PSEL high")


async def wait_grant(bench, limit):
    start = bench.cycle
    while not int(bench.dut.upd_grant.value):
        if bench.cycle - start > limit:
            bench.check.fail("upd_grant within %d cycles" % limit, "high", "low")
            return None
        await bench.next_cycle()
    return bench.cycle


async def issue_update(bench, words, software=None):
    """Words and GO on consecutive cycles after the grant, as the controller issues them.
    software is (addr, data), an APB write started with the first word."""
    m = bench.model
    bench.set_level("upd_req", 1)
    grant = await wait_grant(bench, 2000)
    if grant is None:
        bench.set_level("upd_req", 0)
        return None, None, None
    task = None
    for index, (addr, data) in enumerate(words):
        await bench.next_cycle()
        bench.pulse("upd_wr_valid", 1)
        bench.pulse("upd_wr_addr", addr)
        bench.pulse("upd_wr_data", data)
        m.write(addr, data)
        if index == 0 and software is not None:
            task = cocotb.start_soon(bench.access(True, software[0], software[1]))
    await bench.next_cycle()
    bench.pulse("upd_go", 1)
    bench.set_level("upd_req", 0)
    accepted = m.go()
    go_cycle = bench.cycle
    transfer = await task if task is not None else None
    return go_cycle, accepted, transfer


async def wait_apply(bench, limit):
    """Waits for COMMIT_PENDING to fall and applies the model."""
    start = bench.cycle
    while int(bench.dut.commit_pending.value):
        if bench.cycle - start > limit:
            bench.check.fail("COMMIT applied within %d cycles" % limit, "applied", "still pending")
            return None
        await bench.next_cycle()
    bench.model.apply()
    return bench.cycle


@cocotb.test(**watchdog(60000))
async def test_update_races_apb(dut):
    """An update requested during an APB access, one requested while a COMMIT is pending, and
    a shadow write that arrives while the update's words are on the bus."""
    bench = await make_bench(dut)
    m, h = bench.model, bench.h
    epoch = 300
    await set_epoch_len(bench, epoch)
    watch = PortWatch(bench)
    watch_task = cocotb.start_soon(watch.run())

    # upd_req rises while a software write is in progress
    # upd_req rises two cycles into a slice counter read, and the words go out as soon as the grant comes
    counter = m.counter_addr(bench.ns - 1, 1, 0)
    read_task = cocotb.start_soon(bench.read_check(counter, "counter read that the update waits for"))
    while not int(dut.s_apb_psel.value):
        await bench.next_cycle()
    await bench.next_cycle(2)
    request_cycle = bench.cycle
    words = [(m.part_addr(6, "GUARANTEE"), 64), (m.part_addr(6, "CEILING"), 512)]
    go_first, accepted, _ = await issue_update(bench, words)
    await read_task
    access = bench.transfers[-1]
    grant_first = [cycle for cycle, grant, _, _, _ in watch.samples if grant]
    bench.log.info("APB read from cycle %d to %d, upd_req from cycle %d, first grant in cycle %s, GO in %s",
                   access.start, access.end, request_cycle, grant_first[:1], go_first)
    bench.check.true("upd_req raised while the read was in progress", request_cycle < access.end,
                     "before cycle %d" % access.end, request_cycle)
    bench.check.true("first grant after the APB access", grant_first and grant_first[0] > access.end,
                     "after cycle %d" % access.end, grant_first[:1])
    bench.check.equal("first controller COMMIT accepted by the model", accepted, True)

    # the next update is requested right after the GO, while the COMMIT is pending
    pending_seen = []
    software = (m.part_addr(5, "GUARANTEE"), 300)
    bench.set_level("upd_req", 1)
    for _ in range(4):
        await bench.next_cycle()
        pending_seen.append(int(dut.commit_pending.value))
    applied = await wait_apply(bench, 4 * epoch)
    words = [(m.part_addr(5, "GUARANTEE"), 100), (m.part_addr(5, "CEILING"), 200)]
    go_second, accepted, transfer = await issue_update(bench, words, software)
    bench.check.true("COMMIT pending within 4 cycles of the first GO", any(pending_seen), "set", pending_seen)
    bench.check.equal("second controller COMMIT accepted by the model", accepted, True)
    if applied is not None and go_second is not None:
        grants = [cycle for cycle, grant, _, _, _ in watch.samples if grant and cycle > go_first + 1]
        bench.check.true("second grant after the apply", grants and grants[0] >= applied,
                         "from cycle %d" % applied, grants[:1])

    # the shadow write waited for the GO, so it meets the pending COMMIT
    if transfer is not None:
        bench.check.true("software write completes after the GO", transfer.end > go_second,
                         "after cycle %d" % go_second, transfer.end)
        expected = m.write_error(software[0], software[1], 0xF)
        bench.check.equal("PSLVERR of the shadow write behind the update", transfer.error, int(bool(expected)))
        m.write(software[0], software[1])
    await wait_apply(bench, 4 * epoch)

    watch.running = False
    await watch_task
    watch.check()
    bench.log.info("first GO in cycle %d, apply in cycle %s, second GO in cycle %s, shadow write ended in "
                   "cycle %s with PSLVERR %s", go_first, applied, go_second,
                   transfer.end if transfer else None, transfer.error if transfer else None)
    await check_all_registers(bench, "after two controller updates", counters=False)
    bench.check.finish()
