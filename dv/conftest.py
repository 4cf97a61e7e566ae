import os
import time
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
CPU_SHOWN = 20
CPU_START = pytest.StashKey[float]()
TOP = "top/test_top.py::test_top"

# seconds of the longest tests in make test, to hand them out first; the rest follow in file order
COST = {
    "unit/dec/test_dec.py::test_full_size": 1300,
    "unit/chk/test_core.py::test_core[test_blocks_end_to_end]": 700,
    "unit/chk/test_core.py::test_core[test_abort_while_queued]": 500,
    "unit/chk/test_core.py::test_core[test_reset_mid_decode]": 400,
    "unit/chk/test_core.py::test_core[test_abort_after_decode]": 400,
    f"{TOP}[test_rings_interleaved]": 1020,
    f"{TOP}[test_requests_meet_harq]": 1010,
    f"{TOP}[test_requests_meet_registers]": 790,
    f"{TOP}[test_slot_inspection]": 520,
    f"{TOP}[test_random_jobs]": 520,
    f"{TOP}[test_irq_coalescing]": 510,
    f"{TOP}[test_abort_stages]": 490,
    f"{TOP}[test_abort_after_header]": 460,
    f"{TOP}[test_errors]": 450,
    f"{TOP}[test_random_mixed]": 450,
    f"{TOP}[test_harq_retx_behind_writeback]": 400,
    f"{TOP}[test_harq_slot_reuse]": 400,
    f"{TOP}[test_harq_mismatch]": 400,
    f"{TOP}[test_harq_write_error]": 400,
    "unit/dec/test_dec.py::test_small[random_llr]": 500,
    "unit/dec/test_dec.py::test_small[codewords]": 500,
    "unit/dec/test_dec.py::test_small[iteration_limits]": 490,
    "unit/dec/test_dec.py::test_small[crc_mismatch]": 490,
    "unit/dec/test_dec.py::test_small[abort]": 490,
    "unit/dec/test_dec.py::test_small[abort_while_waiting]": 490,
    "unit/dec/test_dec.py::test_small[reset_in_block]": 480,
    "unit/dec/test_dec.py::test_small[rom_contention]": 480,
    "unit/dec/test_dec.py::test_small[lanes_above_zc]": 480,
}

# the first top-level test also builds the model that the others wait for
TOP_BUILD_COST = 1500


def cpu_seconds():
    own = os.times()
    return own.user + own.system + own.children_user + own.children_system


def pytest_configure(config):
    config.addinivalue_line("markers", "perf: long run, left out of make test and selected by BT_PERF=1 (make perf)")
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(CpuSummary(), "cpu_summary")


def top_order(names):
    """Top-level tests for the second simulator: the first builds the model alone, then longest first."""
    rest = sorted(names[1:], key=lambda name: -cost(f"{TOP}[{name}]"))
    return names[:1] + rest


def test_id(item):
    return item.nodeid.removeprefix("dv/")


def cost(name):
    return COST.get(name, 0)


def longest_first(items, workers):
    """Orders the tests for xdist, which hands each worker two at first and then one as each ends.

    The first two rounds are paired so that the longest test shares its worker with the
    shortest of the next round, as the first worker to finish would take it.
    """
    ranked = sorted(items, key=lambda item: -item[1])
    head = ranked[:2 * workers]
    pairs = len(head) // 2
    order = []
    for index in range(pairs):
        order += [head[index], head[len(head) - 1 - index]]
    order += head[pairs:len(head) - pairs]
    return order + ranked[2 * workers:]


def pytest_collection_modifyitems(config, items):
    perf = os.environ.get("BT_PERF") == "1"
    dropped = [item for item in items if (item.get_closest_marker("perf") is not None) != perf]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]

    # the model build goes to whichever top-level test starts first
    costs = [(item, cost(test_id(item))) for item in items]
    tops = [index for index, (item, _) in enumerate(costs) if test_id(item).startswith(TOP)]
    if tops:
        first = max(tops, key=lambda index: costs[index][1])
        costs[first] = (costs[first][0], costs[first][1] + TOP_BUILD_COST)
    workers = int(getattr(config, "workerinput", {}).get("workercount", 1))
    items[:] = [item for item, _ in longest_first(costs, workers)]


# CPU time of the worker and of the simulators it waited on, which a loaded machine leaves as it is
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_setup(item):
    item.stash[CPU_START] = cpu_seconds()
    yield


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if call.when == "teardown" and CPU_START in item.stash:
        report.user_properties.append(("cpu_seconds", round(cpu_seconds() - item.stash[CPU_START], 1)))


class CpuSummary:
    def __init__(self):
        self.seconds = {}
        self.started = time.monotonic()

    def pytest_runtest_logreport(self, report):
        if report.when == "teardown":
            for name, value in report.user_properties:
                if name == "cpu_seconds":
                    self.seconds[report.nodeid] = value

    def pytest_terminal_summary(self, terminalreporter):
        if not self.seconds:
            return
        total = sum(self.seconds.values())
        wall = time.monotonic() - self.started
        cores = len(os.sched_getaffinity(0))
        terminalreporter.section("cpu seconds")
        for nodeid, value in sorted(self.seconds.items(), key=lambda entry: -entry[1])[:CPU_SHOWN]:
            terminalreporter.write_line(f"{value:9.1f}  {nodeid}")
        load = ", ".join(f"{value:.1f}" for value in os.getloadavg())
        terminalreporter.write_line(
            f"{total:.0f} cpu seconds in {len(self.seconds)} tests, {total / cores:.0f} s over {cores} cores, "
            f"{wall:.0f} s wall, load average {load}")
