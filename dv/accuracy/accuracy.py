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

# compressed storage: code, base graph 2, A, G, first Eb/N0 of the search in dB. RV0 and then RV2
# are sent at the same Es/N0, and Eb/N0 is that of one transmission, Es/N0 / (2 A / G)
STORAGE_CODES = (
    ("BG1 R=2/3", False, 8424, 12636, -2.2),
    ("BG2 R=1/2", True, 1000, 2000, -2.0),
)

# 8-bit, 6-bit and 4-bit storage at the scales recommended for soft bits at 4 steps per LLR unit
STORAGE_FORMATS = ((0, 0), (1, 1), (2, 2))
STORAGE_LIMIT_DB = {1: 0.1, 2: 0.5}
STORAGE_STEP_DB = 0.1
STORAGE_MIN_STEP_DB = 0.02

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


class StorageCode:
    """One code sent twice, at RV0 and then RV2, with the first decode's soft buffer stored in each format."""

    def __init__(self, name, bg2, a, g, start_db):
        self.name = name
        self.start_db = start_db
        self.first = btmodel.segment(a, bg2, g, 2, 1, 0, 0, iter_limit=ITER_LIMIT)
        self.second = btmodel.segment(a, bg2, g, 2, 1, 2, 0, iter_limit=ITER_LIMIT)
        if self.first.desc_error or self.first.c != 1:
            raise ValueError(f"{name}: unusable parameters {self.first.errors}")
        self.stores = [btmodel.segment(a, bg2, g, 2, 1, 0, 0, iter_limit=ITER_LIMIT, harq_fmt=fmt, harq_scale=scale)
                       for fmt, scale in STORAGE_FORMATS]
        self.rate = a / g
        rng = np.random.default_rng([SEED, a, g, 2])
        self.info = []
        self.sent = []
        for _ in range(POOL):
            bits = rng.integers(0, 2, a)
            f, coded = transmit.transport_block(bits, self.first)
            self.info.append(btmodel.crc_attach(bits, self.first.crc))
            self.sent.append((f, transmit.rate_match(coded, self.second)))
        self.info = np.array(self.info)

    def decode(self, values):
        seg = self.first
        apps = np.array([btmodel.decoder_input(h, seg) for h in values])
        return btmodel.decode_batch(apps, seg.bg2, seg.zc, seg.ils, ITER_LIMIT, True, False, NORM, seg.cb_crc, seg.kp)

    def correct(self, result, block):
        return result.passed and np.array_equal(result.hard.ravel()[: self.first.kp], self.info[block])


def receive(bits, n0, rng):
    """8-bit soft bits of QPSK over AWGN at LLR_SCALE steps per LLR unit."""
    amplitude = (1.0 - 2.0 * bits) / math.sqrt(2.0)
    received = amplitude + rng.normal(0.0, math.sqrt(n0 / 2.0), bits.shape)
    llr = 2.0 * math.sqrt(2.0) * received / n0
    return np.clip(np.round(llr * LLR_SCALE), -128, 127).astype(np.int8)


_storage_codes = {}


def storage_batch(number, ebn0_db, batch_seed, count):
    """Blocks of one batch: first decodes that failed, and per format the combined decodes in error."""
    code = _storage_codes.get(number)
    if code is None:
        code = _storage_codes[number] = StorageCode(*STORAGE_CODES[number])
    first, second = code.first, code.second
    esn0 = 10.0 ** (ebn0_db / 10.0) * 2 * code.rate
    n0 = 1.0 / esn0
    rng = np.random.default_rng([SEED] + list(batch_seed))
    index = rng.integers(0, POOL, count)
    soft_first = receive(np.array([code.sent[i][0] for i in index]), n0, rng)
    soft_second = receive(np.array([code.sent[i][1] for i in index]), n0, rng)

    # first transmission, stored only when its decode fails
    h_first = [btmodel.combine(None, btmodel.rate_recover(row, first, 0), first) for row in soft_first]
    results = code.decode(h_first)
    failed = [slot for slot, result in enumerate(results) if not result.passed]
    errors = [0] * len(STORAGE_FORMATS)
    iterations = [0] * len(STORAGE_FORMATS)
    if not failed:
        return 0, errors, iterations

    # second transmission combined with each format's stored buffer
    sums = [btmodel.rate_recover(soft_second[slot], second, 0) for slot in failed]
    for number_format, store in enumerate(code.stores):
        combined = []
        for slot, s in zip(failed, sums):
            stored = btmodel.stored_values(btmodel.harq_region(h_first[slot], store), store)
            combined.append(btmodel.combine(stored, s, second))
        for slot, result in zip(failed, code.decode(combined)):
            errors[number_format] += not code.correct(result, index[slot])
            iterations[number_format] += result.iterations
    return len(failed), errors, iterations


def storage_point(pool, number, ebn0_db, blocks):
    """Combined BLER per format at one Eb/N0, over blocks whose first decode failed."""
    seeds = [(number, 7, int(round(ebn0_db * 100)) + 1000, start) for start in range(0, blocks, BATCH)]
    counts = [min(BATCH, blocks - start) for start in range(0, blocks, BATCH)]
    outcomes = list(pool.map(storage_batch, [number] * len(seeds), [ebn0_db] * len(seeds), seeds, counts))
    failed = sum(outcome[0] for outcome in outcomes)
    errors = [sum(outcome[1][slot] for outcome in outcomes) for slot in range(len(STORAGE_FORMATS))]
    iterations = [sum(outcome[2][slot] for outcome in outcomes) for slot in range(len(STORAGE_FORMATS))]
    bler = [e / failed if failed else 0.0 for e in errors]
    mean_iterations = [i / failed if failed else 0.0 for i in iterations]
    return failed, bler, mean_iterations


def storage_next(points):
    """Next Eb/N0 of a compressed-storage search, or None once every format has its crossing."""
    ordered = sorted(points)
    slots = range(len(STORAGE_FORMATS))
    if all(crossing(points, slot) is not None for slot in slots):
        return None
    if not any(min(bler) >= TARGET_BLER for _, bler in ordered):
        return round(ordered[0][0] - STORAGE_STEP_DB, 2)
    if not any(max(bler) < TARGET_BLER for _, bler in ordered):
        return round(ordered[-1][0] + STORAGE_STEP_DB, 2)

    # a bracket whose lower point saw no error is split, since the log cannot reach zero
    for (x0, b0), (x1, b1) in zip(ordered, ordered[1:]):
        for slot in slots:
            if crossing(points, slot) is not None or x1 - x0 <= STORAGE_MIN_STEP_DB + 1e-9:
                continue
            if b0[slot] >= TARGET_BLER and b1[slot] == 0.0:
                return round((x0 + x1) / 2, 2)
    return None


def measure_storage(pool, number, blocks):
    name = STORAGE_CODES[number][0]
    points = []
    details = {}
    ebn0 = STORAGE_CODES[number][4]
    for _ in range(MAX_POINTS):
        started = time.time()
        failed, bler, iterations = storage_point(pool, number, ebn0, blocks)
        points.append((ebn0, bler))
        details[ebn0] = (failed, iterations)
        print(f"  {name} {ebn0:6.2f} dB: {failed} first decodes failed, combined BLER "
              f"{' '.join(f'{b:.4f}' for b in bler)} ({time.time() - started:.0f} s)", flush=True)
        ebn0 = storage_next(points)
        if ebn0 is None:
            break
    return name, points, details, [crossing(points, slot) for slot in range(len(STORAGE_FORMATS))]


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
    parser.add_argument("--storage-only", action="store_true", help="run only the compressed-storage curves")
    parser.add_argument("--no-storage", action="store_true", help="run only the decoder's four gaps")
    parser.add_argument("--storage-blocks", type=int, default=BLOCKS,
                        help="blocks per compressed-storage point; fewer gives a timing trial, never a pass")
    args = parser.parse_args()

    started = time.time()
    failed = False
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        pending = None if args.storage_only else [pool.submit(measure, number) for number in range(len(CODES))]
        storage = []
        if not args.no_storage:
            print("compressed storage: points as they finish", flush=True)
            storage = [measure_storage(pool, number, args.storage_blocks) for number in range(len(STORAGE_CODES))]
        outcomes = [future.result() for future in pending] if pending else []
    if outcomes:
        failed |= report_gaps(outcomes)
    if not args.no_storage:
        failed |= report_storage(storage, args.storage_blocks)
    print(f"\nelapsed {time.time() - started:.0f} s")
    return 1 if failed else 0


def report_storage(storage, blocks):
    failed = False
    trial = blocks != BLOCKS
    names = [f"{8 - 2 * fmt}-bit k={scale}" for fmt, scale in STORAGE_FORMATS]
    print(f"\nCompressed storage: RV0 decoded and stored, RV2 at the same Es/N0 combined, {blocks} blocks per "
          f"point, BLER over the blocks whose first decode failed")
    for name, points, details, _ in storage:
        print(f"\n{name}")
        print("  Eb/N0 dB   first failed   " + "   ".join(f"BLER {label:>9s}" for label in names)
              + "   " + "   ".join(f"iter {label:>9s}" for label in names))
        for ebn0, bler in sorted(points):
            count, iterations = details[ebn0]
            print(f"  {ebn0:8.2f}   {count:12d}   " + "   ".join(f"{b:14.4f}" for b in bler)
                  + "   " + "   ".join(f"{i:14.2f}" for i in iterations))
    print("\nEb/N0 at combined BLER 10%")
    print(f"  {'code':12s} {'storage':>10s} {'Eb/N0 dB':>9s} {'gap dB':>8s} {'limit dB':>9s}  result")
    for name, _, _, crossings in storage:
        reference = crossings[0]
        for slot, ((fmt, _), label) in enumerate(zip(STORAGE_FORMATS, names)):
            value = crossings[slot]
            if value is None or reference is None:
                failed = True
                shown = "-" if value is None else f"{value:9.3f}"
                print(f"  {name:12s} {label:>10s} {shown:>9s} {'-':>8s} {'':9s}  not measured")
                continue
            if fmt == 0:
                print(f"  {name:12s} {label:>10s} {value:9.3f} {'':8s} {'':9s}  reference")
                continue
            gap = value - reference
            limit = STORAGE_LIMIT_DB[fmt]
            verdict = "trial" if trial else "pass" if abs(gap) <= limit else "FAIL"
            failed |= trial or abs(gap) > limit
            print(f"  {name:12s} {label:>10s} {value:9.3f} {gap:8.3f} {limit:9.2f}  {verdict}")
    return failed


def report_gaps(outcomes):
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
    return failed


if __name__ == "__main__":
    sys.exit(main())
