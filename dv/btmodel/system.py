import copy
import dataclasses
from dataclasses import dataclass, field

import numpy as np

from .crc import crc_remainder_bits
from .decoder import decode_block
from .ratematch import combine, decoder_input, harq_region, rate_recover, stored_values
from .segment import segment

HARQ_SLOTS = 256
# one bit more than counts JOB_SLOTS (64) jobs in flight
GEN_BITS = 7
ADDR_MASK = (1 << 40) - 1
HEADER_BYTES = 32

SLOT_EMPTY, SLOT_HELD, SLOT_DONE, SLOT_INVALID = 0, 1, 2, 3

# name, byte offset, lsb, width
DESC_LAYOUT = (
    ("tag", 0x00, 0, 16),
    ("harq_slot", 0x00, 16, 8),
    ("bg2", 0x00, 24, 1),
    ("new_data", 0x00, 25, 1),
    ("harq_en", 0x00, 26, 1),
    ("et_en", 0x00, 27, 1),
    ("adapt_en", 0x00, 28, 1),
    ("reserved_00", 0x00, 29, 3),
    ("tbs", 0x04, 0, 24),
    ("reserved_04", 0x04, 24, 8),
    ("g", 0x08, 0, 32),
    ("qm", 0x0C, 0, 4),
    ("layers", 0x0C, 4, 3),
    ("reserved_0c_lo", 0x0C, 7, 1),
    ("rv", 0x0C, 8, 2),
    ("reserved_0c_mid", 0x0C, 10, 6),
    ("iter_limit", 0x0C, 16, 5),
    ("reserved_0c_hi", 0x0C, 21, 3),
    ("harq_fmt", 0x0C, 24, 2),
    ("reserved_0c_fmt", 0x0C, 26, 2),
    ("harq_scale", 0x0C, 28, 3),
    ("reserved_0c_top", 0x0C, 31, 1),
    ("tbs_lbrm", 0x10, 0, 32),
    ("reserved_14", 0x14, 0, 32),
    ("soft_addr", 0x18, 0, 64),
    ("out_addr", 0x20, 0, 64),
    ("status_addr", 0x28, 0, 64),
    ("harq_addr", 0x30, 0, 64),
    ("norm", 0x38, 0, 64),
)

STATUS_LAYOUT = (
    ("iterations", 0, 5),
    ("pass", 8, 1),
    ("crc_ok", 9, 1),
    ("syndrome_ok", 10, 1),
    ("check_pass", 11, 1),
    ("combined", 12, 1),
    ("restarted", 13, 1),
    ("aborted", 14, 1),
    ("bus_err", 15, 1),
    ("harq_rd_err", 16, 1),
    ("desc_err", 18, 1),
    ("r", 24, 8),
)

HEADER_LAYOUT = (
    ("tag", 0x00, 0, 16),
    ("done", 0x00, 16, 1),
    ("tb_pass", 0x00, 17, 1),
    ("tb_crc_ok", 0x00, 18, 1),
    ("desc_err", 0x00, 19, 1),
    ("aborted", 0x00, 20, 1),
    ("bus_err", 0x00, 21, 1),
    ("harq_rd_err", 0x00, 22, 1),
    ("restarted", 0x00, 23, 1),
    ("c", 0x04, 0, 8),
    ("passed", 0x04, 8, 8),
    ("max_iter", 0x04, 16, 5),
    ("ring_index", 0x08, 0, 16),
    ("ring", 0x08, 16, 2),
    ("iter_sum", 0x0C, 0, 32),
    ("harq_slot", 0x10, 0, 8),
    ("generation", 0x10, 8, GEN_BITS),
)

# header fields of a descriptor-error job, which has no segmentation or slot to report
DESC_ERROR_HEADER = {"c": 0, "generation": 0}

# header generation of a job without HARQ, which runs under no slot generation
NO_HARQ_GENERATION = 0


def _pack_fields(layout, values, size):
    raw = bytearray(size)
    for name, offset, lsb, width in layout:
        value = int(values.get(name, 0)) & ((1 << width) - 1)
        span = (lsb + width + 7) // 8
        word = int.from_bytes(raw[offset : offset + span], "little") | value << lsb
        raw[offset : offset + span] = word.to_bytes(span, "little")
    return bytes(raw)


def _unpack_fields(layout, raw):
    values = {}
    for name, offset, lsb, width in layout:
        span = (lsb + width + 7) // 8
        values[name] = int.from_bytes(raw[offset : offset + span], "little") >> lsb & ((1 << width) - 1)
    return values


def norm_field(table):
    """Descriptor norm field from 16 factors (1 to 16)."""
    if len(table) != 16 or any(not 1 <= int(v) <= 16 for v in table):
        raise ValueError("normalization table needs 16 factors of 1 to 16")
    return sum((int(v) - 1) << (4 * i) for i, v in enumerate(table))


def norm_table(field_value):
    """16 factors from the descriptor norm field."""
    return [(int(field_value) >> (4 * i) & 0xF) + 1 for i in range(16)]


def descriptor_dict(desc):
    """Descriptor fields as a dict, from a dict or any object with the field attributes."""
    if isinstance(desc, dict):
        fields = dict(desc)
    elif dataclasses.is_dataclass(desc):
        fields = dataclasses.asdict(desc)
    else:
        fields = {name: getattr(desc, name) for name, *_ in DESC_LAYOUT if hasattr(desc, name)}
    if not isinstance(fields.get("norm", 0), int):
        fields["norm"] = norm_field(fields["norm"])
    return fields


def pack_descriptor(desc):
    return _pack_fields(DESC_LAYOUT, descriptor_dict(desc), 64)


def unpack_descriptor(raw):
    if len(raw) != 64:
        raise ValueError("a descriptor is 64 bytes")
    return _unpack_fields(DESC_LAYOUT, bytes(raw))


def pack_status(fields):
    word = 0
    for name, lsb, width in STATUS_LAYOUT:
        word |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << lsb
    return word


def unpack_status(word):
    return {name: int(word) >> lsb & ((1 << width) - 1) for name, lsb, width in STATUS_LAYOUT}


def pack_header(fields):
    return _pack_fields(HEADER_LAYOUT, fields, HEADER_BYTES)


def unpack_header(raw):
    return _unpack_fields(HEADER_LAYOUT, bytes(raw))


def pack_bits(bits):
    """Bits MSB first into bytes."""
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


class Memory:
    """Sparse byte memory with the read and write calls of the testbench memory models."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def read(self, address, length):
        out = bytearray(length)
        done = 0
        while done < length:
            page, offset = divmod(address + done, self.PAGE)
            count = min(length - done, self.PAGE - offset)
            if page in self.pages:
                out[done : done + count] = self.pages[page][offset : offset + count]
            done += count
        return bytes(out)

    def write(self, address, data):
        data = bytes(data)
        done = 0
        while done < len(data):
            page, offset = divmod(address + done, self.PAGE)
            count = min(len(data) - done, self.PAGE - offset)
            self.pages.setdefault(page, bytearray(self.PAGE))[offset : offset + count] = data[done : done + count]
            done += count


@dataclass
class Slot:
    generation: int = 0
    record_valid: bool = False
    record_c: int = 0
    record_ncb: int = 0
    record_fmt: int = 0
    record_scale: int = 0
    bitmap: set = field(default_factory=set)
    state: int = SLOT_INVALID

    def record(self):
        """C, Ncb, format and scale of the stored soft buffer."""
        return self.record_c, self.record_ncb, self.record_fmt, self.record_scale

    def invalidate(self):
        self.state = SLOT_INVALID
        self.record_valid = False
        self.bitmap.clear()


@dataclass
class Job:
    """A job and the faults its traffic meets.

    harq_read_errors maps a block r to the storage beats, counted from the start of its soft
    buffer, whose HARQ read answers with an error; harq_write_errors lists blocks whose
    write-back fails.
    """

    desc: dict
    ring: int = 0
    ring_index: int = 0
    abort_from: int = None
    soft_errors: tuple = ()
    harq_read_errors: dict = field(default_factory=dict)
    harq_write_errors: tuple = ()


@dataclass
class BlockPrediction:
    """One block's status; harq_write is (address, S bytes in the job's format) or None, h the combined values."""

    r: int
    status: dict
    word: int
    exact: bool = True
    decode: object = None
    harq_write: tuple = None
    h: np.ndarray = None


@dataclass
class JobPrediction:
    job: Job
    seg: object
    desc_error: bool
    blocks: list
    header: dict
    header_bytes: bytes
    output: bytes
    output_exact_bytes: int
    tb_bits: np.ndarray
    writes: list
    harq_writes: list
    harq_unknown: list
    generation: int
    slot: Slot
    header_unknown: set = field(default_factory=set)


class SystemModel:
    """Transaction-level prediction of jobs taken in dispatch order."""

    def __init__(self, soft_memory, harq_memory=None, slots=HARQ_SLOTS):
        self.soft_memory = soft_memory
        self.harq_memory = harq_memory if harq_memory is not None else Memory()
        self.slot_count = slots
        self.harq_unknown = []
        self.harq_err = None
        self.reset()

    def reset(self):
        self.slots = [Slot() for _ in range(self.slot_count)]

    def clear_slot(self, index):
        slot = self.slots[index]
        slot.state = SLOT_EMPTY
        slot.generation = (slot.generation + 1) % (1 << GEN_BITS)
        slot.record_valid = False
        slot.bitmap.clear()

    def slot_info(self, index):
        slot = self.slots[index]
        return {
            "state": slot.state,
            "generation": slot.generation,
            "record_valid": int(slot.record_valid),
            "record_c": slot.record_c if slot.record_valid else 0,
            "record_ncb": slot.record_ncb if slot.record_valid else 0,
            "record_fmt": slot.record_fmt if slot.record_valid else 0,
            "record_scale": slot.record_scale if slot.record_valid else 0,
        }

    def run(self, jobs):
        return [self.run_job(job) for job in jobs]

    def run_job(self, job):
        if not isinstance(job, Job):
            job = Job(desc=job)
        desc = descriptor_dict(job.desc)
        soft_addr = desc["soft_addr"] & ADDR_MASK
        out_addr = desc["out_addr"] & ADDR_MASK
        status_addr = desc["status_addr"] & ADDR_MASK
        harq_addr = desc["harq_addr"] & ADDR_MASK
        seg = segment(
            desc["tbs"], desc["bg2"], desc["g"], desc["qm"], desc["layers"], desc["rv"], desc["tbs_lbrm"],
            iter_limit=desc["iter_limit"], harq_fmt=desc.get("harq_fmt", 0), harq_scale=desc.get("harq_scale", 0),
        )
        errors = list(seg.errors)
        if out_addr % 32:
            errors.append("output address not 32-byte aligned")
        if status_addr % 32:
            errors.append("status address not 32-byte aligned")
        if harq_addr % 64:
            errors.append("HARQ address not 64-byte aligned")
        header = {
            "tag": desc["tag"],
            "done": 1,
            "ring_index": job.ring_index,
            "ring": job.ring,
            "harq_slot": desc["harq_slot"],
        }

        # descriptor error
        if errors:
            seg.errors = errors
            header.update(desc_err=1, **DESC_ERROR_HEADER)
            header_bytes = pack_header(header)
            return JobPrediction(
                job=job, seg=seg, desc_error=True, blocks=[], header=header, header_bytes=header_bytes,
                output=b"", output_exact_bytes=0, tb_bits=np.zeros(0, dtype=np.int8),
                writes=[(status_addr, header_bytes)], harq_writes=[], harq_unknown=[],
                generation=0, slot=copy.deepcopy(self.slots[desc["harq_slot"]]),
            )

        harq_en = bool(desc["harq_en"])
        combining = harq_en and not desc["new_data"]
        slot = self.slots[desc["harq_slot"]]
        restarted = False
        aborted_from = job.abort_from if job.abort_from is not None else seg.c

        # slot decision at the first block's read stage
        if harq_en:
            record = (seg.c, seg.ncb, seg.harq_fmt, seg.harq_scale)
            matches = slot.record_valid and slot.record() == record
            if not combining or not matches or slot.state == SLOT_INVALID:
                slot.generation = (slot.generation + 1) % (1 << GEN_BITS)
                slot.bitmap.clear()
                slot.record_valid = True
                slot.record_c, slot.record_ncb, slot.record_fmt, slot.record_scale = record
                restarted = combining
            slot.state = SLOT_HELD
        generation = slot.generation if harq_en else NO_HARQ_GENERATION

        blocks = []
        harq_writes = []
        unknown = []
        exact_from = seg.c
        job_bus_err = job_harq_rd_err = False
        offset = soft_addr
        for r in range(seg.c):
            length = seg.e[r]
            soft = np.frombuffer(self.soft_memory.read(offset, length), dtype=np.int8)
            offset += length
            status = {"r": r, "restarted": int(restarted)}
            region = harq_addr + r * seg.harq_bytes

            if r >= aborted_from:
                status["aborted"] = 1
                blocks.append(BlockPrediction(r=r, status=status, word=pack_status(status), exact=False))
                continue

            # read stage
            combined = combining and not restarted and r in slot.bitmap and slot.generation == generation
            prev = None
            if combined:
                beats = tuple(job.harq_read_errors.get(r, ()))
                prev = stored_values(self.harq_memory.read(region, seg.harq_bytes), seg, beats)
                if beats:
                    status["harq_rd_err"] = 1
                    job_harq_rd_err = True
                    exact_from = min(exact_from, r + 1)
                    slot.invalidate()
            if r in job.soft_errors:
                status["bus_err"] = 1
                job_bus_err = True
                if harq_en:
                    slot.invalidate()
            status["combined"] = int(combined)

            s = rate_recover(soft, seg, r)
            h = combine(prev, s, seg)
            result = decode_block(
                decoder_input(h, seg), seg.bg2, seg.zc, seg.ils, desc["iter_limit"], bool(desc["et_en"]),
                bool(desc["adapt_en"]), norm_table(desc["norm"]), seg.cb_crc, seg.kp,
            )
            status.update(
                iterations=result.iterations,
                crc_ok=int(result.crc_ok),
                syndrome_ok=int(result.syndrome_ok),
                check_pass=int(result.check_pass),
            )
            status["pass"] = int(result.passed)
            block = BlockPrediction(
                r=r, status=status, word=pack_status(status), exact=r < exact_from, decode=result, h=h
            )

            # write-back or cancel
            if harq_en:
                if seg.c == 1 and result.passed:
                    slot.bitmap.discard(r)
                else:
                    data = harq_region(h, seg).tobytes()
                    block.harq_write = (region, data)
                    harq_writes.append(block.harq_write)
                    if r in job.harq_write_errors:
                        unknown.append((region, len(data)))
                        exact_from = min(exact_from, r + 1)
                        slot.invalidate()
                        if self.harq_err is None:
                            self.harq_err = desc["harq_slot"]
                    else:
                        self.harq_memory.write(region, data)
                        slot.bitmap.add(r)
            blocks.append(block)

        # transport block
        decoded = [b for b in blocks if b.decode is not None]
        if seg.c == 1:
            tb_bits = decoded[0].decode.hard.ravel()[: seg.a] if decoded else np.zeros(0, dtype=np.int8)
            tb_crc_ok = bool(decoded and decoded[0].decode.crc_ok)
        else:
            parts = [b.decode.hard.ravel()[: seg.kp - 24] for b in decoded]
            joined = np.concatenate(parts) if parts else np.zeros(0, dtype=np.int8)
            tb_crc_ok = len(decoded) == seg.c and not crc_remainder_bits(joined, "24A").any()
            tb_bits = joined[: seg.a]
        aborted = aborted_from < seg.c
        tb_pass = not aborted and tb_crc_ok and all(b.status.get("pass") for b in blocks)
        first_unknown = min(aborted_from, exact_from)
        if first_unknown >= seg.c:
            output_exact_bytes = seg.a // 8
        else:
            output_exact_bytes = min(seg.a, first_unknown * seg.info_bits) // 8
        output = pack_bits(tb_bits)[:output_exact_bytes]
        header_unknown = set()
        if first_unknown < seg.c:
            header_unknown |= {"max_iter", "iter_sum", "tb_crc_ok"}
        if exact_from < seg.c:
            header_unknown |= {"tb_pass", "passed"}

        # an aborted block issues no write-back, and the abort leaves the slot invalid
        if aborted and harq_en and slot.generation == generation:
            slot.invalidate()
        self.harq_unknown.extend(unknown)

        # header and slot state at job end
        iterations = [b.status.get("iterations", 0) for b in blocks]
        header.update(
            tb_pass=int(tb_pass),
            tb_crc_ok=int(tb_crc_ok),
            aborted=int(aborted),
            bus_err=int(job_bus_err),
            harq_rd_err=int(job_harq_rd_err),
            restarted=int(restarted),
            c=seg.c,
            passed=sum(b.status.get("pass", 0) for b in blocks),
            max_iter=max(iterations, default=0),
            iter_sum=sum(iterations),
            generation=generation,
        )
        if harq_en and slot.generation == generation and slot.state != SLOT_INVALID:
            slot.state = SLOT_DONE if tb_pass else SLOT_HELD
        header_bytes = pack_header(header)

        writes = []
        if output:
            writes.append((out_addr, output))
        writes += [(status_addr + 32 + 4 * b.r, b.word.to_bytes(4, "little")) for b in blocks if b.exact]
        writes.append((status_addr, header_bytes))
        return JobPrediction(
            job=job, seg=seg, desc_error=False, blocks=blocks, header=header, header_bytes=header_bytes,
            output=output, output_exact_bytes=output_exact_bytes, tb_bits=tb_bits, writes=writes,
            harq_writes=harq_writes, harq_unknown=unknown, generation=generation, slot=copy.deepcopy(slot),
            header_unknown=header_unknown,
        )


def completion_order_ok(completions):
    """Jobs of one ring complete in ring order.

    completions are (ring, sequence) in completion order, where sequence counts the ring's
    submissions without wrapping at the ring size.
    """
    last = {}
    for ring, sequence in completions:
        if ring in last and sequence <= last[ring]:
            return False
        last[ring] = sequence
    return True
