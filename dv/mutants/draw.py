#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table.

Lines are drawn with shuf from the unit's RTL files, control lines and datapath lines apart, and
each drawn line takes the first operator of the fixed list that it contains. Rows are only ever
added; a row leaves the table only when its mutant does not build or its line is gone.

The 30 are shared evenly over the units, and a unit's share is rounded up, half of it control.
--shares lists each unit's rows against its share, so a unit that lost rows with their lines can
be drawn again up to it.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TOTAL = 30
UNITS = ["rx_mac", "line_arb", "msg_extract", "book", "pair_lane", "risk", "order_tx", "time_stats",
         "ctrl"]

# Fixed operator list: (pattern, replacement), tried in this order
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    (" ~", " "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|pending|flag|enable|start|done|kill|halt|grant|full|empty")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|logic\b|typedef|"
                  r"\.|\)|begin|end\b|default|assert|`)")


def candidates(files, kind):
    out = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            if not any(pattern in text for pattern, _ in OPERATORS):
                continue
            is_control = bool(CONTROL_WORDS.search(text))
            if (kind == "control") == is_control:
                out.append(f"{path}:{number}")
    return out


def shuf(lines, count, seed):
    source = b"".join(hashlib.sha256(f"{seed}-{block}".encode()).digest() for block in range(2048))
    seed_file = pathlib.Path("build/mutants/seed.bin")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for pattern, replacement in OPERATORS:
        if pattern in text:
            return text.replace(pattern, replacement, 1)
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def shares(rows):
    share = -(-TOTAL // len(UNITS))
    want = {"control": -(-share // 2), "data": share // 2}
    print(f"{'unit':12} {'control':>8} {'data':>8}   share {share} ({want['control']} control)")
    for unit in UNITS:
        have = {kind: sum(1 for row in rows if row["unit"] == unit and row["kind"] == kind)
                for kind in want}
        missing = {kind: max(0, want[kind] - have[kind]) for kind in want}
        note = ", ".join(f"{count} {kind} short" for kind, count in missing.items() if count)
        print(f"{unit:12} {have['control']:>8} {have['data']:>8}   {note}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", nargs="?")
    parser.add_argument("--shares", action="store_true", help="list each unit's rows and share")
    parser.add_argument("--files", nargs="+", help="the unit's RTL files")
    parser.add_argument("--control", type=int)
    parser.add_argument("--data", type=int)
    parser.add_argument("--test", help="test that must kill each mutant")
    parser.add_argument("--seed", default="tabiteuea")
    args = parser.parse_args()

    rows = read_table()
    if args.shares:
        return shares(rows)
    if not (args.unit and args.files and args.test) or args.control is None or args.data is None:
        parser.error("a draw needs the unit, --files, --control, --data and --test")
    if args.unit not in UNITS:
        parser.error(f"unknown unit {args.unit}, expected one of {' '.join(UNITS)}")
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    files = [pathlib.Path(name) for name in args.files]

    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = [place for place in candidates(files, kind) if tuple(place.split(":")) not in taken]
        for place in shuf(pool, count, f"{args.seed}-{args.unit}-{kind}"):
            name, number = place.split(":")
            old = files[[str(f) for f in files].index(name)].read_text().splitlines()[int(number) - 1]
            new = mutate(old)
            added.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": name,
                          "line": number, "old": old.strip(), "new": new.strip(), "test": args.test})
            next_id += 1

    write_header = not TABLE.exists()
    with TABLE.open("a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: one-line RTL faults that the named test must catch.\n")
            handle.write("# Drawn by dv/mutants/draw.py; rows are only added, never rewritten.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} [{row['kind']}] {row['old']}  ->  {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
