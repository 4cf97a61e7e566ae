import logging
import os
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import ClockCycles

import btmodel
from btmodel import encoder
from env import regs
from env.ring_bench import OUT_AREA, POISON, RING_AREA, RING_WB_AREA, SYS_MEMORY, RingBench

IN_AREA = 0x0200_0000
SPARE = 64

ENC_ID_VALUE = 0x4254_454E
ENC_VERSION_VALUE = 0x0001_0000
BUSY_CYCLES = 0x080
JOBS = 0x084
BLOCKS = 0x088
RING_STATUS_HALTED, RING_STATUS_TAIL_ERR, RING_STATUS_DESC_RD_ERR, RING_STATUS_WR_ERR = 1, 2, 4, 8

DESC_ARID = 0
READ_ARID = 1
WRITE_AWID = 0

# outputs that must be low while reset is held
RESET_QUIET = ("sys_arvalid", "sys_awvalid", "sys_wvalid", "sys_rready", "sys_bready", "apb_pready")

LOG = logging.getLogger("cocotb.enc")


def run_seed(default):
    seed = int(os.environ.get("BT_SEED", default))
    LOG.info("random seed %d", seed)
    return seed


@dataclass
class EncJob:
    ring: int
    index: int
    desc: encoder.EncDescriptor
    data: bytes
    sequence: int = 0
    doorbell_cycle: int = 0
    abort_found: bool = None
    read_error: bool = False
    write_error: bool = False
    checked: dict = field(default_factory=dict)

    @property
    def out_length(self):
        return -(-self.desc.g // 8)


class EncBench(RingBench):
    POLL = 20
    SETTLE = 200
    IDLE_LIMIT = 400_000

    def __init__(self, dut, seed=1, latency=300, stall=0.1, watchdog=2_000_000):
        self.rng = np.random.default_rng(seed)
        super().__init__(dut, (("sys", SYS_MEMORY),), RESET_QUIET, latency, stall, seed, watchdog)
        self.in_next = IN_AREA
        self.tag = 0
        self.failures = []

    # jobs

    def prepare(self, a, bg2, g, qm=2, layers=1, rv=0, tbs_lbrm=0, offset=None, data=None, **fields):
        """A descriptor with its transport block in memory and fresh, poisoned output and status areas."""
        self.tag = (self.tag + 1) & 0xFFFF
        if offset is None:
            offset = int(self.rng.integers(0, 64))
        if data is None:
            data = self.rng.integers(0, 256, a // 8, dtype=np.uint8).tobytes()
        desc = encoder.EncDescriptor(tag=fields.pop("tag", self.tag), bg2=int(bg2), tbs=a, g=g, qm=qm, layers=layers,
                                     rv=rv, tbs_lbrm=tbs_lbrm, **fields)
        desc.in_addr = self.in_next + offset
        self.sys.write(desc.in_addr, bytes(data))
        self.in_next += (offset + max(len(data), a // 8) + 0x1000) & ~0xFFF
        out_bytes = -(-g // 8) if 0 <= g < (1 << 28) else 0
        desc.out_addr = self.out_next + (desc.out_addr or 0)
        self.sys.write(self.out_next, bytes([POISON]) * (out_bytes + SPARE))
        self.sys.watch.append((self.out_next, self.out_next + out_bytes + SPARE))
        self.out_next += (out_bytes + SPARE + 0x1000) & ~0xFFF
        desc.status_addr = self.status_next + (desc.status_addr or 0)
        self.sys.write(self.status_next, bytes([POISON]) * 0x100)
        self.sys.watch.append((self.status_next, self.status_next + 0x100))
        self.status_next += 0x1000
        return desc, bytes(data)

    async def submit(self, ring, desc, data, doorbell=True):
        def make_job(index, sequence):
            return EncJob(ring, index, desc, data, sequence=sequence)

        return await self.post(ring, desc, make_job, doorbell)

    async def run(self, ring, *args, **kwargs):
        desc, data = self.prepare(*args, **kwargs)
        return await self.submit(ring, desc, data)

    async def abort(self, ring, index, limit=20_000):
        await self.write(regs.ABORT, 1 << 31 | ring << 16 | index)
        start = self.cycles
        while True:
            status = await self.read(regs.ABORT_STATUS)
            if status & 4 and not status & 1:
                return bool(status & 2)
            assert self.cycles - start < limit, "abort did not finish"
            await ClockCycles(self.dut.clk, 4)

    # checks

    def fail(self, text):
        LOG.error(text)
        self.failures.append(text)

    def written(self, start, length):
        """Mask of the bytes in [start, start + length) that a write strobe touched."""
        mask = np.zeros(length, dtype=bool)
        for _, _, address, data in self.sys.write_log:
            lo = max(address, start)
            hi = min(address + len(data), start + length)
            if lo < hi:
                mask[lo - start : hi - start] = True
        return mask

    def tb_as_returned(self, job):
        """The transport block as the memory answers it: an error beat returns zeros."""
        data = bytearray(job.data)
        for start, end in self.sys.read_errors:
            for position in range(len(data)):
                address = job.desc.in_addr + position
                word = address - address % 32
                if word < end and word + 32 > start:
                    data[position] = 0
        return bytes(data)

    def was_read(self, job):
        start = job.desc.in_addr - job.desc.in_addr % 32
        end = job.desc.in_addr + job.desc.tbs // 8
        return any(ident == READ_ARID and address < end and address + 32 * beats > start
                   for cycle, ident, address, beats in self.sys.ar_log)

    def predict(self, job, dropped_from=None):
        # a job aborted before its read was issued never sees the error beat
        bus_err = (job.read_error and self.was_read(job)) or job.write_error
        return encoder.predict_job(job.desc.pack(), self.tb_as_returned(job), ring=job.ring, ring_index=job.index,
                                   dropped_from=dropped_from, bus_err=bus_err)

    def check_job(self, job):
        """Output bytes, spare bytes and header of one finished job against the model."""
        name = f"ring {job.ring} index {job.index} tag {job.desc.tag:#x}"
        prediction = self.predict(job)
        out_start = job.desc.out_addr & encoder.ADDR_MASK
        length = len(prediction.output) if not prediction.desc_error else 0
        out_area = 0 if prediction.desc_error else job.out_length
        seen = self.sys.read(out_start, out_area + SPARE)
        mask = self.written(out_start, out_area + SPARE)
        header_raw = self.sys.read(prediction.header_address, 32)
        header = encoder.unpack_enc_header(header_raw)
        job.checked = {"header": header, "prediction": prediction}

        if prediction.desc_error:
            if mask.any():
                self.fail(f"{name}: descriptor error job wrote output bytes")
            self._check_header(name, job, header_raw, prediction)
            return prediction

        found = bool(header.get("aborted"))
        if found != bool(job.abort_found):
            self.fail(f"{name}: header aborted {int(found)}, abort found {int(bool(job.abort_found))}")
        if mask[length:].any():
            self.fail(f"{name}: bytes written past ceil(G/8) = {length}")

        if not found:
            if seen[:length] != prediction.output or not mask[:length].all():
                self._report_bits(name, seen[:length], prediction.output, mask[:length])
        else:
            dropped = self._dropped_from(prediction, seen, mask)
            if dropped is None:
                self.fail(f"{name}: aborted output matches no block boundary")
                self._report_bits(name, seen[:length], prediction.output, mask[:length])
            else:
                job.checked["dropped_from"] = dropped
                prediction = self.predict(job, dropped_from=dropped)
                job.checked["prediction"] = prediction
        self._check_header(name, job, header_raw, prediction)
        return prediction

    def _dropped_from(self, prediction, seen, mask):
        """The first dropped block that explains an aborted job's output, C when none was."""
        output = prediction.output
        starts = prediction.block_start
        count = prediction.seg.c
        if seen[: len(output)] == output and mask[: len(output)].all():
            return count
        for r in range(count - 1, -1, -1):
            loose = starts[r] // 8
            if mask[loose + 1 :].any():
                continue
            if seen[:loose] == output[:loose] and mask[:loose].all():
                return r
        return None

    def _check_header(self, name, job, raw, prediction):
        if job.write_error and raw == bytes([POISON]) * 32:
            return
        if raw != prediction.header_bytes:
            self.fail(f"{name}: header {encoder.unpack_enc_header(raw)} raw {raw.hex()}, "
                      f"expected {prediction.header} raw {prediction.header_bytes.hex()}")

    def _report_bits(self, name, seen, expected, mask):
        seen_bits = np.unpackbits(np.frombuffer(bytes(seen), dtype=np.uint8))
        expected_bits = np.unpackbits(np.frombuffer(bytes(expected), dtype=np.uint8))
        wrong = np.flatnonzero(seen_bits != expected_bits)
        missing = np.flatnonzero(~mask)
        self.fail(f"{name}: {wrong.size} output bits differ (first at bit {wrong[:8].tolist()}), "
                  f"{missing.size} bytes not written (first {missing[:8].tolist()})")

    def check_ports(self):
        for cycle, ident, address, beats in self.sys.ar_log:
            in_ring = RING_AREA <= address < RING_WB_AREA
            if in_ring and ident != DESC_ARID:
                self.fail(f"descriptor read at {address:#x} with ARID {ident}")
            if IN_AREA <= address < OUT_AREA and ident != READ_ARID:
                self.fail(f"transport-block read at {address:#x} with ARID {ident}")
            if not in_ring and not IN_AREA <= address < OUT_AREA:
                self.fail(f"read outside the ring and input areas at {address:#x}")
        for cycle, ident, address, beats in self.sys.aw_log:
            if ident != WRITE_AWID:
                self.fail(f"write at {address:#x} with AWID {ident}")
            if RING_AREA <= address < RING_WB_AREA or IN_AREA <= address < OUT_AREA:
                self.fail(f"write into a ring or input area at {address:#x}")
        if self.sys.ready_faults:
            self.fail(f"RREADY or BREADY low outside reset in cycles {self.sys.ready_faults}")
        if self.reset_faults:
            self.fail(f"outputs not quiet in reset: {self.reset_faults}")

    def check_header_after_data(self, job):
        """The header's write address is issued only after the last output write response."""
        out_start = job.desc.out_addr
        out_end = out_start + job.out_length
        status = job.desc.status_addr & ~31
        data_responses = [cycle for cycle, ident, address, error, index in self.sys.b_log
                          if out_start <= address < out_end]
        header_requests = [cycle for cycle, ident, address, beats in self.sys.aw_log
                           if status <= address < status + 32]
        if not header_requests:
            if not job.write_error:
                self.fail(f"tag {job.desc.tag:#x}: no header write seen")
            return
        if len(header_requests) != 1:
            self.fail(f"tag {job.desc.tag:#x}: header written by {len(header_requests)} bursts")
        if data_responses and header_requests[0] <= max(data_responses):
            self.fail(f"tag {job.desc.tag:#x}: header issued in cycle {header_requests[0]}, before the output "
                      f"response in cycle {max(data_responses)}")

    def check_no_read(self, job):
        start = job.desc.in_addr
        end = start + max(1, job.desc.tbs // 8)
        for cycle, ident, address, beats in self.sys.ar_log:
            if address < end and address + 32 * beats > start - start % 32:
                self.fail(f"tag {job.desc.tag:#x}: rejected job's transport block was read at {address:#x}")
                return

    async def check(self, jobs, quiesce=True):
        """Every job against the model, then the port rules; fails the test on the first report."""
        if quiesce:
            await self.quiesce()
        blocks = compared = 0
        for job in jobs:
            prediction = self.check_job(job)
            if prediction.desc_error:
                self.check_no_read(job)
            else:
                blocks += prediction.seg.c
                compared += prediction.exact_bytes
        LOG.info("checked %d jobs, %d blocks, %d output bytes compared, cycle %d", len(jobs), blocks, compared,
                 self.cycles)
        for job in jobs:
            self.check_header_after_data(job)
        for ring in {job.ring for job in jobs}:
            ring_jobs = [job for job in self.jobs if job.ring == ring]
            expected = (ring_jobs[-1].index + 1) % self.ring_size[ring]
            head = await self.read(regs.ring(ring, regs.RING_HEAD)) & 0xFFFF
            if head != expected:
                self.fail(f"ring {ring}: RING_HEAD {head}, expected {expected}")
            if self.ring_wb[ring] and not any(job.write_error for job in ring_jobs):
                if self.ring_head_in_memory(ring) != expected:
                    self.fail(f"ring {ring}: head write-back {self.ring_head_in_memory(ring)}, expected {expected}")
        self.check_ports()
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    def header_order(self, jobs):
        """Jobs in the order of their header writes."""
        first = {}
        for index, cycle, address, data in self.sys.write_log:
            for job in jobs:
                if job.desc.status_addr <= address < job.desc.status_addr + 32 and id(job) not in first:
                    first[id(job)] = cycle
        return sorted((job for job in jobs if id(job) in first), key=lambda job: first[id(job)])


def valid_job(rng, bg2=None, multi=None, max_a=None):
    """Random parameters of a job that the encoder must accept."""
    while True:
        graph = int(rng.integers(0, 2)) if bg2 is None else int(bg2)
        several = rng.random() < 0.15 if multi is None else multi
        if several:
            a = int(rng.integers(3832, 4600) // 8 * 8) if graph else int(rng.integers(8432, 9800) // 8 * 8)
        else:
            a = int(rng.integers(3, (max_a or (640 if graph else 1200)) // 8 + 1)) * 8
        qm = int(rng.choice((1, 2, 4, 6, 8)))
        layers = int(rng.integers(1, 5))
        rv = int(rng.integers(0, 4))
        seg = btmodel.segment(a, graph, qm * layers * 64, qm, layers, rv, 0)
        if seg.errors:
            continue
        step = qm * layers
        rate = float(rng.uniform(0.2, 0.95))
        g = step * max(seg.c, int(round(a / rate / step)))
        tbs_lbrm = 0
        if rng.random() < 0.3:
            ncb = int(rng.integers(seg.k - 2 * seg.zc, seg.n + 1))
            tbs_lbrm = -(-2 * seg.c * ncb // 3)
        if btmodel.segment(a, graph, g, qm, layers, rv, tbs_lbrm).errors:
            continue
        return dict(a=a, bg2=graph, g=g, qm=qm, layers=layers, rv=rv, tbs_lbrm=tbs_lbrm)


async def bring_up(dut, seed=1, **kwargs):
    bench = EncBench(dut, seed=seed, **kwargs)
    await bench.reset()
    assert await bench.read(regs.ID) == ENC_ID_VALUE
    assert await bench.read(regs.VERSION) == ENC_VERSION_VALUE
    return bench
