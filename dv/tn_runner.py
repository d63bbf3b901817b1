"""Build and run one cocotb test module on Verilator."""

import fcntl
import hashlib
import json
import os
import re
import resource
import shutil
import string
import time
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parent.parent
# the mutation runner points this at a faulted copy of rtl/
RTL = Path(os.environ.get("TN_RTL_DIR", ROOT / "rtl"))
# simulation-only checker, bound into tn_fl by its own file
CELL_OWNER_CHECK = ROOT / "dv" / "check" / "tn_cell_owner_check.sv"

# make coverage sets TN_COVERAGE=1; toggles are counted on signals of at most 8 bits,
# which keeps the data buses out
COVERAGE = os.environ.get("TN_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
if os.environ.get("TN_COVERAGE_TOGGLE", "1") == "1":
    COVERAGE_ARGS += ["--coverage-toggle", "--coverage-max-width", "8"]
COVERAGE_DIR = ROOT / "build" / "coverage"


def file_list(name="tn_top.f"):
    """Sources of an .f list; its lines name files under rtl/."""
    lines = (RTL / name).read_text().split()
    return [RTL / Path(line).name for line in lines if not line.startswith("//")]


# A build whose sources contain a control file of this name gets VPI write access only
# to the signals that its control files list, and read access to the rest, in place of
# --public-flat-rw. Verilator evaluates the logic behind every writable signal again at
# each callback, which took most of the run time of the top-level models.
PUBLIC_CONTROL = "tn_public.vlt"


def _read_control(build_dir):
    """Write the read-only rules for every name of two or more characters.

    A public genvar turns its generate loop into a scope that cocotb can no longer index
    (g_port[0]), and the genvars are the only names of one letter.
    """
    first = string.ascii_letters + "_"
    rest = string.ascii_letters + string.digits + "_"
    rules = "".join(f'public_flat_rd -module "*" -var "{a}{b}*"\n' for a in first for b in rest)
    # renamed into place, because another worker may be reading it for its build
    path = build_dir / "read.vlt"
    scratch = build_dir / f"read.vlt.{os.getpid()}"
    scratch.write_text("`verilator_config\n" + rules)
    os.replace(scratch, path)
    return path


class _Verilator(Verilator):
    """Verilator runner whose make step takes extra variables."""

    make_args = ()
    public_flat_rw = True

    def _build_command(self):
        commands = super()._build_command()
        if not self.public_flat_rw:
            commands[0].remove("--public-flat-rw")
        commands[-1] += list(self.make_args)
        return commands


def _make_args():
    # the models spend their time in cocotb, not in the C++, and -O1 takes about 30% less
    # compile time than the default -Os at the same run time; -O0 doubles the run time
    args = [f"-j{min(4, len(os.sched_getaffinity(0)))}", "OPT_FAST=-O1"]
    if shutil.which("ccache"):
        os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        args.append("OBJCACHE=ccache")
    return args


def _cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def _log_time(build_root, build_name, step, cpu, wall):
    """Append the CPU and wall seconds of one build or run to times.tsv in the build folder."""
    node = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    with open(build_root / "times.tsv", "a") as log:
        fcntl.flock(log, fcntl.LOCK_EX)
        log.write(f"{node}\t{build_name}\t{step}\t{cpu:.1f}\t{wall:.1f}\n")


def coverage_data_dir():
    return Path(os.environ.get("TN_COVERAGE_DATA", COVERAGE_DIR / "data"))


def coverage_prefix(node):
    return re.sub(r"[^\w.-]+", "_", node).strip("_")[-120:] + "-"


def _coverage_file(build_name, test_module, testcase, test_name, seed):
    """Name a data file for this run and leave a marker, so that the report sees a lost run."""
    node = os.environ.get("PYTEST_CURRENT_TEST", "").split(" ")[0]
    digest = hashlib.sha256(json.dumps(
        [node, build_name, test_module, testcase, test_name, seed]).encode()).hexdigest()[:10]
    stem = coverage_prefix(node or build_name) + digest
    data_dir = coverage_data_dir()
    data_dir.mkdir(parents=True, exist_ok=True)
    (data_dir / f"{stem}.expect").touch()
    data = data_dir / f"{stem}.dat"
    data.unlink(missing_ok=True)
    return data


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
    build_root = Path(os.environ.get("TN_BUILD_DIR",
                                     COVERAGE_DIR / "models" if COVERAGE else ROOT / "build"))
    build_dir = build_root / build_name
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
        *(COVERAGE_ARGS if COVERAGE else []),
        *extra_args,
    ]
    runner = _Verilator()
    runner.make_args = _make_args()
    runner.public_flat_rw = not any(Path(source).name == PUBLIC_CONTROL for source in sources)
    if not runner.public_flat_rw:
        sources = [*sources, _read_control(build_dir)]
    # the job count and the cache do not change the model
    flags = [arg for arg in runner.make_args if not arg.startswith(("-j", "OBJCACHE="))]
    stamp = _stamp(toplevel, sources, parameters, build_args + flags)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = build_dir / "build.stamp"
        if not stamp_file.exists() or stamp_file.read_text() != stamp:
            stamp_file.unlink(missing_ok=True)
            began, cpu = time.monotonic(), _cpu_seconds()
            runner.build(
                sources=[str(s) for s in sources],
                hdl_toplevel=toplevel,
                parameters=parameters,
                build_args=build_args,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
            )
            _log_time(build_root, build_name, "build", _cpu_seconds() - cpu,
                      time.monotonic() - began)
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
    # the full-length runs of make measure keep their own folders and figures
    runs = "measure" if os.environ.get("TN_MEASURE") == "1" else "runs"
    test_dir = build_dir / runs / test_name if test_name else build_dir
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": os.pathsep.join(
        [str(ROOT / "dv")] + [str(d) for d in test_dirs]
        + [os.environ.get("PYTHONPATH", "")])}
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        data = _coverage_file(build_name, test_module, testcase, test_name, seed)
        plusargs.append(f"+verilator+coverage+file+{data}")
    began, cpu = time.monotonic(), _cpu_seconds()
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            extra_env=env,
            plusargs=plusargs,
        )
    finally:
        _log_time(build_root, build_name, "run", _cpu_seconds() - cpu, time.monotonic() - began)
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} tests failed"
