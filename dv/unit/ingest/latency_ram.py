import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiRamRead
from cocotbext.axi.constants import AxiResp


def random_pause(rate, rng):
    while True:
        yield rng.random() < rate


class LatencyRamRead(AxiRamRead):
    """cocotbext-axi read memory that answers each burst `latency` cycles after its AR.

    Any number of bursts may be in flight. Beats of different IDs interleave at random,
    beats of one ID stay in order. Beats inside an error region answer SLVERR with the
    memory's data. Reset drops everything in flight.
    """

    def __init__(self, bus, clock, reset, size, latency=300, seed=1, **kwargs):
        self.latency = latency
        self.rng = random.Random(seed)
        self.cycle = 0
        self.read_errors = []
        self.ar_log = []
        self.beat_log = []
        self.pending = {}
        self._sender = None
        super().__init__(bus, clock, reset, reset_active_level=False, size=size, **kwargs)
        self.ar_channel.queue_occupancy_limit = 4
        cocotb.start_soon(self._count())

    def set_stall(self, ar_rate=0.0, r_rate=0.0):
        for channel, rate in ((self.ar_channel, ar_rate), (self.r_channel, r_rate)):
            if rate > 0:
                channel.set_pause_generator(random_pause(rate, self.rng))
            else:
                channel.clear_pause_generator()

    def error_beat(self, address):
        return any(start <= address < end for start, end in self.read_errors)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self.pending = {}
            if self._sender is not None:
                self._sender.cancel()
                self._sender = None
        elif self._sender is None:
            self._sender = cocotb.start_soon(self._send())

    async def _count(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            ident = int(ar.arid)
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            size = 1 << int(ar.arsize)
            assert size == self.byte_lanes, "narrow read burst"
            assert int(ar.arburst) == 1, "read burst not INCR"
            assert address % size == 0, "unaligned read burst"
            assert (address & 0xFFF) + beats * size <= 0x1000, "read burst crosses 4 KB"
            self.ar_log.append((self.cycle, ident, address, beats))
            due = self.cycle + self.latency
            queue = self.pending.setdefault(ident, deque())
            for beat in range(beats):
                queue.append((due, ident, address + beat * size, beat == beats - 1))

    async def _send(self):
        while True:
            await RisingEdge(self.clock)
            if self.r_channel.count() >= 2:
                continue
            ready = [queue for queue in self.pending.values() if queue and queue[0][0] <= self.cycle]
            if not ready:
                continue
            _, ident, address, last = self.rng.choice(ready).popleft()
            r = self.r_channel._transaction_obj()
            r.rid = ident
            r.rlast = int(last)
            r.rdata = int.from_bytes(self.read(address % self.size, self.byte_lanes), "little")
            r.rresp = AxiResp.SLVERR if self.error_beat(address) else AxiResp.OKAY
            self.beat_log.append((self.cycle, ident, address, last))
            self.r_channel.send_nowait(r)
