"""The job queue's descriptor read reports (o_read_start, o_read_job, o_read_drop) against a model of its reads.

Each descriptor read the fetch unit issues is reported once as it starts, and once more as it
ends, as a job or as a drop, each report in the cycle after its event. A ring's reads are issued in ring order and end in the order they
started. A read becomes a job unless it is dropped: one whose response failed, the reads of
that ring still in flight when it failed, and the reads of a ring still in flight when the ring
restarts. A halted ring starts no read until it restarts. The model takes one snapshot of the
ports per cycle, in the read-only phase, and checks:

* a start for each descriptor request, of the same ring, and requests in ring order from index
  0 after each restart;
* exactly one job or drop for each start, in start order per ring, after its response;
* a job where the model has none to drop, with the fetch report of that ring and index, and a
  drop where it has one, for the reason it gives.
"""

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

RINGS = 4
REPORTS = ("read_start", "read_job", "read_drop")


@dataclass
class Read:
    ring: int
    period: int
    start: int
    index: int = None
    requested: int = None
    done: int = None
    err: bool = False
    drop: str = None


class DescReads:
    """Model of one job queue's descriptor reads, fed a snapshot of its ports every cycle."""

    def __init__(self, dut, bases, sizes, fetch=True):
        self.dut = dut
        self.bases = bases
        self.sizes = sizes
        self.fetch = fetch
        self.cycle = 0
        self.reset()
        cocotb.start_soon(self._monitor())

    def reset(self):
        self.period = [0] * RINGS
        self.reads = [deque() for _ in range(RINGS)]
        self.unissued = deque()
        self.unanswered = deque()
        self.next_index = [0] * RINGS
        self.halted = [False] * RINGS
        self.beat_err = False
        self.starts = [0] * RINGS
        self.jobs = [[] for _ in range(RINGS)]
        self.drops = [[] for _ in range(RINGS)]
        self.errors = []

    def in_flight(self, ring):
        """Reads of the ring that have started and not ended."""
        return len(self.reads[ring])

    def take_job(self, ring, period, index):
        """Consumes a job of an earlier period that the bench found emitted; False if there was none."""
        for entry in self.jobs[ring]:
            if entry[0] == period and entry[1] == index and not entry[3]:
                entry[3] = True
                return True
        return False

    def earlier_job(self, ring, index, period):
        """Consumes a job of the ring at that index from a period before the given one."""
        return any(self.take_job(ring, earlier, index) for earlier in range(period))

    def check_restarts(self, log, failing):
        """After a run of restarts on ring 0 and one failed read of ring 2 at index failing: the
        reports balance on every ring and every kind of drop was seen."""
        reasons = {}
        for drops in self.drops:
            for _, _, reason in drops:
                reasons[reason] = reasons.get(reason, 0) + 1
        jobs = [len(entries) for entries in self.jobs]
        earlier = sum(1 for entry in self.jobs[0] if entry[3])
        log.info("starts %s, jobs %s, drops by reason %s, %d earlier jobs of ring 0 emitted after a restart",
                 self.starts, jobs, reasons, earlier)
        for ring in range(RINGS):
            assert self.starts[ring] == jobs[ring] + len(self.drops[ring]), \
                f"ring {ring}: {self.starts[ring]} starts, {jobs[ring]} jobs, {len(self.drops[ring])} drops"
        assert reasons.get("restart", 0) >= 10, f"too few reads in flight at a restart: {reasons}"
        assert reasons.get("error") == 1 and reasons.get("behind an error", 0) >= 1, f"drops {reasons}"
        assert [index for _, index, _ in self.drops[2]][0] == failing
        assert earlier >= 5, f"only {earlier} jobs of ring 0 fetched before a restart were emitted after it"

    def check(self):
        left = [(ring, len(reads)) for ring, reads in enumerate(self.reads) if reads]
        if left:
            self.errors.append(f"reads never ended: {left}")
        return self.errors

    async def _monitor(self):
        # the reports leave the unit from registers, a cycle after the events they report, so
        # each cycle's reports are stepped with the other ports of the cycle before
        dut = self.dut
        previous = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.reset()
                previous = None
                continue
            current = self._snapshot()
            if previous is not None:
                self.cycle += 1
                self._step({**previous, **{name: current[name] for name in REPORTS}})
                assert not self.errors, "\n".join(self.errors[:10])
            previous = current

    def _snapshot(self):
        dut = self.dut
        names = ("read_start", "read_job", "read_drop", "ring_restart", "desc_rsp_valid", "desc_rsp_last",
                 "desc_rsp_err", "desc_req_valid", "desc_req_ready", "desc_req_addr")
        if self.fetch:
            names += ("fetch_valid", "fetch_ring", "fetch_index")
        return {name: int(getattr(dut, name).value) for name in names}

    def _step(self, s):
        now = self.cycle
        error = self.errors.append

        # ends: a read ends as a job or a drop in a cycle after its response
        ends = [(ring, "job") for ring in range(RINGS) if s["read_job"] >> ring & 1]
        ends += [(ring, "drop") for ring in range(RINGS) if s["read_drop"] >> ring & 1]
        if len(ends) > 1:
            error(f"cycle {now}: {len(ends)} reads end in one cycle: {ends}")
        for ring, kind in ends:
            if not self.reads[ring]:
                error(f"cycle {now}: ring {ring} read {kind} without a read in flight")
                continue
            read = self.reads[ring].popleft()
            if read.done is None or read.done >= now:
                error(f"cycle {now}: ring {ring} read of index {read.index} ends as a {kind} before its response")
            if kind == "job":
                if read.drop:
                    error(f"cycle {now}: ring {ring} index {read.index} becomes a job, expected a drop "
                          f"({read.drop})")
                self.jobs[ring].append([read.period, read.index, now, False])
                if self.fetch and not (s["fetch_valid"] and s["fetch_ring"] == ring
                                       and s["fetch_index"] == read.index):
                    error(f"cycle {now}: ring {ring} job of index {read.index} without its fetch report "
                          f"(fetch {s['fetch_valid']} ring {s['fetch_ring']} index {s['fetch_index']})")
            else:
                if not read.drop:
                    error(f"cycle {now}: ring {ring} index {read.index} dropped, expected a job")
                self.drops[ring].append((read.period, read.index, read.drop or "none"))
        if self.fetch and s["fetch_valid"] and ("job" not in [kind for _, kind in ends]):
            error(f"cycle {now}: fetch report of ring {s['fetch_ring']} index {s['fetch_index']} without a job")

        # a restart drops the ring's reads whose response has not completed, and clears its halt
        for ring in range(RINGS):
            if s["ring_restart"] >> ring & 1:
                for read in self.reads[ring]:
                    if read.done is None and not read.drop:
                        read.drop = "restart"
                self.period[ring] += 1
                self.next_index[ring] = 0
                self.halted[ring] = False

        # responses complete the oldest request; a failed one halts its ring and drops the
        # ring's other reads still in flight
        if s["desc_rsp_valid"]:
            if not self.unanswered:
                error(f"cycle {now}: descriptor response without a request")
            elif not s["desc_rsp_last"]:
                self.beat_err = bool(s["desc_rsp_err"])
            else:
                read = self.unanswered.popleft()
                read.done = now
                read.err = self.beat_err or bool(s["desc_rsp_err"])
                self.beat_err = False
                if read.err and not read.drop:
                    read.drop = "error"
                    self.halted[read.ring] = True
                    for other in self.reads[read.ring]:
                        if other is not read and other.done is None and not other.drop:
                            other.drop = "behind an error"

        # requests, in start order
        if s["desc_req_valid"] and s["desc_req_ready"]:
            if not self.unissued:
                error(f"cycle {now}: descriptor request without a start")
            else:
                read = self.unissued.popleft()
                addr = s["desc_req_addr"]
                base = self.bases[read.ring]
                index, offset = divmod(addr - base, 64)
                if offset or not 0 <= index < self.sizes(read.ring):
                    error(f"cycle {now}: request at {addr:#x} for a start of ring {read.ring}")
                elif read.period == self.period[read.ring] and index != self.next_index[read.ring]:
                    error(f"cycle {now}: ring {read.ring} reads index {index}, expected "
                          f"{self.next_index[read.ring]} in ring order")
                read.index = index
                read.requested = now
                if read.period == self.period[read.ring]:
                    self.next_index[read.ring] = (index + 1) % self.sizes(read.ring)
                self.unanswered.append(read)

        # starts: one per cycle, none for a halted ring
        starts = [ring for ring in range(RINGS) if s["read_start"] >> ring & 1]
        if len(starts) > 1:
            error(f"cycle {now}: {len(starts)} reads start in one cycle")
        for ring in starts:
            if self.halted[ring]:
                error(f"cycle {now}: ring {ring} starts a read while halted by a read error")
            read = Read(ring=ring, period=self.period[ring], start=now)
            self.reads[ring].append(read)
            self.unissued.append(read)
            self.starts[ring] += 1


class JobPeriods:
    """Ring period of every job, by the read reports: a job belongs to the period in which its read started.

    Fed once per cycle, in cycle order, with the reports seen in that cycle and the ring restarts
    driven in it. A ring's reads end in the order they started, so a fetched job is its ring's
    oldest read not yet ended. The fetch never starts a read of a ring in its restart cycle, so
    the reports of a cycle are taken in before its restarts are counted.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.restarts = [0] * RINGS
        self.reads = [deque() for _ in range(RINGS)]
        self.period = {}

    def step(self, read_start, read_drop, fetch_valid, fetch_ring, fetch_job, restart):
        for ring in range(RINGS):
            if read_drop >> ring & 1 and self.reads[ring]:
                self.reads[ring].popleft()
            if read_start >> ring & 1:
                self.reads[ring].append(self.restarts[ring])
        if fetch_valid:
            reads = self.reads[fetch_ring]
            self.period[fetch_job] = reads.popleft() if reads else None
        for ring in range(RINGS):
            if restart >> ring & 1:
                self.restarts[ring] += 1

    def current(self, job, ring):
        """Whether the job was fetched in the ring's present period, restarts counted up to the last step."""
        return self.period.get(job) == self.restarts[ring]
