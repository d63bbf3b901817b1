#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.tsv."""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
# first line of the table, which csv reading skips
BANNER = ("# Deliberate one-line faults for mutation testing, applied to a copy of rtl/ "
          "by run_mutants.py. None of them is a fault of the design.")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "ci", "note"]

# fixed operator list: (name, kind, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", "control", r"==", "!="),
    ("ne_to_eq", "control", r"!=", "=="),
    ("and_to_or", "control", r"&&", "||"),
    ("or_to_and", "control", r"\|\|", "&&"),
    ("ge_to_gt", "control", r" >= ", " > "),
    ("lt_to_le", "control", r"(?<![<=]) < (?!=)", " <= "),
    ("drop_not", "control", r"!(?!=)", ""),
    ("true_to_false", "control", r"1'b1", "1'b0"),
    ("plus_one_to_two", "data", r"\+ 1\b(?!')", "+ 2"),
    ("minus_one_to_two", "data", r"- 1\b(?!')", "- 2"),
    ("plus_to_minus", "data", r" \+ ", " - "),
    ("bitand_to_bitor", "data", r" & ", " | "),
    ("bitor_to_bitand", "data", r" \| ", " & "),
    ("zero_to_ones", "data", r"'0\b", "'1"),
    ("false_to_true", "data", r"1'b0", "1'b1"),
]

SKIP = re.compile(r"^\s*(//|module|endmodule|import|input|output|localparam|parameter|"
                  r"typedef|logic|genvar|for \(|`)")
CHECK = re.compile(r"^\s*(assert|assume|cover|property)\b")

# rows per unit: one per LINES_PER_ROW lines of logic, at least the floor
LINES_PER_ROW = 120
FLOOR = 5
LARGE_FLOOR = 10
LARGE_UNITS = ("tn_adm", "tn_mcr", "tn_egr", "tn_qm", "tn_buf")


def candidates(path, kind):
    """(line number, operator) for every line of logic an operator of this kind applies to."""
    out = []
    in_check = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if CHECK.match(text):
            in_check = True
        if in_check:
            in_check = not text.rstrip().endswith(";")
            continue
        if SKIP.match(text):
            continue
        for name, op_kind, pattern, _ in OPERATORS:
            if op_kind == kind and re.search(pattern, text.split("//")[0]):
                out.append((number, name))
                break
    return out


def logic_lines(files):
    """Lines that are neither blank nor a whole-line comment."""
    count = 0
    for path in files:
        for text in path.read_text().splitlines():
            if text.strip() and not text.lstrip().startswith("//"):
                count += 1
    return count


def target_rows(unit, files):
    floor = LARGE_FLOOR if unit in LARGE_UNITS else FLOOR
    return max(floor, round(logic_lines(files) / LINES_PER_ROW))


def draw(lines, count, seed):
    """Pick count entries with shuf, seeded so the draw can be repeated."""
    if not lines:
        return []
    text = "\n".join(f"{n}\t{o}" for n, o in lines) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    picked = []
    for row in result.stdout.split("\n"):
        if row:
            number, name = row.split("\t")
            picked.append((int(number), name))
    return picked


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def moved_line(row, rev):
    """The row's line in the working tree, following the edits since rev, or None if it is gone."""
    before = git("show", f"{rev}:{row['file']}").splitlines()
    number = int(row["line"])
    if number > len(before) or before[number - 1].strip() != row["old"]:
        found = [k for k, text in enumerate(before, start=1) if text.strip() == row["old"]]
        if len(found) != 1:
            raise SystemExit(f"row {row['id']}: its text is not on one line of {row['file']} "
                             f"at {rev}")
        number = found[0]

    # hunks of a zero-context diff: old start, old length, new length
    shift = 0
    inside = False
    diff = git("diff", "-U0", rev, "--", row["file"])
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff, re.M):
        start, removed, added = (int(match[1]), int(match[2] or 1), int(match[3] or 1))
        inside |= bool(removed) and start <= number < start + removed
        first_after = start + removed if removed else start + 1
        if first_after <= number:
            shift += added - removed
    number += shift

    after = (ROOT / row["file"]).read_text().splitlines()
    if not inside and number <= len(after) and after[number - 1].strip() == row["old"]:
        return number

    # a line moved with its block is kept if its text is on one line, before and after
    found = [k for k, text in enumerate(after, start=1) if text.strip() == row["old"]]
    unique_before = sum(text.strip() == row["old"] for text in before) == 1
    return found[0] if len(found) == 1 and unique_before else None


def relocate(rows, rev):
    """Move every live row to its line now and retire the rows whose line is gone."""
    for row in rows:
        if row["ci"] == "retired":
            continue
        number = moved_line(row, rev)
        if number is None:
            # the oldest commit since rev that changed how often the text occurs
            log = git("log", "--reverse", "--format=%s", f"-S{row['old']}", f"{rev}..HEAD",
                      "--", row["file"]).splitlines()
            change = f" in the commit '{log[0]}'" if log else " after " + rev
            row["ci"] = "retired"
            row["note"] = f"Retired, because its line was removed or rewritten{change}."
            print(f"row {row['id']}: retired")
        elif number != int(row["line"]):
            print(f"row {row['id']}: line {row['line']} is now {number}")
            row["line"] = number


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="unit name, for example tn_fl")
    parser.add_argument("--count", type=int,
                        help="rows to add, by default enough to reach the unit's share")
    parser.add_argument("--test", help="pytest node that must kill the mutants")
    parser.add_argument("--seed", default="tenino")
    parser.add_argument("--relocate", metavar="REV",
                        help="follow every row's line through the edits since the commit REV "
                             "and retire the rows whose line is gone, instead of drawing")
    args = parser.parse_args()
    if not args.relocate and not (args.unit and args.test):
        parser.error("--unit and --test are needed to draw")

    rows = []
    if TABLE.exists():
        with TABLE.open() as fh:
            body = (line for line in fh if not line.startswith("#"))
            rows = [dict(r, note=r.get("note") or "") for r in csv.DictReader(body, delimiter="\t")]
    next_id = 1 + max((int(r["id"]) for r in rows), default=0)

    if args.relocate:
        relocate(rows, args.relocate)
        write(rows)
        return

    # retired rows keep their ids but leave the unit's share
    files = sorted((ROOT / "rtl").glob(f"{args.unit}*.sv"))
    unit_rows = [r for r in rows if r["unit"] == args.unit and r["ci"] != "retired"]
    count = args.count
    if count is None:
        count = max(0, target_rows(args.unit, files) - len(unit_rows))

    # a later draw skips the lines the table already holds, so it only adds rows
    taken = {(Path(r["file"]).name, r["old"]) for r in rows}
    pool = {"control": [], "data": []}
    for path in files:
        lines = path.read_text().splitlines()
        for kind in pool:
            pool[kind] += [(path, n, o) for n, o in candidates(path, kind)
                           if (path.name, lines[n - 1].strip()) not in taken]

    # the unit as a whole keeps half its rows in control logic
    have_control = sum(r["kind"] == "control" for r in unit_rows)
    control = min(count, max(0, (len(unit_rows) + count + 1) // 2 - have_control))
    new_rows = []
    halves = {"control": control, "data": count - control}
    for kind, wanted in halves.items():
        index = [(i, name) for i, (_, _, name) in enumerate(pool[kind])]
        seed = f"{args.seed}-{args.unit}-{kind}"
        if unit_rows:
            seed += f"-{len(unit_rows)}"
        for i, _ in draw(index, wanted, seed):
            path, number, name = pool[kind][i]
            _, _, pattern, replacement = next(o for o in OPERATORS if o[0] == name)
            old = path.read_text().splitlines()[number - 1]
            code, comment = (old.split("//", 1) + [None])[:2]
            new = re.sub(pattern, replacement, code, count=1)
            if comment is not None:
                new += "//" + comment
            new_rows.append({"id": next_id, "unit": args.unit,
                             "file": str(path.relative_to(ROOT)), "line": number,
                             "kind": kind, "operator": name, "old": old.strip(),
                             "new": new.strip(), "test": args.test, "ci": "yes",
                             "note": ""})
            next_id += 1

    write(rows + new_rows)
    print(f"added {len(new_rows)} rows for {args.unit}")


def write(rows):
    with TABLE.open("w", newline="") as fh:
        fh.write(BANNER + "\n")
        writer = csv.DictWriter(fh, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
