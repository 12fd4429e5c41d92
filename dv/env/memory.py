"""Memory behind the slices: one shared byte image with poison, one slave per slice.

The slaves use the cocotbext-axi channel drivers and the cocotbext-axi Memory
store pattern, with a latency pipeline that AxiRam lacks. Every read waits its
own latency, so many can be outstanding at once, as the miss bandwidth needs.
"""

import random

import cocotb
from cocotb.triggers import Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink

from ..model import axi
from ..model.variant import LINE_BYTES, WORD_BYTES


class MemoryStore:
    def __init__(self, seed):
        self.seed = seed
        self.lines = {}
        self.poison = {}

    def initial_line(self, line):
        return random.Random((self.seed << 48) ^ (line * 0x9E3779B1)).randbytes(LINE_BYTES)

    def line(self, line):
        if line not in self.lines:
            self.lines[line] = bytearray(self.initial_line(line))
        return self.lines[line]

    def byte(self, addr):
        return self.line(addr // LINE_BYTES)[addr % LINE_BYTES]

    def poisoned_words(self, line):
        return self.poison.get(line, 0)

    def write_beat(self, addr, data, strobe, wuser, beat_bytes):
        line = self.line(addr // LINE_BYTES)
        offset = addr % LINE_BYTES
        poison = self.poison.get(addr // LINE_BYTES, 0)
        for lane in range(beat_bytes):
            if (strobe >> lane) & 1:
                line[offset + lane] = (data >> (8 * lane)) & 0xFF
        # Poison is set by any write that marks the word and cleared only by a full-word write.
        for word in range(beat_bytes // WORD_BYTES):
            lanes = (strobe >> (word * WORD_BYTES)) & 0xFF
            bit = 1 << ((offset // WORD_BYTES) + word)
            if lanes and (wuser >> word) & 1:
                poison |= bit
            elif lanes == 0xFF:
                poison &= ~bit
        self.poison[addr // LINE_BYTES] = poison

    def read_beat(self, addr, beat_bytes):
        line = self.line(addr // LINE_BYTES)
        offset = addr % LINE_BYTES
        data = int.from_bytes(line[offset:offset + beat_bytes], "little")
        poison = (self.poison.get(addr // LINE_BYTES, 0) >> (offset // WORD_BYTES))
        return data, poison & ((1 << (beat_bytes // WORD_BYTES)) - 1)

    def set_poison(self, addr, words):
        self.poison[addr // LINE_BYTES] = words

    def snapshot(self):
        frozen = {line: bytes(data) for line, data in self.lines.items()}

        def initial(addr):
            line = addr // LINE_BYTES
            data = frozen.get(line)
            if data is None:
                data = self.initial_line(line)
            return data[addr % LINE_BYTES]
        return initial


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


class MemoryPort:
    """AXI4 slave for one slice's memory port."""

    def __init__(self, entity, clock, reset, variant, store, index, period_ps, seed):
        self.variant = variant
        self.store = store
        self.index = index
        self.period_ps = period_ps
        self.rng = random.Random(seed * 131 + index)
        bus = AxiBus.from_prefix(entity, "m_axi")
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.read_latency = (20, 20)
        self.write_latency = (10, 10)
        self.read_errors = {}
        self.write_errors = {}
        self.line_latency = {}
        self.reads_served = 0
        self.writes_served = 0
        self.tasks = set()
        self.processes = []
        self.start()

    def set_latency(self, read=(20, 20), write=(10, 10)):
        """Ranges in cycles. The first R beat of a read is valid read cycles after
        its AR handshake, and a B is valid one cycle more than write after the last
        W beat."""
        self.read_latency = read
        self.write_latency = write

    def set_backpressure(self, probability):
        """Random stalls on every channel the memory drives (0 for none)."""
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            if probability:
                seed = self.rng.randrange(1 << 30)
                channel.set_pause_generator(random_pause(random.Random(seed), probability))
            else:
                # Clearing the generator leaves its last value, so release the pause too.
                channel.clear_pause_generator()
                channel.pause = False

    def hold_writes(self, hold):
        """Keep AWREADY low (True) or let writes in again (False)."""
        self.aw.pause = hold

    def inject_read_error(self, addr, resp=axi.SLVERR, count=1, beat=None):
        """The next count reads of the line answer resp, on every beat or on one."""
        self.read_errors.setdefault(addr // LINE_BYTES, []).extend([(resp, beat)] * count)

    def inject_write_error(self, addr, resp=axi.SLVERR, count=1):
        self.write_errors.setdefault(addr // LINE_BYTES, []).extend([resp] * count)

    def start(self):
        self.processes = [cocotb.start_soon(self._reads()), cocotb.start_soon(self._writes())]

    def on_reset_start(self, cycle):
        for task in list(self.tasks) + self.processes:
            task.cancel()
        self.tasks = set()
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            channel.clear()
        self.start()

    def _spawn(self, coroutine):
        if len(self.tasks) > 256:
            self.tasks = {task for task in self.tasks if not task.done()}
        task = cocotb.start_soon(coroutine)
        self.tasks.add(task)
        return task

    async def _reads(self):
        v = self.variant
        while True:
            ar = await self.ar.recv()
            addr = int(ar.araddr)
            line = addr // LINE_BYTES
            errors = self.read_errors.get(line)
            resp, error_beat = errors.pop(0) if errors else (axi.OKAY, None)
            beats = []
            for k in range(int(ar.arlen) + 1):
                beat_addr = (addr & ~(v.beat_bytes - 1)) + k * v.beat_bytes
                data, poison = self.store.read_beat(beat_addr, v.beat_bytes)
                beat_resp = resp if error_beat is None or error_beat == k else axi.OKAY
                beats.append((data, poison, beat_resp))
            latency = self.line_latency.get(line) or self.rng.randint(*self.read_latency)
            self._spawn(self._read_reply(int(ar.arid), beats, latency))
            self.reads_served += 1

    async def _read_reply(self, arid, beats, latency):
        await Timer(max(1, latency - 1) * self.period_ps, "ps")
        for k, (data, poison, resp) in enumerate(beats):
            r = self.r._transaction_obj()
            r.rid = arid
            r.rdata = data
            r.rresp = resp
            r.ruser = poison
            r.rlast = int(k == len(beats) - 1)
            self.r.send_nowait(r)

    async def _writes(self):
        v = self.variant
        while True:
            aw = await self.aw.recv()
            addr = int(aw.awaddr)
            for k in range(int(aw.awlen) + 1):
                w = await self.w.recv()
                beat_addr = (addr & ~(v.beat_bytes - 1)) + k * v.beat_bytes
                self.store.write_beat(beat_addr, int(w.wdata), int(w.wstrb), int(w.wuser),
                                      v.beat_bytes)
            errors = self.write_errors.get(addr // LINE_BYTES)
            resp = errors.pop(0) if errors else axi.OKAY
            latency = self.rng.randint(*self.write_latency)
            self._spawn(self._write_reply(int(aw.awid), resp, latency))
            self.writes_served += 1

    async def _write_reply(self, awid, resp, latency):
        await Timer(max(1, latency) * self.period_ps, "ps")
        b = self.b._transaction_obj()
        b.bid = awid
        b.bresp = resp
        self.b.send_nowait(b)
