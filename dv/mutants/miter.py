"""Equivalence of a faulted unit with rtl/ by a miter of both copies, proved with sby."""

import json
import re
import shutil
import subprocess
from pathlib import Path

TIME_LIMIT = 1800

# one copy read and flattened with its registers and ram outputs named, as eqy reads it
READ = """read_slang --ignore-assertions {boxes} {params} --top {top} {files}
delete {box_defs}
hierarchy -generate tn_ram_* o:o_rdata i:*
hierarchy -top {top}
proc
flatten
opt_expr -keepdc
opt_clean
opt -noff -keepdc
memory_map
opt_clean
rename -hide w:* x:* %d t:$*dff* %x:+[Q] %d t:tn_ram_* %x:+[o_rdata] %d
"""

MITER_READ = READ + """setundef -undriven -zero
splitnets -driver
select -write {side}_1r1w.txt t:tn_ram_1r1w
expose -evert-dff
expose -evert t:tn_ram_*
hierarchy -top {top}
opt_clean
select -assert-none t:$*dff* t:$ff t:$*dlatch* t:$mem*
rename {top} {side}
write_rtlil {side}.il
write_json {side}.json
"""

# Each copy is flattened with every register turned into an input (its value) and an output
# (its next value), and every ram wrapper into outputs (its inputs) and an input (its read
# data). The miter gives both copies the same inputs and read data and checks that outputs,
# ram inputs and registers agree. Undriven and x bits are tied to zero in both copies alike,
# so a don't-care cannot differ between them.
#
# Without a relation both copies share one register set and the next values are compared,
# which is a combinational proof over every state. A row with a relation keeps a register set
# per copy, starts both from one arbitrary state with reset asserted, and proves by induction
# that the registers agree, those named in the relation only as far as the relation says.
# Nothing is compared in that first cycle, because its outputs come from registers that reset
# has not yet set.
#
# The write address, mask and data of a tn_ram_1r1w are compared only while its write enable
# is asserted, because the wrapper does not look at them otherwise. tn_ram_sp takes its write
# data a cycle after the request, so its inputs are always compared.
RELATIONS = {
    # live_r counts only while valid_r is set, and every write that sets valid_r sets live_r
    "59": {"live_r": "((gold_live_r ^ gate_live_r) & gold_valid_r) == 0"},
    # held_r is rebuilt from the queue counts, and a room of PEND_DEPTH or PEND_DEPTH + 1
    # lets both pushes through alike
    "73": {"held_r": "gold_held_r == gate_held_r || (gold_held_r == 0 && &gate_held_r)"},
    # an odd tail never has a held entry, so its mask changes only while the write is off
    "5": {"hold_valid_r": "gold_hold_valid_r == gate_hold_valid_r"
                          " && !(gold_hold_valid_r && gold_tail_r[0])"},
    # packet ids are only compared with each other, so the faulted copy holds every id negated
    "11": {
        "fill_id_r": "gold_fill_id_r + gate_fill_id_r == 2'd0",
        "doom_id_r": "gold_doom_id_r + gate_doom_id_r == 2'd0",
        "slot_info_r[1:0]": "gold_slot_info_r_1_0_ + gate_slot_info_r_1_0_ == 2'd0",
        "slot_info_r[45:44]": "gold_slot_info_r_45_44_ + gate_slot_info_r_45_44_ == 2'd0",
        "slot_info_r[89:88]": "gold_slot_info_r_89_88_ + gate_slot_info_r_89_88_ == 2'd0",
    },
    # bank_room_r is read only together with init_done_r, which is low in the cycle after reset
    "20": {"bank_room_r": "gold_bank_room_r == gate_bank_room_r || !gold_u_free_init_done_r"},
    # the class of a port's charge is read only while the port's charge bit is set, here at 4
    # ports and 4 classes
    "107": {f"p_class_r[{2 * p + 1}:{2 * p}]":
            f"!gold_p_charge_r[{p}] || gold_p_class_r_{2 * p + 1}_{2 * p}_"
            f" == gate_p_class_r_{2 * p + 1}_{2 * p}_" for p in range(4)},
    # an uncharged port has no class, minimum bit or bytes, so charging it changes no bucket,
    # here at 4 ports and 4 classes; the sweep ring stays one-hot, so a swept port's bytes
    # are never merged with another's
    "118": {"p_charge_r": "(gold_u_bucket_sweep_r & (gold_u_bucket_sweep_r - 4'd1)) == 0"
            " && gold_u_bucket_sweep_r != 0 && " + " && ".join(
                f"(gold_p_charge_r[{p}] == gate_p_charge_r[{p}]"
                f" || (gold_p_bytes_r_{15 * p + 14}_{15 * p}_ == 0 && !gold_p_min_r[{p}]"
                f" && gold_p_class_r_{2 * p + 1}_{2 * p}_ == 0))" for p in range(4))},
    # a timer written in a storm is read only after the leave has set broken_r, which restarts
    # the count, so it may differ while its queue is in a storm or broken, here at 16 queues
    # with the entry RAM read as flops; the read register holds the entry of visit_r
    "120": {
        **{f"u_entry.mem[{q}]":
           f"gold_u_entry_mem_{q}_[36:16] == gate_u_entry_mem_{q}_[36:16]"
           f" && (gold_u_entry_mem_{q}_[15:0] == gate_u_entry_mem_{q}_[15:0]"
           f" || gold_broken_r[{q}] || gold_drop_r[{q}] || gold_fwd_r[{q}])" for q in range(16)},
        "u_entry.g_flops.mem_rdata":
            "gold_u_entry_g_flops_mem_rdata[36:16] == gate_u_entry_g_flops_mem_rdata[36:16]"
            " && (gold_u_entry_g_flops_mem_rdata[15:0] == gate_u_entry_g_flops_mem_rdata[15:0]"
            " || gold_broken_r[gold_visit_r] || gold_drop_r[gold_visit_r]"
            " || gold_fwd_r[gold_visit_r])",
    },
}

RAM_GUARDS = {"i_waddr": "i_we", "i_wmask": "i_we", "i_wdata": "i_we"}

SBY = """[options]
mode prove
depth {depth}
timeout {timeout}

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal -sv miter.sv
read_rtlil gold.il
read_rtlil gate.il
prep -flatten -top miter

[files]
miter.sv
gold.il
gate.il
"""


def ident(name):
    return re.sub(r"\W", "_", name)


def ports(path, side):
    module = json.loads(path.read_text())["modules"][side]
    return {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}


def guards(outputs, rams):
    """The enable that must be asserted for each tn_ram_1r1w input to be compared."""
    out = {}
    for name in outputs:
        instance, _, pin = name.rpartition(".")
        if instance in rams and pin in RAM_GUARDS:
            out[name] = f"{instance}.{RAM_GUARDS[pin]}"
    return out


def miter_text(gold, gate, relation, rams=()):
    if gold != gate:
        raise ValueError(f"ports differ: {sorted(set(gold.items()) ^ set(gate.items()))}")
    if len({ident(name) for name in gold}) != len(gold):
        raise ValueError("two ports map to one name")
    shared = not relation
    states = sorted(n[:-2] for n, (d, _) in gold.items() if d == "input" and n.endswith(".q"))
    for name, (direction, _) in gold.items():
        if direction == "output" and name.endswith(".d") and name[:-2] not in states:
            raise ValueError(f"next value {name} without a register")
        if name.endswith((".e", ".r", ".s", ".ad", ".en")):
            raise ValueError(f"register port {name} not handled")
    if set(relation) - set(states):
        raise ValueError(f"relation names unknown registers {sorted(set(relation) - set(states))}")
    inputs = [n for n, (d, _) in gold.items() if d == "input" and not n.endswith(".q")
              and n != "i_clk"]
    outputs = [n for n, (d, _) in gold.items() if d == "output" and not n.endswith((".d", ".c"))]

    lines = ["module miter (input i_clk);"]
    for name in inputs:
        lines.append(f"  wire [{gold[name][1] - 1}:0] in_{ident(name)} = $anyseq;")
    for name in states:
        width = gold[name + ".q"][1]
        copies = [""] if shared else ["gold_", "gate_"]
        for prefix in copies:
            lines.append(f"  reg [{width - 1}:0] {prefix}{ident(name)};")
        for prefix in ("gold_", "gate_"):
            lines.append(f"  wire [{width - 1}:0] {prefix}{ident(name)}_d;")
    for name in outputs:
        for prefix in ("gold_", "gate_"):
            lines.append(f"  wire [{gold[name][1] - 1}:0] {prefix}out_{ident(name)};")

    for side in ("gold", "gate"):
        prefix = f"{side}_"
        pins = [".i_clk (i_clk)"]
        pins += [f".\\{n} (in_{ident(n)})" for n in inputs]
        pins += [f".\\{n}.q ({'' if shared else prefix}{ident(n)})" for n in states]
        pins += [f".\\{n}.d ({prefix}{ident(n)}_d)" for n in states]
        pins += [f".\\{n} ({prefix}out_{ident(n)})" for n in outputs]
        lines.append(f"  {side} u_{side} (")
        lines.append(",\n".join(f"      {pin}" for pin in pins))
        lines.append("  );")

    lines.append("  always @(posedge i_clk) begin")
    for name in states:
        if shared:
            lines.append(f"    {ident(name)} <= gold_{ident(name)}_d;")
        else:
            lines.append(f"    gold_{ident(name)} <= gold_{ident(name)}_d;")
            lines.append(f"    gate_{ident(name)} <= gate_{ident(name)}_d;")
    lines.append("  end")

    enables = guards(outputs, rams)
    lines.append("  always @* begin")
    if not shared:
        lines.append("    if ($initstate) begin")
        if "i_rst_n" in inputs:
            lines.append("      assume (!in_i_rst_n);")
        for name in states:
            lines.append(f"      assume (gold_{ident(name)} == gate_{ident(name)});")
        lines.append("    end else begin")
    for name in outputs:
        same = f"gold_out_{ident(name)} == gate_out_{ident(name)}"
        if name in enables:
            same = f"!gold_out_{ident(enables[name])} || {same}"
        lines.append(f"    assert ({same});")
    for name in states:
        if shared:
            lines.append(f"    assert (gold_{ident(name)}_d == gate_{ident(name)}_d);")
        elif name in relation:
            lines.append(f"    assert ({relation[name]});")
        else:
            lines.append(f"    assert (gold_{ident(name)} == gate_{ident(name)});")
    if not shared:
        lines.append("    end")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def read_side(side, top, folder, files, params, boxes, box_defs, work):
    """Write side.il, side.json and side_1r1w.txt of the copy in folder, or give the failure."""
    script = work / f"{side}.ys"
    script.write_text(MITER_READ.format(boxes=boxes, box_defs=box_defs, params=params, top=top,
                                        files=" ".join(str(folder / n) for n in files),
                                        side=side))
    try:
        result = subprocess.run(["yosys", "-q", "-l", f"{side}.log", str(script)], cwd=work,
                                capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "miter timed out"
    if result.returncode != 0:
        return "miter not built"
    return None


def prove(row, gold, gate, files, params, boxes, box_defs, work):
    """Prove the copy in the folder gate equal to rtl/, read once into the folder gold."""
    for name in ("gold.il", "gold.json", "gold_1r1w.txt"):
        shutil.copy(gold / name, work / name)
    failure = read_side("gate", row["test"], gate, files, params, boxes, box_defs, work)
    if failure:
        return failure
    relation = RELATIONS.get(row["id"], {})
    rams = {line.split("/", 1)[1] for line in (work / "gold_1r1w.txt").read_text().split()}
    try:
        text = miter_text(ports(work / "gold.json", "gold"), ports(work / "gate.json", "gate"),
                          relation, rams)
    except ValueError as error:
        (work / "miter.err").write_text(str(error) + "\n")
        return "miter not built"
    (work / "miter.sv").write_text(text)
    (work / "miter.sby").write_text(SBY.format(depth=3 if relation else 1,
                                               timeout=TIME_LIMIT - 60))
    try:
        proof = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True,
                               text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return "miter timed out"
    (work / "sby.log").write_text(proof.stdout + proof.stderr)
    status = work / "miter" / "status"
    if proof.returncode == 0 and status.exists() and status.read_text().split()[0] == "PASS":
        return "equivalent"
    return "not proved equivalent"
