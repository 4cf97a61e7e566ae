#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit benches and the top-level tests of make test."""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv"))

from env.flist import source_digest  # noqa: E402

OUTPUT = Path(os.environ.get("BT_COVERAGE_DIR", ROOT / "build" / "coverage")).resolve()
TOP_FILE_LISTS = ["rtl/bt_top.f", "rtl/bt_enc_top.f"]
TEST_PLANS = [ROOT / "doc" / "test_plan.rst", ROOT / "doc" / "enc_test_plan.rst"]
TARGET = 90.0
TIMEOUT_SECONDS = 120 * 60

# folders under dv/unit that simulate no RTL
NOT_BENCHES = {"model", "bg_pkg", "order", "regs"}

# a second pass leaves out the full-width decoder bench, whose logic the top level and the core
# bench build, and the round trip, whose encoder half the encoder's other tests contain
DESELECTED = ["dv/unit/dec/test_dec.py::test_full_size", "dv/enc/test_enc_top.py::test_enc_round_trip"]

BRANCH_ARMS = {"if", "else", "cond_then", "cond_else"}
SECTIONS = ["Runs", "Total", "Units", "Modules", "Files not measured", "Exclusions", "Cover points", "Uncovered"]


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.kind = fields["t"]
        self.arm = fields.get("o", "")
        self.column = fields.get("n", "")
        self.hierarchy = fields.get("h", "")
        self.bin = fields.get("bin", "")
        self.lines = spans(fields.get("S", ""))
        self.count = count

    def key(self):
        return (self.file, self.line, self.column, self.kind, self.arm, self.bin)


def spans(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    for number, raw in enumerate(path.read_bytes().decode().splitlines(), 1):
        if number == 1 and raw.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise SystemExit(f"coverage: unparsed line {number} of {path}: {raw[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append(Point(fields, int(match.group(2))))
    return points


def file_list(name):
    files = []
    for line in (ROOT / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith(("-f ", "-F ")):
            files += file_list(line[3:].strip())
        elif line and not line.startswith(("+", "-")):
            files.append(line)
    return list(dict.fromkeys(files))


def read_exclusions(problems):
    exclusions = []
    for number, raw in enumerate((HERE / "exclusions").read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 3 or not fields[2]:
            problems.append(f"exclusions line {number}: expected 'place | source text | reason'")
            continue
        place, text, reason = fields
        rule = {"place": place, "reason": reason, "used": 0, "first": None, "last": None, "arm": None}
        if place.endswith("/"):
            rule["path"] = place
            exclusions.append(rule)
            continue
        match = re.fullmatch(r"([\w/.]+):(\d+)(?:-(\d+))?(?::(\w+))?", place)
        if not match or (match.group(4) and match.group(4) not in BRANCH_ARMS):
            problems.append(f"exclusions line {number}: cannot read the place {place!r}")
            continue
        rule["path"], first, last, rule["arm"] = match.groups()
        rule["first"], rule["last"] = int(first), int(last or first)
        source = ROOT / rule["path"]
        lines = source.read_text().splitlines() if source.exists() else []

        # the source text keeps a rule from sliding onto other code when the file changes
        if not text or rule["last"] > len(lines) or text not in lines[rule["first"] - 1]:
            problems.append(f"exclusions line {number}: line {first} of {rule['path']} does not hold {text!r}")
            continue
        exclusions.append(rule)
    return exclusions


def excluded_point(point, exclusions):
    for rule in exclusions:
        if rule["first"] is None:
            hit = point.file.startswith(rule["path"])
        else:
            hit = (point.file == rule["path"] and rule["first"] <= point.line <= rule["last"]
                   and rule["arm"] in (None, point.arm))
        if hit:
            rule["used"] += 1
            return rule
    return None


def excluded_line(path, line, exclusions):
    return any(path.startswith(rule["path"]) if rule["first"] is None else
               path == rule["path"] and rule["arm"] is None and rule["first"] <= line <= rule["last"]
               for rule in exclusions)


def bench_folders():
    benches = sorted(folder for folder in (ROOT / "dv" / "unit").iterdir()
                     if folder.is_dir() and folder.name not in NOT_BENCHES and any(folder.glob("test_*.py")))
    return ["dv/top", "dv/enc"] + [str(folder.relative_to(ROOT)) for folder in benches]


def folder_of(name, targets):
    """The bench folder of a pytest node id or a junit class name."""
    for target in targets:
        if name.startswith((target + "/", target.replace("/", ".") + ".")):
            return target
    return name


def run_benches(jobs, targets, problems):
    selection = targets
    for folder in ("data", "benches"):
        shutil.rmtree(OUTPUT / folder, ignore_errors=True)
    OUTPUT.mkdir(parents=True, exist_ok=True)

    # the top level goes first, so its long build overlaps the unit benches, and its tests
    # spread over the workers once the build is done
    command = [sys.executable, "-m", "pytest", "-q", "-rfE", "-p", "coverage_plugin", "-p", "no:cacheprovider"]
    if jobs > 1:
        command += ["-n", str(jobs), "--dist", "load", "--maxschedchunk", "1"]
    command += [f"--deselect={test}" for test in DESELECTED] + selection
    environment = dict(os.environ, BT_COVERAGE_DIR=str(OUTPUT), BT_COVERAGE_RELOCATE="1", BT_COVERAGE_MAKE_JOBS="1",
                       BT_COVERAGE_TOP_JOBS=str(max(1, jobs)), BT_BUILD_JOBS=str(max(1, jobs)))

    # -O1 on the model's fast path compiles the full-width top several times faster than the
    # default -Os and simulates about as fast; the slow path stays at -O0
    environment["MAKEFLAGS"] = "OPT_FAST=-O1"

    # every build compiles the same Verilator runtime, which a compiler cache turns into a copy
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_DIR=str(OUTPUT / "ccache"), CCACHE_MAXSIZE="2G")
    else:
        print("coverage: ccache is not installed, so every build compiles the Verilator runtime again")
    environment["PYTHONPATH"] = ":".join(filter(None, [str(ROOT / "dv"), str(HERE), environment.get("PYTHONPATH")]))
    print("coverage:", " ".join(command[1:]), flush=True)
    # pytest, its workers and their compilers share one process group, ended together on a time-out
    process = subprocess.Popen(command, cwd=ROOT, env=environment, start_new_session=True)
    try:
        returncode = process.wait(timeout=TIMEOUT_SECONDS)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        problems.append(f"the benches did not finish within {TIMEOUT_SECONDS // 60} minutes")
        return
    if returncode != 0:
        problems.append(f"pytest exited with {returncode}: a bench failed or did not run")


def bench_results(targets, problems):
    """Pytest outcomes and data files, by bench folder, from the outcomes that the plugin recorded."""
    runs = {target: {"passed": 0, "failed": 0, "skipped": 0, "data": 0} for target in targets}
    record_file = OUTPUT / "tests.json"
    if not record_file.exists():
        problems.append(f"no test outcomes in {record_file.relative_to(ROOT)}: make test has not run with coverage")
        return runs
    record = json.loads(record_file.read_text())
    if record.get("sources") != source_digest():
        problems.append("rtl/ or dv/ changed after the run that wrote the data")
    if record.get("exit") != 0:
        problems.append(f"pytest exited with {record.get('exit')}: a test failed or did not run")
    for nodeid, outcome in record.get("tests", {}).items():
        folder = folder_of(nodeid, targets)
        if folder not in runs:
            continue
        runs[folder][{"passed": "passed", "failed": "failed"}.get(outcome, "skipped")] += 1
    manifest = OUTPUT / "manifest.jsonl"
    records = [json.loads(line) for line in manifest.read_text().splitlines()] if manifest.exists() else []
    for record in records:
        folder = folder_of(record["test"], targets)
        if not Path(record["data"]).exists():
            problems.append(f"{record['test']} ({record['testcase']}) wrote no coverage data")
        elif folder in runs:
            runs[folder]["data"] += 1
    for folder, run in runs.items():
        if run["data"] == 0:
            problems.append(f"{folder}: no coverage data")
        if run["passed"] + run["failed"] == 0:
            problems.append(f"{folder}: no test ran")
    return runs


def merge(problems):
    data = sorted((OUTPUT / "data").glob("*.dat"))
    if not data:
        problems.append("no coverage data to merge")
        return []
    merged = OUTPUT / "merged.dat"
    shutil.rmtree(OUTPUT / "annotated", ignore_errors=True)
    for command in (["--write", str(merged)] + [str(path) for path in data],
                    ["--write-info", str(OUTPUT / "merged.info"), str(merged)],
                    ["--annotate", str(OUTPUT / "annotated"), "--annotate-min", "1", str(merged)]):
        if subprocess.run(["verilator_coverage"] + command, stdout=subprocess.DEVNULL).returncode != 0:
            raise SystemExit(f"coverage: verilator_coverage {command[0]} failed")
    return read_points(merged)


def measure(points, universe, exclusions, problems):
    """Per-file lines and branches. A point counts as hit if any instance in any run hit it."""
    unique = {}
    for point in points:
        path = Path(point.file).resolve()
        if path.is_relative_to(ROOT):
            point.file = str(path.relative_to(ROOT))
        known = unique.setdefault(point.key(), point)
        known.count = max(known.count, point.count)

    figures = {path: {"lines": {}, "branches": {}, "excluded": 0} for path in universe}
    for point in unique.values():
        if point.file not in figures or point.kind not in ("line", "branch"):
            continue
        figure = figures[point.file]
        rule = excluded_point(point, exclusions)
        if rule is not None:
            figure["excluded"] += 1
            if point.count and rule["first"] is not None:
                problems.append(f"{point.file}:{point.line} {point.arm} is excluded as unreachable but was "
                                f"reached {point.count} times")
            continue
        for line in point.lines:
            if not excluded_line(point.file, line, exclusions):
                figure["lines"][line] = figure["lines"].get(line, False) or point.count > 0
        if point.kind == "branch":
            figure["branches"][(point.line, point.column, point.arm)] = point.count > 0
    for rule in exclusions:
        if not rule["used"]:
            problems.append(f"exclusion {rule['place']} matches no coverage point")
    return figures, unique


def not_measured(path):
    """Why a file is left out of the figures, or None."""
    source = ROOT / path
    first = source.read_text().split("\n", 1)[0] if source.exists() else ""
    if "generated by" in first:
        return "generated constant table"
    if path.endswith("_pkg.sv"):
        return "package of types, constants and helper functions"
    return None


def has_code(path):
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", (ROOT / path).read_text(), flags=re.S)
    text = re.sub(r"`ifndef SYNTHESIS.*?`endif", "", text, flags=re.S)
    return re.search(r"\b(always\w*|initial|function|task)\b|\?", text) is not None


def unit_of(path):
    """The unit of an RTL file: its folder, or for the encoder the unit named after bt_enc_."""
    parts = path.split("/")
    if parts[1] == "enc":
        return "enc_" + Path(path).stem.split("_")[2]
    return parts[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def planned_covers(problems):
    """Covergroup and cover property names listed in the Cover points sections of the test plans."""
    names = []
    for plan in TEST_PLANS:
        title = plan.relative_to(ROOT)
        text = plan.read_text() if plan.exists() else ""
        match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
        if not match:
            problems.append(f"{title} has no Cover points section")
            continue
        found = re.findall(r"^``((?:cg|cov)_\w+)``", match.group(1), re.M)
        if not found:
            problems.append(f"the Cover points section of {title} names no covergroup or cover property")
        names += found
    return names


def cover_points(points, problems):
    """Every covergroup bin and cover property with its count, summed over all runs."""
    bins = {}
    for point in points:
        if point.kind == "covergroup":
            bins[point.hierarchy] = bins.get(point.hierarchy, 0) + point.count
        elif point.kind == "user" and point.file.startswith("dv/"):
            bins[point.arm] = bins.get(point.arm, 0) + point.count
    groups = {name.split(".")[0] for name in bins}
    for name in planned_covers(problems):
        if name not in groups:
            problems.append(f"cover {name} is in no coverage data")
    for name, count in sorted(bins.items()):
        if count == 0:
            problems.append(f"cover bin {name} was not hit")
    return sorted(bins.items())


def report(runs, figures, units, total, exclusions, skipped, covers, problems):
    out = []

    def table(title, rows, header):
        out.append(f"\n{title}\n{'-' * len(title)}")
        out.append("".join(f"{cell:>12}" if index else f"{cell:<32}" for index, cell in enumerate(header)))
        for row in rows:
            out.append("".join(f"{cell:>12}" if index else f"{cell:<32}" for index, cell in enumerate(row)))

    def cells(name, figure):
        return [name, f"{figure[0]}/{figure[1]}", f"{percent(figure[0], figure[1]):.1f}",
                f"{figure[2]}/{figure[3]}", f"{percent(figure[2], figure[3]):.1f}"]

    header = ["", "lines", "%", "branches", "%"]
    table("Runs", [[folder, run["passed"], run["failed"], run["skipped"], run["data"]] for folder, run in runs.items()],
          ["bench", "passed", "failed", "skipped", "data files"])
    table("Total", [cells("rtl", total)], header)
    table("Units", [cells(unit, figure) for unit, figure in sorted(units.items())], header)
    table("Modules", [cells(path, module_figure(figure)) for path, figure in sorted(figures.items())], header)
    out.append("\nExclusions\n----------")
    for rule in exclusions:
        out.append(f"{rule['place']}  ({rule['used']} points)  {rule['reason']}")
    out.append("\nFiles not measured\n------------------")
    out += [f"{path}  {reason}" for path, reason in skipped] or ["none"]
    out.append("\nCover points\n------------")
    for name, count in covers:
        out.append(f"{name:<56} {count:>10}")
    out.append("\nUncovered\n---------")
    for path, figure in sorted(figures.items()):
        lines = sorted(line for line, hit in figure["lines"].items() if not hit)
        branches = sorted(f"{line}:{arm}" for (line, _, arm), hit in figure["branches"].items() if not hit)
        if lines or branches:
            out.append(f"{path}: lines {compress(lines)}; branches {' '.join(branches) or '-'}")
    out.append("\nProblems\n--------")
    out += problems or ["none"]
    text = "\n".join(out).lstrip() + "\n"
    missing = [section for section in SECTIONS if f"\n{section}\n" not in "\n" + text]
    (OUTPUT / "report.txt").write_text(text)
    return text, missing


def compress(lines):
    ranges = []
    for line in lines:
        if ranges and ranges[-1][1] == line - 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in ranges) or "-"


def module_figure(figure):
    lines, branches = figure["lines"].values(), figure["branches"].values()
    return [sum(lines), len(lines), sum(branches), len(branches)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--run", action="store_true",
                        help="run the benches again in folders of their own instead of measuring make test's data")
    parser.add_argument("--only", action="append", metavar="FOLDER",
                        help="run only this bench folder (dv/top or a folder under dv/unit), may be repeated")
    arguments = parser.parse_args()
    problems = []
    targets = bench_folders()
    if arguments.only:
        unknown = [folder for folder in arguments.only if folder.rstrip("/") not in targets]
        if unknown:
            raise SystemExit(f"coverage: no bench folder {', '.join(unknown)}")
        targets = [folder for folder in targets if folder in {name.rstrip("/") for name in arguments.only}]

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            raise SystemExit(f"coverage: {tool} is not installed")
    universe = []
    for name in TOP_FILE_LISTS:
        for path in file_list(name):
            if not (ROOT / path).exists():
                problems.append(f"{name} names {path}, which does not exist")
            elif path not in universe:
                universe.append(path)
    exclusions = read_exclusions(problems)

    report_problems = []
    if arguments.run or arguments.only:
        run_benches(arguments.jobs, targets, problems)

    # the figures of a partial run say nothing about the requirement
    if arguments.only:
        report_problems.append(f"restricted to {', '.join(targets)}, so the unit figures leave out the other benches")
    runs = bench_results(targets, problems)
    points = merge(problems)

    # rtl files that only the benches compile count too
    universe = [path for path in universe if (ROOT / path).exists()]
    for point in points:
        path = Path(point.file).resolve()
        if path.is_relative_to(ROOT / "rtl") and str(path.relative_to(ROOT)) not in universe:
            universe.append(str(path.relative_to(ROOT)))
    skipped = [(path, not_measured(path)) for path in universe if not_measured(path)]
    universe = [path for path in universe if not not_measured(path)]
    figures, unique = measure(points, universe, exclusions, problems)

    # a file without points must be a package or hold nothing but instances and plain assigns
    unmeasured = [path for path, figure in figures.items()
                  if not figure["lines"] and not figure["branches"] and not figure["excluded"] and has_code(path)]
    unmeasured += [path for name in TOP_FILE_LISTS for path in file_list(name) if not (ROOT / path).exists()]
    problems += [f"{path} has no coverage data" for path in unmeasured]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path, figure in figures.items():
        unit = unit_of(path)
        units[unit] = [a + b for a, b in zip(units[unit], module_figure(figure))]
    total = [sum(figure[index] for figure in units.values()) for index in range(4)]
    line_percent, branch_percent = percent(total[0], total[1]), percent(total[2], total[3])
    for unit, figure in sorted(units.items()):
        if percent(figure[0], figure[1]) < TARGET:
            problems.append(f"unit {unit}: line coverage {percent(figure[0], figure[1]):.1f}% is below {TARGET:.0f}%")
        if percent(figure[2], figure[3]) < TARGET:
            problems.append(f"unit {unit}: branch coverage {percent(figure[2], figure[3]):.1f}% is below "
                            f"{TARGET:.0f}%")
    covers = cover_points(list(unique.values()), problems)

    text, missing = report(runs, figures, units, total, exclusions, skipped, covers, report_problems + problems)
    print(text)
    if missing:
        print(f"coverage: report sections missing: {', '.join(missing)}")
    failed = bool(problems or missing or report_problems)
    print(f"coverage: lines {line_percent:.1f}% ({total[0]}/{total[1]}), branches {branch_percent:.1f}% "
          f"({total[2]}/{total[3]}), {len(unmeasured)} files without data: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
