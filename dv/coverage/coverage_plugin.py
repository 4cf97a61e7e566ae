"""Pytest plugin that builds every bench with coverage and gives every simulation its own data file."""

import hashlib
import json
import os
import shutil
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

from env.flist import source_digest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
OUTPUT = Path(os.environ.get("BT_COVERAGE_DIR", ROOT / "build" / "coverage")).resolve()
BUILD_ROOT = ROOT / "build"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# make test builds in place; a second pass of its own (run.py --run) moves every build aside
RELOCATE = os.environ.get("BT_COVERAGE_RELOCATE") == "1"

# cover modules bound into a unit, added to every build that compiles the unit's source
BIND_FILES = {"bt_rrec_bank.sv": HERE / "tb_cover_rrec_bank.sv", "bt_dsched_fill.sv": HERE / "tb_cover_dsched_fill.sv",
              "bt_disp.sv": HERE / "tb_cover_disp.sv", "bt_enc_top.sv": HERE / "tb_cover_enc.sv"}
# The full-width decoder bench is built without coverage, because its logic is measured in the
# top level and the core bench and an instrumented build takes several times longer to compile.
UNMEASURED = {"dec/lanes384"}
MAKE_JOBS = os.environ.get("BT_COVERAGE_MAKE_JOBS")
TOP_MAKE_JOBS = os.environ.get("BT_COVERAGE_TOP_JOBS", MAKE_JOBS)

original_build = cocotb_runner.Runner.build
original_test = cocotb_runner.Runner.test


def relocate(path):
    if path is None:
        return None
    path = Path(path).resolve()
    if not RELOCATE or path.is_relative_to(OUTPUT) or not path.is_relative_to(BUILD_ROOT):
        return path
    return OUTPUT / "benches" / path.relative_to(BUILD_ROOT)


def measured(build_dir):
    path = Path(build_dir).resolve()
    for base in (OUTPUT / "benches", BUILD_ROOT):
        if path.is_relative_to(base):
            return str(path.relative_to(base)) not in UNMEASURED
    return True


def coverage_build(self, *args, **kwargs):
    if args:
        raise TypeError("coverage plugin: bench calls build() with positional arguments")
    kwargs["build_dir"] = relocate(kwargs.get("build_dir", "sim_build"))
    if not measured(kwargs["build_dir"]):
        return original_build(self, **kwargs)
    kwargs["build_args"] = list(kwargs.get("build_args", [])) + COVERAGE_ARGS

    sources = list(kwargs.get("sources") or kwargs.get("verilog_sources") or [])
    names = {Path(str(source)).name for source in sources}
    binds = [path for name, path in BIND_FILES.items() if name in names]
    if binds:
        key = "sources" if kwargs.get("sources") else "verilog_sources"
        kwargs[key] = sources + binds

    # the top builds are the longest, so they get more compilers than a unit bench
    jobs = TOP_MAKE_JOBS if kwargs.get("hdl_toplevel") in ("tb_top", "tb_enc_top") else MAKE_JOBS
    if jobs:
        cocotb_runner._get_max_parallel_build_jobs = lambda: int(jobs)

    # gcc at -O1 compiles an instrumented model about twice as fast as Verilator's -Os and
    # simulates about as fast
    flags = os.environ.get("MAKEFLAGS", "")
    if "OPT_FAST=" not in flags:
        os.environ["MAKEFLAGS"] = f"{flags} OPT_FAST=-O1".strip()
    try:
        return original_build(self, **kwargs)
    finally:
        os.environ["MAKEFLAGS"] = flags


def coverage_test(self, *args, **kwargs):
    if args:
        raise TypeError("coverage plugin: bench calls test() with positional arguments")
    for name in ("build_dir", "test_dir"):
        if kwargs.get(name) is not None:
            kwargs[name] = relocate(kwargs[name])
    if kwargs.get("results_xml") is not None and Path(kwargs["results_xml"]).is_absolute():
        kwargs["results_xml"] = str(relocate(kwargs["results_xml"]))

    # one data file for each simulation, named after its bench, folder and test selection
    build_dir = kwargs.get("build_dir") or self.build_dir
    if not measured(build_dir):
        return original_test(self, **kwargs)
    identity = json.dumps([str(build_dir), str(kwargs.get("test_dir")), kwargs.get("testcase"),
                           kwargs.get("test_filter"), kwargs.get("plusargs")], default=str)
    digest = hashlib.sha1(identity.encode()).hexdigest()[:10]
    data = OUTPUT / "data" / f"{kwargs['hdl_toplevel']}-{digest}.dat"
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    kwargs["plusargs"] = list(kwargs.get("plusargs", [])) + [f"+verilator+coverage+file+{data}"]

    record = {"test": os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0],
              "toplevel": kwargs["hdl_toplevel"], "testcase": kwargs.get("testcase"), "data": str(data)}
    with open(OUTPUT / "manifest.jsonl", "a") as manifest:
        manifest.write(json.dumps(record, default=str) + "\n")
    return original_test(self, **kwargs)


cocotb_runner.Runner.build = coverage_build
cocotb_runner.Runner.test = coverage_test


def pytest_configure(config):
    # data of an earlier run would be merged with this one's
    if hasattr(config, "workerinput"):
        return
    shutil.rmtree(OUTPUT / "data", ignore_errors=True)
    OUTPUT.mkdir(parents=True, exist_ok=True)
    for name in ("manifest.jsonl", "tests.json"):
        (OUTPUT / name).unlink(missing_ok=True)
    config.pluginmanager.register(Outcomes(source_digest()), "coverage_outcomes")


class Outcomes:
    """The outcome of every test, with the digest of the sources it ran on, for run.py and the mutants."""

    def __init__(self, digest):
        self.digest = digest
        self.outcomes = {}

    def pytest_runtest_logreport(self, report):
        known = self.outcomes.get(report.nodeid)
        if report.failed:
            self.outcomes[report.nodeid] = "failed"
        elif report.skipped and known != "failed":
            self.outcomes[report.nodeid] = "xfailed" if hasattr(report, "wasxfail") else "skipped"
        elif report.when == "call" and known is None:
            self.outcomes[report.nodeid] = "passed"

    def pytest_sessionfinish(self, session, exitstatus):
        record = {"sources": self.digest, "exit": int(exitstatus), "tests": self.outcomes}
        (OUTPUT / "tests.json").write_text(json.dumps(record, indent=1) + "\n")


def pytest_collection_finish(session):
    # bench modules keep their build folder, and the lock beside it, in a global
    for module in list(sys.modules.values()):
        path = getattr(module, "__file__", None)
        folder = getattr(module, "BUILD", None)
        if RELOCATE and path and Path(path).resolve().is_relative_to(ROOT / "dv") and isinstance(folder, Path):
            module.BUILD = relocate(folder)
