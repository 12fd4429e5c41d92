"""Per-ID order with two late refusals of one write slot waiting at once."""

import cocotb

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv
from tagpipe_model import Entry


@cocotb.test()
async def test_two_late_refusals_one_slot(dut):
    """Two partial writes of one slot accepted late and both retried: a younger write waits for both."""
    env = TagpipeEnv(dut, 32)
    await env.start()
    await env.wait_init()
    geometry = env.geometry
    partid = 1
    failing = set()
    env.rmw_bad = lambda request: request in failing
    env.rmw_delay = (200, 200)

    # The ingress presents the slot's requests in the order of the trace, and
    # falls back to its usual picks once the plan is used up.
    plan = []
    usual_pick = env.pick_request

    def pick():
        if not plan:
            return usual_pick()
        request = plan[0]
        key = (request.write, request.slot)
        if request in env.to_issue:
            request.handle = env.free_handles[request.write].pop(0)
            env.to_issue.remove(request)
        elif request in env.parked.get(key, []) and request.wake <= env.cycle:
            env.parked[key].remove(request)
            if not env.parked[key]:
                del env.parked[key]
            env.retrying.setdefault(key, set()).add(request.order)
        else:
            return None
        plan.pop(0)
        return request

    env.pick_request = pick

    rows = []
    both_waiting = 0
    behind_second = 0
    for index, gap in enumerate(range(1, 11)):
        set_a = 300 + 2 * index
        set_b = set_a + 1
        line_a = geometry.line_of(0x41, set_a)
        line_b = geometry.line_of(0x42, set_b)
        env.preload(set_a, [Entry(1, 0, 0, partid, 0x41)])
        env.preload(set_b, [Entry(1, 0, 0, partid, 0x42)])
        slot = 12 + index

        # W0 and W1 hit clean lines and are accepted late, W2 writes W1's line
        first = env.write(line_a, partid, slot=slot, mask=0x0F)
        second = env.write(line_b, partid, slot=slot, mask=0x0F00)
        third = env.write(line_b, partid, slot=slot, mask=tm.FULL_MASK)
        env.to_issue.remove(third)
        failing.update((first, second))
        plan.extend((first, second))
        for _ in range(200):
            if len(first.responses) and len(second.responses):
                break
            await env.cycles(1)
            env.check_errors()
        assert [name for _, name in first.responses + second.responses] == ["ACCEPT_LATE"] * 2, (
            gap, first.responses, second.responses)

        # both checks fail, gap cycles apart, and W0's retry leads W2 into the pipe
        due = env.cycle + 6
        env.rmw_schedule = [(due if item[4] is first else due + gap,) + item[1:] for item in env.rmw_schedule]
        env.to_issue.append(third)
        plan.extend((first, third))
        await env.drain()

        for request in (first, second):
            assert [name for _, name in request.responses] == ["ACCEPT_LATE", "RETRY", "ACCEPT"], (
                gap, request, request.responses)
        retry_of_second = second.responses[1][0]
        first_accept = first.final_cycle
        third_first = third.responses[0]
        waiting = retry_of_second < first_accept
        both_waiting += waiting
        if retry_of_second < third_first[0] < second.final_cycle:
            behind_second += 1
            assert third_first[1] == "NACK_ORDER", (
                "gap %d: W2 answered %s at cycle %d while W1 waits for its retry since cycle %d" % (
                    gap, third_first[1], third_first[0], retry_of_second))
        assert second.final_cycle < third.final_cycle, "gap %d: W2 took effect before W1" % gap
        rows.append((gap, first.responses, second.responses, third.responses, waiting))

    for gap, first_rsp, second_rsp, third_rsp, waiting in rows:
        env.log.info("gap %2d: W0 %s, W1 %s, W2 %s, two refusals waiting %s", gap, first_rsp, second_rsp,
                     third_rsp, waiting)
    assert both_waiting >= 1, "no gap left both refusals waiting at once"
    assert behind_second >= 1, "W2 never reached T4 while W1 waited"
    env.check_write_order()
    env.check_errors()
