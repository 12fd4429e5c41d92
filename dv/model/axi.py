"""AXI4 burst arithmetic and the transaction records the monitor builds."""

from dataclasses import dataclass, field

FIXED, INCR, WRAP = 0, 1, 2
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}


def beat_addresses(addr, length, size, burst):
    """Start address of every beat of a burst (length is AxLEN + 1)."""
    step = 1 << size
    aligned = addr & ~(step - 1)
    if burst == FIXED:
        return [addr] * length
    if burst == WRAP:
        container = step * length
        base = addr & ~(container - 1)
        return [base + ((aligned - base) + k * step) % container for k in range(length)]
    return [addr] + [aligned + k * step for k in range(1, length)]


def beat_lanes(beat_addr, size, bus_bytes):
    """Byte lanes that carry data on a beat starting at beat_addr."""
    step = 1 << size
    low = beat_addr % bus_bytes
    high = (beat_addr & ~(step - 1)) % bus_bytes + step
    return range(low, high)


def burst_bytes(addr, length, size, burst, bus_bytes):
    """Per beat, the list of (byte address, lane)."""
    result = []
    for beat_addr in beat_addresses(addr, length, size, burst):
        base = beat_addr - beat_addr % bus_bytes
        result.append([(base + lane, lane) for lane in beat_lanes(beat_addr, size, bus_bytes)])
    return result


def error_burst(addr, length, size, burst, bus_bytes, line_bytes=64):
    """True for a burst the slice must answer with SLVERR without touching the cache."""
    step = 1 << size
    if step > bus_bytes or burst not in (FIXED, INCR, WRAP):
        return True
    if burst == FIXED:
        return length != 1
    if burst == WRAP:
        return length not in (2, 4, 8, 16) or addr % step or step * length > line_bytes
    last = (addr & ~(step - 1)) + step * length - 1
    return addr // line_bytes != last // line_bytes


@dataclass
class ReadTxn:
    port: int
    arid: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int
    user: int
    ar_cycle: int
    beats: list = field(default_factory=list)
    done_cycle: int = None

    @property
    def resp(self):
        worst = OKAY
        for _, _, resp, _ in self.beats:
            if resp in (SLVERR, DECERR):
                return resp
            worst = max(worst, resp)
        return worst

    def first_beat_cycle(self):
        return self.beats[0][0] if self.beats else None


@dataclass
class WriteTxn:
    port: int
    awid: int
    addr: int
    length: int
    size: int
    burst: int
    lock: int
    user: int
    aw_cycle: int
    seq: int
    beats: list = field(default_factory=list)
    start_cycle: int = None
    last_w_cycle: int = None
    b_cycle: int = None
    bresp: int = None
    uid: int = 0
    data: dict = field(default_factory=dict)
    strobe_violation: bool = False

    def assemble(self, bus_bytes):
        """Fill data from the beats and note strobes outside the active lanes."""
        layout = burst_bytes(self.addr, self.length, self.size, self.burst, bus_bytes)
        for (_, wdata, wstrb, _), lanes in zip(self.beats, layout):
            active = {lane for _, lane in lanes}
            for lane in range(bus_bytes):
                if not (wstrb >> lane) & 1:
                    continue
                if lane not in active:
                    self.strobe_violation = True
                    continue
            for byte_addr, lane in lanes:
                if (wstrb >> lane) & 1:
                    self.data[byte_addr] = (wdata >> (8 * lane)) & 0xFF

    def full_line(self, line_bytes=64):
        if len(self.data) != line_bytes:
            return False
        line = self.addr // line_bytes
        return all(a // line_bytes == line for a in self.data)
