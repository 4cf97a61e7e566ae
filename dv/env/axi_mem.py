import itertools
import random
from collections import deque

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.memory import Memory


def random_pause(rate, rng):
    while True:
        yield rng.random() < rate


def high(signal):
    return str(signal.value) == "1"


class SlowAxiRam(Memory):
    """AXI4 memory with a fixed response latency, random stalls and error regions.

    Reads and writes are accepted back to back and answered in order per channel after
    `latency` cycles, so many bursts can be in flight. Every channel stalls at random with
    probability `stall`. Addresses inside an error region answer SLVERR. Handshake cycles of
    AR, AW and B are logged, and so are the bytes written inside watched regions.
    """

    def __init__(self, bus, clock, reset, size, latency=300, stall=0.1, seed=1, name="mem"):
        super().__init__(size=size)
        self.clock = clock
        self.reset = reset
        self.latency = latency
        self.name = name
        self.rng = random.Random(seed)
        self.read_errors = []
        self.write_errors = []
        self.extra_b_delay = []
        self.b_hold = []
        self.watch = []
        self.cycle = 0

        # ar_log (cycle, id, address, beats), aw_log the same, b_log (cycle, id, address, error,
        # aw index), write_log (aw index, cycle, address, bytes) for watched bytes only
        self.ar_log = []
        self.aw_log = []
        self.b_log = []
        self.write_log = []
        self.ready_faults = []
        self.cycles_out_of_reset = 0

        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.byte_lanes = len(self.w.bus.wdata) // 8
        self.set_stall(stall)
        self._tasks = []
        self._start()
        cocotb.start_soon(self._follow_reset())

    def _start(self):
        self._read_queue = deque()
        self._write_queue = deque()
        self._b_pending = deque()
        self._aw_pending = deque()
        self._ar_pending = deque()
        self._handshake = Event()
        self.reads_open = 0
        self.writes_open = 0
        self._tasks = [
            cocotb.start_soon(self._monitor()),
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._answer_reads()),
            cocotb.start_soon(self._accept_writes()),
            cocotb.start_soon(self._answer_writes()),
        ]

    def set_stall(self, stall):
        self.stall = stall
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            if stall > 0:
                channel.set_pause_generator(random_pause(stall, self.rng))
            else:
                channel.clear_pause_generator()

    def hold(self, channel, hold):
        """Keeps a channel's ready low while hold is set, then returns it to the random stalls."""
        channel = getattr(self, channel)
        if hold:
            channel.set_pause_generator(itertools.repeat(True))
        elif self.stall > 0:
            channel.set_pause_generator(random_pause(self.stall, self.rng))
        else:
            # clearing the generator leaves the last pause value in place
            channel.clear_pause_generator()
            channel.pause = False

    def flush(self):
        """Drop every transaction in flight, as a reset of the subordinate does."""
        for task in self._tasks:
            task.cancel()
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self._start()

    async def _follow_reset(self):
        # Flush again half a cycle into reset. The sinks can take a transfer on the last edge
        # before reset after the caller's flush has run, and the block abandons that one too.
        while True:
            await FallingEdge(self.reset)
            await FallingEdge(self.clock)
            self.flush()

    def release(self, start, end, delay=0):
        """Lets the held write responses of bursts that touch [start, end) go delay cycles from now."""
        self.b_hold = [entry for entry in self.b_hold if entry != (start, end)]
        for position, entry in enumerate(self._write_queue):
            if entry[0] is None and entry[2] < end and entry[2] + entry[5] > start:
                self._write_queue[position] = (self.cycle + delay,) + entry[1:]

    def held(self, start, end):
        """Write bursts that touch [start, end) whose responses are held."""
        return sum(1 for entry in self._write_queue if entry[0] is None and entry[2] < end and entry[2] + entry[5] > start)

    def offered(self):
        """Address of the write burst whose response BVALID offers in this cycle, or None.

        Call it in the read-only phase after a clock edge, and only while BREADY is high, which
        makes the oldest response not yet taken the one on the bus.
        """
        if not high(self.b.bus.bvalid) or not self._b_pending:
            return None
        return self._b_pending[0][2]

    def idle(self):
        return not (self.reads_open or self.writes_open or self._read_queue or self._write_queue)

    def _in_region(self, regions, address, length):
        return any(address < end and address + length > start for start, end in regions)

    async def _monitor(self):
        bus_ar, bus_aw, bus_b, bus_r = self.ar.bus, self.aw.bus, self.b.bus, self.r.bus
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not high(self.reset):
                self.cycles_out_of_reset = 0
                continue
            self.cycles_out_of_reset += 1
            if high(bus_ar.arvalid) and high(bus_ar.arready):
                self._ar_pending.append((self.cycle, int(bus_ar.araddr.value), int(bus_ar.arlen.value)))
                self._handshake.set()
            if high(bus_aw.awvalid) and high(bus_aw.awready):
                self._aw_pending.append((self.cycle, int(bus_aw.awaddr.value), int(bus_aw.awlen.value)))
                self._handshake.set()
            if high(bus_b.bvalid) and high(bus_b.bready):
                self.writes_open -= 1
                _, ident, address, error, index = self._b_pending.popleft()
                self.b_log.append((self.cycle, ident, address, error, index))

            # rready and bready are registered, so they rise in the second cycle out of reset
            if self.cycles_out_of_reset > 1 and (not high(bus_r.rready) or not high(bus_b.bready)):
                if len(self.ready_faults) < 16:
                    self.ready_faults.append(self.cycle)

    async def _stamp(self, pending, address, length):
        # the sink can hand over a transfer before the monitor has seen its edge
        while not pending:
            self._handshake.clear()
            await self._handshake.wait()
        cycle, seen_address, seen_length = pending.popleft()
        assert (seen_address, seen_length) == (address, length), \
            f"{self.name}: burst {address:#x} len {length} paired with the handshake of " \
            f"{seen_address:#x} len {seen_length} in cycle {cycle}"
        return cycle

    async def _accept_reads(self):
        while True:
            ar = await self.ar.recv()
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            size = 1 << int(ar.arsize)
            assert size == self.byte_lanes, f"{self.name}: narrow read burst"
            assert int(ar.arburst) == 1, f"{self.name}: read burst not INCR"
            assert (address & 0xFFF) + beats * size <= 0x1000, f"{self.name}: read crosses 4 KB"
            cycle = await self._stamp(self._ar_pending, address, int(ar.arlen))
            self.ar_log.append((cycle, int(ar.arid), address, beats))
            self.reads_open += 1
            self._read_queue.append((cycle + self.latency, int(ar.arid), address, beats))

    async def _answer_reads(self):
        while True:
            if not self._read_queue or self._read_queue[0][0] > self.cycle:
                await RisingEdge(self.clock)
                continue
            _, ident, address, beats = self._read_queue.popleft()
            base = address - address % self.byte_lanes
            for beat in range(beats):
                word = base + beat * self.byte_lanes
                r = self.r._transaction_obj()
                r.rid = ident
                r.rlast = beat == beats - 1
                if self._in_region(self.read_errors, word, self.byte_lanes):
                    r.rresp = AxiResp.SLVERR
                    r.rdata = 0
                else:
                    r.rresp = AxiResp.OKAY
                    r.rdata = int.from_bytes(self.read(word, self.byte_lanes), "little")
                await self.r.send(r)
            self.reads_open -= 1

    def _log_watched(self, index, word, data, strobes):
        for start, end in self.watch:
            if word >= end or word + self.byte_lanes <= start:
                continue
            lane = max(0, start - word)
            stop = min(self.byte_lanes, end - word)
            while lane < stop:
                if strobes >> lane & 1:
                    first = lane
                    while lane < stop and strobes >> lane & 1:
                        lane += 1
                    self.write_log.append((index, self.cycle, word + first, data[first:lane]))
                else:
                    lane += 1

    async def _accept_writes(self):
        while True:
            aw = await self.aw.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            size = 1 << int(aw.awsize)
            assert size == self.byte_lanes, f"{self.name}: narrow write burst"
            assert int(aw.awburst) == 1, f"{self.name}: write burst not INCR"
            assert (address & 0xFFF) + beats * size <= 0x1000, f"{self.name}: write crosses 4 KB"
            index = len(self.aw_log)
            cycle = await self._stamp(self._aw_pending, address, int(aw.awlen))
            self.aw_log.append((cycle, int(aw.awid), address, beats))
            self.writes_open += 1
            base = address - address % self.byte_lanes
            error = False
            for beat in range(beats):
                w = await self.w.recv()
                assert int(w.wlast) == (beat == beats - 1), f"{self.name}: WLAST misplaced"
                word = base + beat * self.byte_lanes
                data = int(w.wdata).to_bytes(self.byte_lanes, "little")
                strobes = int(w.wstrb)
                if self._in_region(self.write_errors, word, self.byte_lanes):
                    error = True
                    continue
                if self.watch:
                    self._log_watched(index, word, data, strobes)
                if strobes == (1 << self.byte_lanes) - 1:
                    self.write(word, data)
                    continue
                lane = 0
                while lane < self.byte_lanes:
                    if strobes >> lane & 1:
                        end = lane
                        while end < self.byte_lanes and strobes >> end & 1:
                            end += 1
                        self.write(word + lane, data[lane:end])
                        lane = end
                    else:
                        lane += 1
            delay = self.latency
            for start, end, extra in self.extra_b_delay:
                if address < end and address + beats * size > start:
                    delay += extra
            # a held response waits for release, and responses leave in order behind it
            due = None
            if not self._in_region(self.b_hold, address, beats * size):
                due = self.cycle + delay
                for entry in reversed(self._write_queue):
                    if entry[0] is not None:
                        due = max(due, entry[0])
                        break
            self._write_queue.append((due, int(aw.awid), address, error, index, beats * size))

    async def _answer_writes(self):
        while True:
            if not self._write_queue or self._write_queue[0][0] is None or self._write_queue[0][0] > self.cycle:
                await RisingEdge(self.clock)
                continue
            entry = self._write_queue.popleft()[:5]
            b = self.b._transaction_obj()
            b.bid = entry[1]
            b.bresp = AxiResp.SLVERR if entry[3] else AxiResp.OKAY
            self._b_pending.append(entry)
            await self.b.send(b)
