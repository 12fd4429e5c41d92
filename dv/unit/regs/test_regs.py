"""Register block and configuration stops, against the register model."""

import cocotb

from regs_env import RegsBench, watchdog
from regs_model import ACT_WIDTHS, NUM_COUNTERS, NUM_MONITORS, PART_REGS, mask


async def make_bench(dut, init_done=True):
    bench = RegsBench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start(init_done)
    bench.log.info("variant %s", bench.variant.name)
    return bench


async def check_all_registers(bench, what, counters=True):
    """Reads every global, shadow, active and slice register against the model."""
    m, h = bench.model, bench.h
    for addr in (h.ID, h.CONFIG, h.EPOCH_LEN, h.COMMIT, h.IRQ_STATUS, h.IRQ_ENABLE, h.ERRLOG_STATUS,
                 h.ERRLOG_INFO, h.ERRLOG_ADDR_LO, h.ERRLOG_ADDR_HI, h.PARTID_ERR_COUNT):
        await bench.read_check(addr, "%s: register 0x%05x" % (what, addr))
    for monitor in range(NUM_MONITORS):
        for active in (False, True):
            await bench.read_check(m.umon_addr(monitor, active), "%s: UMON_BIND%s[%d]" % (
                what, "_ACTIVE" if active else "", monitor))
    for partid in range(bench.np):
        await bench.read_check(m.inst_addr(partid), "%s: INST_COUNT[%d]" % (what, partid))
        for name in PART_REGS:
            for active in (False, True):
                await bench.read_check(m.part_addr(partid, name, active), "%s: %s[%d].%s" % (
                    what, "PART_ACTIVE" if active else "PART_CFG", partid, name))
    if counters:
        for slice_index in range(bench.ns):
            for partid in range(bench.np):
                for counter in range(NUM_COUNTERS):
                    await bench.read_check(m.counter_addr(slice_index, partid, counter),
                                           "%s: slice %d PARTID %d counter %d" % (what, slice_index, partid, counter))
    bench.check_act(what, bench.act_snapshot(), m.active)


def random_valid_config(bench):
    """A shadow configuration that passes every COMMIT check, with junk in reserved bits."""
    rng, h, v = bench.random, bench.h, bench.variant
    configs = []
    reserve_left = 63
    guarantee_left = v.total_lines
    for _ in range(bench.np):
        reserve = rng.randint(0, min(4, reserve_left))
        reserve_left -= reserve
        cap = rng.randint(max(1, reserve), 64)
        ceiling = rng.randint(0, v.total_lines)
        guarantee = rng.randint(0, min(ceiling, guarantee_left, v.total_lines // bench.np))
        guarantee_left -= guarantee

        def bandwidth():
            if rng.random() < 0.4:
                return h.PART_BW_UNLIMITED | rng.getrandbits(16) << h.PART_BW_RATE_LSB | rng.getrandbits(
                    8) << h.PART_BW_BURST_LSB
            return rng.randint(1, 0xFFFF) << h.PART_BW_RATE_LSB | rng.randint(1, 255) << h.PART_BW_BURST_LSB

        junk = rng.getrandbits(32)
        configs.append({
            "GUARANTEE": guarantee | (junk & ~mask(19)),
            "CEILING": ceiling | (junk & ~mask(19)),
            "MSHR": reserve << h.PART_MSHR_RESERVE_LSB | cap << h.PART_MSHR_CAP_LSB | (junk & 0xFFFF8080),
            "FILL_BW": bandwidth() | (junk & 0x7F000000),
            "WB_BW": bandwidth(),
            "STASH_QUOTA": rng.getrandbits(32),
            "WEIGHT": rng.getrandbits(32),
            "OUTSTANDING": rng.randint(1, 128) << h.PART_OUT_READ_LSB | rng.randint(1, 32) << h.PART_OUT_WRITE_LSB
            | (junk & 0xFFC0FF00),
        })
    return configs


async def write_config(bench, configs):
    for partid, cfg in enumerate(configs):
        for name, value in cfg.items():
            await bench.write(bench.model.part_addr(partid, name), value)


async def set_epoch_len(bench, length):
    """Writes EPOCH_LEN and returns the cycle in which the write completed."""
    transfer = await bench.write(bench.h.EPOCH_LEN, length)
    return transfer.end


async def wait_until(bench, cycle):
    while bench.cycle < cycle:
        await bench.next_cycle()


async def poll_commit(bench, limit=400):
    """Reads COMMIT until PENDING clears, returns the value and the cycle."""
    start = bench.cycle
    while bench.cycle - start < limit:
        transfer = await bench.access(False, bench.h.COMMIT)
        if not transfer.rdata & bench.h.COMMIT_PENDING:
            return transfer.rdata, transfer.end
    bench.check.fail("COMMIT.PENDING clears within %d cycles" % limit, "clear", "still set")
    return transfer.rdata, transfer.end


class ActWatcher:
    """Samples every stop's active configuration each cycle and records changes."""

    def __init__(self, bench):
        self.bench = bench
        self.changes = []
        self.apply_pulses = []
        self.running = True
        self.last = self.raw()

    def raw(self):
        dut = self.bench.dut
        return tuple(getattr(dut, name).value.to_unsigned() for name in list(ACT_WIDTHS) + ["act_umon_bind"])

    def stop_values(self, raw):
        """Splits the raw vectors into one tuple per stop."""
        bench = self.bench
        widths = [bench.np * width for width in ACT_WIDTHS.values()] + [48]
        return [tuple(value >> (s * width) & mask(width) for value, width in zip(raw, widths))
                for s in range(bench.ns)]

    async def run(self):
        bench = self.bench
        while self.running:
            await bench.next_cycle()
            apply = bench.dut.act_apply.value.to_unsigned()
            if apply:
                self.apply_pulses.append((bench.cycle, apply))
            raw = self.raw()
            if raw != self.last:
                before = self.stop_values(self.last)
                after = self.stop_values(raw)
                changed = sum(1 << s for s in range(bench.ns) if before[s] != after[s])
                self.changes.append((bench.cycle, changed))
                self.last = raw


@cocotb.test(**watchdog(200000))
async def test_reset_values(dut):
    """ID, CONFIG and the reset value of every register and active output."""
    bench = await make_bench(dut)
    m, h = bench.model, bench.h

    for what, header_value, spec_value in m.header_constants():
        bench.check.equal("header %s" % what, header_value, spec_value)

    await bench.read_check(h.ID, "ID")
    await bench.read_check(h.CONFIG, "CONFIG")
    status = await bench.read(h.STATUS)
    bench.check.equal("STATUS after reset", status, h.STATUS_INIT_DONE)
    count = await bench.read(h.EPOCH_COUNT)
    bench.check.equal("EPOCH_COUNT after reset", count, 0)
    await check_all_registers(bench, "reset")

    for slice_index in range(bench.ns):
        await bench.read_check(m.slice_status_addr(slice_index), "SLICE_STATUS[%d]" % slice_index)
        for monitor in (0, NUM_MONITORS - 1):
            for offset in (0, h.UMON_SNAP_HIT_STRIDE * 15, h.UMON_SNAP_MISS, h.UMON_SNAP_DROPPED):
                await bench.read_check(m.snapshot_addr(slice_index, monitor, offset),
                                       "snapshot slice %d monitor %d +0x%x" % (slice_index, monitor, offset))
        for partid in range(bench.np):
            bench.check.equal("occupancy output slice %d PARTID %d" % (slice_index, partid),
                              bench.occupancy(slice_index, partid), 0)
    bench.check.equal("irq after reset", int(dut.irq.value), 0)
    bench.check.finish()


@cocotb.test(**watchdog(120000))
async def test_access_rules(dut):
    """PSLVERR for unmapped, misaligned and read-only accesses, reserved registers reading 0."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random

    # Reserved registers take writes without error and read 0
    reserved = []
    if bench.variant.has_pctl:
        reserved += [h.PCTL_CTRL, h.PCTL_MARGIN, h.PCTL_BASE_CPI, h.PCTL_MISS_PENALTY]
    for addr in reserved:
        await bench.read_check(addr, "reserved 0x%05x at reset" % addr)
        await bench.write(addr, 0xFFFFFFFF)
        await bench.read_check(addr, "reserved 0x%05x after write" % addr)
    read_only_reserved = []
    if bench.variant.has_pctl:
        read_only_reserved += [h.PCTL_STATUS, h.PCTL_FAIR_SPEEDUP, h.PCTL_QOS, h.PCTL_SCHEDULE, h.PCTL_CYCLES]
    for addr in read_only_reserved:
        await bench.write(addr, 0xFFFFFFFF)
        await bench.read_check(addr, "reserved 0x%05x after write" % addr)

    # Maintenance registers: fields only, GO with OP 0 refused, MAINT_STATUS read-only
    for addr in (h.MAINT_CMD, h.MAINT_ADDR_LO, h.MAINT_ADDR_HI, h.MAINT_END_LO, h.MAINT_END_HI,
                 h.MAINT_STATUS, h.SCRUB_INTERVAL):
        await bench.read_check(addr, "0x%05x at reset" % addr)
    await bench.write(h.MAINT_CMD, 0x7FFFFFFC)
    await bench.read_check(h.MAINT_CMD, "MAINT_CMD without GO")
    await bench.write(h.MAINT_CMD, h.MAINT_GO | 3 << h.MAINT_SCOPE_LSB)
    await bench.write(h.MAINT_CMD, h.MAINT_GO, strobe=0x8)
    await bench.read_check(h.MAINT_CMD, "MAINT_CMD after a refused GO")
    await bench.read_check(h.MAINT_STATUS, "MAINT_STATUS after a refused GO")
    await bench.write(h.MAINT_STATUS, 0xFFFFFFFF)
    for addr in (h.MAINT_ADDR_LO, h.MAINT_ADDR_HI, h.MAINT_END_LO, h.MAINT_END_HI, h.SCRUB_INTERVAL):
        await bench.write(addr, 0xFFFFFFFF)
        await bench.read_check(addr, "0x%05x after writing ones" % addr)
        await bench.write(addr, 0x12345678, strobe=0x5)
        await bench.read_check(addr, "0x%05x after a strobed write" % addr)
    await bench.write(h.SCRUB_INTERVAL, 0)
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after the maintenance writes")

    # COMMIT without GO and the write-only ERRLOG_POP
    await bench.write(h.COMMIT, 0xFFFFFFFE)
    await bench.read_check(h.COMMIT, "COMMIT after a write without GO")
    await bench.read_check(h.ERRLOG_POP, "ERRLOG_POP reads 0")

    # Read-only registers refuse writes and keep their value
    read_only = [h.ID, h.CONFIG, h.STATUS, h.EPOCH_COUNT, h.ERRLOG_STATUS, h.ERRLOG_INFO, h.ERRLOG_ADDR_LO,
                 h.ERRLOG_ADDR_HI, h.PARTID_ERR_COUNT, m.umon_addr(3, True), m.inst_addr(bench.np - 1),
                 m.counter_addr(bench.ns - 1, bench.np - 1, NUM_COUNTERS - 1), m.slice_status_addr(0),
                 m.snapshot_addr(1, 2, h.UMON_SNAP_MISS)]
    for name in PART_REGS:
        read_only.append(m.part_addr(rng.randrange(bench.np), name, active=True))
    for addr in read_only:
        await bench.write(addr, 0x5A5A5A5A)
        await bench.read_check(addr, "read-only 0x%05x after write" % addr)
    status = await bench.read(h.STATUS)
    bench.check.equal("STATUS after writes", status, h.STATUS_INIT_DONE)

    # Unmapped addresses: the low map word by word, the edges of every array and random ones
    candidates = set(range(0, 0x800, 4))
    for base, count, stride in ((h.INST_COUNT_BASE, 32, 4), (h.PART_CFG_BASE, 32, h.PART_STRIDE),
                                (h.PART_ACTIVE_BASE, 32, h.PART_STRIDE), (h.SLICE_BASE, 8, h.SLICE_STRIDE)):
        for index in (count // 2 - 1, count // 2, count - 1, count):
            candidates.add(base + index * stride)
    for slice_index in (0, bench.ns - 1, bench.ns, 7):
        window = h.SLICE_BASE + slice_index * h.SLICE_STRIDE
        for offset in (0x3C, 0x34, 0x38, 0x7F0, 0x7FC, 0x400, 0x800, 0x804, 0xBFC, 0xC44, 0xC48, 0xC7C, 0xF80, 0xFFC):
            candidates.add(window + offset)
    for _ in range(150):
        candidates.add(rng.getrandbits(20) & ~3)
    candidates |= {0x3FFC, 0x8000, 0xFFFFC, h.SLICE_BASE - 4, h.PART_ACTIVE_BASE + 0x400}
    unmapped = sorted(addr for addr in candidates if m.decode(addr) is None)
    bench.log.info("%d unmapped addresses", len(unmapped))
    for addr in unmapped:
        data = await bench.read(addr)
        bench.check.equal("read of unmapped 0x%05x" % addr, data, 0)
        await bench.write(addr, rng.getrandbits(32))

    # Misaligned accesses
    await bench.write(m.umon_addr(2), 0x80000011)
    await bench.write(h.IRQ_ENABLE, h.IRQ_ERRLOG)
    targets = [h.EPOCH_LEN, h.IRQ_ENABLE, h.ID, h.CONFIG, m.part_addr(1, "WEIGHT"), m.part_addr(2, "CEILING", True),
               m.umon_addr(2), m.slice_status_addr(0), m.counter_addr(0, 1, 1), h.ERRLOG_POP]
    for addr in targets:
        for offset in (1, 2, 3):
            data = await bench.read(addr + offset)
            bench.check.equal("read of misaligned 0x%05x" % (addr + offset), data, 0)
            await bench.write(addr + offset, 0x0000FFFF)

    # PPROT is ignored
    for prot in range(8):
        await bench.read_check(h.ID, "ID with PPROT %d" % prot)

    # Nothing above changed any register
    await check_all_registers(bench, "after refused writes", counters=False)
    bench.check.finish()


@cocotb.test(**watchdog(100000))
async def test_strobes(dut):
    """Read-write registers with every PSTRB pattern, reserved bits reading 0."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random
    reset_act = bench.act_snapshot()

    targets = [h.EPOCH_LEN, h.IRQ_ENABLE] + [m.umon_addr(i) for i in range(NUM_MONITORS)]
    for _ in range(400):
        if rng.random() < 0.8:
            addr = m.part_addr(rng.randrange(bench.np), rng.choice(PART_REGS))
        else:
            addr = rng.choice(targets)
        data = rng.getrandbits(32)
        if addr == h.EPOCH_LEN:
            data |= 0x100
        strobe = rng.randrange(16)
        await bench.write(addr, data, strobe)
        await bench.read_check(addr, "0x%05x after write 0x%08x strobe 0x%x" % (addr, data, strobe))

    # Shadow writes leave the active copies alone
    bench.check.true("active outputs unchanged by shadow writes", bench.act_snapshot() == reset_act, "reset values",
                     "changed")
    await check_all_registers(bench, "after strobed writes", counters=False)
    bench.check.finish()


@cocotb.test(**watchdog(150000))
async def test_commit_apply(dut):
    """Accepted COMMIT: applied at the next epoch boundary, in every stop in one cycle."""
    bench = await make_bench(dut)
    m, h = bench.model, bench.h
    length = 160

    for round_index in range(3):
        configs = random_valid_config(bench)
        await write_config(bench, configs)
        for monitor in range(NUM_MONITORS):
            await bench.write(m.umon_addr(monitor), bench.random.getrandbits(32))
        reasons, _ = m.commit_check()
        bench.check.equal("round %d: generated configuration is valid" % round_index, reasons, 0)

        # Place GO shortly after a boundary
        start = await set_epoch_len(bench, length)
        await wait_until(bench, start + 5)
        watcher = ActWatcher(bench)
        watch_task = cocotb.start_soon(watcher.run())
        go = await bench.write(h.COMMIT, h.COMMIT_GO)
        m.go()
        boundary = start + length
        bench.check.true("round %d: GO completes early in the epoch" % round_index,
                         boundary - go.end > bench.np + 20, "> NUM_PARTIDS + 20 cycles", boundary - go.end)

        # While pending
        await bench.read_check(h.COMMIT, "round %d: COMMIT while pending" % round_index)
        status = await bench.read(h.STATUS)
        bench.check.equal("round %d: STATUS while pending" % round_index, status,
                          h.STATUS_INIT_DONE | h.STATUS_COMMIT_PENDING)
        partid = bench.random.randrange(bench.np)
        await bench.write(m.part_addr(partid, "WEIGHT"), 0x77)
        await bench.write(m.umon_addr(1), 0x8000001F)
        await bench.write(h.COMMIT, h.COMMIT_GO)
        await bench.read_check(h.COMMIT, "round %d: COMMIT after a second GO" % round_index)
        await bench.read_check(m.part_addr(partid, "WEIGHT"), "round %d: shadow write while pending" % round_index)
        await bench.read_check(m.part_addr(partid, "WEIGHT", True), "round %d: active before apply" % round_index)

        if round_index == 2:
            # A write to EPOCH_LEN while pending restarts the epoch and delays the apply
            restart = await set_epoch_len(bench, length // 2)
            boundary = restart + length // 2

        await wait_until(bench, boundary + 12)
        watcher.running = False
        await watch_task
        m.apply()

        # One change, in every stop at once, with act_apply in that cycle
        everyone = mask(bench.ns)
        what = "round %d" % round_index
        bench.log.info("%s: boundary %d, changes %s, act_apply %s", what, boundary, watcher.changes,
                       watcher.apply_pulses)
        if bench.check.equal("%s: cycles with an active change" % what, len(watcher.changes), 1):
            cycle, stops = watcher.changes[0]
            bench.check.equal("%s: stops changing together" % what, stops, everyone)
            bench.check.true("%s: apply at the epoch boundary" % what, boundary - 1 <= cycle <= boundary + 4,
                             "cycle %d to %d" % (boundary - 1, boundary + 4), cycle)
            bench.check.equal("%s: act_apply pulses" % what, watcher.apply_pulses, [(cycle, everyone)])
        bench.check_act(what + " after apply", bench.act_snapshot(), m.active)
        await bench.read_check(h.COMMIT, "%s: COMMIT after apply" % what)
        status = await bench.read(h.STATUS)
        bench.check.equal("%s: STATUS after apply" % what, status, h.STATUS_INIT_DONE)
        for partid in range(bench.np):
            for name in PART_REGS:
                await bench.read_check(m.part_addr(partid, name, True), "%s: PART_ACTIVE[%d].%s" % (what, partid, name))
        for monitor in range(NUM_MONITORS):
            await bench.read_check(m.umon_addr(monitor, True), "%s: UMON_BIND_ACTIVE[%d]" % (what, monitor))

    # A COMMIT that changes nothing still applies
    start = await set_epoch_len(bench, 80)
    watcher = ActWatcher(bench)
    watch_task = cocotb.start_soon(watcher.run())
    await bench.write(h.COMMIT, h.COMMIT_GO)
    m.go()
    await bench.read_check(h.COMMIT, "unchanged COMMIT while pending")
    value, _ = await poll_commit(bench)
    watcher.running = False
    await watch_task
    m.apply()
    bench.check.equal("unchanged COMMIT result", value, m.commit)
    bench.check.equal("unchanged COMMIT: active changes", watcher.changes, [])
    bench.check.equal("unchanged COMMIT: act_apply pulses in every stop", len(watcher.apply_pulses), 1)
    if watcher.apply_pulses:
        bench.check.equal("unchanged COMMIT: act_apply stops", watcher.apply_pulses[0][1], mask(bench.ns))
    bench.check.finish()


def reject_cases(bench):
    """(name, {partid: {register: value}}) pairs, each against the reset configuration."""
    h, total = bench.h, bench.variant.total_lines
    np = bench.np
    rng = bench.random

    def mshr(reserve, cap):
        return reserve << h.PART_MSHR_RESERVE_LSB | cap << h.PART_MSHR_CAP_LSB

    def outstanding(read, write):
        return read << h.PART_OUT_READ_LSB | write << h.PART_OUT_WRITE_LSB

    def bw(rate, burst, unlimited):
        return rate << h.PART_BW_RATE_LSB | burst << h.PART_BW_BURST_LSB | (h.PART_BW_UNLIMITED if unlimited else 0)

    p = rng.randrange(1, np - 1)
    return [
        ("reservations 40 + 30", {2: {"MSHR": mshr(40, 64)}, 5: {"MSHR": mshr(30, 64)}}),
        ("reservations 32 + 32", {1: {"MSHR": mshr(32, 40)}, np - 1: {"MSHR": mshr(32, 32)}}),
        ("reservations 31 + 32", {1: {"MSHR": mshr(31, 40)}, np - 1: {"MSHR": mshr(32, 32)}}),
        ("reservation over cap", {p: {"MSHR": mshr(10, 5)}}),
        ("reservation equal to cap", {p: {"MSHR": mshr(6, 6)}}),
        ("cap 0", {p: {"MSHR": mshr(0, 0)}}),
        ("cap 65", {p: {"MSHR": mshr(0, 65)}}),
        ("cap 127, reservation 70", {p: {"MSHR": mshr(70, 127)}}),
        ("cap 1", {np - 1: {"MSHR": mshr(1, 1)}}),
        ("guarantee over ceiling", {p: {"GUARANTEE": 1001, "CEILING": 1000}}),
        ("guarantee equal to ceiling", {p: {"GUARANTEE": 1000, "CEILING": 1000}}),
        ("guarantee sum over total", {0: {"GUARANTEE": total // 2}, p: {"GUARANTEE": total // 2 + 1}}),
        ("guarantee sum equal to total", {0: {"GUARANTEE": total // 2}, np - 1: {"GUARANTEE": total // 2}}),
        ("ceiling over total", {p: {"CEILING": total + 1}}),
        ("ceiling at field maximum", {np - 1: {"CEILING": mask(19)}}),
        ("guarantee and ceiling over total", {p: {"CEILING": total + 8, "GUARANTEE": total + 8}}),
        ("read limit 0", {p: {"OUTSTANDING": outstanding(0, 32)}}),
        ("read limit 129", {p: {"OUTSTANDING": outstanding(129, 32)}}),
        ("write limit 0", {p: {"OUTSTANDING": outstanding(128, 0)}}),
        ("write limit 33", {p: {"OUTSTANDING": outstanding(1, 33)}}),
        ("limits 1 and 1", {p: {"OUTSTANDING": outstanding(1, 1)}}),
        ("fill rate 0", {p: {"FILL_BW": bw(0, 16, False)}}),
        ("writeback burst 0", {p: {"WB_BW": bw(0x100, 0, False)}}),
        ("regulated rate 1 burst 1", {p: {"FILL_BW": bw(1, 1, False), "WB_BW": bw(1, 1, False)}}),
        ("unlimited with rate and burst 0", {p: {"FILL_BW": bw(0, 0, True), "WB_BW": bw(0, 0, True)}}),
        ("several rules", {
            np - 1: {"GUARANTEE": 5, "CEILING": 4},
            p: {"OUTSTANDING": outstanding(0, 0), "WB_BW": bw(0, 3, False)},
            p + 1: {"MSHR": mshr(64, 64)},
            0: {"MSHR": mshr(1, 64)},
        }),
    ]


@cocotb.test(**watchdog(150000))
async def test_commit_reject(dut):
    """Every COMMIT rule with its reason bit, first PARTID and interrupt."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random
    await set_epoch_len(bench, 24)
    await bench.write(h.IRQ_ENABLE, h.IRQ_COMMIT_REJ)

    cases = reject_cases(bench)
    for index in range(6):
        changes = {}
        for _ in range(rng.randint(1, 4)):
            partid = rng.randrange(bench.np)
            name = rng.choice(PART_REGS)
            changes.setdefault(partid, {})[name] = rng.getrandbits(32) & rng.choice((0xFF, 0xFFFF, 0x7FFFF,
                                                                                     0x80FFFFFF, 0x3F00FF))
        cases.append(("random %d" % index, changes))

    for name, changes in cases:
        for partid, values in changes.items():
            for register, value in values.items():
                await bench.write(m.part_addr(partid, register), value)
        expected_reasons, expected_first = m.commit_check()
        before = bench.act_snapshot()
        await bench.write(h.COMMIT, h.COMMIT_GO)
        accepted = m.go()
        checking = await bench.read(h.COMMIT)
        bench.check.equal("%s: COMMIT while the check runs" % name, checking, h.COMMIT_PENDING)
        value, _ = await poll_commit(bench)
        if accepted:
            m.apply()
        bench.log.info("%s: reasons 0x%x first %s, COMMIT 0x%08x", name, expected_reasons, expected_first, value)
        bench.check.equal("%s: COMMIT" % name, value, m.commit)
        if accepted:
            bench.check_act(name + " (accepted)", bench.act_snapshot(), m.active)
        else:
            bench.check.true("%s: nothing applied" % name, bench.act_snapshot() == before, "unchanged", "changed")
            await bench.read_check(h.IRQ_STATUS, "%s: IRQ_STATUS" % name)
            await bench.next_cycle(2)
            bench.check.equal("%s: irq" % name, int(dut.irq.value), 1)
            await bench.write(h.IRQ_STATUS, h.IRQ_COMMIT_REJ)
            await bench.next_cycle(3)
            bench.check.equal("%s: irq after clear" % name, int(dut.irq.value), 0)
        for partid in changes:
            await bench.read_check(m.part_addr(partid, "MSHR", True), "%s: PART_ACTIVE[%d].MSHR" % (name, partid))

        # Back to the reset configuration
        for partid, values in changes.items():
            for register in values:
                await bench.write(m.part_addr(partid, register), m.part_reset[register])
    bench.check.finish()


def consistent_offsets(samples, start, length, base, offsets=range(-4, 5)):
    """Offsets d for which count(r) = base + floor((r - start - d) / length) fits every sample."""
    good = []
    for offset in offsets:
        if all(count == base + max(0, (cycle - start - offset) // length) for cycle, count in samples):
            good.append(offset)
    return good


@cocotb.test(**watchdog(60000))
async def test_epochs(dut):
    """EPOCH_LEN and EPOCH_COUNT: period, restart on write and a length of 0."""
    bench = await make_bench(dut)
    h = bench.h
    phases = {}

    for length in (7, 13, 40, 3):
        await set_epoch_len(bench, 100000)
        base = await bench.read(h.EPOCH_COUNT)
        start = await set_epoch_len(bench, length)
        samples = []
        while bench.cycle < start + 6 * length + 10:
            transfer = await bench.access(False, h.EPOCH_COUNT)
            samples.append((transfer.end, transfer.rdata))
        offsets = consistent_offsets(samples, start, length, base)
        bench.log.info("EPOCH_LEN %d: boundary offsets %s", length, offsets)
        bench.check.true("EPOCH_LEN %d: EPOCH_COUNT follows one boundary every %d cycles" % (length, length),
                         bool(offsets), "an offset in -4..4", samples)
        phases[length] = offsets

    common = set.intersection(*(set(offsets) for offsets in phases.values()))
    bench.check.true("boundary phase is the same for every length", bool(common), "one offset", phases)

    # A length of 0 acts as 1
    for length in (1, 0):
        start = await set_epoch_len(bench, length)
        first = await bench.access(False, h.EPOCH_COUNT)
        await bench.next_cycle(20)
        second = await bench.access(False, h.EPOCH_COUNT)
        bench.check.equal("EPOCH_LEN %d: boundaries over %d cycles" % (length, second.end - first.end),
                          second.rdata - first.rdata, second.end - first.end)
    bench.check.finish()


@cocotb.test(**watchdog(60000))
async def test_inst_count(dut):
    """INST_COUNT from the sideband across epoch boundaries and an EPOCH_LEN write."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random
    records = []
    length = 48
    partids = list(range(bench.np)) + ([16, 17, 31] if bench.np == 16 else [])
    driving = [True]

    async def sideband():
        while driving[0]:
            if rng.random() < 0.9:
                partid = rng.choice(partids)
                count = rng.getrandbits(16)
                bench.inst_record(partid, count)
                records.append((bench.cycle, partid, count))
            await bench.next_cycle()

    start = await set_epoch_len(bench, length)
    task = cocotb.start_soon(sideband())
    reads = []

    async def read_some(until):
        while bench.cycle < until:
            partid = rng.randrange(bench.np)
            transfer = await bench.access(False, m.inst_addr(partid))
            reads.append((transfer.end, partid, transfer.rdata))

    await read_some(start + 5 * length + 7)

    # Restart the epoch part way through
    restart = await set_epoch_len(bench, length + 16)
    await read_some(restart + 4 * (length + 16))
    driving[0] = False
    await task

    def boundaries(offset):
        first = [start + k * length + offset for k in range(1, 100) if start + k * length + offset < restart]
        second = [restart + k * (length + 16) + offset for k in range(1, 10)]
        return first + second

    def expected(phase, cycle, partid):
        offset, lag = phase
        done = [b for b in boundaries(offset) if b + lag <= cycle]
        if not done:
            return 0
        last = done[-1]
        previous = max([b for b in boundaries(offset) if b < last], default=start - 10**6)
        if partid >= bench.np:
            return 0
        return sum(count for when, p, count in records if p == partid and previous < when <= last) & mask(32)

    # The boundary phase and the read lag are not fixed by the ports, so any
    # pair in a small window may explain the reads.
    phases = [(offset, lag) for offset in range(-3, 4) for lag in range(0, 4)]
    good = [phase for phase in phases if all(expected(phase, c, p) == v for c, p, v in reads)]
    bench.log.info("%d records, %d reads, consistent (offset, lag) %s", len(records), len(reads), good)
    if not good:
        best = min(phases, key=lambda phase: sum(expected(phase, c, p) != v for c, p, v in reads))
        wrong = [(c, p, v, expected(best, c, p)) for c, p, v in reads if expected(best, c, p) != v]
        for cycle, partid, value, want in wrong[:5]:
            bench.check.fail("INST_COUNT[%d] read at cycle %d (offset, lag %s)" % (partid, cycle, best), want, value)
        bench.check.fail("INST_COUNT reads matching one boundary phase", "all %d" % len(reads),
                         "%d wrong at best" % len(wrong))

    # Records of an out-of-range PARTID must not alias
    if bench.np == 16:
        bench.check.true("edge records with PARTID 16 or more present", any(p >= 16 for _, p, _ in records))
    bench.check.finish()


# Kinds counted for the requester at T4, which carry one PARTID in a cycle, and the rest
REQUESTER_KINDS = [1, 2, 3, 4, 5, 6, 8, 12]
OTHER_KINDS = [7, 9, 10, 11, 14]


def random_events(bench):
    """Events of one cycle in one stop: requester kinds with one PARTID, others with their own."""
    rng = bench.random
    owner = rng.randrange(bench.np)
    events = {kind: owner for kind in rng.sample(REQUESTER_KINDS, rng.randint(0, 3))}
    for kind in rng.sample(OTHER_KINDS, rng.randint(0, 3)):
        events[kind] = rng.randrange(bench.np)
    return events


@cocotb.test(**watchdog(150000))
async def test_slice_counters(dut):
    """Per-slice counters and occupancy from stop events, read through the slice windows."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random

    for _ in range(400):
        for slice_index in range(bench.ns):
            if rng.random() < 0.7:
                bench.count_events(slice_index, random_events(bench))
            occupancy = m.counters[slice_index]
            inc = rng.randrange(bench.np) if rng.random() < 0.6 else None
            dec = None
            if rng.random() < 0.4:
                dec = rng.randrange(bench.np)
                if occupancy[dec][0] == 0 and dec != inc:
                    dec = None
            bench.occupancy_events(slice_index, inc, dec)
        await bench.next_cycle()
    # long enough for every ring stop to publish every PARTID, so VIEW is exact
    await bench.next_cycle((bench.np + 2) * bench.ns)

    for slice_index in range(bench.ns):
        for partid in range(bench.np):
            bench.check.equal("occupancy output slice %d PARTID %d" % (slice_index, partid),
                              bench.occupancy(slice_index, partid), m.counters[slice_index][partid][0] & mask(16))
            for counter in range(NUM_COUNTERS):
                await bench.read_check(m.counter_addr(slice_index, partid, counter),
                                       "slice %d PARTID %d counter %d" % (slice_index, partid, counter))
        addr = m.counter_addr(slice_index, rng.randrange(bench.np), 15)
        data = await bench.read(addr)
        bench.check.equal("read of counter slot 15", data, 0)

    # Reads racing events of the read PARTID in every cycle, then of two PARTIDs in a
    # random pattern with several requester kinds at once. Each read holds every event
    # decided before its PSEL rose and none decided after its PREADY.
    slice_index = rng.randrange(bench.ns)
    partid = rng.randrange(bench.np)
    other = (partid + 1 + rng.randrange(bench.np - 1)) % bench.np
    for phase in ("every cycle", "two PARTIDs"):
        driving = [True]
        start_count = {kind: m.counters[slice_index][partid][kind] for kind in REQUESTER_KINDS}
        event_cycles = {kind: [] for kind in REQUESTER_KINDS}

        async def events():
            while driving[0]:
                if phase == "every cycle":
                    kinds, owner = [1], partid
                else:
                    kinds = rng.sample(REQUESTER_KINDS, rng.randint(1, 3))
                    owner = partid if rng.random() < 0.6 else other
                if phase == "every cycle" or rng.random() < 0.8:
                    bench.count_events(slice_index, {kind: owner for kind in kinds})
                    if owner == partid:
                        for kind in kinds:
                            event_cycles[kind].append(bench.cycle)
                await bench.next_cycle()

        task = cocotb.start_soon(events())
        for index in range(24):
            kind = 1 if phase == "every cycle" else REQUESTER_KINDS[index % len(REQUESTER_KINDS)]
            transfer = await bench.access(False, m.counter_addr(slice_index, partid, kind))
            low = start_count[kind] + sum(1 for cycle in event_cycles[kind] if cycle < transfer.start)
            high = start_count[kind] + sum(1 for cycle in event_cycles[kind] if cycle <= transfer.end)
            bench.check.true("%s: read %d of counter %d between the counts at PSEL and PREADY" % (
                phase, index, kind), low <= transfer.rdata <= high, "%d..%d" % (low, high), transfer.rdata)
        driving[0] = False
        await task
        await bench.next_cycle(4)
        for kind in REQUESTER_KINDS:
            await bench.read_check(m.counter_addr(slice_index, partid, kind), "%s: counter %d after racing "
                                   "events" % (phase, kind))
            await bench.read_check(m.counter_addr(slice_index, other, kind), "%s: counter %d of the other "
                                   "PARTID" % (phase, kind))
    bench.check.finish()


@cocotb.test(**watchdog(40000))
async def test_slice_init_wait(dut):
    """Slice reads wait for init_done, global reads do not, and the status bits."""
    bench = await make_bench(dut, init_done=False)
    m, h, rng = bench.model, bench.h, bench.random

    status = await bench.read(h.STATUS)
    bench.check.equal("STATUS before the walks end", status, 0)
    transfer = await bench.access(False, h.ID)
    bench.check.true("global read during the walk completes quickly", transfer.end - transfer.start < 64, "< 64",
                     transfer.end - transfer.start)

    order = list(range(bench.ns))
    rng.shuffle(order)
    done = 0
    for slice_index in order:
        addr = m.counter_addr(slice_index, bench.np - 1, 2)
        task = cocotb.start_soon(bench.access(False, addr))
        await bench.next_cycle(100)
        bench.check.true("slice %d read waits while init_done is low" % slice_index, not task.done(), "waiting",
                         "completed")
        release = bench.cycle
        done |= 1 << slice_index
        bench.set_init_done(done)
        transfer = await task
        bench.check.true("slice %d read completes after init_done" % slice_index, transfer.end - release <= 64,
                         "<= 64 cycles", transfer.end - release)
        bench.check.equal("slice %d counter read after the wait" % slice_index, transfer.rdata, 0)
        bench.check.equal("slice %d read PSLVERR" % slice_index, transfer.error, 0)
        bench.count_events(slice_index, {2: bench.np - 1})
        await bench.next_cycle(3)
        await bench.read_check(addr, "slice %d counter after an event" % slice_index)
        m.slice_status[slice_index] = h.SLICE_STATUS_INIT_DONE
        await bench.read_check(m.slice_status_addr(slice_index), "SLICE_STATUS[%d] after init" % slice_index)
        status = await bench.read(h.STATUS)
        expected = h.STATUS_INIT_DONE if done == mask(bench.ns) else 0
        bench.check.equal("STATUS.INIT_DONE with slices 0x%x done" % done, status, expected)

    # IDLE follows the slice
    for _ in range(3):
        idle = rng.getrandbits(bench.ns)
        bench.set_level("slice_idle", idle)
        await bench.next_cycle(3)
        for slice_index in range(bench.ns):
            m.slice_status[slice_index] = h.SLICE_STATUS_INIT_DONE | (h.SLICE_STATUS_IDLE if idle >> slice_index & 1
                                                                      else 0)
            await bench.read_check(m.slice_status_addr(slice_index), "SLICE_STATUS[%d] idle 0x%x" % (slice_index, idle))
    bench.check.finish()


async def pop_all(bench, what, expected):
    """Reads and pops the whole log, comparing with expected entries in order."""
    m, h = bench.model, bench.h
    for index, entry in enumerate(expected):
        info = await bench.read(h.ERRLOG_INFO)
        low = await bench.read(h.ERRLOG_ADDR_LO)
        high = await bench.read(h.ERRLOG_ADDR_HI)
        bench.check.equal("%s: entry %d INFO" % (what, index), info, m.info_value(entry))
        bench.check.equal("%s: entry %d ADDR_LO" % (what, index), low, entry["line"] << 6 & mask(32))
        bench.check.equal("%s: entry %d ADDR_HI" % (what, index), high, entry["line"] << 6 >> 32 & mask(8))
        await bench.write(h.ERRLOG_POP, h.ERRLOG_POP_HEAD)


async def read_log(bench):
    """Pops the whole log and returns its entries as (INFO, ADDR_LO, ADDR_HI)."""
    h = bench.h
    count = await bench.read(h.ERRLOG_STATUS) & h.ERRLOG_COUNT_MASK
    entries = []
    for _ in range(count):
        entries.append((await bench.read(h.ERRLOG_INFO), await bench.read(h.ERRLOG_ADDR_LO),
                        await bench.read(h.ERRLOG_ADDR_HI)))
        await bench.write(h.ERRLOG_POP, h.ERRLOG_POP_HEAD, check_error=False)
    bench.model.errlog.clear()
    return entries


@cocotb.test(**watchdog(60000))
async def test_error_log(dut):
    """Error entries from several slices: order, fields, pop, overflow and lost entries."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random
    await bench.write(h.IRQ_ENABLE, h.IRQ_ERRLOG | h.IRQ_LOG_OVF)

    # Spaced entries keep their order
    entries = []
    for index in range(10):
        slice_index = rng.randrange(bench.ns)
        entry = bench.random_entry(slice_index, kind=index % 9 + 1)
        bench.error_events(slice_index, {rng.randrange(3): entry})
        m.push_error(entry)
        entries.append(entry)
        await bench.next_cycle(12)
    await bench.read_check(h.ERRLOG_STATUS, "ERRLOG_STATUS after 10 entries")
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after 10 entries")
    bench.check.equal("irq with ERRLOG enabled", int(dut.irq.value), 1)
    await pop_all(bench, "ten entries", entries)
    m.errlog.clear()
    await bench.read_check(h.ERRLOG_STATUS, "ERRLOG_STATUS after popping")
    for addr in (h.ERRLOG_INFO, h.ERRLOG_ADDR_LO, h.ERRLOG_ADDR_HI):
        await bench.read_check(addr, "empty log reads 0 at 0x%05x" % addr)
    await bench.write(h.ERRLOG_POP, h.ERRLOG_POP_HEAD | h.ERRLOG_CLEAR_OVF)
    await bench.read_check(h.ERRLOG_STATUS, "pop of an empty log")
    await bench.write(h.IRQ_STATUS, 0x3F)

    # Seventeen spaced entries: the last is dropped
    entries = []
    for index in range(17):
        slice_index = index % bench.ns
        entry = bench.random_entry(slice_index)
        bench.error_events(slice_index, {index % 3: entry})
        m.push_error(entry)
        entries.append(entry)
        await bench.next_cycle(8)
    await bench.read_check(h.ERRLOG_STATUS, "ERRLOG_STATUS after 17 entries")
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after 17 entries")
    await bench.write(h.ERRLOG_POP, h.ERRLOG_POP_HEAD, strobe=0xE)
    await bench.read_check(h.ERRLOG_STATUS, "POP_HEAD with lane 0 not strobed")
    await bench.write(h.ERRLOG_POP, h.ERRLOG_CLEAR_OVF)
    await bench.read_check(h.ERRLOG_STATUS, "ERRLOG_STATUS after CLEAR_OVF")
    await pop_all(bench, "overflowed log", entries[:16])
    m.errlog.clear()
    await bench.write(h.IRQ_STATUS, h.IRQ_LOG_OVF)
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after clearing LOG_OVF")

    # One entry from every slice in one cycle: one each, round-robin
    for sources in (1, 2):
        await bench.write(h.ERRLOG_POP, h.ERRLOG_CLEAR_OVF)
        pushed = {}
        for slice_index in range(bench.ns):
            burst = {source: bench.random_entry(slice_index) for source in range(sources)}
            bench.error_events(slice_index, burst)
            pushed[slice_index] = burst
        lost = 0
        for _ in range(40):
            await bench.next_cycle()
            lost |= bench.dut.err_lost.value.to_unsigned()
        status = await bench.read(h.ERRLOG_STATUS)
        logged = await read_log(bench)
        slices = [info >> h.ERRLOG_SLICE_LSB & 7 for info, _, _ in logged]
        bench.log.info("%d per slice in one cycle: slices in log order %s, err_lost 0x%x, status 0x%x", sources,
                       slices, lost, status)
        what = "%d entries from every slice in one cycle" % sources
        total = sources * bench.ns
        if total <= 16:
            bench.check.true("%s: all logged or OVERFLOW set" % what,
                             len(logged) == total or status & h.ERRLOG_OVERFLOW, total, "%d, status 0x%x" % (
                                 len(logged), status))
        else:
            bench.check.equal("%s: log full" % what, len(logged), 16)
        if lost:
            bench.check.true("%s: err_lost sets OVERFLOW" % what, status & h.ERRLOG_OVERFLOW, "set", "clear")
        first_round = slices[:bench.ns]
        bench.check.true("%s: round-robin over slices" % what,
                         sorted(first_round) == list(range(bench.ns)) or len(first_round) < bench.ns,
                         "each slice once", slices)
        for (info, low, high), slice_index in zip(logged, slices):
            match = [e for e in pushed.get(slice_index, {}).values() if m.info_value(e) == info and
                     e["line"] << 6 & mask(32) == low and e["line"] << 6 >> 32 == high]
            bench.check.true("%s: logged entry 0x%08x was pushed" % (what, info), bool(match), "a pushed entry",
                             hex(info))

    # A long burst from every source: the log keeps its oldest entries in slice order
    await bench.write(h.ERRLOG_POP, h.ERRLOG_CLEAR_OVF)
    await bench.write(h.IRQ_STATUS, 0x3F)
    pushed = {s: [] for s in range(bench.ns)}
    lost = 0
    for _ in range(12):
        for slice_index in range(bench.ns):
            burst = {source: bench.random_entry(slice_index) for source in range(3)}
            bench.error_events(slice_index, burst)
            pushed[slice_index].append(burst)
        await bench.next_cycle()
        lost |= bench.dut.err_lost.value.to_unsigned()
    for _ in range(60):
        await bench.next_cycle()
        lost |= bench.dut.err_lost.value.to_unsigned()
    bench.log.info("long burst: err_lost seen from slices 0x%x", lost)
    status = await bench.read(h.ERRLOG_STATUS)
    bench.check.equal("long burst: ERRLOG_STATUS", status, 16 | h.ERRLOG_OVERFLOW)
    irq_status = await bench.read(h.IRQ_STATUS)
    bench.check.equal("long burst: IRQ_STATUS", irq_status, h.IRQ_ERRLOG | h.IRQ_LOG_OVF)
    logged = await read_log(bench)
    for slice_index in range(bench.ns):
        cycles = []
        for info, low, high in logged:
            if info >> h.ERRLOG_SLICE_LSB & 7 != slice_index:
                continue
            for number, burst in enumerate(pushed[slice_index]):
                if any(m.info_value(e) == info and e["line"] << 6 & mask(32) == low for e in burst.values()):
                    cycles.append(number)
                    break
            else:
                cycles.append(None)
        bench.check.true("long burst: slice %d entries pushed and in order" % slice_index,
                         None not in cycles and cycles == sorted(cycles), "cycle numbers rising", cycles)
    bench.check.finish()


@cocotb.test(**watchdog(20000))
async def test_error_log_one_slice(dut):
    """Entries from the three sources of one slice: arrival order, loss and overflow."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random

    # Fifteen entries from one slice in five cycles fit the log, so anything
    # missing was lost in the stop and must show as an overflow.
    slice_index = rng.randrange(bench.ns)
    pushed = []
    lost = 0
    for _ in range(5):
        burst = {source: bench.random_entry(slice_index) for source in range(3)}
        bench.error_events(slice_index, burst)
        pushed.append(burst)
        await bench.next_cycle()
        lost |= bench.dut.err_lost.value.to_unsigned()
    for _ in range(40):
        await bench.next_cycle()
        lost |= bench.dut.err_lost.value.to_unsigned()
    status = await bench.read(h.ERRLOG_STATUS)
    irq_status = await bench.read(h.IRQ_STATUS)
    logged = await read_log(bench)
    bench.log.info("15 entries from slice %d: %d logged, err_lost 0x%x, status 0x%x", slice_index, len(logged), lost,
                   status)
    what = "15 entries from slice %d" % slice_index
    if len(logged) == 15:
        bench.check.equal("%s: all logged, no err_lost" % what, lost, 0)
        bench.check.equal("%s: ERRLOG_STATUS" % what, status, 15)
    else:
        bench.check.equal("%s: err_lost for the missing entries" % what, lost, 1 << slice_index)
        bench.check.equal("%s: ERRLOG_STATUS" % what, status, len(logged) | h.ERRLOG_OVERFLOW)
        bench.check.equal("%s: IRQ_STATUS" % what, irq_status, h.IRQ_ERRLOG | h.IRQ_LOG_OVF)
    order = []
    sources = []
    for info, low, _ in logged:
        found = [(n, source) for n, burst in enumerate(pushed) for source, e in burst.items()
                 if m.info_value(e) == info and e["line"] << 6 & mask(32) == low]
        order.append(found[0][0] if found else None)
        sources.append(found[0][1] if found else None)
    bench.log.info("%s: push cycle and source of each logged entry %s", what, list(zip(order, sources)))
    bench.check.true("%s: entries pushed and in order" % what, None not in order and order == sorted(order),
                     "cycle numbers rising", order)
    bench.check.finish()


@cocotb.test(**watchdog(40000))
async def test_irq(dut):
    """IRQ_ENABLE, IRQ_STATUS write-one-to-clear, the irq pin and PARTID_ERR_COUNT."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random

    await bench.write(h.IRQ_ENABLE, 0xFFFFFFFF)
    await bench.read_check(h.IRQ_ENABLE, "IRQ_ENABLE with every bit written")
    await bench.write(h.IRQ_ENABLE, 0)
    await bench.next_cycle(3)
    bench.check.equal("irq with nothing pending", int(dut.irq.value), 0)

    # PARTID errors from several slices, counted each
    for _ in range(6):
        bits = rng.randint(1, mask(bench.ns))
        bench.pulse("slice_partid_err", bits)
        m.partid_err_count += bin(bits).count("1")
        await bench.next_cycle(rng.randint(1, 3))
    await bench.next_cycle(4)
    m.irq_status |= h.IRQ_PARTID_ERR
    await bench.read_check(h.PARTID_ERR_COUNT, "PARTID_ERR_COUNT")
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after PARTID errors")
    bench.check.equal("irq with PARTID_ERR disabled", int(dut.irq.value), 0)

    # irq follows IRQ_ENABLE one cycle after the register
    async def irq_edge(level, limit=8):
        for step in range(1, limit):
            await bench.next_cycle()
            if int(dut.irq.value) == level:
                return step
        return None

    transfer = await bench.write(h.IRQ_ENABLE, h.IRQ_PARTID_ERR)
    settle = bench.cycle - transfer.end
    rise = await irq_edge(1)
    rise = rise + settle if rise else None
    # The ports do not show in which cycle of the access the register itself
    # changes, so the one-cycle rule is checked as a bound only.
    bench.check.true("irq rises after IRQ_ENABLE is written", rise in (1, 2, 3), "1 to 3 cycles after the write", rise)

    # Lane 0 not strobed clears nothing, then a clear
    await bench.write(h.IRQ_STATUS, 0xFFFFFFFF, strobe=0xE)
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after a clear without lane 0")
    await bench.write(h.IRQ_STATUS, 0)
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after writing 0")
    transfer = await bench.write(h.IRQ_STATUS, h.IRQ_PARTID_ERR)
    settle = bench.cycle - transfer.end
    fall = await irq_edge(0)
    fall = fall + settle if fall else None
    bench.check.true("irq falls after IRQ_STATUS is cleared", fall in (1, 2, 3), "1 to 3 cycles after the write", fall)
    await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS after clear")

    # Latency from a PARTID error to irq
    await bench.next_cycle()
    pulse_cycle = bench.cycle
    bench.pulse("slice_partid_err", 1)
    if await irq_edge(1, limit=12) is None:
        bench.check.fail("irq after a PARTID error", "rises within 12 cycles", "stays low")
    set_latency = bench.cycle - pulse_cycle - 2
    m.partid_err_count += 1
    bench.log.info("irq rise %d cycles after the PARTID error, clear takes effect %d after completion",
                   set_latency + 2, fall - 2 if fall else -1)
    transfer = await bench.write(h.IRQ_STATUS, h.IRQ_PARTID_ERR)
    issue_to_end = transfer.end - transfer.issued
    await irq_edge(0)

    # An event in the cycle of the clear leaves the bit set
    if fall:
        clear_delay = fall - 2
        for shift in (-1, 0, 1):
            await bench.next_cycle(3)
            issue = bench.cycle
            clear_cycle = issue + issue_to_end + clear_delay
            pulse_at = clear_cycle - set_latency + shift
            task = cocotb.start_soon(bench.write(h.IRQ_STATUS, h.IRQ_PARTID_ERR))
            if pulse_at < issue:
                bench.check.fail("event timing for the clear race", "pulse after issue", pulse_at - issue)
                await task
                break
            await wait_until(bench, pulse_at)
            bench.pulse("slice_partid_err", 1)
            m.partid_err_count += 1
            transfer = await task
            bench.check.equal("clear race %+d: clear completed where planned" % shift, transfer.end + clear_delay,
                              clear_cycle)
            await bench.next_cycle(4)
            value = await bench.read(h.IRQ_STATUS)
            expected = h.IRQ_PARTID_ERR if shift >= 0 else 0
            bench.log.info("clear race %+d: event in cycle %d, clear in cycle %d, IRQ_STATUS 0x%x", shift, pulse_at,
                           clear_cycle, value)
            bench.check.equal("clear race %+d: IRQ_STATUS.PARTID_ERR" % shift, value & h.IRQ_PARTID_ERR, expected)
            await bench.write(h.IRQ_STATUS, h.IRQ_PARTID_ERR)
    m.irq_status = 0
    await bench.read_check(h.PARTID_ERR_COUNT, "PARTID_ERR_COUNT after the races")

    # Every cause against its enable
    await bench.write(h.IRQ_ENABLE, 0)
    bench.pulse("slice_partid_err", 1)
    m.partid_err_count += 1
    m.irq_status |= h.IRQ_PARTID_ERR
    await bench.next_cycle(4)
    for bit in range(8):
        await bench.write(h.IRQ_ENABLE, 1 << bit)
        await bench.next_cycle(3)
        expected = int(bool(m.irq_status & m.irq_enable))
        bench.check.equal("irq with IRQ_ENABLE bit %d" % bit, int(dut.irq.value), expected)
    bench.check.finish()


@cocotb.test(**watchdog(150000))
async def test_reset_mid_operation(dut):
    """A reset after traffic returns every register and active output to reset values."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random

    await write_config(bench, random_valid_config(bench))
    await bench.write(m.umon_addr(0), 0x80000003)
    await set_epoch_len(bench, 40)
    await bench.write(h.COMMIT, h.COMMIT_GO)
    m.go()
    await poll_commit(bench)
    await bench.write(h.IRQ_ENABLE, 0x3F)
    for slice_index in range(bench.ns):
        bench.count_events(slice_index, {1: 1, 5: 1, 9: 2})
        bench.occupancy_events(slice_index, inc=3)
        bench.error_events(slice_index, {0: bench.random_entry(slice_index)})
        bench.inst_record(1, 1000)
        bench.pulse("slice_partid_err", 1)
        await bench.next_cycle()
    await bench.next_cycle(100)
    value = await bench.read(h.ERRLOG_STATUS)
    bench.check.true("entries logged before reset", value & h.ERRLOG_COUNT_MASK > 0, "> 0", value)

    dut.rst_n.value = 0
    for _ in range(3):
        bench.inst_record(2, 5)
        bench.count_events(0, {3: 0})
        await bench.next_cycle()
        bench.check.equal("pready during reset", int(dut.s_apb_pready.value), 0)
        bench.check.equal("irq during reset", int(dut.irq.value), 0)
    await bench.reset()

    await check_all_registers(bench, "after reset")
    count = await bench.read(h.EPOCH_COUNT)
    bench.check.equal("EPOCH_COUNT after reset", count, 0)
    bench.check.equal("irq after reset", int(dut.irq.value), 0)

    # The accumulators restart empty, and records during reset were ignored
    await set_epoch_len(bench, 20)
    await bench.next_cycle(50)
    for partid in (1, 2):
        await bench.read_check(m.inst_addr(partid), "INST_COUNT[%d] one epoch after reset" % partid)
    bench.check.finish()


@cocotb.test(**watchdog(200000))
async def test_maint_command(dut):
    """GO latches and broadcasts the command, BUSY until every slice is done, then DONE and the interrupt."""
    bench = await make_bench(dut)
    m, h, rng = bench.model, bench.h, bench.random
    await bench.write(h.IRQ_ENABLE, h.IRQ_MAINT_DONE)

    for round_index in range(3):
        low = rng.randrange(1 << 40) & ~0x3F
        high = rng.randrange(1 << 40) & ~0x3F
        await bench.write(h.MAINT_ADDR_LO, low & 0xFFFFFFFF)
        await bench.write(h.MAINT_ADDR_HI, low >> 32)
        await bench.write(h.MAINT_END_LO, high & 0xFFFFFFFF)
        await bench.write(h.MAINT_END_HI, high >> 32)
        op = rng.randint(1, 3)
        scope = rng.randrange(4)
        partid = rng.randrange(32)
        way = rng.randrange(16)
        command = (op << h.MAINT_OP_LSB | scope << h.MAINT_SCOPE_LSB | partid << h.MAINT_PARTID_LSB
                   | way << h.MAINT_WAY_LSB)
        go_cycles = []

        async def watch_go():
            while not go_cycles:
                await bench.next_cycle()
                if int(dut.mt_go.value):
                    go_cycles.append(bench.cycle)

        watcher = cocotb.start_soon(watch_go())
        await bench.write(h.MAINT_CMD, command | h.MAINT_GO)
        await bench.next_cycle(3)
        bench.check.equal("one mt_go pulse per GO", len(go_cycles), 1)
        watcher.cancel()
        run = m.maint_run
        for name, port in (("op", "mt_op"), ("scope", "mt_scope"), ("partid", "mt_partid"), ("way", "mt_way"),
                           ("lo_line", "mt_lo_line"), ("hi_line", "mt_hi_line")):
            bench.check.equal("broadcast %s" % name, int(getattr(dut, port).value), run[name])
        bench.check.equal("mt_busy after GO", int(dut.mt_busy.value), 1)
        await bench.read_check(h.MAINT_STATUS, "MAINT_STATUS while busy")
        status = await bench.read(h.STATUS)
        bench.check.equal("STATUS.MAINT_BUSY while busy", status & h.STATUS_MAINT_BUSY, h.STATUS_MAINT_BUSY)

        # Later writes wait for the next GO, a second GO is refused
        await bench.write(h.MAINT_ADDR_LO, 0)
        await bench.write(h.MAINT_CMD, h.MAINT_GO | 1)
        bench.check.equal("broadcast range start after a later write", int(dut.mt_lo_line.value), run["lo_line"])

        # Slices finish one at a time, in a random order
        order = list(range(bench.ns))
        rng.shuffle(order)
        for index, slice_index in enumerate(order):
            bench.pulse("slice_mt_done", 1 << slice_index)
            await bench.next_cycle()
            last = m.maint_slice_done(slice_index)
            await bench.next_cycle(3)
            if not last:
                bench.check.equal("BUSY after %d of %d slices" % (index + 1, bench.ns), int(dut.mt_busy.value), 1)
                bench.check.equal("irq before the last slice", int(dut.irq.value), 0)
        await bench.read_check(h.MAINT_STATUS, "MAINT_STATUS after every slice")
        await bench.read_check(h.IRQ_STATUS, "IRQ_STATUS.MAINT_DONE")
        bench.check.equal("irq after MAINT_DONE", int(dut.irq.value), 1)
        await bench.write(h.IRQ_STATUS, h.IRQ_MAINT_DONE)
        await bench.next_cycle(3)
        bench.check.equal("irq after the clear", int(dut.irq.value), 0)

    # Reclaim status of one slice and of the block
    slice_index = rng.randrange(bench.ns)
    bench.set_level("slice_mt_reclaim", 1 << slice_index)
    await bench.next_cycle(3)
    await bench.read_check(h.MAINT_STATUS, "MAINT_STATUS.RECLAIM")
    await bench.read_check(m.slice_status_addr(slice_index), "SLICE_STATUS.RECLAIM")
    await bench.read_check(m.slice_status_addr((slice_index + 1) % bench.ns), "SLICE_STATUS of another slice")
    bench.set_level("slice_mt_reclaim", 0)
    await bench.next_cycle(3)
    await bench.read_check(h.MAINT_STATUS, "MAINT_STATUS after the reclaim")
    await bench.read_check(h.IRQ_STATUS, "no interrupt from a reclaim")
    bench.check.finish()
