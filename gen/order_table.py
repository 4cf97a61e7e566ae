#!/usr/bin/env python3
"""Layer order and per-layer column order for the decoder cores.

The search picks the order of the layers. The read and write order of the columns in a
layer follows from the layer order by a fixed rule, so gen/layer_order.csv alone
determines rtl/pkg/bt_order_pkg.sv. Run without arguments to search and write both
files, or with --check to rebuild the package from the committed table, compare it and
report the schedule.
"""

import argparse
import math
import pathlib
import random
import sys

import numpy as np
from py3gpp import nrLDPCEncode  # noqa: F401  (loads the module that holds the tables)

ROOT = pathlib.Path(__file__).resolve().parent.parent
CSV_PATH = ROOT / "gen" / "layer_order.csv"
PKG_PATH = ROOT / "rtl" / "pkg" / "bt_order_pkg.sv"

# decoder pipeline, in cycles; bt_order_pkg carries them to the RTL
READ_TO_WRITE = 5  # last read of a layer to its first write issue
WRITE_TO_READ = 3  # write issue to the first read that sees it through the bypass
POOL_ENTRIES = 38
LAYERS_IN_FLIGHT = 5
ALPHA_GAP = 4  # first layer-closing read after the previous iteration's last read
ZC_MAX = 384
TARGET_FACTOR = 1.2

INF = 1 << 30


def base_graph_rows(bg):
    module = sys.modules["py3gpp.nrLDPCEncode"]
    table = module._load_basegraph(0, bg)
    return [[int(c) for c in np.nonzero(table[r] >= 0)[0]] for r in range(table.shape[0])]


def column_orders(rows, perm):
    """Read order: columns written longest ago first. Write order: columns needed soonest first."""
    n = len(perm)
    sets = [set(rows[layer]) for layer in perm]
    steps = [(list(rows[layer]), list(rows[layer])) for layer in perm]

    def previous_user(s, column):
        for d in range(1, n + 1):
            if column in sets[(s - d) % n]:
                return d
        return n + 1

    def next_user(s, column):
        for d in range(1, n + 1):
            if column in sets[(s + d) % n]:
                return d
        return n + 1

    for _ in range(3):
        new_steps = []
        for s, layer in enumerate(perm):

            def read_key(column, s=s):
                d = previous_user(s, column)
                if d > n:
                    return (-d, 0, column)
                return (-d, steps[(s - d) % n][1].index(column), column)

            def write_key(column, s=s):
                d = next_user(s, column)
                if d > n:
                    return (d, 0, column)
                return (d, steps[(s + d) % n][0].index(column), column)

            new_steps.append((sorted(rows[layer], key=read_key), sorted(rows[layer], key=write_key)))
        steps = new_steps
    return steps


def simulate(steps, iterations=4):
    """Cycle model of the read issue and write sequencing; returns per-iteration periods and peaks."""
    seq = []
    for s, (reads, _) in enumerate(steps):
        for p, column in enumerate(reads):
            seq.append((s, column, p == 0, p == len(reads) - 1))
    blocked = {}
    pool_free = POOL_ENTRIES
    in_flight = 0
    write_queue = []
    write_head = 0
    last_read_prev = -INF
    starts = []
    stats = {"pool_peak": 0, "layers_peak": 0, "pool_stalls": 0, "layer_stalls": 0,
             "alpha_stalls": 0, "hazard_stalls": 0}
    t = 0
    p = 0
    iteration = 0
    while iteration < iterations:
        s, column, first, last = seq[p]
        issue = True
        if blocked.get(column, 0) > t:
            issue = False
            stats["hazard_stalls"] += 1
        elif pool_free == 0:
            issue = False
            stats["pool_stalls"] += 1
        elif first and in_flight >= LAYERS_IN_FLIGHT:
            issue = False
            stats["layer_stalls"] += 1
        elif last and t - last_read_prev < ALPHA_GAP:
            issue = False
            stats["alpha_stalls"] += 1
        if issue:
            if p == 0:
                starts.append(t)
            pool_free -= 1
            blocked[column] = INF
            if first:
                in_flight += 1
            if last:
                write_queue.append([t + READ_TO_WRITE, steps[s][1], 0])
            p += 1
            if p == len(seq):
                p = 0
                iteration += 1
                last_read_prev = t
        stats["pool_peak"] = max(stats["pool_peak"], POOL_ENTRIES - pool_free)
        stats["layers_peak"] = max(stats["layers_peak"], in_flight)

        # one write per cycle, in layer order; freed entries count from the next cycle
        if write_head < len(write_queue) and write_queue[write_head][0] <= t:
            entry = write_queue[write_head]
            blocked[entry[1][entry[2]]] = t + WRITE_TO_READ
            entry[2] += 1
            pool_free += 1
            if entry[2] == len(entry[1]):
                write_head += 1
                in_flight -= 1
        t += 1
    periods = [starts[i + 1] - starts[i] for i in range(len(starts) - 1)]
    return periods, stats


def schedule_cost(rows, perm):
    periods, _ = simulate(column_orders(rows, perm), iterations=3)
    return periods[-1]


def search(rows, seed, moves):
    rng = random.Random(seed)
    n = len(rows)
    perm = list(range(n))
    cost = schedule_cost(rows, perm)
    best_cost, best_perm = cost, perm[:]
    for k in range(moves):
        temperature = 3.0 * (1 - k / moves) + 0.05
        trial = perm[:]
        i, j = rng.sample(range(n), 2)
        if rng.random() < 0.5:
            trial[i], trial[j] = trial[j], trial[i]
        else:
            trial.insert(j, trial.pop(i))
        trial_cost = schedule_cost(rows, trial)
        if trial_cost <= cost or rng.random() < math.exp(-(trial_cost - cost) / temperature):
            perm, cost = trial, trial_cost
            if cost < best_cost:
                best_cost, best_perm = cost, perm[:]
    return best_cost, best_perm


def read_csv():
    orders = {1: {}, 2: {}}
    lines = CSV_PATH.read_text().split()
    if lines[0] != "bg,step,layer":
        raise SystemExit(f"{CSV_PATH}: bad header")
    for line in lines[1:]:
        bg, step, layer = (int(x) for x in line.split(","))
        orders[bg][step] = layer
    return {bg: [orders[bg][s] for s in range(len(orders[bg]))] for bg in orders}


def write_csv(perms):
    lines = ["bg,step,layer"]
    for bg in (1, 2):
        lines += [f"{bg},{s},{layer}" for s, layer in enumerate(perms[bg])]
    CSV_PATH.write_text("\n".join(lines) + "\n")


def package_text(perms, all_rows):
    out = [
        "`default_nettype none",
        "// generated by gen/order_table.py from gen/layer_order.csv, do not edit",
        "package bt_order_pkg;",
        "",
        "  // pipeline that the order was scheduled for",
        f"  localparam int unsigned ORDER_READ_TO_WRITE = {READ_TO_WRITE};",
        f"  localparam int unsigned ORDER_WRITE_TO_READ = {WRITE_TO_READ};",
        f"  localparam int unsigned ORDER_POOL_ENTRIES = {POOL_ENTRIES};",
        f"  localparam int unsigned ORDER_LAYERS_IN_FLIGHT = {LAYERS_IN_FLIGHT};",
        f"  localparam int unsigned ORDER_ALPHA_GAP = {ALPHA_GAP};",
        "",
    ]
    counts = {bg: sum(len(r) for r in all_rows[bg]) for bg in (1, 2)}
    out += [
        f"  localparam int unsigned BG1_CIRCULANTS = {counts[1]};",
        f"  localparam int unsigned BG2_CIRCULANTS = {counts[2]};",
        f"  localparam int unsigned MAX_CIRCULANTS = {max(counts.values())};",
        "",
    ]
    fields = (
        ("LAYER", 6, "layer"),
        ("COLUMN", 7, "base-graph column"),
        ("POSITION", 5, "read position in the layer"),
        ("LAST", 1, "last read of the layer"),
        ("NATURAL", 9, "row-major circulant index, for the shift values"),
        ("WRITE_POSITION", 5, "read position of the column written back in this slot"),
        ("WRITE_CIRCULANT", 9, "circulant index of the column written back in this slot"),
    )
    for bg in (1, 2):
        steps = column_orders(all_rows[bg], perms[bg])
        rows = all_rows[bg]
        row_start = [sum(len(r) for r in rows[:layer]) for layer in range(len(rows))]
        values = {name: [] for name, _, _ in fields}
        for s, layer in enumerate(perms[bg]):
            read_columns, write_columns = steps[s]
            base = len(values["LAYER"])
            for p, column in enumerate(read_columns):
                write_position = read_columns.index(write_columns[p])
                values["LAYER"].append(layer)
                values["COLUMN"].append(column)
                values["POSITION"].append(p)
                values["LAST"].append(int(p == len(read_columns) - 1))
                values["NATURAL"].append(row_start[layer] + rows[layer].index(column))
                values["WRITE_POSITION"].append(write_position)
                values["WRITE_CIRCULANT"].append(base + write_position)
        total = len(values["LAYER"])
        for name, width, meaning in fields:
            out.append(f"  // base graph {bg}: {meaning}, one entry per circulant in read order")
            out.append(f"  localparam logic [{width - 1}:0] BG{bg}_{name}[BG{bg}_CIRCULANTS] = '{{")
            index = 0
            for s, layer in enumerate(perms[bg]):
                out.append(f"      // step {s}, layer {layer}")
                for _ in range(len(rows[layer])):
                    separator = "," if index < total - 1 else ""
                    out.append(f"      {width}'d{values[name][index]}{separator}")
                    index += 1
            out += ["  };", ""]
    out += ["endpackage", "`default_nettype wire"]
    return "\n".join(out) + "\n"


def report(perms, all_rows):
    ok = True
    for bg in (1, 2):
        rows = all_rows[bg]
        if sorted(perms[bg]) != list(range(len(rows))):
            print(f"BG{bg}: order is not a permutation of the layers")
            ok = False
            continue
        periods, stats = simulate(column_orders(rows, perms[bg]), iterations=6)
        nnz = sum(len(r) for r in rows)
        target = math.floor(TARGET_FACTOR * nnz)
        steady = periods[-1]
        print(
            f"BG{bg}: {steady} cycles per iteration at Zc = {ZC_MAX} "
            f"(target {target}, {nnz} circulants, periods {periods}), "
            f"pool peak {stats['pool_peak']}/{POOL_ENTRIES}, "
            f"layers in flight peak {stats['layers_peak']}/{LAYERS_IN_FLIGHT}, "
            f"stalls: hazard {stats['hazard_stalls']}, pool {stats['pool_stalls']}, "
            f"layers {stats['layer_stalls']}, alpha {stats['alpha_stalls']}"
        )
        if stats["pool_peak"] > POOL_ENTRIES or stats["layers_peak"] > LAYERS_IN_FLIGHT:
            print(f"BG{bg}: pool or layer contexts overflow")
            ok = False
        if stats["pool_stalls"] or stats["layer_stalls"] or stats["alpha_stalls"]:
            print(f"BG{bg}: the schedule waits on the pool, the contexts or the factor")
            ok = False
        if steady > target:
            print(f"BG{bg}: iteration time above target")
            ok = False
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="check the committed files, no search")
    parser.add_argument("--seeds", type=int, default=4)
    parser.add_argument("--moves", type=int, default=8000)
    args = parser.parse_args()

    all_rows = {bg: base_graph_rows(bg) for bg in (1, 2)}
    if args.check:
        perms = read_csv()
        ok = report(perms, all_rows)
        if PKG_PATH.read_text() != package_text(perms, all_rows):
            print(f"{PKG_PATH.relative_to(ROOT)} does not match gen/layer_order.csv")
            ok = False
        return 0 if ok else 1

    perms = {}
    for bg in (1, 2):
        best = None
        for seed in range(1, args.seeds + 1):
            result = search(all_rows[bg], seed, args.moves)
            print(f"BG{bg} seed {seed}: {result[0]} cycles", flush=True)
            if best is None or result[0] < best[0]:
                best = result
        perms[bg] = best[1]
    write_csv(perms)
    PKG_PATH.write_text(package_text(perms, all_rows))
    return 0 if report(perms, all_rows) else 1


if __name__ == "__main__":
    sys.exit(main())
