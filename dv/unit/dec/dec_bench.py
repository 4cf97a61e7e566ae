"""Bench for bt_dec: input-buffer model, hard-decision capture, crc responder and checks."""

import collections
import dataclasses
import json
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))

import cocotb
import py3gpp
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import btmodel  # noqa: E402

PERIOD_NS = 10
ENCODER = sys.modules["py3gpp.nrLDPCEncode"]
INFO_COLS = {False: 22, True: 10}
COLS = {False: 68, True: 52}
BG2_KB = (6, 8, 9, 10)
LIFTING_SIZES = btmodel.LIFTING_SIZES


def settings():
    return json.loads(os.environ.get("BT_SETTINGS", "{}"))


@dataclasses.dataclass
class Block:
    bg2: bool
    zc: int
    ils: int
    kb: int
    kp: int
    crc_kind: str
    iter_limit: int
    et_en: bool
    adapt_en: bool
    norm: list
    app: np.ndarray
    job: int = None
    abort_after: int = None
    expect: object = None
    name: str = ""

    def model(self):
        if self.expect is None:
            self.expect = btmodel.decode_block(
                self.app,
                self.bg2,
                self.zc,
                self.ils,
                self.iter_limit,
                self.et_en,
                self.adapt_en,
                self.norm,
                self.crc_kind,
                self.kp,
            )
        return self.expect


def random_norm(rng, low=8, high=16):
    return [int(v) for v in rng.integers(low, high + 1, 16)]


def default_kb(bg2, rng):
    return int(rng.choice(BG2_KB)) if bg2 else 22


def random_block(rng, bg2, zc, iter_limit, et_en, adapt_en, scale=40, name=""):
    """Random initial APP values, with some columns of strong values to vary convergence."""
    cols = COLS[bg2]
    app = np.clip(np.round(rng.normal(0, scale, (cols, zc))), -127, 127).astype(np.int16)
    app[:2] = 0
    kb = default_kb(bg2, rng)
    kp = int(rng.integers(max(1, kb * zc // 2), kb * zc + 1))
    return Block(
        bg2=bg2,
        zc=zc,
        ils=btmodel.set_index(zc),
        kb=kb,
        kp=kp,
        crc_kind=str(rng.choice(["24A", "24B", "16"])),
        iter_limit=iter_limit,
        et_en=et_en,
        adapt_en=adapt_en,
        norm=random_norm(rng),
        app=app,
        name=name,
    )


def encode(bg2, zc, ils, info):
    """Full codeword c_0 .. c_(Nc Zc - 1) from py3gpp; checked against every parity check."""
    bg = 2 if bg2 else 1
    table = ENCODER._load_basegraph(ils, bg)
    if bg2 and zc <= 64:
        # py3gpp's public encoder picks its own set for short base-graph-2 blocks
        word = np.asarray(ENCODER._encode_thangaraj(table, zc, info)).astype(np.int64)
    else:
        coded = py3gpp.nrLDPCEncode(info.reshape(-1, 1).astype(np.int8), bg)[:, 0].astype(np.int64)
        word = np.concatenate([info[: 2 * zc], coded])
        word[word < 0] = 0
    lanes = np.arange(zc)
    for row in range(table.shape[0]):
        parity = np.zeros(zc, dtype=np.int64)
        for col in np.flatnonzero(table[row] >= 0):
            parity ^= word[col * zc + (lanes + int(table[row, col]) % zc) % zc]
        if parity.any():
            raise RuntimeError(f"encoder output fails check row {row} (bg2={bg2}, zc={zc})")
    return word


def codeword_block(rng, bg2, zc, iter_limit, et_en, adapt_en, snr_db=3.0, amplitude=12, name="",
                   break_crc=False):
    """A py3gpp codeword with CRC, filler and Gaussian noise, quantized to 8-bit LLRs.

    break_crc flips one payload bit after the CRC is attached, so the codeword is valid but
    its CRC never matches.
    """
    kb = default_kb(bg2, rng)
    if kb * zc < 24:
        kb = INFO_COLS[bg2]
    k = INFO_COLS[bg2] * zc
    crc_kind = "24B" if zc * kb > 40 else "16"
    crc_len = 24 if crc_kind != "16" else 16
    kp = int(rng.integers(max(crc_len + 1, (kb * zc * 3) // 4), kb * zc + 1))
    payload = rng.integers(0, 2, kp - crc_len)
    message = btmodel.crc_attach(payload, crc_kind).astype(np.int64)
    if break_crc:
        message[0] ^= 1
    info = np.concatenate([message, np.zeros(k - kp, dtype=np.int64)])
    word = encode(bg2, zc, btmodel.set_index(zc), info)
    sigma = 10 ** (-snr_db / 20)
    llr = (1 - 2 * word) + rng.normal(0, sigma, word.size)
    app = np.clip(np.round(llr * amplitude), -127, 127).astype(np.int16).reshape(COLS[bg2], zc)
    app[:2] = 0
    filler = np.arange(kp, k)
    app.reshape(-1)[filler] = 127
    return Block(
        bg2=bg2,
        zc=zc,
        ils=btmodel.set_index(zc),
        kb=kb,
        kp=kp,
        crc_kind=crc_kind,
        iter_limit=iter_limit,
        et_en=et_en,
        adapt_en=adapt_en,
        norm=random_norm(rng, 10, 14),
        app=app,
        name=name,
    )


SLOTS = 8
ZC_W = 9
ILS_W = 3
KB_W = 5
K_W = 14
ITER_W = 5
NORM_W = 5
CRC_KIND = {"24A": 0, "24B": 1, "16": 2}


def column_word(values, lanes):
    """Lane z of a column in bits 8z + 7 .. 8z."""
    padded = np.zeros(lanes, dtype=np.int16)
    padded[: values.size] = values
    return int.from_bytes((padded & 0xFF).astype(np.uint8).tobytes(), "little")


def slots_log_for(zc, lanes):
    """The largest slot count whose slots still hold a block of this lifting size."""
    slots_log = 0
    while slots_log < 3 and zc <= lanes >> (slots_log + 1):
        slots_log += 1
    return slots_log


def pack_fields(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (bits * index)
    return word


@dataclasses.dataclass
class Pack:
    """Blocks of one base graph in the slots of a pack; None marks an unused slot."""
    blocks: list
    slots_log: int = 0
    buffer: int = None
    start: int = None

    @property
    def bg2(self):
        return next(b for b in self.blocks if b is not None).bg2

    def used(self):
        return [g for g, b in enumerate(self.blocks) if b is not None]


class Bench:
    """Drives bt_dec one cycle at a time and checks every slot's end against the model."""

    def __init__(self, dut, seed, end_stall=0.0, crc_stall=0.0, crc_delay=(4, 40), rom_load=0.0,
                 watchdog=200_000):
        self.dut = dut
        self.lanes = len(dut.o_hd_bits)
        # job and reorder widths follow the build's package
        self.job_w = len(dut.i_abort_job)
        self.rob_w = len(dut.i_rob) // SLOTS
        self.jobs = 1 << self.job_w
        self.rng = random.Random(seed)
        self.end_stall = end_stall
        self.crc_stall = crc_stall
        self.crc_delay = crc_delay
        self.rom_load = rom_load
        self.watchdog = watchdog
        self.cycle = 0
        self.pending = collections.deque()
        self.presented = None
        self.buffers = [None, None]
        self.buffer_busy = [False, False]
        self.next_buffer = 0
        self.in_flight = collections.deque()
        self.read_queue = collections.deque()
        self.banks = [[dict(), dict()] for _ in range(SLOTS)]
        self.bank_written = [[0, 0] for _ in range(SLOTS)]
        self.ended = set()
        self.crc_job = None
        self.crc_due = None
        self.aborts = []
        self.results = []
        self.errors = []
        self.iter_pulses = []
        self.started = {}
        self.submitted = 0
        self.previous_end = 0

    async def start(self, reset_cycles=4):
        dut = self.dut
        await self._quiet_inputs()
        cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def _quiet_inputs(self):
        dut = self.dut
        for name in ("i_start_valid", "i_crc_req_ready", "i_crc_done", "i_crc_ok", "i_end_ready",
                     "i_abort_valid", "i_abort_job", "i_other_req", "i_other_index", "i_in_rd_data",
                     "i_buffer", "i_bg2", "i_slots_log", "i_used", "i_zc", "i_ils", "i_kb", "i_kp",
                     "i_crc_kind", "i_iter_limit", "i_et_en", "i_adapt_en", "i_aborted", "i_norm",
                     "i_job", "i_rob"):
            getattr(dut, name).value = 0

    def _name(self, block):
        if block.job is None:
            block.job = self.submitted % self.jobs
        self.submitted += 1

    def submit(self, block):
        """One block alone, in a pack of one slot."""
        self.submit_pack([block], 0)

    def submit_pack(self, blocks, slots_log):
        blocks = list(blocks) + [None] * (SLOTS - len(blocks))
        width = self.lanes >> slots_log
        for block in blocks:
            if block is not None:
                if block.zc > width:
                    raise ValueError(f"zc {block.zc} does not fit a slot of {width} lanes")
                self._name(block)
        self.pending.append(Pack(blocks, slots_log))

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(f"cycle {self.cycle}: {text}")

    def label(self, block, slot=None):
        where = "" if slot is None else f" slot {slot}"
        return f"block {block.name or block.job}{where} (bg{2 if block.bg2 else 1}, zc {block.zc})"

    def pack_columns(self, pack_):
        width = self.lanes >> pack_.slots_log
        columns = []
        for j in range(2, COLS[pack_.bg2]):
            word = 0
            for g, block in enumerate(pack_.blocks):
                if block is not None:
                    word |= column_word(block.app[j], block.zc) << (8 * g * width)
            columns.append(word)
        return columns

    # drive one pack onto the start port
    def _drive_start(self):
        dut = self.dut
        if self.presented is None and self.pending and not self.buffer_busy[self.next_buffer]:
            pack_ = self.pending.popleft()
            buffer = self.next_buffer
            self.next_buffer ^= 1
            self.buffer_busy[buffer] = True
            pack_.buffer = buffer
            self.buffers[buffer] = self.pack_columns(pack_)
            self.presented = pack_
            blocks = pack_.blocks

            def field(get, bits):
                return pack_fields([get(b) if b is not None else 0 for b in blocks], bits)

            dut.i_buffer.value = buffer
            dut.i_bg2.value = int(pack_.bg2)
            dut.i_slots_log.value = pack_.slots_log
            dut.i_used.value = sum(1 << g for g in pack_.used())
            dut.i_zc.value = field(lambda b: b.zc, ZC_W)
            dut.i_ils.value = field(lambda b: b.ils, ILS_W)
            dut.i_kb.value = field(lambda b: b.kb, KB_W)
            dut.i_kp.value = field(lambda b: b.kp, K_W)
            dut.i_crc_kind.value = field(lambda b: CRC_KIND[b.crc_kind], 2)
            dut.i_iter_limit.value = field(lambda b: b.iter_limit, ITER_W)
            dut.i_et_en.value = field(lambda b: int(b.et_en), 1)
            dut.i_adapt_en.value = field(lambda b: int(b.adapt_en), 1)
            dut.i_aborted.value = 0
            dut.i_norm.value = field(lambda b: pack_fields(b.norm, NORM_W), 16 * NORM_W)
            dut.i_job.value = field(lambda b: b.job, self.job_w)
            dut.i_rob.value = field(lambda b: len(self.started) % (1 << self.rob_w), self.rob_w)
        dut.i_start_valid.value = int(self.presented is not None)

    def _crc_of_bank(self, block, slot, bank):
        bits = []
        for col in range((block.kp + block.zc - 1) // block.zc):
            if col not in self.banks[slot][bank]:
                self.error(f"{self.label(block, slot)}: crc requested on bank {bank} without column {col}")
                return False
            word = self.banks[slot][bank][col]
            bits += [(word >> z) & 1 for z in range(block.zc)]
        return btmodel.crc_remainder(np.array(bits[: block.kp]), block.crc_kind) == 0

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        self.cycle += 1
        if self.cycle > self.watchdog:
            raise AssertionError(f"watchdog: {self.watchdog} cycles without finishing")

        # drive
        if self.read_queue and self.read_queue[0][0] == self.cycle:
            dut.i_in_rd_data.value = self.read_queue.popleft()[1]
        else:
            dut.i_in_rd_data.value = 0
        self._drive_start()
        dut.i_end_ready.value = int(self.rng.random() >= self.end_stall)
        dut.i_crc_req_ready.value = int(self.crc_job is None and self.rng.random() >= self.crc_stall)
        if self.crc_job is not None and self.crc_due == self.cycle:
            block, slot, bank, written = self.crc_job
            if self.bank_written[slot][bank] != written:
                self.error(f"{self.label(block, slot)}: bank {bank} written while its crc was in progress")
            dut.i_crc_done.value = 1
            dut.i_crc_ok.value = int(self._crc_of_bank(block, slot, bank))
            self.crc_job = None
        else:
            dut.i_crc_done.value = 0
            dut.i_crc_ok.value = int(self.rng.random() < 0.5)
        abort = [a for a in self.aborts if a[0] == self.cycle]
        dut.i_abort_valid.value = int(bool(abort))
        dut.i_abort_job.value = abort[0][1] if abort else self.rng.randrange(self.jobs)
        dut.i_other_req.value = int(self.rng.random() < self.rom_load)
        dut.i_other_index.value = self.rng.randrange(40)

        # sample
        await ReadOnly()
        if dut.i_start_valid.value and dut.o_start_ready.value:
            pack_ = self.presented
            pack_.start = self.cycle
            self.in_flight.append(pack_)
            for block in pack_.blocks:
                if block is not None:
                    self.started[id(block)] = self.cycle
                    if block.abort_after is not None:
                        self.aborts.append((self.cycle + block.abort_after, block.job))
            self.presented = None
        if dut.o_in_rd_valid.value:
            buffer = int(dut.o_in_rd_buffer.value)
            col = int(dut.o_in_rd_col.value)
            if self.buffers[buffer] is None or col >= len(self.buffers[buffer]):
                self.error(f"input buffer {buffer} read at column {col}")
            else:
                self.read_queue.append((self.cycle + 2, self.buffers[buffer][col]))
        if dut.o_hd_valid.value:
            self._hard_decisions()
        if dut.o_crc_req_valid.value and dut.i_crc_req_ready.value:
            slot = int(dut.o_crc_req_slot.value)
            bank = int(dut.o_crc_req_bank.value)
            block = self.in_flight[0].blocks[slot] if self.in_flight else None
            if block is None:
                self.error(f"crc request for slot {slot} without a block")
            else:
                self.crc_job = (block, slot, bank, self.bank_written[slot][bank])
                self.crc_due = self.cycle + self.rng.randint(*self.crc_delay)
        if dut.o_iter_pulse.value:
            self.iter_pulses.append(self.cycle)
        if dut.o_end_valid.value and dut.i_end_ready.value:
            self._check_end()

    def _hard_decisions(self):
        dut = self.dut
        banks = int(dut.o_hd_bank.value)
        mask = int(dut.o_hd_mask.value)
        col = int(dut.o_hd_col.value)
        bits = int(dut.o_hd_bits.value)
        pack_ = self.in_flight[0] if self.in_flight else None
        width = self.lanes >> (pack_.slots_log if pack_ else 0)
        for slot in range(SLOTS):
            if not mask >> slot & 1:
                continue
            block = pack_.blocks[slot] if pack_ and slot < len(pack_.blocks) else None
            if block is None:
                self.error(f"hard decisions for slot {slot} without a block")
                continue
            if slot in self.ended:
                self.error(f"{self.label(block, slot)}: hard decisions after its end")
            bank = banks >> slot & 1
            word = (bits >> (slot * width)) & ((1 << width) - 1)
            self.banks[slot][bank][col] = word
            self.bank_written[slot][bank] += 1
            if col >= block.kb:
                self.error(f"{self.label(block, slot)}: hard decisions of column {col} beyond kb {block.kb}")
            if word >> block.zc:
                self.error(f"{self.label(block, slot)}: hard decisions above the lifting size")

    def _check_end(self):
        dut = self.dut
        if not self.in_flight:
            self.error("slot end without a pack")
            return
        pack_ = self.in_flight[0]
        slot = int(dut.o_end_lane_slot.value)
        record = {
            "bank": int(dut.o_end_bank.value),
            "iterations": int(dut.o_end_iterations.value),
            "pass": bool(dut.o_end_pass.value),
            "crc_ok": bool(dut.o_end_crc_ok.value),
            "syndrome_ok": bool(dut.o_end_syndrome_ok.value),
            "check_pass": bool(dut.o_end_check_pass.value),
            "aborted": bool(dut.o_end_aborted.value),
            "buffer": int(dut.o_end_buffer.value),
            "slot": slot,
            "pack_last": bool(dut.o_end_pack_last.value),
            "cycle": self.cycle,
            "start": pack_.start,
            "previous_end": self.previous_end,
        }
        block = pack_.blocks[slot] if slot < len(pack_.blocks) else None
        if record["buffer"] != pack_.buffer:
            self.error(f"end of slot {slot} names buffer {record['buffer']}, pack on {pack_.buffer}")
        if block is None or slot in self.ended:
            self.error(f"end of slot {slot}, which is unused or has ended")
        else:
            self.ended.add(slot)
            self.results.append((block, record))
            self._check_block(block, slot, record)
        if record["pack_last"]:
            missing = [g for g in pack_.used() if g not in self.ended]
            if missing:
                self.error(f"pack ends without the ends of slots {missing}")
            self.in_flight.popleft()
            self.buffer_busy[pack_.buffer] = False
            self.ended = set()
            # the next pack must write every column it is checked on
            self.banks = [[dict(), dict()] for _ in range(SLOTS)]
            self.previous_end = self.cycle

    def _check_block(self, block, slot, record):
        label = self.label(block, slot)
        if block.abort_after is not None:
            if not record["aborted"] or record["pass"]:
                self.error(f"{label}: abort not reported ({record})")
            return
        if record["aborted"]:
            self.error(f"{label}: aborted without an abort")
            return
        expect = block.model()
        wanted = {
            "iterations": expect.iterations,
            "pass": bool(expect.passed),
            "crc_ok": bool(expect.crc_ok),
            "syndrome_ok": bool(expect.syndrome_ok),
            "check_pass": bool(expect.check_pass),
        }
        for key, value in wanted.items():
            if record[key] != value:
                self.error(f"{label}: {key} {record[key]}, model {value}")
        bank = self.banks[slot][record["bank"]]
        other = self.banks[slot][1 - record["bank"]]
        record["other_bank_differs"] = any(bank.get(col) != other.get(col) for col in range(block.kb))
        for col in range(block.kb):
            want = int(sum(int(b) << z for z, b in enumerate(expect.hard[col])))
            if bank.get(col) != want:
                self.error(f"{label}: hard decisions of column {col} differ from the model")
                break

    async def run_until_done(self, extra_cycles=20):
        while self.pending or self.presented is not None or self.in_flight:
            await self.step()
        for _ in range(extra_cycles):
            await self.step()
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
