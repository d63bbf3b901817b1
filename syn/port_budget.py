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
MARGIN = 300
UNITS = ["tn_ing", "tn_arb", "tn_fl", "tn_buf", "tn_adm", "tn_mcr", "tn_qm", "tn_sch", "tn_wd",
         "tn_egr", "tn_csr"]
SIZES = {"full": {"NUM_PORTS": 16, "NUM_CELLS": 32768, "NUM_CLASSES": 8, "NUM_GROUPS": 4096},
         "small": {"NUM_PORTS": 4, "NUM_CELLS": 4096, "NUM_CLASSES": 4, "NUM_GROUPS": 256}}
LINE = re.compile(r"^(?:(input) (\S+) required|(output) (\S+) arrival|(through) (\S+) (\S+)) "
                  r"(-?\d+|none)$")
TOP = "tn_top"


def top_netlist(work, size):
    """tn_top with every unit a black box and its own glue mapped to gates."""
    out = work / f"tn_top_nets_{size}.json"
    files = [ROOT / line for line in (ROOT / "rtl" / "tn_top.f").read_text().split()
             if not line.startswith("//")]
    params = " ".join(f"-G {key}={value}" for key, value in SIZES[size].items())
    boxes = " ".join(f"--blackboxed-module {unit}" for unit in UNITS)
    script = (f"read_slang --ignore-assertions --top tn_top {params} {boxes} "
              f"{' '.join(map(str, files))}; hierarchy -top tn_top; proc; flatten; "
              f"techmap; opt_clean; write_json {out}")
    subprocess.run(["yosys", "-q", "-p", script], check=True)
    return json.loads(out.read_text())["modules"]["tn_top"]


def unit_figures(path):
    """Arrival of each output bus, required time of each input bus, delays from input to output."""
    arrival, required, through = {}, {}, defaultdict(dict)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = LINE.match(line)
        if match is None:
            raise SystemExit(f"{path}:{number}: unparsed line: {line}")
        figure = None if match[8] == "none" else int(match[8])
        if match[1]:
            required[match[2]] = figure
        elif match[3]:
            arrival[match[4]] = figure
        else:
            through[match[6]][match[7]] = figure
    return arrival, required, through


def no_path(unit_figures, port, side):
    """True where the unit lists the port with no path and no path through it."""
    arrival, required, through = unit_figures
    listed = (arrival, required)[side]
    if port not in listed or listed[port] is not None:
        return False
    if side:
        return all(delay is None for delay in through.get(port, {}).values())
    return all(outputs.get(port) is None for outputs in through.values())


def connections(top):
    """Driver (instance, port) to sink (instance, port) pairs, traced through the glue gates.

    The ports of tn_top itself appear as instance tn_top.
    """
    drivers, sinks, glue, units = {}, defaultdict(list), defaultdict(list), {TOP: TOP}
    for name, port in top["ports"].items():
        for bit in port["bits"]:
            if isinstance(bit, int):
                if port["direction"] == "input":
                    drivers[bit] = (TOP, name)
                else:
                    sinks[bit].append((TOP, name))
    for name, cell in top["cells"].items():
        unit = cell["type"].split("$")[0].lstrip("\\")
        for port, bits in cell["connections"].items():
            output = cell.get("port_directions", {}).get(port) == "output"
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                if unit in UNITS:
                    units[name] = unit
                    if output:
                        drivers[bit] = (name, port)
                    else:
                        sinks[bit].append((name, port))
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
    return pairs, units


def propagate(pairs, units, figures):
    """Latest arrival at every output and required time at every input, through the units.

    An input of a unit adds its delay to every output it reaches, and an output passes on
    the earliest required time of the inputs it reaches, so the budgets of a path that runs
    through several units in one cycle add up.
    """
    fanin, fanout = defaultdict(set), defaultdict(set)
    for driver, sink in pairs:
        fanin[sink].add(driver)
        fanout[driver].add(sink)
    # the ports of tn_top keep the budgets of constraint.sdc
    arrival = {driver: IO_DELAY for driver, _ in pairs if driver[0] == TOP}
    required = {sink: PERIOD - IO_DELAY for _, sink in pairs if sink[0] == TOP}
    for _ in range(len(pairs) + 2):
        changed = False
        for inst, unit in units.items():
            if unit == TOP:
                continue
            out_arrival, in_required, through = figures[unit]
            inputs = {port for (name, port) in fanin if name == inst} | set(in_required)
            outputs = {port for (name, port) in fanout if name == inst} | set(out_arrival)
            for port in outputs:
                times = [out_arrival.get(port)]
                for source in inputs:
                    delay = through.get(source, {}).get(port)
                    known = [arrival[d] for d in fanin[(inst, source)] if d in arrival]
                    if delay is not None and known:
                        times.append(max(known) + delay)
                new = max((t for t in times if t is not None), default=None)
                if new is not None and arrival.get((inst, port)) != new:
                    arrival[(inst, port)], changed = new, True
            for port in inputs:
                times = [in_required.get(port)]
                for sink, delay in through.get(port, {}).items():
                    known = [required[s] for s in fanout[(inst, sink)] if s in required]
                    if delay is not None and known:
                        times.append(min(known) - delay)
                new = min((t for t in times if t is not None), default=None)
                if new is not None and required.get((inst, port)) != new:
                    required[(inst, port)], changed = new, True
        if not changed:
            return arrival, required
    raise SystemExit("the figures do not settle, a path loops through the units")


def main():
    work = Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build" / "synth"
    size = sys.argv[2] if len(sys.argv) > 2 else "full"
    figures, misses = {}, []
    for unit in UNITS:
        path = work / "reports" / "asap7" / unit / size / "unit_ports.txt"
        if path.is_file():
            figures[unit] = unit_figures(path)
        else:
            misses.append(f"no figures: {unit}, {path} missing")
            figures[unit] = ({}, {}, {})
    pairs, units = connections(top_netlist(work, size))
    figures[TOP] = ({}, {}, {})
    arrival, required = propagate(pairs, units, figures)

    rows, unpathed = [], []
    for driver, sink in sorted(pairs):
        if TOP in (driver[0], sink[0]):
            continue
        name = f"{driver[0]}.{driver[1]} -> {sink[0]}.{sink[1]}"
        late, due = arrival.get(driver), required.get(sink)
        # an end that its own unit reports as reaching no register or output has no budget
        if late is not None and due is None and no_path(figures[units[sink[0]]], sink[1], 1):
            unpathed.append(f"{name}: no path from the input inside {units[sink[0]]}")
            continue
        if due is not None and late is None and no_path(figures[units[driver[0]]], driver[1], 0):
            unpathed.append(f"{name}: no path to the output inside {units[driver[0]]}")
            continue
        if late is None or due is None:
            misses.append(f"no figure: {name}, arrival {'none' if late is None else late}, "
                          f"required {'none' if due is None else due}")
            continue
        rows.append((due - late, late, due, name))
        if due - late < MARGIN:
            misses.append(f"below the {MARGIN} ps margin: {name}, slack {due - late}, "
                          f"arrival {late}, required {due}")
    rows.sort()
    print(f"{'slack':>6} {'arrival':>7} {'required':>8}  driver -> receiver")
    for slack, late, due, name in rows:
        print(f"{slack:>6} {late:>7} {due:>8}  {name}")
    print(f"{len(rows)} connections timed, {len(unpathed)} with no path at one end, "
          f"{len(misses)} misses")
    for line in unpathed:
        print(line)
    for miss in misses:
        print(miss)
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
