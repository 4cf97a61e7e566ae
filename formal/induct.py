#!/usr/bin/env python3
import argparse
import concurrent.futures
import subprocess
import sys
import time

datdir = subprocess.run(["yosys-config", "--datdir"], capture_output=True, text=True, check=True)
sys.path.append(datdir.stdout.strip() + "/python3")

from smtio import SmtIo, SmtOpts  # noqa: E402


def load(model, solver):
    options = SmtOpts()
    options.solver = solver
    options.timeinfo = False
    smt = SmtIo(opts=options)
    with open(model) as text:
        for line in text:
            smt.write(line)
    return smt


def check(model, solver, depth, part, parts):
    smt = load(model, solver)
    top = smt.topmod
    asserts = smt.modinfo[top].asserts

    for step in range(depth + 1):
        smt.write(f"(declare-fun s{step} () |{top}_s|)")
    for step in range(depth + 1):
        smt.write(f"(assert (|{top}_u| s{step}))")
        smt.write(f"(assert (|{top}_h| s{step}))")
        smt.write(f"(assert (not (|{top}_is| s{step})))")
        if step < depth:
            smt.write(f"(assert (|{top}_t| s{step} s{step + 1}))")
            smt.write(f"(assert (|{top}_a| s{step}))")

    # a hypothesis that no state meets would make every step hold
    if smt.check_sat() != "sat":
        smt.p_close()
        return [("hypothesis", "no state", 0.0)]

    results = []
    names = sorted(asserts.items(), key=lambda item: item[1])
    for expression, name in names[part::parts]:
        begin = time.time()
        smt.write("(push 1)")
        smt.write(f"(assert (not (|{expression}| s{depth})))")
        result = smt.check_sat()
        smt.write("(pop 1)")
        results.append((name, result, time.time() - begin))
    smt.p_close()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("--solver", default="bitwuzla")
    parser.add_argument("--depth", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    # The induction step is checked for one assertion at a time, with every assertion holding
    # in the states before. The step holds for all of them together exactly when it holds for
    # each, and the single queries finish where the solver did not finish their disjunction.
    start = time.time()
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(check, args.model, args.solver, args.depth, part, args.jobs)
                   for part in range(args.jobs)]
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
