import os
from pathlib import Path

HERE = Path(__file__).resolve().parent


def pytest_configure(config):
    config.addinivalue_line("markers", "perf: long top-level run, selected by BT_PERF=1 (make perf)")


def pytest_collection_modifyitems(config, items):
    perf = os.environ.get("BT_PERF") == "1"
    dropped = [item for item in items
               if item.path.is_relative_to(HERE) and (item.get_closest_marker("perf") is not None) != perf]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = [item for item in items if item not in dropped]
