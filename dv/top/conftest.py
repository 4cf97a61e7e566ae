import os
from pathlib import Path

HERE = Path(__file__).resolve().parent

# top-level tests that run longest, started first so that the short ones fill the tail
LONGEST_FIRST = [
    "test_random_jobs",
    "test_rings_interleaved",
    "test_errors",
    "test_abort_stages",
    "test_harq_retx_behind_writeback",
    "test_harq_slot_reuse",
    "test_harq_mismatch",
    "test_harq_write_error",
]


def pytest_configure(config):
    config.addinivalue_line("markers", "perf: long top-level run, selected by BT_PERF=1 (make perf)")


def rank(item):
    name = item.callspec.id if hasattr(item, "callspec") else item.name
    return LONGEST_FIRST.index(name) if name in LONGEST_FIRST else len(LONGEST_FIRST)


def pytest_collection_modifyitems(config, items):
    perf = os.environ.get("BT_PERF") == "1"
    dropped = [item for item in items
               if item.path.is_relative_to(HERE) and (item.get_closest_marker("perf") is not None) != perf]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]

    # The first top-level test builds the shared model while the unit benches take the other
    # workers, and the rest of the top level queues behind them, so no worker waits on the build.
    top = sorted((item for item in items if item.path.is_relative_to(HERE)), key=rank)
    if top:
        others = [item for item in items if not item.path.is_relative_to(HERE)]
        items[:] = top[:1] + others + top[1:]
