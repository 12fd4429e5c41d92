"""Per-ID order when the older request of a slot is refused."""

import cocotb

import tagpipe_model as tm
from tagpipe_env import TagpipeEnv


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
