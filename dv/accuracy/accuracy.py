#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

import btmodel  # noqa: E402
from btmodel import transmit  # noqa: E402

# code, base graph 2, A, G, first Eb/N0 of the search in dB (QPSK, one code block each)
CODES = (
    ("BG1 R=1/3", False, 1320, 3960, 1.1),
    ("BG1 R=2/3", False, 1320, 1980, 2.3),
    ("BG2 R=1/5", True, 1000, 5000, 0.7),
    ("BG2 R=1/2", True, 1000, 2000, 1.7),
)

ITER_LIMIT = 10
NORM = [11, 11, 12, 12, 12, 13, 13, 13, 13, 13, 13, 13, 13, 13, 13, 13]
LLR_SCALE = 4.0
FILLER_LLR = 1.0e6
TARGET_BLER = 0.10
MAX_GAP_DB = 0.25
BLOCKS = 3000
BATCH = 250
POOL = 48
STEP_DB = 0.2
MAX_POINTS = 14
SEED = 20261220


class Code:
    def __init__(self, name, bg2, a, g, start_db):
        self.name = name
        self.start_db = start_db
        self.bg2 = bg2
        self.seg = btmodel.segment(a, bg2, g, 2, 1, 0, 0, iter_limit=ITER_LIMIT)
        if self.seg.desc_error or self.seg.c != 1:
            raise ValueError(f"{name}: unusable parameters {self.seg.errors}")
        self.rate = a / g
        rng = np.random.default_rng([SEED, a, g])
        self.info = []
        self.sent = []
        for _ in range(POOL):
            bits = rng.integers(0, 2, a)
            f, _ = transmit.transport_block(bits, self.seg)
            self.info.append(btmodel.crc_attach(bits, self.seg.crc))
            self.sent.append(f)
        self.info = np.array(self.info)
        self.sent = np.array(self.sent)
        self.positions = btmodel.buffer_positions(self.seg)[: self.seg.e[0]]

    def float_input(self, llr):
        seg = self.seg
        app = np.zeros((llr.shape[0], seg.nc * seg.zc))
        e = llr.reshape(llr.shape[0], seg.e[0] // 2, 2).transpose(0, 2, 1).reshape(llr.shape[0], -1)
        app[:, 2 * seg.zc + self.positions] = e
        app[:, 2 * seg.zc + seg.filler_start : 2 * seg.zc + seg.filler_end] = FILLER_LLR
        return app.reshape(-1, seg.nc, seg.zc)

    def bittrue_input(self, llr):
        soft = np.clip(np.round(llr * LLR_SCALE), -128, 127).astype(np.int8)
        apps = []
        for row in soft:
            h = btmodel.combine(None, btmodel.rate_recover(row, self.seg, 0), self.seg)
            apps.append(btmodel.decoder_input(h, self.seg))
        return np.array(apps)

    def errors(self, results, index):
        kp = self.seg.kp
        count = 0
        for result, block in zip(results, index):
            correct = result.passed and np.array_equal(result.hard.ravel()[:kp], self.info[block])
            count += not correct
        return count

    def point(self, ebn0_db, point_seed):
        """Block errors of the bit-true and the floating-point decoder on the same received blocks."""
        seg = self.seg
        esn0 = 10.0 ** (ebn0_db / 10.0) * 2 * self.rate
        n0 = 1.0 / esn0
        rng = np.random.default_rng([SEED] + list(point_seed))
        errors = [0, 0]
        iterations = [0, 0]
        for start in range(0, BLOCKS, BATCH):
            count = min(BATCH, BLOCKS - start)
            index = rng.integers(0, POOL, count)
            bits = self.sent[index]

            # qpsk over awgn, exact per-bit llr
            amplitude = (1.0 - 2.0 * bits) / math.sqrt(2.0)
            received = amplitude + rng.normal(0.0, math.sqrt(n0 / 2.0), bits.shape)
            llr = 2.0 * math.sqrt(2.0) * received / n0

            common = dict(bg2=seg.bg2, zc=seg.zc, ils=seg.ils, iter_limit=ITER_LIMIT, et_en=True, adapt_en=False,
                          norm_table=NORM, crc_kind=seg.cb_crc, kp=seg.kp)
            bittrue = btmodel.decode_batch(self.bittrue_input(llr), **common)
            floating = btmodel.decode_batch(self.float_input(llr), bittrue=False, **common)
            for slot, results in enumerate((bittrue, floating)):
                errors[slot] += self.errors(results, index)
                iterations[slot] += sum(r.iterations for r in results)
        return [e / BLOCKS for e in errors], [i / BLOCKS for i in iterations]


def crossing(points, slot):
    """Eb/N0 where BLER falls through the target, by log-linear interpolation."""
    ordered = sorted(points)
    for (x0, b0), (x1, b1) in zip(ordered, ordered[1:]):
        y0, y1 = b0[slot], b1[slot]
        if y0 >= TARGET_BLER > y1:
            if y1 == 0.0:
                return None
            t = (math.log10(y0) - math.log10(TARGET_BLER)) / (math.log10(y0) - math.log10(y1))
            return x0 + t * (x1 - x0)
    return None


def measure(number):
    code = Code(*CODES[number])
    points = []
    iterations = {}
    ebn0 = code.start_db
    for _ in range(MAX_POINTS):
        bler, mean_iterations = code.point(ebn0, [number, int(round(ebn0 * 100)) + 1000])
        points.append((ebn0, bler))
        iterations[ebn0] = mean_iterations
        above = [x for x, b in points if min(b) >= TARGET_BLER]
        below = [x for x, b in points if max(b) < TARGET_BLER]
        if above and below and crossing(points, 0) is not None and crossing(points, 1) is not None:
            break
        if not above:
            ebn0 = round(min(x for x, _ in points) - STEP_DB, 2)
        else:
            ebn0 = round(max(x for x, _ in points) + STEP_DB, 2)
    return code.name, code.seg.zc, code.rate, points, iterations, crossing(points, 0), crossing(points, 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    started = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(measure, range(len(CODES))))

    failed = False
    print(f"QPSK, AWGN, {BLOCKS} blocks per point, iteration limit {ITER_LIMIT}, early termination on, "
          f"LLR scale {LLR_SCALE:g} per unit, normalization table {NORM}")
    for name, zc, rate, points, iterations, _, _ in outcomes:
        print(f"\n{name} (Zc = {zc}, A/G = {rate:.3f})")
        print("  Eb/N0 dB   BLER bit-true   BLER float   iterations bit-true   iterations float")
        for ebn0, bler in sorted(points):
            its = iterations[ebn0]
            print(f"  {ebn0:8.2f}   {bler[0]:13.4f}   {bler[1]:10.4f}   {its[0]:19.2f}   {its[1]:16.2f}")
    print("\nEb/N0 at BLER 10%")
    print(f"  {'code':12s} {'bit-true dB':>12s} {'float dB':>10s} {'gap dB':>8s}  result")
    for name, zc, rate, points, iterations, bittrue, floating in outcomes:
        if bittrue is None or floating is None:
            failed = True
            print(f"  {name:12s} {'-':>12s} {'-':>10s} {'-':>8s}  not measured")
            continue
        gap = bittrue - floating
        verdict = "pass" if abs(gap) <= MAX_GAP_DB else "FAIL"
        failed |= abs(gap) > MAX_GAP_DB
        print(f"  {name:12s} {bittrue:12.3f} {floating:10.3f} {gap:8.3f}  {verdict}")
    print(f"\nelapsed {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
