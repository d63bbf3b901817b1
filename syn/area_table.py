#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$", re.MULTILINE)


def structures(stat):
    """Cells of each module type, times its instances, largest first.

    Each module section gives its own cells and its instances of other modules, so a module
    that slang shares between instances is counted once per instance.
    """
    text = stat.read_text()
    sections = re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text, re.MULTILINE | re.DOTALL)
    if not sections:
        raise SystemExit(f"{stat}: no module statistics")
    modules = {name: body for name, body in sections if name != "design"}
    local = {}
    children = {}
    for name, body in modules.items():
        cells = CELLS.search(body)
        if cells is None:
            raise SystemExit(f"{stat}: no cell count for {name}")
        local[name] = int(cells.group(1))
        children[name] = [(int(count), child) for count, child in
                          re.findall(r"^\s+(\d+)\s+-\s+(\S+)$", body, re.MULTILINE)
                          if child in modules]
    used = {child for kids in children.values() for _, child in kids}
    tops = [name for name in modules if name not in used]
    if len(tops) != 1:
        raise SystemExit(f"{stat}: expected one top module, found {tops}")
    top = tops[0]
    instances = defaultdict(int)

    def walk(name, count):
        instances[name] += count
        for number, child in children[name]:
            walk(child, count * number)

    walk(top, 1)
    groups = defaultdict(lambda: [0, 0])
    for name, count in instances.items():
        if name == top:
            continue
        kind = name.split("$")[0]
        groups[kind][0] += local[name] * count
        groups[kind][1] += count
    groups[f"{top} own logic"] = [local[top], 1]
    total = sum(cells for cells, _ in groups.values())
    return total, sorted(groups.items(), key=lambda item: -item[1][0]), instances


def registers(netlist, instances):
    """Flops of each register in the netlist, times its module's instances, largest first."""
    if not netlist.is_file():
        raise SystemExit(f"{netlist}: missing")
    counts = defaultdict(int)
    for name, body in re.findall(r"^module \\?(\S+?)\s*\((.*?)^endmodule", netlist.read_text(),
                                 re.MULTILINE | re.DOTALL):
        count = instances.get(name, 1)
        for flop in re.findall(r"^\s*DFF\w+ \\?(\S+)", body, re.MULTILINE):
            counts[re.sub(r"\[\d+\]", "", flop.split("$")[0])] += count
    return sorted(counts.items(), key=lambda item: -item[1])


def main():
    if len(sys.argv) < 2:
        raise SystemExit("usage: area_table.py <synth_stat.txt>...")
    for stat in map(Path, sys.argv[1:]):
        total, ranked, instances = structures(stat)
        print(f"{stat.parent.parent.name} {total} cells")
        for kind, (cells, count) in ranked[:3]:
            print(f"  {kind} x{count} {cells} {100 * cells / total:.1f}%")
        netlist = Path(*["results" if part == "reports" else part
                         for part in stat.parent.parts]) / "1_2_yosys.v"
        for name, flops in registers(netlist, instances)[:3]:
            print(f"  register {name} {flops} flops")


if __name__ == "__main__":
    main()
