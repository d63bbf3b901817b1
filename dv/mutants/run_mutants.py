#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its test against it."""

import csv
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 900


def apply(row, rtl):
    path = rtl / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)
    if not apply(row, rtl):
        return row, "line gone"
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", str(ROOT / "rtl" / "tn_top.f"), "--top-module", "tn_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "does not build"
    if row["ci"] == "eqy":
        # the mutant is claimed equivalent: the named eqy script must prove it on the faulted copy
        eqy_dir = work / "eqy"
        env = dict(os.environ, TN_RTL_DIR=str(rtl))
        try:
            proof = subprocess.run(["eqy", "-f", "-d", str(eqy_dir), str(ROOT / row["test"])],
                                   cwd=ROOT, env=env, capture_output=True, text=True,
                                   timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            return row, "eqy timed out"
        (work / "eqy.log").write_text(proof.stdout + proof.stderr)
        return row, "equivalent" if proof.returncode == 0 else "not proved equivalent"
    env = dict(os.environ, TN_RTL_DIR=str(rtl), TN_BUILD_DIR=str(work / "build"))
    try:
        test = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:xdist",
                               row["test"]], cwd=ROOT, env=env, capture_output=True,
                              text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "timed out"
    (work / "pytest.log").write_text(test.stdout + test.stderr)
    if test.returncode == 1:
        return row, "killed"
    if test.returncode == 0:
        return row, "survived"
    return row, f"test error {test.returncode}"


def main():
    with TABLE.open() as fh:
        rows = list(csv.DictReader(fh, delimiter="\t"))
    waived = [r for r in rows if r["ci"] == "waived"]
    if len(waived) > 2:
        print(f"{len(waived)} mutants waived, at most two may be")
        return 1
    for row in waived:
        print(f"{row['id']:>3} {row['unit']:<8} waived: {row['note']}")
    rows = [r for r in rows if r["ci"] in ("yes", "eqy")]
    if not rows:
        print("no mutants enabled")
        return 1
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_one, rows))
    bad = 0
    for row, outcome in results:
        print(f"{row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']:<5} {outcome}")
        if outcome not in ("killed", "equivalent"):
            bad += 1
    print(f"{len(results) - bad} of {len(results)} mutants killed or proved equivalent")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
