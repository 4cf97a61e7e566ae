"""Stimulus, expected sums and the per-cycle driver for the bt_rrec bench."""

import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from btmodel import rate_recover, segment  # noqa: E402
from py3gpp.nrRateRecoverLDPC import _rateRecover  # noqa: E402

PERIOD_NS = 2.5
LLRS_PER_BEAT = 32
POS_PER_BEAT = 64
ACC_W = 12
RV_START = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}


@dataclass
class Block:
    """One code block: its rate-matching fields, soft bits and expected sums."""

    name: str
    seg: object
    e: int
    soft: np.ndarray
    expected: np.ndarray
    err: bool = False
    runs: list = field(default_factory=list)

    @property
    def beats(self):
        return -(-self.e // LLRS_PER_BEAT)

    @property
    def out_beats(self):
        return -(-self.seg.ncb // POS_PER_BEAT)


def make_seg(a, bg2, e, qm, rv, tbs_lbrm=0):
    """Segmentation of a one-block job whose single block gets exactly e soft bits."""
    seg = segment(a, bg2, e, qm, 1, rv, tbs_lbrm)
    assert not seg.errors, f"A={a} bg2={bg2} E={e} Qm={qm}: {seg.errors}"
    assert seg.c == 1 and seg.e[0] == e
    return seg


def py3gpp_sums(seg, soft):
    """py3gpp's rate recovery of a full circular buffer, filler read as 0."""
    assert seg.ncb == seg.n
    info = {"K": seg.k, "Zc": seg.zc, "F": seg.f, "N": seg.n}
    k0 = RV_START[seg.bg2][seg.rv] * seg.zc
    out = _rateRecover(soft.astype(np.float64), info, k0, seg.ncb, seg.qm)[: seg.ncb]
    out[np.isinf(out)] = 0
    sums = np.rint(out).astype(np.int64)
    assert np.array_equal(sums, out), "py3gpp sums are not integers"
    return sums


def py3gpp_supports(seg, e):
    """py3gpp's helper fails when a repetition covers the buffer a whole number of times."""
    span = seg.ncb - seg.f
    return not (e > span and e % span == 0)


def positions(seg):
    """Circular-buffer positions in bit-selection order, written out independently of the model."""
    filler = range(seg.kp - 2 * seg.zc, seg.k - 2 * seg.zc)
    order = [k for k in range(seg.ncb) if k not in filler]
    start = next((i for i, k in enumerate(order) if k >= seg.k0), 0)
    return np.array(order[start:] + order[:start])


def expected_runs(seg, e):
    """Segments per run in processing order: tiles of 32 symbols, then interleaver rows."""
    order = positions(seg)
    per_row = e // seg.qm
    runs = []
    for tile in range(-(-per_row // LLRS_PER_BEAT)):
        length = min(LLRS_PER_BEAT, per_row - LLRS_PER_BEAT * tile)
        for row in range(seg.qm):
            first = row * per_row + LLRS_PER_BEAT * tile
            run = order[(first + np.arange(length)) % order.size]
            runs.append(1 + int(np.count_nonzero(np.diff(run) != 1)))
    return runs


def make_block(name, seg, rng, reference, fill=None, err=False):
    e = seg.e[0]
    if fill is None:
        soft = rng.integers(-127, 128, size=e)
        extremes = rng.random(e) < 0.1
        soft[extremes] = rng.choice([-127, 127], size=int(extremes.sum()))
    else:
        soft = np.full(e, fill)
    soft = soft.astype(np.int64)
    if reference == "py3gpp":
        expected = py3gpp_sums(seg, soft)
    else:
        expected = rate_recover(soft, seg, 0)
    return Block(name, seg, e, soft, expected, err, expected_runs(seg, e))


def pack_llrs(values, rng):
    """A beat of 32 soft bits; lanes past the count carry junk."""
    lanes = np.asarray(rng.integers(-128, 128, size=LLRS_PER_BEAT), dtype=np.int64)
    lanes[: len(values)] = values
    return int.from_bytes(lanes.astype(np.int8).tobytes(), "little")


def unpack_sums(value):
    raw = np.frombuffer(int(value).to_bytes(POS_PER_BEAT * ACC_W // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little").reshape(POS_PER_BEAT, ACC_W).astype(np.int64)
    sums = bits @ (1 << np.arange(ACC_W))
    return np.where(sums >= 1 << (ACC_W - 1), sums - (1 << ACC_W), sums)


class Bench:
    """Drives blocks and soft bits, takes the sums, and checks them block by block."""

    def __init__(self, dut, seed, in_gap=0.0, out_drop=0.0, blk_gap=0.0):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.gaps = random.Random(seed)
        self.in_gap = in_gap
        self.out_drop = out_drop
        self.blk_gap = blk_gap
        self.cycle = 0
        self.clock_started = False
        self.clear()

    def clear(self):
        self.blk_queue = deque()
        self.beat_queue = deque()
        self.check_queue = deque()
        self.current = None
        self.received = []
        self.blocks_done = 0
        self.run_segments = []
        self.timeline = []

    def add(self, block):
        self.blk_queue.append(block)
        for start in range(0, block.e, LLRS_PER_BEAT):
            values = block.soft[start : start + LLRS_PER_BEAT]
            last = start + LLRS_PER_BEAT >= block.e
            self.beat_queue.append((pack_llrs(values, self.rng), len(values), last, block.err and last, block))
        self.check_queue.append(block)

    async def reset(self, cycles=4):
        dut = self.dut
        if not self.clock_started:
            Clock(dut.i_clk, PERIOD_NS, unit="ns").start()
            self.clock_started = True
        dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.i_blk_valid.value = 0
        dut.i_llr_valid.value = 0
        dut.i_llr_last.value = 0
        dut.i_llr_err.value = 0
        dut.i_llr_count.value = 0
        dut.i_llr.value = 0
        dut.i_sum_ready.value = 0
        dut.i_noise.value = self.gaps.getrandbits(64)
        for name in ("i_qm", "i_ncb", "i_k0", "i_kp", "i_zc", "i_bg2", "i_f", "i_e"):
            getattr(dut, name).value = 0

    def drive_blk(self, block):
        dut = self.dut
        seg = block.seg
        dut.i_qm.value = seg.qm
        dut.i_ncb.value = seg.ncb
        dut.i_k0.value = seg.k0
        dut.i_kp.value = seg.kp
        dut.i_zc.value = seg.zc
        dut.i_bg2.value = int(seg.bg2)
        dut.i_f.value = seg.f
        dut.i_e.value = block.e
        dut.i_noise.value = self.gaps.getrandbits(64)

    def check_beat(self, value, last, err):
        block = self.check_queue[0]
        index = len(self.received)
        assert index < block.out_beats, f"{block.name}: more than {block.out_beats} sum beats"
        sums = unpack_sums(value)
        self.received.append(sums)
        assert bool(last) == (index == block.out_beats - 1), f"{block.name}: last on beat {index}"
        if not last:
            return
        got = np.concatenate(self.received)
        want = np.zeros(block.out_beats * POS_PER_BEAT, dtype=np.int64)
        want[: block.seg.ncb] = block.expected
        wrong = np.flatnonzero(got != want)
        assert wrong.size == 0, (
            f"{block.name}: {wrong.size} positions differ, first {wrong[:8].tolist()} "
            f"got {got[wrong[:8]].tolist()} expected {want[wrong[:8]].tolist()}"
        )
        assert bool(err) == block.err, f"{block.name}: error flag {int(err)}, expected {int(block.err)}"
        self.check_queue.popleft()
        self.received = []
        self.blocks_done += 1

    async def run(self, watchdog, stop_after=None):
        """Run until every queued block is checked; fails after watchdog cycles."""
        dut = self.dut
        place = dut.u_dut.u_place
        offered = {"blk": False, "llr": False, "sum": False}

        def drive():
            if not offered["blk"] and self.blk_queue and self.gaps.random() >= self.blk_gap:
                self.drive_blk(self.blk_queue[0])
                offered["blk"] = True
            dut.i_blk_valid.value = int(offered["blk"])
            if not offered["llr"] and self.beat_queue and self.gaps.random() >= self.in_gap:
                value, count, last, err, _ = self.beat_queue[0]
                dut.i_llr.value = value
                dut.i_llr_count.value = count
                dut.i_llr_last.value = int(last)
                dut.i_llr_err.value = int(err)
                offered["llr"] = True
            dut.i_llr_valid.value = int(offered["llr"])
            offered["sum"] = self.gaps.random() >= self.out_drop
            dut.i_sum_ready.value = int(offered["sum"])

        start_cycle = self.cycle
        drive()
        while self.check_queue:
            if stop_after is not None and self.cycle - start_cycle >= stop_after:
                break
            assert self.cycle - start_cycle < watchdog, (
                f"watchdog: {watchdog} cycles, {self.blocks_done} blocks done, "
                f"{len(self.beat_queue)} beats and {len(self.check_queue)} blocks outstanding"
            )
            await RisingEdge(dut.i_clk)
            self.cycle += 1

            # handshakes of the cycle that just ended
            if offered["blk"] and dut.o_blk_ready.value:
                self.blk_queue.popleft()
                offered["blk"] = False
            if offered["llr"] and dut.o_llr_ready.value:
                beat = self.beat_queue.popleft()
                self.timeline.append(("llr", self.cycle, beat[4]))
                offered["llr"] = False
            if offered["sum"] and dut.o_sum_valid.value:
                self.timeline.append(("sum", self.cycle, self.check_queue[0]))
                self.check_beat(dut.o_sum.value.to_unsigned(), dut.o_sum_last.value, dut.o_sum_err.value)
            if place.seg_valid_r.value:
                if int(place.seg_offset_r.value) == 0:
                    self.run_segments.append(0)
                self.run_segments[-1] += 1
            drive()
        self.idle_inputs()

    def check_runs(self, blocks):
        """Segments per run as the placement stage emitted them, against the bench's own count."""
        want = [count for block in blocks for count in block.runs]
        assert len(self.run_segments) == len(want), f"{len(self.run_segments)} runs seen, {len(want)} expected"
        differ = [i for i, (a, b) in enumerate(zip(self.run_segments, want)) if a != b]
        assert not differ, f"segment counts differ at runs {differ[:8]}"
        return {n: self.run_segments.count(n) for n in sorted(set(self.run_segments))}
