"""Per-ID order when the older request of a slot is refused."""

import cocotb

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv
from tagpipe_model import WAYS, Entry

# Partial-write locks of a slice (architecture document, Per-ID order)
LOCKS = 8


@cocotb.test()
async def test_same_id_refusal_alignment(dut):
    """Same slot pair with the first refused, the second at every distance behind it."""
    env = TagpipeEnv(dut, 31)
    await env.start()
    await env.wait_init()
    geometry = env.geometry
    refuse = {"wbb": False, "alloc": False}
    env.wbb_ok = lambda: not refuse["wbb"]
    env.alloc_ok = lambda partid: not refuse["alloc"]
    rows = []
    set_base = 100
    for kind in ("write same line", "write other line", "read other line"):
        for distance in range(0, 7):
            set_index = set_base
            set_base += 1
            line_a = geometry.line_of(0x700 + distance, set_index)
            line_b = line_a if kind == "write same line" else geometry.line_of(0x780 + distance, set_index + 40)
            slot = 7
            start = env.cycle + 2
            if kind.startswith("write"):
                refuse["wbb"] = True
                first = env.write(line_a, 1, slot=slot, mask=0x0F00)
                second = env.write(line_b, 1, slot=slot, mask=tm.FULL_MASK)
            else:
                refuse["alloc"] = True
                first = env.read(line_a, 1, slot=slot)
                second = env.read(line_b, 1, slot=slot)
            first.wake = start
            second.wake = start + distance
            for _ in range(2000):
                if first.responses:
                    break
                await env.cycles(1)
                env.check_errors()
            assert first.responses, "%s, distance %d: first request never answered" % (kind, distance)
            await env.cycles(8)
            refuse["wbb"] = False
            refuse["alloc"] = False
            await env.drain()
            rows.append((kind, distance, first.taken, first.responses, second.taken, second.responses))
            assert first.final_cycle < second.final_cycle, "%s, distance %d: second took effect first" % (
                kind, distance)
            second_codes = [name for _, name in second.responses]
            if second.presented <= first.responses[0][0]:
                assert second_codes[0] == "NACK_ORDER", (kind, distance, second.responses)
            else:
                assert second_codes == ["ACCEPT"], (kind, distance, second.responses)
    env.check_write_order()
    for kind, distance, first_taken, first_rsp, second_taken, second_rsp in rows:
        env.log.info("%-17s distance %d: first taken %s answered %s, second taken %s answered %s", kind, distance,
                     first_taken, [name for _, name in first_rsp], second_taken, [name for _, name in second_rsp])
    env.log.info("R3: %s", env.summary())
    env.check_errors()


def clean_line(env, set_index, tag, partid):
    """Preload one clean line of partid in way 0 of an otherwise empty set."""
    env.preload(set_index, [Entry(1, 0, 0, partid, tag)] + [None] * (WAYS - 1), [2] + [0] * (WAYS - 1))
    return env.geometry.line_of(tag, set_index)


def fail_first_check():
    """An rmw_bad policy under which every write's first old-word check fails."""
    checked = set()

    def bad(request):
        if request.order in checked:
            return False
        checked.add(request.order)
        return True

    return bad


async def wait_for(env, condition, limit=3000):
    for _ in range(limit):
        if condition():
            return True
        await env.cycles(1)
        env.check_errors()
    return False


@cocotb.test()
async def test_late_retries_one_slot(dut):
    """Two late RETRYs of one write slot wait together, and a younger write of the second one's line waits for it."""
    env = TagpipeEnv(dut, 33)
    await env.start()
    await env.wait_init()
    env.issue_behind_retry = True
    env.retry_delay = (1, 1)
    env.rmw_delay = (8, 8)
    env.rmw_bad = fail_first_check()
    partid = 1
    slot = 6
    both_listed = 0
    rows = []
    for distance in range(0, 12):
        await env.drain()
        set_index = 300 + 4 * distance
        line_a = clean_line(env, set_index, 0x500 + distance, partid)
        line_b = clean_line(env, set_index + 1, 0x540 + distance, partid)
        start = env.cycle + 2
        first = env.write(line_a, partid, slot=slot, mask=0x0F00)
        second = env.write(line_b, partid, slot=slot, mask=0x00F0)
        first.wake = start
        second.wake = start + distance
        retried = await wait_for(env, lambda: any(name == "RETRY" for _, name in first.responses))
        assert retried, "distance %d: the first write got no RETRY: %s" % (distance, first.responses)
        third = env.write(line_b, partid, slot=slot, mask=tm.FULL_MASK)
        await env.drain()
        rows.append((distance, first.responses, second.responses, third.responses))
        assert [name for _, name in first.responses][:2] == ["ACCEPT_LATE", "RETRY"], (distance, first.responses)
        assert [name for _, name in second.responses][:2] == ["ACCEPT_LATE", "RETRY"], (distance, second.responses)
        assert first.final_cycle < second.final_cycle < third.final_cycle, (distance, rows[-1])

        # The third write reached T4 while both first writes were listed, or
        # after the first one's retry was accepted with the second still listed
        second_retry = [cycle for cycle, name in second.responses if name == "RETRY"][0]
        for cycle, name in third.responses:
            if name == "NACK_ORDER" and cycle > second_retry and cycle > first.final_cycle:
                both_listed += 1
                break
    for row in rows:
        env.log.info("distance %d: first %s, second %s, third %s", *row)
    env.check_write_order()
    env.log.info("third write refused behind the second's RETRY after the first's retry was accepted: %d of %d",
                 both_listed, len(rows))
    assert env.model.list_peak[1] >= 2, env.model.list_peak
    assert both_listed >= 1, "no distance put the third write behind two listed RETRYs"
    env.check_errors()


@cocotb.test()
async def test_nine_refusals_one_slot(dut):
    """Eight late RETRYs and a NACK fill one write slot's refusal list, and its writes go in sequence order."""
    env = TagpipeEnv(dut, 34)
    await env.start()
    await env.wait_init()
    env.issue_behind_retry = True
    env.rmw_delay = (30, 70)
    env.rmw_bad = fail_first_check()
    partid = 2
    slot = 9
    lines = [clean_line(env, 400 + 3 * index, 0x600 + index, partid) for index in range(LOCKS)]
    partials = [env.write(line, partid, slot=slot, mask=0x000F0000) for line in lines]
    env.fq_ok = lambda: all(any(name == "RETRY" for _, name in write.responses) for write in partials)
    whole = env.write(env.geometry.line_of(0x7A0, 480), partid, slot=slot, mask=tm.FULL_MASK)
    behind = env.write(lines[3], partid, slot=slot, mask=tm.FULL_MASK)
    await env.drain(limit=40000)
    writes = partials + [whole, behind]
    for write in writes:
        env.log.info("seq %d: %s", write.seq, write.responses)
    retry_order = sorted(partials, key=lambda write: [c for c, name in write.responses if name == "RETRY"][0])
    env.log.info("RETRY order %s, longest write list %d", [write.seq for write in retry_order],
                 env.model.list_peak[1])
    assert [name for _, name in whole.responses][0] == "NACK_MSHR", whole.responses
    finals = [write.final_cycle for write in writes]
    assert finals == sorted(finals), "writes of the slot were accepted out of sequence order: %s" % finals
    assert env.model.list_peak[1] == LOCKS + 1, env.model.list_peak
    env.check_write_order()
    env.check_errors()


@cocotb.test()
async def test_read_retried_behind_younger_refusal(dut):
    """A read retried after ECC_INVAL while a younger read of its ID is listed takes the head and goes."""
    env = TagpipeEnv(dut, 35)
    await env.start()
    await env.wait_init()
    partid = 3
    slot = 3
    refuse = {"alloc": True}
    env.alloc_ok = lambda part: not (refuse["alloc"] and part == partid)
    line_a = clean_line(env, 520, 0x3A0, partid)
    line_b = env.geometry.line_of(0x3B0, 530)
    first = env.read(line_a, partid, slot=slot)
    second = env.read(line_b, partid, slot=slot)
    settled = await wait_for(env, lambda: first.responses and second.responses)
    assert settled, (first.responses, second.responses)
    assert first.responses[0][1] == "ACCEPT", first.responses
    assert second.responses[0][1] == "NACK_MSHR", second.responses

    # The data unit finds an uncorrectable word under the first read's hit,
    # so the way is invalidated and the read gets RETRY. The ingress then
    # retries it, older than the listed second read.
    operation = env.ecc_inval(line_a, 0)
    answered = await wait_for(env, lambda: (operation.write, operation.handle) not in env.iop_pending
                              and not env.iop_queue and env.iop_current is None)
    assert answered, "ECC_INVAL was not answered"
    first.done = False
    first.handle = env.free_handles[0].pop(0)
    env.park(first, 1)
    ordered = await wait_for(env, lambda: any(name == "NACK_ORDER" for _, name in first.responses[1:]))
    assert ordered, first.responses
    refuse["alloc"] = False
    await env.drain()
    env.log.info("first read %s, second read %s", first.responses, second.responses)
    assert first.responses[-1][1] == "ACCEPT" and second.responses[-1][1] == "ACCEPT"
    env.check_errors()
