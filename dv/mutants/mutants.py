#!/usr/bin/env python3
"""Draw one-line RTL faults into mutants.csv, and run each against its test on a copy of the tree.

draw: for every unit in SHARES whose RTL exists and that has no rows yet, shuf (with the committed
random source) picks that unit's share of lines, half of them control lines, and one operator
from OPERATORS for each. Existing rows are never redrawn or reordered.

run: judges every row of the table, or the selected ones, against its status. A killed row is
applied to a copy of the repository under the work folder and its test must fail there: a failed
cocotb test (the cycle watchdog included) kills the mutant, while a lint error, a line that is
gone, a crash of the runner or a test past the wall-clock limit is no kill. An equivalent row's
proof must pass, a waived row is only counted, and a surviving row is run and its result shown.
A test column may start with NAME=VALUE settings for the bench, such as BT_COCOTB_TESTS.

prove: checks with eqy that a row changes nothing, from the row's proof script in eqy/, which
reads the original module as gold and the mutated copy as gate. A row whose change only shows in
states the design never reaches has an sby script in sby/ instead, which proves on the original
RTL the invariant that hides the change. A status may name several scripts, all of which must
pass. A script names the macro models as {macros}.
"""

import argparse
import csv
import hashlib
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path
from xml.etree import ElementTree

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv"))

from env.flist import source_digest  # noqa: E402

# outcomes of the last make test, with the digest of the sources it ran on
TEST_OUTCOMES = REPO / "build" / "coverage" / "tests.json"
TABLE = HERE / "mutants.csv"
RANDOM_SOURCE = HERE / "random_source.txt"
PROOFS = HERE / "eqy"
INVARIANTS = HERE / "sby"
# the proof scripts named in a row's status, such as the cell-for-cell merge that several rows share
PROOF_NAME = re.compile(r"dv/mutants/(?:eqy|sby)/[\w.]+\.(?:eqy|sby)")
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

MAX_WAIVED = 2
TIMEOUT_S = 2400
PROOF_TIMEOUT_S = 1800
PROOF_JOBS = 2

# wall seconds of a row with ccache warm, by the start of its test's node, to order the rows
COST = {
    "dv/unit/disp": 10,
    "dv/unit/csr": 12,
    "dv/unit/ingest": 15,
    "dv/unit/common": 20,
    "dv/unit/enc_": 20,
    "dv/unit/chk/test_chk": 20,
    "dv/unit/out": 30,
    "dv/unit/load": 30,
    "dv/unit/rrec": 40,
    "dv/unit/jobq": 60,
    "dv/unit/harq": 60,
    "dv/unit/dec": 100,
    "dv/unit/chk/test_core": 150,
    "dv/top": 600,
}
DEFAULT_COST = 300
WHOLE_BENCH = 3
PROOF_COST = 120
# proofs that take much longer than the others, in seconds on one core
PROOF_COSTS = {"M32": 360, "M138": 300}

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


def changed_lines(path, since):
    """Line numbers of the file that differ from its text at commit since (every line of a new file)."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=REPO,
                            capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def draw_unit(unit, total, control, test, drawn=frozenset(), source=RANDOM_SOURCE, since=None):
    pairs = {True: [], False: []}
    for path in unit_files(unit):
        changed = changed_lines(path, since) if since else None
        for number, text, is_control in candidate_lines(path):
            if changed is not None and number not in changed:
                continue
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
        for row in draw_unit(unit, total, control, tests.get(unit, default_test(unit)), taken, source,
                             args.since):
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


def expectation(status):
    """What a row's status asks of a run: killed, equivalent, waived or survived."""
    if status == "killed" or status.startswith("killed only through the simulator"):
        return "killed"
    for word in ("equivalent", "waived", "survived"):
        if status.startswith(word):
            return word
    return None


def block(row):
    return "encoder" if row["unit"].startswith("bt_enc_") else "decoder"


def test_command(test):
    """Settings and pytest node of a test column, such as BT_COCOTB_TESTS=test_abort dv/unit/out."""
    words = test.split()
    settings = [word for word in words[:-1] if re.fullmatch(r"[A-Z][A-Z0-9_]*=\S+", word)]
    if not words or len(settings) != len(words) - 1:
        raise SystemExit(f"mutants: test column {test!r} is not [NAME=VALUE ...] NODE")
    return dict(setting.split("=", 1) for setting in settings), words[-1]


def bench(test):
    """The bench folder of a test, whose build folders its tests share."""
    return "/".join(Path(test_command(test)[1].split("::")[0]).parts[:3])


def heavy(row):
    return test_command(row["test"])[1].startswith("dv/top")


def cost(row):
    """Measured seconds of a row, so that the long ones go first."""
    if expectation(row["status"]) == "equivalent":
        return PROOF_COSTS.get(row["id"], PROOF_COST)
    return test_cost(row["test"])


def test_cost(test):
    settings, node = test_command(test)
    narrowed = "::" in node or "BT_COCOTB_TESTS" in settings
    seconds = next((value for prefix, value in COST.items() if node.startswith(prefix)), DEFAULT_COST)
    return seconds if narrowed else seconds * WHOLE_BENCH


def module_of(row):
    return Path(row["file"]).stem


def build_check(tree, file_list, top):
    """Whether the tree elaborates from the top with the build's file list, lint warnings left fatal."""
    result = subprocess.run(
        ["verilator", "--lint-only", "--quiet", "-f", file_list, "--top-module", top],
        cwd=tree, capture_output=True, text=True,
    )
    return result.returncode == 0, result.stdout + result.stderr


def run_group(command, cwd, timeout, environment=None):
    """Runs a command in a process group of its own, so that a time-out stops its simulators too."""
    process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    return process.returncode, output


def run_test(tree, tests, timeout):
    """Runs one or more tests of a column form, which must share their settings, under pytest -x."""
    settings = test_command(tests[0])[0]
    nodes = [test_command(test)[1] for test in tests]
    environment = {**os.environ, "PYTHONPATH": str(tree / "dv"), **settings}
    code, output = run_group([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *nodes],
                             tree, timeout, environment)
    return code, output[-4000:] + failed_cases(tree)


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
    """FILE_LIST:TOP of the shipped build that holds the row's file."""
    if args.build:
        return args.build
    if row["file"].startswith("rtl/enc/") and (REPO / "rtl" / "bt_enc_top.f").is_file():
        return "rtl/bt_enc_top.f:bt_enc_top"
    return "rtl/bt_top.f:bt_top" if (REPO / "rtl" / "bt_top.f").is_file() else "rtl/common/common.f:-"


def mutate(tree, row):
    """Writes the row's new text into the tree; False if the old text is not on the row's line."""
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        return False
    lines[number - 1] = row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def judge_test(args, work, row):
    """Kill result of a row: killed, survived, or a reason that it is no kill."""
    tree = work / row["id"]
    copy_tree(tree)
    log = ""
    if not mutate(tree, row):
        result = "no kill: line gone"
    else:
        file_list = row_build(args, row).split(":")[0]
        built, log = build_check(tree, file_list, module_of(row))
        if not built:
            result = "no kill: lint error"
        else:
            code, log = run_test(tree, [row["test"]], args.timeout)
            if code is None:
                result = "no kill: wall-clock time-out"
            elif code == 0:
                result = "survived"
            elif code == 1 and "failed cocotb test" in log:
                result = "killed"
            elif code == 1:
                result = "no kill: the test failed without a failing cocotb test (build or runner error)"
            else:
                result = f"no kill: pytest exit {code}"
    (work / f"{row['id']}.log").write_text(log)
    if not args.keep:
        shutil.rmtree(tree)
    return result


def proof_scripts(row):
    """The scripts that the row's status names, all of which must pass, else eqy/<id>.eqy or sby/<id>.sby."""
    named = list(dict.fromkeys(PROOF_NAME.findall(row["status"])))
    if named:
        return [[REPO / name] for name in named]
    return [[PROOFS / f"{row['id']}.eqy", INVARIANTS / f"{row['id']}.sby"]]


def prove_row(row, work, jobs, timeout):
    """Runs every proof script of the row; returns whether all passed and what was found."""
    for candidates in proof_scripts(row):
        source = next((path for path in candidates if path.is_file()), None)
        if source is None:
            return False, " nor ".join(str(path.relative_to(REPO)) for path in candidates) + " does not exist"
        proved, verdict = prove_script(row, source, work, jobs, timeout)
        if not proved:
            return False, f"{source.name}: {verdict}"
    return True, "equivalent"


def prove_script(row, source, work, jobs, timeout):
    key = row["id"] if source.stem in (row["id"], "merge") else source.stem
    folder = work / f"eqy_{key}"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    original = (REPO / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(original) or original[number - 1].rstrip("\n") != row["old"]:
        return False, "line gone, nothing proved"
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
    tool = source.suffix[1:]
    config = folder / source.name
    config.write_text(source.read_text().replace("{gold}", str(folder / "gold.f"))
                      .replace("{module}", module_of(row))
                      .replace("{gate}", str(folder / "gate.f")).replace("{proofs}", str(source.parent))
                      .replace("{macros}", " ".join(str(path) for path in MACRO_MODELS))
                      .replace("{repo}", str(REPO)))
    code, output = run_group([tool, "-f", "-j", str(jobs), "-d", str(folder / "run"), str(config)], folder, timeout)
    (work / f"eqy_{key}.log").write_text(output)
    if code is None:
        return False, f"{tool} unfinished after {timeout} s"
    return code == 0, "equivalent" if code == 0 else f"not proved ({tool} exit {code})"


def row_checks(args, row):
    """Keys of the unmutated checks a simulated row needs: its test, and the lint of its module and of its top."""
    file_list, top = row_build(args, row).split(":")
    return [row["test"], (file_list, module_of(row))] + ([(file_list, top)] if top != "-" else [])


def baseline_checks(args, baseline, selected, unusable):
    """Checks on an unmutated copy that a row needs before it can be judged.

    Returns the checks as tasks, and for each test and each (file list, top) an event that is set
    once it has run. What fails goes into unusable under the same key.
    """
    simulated = [row for row in selected if expectation(row["status"]) in ("killed", "survived")]
    checks = {}
    for row in simulated:
        for key in row_checks(args, row)[1:]:
            checks[key] = None
    done = {key: threading.Event() for key in checks}

    def lint(check):
        try:
            built, log = build_check(baseline, *check)
            if not built:
                unusable[check] = f"{check[1]} does not lint from {check[0]}\n{log}"
        except Exception as error:
            unusable[check] = f"the lint of {check[1]} did not run: {error!r}"
        finally:
            done[check].set()

    # A test that the last make test passed on the same sources is not run again. Only a plain
    # pytest node or folder counts, because a narrowed test runs alone here and within its bench there.
    passed = passed_in_make_test()
    groups = {}
    for row in simulated:
        done[row["test"]] = threading.Event()
        if row["test"] in passed:
            done[row["test"]].set()
            continue
        groups.setdefault(bench(row["test"]), set()).add(row["test"])
    if passed:
        print(f"mutants: {len({row['test'] for row in simulated} & passed)} tests passed in make test on these sources "
              "and are not run again without a mutant", flush=True)

    def run_bench(tests):
        for test in sorted(tests, key=lambda test: (test_cost(test), test)):
            try:
                code, output = run_test(baseline, [test], args.timeout)
                if code != 0:
                    unusable[test] = f"{test} fails\n{output}"
            except Exception as error:
                unusable[test] = f"{test} did not run: {error!r}"
            finally:
                done[test].set()

    ordered = sorted(groups.values(), key=lambda tests: -sum(map(test_cost, tests)))
    tasks = [lambda tests=tests: run_bench(tests) for tests in ordered]
    tasks += [lambda check=check: lint(check) for check in checks]
    return tasks, done, set(groups)


def passed_in_make_test():
    """Test columns whose every pytest node passed in the last make test, if it ran on these sources."""
    if not TEST_OUTCOMES.is_file():
        return set()
    record = json.loads(TEST_OUTCOMES.read_text())
    if record.get("sources") != source_digest():
        return set()
    outcomes = record.get("tests", {})
    passed = set()
    for row in read_table(TABLE):
        settings, node = test_command(row["test"])
        if settings:
            continue
        nodes = [name for name in outcomes if name == node or name.startswith(node + "[")
                 or name.startswith(node.rstrip("/") + "/") or (name.startswith(node + "::") and "::" not in node)]
        if nodes and all(outcomes[name] == "passed" for name in nodes):
            passed.add(row["test"])
    return passed


def default_jobs():
    """Rows judged at once: one a core and four GiB each, because a row whose model the compiler cache
    serves spends its time in one simulator process."""
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") / 2**30
    return max(1, min(len(os.sched_getaffinity(0)), int(memory // 4)))


def heavy_slots(jobs):
    memory = os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") / 2**30
    return max(1, min(jobs // 2, int(memory // 8)))


def cpu_seconds():
    own = resource.getrusage(resource.RUSAGE_SELF)
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    return own.ru_utime + own.ru_stime + children.ru_utime + children.ru_stime


def run(args):
    started, started_cpu = time.monotonic(), cpu_seconds()
    rows = read_table(args.table)
    selected = [row for row in rows if (not args.unit or row["unit"] in args.unit)
                and (not args.id or row["id"] in args.id)]
    if not selected:
        print("mutants: no row matches the selection; nothing was run")
        return 1
    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    args.jobs = args.jobs or default_jobs()
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")

    # the top's mutants differ from its baseline in a few of its generated files, which are
    # compiled alone so that ccache serves the others
    os.environ.setdefault("BT_OUTPUT_GROUPS", "0")
    print(f"mutants: {len(selected)} rows, {args.jobs} at once", flush=True)
    baseline = work / "baseline"
    copy_tree(baseline)
    unusable = {}
    checks, checked, built = baseline_checks(args, baseline, selected, unusable)

    results = {}
    lock = threading.Lock()

    def judge(row):
        begun = time.monotonic()
        wanted = expectation(row["status"])
        needed = [key for key in row_checks(args, row) if key in checked]
        for key in needed:
            checked[key].wait()
        broken = [key for key in needed if key in unusable]
        if wanted in ("killed", "survived") and broken:
            outcome, note = "failure", "no kill: " + unusable[broken[0]].splitlines()[0] + " without any mutant"
        elif wanted == "waived":
            outcome, note = "waived", ""
        elif wanted == "equivalent":
            proved, note = prove_row(row, work, PROOF_JOBS, args.proof_timeout)
            outcome, note = ("equivalent", "") if proved else ("failure", note)
        elif wanted is None:
            outcome, note = "failure", f"status {row['status']!r} names no expectation"
        else:
            found = judge_test(args, work, row)
            if wanted == "killed":
                outcome, note = ("killed", "") if found == "killed" else ("failure", found)
            elif found in ("survived", "killed"):
                outcome = "survivor" if found == "survived" else "changed"
                note = "" if found == "survived" else "killed, which the status does not record yet"
            else:
                outcome, note = "failure", found
            if args.record and found != wanted:
                with lock:
                    row["status"] = found
                    write_table(args.table, rows)
        with lock:
            results[row["id"]] = (outcome, note)
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{': ' + note if note else ''} "
              f"({time.monotonic() - begun:.0f} s)", flush=True)

    # Rows of the top-level bench, whose build alone needs several GiB, take one worker in two and
    # 8 GiB each. The other rows go longest first, so that no long row is left to run alone at the end.
    queue = sorted(selected, key=lambda row: (not heavy(row), -cost(row)))
    heavy_free = threading.Semaphore(heavy_slots(args.jobs))

    # The first row of a bench that the baseline did not build runs alone, so that it fills the
    # compiler cache for the others instead of each of them compiling the whole model.
    first_started, first_done = set(), set()

    def ready(row):
        if not all(checked[key].is_set() for key in row_checks(args, row) if key in checked):
            return False
        if expectation(row["status"]) not in ("killed", "survived"):
            return True
        name = bench(row["test"])
        return name in built or name in first_done or name not in first_started

    def mark_started(row):
        if expectation(row["status"]) in ("killed", "survived"):
            first_started.add(bench(row["test"]))
        return row

    # the baseline goes first, then rows whose checks are done; a worker with nothing to take waits
    def take():
        while True:
            with lock:
                if checks:
                    return checks.pop(0)
                if not queue:
                    return None
                if heavy(queue[0]) and ready(queue[0]) and heavy_free.acquire(blocking=False):
                    return mark_started(queue.pop(0))
                light = next((row for row in queue if not heavy(row) and ready(row)), None)
                if light:
                    queue.remove(light)
                    return mark_started(light)
            time.sleep(2)

    def worker():
        while (row := take()) is not None:
            if callable(row):
                row()
                continue
            try:
                judge(row)
            except Exception as error:
                with lock:
                    results[row["id"]] = ("failure", f"runner error: {error!r}")
                print(f"{row['id']} runner error: {error!r}", flush=True)
            finally:
                with lock:
                    if expectation(row["status"]) in ("killed", "survived"):
                        first_done.add(bench(row["test"]))
                if heavy(row):
                    heavy_free.release()

    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    for failure in unusable.values():
        print(f"mutants: without any mutant, {failure}")
    if not args.keep:
        shutil.rmtree(baseline)
    return report(rows, selected, results, time.monotonic() - started, cpu_seconds() - started_cpu)


def report(rows, selected, results, wall, cpu):
    failures = [(key, note) for key, (outcome, note) in results.items() if outcome == "failure"]
    waived = [row["id"] for row in rows if expectation(row["status"]) == "waived"]
    if len(waived) > MAX_WAIVED:
        failures.append((", ".join(waived), f"{len(waived)} rows waived, at most {MAX_WAIVED} may be"))
    print()
    for name in ("decoder", "encoder", "total"):
        outcomes = [results[row["id"]][0] for row in selected if name in ("total", block(row))]
        count = {word: outcomes.count(word) for word in ("killed", "equivalent", "waived", "survivor", "changed",
                                                         "failure")}
        print(f"{name}: {len(outcomes)} rows, {count['killed']} killed, {count['equivalent']} proved equivalent, "
              f"{count['waived']} waived, {count['survivor']} known survivors, {count['failure']} failures"
              + (f", {count['changed']} survivors changed" if count["changed"] else ""))
    for key, note in failures:
        print(f"failure {key}: {note}")
    for key, (outcome, note) in results.items():
        if outcome == "changed":
            print(f"record {key}: {note}")
    print(f"mutants: {wall / 60:.1f} min wall, {cpu / 60:.1f} CPU-minutes")
    return 1 if failures else 0


def prove(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    work = args.work.resolve()
    failed = []
    for key in args.id:
        row = rows[key]
        proved, verdict = prove_row(row, work, args.jobs, args.timeout)
        print(f"{key} {row['unit']} {row['file']}:{row['line']} {verdict}")
        if not proved:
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
    draw_parser.add_argument("--since", help="draw only from lines changed since this commit")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--unit", action="append", default=[], help="run only this unit's rows")
    run_parser.add_argument("--id", action="append", default=[])
    run_parser.add_argument("--work", type=Path, default=REPO / "build" / "mutants")
    run_parser.add_argument("--build", help="FILE_LIST:TOP of the build check, which lints TOP once and each "
                            "mutated module from FILE_LIST; by default the shipped build that holds the row's file")
    run_parser.add_argument("--timeout", type=int, default=TIMEOUT_S, help="wall-clock seconds per test run")
    run_parser.add_argument("--record", action="store_true", help="write each result into the status column")
    run_parser.add_argument("--keep", action="store_true", help="keep each mutated copy")
    run_parser.add_argument("--proof-timeout", type=int, default=PROOF_TIMEOUT_S,
                            help="wall-clock seconds per proof")
    run_parser.add_argument("--jobs", type=int, help="rows judged at once; by default from the cores and memory")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("--id", action="append", required=True)
    prove_parser.add_argument("--work", type=Path, default=REPO / "build" / "mutants")
    prove_parser.add_argument("--jobs", type=int, default=PROOF_JOBS, help="eqy partitions proved at once")
    prove_parser.add_argument("--timeout", type=int, default=PROOF_TIMEOUT_S, help="wall-clock seconds per proof")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
