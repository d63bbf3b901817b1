import inspect
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_pycollect_makeitem(collector, name, obj):
    """Leave cocotb coroutine tests to the simulator; pytest runs only plain functions."""
    if inspect.iscoroutinefunction(obj) or type(obj).__module__.startswith("cocotb"):
        return []
    return None


def pytest_collection_modifyitems(config, items):
    """Start the runs at 16 ports first, so that the short unit tests fill the cores at the end."""
    items.sort(key=lambda item: not ("full" in item.nodeid or item.get_closest_marker("slow")))
