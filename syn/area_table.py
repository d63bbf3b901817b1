#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

ROW = re.compile(r"^( +)(\d+)\s+\S+\s+(\S+)$")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$", re.MULTILINE)


def structures(stat):
    """Cells of each kept module type, summed over its instances, largest first."""
    text = stat.read_text()
    top = re.search(r"^=== (\S+) ===", text, re.MULTILINE)
    if top is None:
        raise SystemExit(f"{stat}: no module statistics")
    top = top.group(1)
    groups = defaultdict(lambda: [0, 0])
    if "=== design hierarchy ===" not in text:
        total = CELLS.search(text)
        if total is None:
            raise SystemExit(f"{stat}: no cell count")
        total = int(total.group(1))
    else:
        table = text.split("=== design hierarchy ===", 1)[1].split("Count including submodules")
        if len(table) < 3:
            raise SystemExit(f"{stat}: hierarchy table not found")
        rows = [ROW.match(line) for line in table[1].splitlines()]
        rows = [(int(row.group(2)), row.group(3).split("$")[0]) for row in rows if row]
        if not rows:
            raise SystemExit(f"{stat}: no cell counts")
        total, top = rows[0]
        for cells, kind in rows[1:]:
            groups[kind][0] += cells
            groups[kind][1] += 1
    own = total - sum(cells for cells, _ in groups.values())
    groups[f"{top} own logic"] = [own, 1]
    return total, sorted(groups.items(), key=lambda item: -item[1][0])


def registers(netlist):
    """Flops of each register in the netlist, largest first."""
    if not netlist.is_file():
        raise SystemExit(f"{netlist}: missing")
    counts = defaultdict(int)
    for name in re.findall(r"^\s*DFF\w+ \\?(\S+)", netlist.read_text(), re.MULTILINE):
        counts[re.sub(r"\[\d+\]", "", name.split("$")[0])] += 1
    return sorted(counts.items(), key=lambda item: -item[1])


def main():
    if len(sys.argv) < 2:
        raise SystemExit("usage: area_table.py <synth_stat.txt>...")
    for stat in map(Path, sys.argv[1:]):
        total, ranked = structures(stat)
        print(f"{stat.parent.parent.name} {total} cells")
        for kind, (cells, count) in ranked[:3]:
            print(f"  {kind} x{count} {cells} {100 * cells / total:.1f}%")
        netlist = Path(*["results" if part == "reports" else part
                         for part in stat.parent.parts]) / "1_2_yosys.v"
        for name, flops in registers(netlist)[:3]:
            print(f"  register {name} {flops} flops")


if __name__ == "__main__":
    main()
