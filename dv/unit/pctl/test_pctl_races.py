"""Controller decisions against boundaries and updates that arrive at awkward cycles."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from pctl_bench import PART_CFG_BASE, PCTL_CTRL, PCTL_SCHEDULE, PCTL_STATUS, PctlBench
from test_pctl_directed import DECISION_LIMIT, EXAMPLE_PARTIDS, setup_example

READOUT_DRAIN = 150
STATUS_BUSY = 0x1
STATUS_VALID = 0x2
STATUS_ABORTED = 0x8
ROUNDS = [(2, 8, 6, 0), (2, 0, 12, 2), (2, 4, 0, 10)]


def example_words(position):
    words = []
    for partid, sixteenths in zip(EXAMPLE_PARTIDS, ROUNDS[position]):
        base = PART_CFG_BASE + 0x20 * partid
        words += [(base, sixteenths * 16384), (base + 4, sixteenths * 16384)]
    return words


class Recorder:
    """Cycle numbers of boundaries, read-out requests, done pulses and update traffic."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.events = {"boundary": [], "request": [], "done": [], "word": [], "go": []}

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            for name, signal in (("boundary", dut.epoch_boundary), ("request", dut.umon_rd_valid),
                                 ("done", dut.pctl_done), ("word", dut.upd_wr_valid), ("go", dut.upd_go)):
                if int(signal.value):
                    self.events[name].append(self.cycle)

    def after(self, name, cycle):
        return [value for value in self.events[name] if value >= cycle]


async def wait_done(recorder, since, limit=DECISION_LIMIT + 100):
    for _ in range(limit):
        done = recorder.after("done", since)
        if done:
            return done[0]
        await RisingEdge(recorder.dut.clk)
    raise AssertionError("no decision done within %d cycles of cycle %d" % (limit, since))


async def edges(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


async def start_example(dut):
    bench = PctlBench(dut)
    await bench.start()
    recorder = Recorder(dut)
    cocotb.start_soon(recorder.run())
    await setup_example(bench)
    await bench.write(PCTL_CTRL, (1 << 8) | 1)
    return bench, recorder


async def boundary_at(bench, recorder, cycle):
    """An epoch boundary seen in the given cycle, or as soon after it as the bench can."""
    # after an edge resumes this task, the recorder has not yet counted that edge
    await RisingEdge(bench.dut.clk)
    while recorder.cycle + 2 < cycle:
        await RisingEdge(bench.dut.clk)
    await bench.boundary()
    return recorder.events["boundary"][-1]


@cocotb.test()
async def test_boundary_at_readout_end(dut):
    """A boundary in the cycle of the last read-out request abandons the decision, and one
    just past the read-out bound of the architecture document, Read-out, does not."""
    bench, recorder = await start_example(dut)

    # reference decision: where the read-out lies after its boundary
    await bench.boundary()
    start = recorder.events["boundary"][-1]
    done = await wait_done(recorder, start)
    requests = [cycle - start for cycle in recorder.events["request"] if start < cycle < done]
    last_request = requests[-1]
    dut._log.info("reference: requests from %d to %d after the boundary, %d requests, done after %d",
                  requests[0], last_request, len(requests), done - start)
    # The first request goes out four cycles after the boundary cycle (architecture document,
    # Read-out), and the recorder counts the boundary in the cycle it is driven, one before
    # the controller samples it.
    assert requests[0] <= 5, "first read-out request %d cycles after the boundary" % requests[0]
    assert last_request < READOUT_DRAIN, "read-out requests go on to %d cycles" % last_request
    await edges(dut, 50)

    # a boundary in the cycle of the last request
    await bench.boundary()
    start = recorder.events["boundary"][-1]
    late = await boundary_at(bench, recorder, start + last_request)
    await edges(dut, 10)
    status = await bench.read(PCTL_STATUS)
    seen = [cycle - start for cycle in recorder.events["request"] if start < cycle <= late]
    dut._log.info("boundary %d cycles after the decision's boundary, last request at %s, STATUS %#x",
                  late - start, seen[-1:] if seen else None, status)
    assert late - start == last_request, "boundary placed at %d, wanted %d" % (late - start, last_request)
    assert seen and seen[-1] == last_request, "the read-out did not reach its last request"
    assert status & STATUS_ABORTED and not status & STATUS_BUSY, "STATUS %#x: ABORTED, not BUSY" % status
    assert not recorder.after("done", start), "the decision completed under a boundary in its read-out"
    await edges(dut, 50)

    # a boundary one cycle after the drain bound, counted from the decision's first cycle
    await bench.boundary()
    start = recorder.events["boundary"][-1]
    late = await boundary_at(bench, recorder, start + 1 + READOUT_DRAIN + 1)
    done = await wait_done(recorder, start)
    status = await bench.read(PCTL_STATUS)
    dut._log.info("boundary %d cycles after the decision's boundary, done after %d, STATUS %#x",
                  late - start, done - start, status)
    assert late - start == READOUT_DRAIN + 2, "boundary placed at %d" % (late - start)
    assert done > late, "the decision was done before the late boundary"
    assert status & STATUS_VALID and not status & STATUS_ABORTED, "STATUS %#x: completed, not ABORTED" % status


@cocotb.test()
async def test_decision_done_during_update(dut):
    """A decision completes while an update of the old schedule is on the bus. That update
    keeps its words and GO, and the new schedule's position 0 comes next (architecture
    document, Updates)."""
    bench, recorder = await start_example(dut)
    await bench.boundary()
    start = recorder.events["boundary"][-1]
    done = await wait_done(recorder, start)
    duration = done - start
    await edges(dut, 100)
    assert bench.updates == [example_words(0)], "first update %s" % bench.updates

    # the old schedule's position 1 update waits for the grant until just before the next decision is done
    bench.grant_enabled = False
    await bench.boundary()
    start = recorder.events["boundary"][-1]
    await edges(dut, max(0, start + duration - 4 - recorder.cycle))
    bench.grant_enabled = True
    done = await wait_done(recorder, start)
    await edges(dut, 40)
    words = recorder.after("word", start)
    go = recorder.after("go", start)
    dut._log.info("decision done %d cycles after its boundary (first %d), words in cycles %s, GO in %s",
                  done - start, duration, [cycle - start for cycle in words], [cycle - start for cycle in go])
    assert words and go, "no update after the boundary"
    assert words[0] < done <= go[0], "the decision was not done while the update was on the bus"
    assert words[:8] == list(range(words[0], words[0] + 8)) and go[0] == words[7] + 1, \
        "the update's words and GO were not on consecutive cycles"
    assert len(bench.updates) == 2 and bench.updates[1] == example_words(1), \
        "update on the bus %s" % bench.updates[1:]
    assert len(go) == 1, "another GO before the apply: %s" % go
    position = (await bench.read(PCTL_SCHEDULE) >> 8) & 0xF
    assert position == 0, "POSITION %d after the new decision completed" % position

    # the next boundary applies that update, and the new schedule starts at position 0
    await bench.boundary()
    await edges(dut, 80)
    assert len(bench.updates) == 3, "%d updates after the apply" % len(bench.updates)
    assert bench.updates[2] == example_words(0), "update after the new decision %s" % bench.updates[2]
