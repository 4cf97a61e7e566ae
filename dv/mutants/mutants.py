#!/usr/bin/env python3
"""Draw one-line RTL faults into mutants.csv, and run each against its test on a copy of the tree.

draw: for every unit in SHARES whose RTL exists and that has no rows yet, shuf (with the committed
random source) picks that unit's share of lines, half of them control lines, and one operator
from OPERATORS for each. Existing rows are never redrawn or reordered.

run: applies each selected row to a copy of the repository under the work folder and runs the
row's test there. A failing test (the cycle watchdog included) kills the mutant. A mutant that
does not build, or a test that runs past the wall-clock limit, is no kill.

prove: checks with eqy that a row changes nothing, from the row's proof script in eqy/, which
reads the original module as gold and the mutated copy as gate. A row whose change only shows in
states the design never reaches has an sby script in sby/ instead, which proves on the original
RTL the invariant that hides the change. A script names the macro models as {macros}.
"""

import argparse
from concurrent.futures import ThreadPoolExecutor
import csv
import hashlib
import re
import shutil
import subprocess
import sys
import threading
from pathlib import Path
from xml.etree import ElementTree

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.csv"
RANDOM_SOURCE = HERE / "random_source.txt"
PROOFS = HERE / "eqy"
INVARIANTS = HERE / "sby"
MACRO_MODELS = sorted((REPO / "rtl" / "macros").glob("*.sv"))
NOTE = (
    "# deliberate test bugs: each row is a one-line fault that the named test must catch; "
    "rows are only ever applied to a copy of rtl/"
)
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

# unit: (mutants, of which in control logic)
SHARES = {
    "bt_jobq": (3, 2),
    "bt_ingest": (2, 1),
    "bt_rrec": (3, 1),
    "bt_harq": (4, 2),
    "bt_load": (2, 1),
    "bt_dsched": (3, 2),
    "bt_dpath": (3, 1),
    "bt_chk": (2, 1),
    "bt_disp": (3, 2),
    "bt_out": (3, 1),
    "bt_csr": (2, 1),
    "bt_enc_csr": (6, 3),
    # the encoder's job queue has only two data lines outside the modules it shares with bt_jobq
    "bt_enc_jobq": (6, 4),
    "bt_enc_seg": (6, 3),
    "bt_enc_ldpc": (6, 3),
    "bt_enc_rm": (6, 3),
    "bt_enc_out": (6, 3),
}

# units whose files do not share the unit's name
UNIT_FILES = {
    "bt_core": ["rtl/core/bt_core.sv", "rtl/core/bt_col_unpack.sv", "rtl/core/bt_lane_shift.sv"],
    "common": [str(path.relative_to(REPO)) for path in sorted((REPO / "rtl" / "common").glob("*.sv"))],
}

# units whose bench is named after the block that holds them
BENCHES = {"bt_dsched": "dv/unit/dec", "bt_dpath": "dv/unit/dec", "bt_bg_rom": "dv/unit/dec/test_dec.py::test_small",
           "bt_core": "dv/unit/chk/test_core.py", "bt_top": "dv/top/test_top.py::test_top[test_smoke]"}

# units whose rows make mutants runs, added in the landing where the unit's own tests first pass
LANDED = ["bt_jobq", "bt_ingest", "bt_rrec", "bt_harq", "bt_load", "bt_dsched", "bt_dpath", "bt_chk",
          "bt_disp", "bt_out", "bt_csr", "bt_core", "bt_bg_rom", "common", "bt_top",
          "bt_enc_csr", "bt_enc_jobq", "bt_enc_seg", "bt_enc_ldpc", "bt_enc_rm", "bt_enc_out"]

MAX_WAIVED = 2
TIMEOUT_S = 2400

CONTROL_NAMES = re.compile(
    r"valid|ready|state|count|ptr|pointer|_en\b|enable|last|first|done|busy|full|empty|req|grant"
    r"|accept|sel\b|stall|pending|flag|err|abort|credit|start|stop|hit|match|hazard|wait|step|phase"
)
SKIP_WORDS = re.compile(
    r"^\s*(logic|localparam|parameter|typedef|input|output|inout|wire|reg|genvar|import|module"
    r"|endmodule|function|endfunction|task|endtask|package|endpackage|`|end\b|begin\b|default:)"
)


def first_outside(pattern, code, depth_rule=None):
    """First match of pattern outside string literals, optionally only at parenthesis depth > 0."""
    for match in re.finditer(pattern, code):
        before = code[: match.start()]
        if before.count('"') % 2:
            continue
        if depth_rule and before.count("(") - before.count(")") <= 0:
            continue
        return match
    return None


def replace_at(code, match, text):
    return code[: match.start()] + text + code[match.end():]


def swap(pattern, text, depth_rule=None):
    def apply(code):
        match = first_outside(pattern, code, depth_rule)
        return replace_at(code, match, text) if match else None

    return apply


def invert_if(code):
    match = first_outside(r"\bif \(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[position], 0)
        if depth == 0:
            condition = code[match.end():position]
            return code[: match.end()] + f"!({condition})" + code[position:]
    return None


def constant_swap(code):
    match = first_outside(r"1'b[01]|'[01]\b", code)
    if not match:
        return None
    flipped = match.group(0)[:-1] + ("1" if match.group(0)[-1] == "0" else "0")
    return replace_at(code, match, flipped)


def drop_term(code):
    match = first_outside(r" (&&|\|\|) !?[A-Za-z_][\w.]*(\[[^\]\[]*\])?(?=\s*(\)|;|&&|\|\||$))", code)
    return replace_at(code, match, "") if match else None


OPERATORS = {
    "eq_to_ne": swap(r" == ", " != "),
    "ne_to_eq": swap(r" != ", " == "),
    "lt_to_le": swap(r" < ", " <= "),
    "le_to_lt": swap(r" <= ", " < ", depth_rule=True),
    "gt_to_ge": swap(r" > ", " >= "),
    "ge_to_gt": swap(r" >= ", " > "),
    "plus_one_to_minus": swap(r" \+ 1(?=\b|'[bdh]1\b)", " - 1"),
    "minus_one_to_plus": swap(r" - 1(?=\b|'[bdh]1\b)", " + 1"),
    "and_to_or": swap(r" && ", " || "),
    "or_to_and": swap(r" \|\| ", " && "),
    "invert_condition": invert_if,
    "constant_swap": constant_swap,
    "drop_term": drop_term,
}


def read_comments(path):
    """Comment lines after the first, such as the seeds of later draws."""
    if not path.is_file():
        return []
    return [line.rstrip("\n") for line in open(path) if line.startswith("#")][1:]


def read_table(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    if lines and next(csv.reader(lines[:1])) != COLUMNS:
        raise SystemExit(f"{path}: header is not {','.join(COLUMNS)}")
    return rows


def write_table(path, rows, comments=None):
    comments = read_comments(path) if comments is None else comments
    with open(path, "w", newline="") as handle:
        handle.write(NOTE + "\n")
        for line in comments:
            handle.write(line + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_files(unit):
    if unit in UNIT_FILES:
        return [Path(name) for name in UNIT_FILES[unit]]
    files = [
        path for path in sorted((REPO / "rtl").rglob("*.sv"))
        if (path.stem == unit or path.stem.startswith(unit + "_")) and not path.stem.endswith("_pkg")
    ]
    return [path.relative_to(REPO) for path in files]


def candidate_lines(path):
    """(line number, text, is control) for every line outside assertions that an operator fits."""
    lines = (REPO / path).read_text().splitlines()
    in_header = True
    in_checks = False
    found = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        if in_header:
            in_header = not code.strip().startswith(");")
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            in_checks = not code.startswith("`endif")
            continue
        if not code.strip() or SKIP_WORDS.match(code) or re.search(r"begin\s*:\s*g_|\bgenvar\b", code):
            continue
        if not any(operator(code) for operator in OPERATORS.values()):
            continue
        target = code.split("<=")[0] if "<=" in code else code.split("=")[0]
        control = bool(re.search(r"\b(if|case)\b|\?", code) or CONTROL_NAMES.search(target))
        found.append((number, text, control))
    return found


def seeded_source(seed):
    """A random source for shuf made from a seed, so that a draw can be repeated from the seed."""
    path = REPO / "build" / "mutants" / f"random_source_{seed}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = (hashlib.sha256(f"{seed}:{index}".encode()).digest() for index in range(4096))
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, source=RANDOM_SOURCE):
    """shuf's permutation of the items, reproducible through the committed random source or a seed."""
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw_unit(unit, total, control, test, drawn=frozenset(), source=RANDOM_SOURCE):
    pairs = {True: [], False: []}
    for path in unit_files(unit):
        for number, text, is_control in candidate_lines(path):
            code = text.split("//")[0]
            for name, operator in OPERATORS.items():
                if operator(code):
                    pairs[is_control].append(f"{path}\t{number}\t{name}")
    rows = []
    for is_control, wanted in ((True, control), (False, total - control)):
        if len(pairs[is_control]) < wanted and wanted:
            raise SystemExit(f"{unit}: {len(pairs[is_control])} candidates for {wanted} mutants")
        taken = set()
        for item in shuffled(pairs[is_control], source):
            if len(taken) == wanted:
                break
            path, number, name = item.split("\t")
            if (path, number) in taken or (path, number) in drawn:
                continue
            taken.add((path, number))
            old = (REPO / path).read_text().splitlines()[int(number) - 1]
            code, _, comment = old.partition("//")
            new = OPERATORS[name](code) + (f"//{comment}" if comment else "")
            rows.append({"unit": unit, "file": path, "line": number, "old": old, "new": new,
                         "test": test, "status": "drawn"})
    return rows


def default_test(unit):
    if unit in BENCHES:
        return BENCHES[unit]
    bench = REPO / f"dv/unit/{unit.removeprefix('bt_')}"
    return str(bench.relative_to(REPO)) if bench.is_dir() else "dv/top"


def draw(args):
    shares = dict(SHARES)
    for text in args.share:
        unit, counts = text.split("=")
        total, control = counts.split(":")
        shares[unit] = (int(total), int(control))
    if args.share:
        shares = {unit: shares[unit] for unit in (text.split("=")[0] for text in args.share)}
    tests = dict(text.split("=", 1) for text in args.test)
    rows = read_table(args.table) if args.table.is_file() else []
    comments = read_comments(args.table)
    source = seeded_source(args.seed) if args.seed is not None else RANDOM_SOURCE
    first_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    drawn_units = {row["unit"] for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit, (total, control) in shares.items():
        if (unit in drawn_units and not args.more) or (args.unit and unit not in args.unit):
            continue
        if not unit_files(unit):
            print(f"{unit}: no RTL yet, drawn later")
            continue
        taken = {(row["file"], row["line"]) for row in rows}
        for row in draw_unit(unit, total, control, tests.get(unit, default_test(unit)), taken, source):
            row["id"] = f"M{next_id:02d}"
            next_id += 1
            rows.append(row)
            print(f"{row['id']} {unit} {row['file']}:{row['line']}")
    if args.seed is not None and next_id > first_id:
        comments.append(f"# M{first_id:02d} to M{next_id - 1:02d} drawn with seed {args.seed}")
    write_table(args.table, rows, comments)
    return 0


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(REPO, destination, ignore=shutil.ignore_patterns(".git", "build", "__pycache__", ".pytest_cache"))


def build_check(tree, build, row):
    """Whether the tree still elaborates with the build's file list, lint warnings left fatal."""
    file_list, top = build.split(":")
    top = Path(row["file"]).stem if top == "-" else top
    result = subprocess.run(
        ["verilator", "--lint-only", "--quiet", "-f", file_list, "--top-module", top],
        cwd=tree, capture_output=True, text=True,
    )
    return result.returncode == 0, result.stdout + result.stderr


def run_test(tree, test, timeout):
    environment = {**__import__("os").environ, "PYTHONPATH": str(tree / "dv")}
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test],
            cwd=tree, env=environment, capture_output=True, text=True, timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return None, "wall-clock time-out"
    return result.returncode, result.stdout[-2000:] + result.stderr[-2000:] + failed_cases(tree)


def failed_cases(tree):
    """Names of the cocotb tests that failed in the tree's result files, since pytest names only the bench."""
    names = []
    for path in sorted((tree / "build").rglob("*.xml")) if (tree / "build").is_dir() else []:
        try:
            cases = ElementTree.parse(path).iter("testcase")
        except ElementTree.ParseError:
            names.append(f"{path.name}: unparsed")
            continue
        names += [f"{path.name}: {case.get('name')}" for case in cases
                  if case.find("failure") is not None or case.find("error") is not None]
    return "".join(f"\nfailed cocotb test {name}" for name in names)


def row_build(args, row):
    """FILE_LIST:TOP of the build check: the shipped build that holds the row's file."""
    if args.build:
        return args.build
    if row["file"].startswith("rtl/enc/") and (REPO / "rtl" / "bt_enc_top.f").is_file():
        return "rtl/bt_enc_top.f:bt_enc_top"
    return "rtl/bt_top.f:bt_top" if (REPO / "rtl" / "bt_top.f").is_file() else "rtl/common/common.f:-"


def run(args):
    rows = read_table(args.table)
    units = args.unit or LANDED
    selected = [row for row in rows if row["unit"] in units and (not args.id or row["id"] in args.id)]
    if args.id:
        selected.sort(key=lambda row: args.id.index(row["id"]))
    if not selected:
        print(f"mutants: no rows for {', '.join(units) if units else 'any landed unit'}; nothing was run")
        return 1
    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} may be")
        return 1

    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    baseline = work / "baseline"
    copy_tree(baseline)
    checked = {}
    for row in selected:
        build = row_build(args, row)
        key = Path(row["file"]).stem if build.endswith(":-") else build
        if key in checked:
            continue
        built, log = checked[key] = build_check(baseline, build, row)
        if not built:
            print(f"mutants: {build} does not build without any mutant, so no mutant can be judged\n{log}")
            return 1
    tests = sorted({row["test"] for row in selected})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda test: run_test(baseline, test, args.timeout), tests))
    for test, (code, output) in zip(tests, outcomes):
        if code != 0:
            print(f"mutants: {test} fails without any mutant, so no mutant can be judged\n{output}")
            return 1

    def judge(row):
        if row["status"].startswith(("waived", "equivalent")):
            return row["status"]
        tree = work / row["id"]
        copy_tree(tree)
        target = tree / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        number = int(row["line"])
        log = ""
        if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
            result = "no kill: line gone"
        else:
            lines[number - 1] = row["new"] + "\n"
            target.write_text("".join(lines))
            built, log = build_check(tree, row_build(args, row), row)
            if not built:
                result = "no kill: build error"
            else:
                code, log = run_test(tree, row["test"], args.timeout)
                if code is None:
                    result = "no kill: time-out"
                elif code == 1:
                    result = "killed"
                elif code == 0:
                    result = "survived"
                else:
                    result = f"no kill: pytest exit {code}"
        (work / f"{row['id']}.log").write_text(log)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {result}", flush=True)
        if args.record:
            with table_lock:
                row["status"] = result
                write_table(args.table, rows)
        if not args.keep:
            shutil.rmtree(tree)
        return result

    # each result is written as it comes, so that a stopped run keeps what it judged
    table_lock = threading.Lock()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((row["id"] for row in selected), pool.map(judge, selected)))
    failed = [key for key, value in results.items()
              if not (value == "killed" or value.startswith(("waived", "equivalent")))]
    print(f"{len(results) - len(failed)} killed or waived, {len(failed)} not killed")
    return 1 if failed else 0


def prove(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    work = args.work.resolve()
    failed = []
    for key in args.id:
        row = rows[key]
        script = PROOFS / f"{key}.eqy"
        invariant = INVARIANTS / f"{key}.sby"
        if not script.is_file() and not invariant.is_file():
            print(f"{key}: neither {script.relative_to(REPO)} nor {invariant.relative_to(REPO)} exists")
            failed.append(key)
            continue
        folder = work / f"eqy_{key}"
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        original = (REPO / row["file"]).read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(original) or original[number - 1].rstrip("\n") != row["old"]:
            print(f"{key}: line gone, nothing proved")
            failed.append(key)
            continue
        mutated = list(original)
        mutated[number - 1] = row["new"] + "\n"
        gate_file = folder / Path(row["file"]).name
        gate_file.write_text("".join(mutated))
        sources = [REPO / "rtl" / "pkg" / name for name in ("bt_pkg.sv", "bt_bg_pkg.sv", "bt_order_pkg.sv")]
        sources += sorted((REPO / "rtl").glob("*/*_pkg.sv")) + sorted((REPO / "rtl" / "common").glob("*.sv"))
        sources += [path for path in sorted((REPO / Path(row["file"]).parent).glob("*.sv"))
                    if not path.name.endswith("_pkg.sv")]
        gold = list(dict.fromkeys(sources))
        gate = [gate_file if path == REPO / row["file"] else path for path in gold]
        (folder / "gold.f").write_text("".join(f"{path}\n" for path in gold))
        (folder / "gate.f").write_text("".join(f"{path}\n" for path in gate))
        tool, source = ("eqy", script) if script.is_file() else ("sby", invariant)
        config = folder / source.name
        config.write_text(source.read_text().replace("{gold}", str(folder / "gold.f"))
                          .replace("{gate}", str(folder / "gate.f")).replace("{proofs}", str(source.parent))
                          .replace("{macros}", " ".join(str(path) for path in MACRO_MODELS))
                          .replace("{repo}", str(REPO)))
        result = subprocess.run([tool, "-f", "-j", str(args.jobs), "-d", str(folder / "run"), str(config)],
                                cwd=folder, capture_output=True, text=True)
        (work / f"eqy_{key}.log").write_text(result.stdout + result.stderr)
        verdict = "equivalent" if result.returncode == 0 else f"not proved ({tool} exit {result.returncode})"
        print(f"{key} {row['unit']} {row['file']}:{row['line']} {verdict}")
        if result.returncode != 0:
            failed.append(key)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", type=Path, default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", action="append", default=[], help="draw only this unit")
    draw_parser.add_argument("--share", action="append", default=[], help="UNIT=TOTAL:CONTROL in place of SHARES")
    draw_parser.add_argument("--test", action="append", default=[], help="UNIT=TEST for the test column")
    draw_parser.add_argument("--more", action="store_true", help="add rows to units that already have some")
    draw_parser.add_argument("--seed", type=int, help="draw from this seed instead of the committed random source")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--unit", action="append", default=[], help="run this unit's rows, landed or not")
    run_parser.add_argument("--id", action="append", default=[])
    run_parser.add_argument("--work", type=Path, default=REPO / "build" / "mutants")
    run_parser.add_argument("--build", help="FILE_LIST:TOP for the build check, TOP - for the mutated module; "
                            "by default the shipped build that holds the row's file")
    run_parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall-clock seconds per test run")
    run_parser.add_argument("--record", action="store_true", help="write each result into the status column")
    run_parser.add_argument("--keep", action="store_true", help="keep each mutated copy")
    run_parser.add_argument("--jobs", type=int, default=2, help="mutants judged at once")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("--id", action="append", required=True)
    prove_parser.add_argument("--work", type=Path, default=REPO / "build" / "mutants")
    prove_parser.add_argument("--jobs", type=int, default=2, help="eqy partitions proved at once")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
