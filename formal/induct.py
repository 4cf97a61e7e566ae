#!/usr/bin/env python3
import argparse
import concurrent.futures
import re
import subprocess
import sys
import time

datdir = subprocess.run(["yosys-config", "--datdir"], capture_output=True, text=True, check=True)
sys.path.append(datdir.stdout.strip() + "/python3")

from smtio import SmtIo, SmtOpts  # noqa: E402


def load(model, solver):
    options = SmtOpts()
    options.solver = solver
    options.noprogress = True
    smt = SmtIo(opts=options)
    with open(model) as text:
        for line in text:
            smt.write(line)
    return smt


def ring_entries(asserts, block):
    entries = {}
    if block:
        for expression, name in asserts.items():
            match = re.match(re.escape(block) + r"\[(\d+)\]\.", name)
            if match:
                entries[expression] = int(match.group(1))
    return entries


def check(model, solver, depth, ring, part, parts):
    smt = load(model, solver)
    top = smt.topmod
    asserts = smt.modinfo[top].asserts
    entries = ring_entries(asserts, ring[0] if ring else None)
    size = int(ring[1]) if ring else 0
    reach = int(ring[2]) if ring else 0

    for step in range(depth + 1):
        smt.write(f"(declare-fun s{step} () |{top}_s|)")
    for step in range(depth + 1):
        smt.write(f"(assert (|{top}_u| s{step}))")
        smt.write(f"(assert (|{top}_h| s{step}))")
        smt.write(f"(assert (not (|{top}_is| s{step})))")
        if step < depth:
            smt.write(f"(assert (|{top}_t| s{step} s{step + 1}))")
            for expression in asserts:
                if expression not in entries:
                    smt.write(f"(assert (|{expression}| s{step}))")

    def query(expression, near):
        smt.write("(push 1)")
        for other, entry in entries.items():
            if near is None or min((entry - near) % size, (near - entry) % size) <= reach:
                for step in range(depth):
                    smt.write(f"(assert (|{other}| s{step}))")
        smt.write(f"(assert (not (|{expression}| s{depth})))")
        result = smt.check_sat()
        smt.write("(pop 1)")
        return result

    # An entry of the ring is tried first with the entries within reach only, a weaker
    # hypothesis that is much faster to refute, and again with all of them if that fails.
    results = []
    names = sorted(asserts.items(), key=lambda item: item[1])
    for expression, name in names[part::parts]:
        begin = time.time()
        result = "sat"
        if expression in entries:
            result = query(expression, entries[expression])
        if result != "unsat":
            result = query(expression, None)
        results.append((name, result, time.time() - begin))
    smt.p_close()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("--solver", default="bitwuzla")
    parser.add_argument("--depth", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--ring", nargs=3, metavar=("BLOCK", "SIZE", "REACH"))
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    # The induction step is checked for one assertion at a time, with every assertion holding
    # in the states before. The step holds for all of them together exactly when it holds for
    # each, and the single queries finish where the solver did not finish their disjunction.
    start = time.time()
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(check, args.model, args.solver, args.depth, args.ring, part,
                               args.jobs) for part in range(args.jobs)]
        results = [row for future in futures for row in future.result()]

    failed = [name for name, result, _ in results if result != "unsat"]
    for name, result, seconds in sorted(results):
        if args.verbose or result != "unsat":
            print(f"{name}: {result}, {seconds:.1f} s")
    print(f"{len(results) - len(failed)} of {len(results)} assertions inductive at depth "
          f"{args.depth}, {time.time() - start:.0f} s")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
