"""Build and run one cocotb test module on Verilator."""

import fcntl
import hashlib
import json
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parent.parent
# the mutation runner points this at a faulted copy of rtl/
RTL = Path(os.environ.get("TN_RTL_DIR", ROOT / "rtl"))
# simulation-only checker, bound into tn_fl by its own file
CELL_OWNER_CHECK = ROOT / "dv" / "check" / "tn_cell_owner_check.sv"


def file_list(name="tn_top.f"):
    """Sources of an .f list; its lines name files under rtl/."""
    lines = (RTL / name).read_text().split()
    return [RTL / Path(line).name for line in lines if not line.startswith("//")]


def _stamp(toplevel, sources, parameters, build_args):
    digest = hashlib.sha256()
    digest.update(json.dumps([toplevel, sorted(parameters.items()), build_args]).encode())
    for source in sources:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def run(toplevel, sources, test_module, build_name, parameters=None,
        testcase=None, extra_args=(), seed=1, test_dirs=(), test_name=None):
    """Compile with assertions on and fail unless every test passed.

    Tests that name the same build share one compiled model; a lock keeps
    parallel workers from building it twice, and each test runs in its own
    folder when it gives a test_name.
    """
    build_dir = Path(os.environ.get("TN_BUILD_DIR", ROOT / "build")) / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    parameters = parameters or {}
    if any(Path(source).name == "tn_fl.sv" for source in sources):
        sources = [*sources, CELL_OWNER_CHECK]
    build_args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
        "--x-assign", "unique",
        "--x-initial", "unique",
        *extra_args,
    ]
    runner = get_runner("verilator")
    stamp = _stamp(toplevel, sources, parameters, build_args)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = build_dir / "build.stamp"
        if not stamp_file.exists() or stamp_file.read_text() != stamp:
            stamp_file.unlink(missing_ok=True)
            runner.build(
                sources=[str(s) for s in sources],
                hdl_toplevel=toplevel,
                parameters=parameters,
                build_args=build_args,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
            )
            stamp_file.write_text(stamp)
    # the mutation runner narrows a unit test to the testcases that kill its mutant, also
    # when the test gives its own list
    if os.environ.get("TN_TESTCASE"):
        named = os.environ["TN_TESTCASE"].split(",")
        if testcase is not None:
            listed = [testcase] if isinstance(testcase, str) else list(testcase)
            named = [name for name in named if name in listed]
            if not named:
                raise RuntimeError(f"TN_TESTCASE names none of {listed}")
        testcase = named
    test_dir = build_dir / "runs" / test_name if test_name else build_dir
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join(
        [str(ROOT / "dv")] + [str(d) for d in test_dirs]
        + [os.environ.get("PYTHONPATH", "")])}
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=test_dir,
        seed=seed,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} tests failed"
