import copy
import logging
from collections import Counter

import numpy as np

import btmodel
from env import regs
from env.ring_bench import OUT_AREA, RING_AREA, RING_WB_AREA
from env.tb import SOFT_AREA

ABORT_FROM_DUT = -1
HARQ_BEAT = 64
PAGE = 4096


def bits_of(data, count):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))[:count].astype(np.int8)


class Scoreboard:
    """Predicts every job with the reference model and compares what the block wrote.

    Jobs are predicted in the order of their header writes, which is the dispatch order.
    Mismatches are collected and reported together by `check`.
    """

    def __init__(self, tb):
        self.tb = tb
        self.harq_model = btmodel.Memory()
        self.model = btmodel.SystemModel(tb.sys, self.harq_model)
        self.done = []
        self.known = {}
        self.harq_write_regions = []
        self.harq_read_regions = []
        self.harq_buffers = []
        self.harq_aw_seen = 0
        self.harq_ar_seen = 0
        self.sys_ar_seen = 0
        self.sys_aw_seen = 0
        self.expected_write_beats = 0
        self.expected_read_beats = 0
        self.harq_counts_exact = True
        self.slot_alternatives = {}
        self.slot_clears = []
        self.messages = []
        self.log = logging.getLogger("cocotb.scoreboard")

    def fail(self, text):
        if len(self.messages) < 60:
            self.messages.append(text)

    def preload_harq(self, address, data):
        """Gives the block's HARQ memory and the model's copy the same starting contents.

        data is packed in the format of the job that will read it (stimulus.harq_buffer builds it).
        """
        self.tb.harq.write(address, data)
        self.harq_model.write(address, data)
        self._mark(address, len(data), True)

    def forget_harq(self, address, length):
        """Leaves a HARQ range out of the memory comparison from now on."""
        self._mark(address, length, False)

    def reset(self):
        """The block was reset: slots return to INVALID at generation 0, HARQ memory is kept."""
        self.model.reset()
        self.done = []
        self.slot_alternatives = {}
        self.slot_clears = []

        # traffic from before the reset was abandoned with the jobs that issued it
        self.harq_aw_seen = len(self.tb.harq.aw_log)
        self.harq_ar_seen = len(self.tb.harq.ar_log)
        self.sys_ar_seen = len(self.tb.sys.ar_log)
        self.sys_aw_seen = len(self.tb.sys.aw_log)
        self.expected_write_beats = self.expected_read_beats = 0
        self.harq_counts_exact = True

    def clear_slot(self, slot, before=None, after=None, around=None):
        """A slot clear from software, placed in the model before or after a job's read-stage decision.

        A clear around a job was written while the job was in flight, so either side is allowed. A
        clear before the decision makes the job take the generation after the clear's, which is
        never the one it takes otherwise, so the job's header tells the two apart. Without a job the
        clear is applied at once, which suits a clear while no job of the slot is in flight.
        """
        if before is None and after is None and around is None:
            self.model.clear_slot(slot)
        elif around is not None:
            self.slot_clears.append((slot, "around", around))
        else:
            self.slot_clears.append((slot, "before" if before is not None else "after", before or after))

    def _apply_clears(self, job, when):
        for entry in list(self.slot_clears):
            slot, placed, target = entry
            if target is not job:
                continue
            if placed == "around" and when == "before":
                generation = (self.model.slots[slot].generation + 2) % (1 << btmodel.system.GEN_BITS)
                header = btmodel.unpack_header(self.tb.sys.read(job.desc.status_addr, 32))
                placed = "before" if header["generation"] == generation else "after"
                self.slot_clears.remove(entry)
                entry = (slot, placed, target)
                self.slot_clears.append(entry)
            if placed != when:
                continue
            self.slot_clears.remove(entry)
            self.model.clear_slot(slot)
            self.slot_alternatives.pop(slot, None)

    def _mark(self, address, length, known):
        end = address + length
        while address < end:
            page, offset = divmod(address, PAGE)
            count = min(end - address, PAGE - offset)
            mask = self.known.setdefault(page, np.zeros(PAGE, dtype=bool))
            mask[offset:offset + count] = known
            address += count

    # write records

    def _writes_in(self, start, end):
        return [entry for entry in self.tb.sys.write_log if entry[2] < end and entry[2] + len(entry[3]) > start]

    def _byte_counts(self, start, end):
        counts = Counter()
        for _, _, address, data in self._writes_in(start, end):
            for offset in range(max(start, address), min(end, address + len(data))):
                counts[offset] += 1
        return counts

    def _b_cycles(self):
        return {entry[4]: entry[0] for entry in self.tb.sys.b_log}

    def _header_write(self, job):
        status = job.desc.status_addr
        entries = self._writes_in(status, status + 32)
        indices = sorted({entry[0] for entry in entries})
        return indices

    # main check

    async def check(self, jobs, slots=None, quiesce=True):
        """Checks jobs that have completed; call with no job in flight."""
        if quiesce:
            await self.tb.quiesce()
        jobs = list(jobs)
        order = []
        for job in jobs:
            indices = self._header_write(job)
            if len(indices) != 1:
                self.fail(f"ring {job.ring} index {job.index}: header written by {len(indices)} bursts")
                continue
            order.append((indices[0], job))
        order.sort(key=lambda item: item[0])

        # ring order
        completions = [(job.ring, job.sequence) for _, job in order]
        last = {}
        for job in self.done:
            last[job.ring] = max(last.get(job.ring, -1), job.sequence)
        for ring, sequence in completions:
            if sequence <= last.get(ring, -1):
                self.fail(f"ring {ring}: job {sequence} completed out of ring order")
            last[ring] = sequence

        b_cycles = self._b_cycles()
        aw_cycles = [entry[0] for entry in self.tb.sys.aw_log]
        for header_index, job in order:
            self._apply_clears(job, "before")
            self._check_job(job, header_index, b_cycles, aw_cycles)
            self._apply_clears(job, "after")
            self.done.append(job)
        blocks = [block for _, job in order for block in job.expected["prediction"].blocks]
        self.log.info("checked %d jobs, %d blocks: %d passed, %d combined, %d aborted", len(order), len(blocks),
                      sum(block.status.get("pass", 0) for block in blocks),
                      sum(block.status.get("combined", 0) for block in blocks),
                      sum(block.status.get("aborted", 0) for block in blocks))

        self._check_ports()
        used = {job.desc.harq_slot for job in jobs if job.desc.harq_en}
        for slot in sorted(used if slots is None else slots):
            await self.check_slot(slot)
        for ring in sorted({job.ring for job in jobs}):
            await self._check_head(ring)
        if quiesce:
            self._check_harq_memory()
        self.report()

    def report(self):
        if self.messages:
            text = "\n".join(self.messages)
            self.messages = []
            raise AssertionError(f"scoreboard mismatches:\n{text}")

    def _model_job(self, job):
        abort_from = job.abort_from
        seg = btmodel.segment(job.desc.tbs, job.desc.bg2, job.desc.g, job.desc.qm, job.desc.layers, job.desc.rv,
                              job.desc.tbs_lbrm, harq_fmt=getattr(job.desc, "harq_fmt", 0),
                              harq_scale=getattr(job.desc, "harq_scale", 0))
        if abort_from == ABORT_FROM_DUT:
            abort_from = None
            if not seg.desc_error:
                flags = [self.tb.block_status(job, r)["aborted"] for r in range(seg.c)]
                first = flags.index(1) if 1 in flags else seg.c
                if any(flags[first:]) and not all(flags[first:]):
                    self.fail(f"{self._name(job)}: aborted blocks {flags} are not a tail of the job")
                abort_from = first if first < seg.c else None
                job.expected["abort_from"] = first
        return btmodel.Job(desc=job.desc, ring=job.ring, ring_index=job.index, abort_from=abort_from,
                           soft_errors=tuple(job.soft_errors), harq_read_errors=dict(job.harq_read_errors),
                           harq_write_errors=tuple(job.harq_write_errors))

    def _name(self, job):
        return f"ring {job.ring} index {job.index} tag {job.desc.tag:#x}"

    def _check_job(self, job, header_index, b_cycles, aw_cycles):
        desc = job.desc
        name = self._name(job)
        slot = desc.harq_slot
        before = copy.deepcopy(self.model.slots[slot])
        prediction = self.model.run_job(self._model_job(job))
        job.expected["prediction"] = prediction
        seg = prediction.seg
        unknown = set(prediction.header_unknown)

        # an abort after the header write was issued finds nothing
        self._check_abort_found(job, header_index)

        # an abort that reached no block of the job, or reached it before dispatch
        late_abort = job.expected.get("abort_found") and not prediction.desc_error and not prediction.header["aborted"]
        if late_abort:
            prediction.header["aborted"] = 1
            unknown.add("tb_pass")
            if desc.harq_en:
                self._invalidate(slot, prediction.generation)
        if desc.harq_en and job.expected.get("abort_from") == 0:
            unknown |= {"generation", "restarted"}
            self.slot_alternatives[slot] = before

        # header
        raw = self.tb.sys.read(desc.status_addr, 32)
        header = btmodel.unpack_header(raw)
        if btmodel.pack_header(header) != raw:
            self.fail(f"{name}: reserved header bits set: {raw.hex()}")
        wanted = dict(prediction.header)
        wanted.update(job.expected.get("header", {}))
        for field, value in wanted.items():
            if field in unknown:
                continue
            if header[field] != value:
                self.fail(f"{name}: header {field} {header[field]} expected {value}")

        # written bytes
        out_start = desc.out_addr
        out_end = out_start + desc.tbs // 8 + 64
        status_start = desc.status_addr
        status_end = status_start + 0x400
        out_counts = self._byte_counts(out_start, out_end)
        status_counts = self._byte_counts(status_start, status_end)
        words = 0 if prediction.desc_error else seg.c
        for offset in range(status_start, status_end):
            expected = 1 if offset < status_start + 32 + 4 * words else 0
            if status_counts.get(offset, 0) != expected:
                self.fail(f"{name}: status byte {offset - status_start:#x} written {status_counts.get(offset, 0)} "
                          f"times, expected {expected}")
                break
        if prediction.desc_error:
            if out_counts:
                self.fail(f"{name}: descriptor error job wrote output bytes")
            return

        # header after data
        own = [entry for entry in self._writes_in(out_start, out_end) + self._writes_in(status_start + 32, status_end)]
        for index, _, address, _ in own:
            if index > header_index:
                self.fail(f"{name}: write at {address:#x} issued after the header")
                break
            if index not in b_cycles or b_cycles[index] >= aw_cycles[header_index]:
                self.fail(f"{name}: header AW at cycle {aw_cycles[header_index]} before the response of the write "
                          f"at {address:#x} (cycle {b_cycles.get(index)})")
                break

        # block status words
        for block in prediction.blocks:
            r = block.r
            word = int.from_bytes(self.tb.sys.read(status_start + 32 + 4 * r, 4), "little")
            status = btmodel.unpack_status(word)
            if block.exact:
                if word != block.word:
                    self.fail(f"{name}: block {r} status {status} expected {block.status}")
                continue
            fixed = {"r": r, "desc_err": 0}
            if block.status.get("aborted"):
                fixed.update(aborted=1, **{"pass": 0})
            for field, value in fixed.items():
                if status[field] != value:
                    self.fail(f"{name}: block {r} status {field} {status[field]} expected {value}")
            if status["pass"] and job.transport is not None:
                start = r * seg.info_bits
                count = min(seg.info_bits, seg.a - start)
                transmitted = np.asarray(job.transport.a[start:start + count], dtype=np.int8)
                got = bits_of(self.tb.output(job), seg.a)[start:start + count]
                if not np.array_equal(transmitted, got):
                    self.fail(f"{name}: block {r} reports a pass but its bits differ from the transmitted ones")

        # output bytes
        exact = prediction.output_exact_bytes
        view = bytearray(self.tb.output(job))
        for start, end in job.expected.get("output_skip", ()):
            view[start:end] = prediction.output[start:end]
        output = bytes(view)
        if output[:exact] != prediction.output:
            first = next(i for i in range(exact) if output[i] != prediction.output[i])
            self.fail(f"{name}: output byte {first} is {output[first]:#04x}, expected {prediction.output[first]:#04x}")
        limit = desc.tbs // 8
        first_aborted = job.expected.get("abort_from")
        if first_aborted is not None and first_aborted < seg.c:
            limit = min(limit, first_aborted * seg.info_bits // 8 + 1)
        stray = [offset - out_start for offset in out_counts if offset >= out_start + limit]
        if stray:
            self.fail(f"{name}: output bytes written from offset {min(stray)} on, limit {limit}")

        # pass implies a zero syndrome and a matching crc
        for block in prediction.blocks:
            if not (block.exact and block.decode is not None and block.status.get("pass")):
                continue
            hard = block.decode.hard
            if not btmodel.syndrome_zero(hard, seg.bg2, seg.zc, seg.ils):
                self.fail(f"{name}: block {block.r} passes with a nonzero syndrome in the model")
            if btmodel.crc_remainder(hard.ravel()[:seg.kp], seg.cb_crc):
                self.fail(f"{name}: block {block.r} passes with a CRC remainder in the model")
        if header["tb_crc_ok"] and len(output) == seg.a // 8 and "tb_crc_ok" not in unknown:
            bits = bits_of(output, seg.a)
            decoded = [b for b in prediction.blocks if b.decode is not None]
            if seg.c == 1:
                parity = decoded[0].decode.hard.ravel()[seg.a:seg.a + seg.l]
                remainder = btmodel.crc_remainder(np.concatenate([bits, parity]), seg.crc)
            else:
                joined = np.concatenate([b.decode.hard.ravel()[:seg.kp - 24] for b in decoded])
                remainder = btmodel.crc_remainder(np.concatenate([bits, joined[seg.a:seg.a + 24]]), "24A")
            if remainder:
                self.fail(f"{name}: tb_crc_ok with a transport-block CRC remainder over the output bits")
        if header["tb_pass"] and job.transport is not None:
            if not np.array_equal(bits_of(output, seg.a), np.asarray(job.transport.a, dtype=np.int8)):
                self.fail(f"{name}: tb_pass but the output differs from the transmitted bits")

        # harq traffic the job accounts for
        self._account_harq(job, prediction)

    def _check_abort_found(self, job, header_index):
        cycle = job.expected.get("abort_cycle")
        if cycle is None:
            return
        header_aw = self.tb.sys.aw_log[header_index][0]
        if header_aw < cycle and job.expected.get("abort_found"):
            self.fail(f"{self._name(job)}: abort written at cycle {cycle} found the job, whose header AW was at "
                      f"cycle {header_aw}")

    def _invalidate(self, slot, generation):
        state = self.model.slots[slot]
        if state.generation == generation:
            state.invalidate()

    def _account_harq(self, job, prediction):
        seg = prediction.seg
        unknown = {address for address, _ in prediction.harq_unknown}
        for address, data in prediction.harq_writes:
            self.harq_write_regions.append((address, address + len(data)))
            self.harq_buffers.append((address, address + len(data), seg))
            if address in unknown:
                continue
            self._mark(address, len(data), True)
            self.expected_write_beats += len(data) // HARQ_BEAT
        for address, length in prediction.harq_unknown:
            self._mark(address, length, False)
            self.harq_write_regions.append((address, address + length))
            self.harq_counts_exact = False
        for block in prediction.blocks:
            region = job.desc.harq_addr + block.r * seg.harq_bytes
            if block.status.get("combined"):
                self.harq_read_regions.append((region, region + seg.harq_bytes))
                self.expected_read_beats += seg.harq_beats
            if not block.exact or block.status.get("aborted"):
                self.harq_read_regions.append((region, region + seg.harq_bytes))
                self.harq_counts_exact = False

    # port-level rules

    def _check_ports(self):
        sys, harq = self.tb.sys, self.tb.harq
        for cycle, ident, address, beats in sys.ar_log[self.sys_ar_seen:]:
            if RING_AREA <= address < RING_WB_AREA:
                if ident != 0:
                    self.fail(f"descriptor read at {address:#x} with ARID {ident}")
            elif SOFT_AREA <= address < OUT_AREA:
                if ident != 1:
                    self.fail(f"soft-bit read at {address:#x} with ARID {ident}")
            else:
                self.fail(f"read at {address:#x} outside the rings and soft bits")
        self.sys_ar_seen = len(sys.ar_log)
        for cycle, ident, address, beats in sys.aw_log[self.sys_aw_seen:]:
            if ident != 0:
                self.fail(f"system write at {address:#x} with AWID {ident}")
        self.sys_aw_seen = len(sys.aw_log)
        if self.tb.reset_faults:
            self.fail(f"outputs active while reset was held: {self.tb.reset_faults}")
            self.tb.reset_faults.clear()
        for memory in (sys, harq):
            if memory.ready_faults:
                self.fail(f"{memory.name}: RREADY or BREADY low outside reset at cycles {memory.ready_faults}")
                memory.ready_faults.clear()

        # harq bursts
        write_beats = read_beats = 0
        for cycle, ident, address, beats in harq.aw_log[self.harq_aw_seen:]:
            write_beats += beats
            if ident != 0:
                self.fail(f"HARQ write at {address:#x} with AWID {ident}")
            end = address + beats * HARQ_BEAT
            if not any(start <= address and end <= stop for start, stop in self.harq_write_regions):
                self.fail(f"HARQ write burst at {address:#x}, {beats} beats, outside every predicted write-back")
        for cycle, ident, address, beats in harq.ar_log[self.harq_ar_seen:]:
            read_beats += beats
            if ident != 0:
                self.fail(f"HARQ read at {address:#x} with ARID {ident}")
            end = address + beats * HARQ_BEAT
            if not any(start <= address and end <= stop for start, stop in self.harq_read_regions):
                self.fail(f"HARQ read burst at {address:#x}, {beats} beats, outside every combining block")
        if self.harq_counts_exact:
            if write_beats != self.expected_write_beats:
                self.fail(f"HARQ write beats {write_beats}, expected {self.expected_write_beats}")
            if read_beats != self.expected_read_beats:
                self.fail(f"HARQ read beats {read_beats}, expected {self.expected_read_beats}")
        self.harq_aw_seen = len(harq.aw_log)
        self.harq_ar_seen = len(harq.ar_log)
        self.expected_write_beats = self.expected_read_beats = 0
        self.harq_counts_exact = True

    def _check_harq_memory(self):
        """Every known HARQ byte against the model's, which holds each buffer packed in its job's format."""
        for page, mask in sorted(self.known.items()):
            if not mask.any():
                continue
            address = page * PAGE
            seen = np.frombuffer(self.tb.harq.read(address, PAGE), dtype=np.int8)
            wanted = np.frombuffer(self.harq_model.read(address, PAGE), dtype=np.int8)
            wrong = np.flatnonzero(mask & (seen != wanted))
            if wrong.size:
                first = int(wrong[0])
                self.fail(f"HARQ byte {address + first:#x} is {seen[first]}, expected {wanted[first]} "
                          f"({wrong.size} bytes of the page differ){self._describe_code(address + first)}")

    def _describe_code(self, address):
        """The position and codes behind a wrong byte of a compressed buffer, from the last write-back over it."""
        found = [entry for entry in self.harq_buffers if entry[0] <= address < entry[1]]
        if not found:
            return ""
        start, end, seg = found[-1]
        if seg.harq_fmt == 0:
            return ""
        bits = btmodel.softbuf.code_bits(seg.harq_fmt)
        position = (address - start) * 8 // bits
        seen = btmodel.unpack_codes(self.tb.harq.read(start, end - start), seg.harq_fmt)
        wanted = btmodel.unpack_codes(self.harq_model.read(start, end - start), seg.harq_fmt)
        differ = np.flatnonzero(seen != wanted)
        return (f"; buffer at {start:#x} in format {seg.harq_fmt} scale {seg.harq_scale}: position {position} "
                f"holds code {seen[position]}, expected {wanted[position]}, {differ.size} positions differ")

    async def check_slot(self, slot):
        seen = await self.tb.slot_info(slot)
        expected = self.model.slot_info(slot)
        alternative = self.slot_alternatives.pop(slot, None)
        if alternative is not None and not self._slot_matches(seen, expected):
            saved = self.model.slots[slot]
            self.model.slots[slot] = copy.deepcopy(alternative)
            if self._slot_matches(seen, self.model.slot_info(slot)):
                return
            self.model.slots[slot] = saved
        if not self._slot_matches(seen, expected):
            self.fail(f"slot {slot}: {seen}, expected {expected}")

    @staticmethod
    def _slot_matches(seen, expected):
        keys = ["state", "generation", "record_valid"]
        if expected["record_valid"]:
            keys += ["record_c", "record_ncb", "record_fmt", "record_scale"]
        return all(seen[key] == expected[key] for key in keys)

    async def _check_head(self, ring):
        jobs = [job for job in self.done if job.ring == ring]
        if not jobs:
            return
        expected = (max(jobs, key=lambda job: job.sequence).index + 1) % self.tb.ring_size[ring]
        head = await self.tb.read(regs.ring(ring, regs.RING_HEAD)) & 0xFFFF
        if head != expected:
            self.fail(f"ring {ring}: RING_HEAD {head}, expected {expected}")
        if self.tb.ring_wb[ring] and self.tb.ring_head_in_memory(ring) != expected:
            self.fail(f"ring {ring}: head in memory {self.tb.ring_head_in_memory(ring)}, expected {expected}")
