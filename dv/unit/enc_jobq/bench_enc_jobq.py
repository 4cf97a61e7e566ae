import random
import struct
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from btmodel.segment import segment
from env.desc_reads import DescReads, JobPeriods

RINGS = 4
ADDR_MASK = (1 << 40) - 1
JOB_FIELDS = ("read", "tag", "ring", "ring_index", "job", "desc_err", "bg2", "crc16", "a", "c",
              "kp", "zc", "ils", "kb", "f", "ncb", "k0", "qm", "e_lo", "r_split", "e_hi",
              "soft_addr", "out_addr", "status_addr", "decoder_fields")


@dataclass
class EncDesc:
    tag: int = 0
    bg2: int = 0
    tbs: int = 1000
    g: int = 3000
    qm: int = 2
    layers: int = 1
    rv: int = 0
    tbs_lbrm: int = 0
    in_addr: int = 0
    out_addr: int = 0
    status_addr: int = 0
    junk: int = 0

    def pack(self):
        """64 bytes in the encoder's layout, with junk in every reserved field."""
        rng = random.Random(self.junk)
        word0 = (self.tag & 0xFFFF) | (rng.randrange(256) << 16) | (self.bg2 << 24) \
            | (rng.randrange(128) << 25)
        word1 = (self.tbs & 0xFF_FFFF) | (rng.randrange(256) << 24)
        word3 = (self.qm & 0xF) | ((self.layers & 7) << 4) | (rng.randrange(2) << 7) \
            | ((self.rv & 3) << 8) | (rng.randrange(1 << 22) << 10)
        raw = struct.pack("<IIIIII", word0, word1, self.g & 0xFFFF_FFFF, word3,
                          self.tbs_lbrm & 0xFFFF_FFFF, rng.randrange(1 << 32))
        raw += struct.pack("<QQQ", self.in_addr, self.out_addr, self.status_addr)
        raw += bytes(rng.randrange(256) for _ in range(16))
        return raw


def expected_job(desc, ring, index):
    """Fields the queue must emit for one descriptor, from the project's segmentation model."""
    seg = segment(desc.tbs, desc.bg2, desc.g, desc.qm, desc.layers, desc.rv, desc.tbs_lbrm)
    aligned = (desc.out_addr & ADDR_MASK) % 32 == 0 and (desc.status_addr & ADDR_MASK) % 32 == 0
    error = seg.desc_error or not aligned
    job = {"tag": desc.tag, "ring": ring, "ring_index": index, "desc_err": int(error),
           "bg2": desc.bg2, "a": desc.tbs, "qm": desc.qm, "soft_addr": desc.in_addr & ADDR_MASK,
           "out_addr": desc.out_addr & ADDR_MASK, "status_addr": desc.status_addr & ADDR_MASK,
           "decoder_fields": 0}
    if error:
        job.update({name: 0 for name in ("crc16", "c", "kp", "zc", "ils", "kb", "f", "ncb", "k0",
                                         "e_lo", "r_split", "e_hi")})
        return job, None
    job.update({"crc16": int(seg.crc == "16"), "c": seg.c, "kp": seg.kp, "zc": seg.zc,
                "ils": seg.ils, "kb": seg.kb, "f": seg.f, "ncb": seg.ncb, "k0": seg.k0})
    return job, seg.e


def block_lengths(got):
    """E_r of every block, as the job record gives them."""
    return [got["e_lo"] if r < got["r_split"] else got["e_hi"] for r in range(got["c"])]


class Ring:
    def __init__(self, number, base, size):
        self.number = number
        self.base = base
        self.size = size
        self.enable = False
        self.restart = False
        self.halted = False
        self.tail = 0
        self.posted = deque()
        self.live = 0
        # enables, and the jobs posted before the last one, some of which may still be emitted
        self.period = 0
        self.retired = []


class EncJobqBench:
    """Software, descriptor memory, segmenter and output unit around bt_enc_jobq."""

    def __init__(self, dut, seed, latency=(40, 120), req_ready=0.7, rsp_rate=0.8,
                 tb_ready=0.7, job_ready=0.6, hdr_delay=(3, 60), age_limit=1 << 31):
        self.dut = dut
        self.rng = random.Random(seed)
        self.latency = latency
        self.req_ready = req_ready
        self.rsp_rate = rsp_rate
        self.tb_ready = tb_ready
        self.job_ready = job_ready
        self.hdr_delay = hdr_delay
        self.cycle = 0
        self.enabled = False
        self.memory = {}
        self.bad_reads = set()
        self.rings = [Ring(n, 0x1_0000 * (n + 1), 32) for n in range(RINGS)]
        self.reads = deque()
        self.beats = deque()
        self.emitted = []
        self.tb_reads = []
        self.expected_reads = deque()
        self.headers = deque()
        self.fetched = {}
        self.aborts = deque()
        self.answers = []
        self.rd_errors = []
        self.errors = []
        self.in_reset = True
        self.hold_tb = False
        self.hold_job = False
        self.picks = {}
        self.found = {}
        self.pending_tb = deque()
        self.pending_abort = None
        self.flag_due = None
        self.cleared = []
        self.periods = JobPeriods()
        dut.rst_n.setimmediatevalue(0)
        for name in ("enable", "ring_enable", "ring_base", "ring_size", "ring_tail",
                     "ring_halted", "ring_restart", "desc_req_ready", "desc_rsp_valid",
                     "desc_rsp_data", "desc_rsp_last", "desc_rsp_err", "tb_req_ready",
                     "hdr_issue_valid", "hdr_issue_job", "abort_req_valid", "abort_req_ring",
                     "abort_req_index", "job_ready"):
            getattr(dut, name).setimmediatevalue(0)
        dut.age_limit.setimmediatevalue(age_limit)
        self.desc_reads = DescReads(dut, [ring.base for ring in self.rings], lambda number: self.rings[number].size)
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start(start_high=False))
        cocotb.start_soon(self._run())

    # software side

    def enable_ring(self, number, size=32):
        ring = self.rings[number]
        ring.size = size
        ring.enable = ring.restart = True
        ring.halted = False
        ring.tail = ring.live = 0
        ring.period += 1
        ring.retired.extend(ring.posted)
        ring.posted.clear()
        self.enabled = True

    def post(self, number, desc):
        ring = self.rings[number]
        assert ring.live < ring.size - 1, "ring full"
        index = ring.tail
        self.memory[ring.base + 64 * index] = desc.pack()
        ring.posted.append((index, desc))
        ring.live += 1
        ring.tail = (index + 1) % ring.size
        return index

    def abort(self, number, index, found=None):
        """Looks up a ring and index. `found` is an answer the test expects, checked beside the model's."""
        self.aborts.append((number, index, found))

    async def reset(self, cycles=6):
        self.in_reset = True
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        for ring in self.rings:
            ring.enable = ring.restart = ring.halted = False
            ring.tail = ring.live = 0
            ring.posted.clear()
            ring.retired.clear()
            ring.period = 0
        self.enabled = False
        self.reads.clear()
        self.beats.clear()
        self.headers.clear()
        self.fetched.clear()
        self.periods.reset()
        self.flag_due = None
        self.expected_reads.clear()
        self.aborts.clear()
        self.picks.clear()
        self.found.clear()
        self.pending_tb.clear()
        self.cleared = []
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"watchdog: {what} after {limit} cycles"

    def settled(self):
        return all(not ring.posted or ring.halted for ring in self.rings) and not self.headers \
            and not self.expected_reads and int(self.dut.idle.value)

    async def drain(self, limit=200_000):
        await self.wait_for(self.settled, limit, "jobs not emitted and completed")
        await self.cycles(5)

    def check(self):
        self.errors += self.desc_reads.check()
        for line in self.errors[:30]:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches"

    # cycle loop

    def _drive_rings(self):
        dut = self.dut
        enable = base = size = tail = halted = restart = 0
        for ring in self.rings:
            shift = ring.number
            enable |= int(ring.enable) << shift
            halted |= int(ring.halted) << shift
            restart |= int(ring.restart) << shift
            base |= ring.base << (40 * shift)
            size |= ring.size << (16 * shift)
            tail |= ring.tail << (16 * shift)
            ring.restart = False
        dut.enable.value = int(self.enabled)
        dut.ring_enable.value = enable
        dut.ring_base.value = base
        dut.ring_size.value = size
        dut.ring_tail.value = tail
        dut.ring_halted.value = halted
        dut.ring_restart.value = restart

    def _memory(self):
        """Descriptor reads, two beats each, in order, after a random latency."""
        dut = self.dut
        if int(dut.desc_req_valid.value) and int(dut.desc_req_ready.value):
            addr = int(dut.desc_req_addr.value)
            ready_at = max([self.cycle + self.rng.randint(*self.latency)]
                           + [entry[0] for entry in self.reads])
            self.reads.append((ready_at, addr))
        while self.reads and self.reads[0][0] <= self.cycle:
            _, addr = self.reads.popleft()
            raw = self.memory.get(addr, bytes(64))
            failed = addr in self.bad_reads
            first_bad = failed and self.rng.random() < 0.5
            self.beats.append((raw[:32], 0, int(first_bad)))
            self.beats.append((raw[32:], 1, int(failed and not first_bad)))
        dut.desc_rsp_valid.value = 0
        if self.beats and self.rng.random() < self.rsp_rate:
            data, last, err = self.beats.popleft()
            dut.desc_rsp_valid.value = 1
            dut.desc_rsp_data.value = int.from_bytes(data, "little")
            dut.desc_rsp_last.value = last
            dut.desc_rsp_err.value = err
        dut.desc_req_ready.value = int(self.rng.random() < self.req_ready)

    def _job(self):
        dut = self.dut
        got = {name: int(getattr(dut, f"job_{name}").value) for name in JOB_FIELDS}
        number = got["ring"]
        ring = self.rings[number]
        earlier = self._earlier_job(ring, got)
        if earlier is not None:
            index, desc = earlier
        elif not ring.posted:
            self.errors.append(f"job of ring {number}, which has nothing posted")
            return
        else:
            index, desc = ring.posted.popleft()
        if got["ring_index"] != index:
            self.errors.append(f"ring {number} emitted index {got['ring_index']}, expected {index}")
        want, lengths = expected_job(desc, number, index)
        for name, value in want.items():
            if got[name] != value:
                self.errors.append(f"ring {number} index {index} {name}: {got[name]} expected "
                                   f"{value} ({desc})")
        if lengths is not None and block_lengths(got) != lengths:
            self.errors.append(f"ring {number} index {index} block lengths {block_lengths(got)} "
                               f"expected {lengths}")

        # an abort answered in cycle a sets the flag from a + 1, which a pick from then sees
        picked = self.picks.pop(got["job"], None)
        answered = self.found.get(got["job"])
        aborted = answered is not None and picked is not None and answered + 1 <= picked
        read = int(not want["desc_err"] and not aborted)
        if picked is None:
            self.errors.append(f"ring {number} index {index} emitted without a pick")
        if got["read"] != read:
            self.errors.append(f"ring {number} index {index} read flag {got['read']}, "
                               f"expected {read}")
        flag = int(dut.aborted.value) >> got["job"] & 1
        if flag != int(answered is not None):
            self.errors.append(f"ring {number} index {index} aborted flag {flag} at emission")
        if got["read"]:
            self.expected_reads.append((desc.in_addr & ADDR_MASK, desc.tbs // 8, number, index))
        self.emitted.append((self.cycle, number, index, got["job"], got["read"]))
        due = self.cycle + self.rng.randint(*self.hdr_delay)
        if self.headers:
            due = max(due, self.headers[-1][0] + 1)
        self.headers.append((due, got["job"], number, index))
        ring.live -= 1

    def _earlier_job(self, ring, got):
        """The posted entry of a job fetched before the ring's last enable, which the read reports show."""
        if ring.posted and ring.posted[0][0] == got["ring_index"] and ring.posted[0][1].tag == got["tag"]:
            return None
        for entry in ring.retired:
            if entry[0] == got["ring_index"] and entry[1].tag == got["tag"] \
                    and self.desc_reads.earlier_job(ring.number, entry[0], ring.period):
                ring.retired.remove(entry)
                return entry
        return None

    def _match_reads(self):
        while self.pending_tb and self.expected_reads:
            addr, count = self.pending_tb.popleft()
            want_addr, want_count, number, index = self.expected_reads.popleft()
            if (addr, count) != (want_addr, want_count):
                self.errors.append(f"ring {number} index {index} read {addr:#x}+{count}, "
                                   f"expected {want_addr:#x}+{want_count}")

    def _sample(self):
        dut = self.dut
        if int(dut.desc_rd_err_valid.value):
            number = int(dut.desc_rd_err_ring.value)
            self.rd_errors.append((self.cycle, number))
            self.rings[number].halted = True
        if int(dut.pick_valid.value):
            self.picks[int(dut.pick_job.value)] = self.cycle
        if int(dut.job_valid.value) and int(dut.job_ready.value):
            self._job()
        if int(dut.tb_req_valid.value) and int(dut.tb_req_ready.value):
            self.tb_reads.append((self.cycle, int(dut.tb_req_addr.value)))
            self.pending_tb.append((int(dut.tb_req_addr.value), int(dut.tb_req_bytes.value)))
        self._match_reads()
        aborted = int(dut.aborted.value)
        for job_id in self.cleared:
            if aborted >> job_id & 1:
                self.errors.append(f"aborted flag of job {job_id} still set after its header")
        self.cleared = []
        if self.flag_due is not None:
            # the flag of the job named rises in the cycle after the answer, and no other
            job_id, before = self.flag_due
            risen = aborted & ~before
            if not aborted >> job_id & 1 or risen & ~(1 << job_id):
                self.errors.append(f"aborted flags {aborted:#x} after {before:#x}, expected job "
                                   f"{job_id} named")
            self.flag_due = None
        issued = int(dut.hdr_issue_job.value) if int(dut.hdr_issue_valid.value) else None
        if self.pending_abort is not None and self.pending_abort[3] + 1 == self.cycle:
            number, index, found, _ = self.pending_abort
            # jobs of that ring and index fetched by the request cycle in the ring's present
            # period whose header is not issued by the answer cycle, the lowest named
            live = sorted(job_id for job_id, key in self.fetched.items()
                          if key == (number, index) and job_id != issued
                          and self.periods.current(job_id, number))
            if not int(dut.abort_rsp_valid.value):
                self.errors.append("abort not answered in the cycle after the request")
            else:
                answer = int(dut.abort_rsp_found.value)
                if found is not None and answer != found:
                    self.errors.append(f"abort of ring {number} index {index}: found {answer}, "
                                       f"expected {found}")
                if answer != int(bool(live)):
                    self.errors.append(f"abort of ring {number} index {index}: found {answer}, "
                                       f"the model has {live}")
                self.answers.append((number, index, answer, live[0] if live else None))
                if live:
                    self.found[live[0]] = self.cycle
                    self.flag_due = (live[0], aborted)
            self.pending_abort = None
        elif int(dut.abort_rsp_valid.value):
            self.errors.append("abort answer without a request")
        if issued is not None:
            self.found.pop(issued, None)
            self.fetched.pop(issued, None)
            self.cleared.append(issued)
        if int(dut.fetch_valid.value):
            self.fetched[int(dut.fetch_job.value)] = (int(dut.fetch_ring.value),
                                                      int(dut.fetch_index.value))
        self.periods.step(int(dut.read_start.value), int(dut.read_drop.value),
                          int(dut.fetch_valid.value), int(dut.fetch_ring.value),
                          int(dut.fetch_job.value), int(dut.ring_restart.value))

    def _drive(self):
        dut = self.dut
        self._memory()
        dut.tb_req_ready.value = int(not self.hold_tb and self.rng.random() < self.tb_ready)
        dut.job_ready.value = int(not self.hold_job and self.rng.random() < self.job_ready)
        dut.hdr_issue_valid.value = 0
        if self.headers and self.headers[0][0] <= self.cycle:
            _, job_id, number, index = self.headers.popleft()
            dut.hdr_issue_valid.value = 1
            dut.hdr_issue_job.value = job_id
        dut.abort_req_valid.value = 0
        if self.aborts and self.pending_abort is None:
            number, index, found = self.aborts.popleft()
            dut.abort_req_valid.value = 1
            dut.abort_req_ring.value = number
            dut.abort_req_index.value = index
            self.pending_abort = (number, index, found, self.cycle)
        self._drive_rings()

    async def _run(self):
        dut = self.dut
        while True:
            if self.in_reset:
                for name in ("desc_rsp_valid", "hdr_issue_valid", "abort_req_valid",
                             "tb_req_ready", "job_ready", "desc_req_ready"):
                    getattr(dut, name).value = 0
                self.pending_abort = None
                self._drive_rings()
                await RisingEdge(dut.clk)
                self.cycle += 1
                continue
            self._drive()
            await ReadOnly()
            self._sample()
            await RisingEdge(dut.clk)
            self.cycle += 1


def random_descriptor(rng, tag):
    """A descriptor that is valid most of the time and out of range now and then."""
    desc = EncDesc(tag=tag & 0xFFFF, bg2=int(rng.random() < 0.4), junk=rng.randrange(1 << 30))
    desc.qm = rng.choice([1, 2, 2, 4, 6, 8])
    desc.layers = rng.randint(1, 4)
    desc.rv = rng.randrange(4)
    kcb = 3840 if desc.bg2 else 8448
    shape = rng.random()
    if shape < 0.5:
        desc.tbs = 8 * rng.randint(3, 478)
    elif shape < 0.92:
        blocks = rng.choice([2, 3, rng.randint(2, 20), rng.randint(2, 152)])
        per_block = rng.randint((kcb - 24) // 2, kcb - 24)
        per_block -= per_block % 8
        desc.tbs = max(3832, blocks * per_block - 24)
        if rng.random() < 0.7:
            desc.tbs -= desc.tbs % 8
    else:
        desc.tbs = rng.randrange(1 << 24)
    b = desc.tbs + (24 if desc.tbs > 3824 else 16)
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    kp = b // max(c, 1) + (24 if c > 1 else 0)
    step = desc.layers * desc.qm
    rate = rng.choice([0.1, 0.3, 0.5, 0.7, 0.9, rng.uniform(0.05, 0.95)])
    e = max(step, int(kp / rate))
    desc.g = step * max(1, (c * e) // step)
    if rng.random() < 0.05:
        desc.g += rng.randint(1, 3)
    if rng.random() < 0.03:
        desc.g = rng.randrange(1 << 32)
    if rng.random() < 0.4:
        desc.tbs_lbrm = 0
    elif rng.random() < 0.8:
        n = 66 * 384 if not desc.bg2 else 50 * 384
        desc.tbs_lbrm = -(-rng.randint(kp // 2, n) * 2 * max(c, 1) // 3)
    else:
        desc.tbs_lbrm = rng.randrange(1 << 32)
    desc.in_addr = rng.randrange(1 << 40)
    desc.out_addr = rng.randrange(1 << 35) * 32
    desc.status_addr = rng.randrange(1 << 35) * 32
    if rng.random() < 0.03:
        desc.out_addr += rng.randint(1, 31)
    if rng.random() < 0.2:
        desc.in_addr |= rng.randrange(1 << 24) << 40
        desc.status_addr |= rng.randrange(1 << 24) << 40
    return desc
