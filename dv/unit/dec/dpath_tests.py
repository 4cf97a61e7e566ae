"""Cocotb tests of bt_dpath alone: packs of slots decoded layer by layer against a slot model."""

import json
import os
import random

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SLOTS = 8
SHIFT_W = 9
ALPHA_W = 5
CONTEXTS = 5
LLR_MAX = 127
MSG_MAX = 31
READ_TO_WRITE_GAP = 8
WRITE_TO_READ_GAP = 6


def settings():
    return json.loads(os.environ.get("BT_SETTINGS", "{}"))


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (bits * index)
    return word


class Slot:
    """One block of the pack: its values, messages and factors, following the decoder arithmetic."""

    def __init__(self, zc, values, alpha):
        self.zc = zc
        self.values = values.astype(np.int64)
        self.alpha = alpha
        self.messages = {}

    def lanes(self, column, shift):
        return (np.arange(self.zc) + shift % self.zc) % self.zc

    def read(self, columns, shifts):
        return np.array([self.values[c, self.lanes(c, v)] for c, v in zip(columns, shifts)])

    def unsat(self, columns, shifts):
        hard = self.read(columns, shifts) < 0
        return int(np.count_nonzero(np.bitwise_xor.reduce(hard, axis=0)))

    def update(self, layer, columns, shifts, parity):
        read = self.read(columns, shifts)
        old = self.messages.get(layer, np.zeros_like(read))
        q = np.clip(read - old, -LLR_MAX, LLR_MAX)
        negative = q < 0
        sign = np.bitwise_xor.reduce(negative, axis=0)
        magnitude = np.abs(q)
        lowest = np.sort(magnitude, axis=0)
        first = np.argmin(magnitude, axis=0)
        alpha = self.alpha[parity]
        n1 = np.minimum(MSG_MAX, (alpha * lowest[0]) >> 4)
        n2 = np.minimum(MSG_MAX, (alpha * lowest[1]) >> 4)
        at_min = np.arange(len(columns))[:, None] == first[None, :]
        new_magnitude = np.where(at_min, n2[None, :], n1[None, :])
        new = np.where(negative ^ sign[None, :], -new_magnitude, new_magnitude)
        written = np.clip(q + new, -LLR_MAX, LLR_MAX)
        self.messages[layer] = new
        changed = []
        for k, (c, v) in enumerate(zip(columns, shifts)):
            self.values[c, self.lanes(c, v)] = written[k]
            changed.append(bool(np.any((written[k] < 0) != (read[k] < 0))))
        return changed


class Pack:
    def __init__(self, rng, lanes, slots_log, columns, layers, iterations, used=None, sizes=None):
        self.lanes = lanes
        self.slots_log = slots_log
        self.slots = 1 << slots_log
        self.width = lanes // self.slots
        self.columns = columns
        self.iterations = iterations
        self.zc = [0] * SLOTS
        self.slot = [None] * SLOTS
        for g in range(self.slots):
            if used is not None and not used[g]:
                continue
            zc = sizes[g] if sizes else rng.randint(2, self.width)
            values = rng_values(rng, columns, zc)
            alpha = [rng.randint(1, 16), rng.randint(1, 16)]
            self.zc[g] = zc
            self.slot[g] = Slot(zc, values, alpha)
        # layers of distinct columns, each circulant with a base shift reduced per slot
        self.layers = []
        circulant = 0
        for _ in range(layers):
            degree = rng.randint(3, min(6, columns))
            chosen = rng.sample(range(columns), degree)
            entries = []
            for c in chosen:
                entries.append((c, rng.randrange(384), circulant))
                circulant += 1
            self.layers.append(entries)

    def used_mask(self):
        return sum(1 << g for g in range(SLOTS) if self.slot[g] is not None)

    def shifts(self, base):
        return [base % self.zc[g] if self.zc[g] else 0 for g in range(SLOTS)]

    def column_word(self, column, rng):
        """A column in natural lane order, with junk above each slot's lifting size."""
        lanes = [rng.randint(-127, 127) for _ in range(self.lanes)]
        for g in range(self.slots):
            if self.slot[g] is not None:
                start = g * self.width
                lanes[start:start + self.zc[g]] = [int(v) for v in self.slot[g].values[column]]
        return pack(lanes, 8)

    def hard_word(self, g, column):
        bits = 0
        if self.slot[g] is not None:
            for z in range(self.zc[g]):
                if self.slot[g].values[column, z] < 0:
                    bits |= 1 << (g * self.width + z)
        return bits


def rng_values(rng, columns, zc):
    scale = rng.choice([4, 20, 60])
    values = np.array([[max(-127, min(127, round(rng.gauss(0, scale)))) for _ in range(zc)]
                       for _ in range(columns)], dtype=np.int64)
    values[:2] = 0
    return values


class Bench:
    def __init__(self, dut, lanes):
        self.dut = dut
        self.lanes = lanes
        self.count_w = lanes.bit_length()
        self.width = lanes
        self.want_hd = []
        self.want_layer = []
        self.want_write = []
        self.got_hd = []
        self.got_layer = []
        self.got_write = []

    async def start(self):
        dut = self.dut
        for name in ("i_block_start", "i_read_valid", "i_write_valid", "i_load_valid", "i_zc",
                     "i_slots_log", "i_alpha_even", "i_alpha_odd", "i_load_data"):
            getattr(dut, name).value = 0
        self.quiet_ops()
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        dut.i_rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    def quiet_ops(self):
        dut = self.dut
        dut.i_read_valid.value = 0
        dut.i_write_valid.value = 0
        dut.i_load_valid.value = 0
        dut.i_block_start.value = 0

    async def idle(self, cycles):
        self.quiet_ops()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)

    async def monitor(self):
        dut = self.dut
        slot_mask = (1 << self.count_w) - 1
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if dut.o_hd_valid.value:
                # only the lanes of slots in the write mask carry a decision
                mask = int(dut.o_hd_mask.value)
                lanes = 0
                for g in range(SLOTS):
                    if mask >> g & 1:
                        lanes |= ((1 << self.width) - 1) << (g * self.width)
                self.got_hd.append((int(dut.o_hd_col.value), int(dut.o_hd_bank.value), mask,
                                    int(dut.o_hd_bits.value) & lanes))
            if dut.o_layer_valid.value:
                word = int(dut.o_layer_unsat.value)
                counts = [(word >> (self.count_w * g)) & slot_mask for g in range(SLOTS)]
                self.got_layer.append((int(dut.o_layer_update.value), int(dut.o_layer_pass_last.value),
                                       counts))
            if dut.o_write_valid.value:
                self.got_write.append((int(dut.o_write_pass_last.value), int(dut.o_write_changed.value)))

    async def decode(self, pack_, rng, update_rate=0.75, hard_rate=0.7):
        dut = self.dut
        self.width = pack_.width
        dut.i_slots_log.value = pack_.slots_log
        dut.i_zc.value = pack(pack_.zc, SHIFT_W)
        alphas = [pack_.slot[g].alpha if pack_.slot[g] else [0, 0] for g in range(SLOTS)]
        dut.i_alpha_even.value = pack([a[0] for a in alphas], ALPHA_W)
        dut.i_alpha_odd.value = pack([a[1] for a in alphas], ALPHA_W)
        await FallingEdge(dut.i_clk)
        dut.i_block_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_block_start.value = 0

        # app load
        for column in range(pack_.columns):
            dut.i_load_valid.value = 1
            dut.i_load_column.value = column
            dut.i_load_zero.value = int(column < 2)
            dut.i_load_data.value = pack_.column_word(column, rng)
            await FallingEdge(dut.i_clk)
        await self.idle(WRITE_TO_READ_GAP)

        used = pack_.used_mask()
        for iteration in range(pack_.iterations + 1):
            check = iteration == pack_.iterations
            for index, entries in enumerate(pack_.layers):
                if check:
                    update = 0
                elif iteration == 0:
                    update = used
                else:
                    update = sum(1 << g for g in range(SLOTS) if used >> g & 1 and rng.random() < update_rate)
                hard = used if check else sum(
                    1 << g for g in range(SLOTS) if used >> g & 1 and rng.random() < hard_rate)
                bank = sum(((iteration + g) & 1) << g for g in range(SLOTS))
                pass_last = int(index == len(pack_.layers) - 1)
                await self.layer(pack_, index, entries, iteration, update, hard, bank, pass_last)

    async def layer(self, pack_, index, entries, iteration, update, hard, bank, pass_last):
        dut = self.dut
        columns = [c for c, _, _ in entries]
        counts = [0] * SLOTS
        for g in range(SLOTS):
            if pack_.slot[g] is not None:
                counts[g] = pack_.slot[g].unsat(columns, [base for _, base, _ in entries])
        for k, (column, base, circulant) in enumerate(entries):
            if hard:
                bits = 0
                for g in range(SLOTS):
                    if hard >> g & 1:
                        bits |= pack_.hard_word(g, column)
                self.want_hd.append((column, bank, hard, bits))
            shifts = pack_.shifts(base)
            dut.i_read_valid.value = 1
            dut.i_read_column.value = column
            dut.i_read_down.value = pack(shifts, SHIFT_W)
            dut.i_read_up.value = pack([pack_.zc[g] - shifts[g] for g in range(SLOTS)], SHIFT_W)
            dut.i_read_circulant.value = circulant
            dut.i_read_layer.value = index
            dut.i_read_position.value = k
            dut.i_read_first.value = int(k == 0)
            dut.i_read_last.value = int(k == len(entries) - 1)
            dut.i_read_update.value = update
            dut.i_read_fresh.value = int(iteration == 0)
            dut.i_read_hard.value = hard
            dut.i_read_bank.value = bank
            dut.i_read_slot.value = k
            dut.i_read_context.value = index % CONTEXTS
            dut.i_read_pass_last.value = pass_last
            await FallingEdge(dut.i_clk)
        self.want_layer.append((update, pass_last, counts))
        await self.idle(READ_TO_WRITE_GAP)
        if not update:
            return

        changed = [0] * len(entries)
        for g in range(SLOTS):
            if update >> g & 1:
                parity = bank >> g & 1
                flags = pack_.slot[g].update(index, columns, [base for _, base, _ in entries], parity)
                for k, flag in enumerate(flags):
                    changed[k] |= int(flag) << g
        for k, (column, base, circulant) in enumerate(entries):
            shifts = pack_.shifts(base)
            down = [(pack_.zc[g] - v) if v else 0 for g, v in enumerate(shifts)]
            up = [v if v else pack_.zc[g] for g, v in enumerate(shifts)]
            dut.i_write_valid.value = 1
            dut.i_write_column.value = column
            dut.i_write_down.value = pack(down, SHIFT_W)
            dut.i_write_up.value = pack(up, SHIFT_W)
            dut.i_write_update.value = update
            dut.i_write_circulant.value = circulant
            dut.i_write_slot.value = k
            dut.i_write_context.value = index % CONTEXTS
            dut.i_write_position.value = k
            dut.i_write_pass_last.value = pass_last
            self.want_write.append((pass_last, changed[k]))
            await FallingEdge(dut.i_clk)
        await self.idle(WRITE_TO_READ_GAP)

    def check(self, label):
        errors = []
        for name, want, got in (("hard decisions", self.want_hd, self.got_hd),
                                ("layer ends", self.want_layer, self.got_layer),
                                ("writes", self.want_write, self.got_write)):
            if len(want) != len(got):
                errors.append(f"{label}: {len(got)} {name}, model {len(want)}")
            for index, (w, g) in enumerate(zip(want, got)):
                if w != g:
                    errors.append(f"{label}: {name} {index}: {g}, model {w}")
                    break
        self.dut._log.info(f"{label}: {len(self.got_hd)} hard decisions, {len(self.got_layer)} layer "
                           f"ends, {len(self.got_write)} writes checked")
        for list_ in (self.want_hd, self.want_layer, self.want_write, self.got_hd, self.got_layer,
                      self.got_write):
            list_.clear()
        return errors


async def run_packs(dut, seed, cases):
    lanes = settings()["lanes"]
    rng = random.Random(seed)
    bench = Bench(dut, lanes)
    await bench.start()
    errors = []
    for label, arguments in cases(rng, lanes):
        pack_ = Pack(rng, lanes, **arguments)
        await bench.decode(pack_, rng)
        await bench.idle(10)
        errors += bench.check(f"{label}, zc {pack_.zc}")
    if errors:
        raise AssertionError("; ".join(errors[:5]))


@cocotb.test()
async def every_slot_count(dut):
    """Random packs at S = 1, 2, 4 and 8 with mixed lifting sizes, factors and update masks."""
    def cases(rng, lanes):
        for slots_log in range(4):
            for repeat in range(3):
                used = [rng.random() < 0.85 for _ in range(SLOTS)]
                used[0] = True
                yield f"S {1 << slots_log} pack {repeat}", dict(
                    slots_log=slots_log, columns=12, layers=6, iterations=3, used=used)
    await run_packs(dut, 21, cases)


@cocotb.test()
async def small_sizes(dut):
    """Lifting sizes 2 to 6 side by side in the smallest slots that hold them."""
    def cases(rng, lanes):
        for slots_log in range(4):
            width = lanes >> slots_log
            if width < 2:
                continue
            sizes = [min(width, 2 + (g % 5)) for g in range(SLOTS)]
            yield f"S {1 << slots_log} sizes 2 to 6", dict(
                slots_log=slots_log, columns=10, layers=5, iterations=3, sizes=sizes)
    await run_packs(dut, 22, cases)


@cocotb.test()
async def full_slots(dut):
    """Every slot at its full width W, so slot edges meet."""
    def cases(rng, lanes):
        for slots_log in range(4):
            width = lanes >> slots_log
            yield f"S {1 << slots_log} full", dict(
                slots_log=slots_log, columns=8, layers=4, iterations=2, sizes=[width] * SLOTS)
    await run_packs(dut, 23, cases)
