import inspect
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_pycollect_makeitem(collector, name, obj):
    """Leave cocotb coroutine tests to the simulator; pytest runs only plain functions."""
    if inspect.iscoroutinefunction(obj) or type(obj).__module__.startswith("cocotb"):
        return []
    return None


def pytest_collection_modifyitems(config, items):
    """Start the runs at 16 ports first, so that the short unit tests fill the cores at the end."""
    items.sort(key=lambda item: not ("full" in item.nodeid or item.get_closest_marker("slow")))


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    """Forget the coverage markers of an expected failure whose simulator wrote no data."""
    outcome = yield
    report = outcome.get_result()
    if report.when != "call" or not hasattr(report, "wasxfail"):
        return
    if os.environ.get("TN_COVERAGE") != "1":
        return
    import tn_runner

    for marker in tn_runner.coverage_data_dir().glob(tn_runner.coverage_prefix(item.nodeid) + "*"):
        if marker.suffix == ".expect" and not marker.with_suffix(".dat").exists():
            marker.unlink()
