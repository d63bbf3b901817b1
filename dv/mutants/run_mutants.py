#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its test against it."""

import csv
import os
import queue
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import miter

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 900
EQY_TIME_LIMIT = 1800


READ = miter.READ

EQY_SCRIPT = """[options]
splitnets on

[gold]
{gold}
[gate]
{gate}
{match}{collect}{partition}{strategies}"""

STRATEGY_SAT = """[strategy sat]
use sat
depth 5
"""

# abc hashes the identical gold and gate cones together before pdr runs, so a partition the
# fault cannot reach is proved at once; the sat strategy takes minutes on the wide queue cones
STRATEGY_PDR = """[strategy pdr]
use sby
engine abc pdr
timeout 300
"""

# the ram wrappers stay black boxes, so their ports are compared and their contents are not
# the default-width box definitions are replaced by ones as wide as the widest instance,
# because hierarchy would otherwise cut every instance down to the default widths
RAMS = ("tn_ram_sp", "tn_ram_1r1w")

# registers left out of the matching, so that temporal induction can follow them from reset
UNMATCHED = {}

# ports that carry an unmatched register, kept inside the partitions that read them
BOUND = {}

# rows too slow with one partition per bit and sat alone get one partition per net and pdr
# first; the cut points stay those of the bit-wise run
MERGED = set()
MERGE_BITS = r"merge /(.*)\[0\]/ /\1\[\d+\]/"

# ram wrappers read as their flop model instead of boxed, for a row whose proof follows the
# contents
MODELED = {"120": ("tn_ram_1r1w",)}

# smallest specified size for a top whose default size makes the proof too slow
PARAMS = {
    "20": {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4},
    "65": {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4},
    "107": {"NUM_PORTS": 4, "NUM_CLASSES": 4},
    "118": {"NUM_PORTS": 4, "NUM_CLASSES": 4},
    "120": {"NUM_PORTS": 4, "NUM_CLASSES": 4},
    "114": {"NUM_PORTS": 4, "NUM_CELLS": 4096},
}


def apply(row, rtl):
    path = rtl / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # an edit above the line moved it; it still counts if exactly one line holds the text
        found = [k for k, text in enumerate(lines, start=1) if text.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number


def eqy_script(row, rtl):
    """Gold from rtl/, gate from the faulted copy, both elaborated from the unit's top module.

    Only ports and register outputs keep their names, so they are the only match points and
    a fault that changes an internal net without reaching a register or port is proved."""
    names = [Path(line).name for line in (ROOT / "rtl" / "tn_top.f").read_text().split()
             if not line.startswith("//") and Path(line).name != "tn_top.sv"]
    names_unmatched = UNMATCHED.get(row["id"], ())
    match = "".join(f"gold-nomatch {n}\ngate-nomatch {n}\n" for n in names_unmatched)
    boxes = " ".join(f"--blackboxed-module {m}" for m in RAMS)
    box_defs = " ".join(f"={m}" for m in RAMS)
    params = " ".join(f"-G {k}={v}" for k, v in PARAMS.get(row["id"], {}).items())
    gold, gate = (READ.format(boxes=boxes, box_defs=box_defs, params=params, top=row["test"],
                              files=" ".join(str(folder / n) for n in names))
                  for folder in (ROOT / "rtl", rtl))
    bound = "".join(f"bind {n}\n" for n in BOUND.get(row["id"], ()))
    merged = row["id"] in MERGED
    partition = f"[partition {row['test']}]\n{MERGE_BITS}\n\n" if merged else ""
    return EQY_SCRIPT.format(gold=gold, gate=gate,
                             match=f"[match {row['test']}]\n{match}\n" if match else "",
                             collect=f"[collect {row['test']}]\n{bound}\n" if bound else "",
                             partition=partition,
                             strategies=(STRATEGY_PDR + "\n" if merged else "") + STRATEGY_SAT)


# the gold side of a miter is read once per run, top and size and shared by its rows
GOLD = WORK / "gold"
gold_locks = {}
gold_locks_guard = threading.Lock()


def miter_gold(row, names, params, boxes, box_defs):
    key = re.sub(r"\W+", "_", f"{row['test']} {params} {box_defs}").strip("_")
    with gold_locks_guard:
        lock = gold_locks.setdefault(key, threading.Lock())
    with lock:
        folder = GOLD / key
        if not (folder / "done").exists():
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
            if miter.read_side("gold", row["test"], ROOT / "rtl", names, params, boxes, box_defs,
                               folder) is not None:
                return None
            (folder / "done").touch()
        return folder


# Each worker copies the RTL into a slot folder of its own and builds its models there. The
# models of one slot differ only in the faulted module, and since the generated C++ names its
# sources by path, ccache then compiles only that module's files again.
slots = None


def run_one(row):
    began = time.monotonic()
    slot = slots.get()
    try:
        row, outcome = run_row(row, WORK / f"slot{slot}")
    finally:
        slots.put(slot)
    return row, outcome, time.monotonic() - began


def run_row(row, slot):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    rtl = slot / "rtl"
    shutil.rmtree(rtl, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", rtl)
    line = apply(row, rtl)
    if line is None:
        return row, "line gone"
    moved = "" if line == int(row["line"]) else f" (now line {line})"
    # slang reads the faulted copy in half a second, against 20 s for a Verilator lint
    lint = subprocess.run(["slang", "-q", "-f", str(ROOT / "rtl" / "tn_top.f"), "--top", "tn_top"],
                          cwd=slot, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build" + moved
    if row["ci"] == "miter":
        names = [Path(line).name for line in (ROOT / "rtl" / "tn_top.f").read_text().split()
                 if not line.startswith("//") and Path(line).name != "tn_top.sv"]
        params = " ".join(f"-G {k}={v}" for k, v in PARAMS.get(row["id"], {}).items())
        rams = [m for m in RAMS if m not in MODELED.get(row["id"], ())]
        boxes = " ".join(f"--blackboxed-module {m}" for m in rams)
        box_defs = " ".join(f"={m}" for m in rams)
        gold = miter_gold(row, names, params, boxes, box_defs)
        if gold is None:
            return row, "miter not built" + moved
        outcome = miter.prove(row, gold, rtl, names, params, boxes, box_defs, work)
        return row, outcome + moved
    if row["ci"] == "eqy":
        # the mutant is claimed equivalent, so eqy must prove the faulted unit equal to rtl/
        script = work / "mutant.eqy"
        script.write_text(eqy_script(row, rtl))
        try:
            jobs = str(min(4, int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))))
            proof = subprocess.run(["eqy", "-f", "-j", jobs, "-d", str(work / "eqy"),
                                    str(script)], cwd=work, capture_output=True, text=True,
                                   timeout=EQY_TIME_LIMIT)
        except subprocess.TimeoutExpired:
            return row, "eqy timed out" + moved
        (work / "eqy.log").write_text(proof.stdout + proof.stderr)
        if proof.returncode == 0 and "Successfully proved designs equivalent" in proof.stdout:
            return row, "equivalent" + moved
        return row, "not proved equivalent" + moved
    # a test written node@testcase runs only the named cocotb testcases of the node
    node, _, cases = row["test"].partition("@")
    env = dict(os.environ, TN_RTL_DIR=str(rtl), TN_BUILD_DIR=str(slot / "build"),
               TN_TESTCASE=cases)
    try:
        test = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:xdist",
                               node], cwd=ROOT, env=env, capture_output=True,
                              text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "timed out" + moved
    (work / "pytest.log").write_text(test.stdout + test.stderr)
    # a kill needs a cocotb testcase that ran and failed, so a failed build or a misspelt
    # testcase name is reported as an error
    failed = set(re.findall(r"\*\* \S+?\.(\w+) +FAIL ", test.stdout))
    if test.returncode == 1 and failed and (not cases or failed & set(cases.split(","))):
        return row, "killed" + moved
    if test.returncode == 0:
        return row, "survived" + moved
    return row, f"test error {test.returncode}" + moved


# ci column: yes runs the named test, eqy and miter prove the row, waived and open rows are
# listed without a run, retired rows keep their ids
RUN = ("yes", "eqy", "miter")
LISTED = ("waived", "open", "retired")
PROVED = {"eqy": "eqy", "miter": "miter"}


def main():
    began = time.monotonic()
    with TABLE.open() as fh:
        rows = list(csv.DictReader((line for line in fh if not line.startswith("#")),
                                   delimiter="\t"))
    problems = []
    unknown = [r for r in rows if r["ci"] not in RUN + LISTED]
    for row in unknown:
        problems.append(f"{row['id']:>3} {row['unit']:<8} unknown ci value '{row['ci']}'")
    waived = [r for r in rows if r["ci"] == "waived"]
    if len(waived) > 2:
        problems.append(f"{len(waived)} mutants waived, at most two may be")
    for row in waived:
        if not row["note"].strip():
            problems.append(f"{row['id']:>3} {row['unit']:<8} waived without a reason")
        print(f"{row['id']:>3} {row['unit']:<8} waived: {row['note']}")
    # a survivor still without its killing test or proof is a known issue, listed on every run
    still_open = [r for r in rows if r["ci"] == "open"]
    for row in still_open:
        print(f"{row['id']:>3} {row['unit']:<8} open: {row['note']}")
    retired = [r for r in rows if r["ci"] == "retired"]
    live = [r for r in rows if r["ci"] in RUN]
    # ids on the command line run only those rows
    if len(sys.argv) > 1:
        named = set(sys.argv[1:])
        for name in sorted(named - {r["id"] for r in live}, key=lambda n: (len(n), n)):
            problems.append(f"row {name} is not a row that runs")
        live = [r for r in live if r["id"] in named]
    if not live:
        problems.append("no mutants enabled")
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))
    # the proofs are the longest jobs, so they start first
    order = sorted(live, key=lambda r: r["ci"] == "yes")
    # the gold sides of an earlier run may be of other RTL
    shutil.rmtree(GOLD, ignore_errors=True)
    global slots
    slots = queue.Queue()
    for slot in range(jobs):
        slots.put(slot)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = sorted(pool.map(run_one, order), key=lambda result: int(result[0]["id"]))

    counts = {"killed": 0, "eqy": 0, "miter": 0, "survived": 0, "error": 0}
    for row, outcome, seconds in results:
        print(f"{row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']:<5} {seconds:6.0f} s  "
              f"{outcome}")
        result = outcome.split(" (")[0]
        if result == "killed" and row["ci"] == "yes":
            counts["killed"] += 1
        elif result == "equivalent" and row["ci"] in PROVED:
            counts[PROVED[row["ci"]]] += 1
        elif result in ("survived", "not proved equivalent"):
            counts["survived"] += 1
        else:
            counts["error"] += 1
    for line in problems:
        print(line)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(rows)} rows: {len(results)} run, {counts['killed']} killed, "
          f"{counts['eqy']} proved by eqy, {counts['miter']} proved by the miter, "
          f"{len(waived)} waived, {len(retired)} retired, {len(still_open)} open, "
          f"{counts['survived']} survived, {counts['error']} error")
    print(f"{time.monotonic() - began:.0f} s wall, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s CPU, {jobs} jobs")
    bad = counts["survived"] + counts["error"] + len(still_open) + len(problems)
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
