import os
import time

import pytest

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
    f"{TOP}[test_pack_ctrl]": 420,
    f"{TOP}[test_pack_abort_every_slot]": 300,
    f"{TOP}[test_pack_on_off]": 250,
    f"{TOP}[test_pack_slot_parameters]": 210,
    f"{TOP}[test_pack_harq_retransmissions]": 190,
    f"{TOP}[test_harq_fmt_change]": 40,
    f"{TOP}[test_harq_fmt_unaligned_ncb]": 30,
    f"{TOP}[test_harq_fmt_reset]": 25,
    f"{TOP}[test_harq_fmt_every_scale]": 25,
    f"{TOP}[test_harq_fmt_abort]": 25,
    f"{TOP}[test_harq_fmt_mixed_pack]": 25,
    f"{TOP}[test_harq_fmt_repetition]": 25,
    f"{TOP}[test_harq_fmt_read_error]": 20,
    f"{TOP}[test_harq_fmt_descriptor_errors]": 20,
    f"{TOP}[test_harq_fmt_footprint]": 20,
    "unit/dec/test_dec.py::test_small[random_llr]": 500,
    "unit/dec/test_dec.py::test_small[codewords]": 500,
    "unit/dec/test_dec.py::test_small[iteration_limits]": 490,
    "unit/dec/test_dec.py::test_small[crc_mismatch]": 490,
    "unit/dec/test_dec.py::test_small[abort]": 490,
    "unit/dec/test_dec.py::test_small[abort_while_waiting]": 490,
    "unit/dec/test_dec.py::test_small[reset_in_block]": 480,
    "unit/dec/test_dec.py::test_small[rom_contention]": 480,
    "unit/dec/test_dec.py::test_small[lanes_above_zc]": 480,
    "unit/harq/test_harq.py::test_harq": 450,
    "unit/dec/test_dpath.py::test_dpath[384]": 450,
    "unit/disp/test_disp.py::test_disp": 350,
    "unit/jobq/test_jobq.py::test_jobq[test_segmentation_sweep]": 290,
    "unit/rrec/test_rrec.py::test_rrec": 260,
    "unit/chk/test_chk.py::test_chk": 150,
    "unit/load/test_load.py::test_load": 110,
    "unit/enc_ldpc/test_enc_ldpc.py::test_enc_ldpc[test_every_lifting_size]": 200,
    "enc/test_enc_top.py::test_enc_round_trip[test_round_trip]": 60,
}

# Tests that share a model wait on its build, which the first of them to start runs. These are
# the builds' wall times, which the other tests of the group cannot start before.
BUILDS = {
    TOP: 600,
    "unit/chk/test_core.py::test_core": 200,
    "unit/dec/test_dec.py::test_small": 120,
    "unit/common/test_common.py::test_ram_tiled": 60,
    "unit/ingest/test_ingest.py::test_ingest": 60,
    "unit/jobq/test_jobq.py::test_jobq": 60,
    "enc/test_enc_top.py::test_enc_top": 200,
    "enc/test_enc_top.py::test_enc_round_trip": 600,
}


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


def node_name(item):
    return item.nodeid.removeprefix("dv/")


def cost(name):
    return COST.get(name, 0)


def group(name):
    return next((prefix for prefix in BUILDS if name.startswith(prefix)), None)


def schedule(names, workers):
    """Orders the tests for xdist by playing its hand-out forward with the table's times.

    xdist gives each worker two tests at the start and then one more each time a test ends,
    which runs after the one already queued there. Each pick takes the longest test that can
    start at that time, where a test that shares a model waits until the model is built.
    """
    pending = sorted(names, key=lambda name: -cost(name))
    ready = {}

    def length(name):
        key = group(name)
        return cost(name) + (BUILDS[key] if key and key not in ready else 0)

    def pick(start):
        """The test queued for a start at that time, and when it will end."""
        free = [name for name in pending if ready.get(group(name), 0) <= start]
        if not free:
            free = [min(pending, key=lambda name: ready[group(name)])]
        name = max(free, key=length)
        pending.remove(name)
        end = max(start, ready.get(group(name), 0)) + length(name)
        if group(name) and group(name) not in ready:
            ready[group(name)] = start + BUILDS[group(name)]
        return name, end

    first = [pick(0.0) for _ in range(min(workers, len(pending)))]
    second = {}
    for index in sorted(range(len(first)), key=lambda index: first[index][1]):
        if pending:
            second[index] = pick(first[index][1])
    order = []
    for index, entry in enumerate(first):
        order.append(entry[0])
        if index in second:
            order.append(second[index][0])

    # each worker: when its running test ends, the queued one starts and a new one is queued
    events = sorted((first[index][1], index, second[index][1]) for index in second)
    while pending and events:
        _, index, queued_end = events.pop(0)
        name, end = pick(queued_end)
        order.append(name)
        events.append((queued_end, index, end))
        events.sort()
    return order + pending


def pytest_collection_modifyitems(config, items):
    perf = os.environ.get("BT_PERF") == "1"
    dropped = [item for item in items if (item.get_closest_marker("perf") is not None) != perf]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]

    workers = int(getattr(config, "workerinput", {}).get("workercount", 1))
    by_name = {node_name(item): item for item in items}
    items[:] = [by_name[name] for name in schedule(list(by_name), workers)]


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
