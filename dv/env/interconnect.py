"""Interconnect model that keeps each PARTID within its OUTSTANDING limits."""

from collections import deque

import cocotb
from cocotb.triggers import Event


class HeldRequest:
    """A request the interconnect may still hold, with the waiting interface of cocotbext-axi."""

    def __init__(self):
        self.done = Event()
        self.data = None

    async def wait(self):
        await self.done.wait()


class OutstandingLimiter:
    """Counts the reads and writes of every PARTID on one slice port, from the
    hand-over to the master until the last R beat or the B, and holds a request
    while its PARTID is at its limit. Waiters are served in arrival order."""

    def __init__(self, config, num_partids):
        self.config = config
        self.num_partids = num_partids
        self.held = {"read": [0] * num_partids, "write": [0] * num_partids}
        self.peak = {"read": [0] * num_partids, "write": [0] * num_partids}
        self.waiting = {(kind, p): deque() for kind in self.held for p in range(num_partids)}
        self.holds = {"read": [0] * num_partids, "write": [0] * num_partids}

    def served_as(self, partid):
        partid &= 0x1F
        return partid if partid < self.num_partids else 0

    def limit(self, kind, partid):
        # Until an accepted commit is seen applied, the lower of the two copies governs
        copies = [self.config.active[partid]]
        if self.config.incoming is not None:
            copies.append(self.config.incoming[partid])
        if kind == "read":
            return min(c["OUTSTANDING"] & 0xFF for c in copies)
        return min((c["OUTSTANDING"] >> 16) & 0x3F for c in copies)

    async def acquire(self, kind, partid):
        partid = self.served_as(partid)
        count = self.held[kind]
        queue = self.waiting[(kind, partid)]
        if queue or count[partid] >= self.limit(kind, partid):
            self.holds[kind][partid] += 1
            granted = Event()
            queue.append(granted)
            await granted.wait()
        else:
            count[partid] += 1
        self.peak[kind][partid] = max(self.peak[kind][partid], count[partid])

    def release(self, kind, partid):
        partid = self.served_as(partid)
        self.held[kind][partid] -= 1
        self.refresh()

    def refresh(self):
        """Hand free places to waiters, also after a limit was raised."""
        for (kind, partid), queue in self.waiting.items():
            count = self.held[kind]
            while queue and count[partid] < self.limit(kind, partid):
                count[partid] += 1
                queue.popleft().set()


class LimitedPort:
    """Routes the reads and writes of an upstream port through its limiter."""

    def __init__(self, port, limiter):
        self.port = port
        self.limiter = limiter

    async def read(self, addr, length, partid=0, **options):
        await self.limiter.acquire("read", partid)
        try:
            return await self.port.master.read(addr, length, user=self.port.user(partid), **options)
        finally:
            self.limiter.release("read", partid)

    async def write(self, addr, data, partid=0, stash=False, **options):
        await self.limiter.acquire("write", partid)
        try:
            return await self.port.master.write(addr, bytes(data), user=self.port.user(partid, stash),
                                                **options)
        finally:
            self.limiter.release("write", partid)

    def start(self, transfer):
        request = HeldRequest()

        async def carry():
            request.data = await transfer
            request.done.set()

        cocotb.start_soon(carry())
        return request
