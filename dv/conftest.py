import inspect
import os
import re
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_pycollect_makeitem(collector, name, obj):
    """Leave cocotb coroutine tests to the simulator; pytest runs only plain functions."""
    if inspect.iscoroutinefunction(obj) or type(obj).__module__.startswith("cocotb"):
        return []
    return None


# the longest single runs of make check's coverage run, longest first, which start first so
# that none of them is left running alone at the end
LONGEST = ("test_flush.py::test_flush_isolation[full]",
           "test_admission.py::test_admission_full[test_hot_spot_incast]",
           "test_corners.py::test_corner_cases[full]",
           "test_shaping.py::test_shaping[port_shaper_dwrr]",
           "test_egress_gap.py::test_egress_gap[synchronized_release-full]",
           "test_overload.py::test_lossy_overload[full]",
           "test_flush_release.py::test_flush_release[full]",
           "test_profiles.py::test_default_alpha_incast[full]",
           "test_shaping.py::test_shaping[shapers_together]",
           "test_admission.py::test_admission_small[test_exact_admission]",
           "test_contention.py::test_xoff_contention[full]",
           "test_shaping.py::test_dwrr_line_rate")


# 16-port runs (test_full, test_x[full], test_x[case-full]) and the largest unit builds, but
# not test_pending_full.py or test_x[mcast_pending_full], which run at 4 ports
FULL_SIZE = re.compile(r"_full(\[|$)|[\[-]full[\]-]|\[large|[\[-]32768")


def pytest_collection_modifyitems(config, items):
    """Start the 16-port runs and the largest unit builds first, the longest of them at the
    head, so that the short unit tests fill the cores at the end."""
    def rank(item):
        for index, name in enumerate(LONGEST):
            if item.nodeid.endswith(name):
                return index
        if FULL_SIZE.search(item.nodeid) or item.get_closest_marker("slow"):
            return len(LONGEST)
        return len(LONGEST) + 1

    items.sort(key=rank)


@pytest.fixture(autouse=True)
def run_length(request, monkeypatch):
    """Give the simulator of a make measure run TN_MEASURE=1, which selects the full length
    of a test that make test runs shortened."""
    if request.node.get_closest_marker("measure"):
        monkeypatch.setenv("TN_MEASURE", "1")
    else:
        monkeypatch.delenv("TN_MEASURE", raising=False)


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
