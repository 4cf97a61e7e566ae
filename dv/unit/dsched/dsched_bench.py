"""Bench for bt_dsched: a stand-in for the datapath's counts, a crc responder and the checks."""

import collections
import dataclasses
import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))

from btmodel.tables import CIRCULANTS, LIFTING_SIZES, ROWS, base_graph, set_index  # noqa: E402
from dsched_model import (  # noqa: E402
    ALPHA_W, DEC_END, ITER_CYCLES, READ_OP, SLOTS, WRITE_OP, ZC_W, Expected, SlotJob, decode_alone,
    pack_word, split, unpack_fields)

PERIOD_NS = 10
LANES = 384
BG2_KB = (6, 8, 9, 10)
# latencies of the stand-in, from the read or write as seen on the port
LAYER_LATENCY = 7
WRITE_LATENCY = 5
ALPHA_SAMPLE = 5


@dataclasses.dataclass
class Pack:
    bg2: bool
    slots_log: int
    slots: dict
    buffer: int = 0
    aborts: list = dataclasses.field(default_factory=list)  # (cycles after block start, slot)
    name: str = ""
    records: dict = dataclasses.field(default_factory=dict)
    start_cycle: int = None
    first_read: int = None
    aborted_slots: set = dataclasses.field(default_factory=set)

    @property
    def width(self):
        return LANES >> self.slots_log


def random_job(rng, bg2, zc, job, limit=None, converge=None, et_en=None, adapt_en=None):
    limit = limit if limit is not None else rng.choice([1, 2, 3, 4, 5, 6, 8, 10])
    converge = converge if converge is not None else rng.randint(0, limit + 2)
    unsat = [rng.randint(1, 40) if i < converge else 0 for i in range(limit + 2)]
    changed = [i < converge or rng.random() < 0.2 for i in range(limit + 2)]
    # a converged iteration can still flip a hard decision once more
    if converge < limit + 2 and rng.random() < 0.3:
        changed[converge] = True
    crc = [rng.random() < (0.85 if i >= converge else 0.1) for i in range(limit + 2)]
    return SlotJob(job=job, zc=zc, ils=set_index(zc), kb=22 if not bg2 else rng.choice(BG2_KB),
                   iter_limit=limit, et_en=rng.random() < 0.6 if et_en is None else et_en,
                   adapt_en=rng.random() < 0.4 if adapt_en is None else adapt_en,
                   norm=[rng.randint(1, 16) for _ in range(16)], unsat=unsat, changed=changed, crc=crc,
                   check_unsat=rng.choice([0, 0, 3, 17]))


def random_pack(rng, bg2, slots_log, count=None, next_job=0, **kwargs):
    width = LANES >> slots_log
    count = count if count is not None else (1 << slots_log)
    sizes = [z for z in LIFTING_SIZES if z <= width]
    slots = {}
    for g in range(count):
        slots[g] = random_job(rng, bg2, rng.choice(sizes), (next_job + g) % 16, **kwargs)
    return Pack(bg2=bg2, slots_log=slots_log, slots=slots)


class Bench:
    def __init__(self, dut, seed=1, crc_delay=(10, 60), end_stall=0.2, crc_stall=0.2, rom_load=0.0,
                 watchdog=400000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.crc_delay = crc_delay
        self.end_stall = end_stall
        self.crc_stall = crc_stall
        self.rom_load = rom_load
        self.watchdog = watchdog
        self.cycle = 0
        self.pending = collections.deque()
        self.presented = None
        self.accepted = collections.deque()
        self.finished = []
        self.decoding = None
        self.errors = []
        self.iter_pulses = []
        self.next_buffer = 0
        self.aborts = []
        # stand-in datapath
        self.layer_queue = collections.deque()
        self.write_queue = collections.deque()
        self.alpha_queue = collections.deque()
        self.last_busy = -10
        self.pass_index = 0
        self.layer_reads = []
        self.layer_parts = {}
        self.write_iteration = [0] * SLOTS
        self.read_iteration = [0] * SLOTS
        self.updated = 0
        self.changed_done = [set() for _ in range(SLOTS)]
        self.circulants = {}
        self.bank_writer = {}
        self.bank_columns = {}
        # crc responder
        self.crc_job = None
        self.work_samples = []
        # directed tests drive inputs after the bench, before the cycle is sampled
        self.hook = None

    async def start(self, reset_cycles=4):
        dut = self.dut
        for name in ("i_start_valid", "i_start", "i_end_ready", "i_abort_valid", "i_abort_job",
                     "i_crc_req_ready", "i_crc_done", "i_crc_ok", "i_layer_valid", "i_layer_update",
                     "i_layer_pass_last", "i_layer_unsat", "i_write_valid", "i_write_pass_last",
                     "i_write_changed", "i_dpath_busy", "i_other_req", "i_other_bg2", "i_other_index"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def submit(self, pack):
        pack.buffer = self.next_buffer
        self.next_buffer ^= 1
        self.pending.append(pack)

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(f"cycle {self.cycle}: {text}")

    # stand-in datapath: counts of a layer split over the layers of a pass
    def _parts(self, slot, kind, total, zc):
        key = (self.pass_index, slot, kind)
        if key not in self.layer_parts:
            layers = ROWS[self.decoding.bg2]
            parts = [0] * layers
            for _ in range(total):
                room = [k for k in range(layers) if parts[k] < zc]
                parts[self.rng.choice(room)] += 1
            self.layer_parts[key] = parts
        return self.layer_parts[key]

    # A pass that does not update a slot after its last update counts as its check pass, because
    # its lanes no longer change. Passes that a slot sits out before then give other counts.
    def _layer_counts(self, update, layer_number):
        pack = self.decoding
        counts = [0] * SLOTS
        for g, job in pack.slots.items():
            i = self.read_iteration[g]
            if update >> g & 1:
                total = job.unsat[i] if i < len(job.unsat) else 5
                kind = "update"
            elif i == job.iter_limit:
                total, kind = job.check_unsat, "check"
            else:
                total, kind = self.rng.randint(0, 9), "other"
            counts[g] = self._parts(g, kind, total, job.zc)[layer_number]
        return counts

    def _on_read(self, op):
        pack = self.decoding
        if pack is None:
            self.error("read with no pack decoding")
            return
        if pack.first_read is None:
            pack.first_read = self.cycle
        column, layer = op["column"], op["layer"]
        self.circulants[op["circulant"]] = (layer, column)
        down = split(op["down"], SLOTS, ZC_W)
        up = split(op["up"], SLOTS, ZC_W)
        graph = base_graph(pack.bg2)
        for g in range(SLOTS):
            job = pack.slots.get(g)
            if job is None:
                if down[g] or up[g] or (op["update"] >> g & 1) or (op["hard"] >> g & 1):
                    self.error(f"unused slot {g} has a shift or a mask bit")
                continue
            value = int(graph[job.ils][layer, column])
            if value < 0:
                self.error(f"read of layer {layer} column {column} that has no circulant")
                continue
            if down[g] != value % job.zc or up[g] != job.zc - value % job.zc:
                self.error(f"slot {g} shift {down[g]}/{up[g]} at layer {layer} column {column}, "
                           f"expected {value % job.zc} of zc {job.zc}")
            hard = op["hard"] >> g & 1
            bank = op["bank"] >> g & 1
            update = op["update"] >> g & 1
            iteration = self.read_iteration[g]
            if g in pack.records and (hard or update):
                self.error(f"slot {g} read with a mask bit after its end record")
            if update:
                self.updated |= 1 << g
                if iteration >= job.iter_limit:
                    self.error(f"slot {g} updates in pass {self.pass_index} after {iteration} iterations")
            if hard:
                if column >= job.kb:
                    self.error(f"slot {g} hard decisions of column {column} beyond kb {job.kb}")
                if self.crc_job is not None and self.crc_job[0] == g and self.crc_job[1] == bank:
                    self.error(f"slot {g} bank {bank} written while its crc is in progress")
                # the bank holds iteration i, or the check pass as i = limit
                key = (g, bank)
                if self.bank_writer.get(key) != (self.pass_index, iteration):
                    self.bank_writer[key] = (self.pass_index, iteration)
                    self.bank_columns[key] = set()
                self.bank_columns[key].add(column)
            if (hard or update) and bank != (iteration & 1):
                self.error(f"slot {g} bank {bank} in its iteration {iteration}, pass {self.pass_index}")
        if op["first"]:
            self.layer_reads = []
        elif self.layer_reads and (op["update"] != self.layer_reads[0]["update"]):
            self.error("update mask changed inside a layer")
        self.layer_reads.append(op)
        if op["last"]:
            first = self.layer_reads[0]
            self._layer_end(first["update"], op["pass_last"])
            if first["update"]:
                self.alpha_queue.append((self.cycle + ALPHA_SAMPLE, first["update"], list(self.read_iteration)))
        if op["pass_last"]:
            self.pass_index += 1
            self.layers_in_pass = 0
            for g in range(SLOTS):
                self.read_iteration[g] += self.updated >> g & 1
            self.updated = 0

    def _layer_end(self, update, pass_last):
        number = getattr(self, "layers_in_pass", 0)
        self.layers_in_pass = number + 1
        counts = self._layer_counts(update, number)
        self.layer_queue.append((self.cycle + LAYER_LATENCY, update, pass_last, counts))

    def _on_write(self, op):
        pack = self.decoding
        layer, column = self.circulants.get(op["circulant"], (None, None))
        if column != op["column"]:
            self.error(f"write of circulant {op['circulant']} names column {op['column']}, read {column}")
            return
        down = split(op["down"], SLOTS, ZC_W)
        up = split(op["up"], SLOTS, ZC_W)
        graph = base_graph(pack.bg2)
        changed = 0
        for g in range(SLOTS):
            job = pack.slots.get(g)
            if job is None:
                if down[g] or up[g]:
                    self.error(f"unused slot {g} has a write-back shift")
                continue
            value = int(graph[job.ils][layer, column]) % job.zc
            want_down = (job.zc - value) % job.zc
            want_up = job.zc if value == 0 else value
            if down[g] != want_down or up[g] != want_up:
                self.error(f"slot {g} write-back shift {down[g]}/{up[g]}, expected {want_down}/{want_up}")
            if op["update"] >> g & 1:
                iteration = self.write_iteration[g]
                if (iteration < len(job.changed) and job.changed[iteration]
                        and iteration not in self.changed_done[g]):
                    self.changed_done[g].add(iteration)
                    changed |= 1 << g
                if op["pass_last"]:
                    self.write_iteration[g] += 1
        self.write_queue.append((self.cycle + WRITE_LATENCY, op["pass_last"], changed))

    def _crc_result(self, slot, bank):
        pack = self.decoding
        job = pack.slots[slot]
        writer = self.bank_writer.get((slot, bank), (None, None))[1]
        if writer is None or writer > job.iter_limit:
            self.error(f"slot {slot} crc of bank {bank} written in iteration {writer}")
            return False
        missing = set(range(job.kb)) - self.bank_columns[(slot, bank)]
        if missing:
            self.error(f"slot {slot} crc of bank {bank} without columns {sorted(missing)[:4]}")
        return job.crc[writer]

    def _drive_start(self):
        dut = self.dut
        if self.presented is None and self.pending:
            self.presented = self.pending.popleft()
            dut.i_start.value = pack_word(self.presented.bg2, self.presented.slots_log, self.presented.buffer,
                                          self.presented.slots)
        dut.i_start_valid.value = int(self.presented is not None)

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        self.cycle += 1
        if self.cycle > self.watchdog:
            raise AssertionError(f"watchdog: {self.watchdog} cycles without finishing")

        # drive
        self._drive_start()
        dut.i_end_ready.value = int(self.rng.random() >= self.end_stall)
        if self.layer_queue and self.layer_queue[0][0] == self.cycle:
            _, update, pass_last, counts = self.layer_queue.popleft()
            dut.i_layer_valid.value = 1
            dut.i_layer_update.value = update
            dut.i_layer_pass_last.value = int(pass_last)
            dut.i_layer_unsat.value = sum(c << (9 * g) for g, c in enumerate(counts))
        else:
            dut.i_layer_valid.value = 0
            dut.i_layer_update.value = self.rng.getrandbits(SLOTS)
            dut.i_layer_pass_last.value = self.rng.getrandbits(1)
        if self.write_queue and self.write_queue[0][0] == self.cycle:
            _, pass_last, changed = self.write_queue.popleft()
            dut.i_write_valid.value = 1
            dut.i_write_pass_last.value = int(pass_last)
            dut.i_write_changed.value = changed
        else:
            dut.i_write_valid.value = 0
            dut.i_write_pass_last.value = self.rng.getrandbits(1)
            dut.i_write_changed.value = 0
        dut.i_dpath_busy.value = int(bool(self.layer_queue or self.write_queue)
                                     or self.cycle - self.last_busy < 3)
        dut.i_crc_req_ready.value = int(self.crc_job is None and self.rng.random() >= self.crc_stall)
        if self.crc_job is not None and self.crc_job[2] == self.cycle:
            slot, bank, _ = self.crc_job
            dut.i_crc_done.value = 1
            dut.i_crc_ok.value = int(self._crc_result(slot, bank))
            self.crc_job = None
        else:
            dut.i_crc_done.value = 0
            dut.i_crc_ok.value = self.rng.getrandbits(1)
        abort = [a for a in self.aborts if a[0] == self.cycle]
        dut.i_abort_valid.value = int(bool(abort))
        dut.i_abort_job.value = abort[0][1] if abort else self.rng.randrange(16)
        dut.i_other_req.value = int(self.rng.random() < self.rom_load)
        dut.i_other_bg2.value = self.rng.getrandbits(1)
        dut.i_other_index.value = self.rng.randrange(197)
        if self.hook is not None:
            self.hook(self)

        # sample
        await ReadOnly()
        if dut.i_start_valid.value and dut.o_start_ready.value:
            self.accepted.append(self.presented)
            self.presented = None
        if dut.o_block_start.value:
            self._block_start()
        if dut.o_read_valid.value:
            self.last_busy = self.cycle
            self._on_read(unpack_fields(READ_OP, dut.o_read.value.to_unsigned()))
        if dut.o_write_valid.value:
            self.last_busy = self.cycle
            self._on_write(unpack_fields(WRITE_OP, dut.o_write.value.to_unsigned()))
        while self.alpha_queue and self.alpha_queue[0][0] == self.cycle:
            self._check_alpha(*self.alpha_queue.popleft()[1:])
        if dut.o_crc_req_valid.value and dut.i_crc_req_ready.value:
            slot = int(dut.o_crc_req_slot.value)
            bank = int(dut.o_crc_req_bank.value)
            self.crc_job = (slot, bank, self.cycle + self.rng.randint(*self.crc_delay))
        if dut.o_iter_pulse.value:
            self.iter_pulses.append(self.cycle)
        self.work_samples.append((self.cycle, int(dut.o_busy.value), int(dut.o_work_left.value)))
        if dut.o_end_valid.value and dut.i_end_ready.value:
            self._on_end(unpack_fields(DEC_END, dut.o_end.value.to_unsigned()))

    def _block_start(self):
        if not self.accepted:
            self.error("pack start with no pack accepted")
            return
        pack = self.accepted[0]
        if self.decoding is not None and self.decoding is pack:
            self.error("pack started twice")
        self.decoding = pack
        pack.start_cycle = self.cycle
        self.pass_index = 0
        self.layers_in_pass = 0
        self.layer_parts = {}
        self.write_iteration = [0] * SLOTS
        self.read_iteration = [0] * SLOTS
        self.updated = 0
        self.changed_done = [set() for _ in range(SLOTS)]
        self.bank_writer = {}
        self.bank_columns = {}
        self.layer_reads = []
        # the inputs of this cycle are driven already, so an abort comes one cycle later at the earliest
        for after, slot in pack.aborts:
            self.aborts.append((self.cycle + max(after, 1), pack.slots[slot].job))
            pack.aborted_slots.add(slot)
        zc = split(self.dut.o_zc.value.to_unsigned(), SLOTS, ZC_W)
        for g in range(SLOTS):
            want = pack.slots[g].zc if g in pack.slots else 0
            if zc[g] != want:
                self.error(f"slot {g} lifting size {zc[g]} to the datapath, expected {want}")
        if int(self.dut.o_slots_log.value) != pack.slots_log:
            self.error("slot count to the datapath differs from the pack's")

    def _check_alpha(self, update, iterations):
        pack = self.decoding
        for g, job in pack.slots.items():
            iteration = iterations[g]
            if update >> g & 1 and iteration < job.iter_limit:
                values = split(self.dut.o_alpha_odd.value.to_unsigned() if iteration & 1
                               else self.dut.o_alpha_even.value.to_unsigned(), SLOTS, ALPHA_W)
                want = decode_alone(job).alpha[iteration]
                if values[g] != want:
                    self.error(f"slot {g} factor {values[g]} in iteration {iteration}, expected {want}")

    def _on_end(self, record):
        if not self.accepted:
            self.error("end record with no pack")
            return
        pack = self.accepted[0]
        slot = record["lane_slot"]
        if slot not in pack.slots:
            self.error(f"end record of unused slot {slot}")
            return
        if slot in pack.records:
            self.error(f"second end record of slot {slot}")
        if record["buffer"] != pack.buffer:
            self.error(f"end record names buffer {record['buffer']}")
        record["cycle"] = self.cycle
        record["content"] = self.bank_writer.get((slot, record["bank"]), (None, None))[1]
        pack.records[slot] = record
        done = len(pack.records) == len(pack.slots)
        if bool(record["pack_last"]) != done:
            self.error(f"slot {slot} end record with pack_last {record['pack_last']}")
        if record["pack_last"] and (self.layer_queue or self.write_queue or self.crc_job):
            self.error("last end record before the datapath drained")
        if done:
            self.accepted.popleft()
            self.finished.append(pack)
            if self.decoding is pack:
                self.decoding = None
            self._check_pack(pack)

    def _check_pack(self, pack):
        for g, job in pack.slots.items():
            record = pack.records[g]
            label = f"pack {pack.name} slot {g} (zc {job.zc}, limit {job.iter_limit})"
            if job.aborted:
                if not record["aborted"] or record["pass"] or record["iterations"]:
                    self.error(f"{label}: aborted before the start, record {record}")
                continue
            expect = decode_alone(job)
            if g in pack.aborted_slots:
                if not record["aborted"] or record["pass"] or record["iterations"] > expect.iterations:
                    self.error(f"{label}: abort not reported, record {record}")
                continue
            if record["aborted"]:
                self.error(f"{label}: aborted without an abort")
                continue
            wanted = {"iterations": expect.iterations, "pass": int(expect.passed),
                      "crc_ok": int(expect.crc_ok), "syndrome_ok": int(expect.syndrome_ok),
                      "check_pass": int(expect.check_pass), "bank": expect.bank}
            for key, value in wanted.items():
                if record[key] != value:
                    self.error(f"{label}: {key} {record[key]}, model {value}")
            content = job.iter_limit if expect.check_pass else expect.iterations - 1
            if record["content"] != content:
                self.error(f"{label}: bank {record['bank']} holds iteration {record['content']}, "
                           f"the result is that of {content}")

    async def run_until_done(self, extra_cycles=20):
        while self.pending or self.presented is not None or self.accepted:
            await self.step()
        for _ in range(extra_cycles):
            await self.step()
        records = [r for pack in self.finished for r in pack.records.values()]
        self.dut._log.info(
            f"{len(self.finished)} packs, {len(records)} slot results "
            f"({sum(r['pass'] for r in records)} passed, {sum(r['check_pass'] for r in records)} check "
            f"passes, {sum(r['aborted'] for r in records)} aborted, "
            f"{sum(r['iterations'] for r in records)} iterations) in {self.cycle} cycles")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    def check_work_left(self):
        """The largest limit's time at a pack's start, no rise within a pack, 0 once idle."""
        samples = {cycle: (busy, work) for cycle, busy, work in self.work_samples}
        for pack in self.finished:
            if pack.start_cycle is None:
                continue
            limits = [job.iter_limit for g, job in pack.slots.items() if not job.aborted]
            want = max(limits) * ITER_CYCLES[pack.bg2]
            got = samples.get(pack.start_cycle + 3, (0, None))[1]
            if got != want:
                self.error(f"pack {pack.name}: work left {got} at its start, expected {want}")
        previous = None
        idle = 0
        for cycle, busy, work in self.work_samples:
            idle = 0 if busy else idle + 1
            if idle > 3 and work:
                self.error(f"work left {work} at cycle {cycle} with no pack decoding")
            if not busy:
                previous = None
            elif previous and work > previous:
                self.error(f"work left rose from {previous} to {work} at cycle {cycle}")
            if busy:
                previous = work
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
