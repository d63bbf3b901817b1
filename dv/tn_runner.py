"""Build and run one cocotb test module on Verilator."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parent.parent
# the mutation runner points this at a faulted copy of rtl/
RTL = Path(os.environ.get("TN_RTL_DIR", ROOT / "rtl"))


def file_list(name="tn_top.f"):
    """Sources of an .f list; its lines name files under rtl/."""
    lines = (RTL / name).read_text().split()
    return [RTL / Path(line).name for line in lines if not line.startswith("//")]


def run(toplevel, sources, test_module, build_name, parameters=None,
        testcase=None, extra_args=(), seed=1, test_dirs=()):
    """Compile with assertions on and fail unless every test passed."""
    build_dir = Path(os.environ.get("TN_BUILD_DIR", ROOT / "build")) / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=[
            "--assert",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
            "-O2",
            "--x-assign", "unique",
            "--x-initial", "unique",
            *extra_args,
        ],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    env = {"PYTHONPATH": os.pathsep.join(
        [str(ROOT / "dv")] + [str(d) for d in test_dirs]
        + [os.environ.get("PYTHONPATH", "")])}
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} tests failed"
