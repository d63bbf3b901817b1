#!/usr/bin/env python3
"""Merge the coverage data of make coverage and print line, branch and toggle coverage per unit."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TARGET = 0.90
GATED = ("line", "branch")
METRICS = {"v_line": "line", "v_branch": "branch", "v_toggle": "toggle", "v_user": "cover"}
STATEMENT = re.compile(r"\b(always\w*|assign|initial|function|task)\b")
POINT = re.compile(r"C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)")


class ReportError(Exception):
    pass


def unit_of(name):
    return "_".join(Path(name).stem.split("_")[:2])


def product_files():
    lines = (ROOT / "rtl" / "tn_top.f").read_text().split()
    return {Path(line).name for line in lines if not line.startswith("//")}


def read_points(path, files, points):
    """Add the points of one data file to points, keyed without the instance path."""
    with open(path, encoding="utf-8", errors="surrogateescape") as data:
        header = data.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise ReportError(f"{path}: unknown header {header!r}")
        for number, line in enumerate(data, start=2):
            line = line.rstrip("\n")
            match = POINT.fullmatch(line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            missing = {"f", "l", "page"} - keys.keys()
            if missing:
                raise ReportError(f"{path}:{number}: point without {sorted(missing)}")
            source = Path(keys["f"])
            page = keys["page"].split("/")[0]
            if page not in METRICS:
                raise ReportError(f"{path}:{number}: unknown coverage page {keys['page']!r}")
            # cover points count wherever they are, the other points only in the product
            product = source.parent.name == "rtl" and source.name in files
            if page != "v_user" and not product:
                continue
            key = (source.name, METRICS[page], int(keys["l"]), keys.get("n", ""),
                   keys.get("o", ""))
            points[key] = points.get(key, 0) + int(match.group(2))


def read_exclusions(path):
    """Entries are 'file metric pattern', each below the comment that gives its reason."""
    entries = []
    reason = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text:
            reason = []
        elif text.startswith("#"):
            reason.append(text.lstrip("# "))
        else:
            fields = text.split(None, 2)
            if len(fields) != 3 or fields[1] not in METRICS.values():
                raise ReportError(f"{path.name}:{number}: expected 'file metric pattern'")
            if not reason:
                raise ReportError(f"{path.name}:{number}: exclusion without a reason above it")
            entries.append({"file": fields[0], "metric": fields[1], "pattern": fields[2],
                            "where": f"{path.name}:{number}", "used": 0})
    return entries


def read_known_misses(path):
    """Lines are 'unit metric reason'."""
    misses = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) != 3 or fields[1] not in GATED:
            raise ReportError(f"{path.name}:{number}: expected 'unit metric reason'")
        misses[(fields[0], fields[1])] = fields[2]
    return misses


def excluded(key, entries, sources):
    name, metric, line, _, comment = key
    for entry in entries:
        if entry["file"] != name or entry["metric"] != metric:
            continue
        if metric == "toggle":
            signal = comment.split(":")[0]
            hit = fnmatch.fnmatchcase(signal, entry["pattern"])
        else:
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            hit = text == entry["pattern"]
        if hit:
            entry["used"] += 1
            return True
    return False


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "coverage" / "data")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    args = parser.parse_args()

    files = product_files()
    sources = {name: (ROOT / "rtl" / name).read_text().splitlines() for name in files}
    entries = read_exclusions(HERE / "exclusions")
    misses = read_known_misses(HERE / "known_misses")

    # every simulation leaves a marker before it starts, so a run that wrote no data shows
    expected = sorted(args.data.glob("*.expect"))
    if not expected:
        raise ReportError(f"no coverage data under {args.data}")
    absent = [marker.stem for marker in expected if not marker.with_suffix(".dat").exists()]
    if absent:
        raise ReportError(f"{len(absent)} runs wrote no coverage data, first {absent[0]}")
    data_files = [marker.with_suffix(".dat") for marker in expected]

    points = {}
    for path in data_files:
        read_points(path, files, points)

    counts = defaultdict(lambda: [0, 0])
    covers = {key: count for key, count in points.items() if key[1] == "cover"}
    for key, count in points.items():
        if key[1] == "cover":
            continue
        if excluded(key, entries, sources):
            continue
        total = counts[(unit_of(key[0]), key[1])]
        total[0] += count > 0
        total[1] += 1

    # a run with COVERAGE_TOGGLE=0 has no toggle points, so its toggle exclusions stay unused
    toggles = any(key[1] == "toggle" for key in points)
    stale = [entry["where"] for entry in entries
             if not entry["used"] and (toggles or entry["metric"] != "toggle")]
    if stale:
        raise ReportError(f"exclusions that match no point: {', '.join(stale)}")

    # a unit without points is lost data, unless its files hold declarations only
    units = sorted({unit_of(name) for name in files})
    code = {unit_of(name) for name in files
            if any(STATEMENT.search(line) for line in sources[name])}
    silent = [unit for unit in units if not any(counts[(unit, m)][1] for m in GATED)]
    lost = [unit for unit in silent if unit in code]
    if lost:
        raise ReportError(f"no line or branch points for {', '.join(lost)}")

    rows = []
    failed = []
    for unit in units:
        row = [unit]
        notes = []
        for metric in ("line", "branch", "toggle"):
            hit, total = counts[(unit, metric)]
            if metric == "toggle" and not toggles:
                row += ["not collected", "-"]
                continue
            row.append(f"{hit}/{total}")
            row.append(percent(hit, total))
            if metric not in GATED or not total:
                continue
            below = hit < TARGET * total
            if below and (unit, metric) in misses:
                notes.append(f"{metric} known miss")
            elif below:
                notes.append(f"{metric} MISS")
                failed.append(f"{unit} {metric}")
            elif (unit, metric) in misses:
                notes.append(f"{metric} met, listed as a miss")
        if unit in silent:
            notes.append("declarations only")
        row.append(", ".join(notes) or "ok")
        rows.append(row)

    head = ["unit", "lines", "%", "branches", "%", "toggles", "%", "result"]
    table = [head, ["---"] * len(head), *rows]
    text = "\n".join("| " + " | ".join(row) + " |" for row in table) + "\n"
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "report.md").write_text(text)
    print(text, end="")
    hit = sum(count > 0 for count in covers.values())
    if covers:
        print(f"cover statements of the RTL: {hit} of {len(covers)} hit")
    else:
        print("cover statements of the RTL: none")
    for key in sorted(key for key, count in covers.items() if not count):
        print(f"  never hit: {key[0]}:{key[2]} {key[4]}")
    print(f"{len(data_files)} runs, {len(points)} points, {len(entries)} exclusions")

    # merged data and annotated sources for finding the missed points
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    for unit, metric in misses:
        if unit not in units:
            raise ReportError(f"known_misses names {unit}, which is not a unit")
    if failed:
        print(f"below {TARGET:.0%} and not listed in known_misses: {', '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"coverage report failed: {error}")
        sys.exit(1)
