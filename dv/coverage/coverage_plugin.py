"""Pytest plugin that builds every bench with coverage, in folders of its own."""

import hashlib
import json
import os
import sys
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
OUTPUT = Path(os.environ["BT_COVERAGE_DIR"]).resolve()
BUILD_ROOT = ROOT / "build"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# cover modules bound into a unit, added to every build that compiles the unit's source
BIND_FILES = {"bt_rrec_bank.sv": HERE / "tb_cover_rrec_bank.sv", "bt_dsched_fill.sv": HERE / "tb_cover_dsched_fill.sv",
              "bt_enc_top.sv": HERE / "tb_cover_enc.sv"}
MAKE_JOBS = int(os.environ.get("BT_COVERAGE_MAKE_JOBS", "1"))
TOP_MAKE_JOBS = int(os.environ.get("BT_COVERAGE_TOP_JOBS", str(MAKE_JOBS)))

original_build = cocotb_runner.Runner.build
original_test = cocotb_runner.Runner.test


def relocate(path):
    if path is None:
        return None
    path = Path(path).resolve()
    if path.is_relative_to(OUTPUT) or not path.is_relative_to(BUILD_ROOT):
        return path
    return OUTPUT / "benches" / path.relative_to(BUILD_ROOT)


def coverage_build(self, *args, **kwargs):
    if args:
        raise TypeError("coverage plugin: bench calls build() with positional arguments")
    kwargs["build_dir"] = relocate(kwargs.get("build_dir", "sim_build"))
    kwargs["build_args"] = list(kwargs.get("build_args", [])) + COVERAGE_ARGS
    sources = list(kwargs.get("sources") or kwargs.get("verilog_sources") or [])
    names = {Path(str(source)).name for source in sources}
    binds = [path for name, path in BIND_FILES.items() if name in names]
    if binds:
        key = "sources" if kwargs.get("sources") else "verilog_sources"
        kwargs[key] = sources + binds

    # the top builds are the longest, so they get more compilers than a unit bench
    jobs = TOP_MAKE_JOBS if kwargs.get("hdl_toplevel") in ("tb_top", "tb_enc_top") else MAKE_JOBS
    cocotb_runner._get_max_parallel_build_jobs = lambda: jobs
    return original_build(self, **kwargs)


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


def pytest_collection_finish(session):
    # bench modules keep their build folder, and the lock beside it, in a global
    for module in list(sys.modules.values()):
        path = getattr(module, "__file__", None)
        folder = getattr(module, "BUILD", None)
        if path and Path(path).resolve().is_relative_to(ROOT / "dv") and isinstance(folder, Path):
            module.BUILD = relocate(folder)
