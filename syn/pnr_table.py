#!/usr/bin/env python3
import re
import sys
from pathlib import Path

LAYOUT = {
    "cells": r"^cells (\d+)$",
    "area": r"^Design area ([\d.]+) um\^2",
    "utilization": r"^Design area [\d.]+ um\^2 ([\d.]+)% utilization",
    "setup": r"^setup WC \(ps\) (-?\d+)$",
    "hold": r"^hold BC \(ps\) (-?\d+)$",
    "drc": r"^drc (\d+)$",
}
WIRE = r"Total wire length = ([\d.]+) um"
COLUMNS = [("Partition", None), ("Cells", "cells"), ("Area (um^2)", "area"),
           ("Util (%)", "utilization"), ("Setup WC (ps)", "setup"), ("Hold BC (ps)", "hold"),
           ("DRC", "drc"), ("Wire (um)", "wire")]


def last_step(folder):
    """The step a run stopped in, from the flow's logs.

    A step that ended has a log closed by the flow's elapsed time line, one that was stopped
    has a .tmp.log or a log without that line.
    """
    logs = sorted(folder.glob("[0-9]_*.log"))
    if not logs:
        return "not started"
    last = logs[-1]
    step = last.name.split(".")[0]
    if last.name.endswith(".tmp.log") or "Elapsed time:" not in last.read_text():
        return f"stopped in {step}"
    return f"stopped after {step}"


def read(log_dir, partition):
    layout = log_dir / partition / "small" / "5_4_layout.log"
    route = log_dir / partition / "small" / "5_2_route.log"
    for path in (layout, route):
        if not path.is_file():
            return last_step(log_dir / partition / "small")
    text = layout.read_text()
    row = {}
    for key, pattern in LAYOUT.items():
        found = re.findall(pattern, text, re.MULTILINE)
        if len(found) != 1:
            raise SystemExit(f"{partition}: {key} found {len(found)} times in {layout.name}")
        row[key] = found[0]
    wire = re.findall(WIRE, route.read_text())
    if not wire:
        raise SystemExit(f"{partition}: no wire length in {route.name}")
    row["wire"] = wire[-1]
    return row


def main():
    log_dir = Path(sys.argv[1]) / "logs" / "asap7"
    partitions = sys.argv[2:]
    if not partitions:
        raise SystemExit("usage: pnr_table.py <work folder> <partition>...")
    found = {name: read(log_dir, name) for name in partitions}
    rows = [[name] + [row[key] for _, key in COLUMNS[1:]]
            for name, row in found.items() if isinstance(row, dict)]
    unfinished = [f"{name}: {row}" for name, row in found.items() if not isinstance(row, dict)]
    header = [title for title, _ in COLUMNS]
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = " ".join("=" * width for width in widths)
    print(rule)
    print(" ".join(title.ljust(width) for title, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print(" ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)
    if unfinished:
        raise SystemExit("not laid out:\n" + "\n".join(unfinished))


if __name__ == "__main__":
    main()
