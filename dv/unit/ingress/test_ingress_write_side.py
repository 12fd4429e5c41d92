"""bll_ingress_write on its own, with the testbench taking the issue side."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from ingress_model import LINE_BYTES, OKAY, SLVERR, burst_beats, error_burst
from test_ingress import error_kind, legal_burst
from test_ingress_read_side import reset


@cocotb.test()
async def test_write_side_random(dut):
    """W beats merge into the right mask and data, B leaves in AW order after the answer."""
    rng = random.Random(3000009 + cocotb.RANDOM_SEED)
    data_w = int(dut.DATA_W.value)
    bus_bytes = data_w // 8
    partids = 1 << int(dut.PARTID_W.value)
    for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_bready", "tp_rsp_valid", "dt_wdone_valid", "fetch_valid"):
        getattr(dut, name).value = 0
    dut.cfg_write_cap.value = sum(32 << (6 * part) for part in range(partids))
    dut.aw_user_partid.value = 0
    dut.aw_user_stash.value = 0
    await reset(dut)

    count = 600
    bursts = deque()
    beats = deque()
    for _ in range(count):
        shape = error_kind(rng, bus_bytes) if rng.random() < 0.1 else legal_burst(rng, bus_bytes)
        offset, length, size, burst = shape
        addr = 0x1000 * rng.randrange(64) + offset
        error = error_burst(addr, length, size, burst, bus_bytes)
        mask = 0
        data = bytearray(LINE_BYTES)
        if error:
            for _ in range(length):
                beats.append((rng.getrandbits(data_w), 0))
        else:
            for lanes in burst_beats(addr, length, size, burst, bus_bytes):
                value = rng.getrandbits(data_w)
                strobe = 0
                for byte_addr, lane in lanes:
                    if rng.random() < 0.8:
                        strobe |= 1 << lane
                        mask |= 1 << (byte_addr % LINE_BYTES)
                        data[byte_addr % LINE_BYTES] = (value >> (8 * lane)) & 0xFF
                beats.append((value, strobe))
        bursts.append(
            dict(id=rng.randrange(6), addr=addr, len=length - 1, size=size, burst=burst, error=error, mask=mask, data=data)
        )

    pending = {}
    taken = deque()
    entries = {}
    to_issue = deque()
    fetched = None
    answers = []
    aw_current = None
    w_current = None
    errors = []
    done = 0
    cycle = 0
    quiet = 0
    while quiet < 60 and cycle < 100000 and len(errors) < 10:
        await FallingEdge(dut.clk)
        cycle += 1
        awready = int(dut.s_axi_awready.value)
        wready = int(dut.s_axi_wready.value)
        bvalid = int(dut.s_axi_bvalid.value)
        alloc = int(dut.alloc_valid.value)
        burst_done = int(dut.ready_valid.value)

        # fetch result of the previous cycle
        if fetched is not None:
            record = entries[fetched]
            if int(dut.fetch_line.value) != record["addr"] // LINE_BYTES:
                errors.append("%d: fetched line wrong" % cycle)
            if int(dut.fetch_mask.value) != record["mask"]:
                errors.append("%d: mask %x, expected %x" % (cycle, int(dut.fetch_mask.value), record["mask"]))
            wdata = int(dut.fetch_wdata.value).to_bytes(LINE_BYTES, "little")
            for byte in range(LINE_BYTES):
                if (record["mask"] >> byte) & 1 and wdata[byte] != record["data"][byte]:
                    errors.append("%d: data byte %d wrong" % (cycle, byte))
                    break
            answers.append((cycle + rng.randint(1, 6), fetched))
            fetched = None

        # drive
        if aw_current is None and bursts and rng.random() < 0.8:
            aw_current = bursts.popleft()
        dut.s_axi_awvalid.value = int(aw_current is not None)
        if aw_current is not None:
            for field in ("id", "addr", "len", "size", "burst"):
                getattr(dut, "s_axi_aw" + field).value = aw_current[field]
        if w_current is None and beats and rng.random() < 0.8:
            w_current = beats.popleft()
        dut.s_axi_wvalid.value = int(w_current is not None)
        if w_current is not None:
            dut.s_axi_wdata.value = w_current[0]
            dut.s_axi_wstrb.value = w_current[1]
        ready = int(rng.random() < 0.7)
        dut.s_axi_bready.value = ready
        if to_issue and rng.random() < 0.7:
            fetched = to_issue.popleft()
            dut.fetch_valid.value = 1
            dut.fetch_index.value = fetched
        else:
            dut.fetch_valid.value = 0
        answers.sort()
        if answers and answers[0][0] <= cycle:
            _, handle = answers.pop(0)
            dut.tp_rsp_valid.value = 1
            dut.tp_rsp_write.value = 1
            dut.tp_rsp_handle.value = handle
            dut.tp_rsp_code.value = 0
            entries[handle]["answered"] = True
        else:
            dut.tp_rsp_valid.value = 0

        # handshakes
        if aw_current is not None and awready:
            pending.setdefault(aw_current["id"], deque()).append(aw_current)
            taken.append(aw_current)
            aw_current = None
        if w_current is not None and wready:
            w_current = None
        if alloc:
            entries[int(dut.alloc_index.value)] = taken.popleft()
        if burst_done:
            handle = int(dut.ready_index.value)
            record = entries[handle]
            if int(dut.ready_issue.value):
                to_issue.append(handle)
            else:
                record["answered"] = True
                if not (record["error"] or record["mask"] == 0):
                    errors.append("%d: burst with data answered locally" % cycle)
        if bvalid and ready:
            awid = int(dut.s_axi_bid.value)
            queue = pending.get(awid)
            if not queue:
                errors.append("%d: B for ID %d with nothing outstanding" % (cycle, awid))
                continue
            record = queue.popleft()
            if not record.get("answered"):
                errors.append("%d: B before the answer" % cycle)
            if int(dut.s_axi_bresp.value) != (SLVERR if record["error"] else OKAY):
                errors.append("%d: BRESP wrong" % cycle)
            done += 1
        idle = not bursts and aw_current is None and not any(pending.values())
        quiet = quiet + 1 if idle else 0

    assert not errors, "\n".join(errors)
    assert done == count, (done, count)
