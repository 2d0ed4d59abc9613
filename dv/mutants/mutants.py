#!/usr/bin/env python3
"""One-line RTL faults, deliberate test bugs applied only to copies of the sources. `draw` picks
lines with shuf from a seeded byte stream, half of them in control logic (outside the --data files,
or by a name pattern when none are given), gives each the first fault of a fixed operator list that fits (starting at a place
set by the row number) and appends the rows to the table. `apply` copies the sources into a
folder with one row's fault applied and writes that row's catching test as a one-line list. The
test column reads '<bench> <test> <variant> <seed> [plusargs]', where bench is top, chan (the
channelizer's top-level bench) or a unit folder,
or 'equiv <unit> [whole <variant>...]' for a row that no test can kill, whose unit is then proved
equal by eqy, or in one piece per variant by Yosys's equiv passes."""
import argparse
import csv
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

HEADER = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
CONTROL = re.compile(r"\b(if|else|case|state|valid|ready|enable|lock|count|start|end|last|user|"
                     r"full|empty|drop|req|ack|alarm|sticky|toggle)\w*", re.IGNORECASE)
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w.\[\]:+\-{}, ]+?\s*(<=|=)\s*")


def swap(old, new):
    return lambda text: text.replace(old, new, 1) if old in text else None


def regex(pattern, replacement):
    return lambda text: re.sub(pattern, replacement, text, count=1) if re.search(pattern, text) else None


# Each operator sees only the expression part of a line, after any assignment target
OPERATORS = [
    ("eq", swap(" == ", " != ")),
    ("ne", swap(" != ", " == ")),
    ("and", swap(" && ", " || ")),
    ("or", swap(" || ", " && ")),
    ("lt", regex(r" < (?!=)", " <= ")),
    ("le", swap(" <= ", " < ")),
    ("gt", regex(r" > (?!=)", " >= ")),
    ("ge", swap(" >= ", " > ")),
    ("if", regex(r"\bif \((.*)\)(\s*begin)?\s*$", r"if (!(\1))\2")),
    ("reset", regex(r"'0\b", "'1")),
    ("plus", regex(r"(\d+'d)(\d+)\b", lambda m: f"{m.group(1)}{int(m.group(2)) + 1}")),
    ("minus", regex(r"(\d+'d)([1-9]\d*)\b", lambda m: f"{m.group(1)}{int(m.group(2)) - 1}")),
    ("bitand", swap(" & ", " | ")),
    ("bitor", swap(" | ", " & ")),
    ("not", regex(r"!(?!=)", "")),
    ("add", swap(" + ", " - ")),
    ("sub", swap(" - ", " + ")),
    ("shift", regex(r"(>>>?|<<) (\d+)\b", lambda m: f"{m.group(1)} {int(m.group(2)) + 1}")),
    ("xor", swap(" ^ ", " | ")),
    ("invert", regex(r"~(?=[\w(])", "")),
]


def mutate(line, start):
    code = line.split("//", 1)[0]
    head = ""
    target = ASSIGNMENT.match(code)
    if target:
        head, code = code[:target.end()], code[target.end():]
    for step in range(len(OPERATORS)):
        kind, operator = OPERATORS[(start + step) % len(OPERATORS)]
        changed = operator(code)
        if changed is not None and changed != code:
            return kind, head + changed
    return None


def candidates(files):
    lines = []
    for path in files:
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            stripped = text.strip()
            if not stripped or stripped.startswith(("//", "localparam", "parameter", "input", "output",
                                                    "logic", "typedef", "import", "module", "assert", "for")):
                continue
            if mutate(text, 0):
                lines.append(f"{path}:{number}")
    return lines


def shuffled(lines, seed, count):
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(path):
    if not Path(path).exists():
        return []
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.files) if tuple(c.rsplit(":", 1)) not in taken]

    def is_control(entry):
        path, number = entry.rsplit(":", 1)
        if args.data:
            return path not in args.data
        return bool(CONTROL.search(Path(path).read_text().splitlines()[int(number) - 1]))

    control = [c for c in pool if is_control(c)]
    data = [c for c in pool if not is_control(c)]
    half = args.count // 2
    picked = shuffled(control, args.seed, half) + shuffled(data, args.seed, args.count - half)
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    # Another branch may hold the ids in between, so a draw can start further on
    first = max(first, args.first or 0)
    for offset, entry in enumerate(picked):
        path, number = entry.rsplit(":", 1)
        index = first + offset
        old = Path(path).read_text().splitlines()[int(number) - 1]
        kind, new = mutate(old, index)
        rows.append({"id": f"M{index:03d}", "file": path, "line": number, "kind": kind,
                     "old": old.strip(), "new": new.strip(), "test": "-", "waiver": ""})
    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, HEADER, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added to {args.table}")
    return 0


def apply(args):
    row = next((r for r in read_table(args.table) if r["id"] == args.id), None)
    if row is None:
        print(f"no mutant {args.id} in {args.table}")
        return 2
    if row["test"] == "-":
        print(f"mutant {args.id} has no catching test yet")
        return 2
    folder = Path(args.out)
    shutil.rmtree(folder, ignore_errors=True)
    for part in args.copy or ["rtl", "dv"]:
        (shutil.copytree if Path(part).is_dir() else shutil.copy)(part, folder / part)
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # Edits above the line move it, so take the nearest line that still reads the same
    drawn = int(row["line"]) - 1
    same = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not same:
        print(f"mutant {args.id}: line {row['line']} of {row['file']} is gone")
        return 2
    number = min(same, key=lambda n: abs(n - drawn))
    lines[number] = lines[number].replace(row["old"], row["new"])
    target.write_text("".join(lines))
    bench, test = row["test"].split(maxsplit=1)
    if bench == "equiv":
        # No test can kill this row: the unit named is proved equal with and without it
        (folder / "equiv.txt").write_text(test.strip() + "\n")
        print(f"{args.id}: {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}")
        return 0
    if bench == "top":
        spec = "top,tb_elb_tiadc,dv/tb/tb.f,mutant.list"
    elif bench == "chan":
        spec = "chan,tb_elb_chan,dv/chan/tb/tb.f,mutant.list"
    else:
        unit = Path("dv/unit") / bench
        spec = f"{bench},{(unit / 'top.txt').read_text().strip()},{unit / 'files.f'},mutant.list"
    (folder / "mutant.list").write_text(test + "\n")
    (folder / "bench.txt").write_text(spec + "\n")
    print(f"{args.id}: {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}")
    return 0


def listing(args):
    for row in read_table(args.table):
        proof = row["test"].startswith("equiv ")
        if not row.get("waiver") and proof == args.proofs:
            print(row["id"])
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--first", type=int, help="number of the first new row, if above the table's last")
    draw_parser.add_argument("--data", action="append",
                             help="a sample datapath file; lines elsewhere count as control logic")
    draw_parser.add_argument("files", nargs="+")
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    apply_parser.add_argument("--copy", action="append", help="folders to copy (rtl and dv by default)")
    apply_parser.add_argument("id")
    apply_parser.add_argument("out")
    list_parser = commands.add_parser("list", help="the rows that are not waived")
    list_parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    list_parser.add_argument("--proofs", action="store_true",
                             help="the rows proved equivalent instead of the rows killed by a test")
    args = parser.parse_args()
    return {"draw": draw, "apply": apply, "list": listing}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
