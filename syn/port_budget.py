#!/usr/bin/env python3
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PERIOD = 2353
IO_DELAY = round(PERIOD * 0.20)
UNITS = ["tn_ing", "tn_arb", "tn_fl", "tn_buf", "tn_adm", "tn_mcr", "tn_qm", "tn_sch", "tn_wd",
         "tn_egr", "tn_csr"]
FULL = {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8, "NUM_GROUPS": 4096}


def top_netlist(work):
    """tn_top with every unit a black box and its own glue mapped to gates."""
    out = work / "tn_top_nets.json"
    files = [ROOT / line for line in (ROOT / "rtl" / "tn_top.f").read_text().split()
             if not line.startswith("//")]
    params = " ".join(f"-G {key}={value}" for key, value in FULL.items())
    boxes = " ".join(f"--blackboxed-module {unit}" for unit in UNITS)
    script = (f"read_slang --ignore-assertions --top tn_top {params} {boxes} "
              f"{' '.join(map(str, files))}; hierarchy -top tn_top; proc; flatten; "
              f"techmap; opt_clean; write_json {out}")
    subprocess.run(["yosys", "-q", "-p", script], check=True)
    return json.loads(out.read_text())["modules"]["tn_top"]


def port_slacks(work, unit):
    path = work / "reports" / "asap7" / unit / "full" / "unit_ports.txt"
    if not path.is_file():
        return None
    slacks = {}
    for line in path.read_text().splitlines():
        name, direction, slack = line.split()
        slacks[name] = int(slack)
    return slacks


def connections(top):
    """(driver unit, port) to (sink unit, port) pairs, traced through the glue gates."""
    drivers, sinks, glue = {}, defaultdict(list), defaultdict(list)
    for name, cell in top["cells"].items():
        unit = cell["type"].split("$")[0].lstrip("\\")
        for port, bits in cell["connections"].items():
            output = cell.get("port_directions", {}).get(port) == "output"
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if unit in UNITS:
                    if output:
                        drivers[bit] = (name, unit, port)
                    else:
                        sinks[bit].append((name, unit, port))
                elif output:
                    glue[name].append(bit)
                else:
                    glue[("in", bit)].append(name)
    pairs = set()
    for bit, driver in drivers.items():
        seen, frontier = set(), [bit]
        while frontier:
            net = frontier.pop()
            if net in seen:
                continue
            seen.add(net)
            for sink in sinks.get(net, []):
                pairs.add((driver, sink))
            for gate in glue.get(("in", net), []):
                frontier.extend(glue[gate])
    return pairs


def main():
    work = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "synth"
    top = top_netlist(work)
    slacks = {unit: port_slacks(work, unit) for unit in UNITS}
    missing = sorted(unit for unit, table in slacks.items() if table is None)
    rows, unchecked, untimed = [], set(), []
    for (d_inst, d_unit, d_port), (s_inst, s_unit, s_port) in connections(top):
        if slacks[d_unit] is None or slacks[s_unit] is None:
            unchecked.add((d_inst, d_port, s_inst, s_port))
            continue
        out_slack = slacks[d_unit].get(d_port)
        in_slack = slacks[s_unit].get(s_port)
        # a port with no timed path, such as one that enters a black box or is
        # driven by a constant, leaves its connection unchecked
        if out_slack is None or in_slack is None:
            untimed.append(f"{d_inst}.{d_port} -> {s_inst}.{s_port}")
            continue
        # the driver's output arrives at PERIOD - IO_DELAY - out_slack, the receiver
        # meets timing for an arrival up to IO_DELAY + in_slack
        slack = in_slack + out_slack - (PERIOD - 2 * IO_DELAY)
        rows.append((slack, f"{d_inst}.{d_port}", f"{s_inst}.{s_port}",
                     PERIOD - IO_DELAY - out_slack, IO_DELAY + in_slack))
    rows.sort()
    print(f"{'slack':>6} {'arrival':>7} {'required':>8}  driver -> receiver")
    for slack, driver, sink, arrival, required in rows:
        print(f"{slack:>6} {arrival:>7} {required:>8}  {driver} -> {sink}")
    print(f"checked {len(rows)} connections, {len([r for r in rows if r[0] < 0])} failing")
    for connection in sorted(untimed):
        print(f"not timed: {connection}, a port without a timed path in its unit")
    if missing:
        print(f"not checked: {len(unchecked)} connections of {', '.join(missing)}, "
              "whose unit timing did not finish")
        sys.exit(1)
    if untimed or (rows and rows[0][0] < 0):
        sys.exit(1)


if __name__ == "__main__":
    main()
