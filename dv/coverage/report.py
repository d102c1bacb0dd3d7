#!/usr/bin/env python3
# Merges the coverage data of make coverage and checks lines, branches and cover points.

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent

# Unit of an RTL file: the longest of these prefixes that its name starts with, else its own name
UNIT_PREFIXES = (
    "tbt_book", "tbt_ctrl", "tbt_fifo", "tbt_line_arb", "tbt_msg_extract", "tbt_order",
    "tbt_pair_lane", "tbt_pkg", "tbt_ram", "tbt_replay_buf", "tbt_reset_sync", "tbt_risk",
    "tbt_rx_mac", "tbt_time_stats", "tbt_top",
)

OUTCOMES = ("PASS", "FAIL", "KNOWN-PASS", "KNOWN-FAIL")


class CheckError(Exception):
    pass


def unit_of(path):
    stem = Path(path).stem
    matches = [prefix for prefix in UNIT_PREFIXES
               if stem == prefix or stem.startswith(prefix + "_")]
    return max(matches, key=len) if matches else stem


# Runs of this make coverage, as the test runner wrote them

def read_results(path):
    if not path.is_file():
        raise CheckError(f"no results file {path}: the test pass did not finish")
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 4 or words[0] not in OUTCOMES:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        runs.append((words[0], words[1], words[2], Path(words[3])))
    if not runs:
        raise CheckError(f"{path} lists no run")
    return runs


def run_tool(command):
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"{' '.join(command[:2])} failed: {result.stderr.strip()[:400]}")


# Coverage data: "C '<key>' <count>", the key a list of \x01 name \x02 value fields

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CheckError(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT_LINE.match(line)
        if not match:
            raise CheckError(f"{path}:{number}: cannot parse '{line[:120]}'")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            if "\x02" not in part:
                raise CheckError(f"{path}:{number}: field without a value")
            name, value = part.split("\x02", 1)
            fields[name] = value
        if "t" not in fields:
            raise CheckError(f"{path}:{number}: point without a type")
        points.append((fields, int(match.group(2))))
    return points


# Lines and branches. A branch is one arm (if, else, case item, ?:) at one place of the source,
# summed over instances and runs. A source line is counted when a line or branch point names it
# in its S field, and it is hit when any point naming it was hit.

def line_numbers(fields):
    text = fields.get("S") or fields.get("l", "")
    numbers = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise CheckError(f"cannot parse source lines '{text}' of {fields.get('f')}")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def count_rtl(points):
    """Returns {file: {"lines": {line: count}, "branches": {(line, column, arm): count}}}."""
    files = {}
    for fields, count in points:
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            continue
        if kind not in ("line", "branch"):
            raise CheckError(f"unexpected coverage type '{kind}' in {fields.get('f')}")
        name = fields.get("f", "")
        if Path(name).is_absolute() or Path(name).parts[:1] != ("rtl",):
            continue
        records = files.setdefault(name, {"lines": {}, "branches": {}})
        for number in line_numbers(fields):
            records["lines"][number] = records["lines"].get(number, 0) + count
        if kind == "branch":
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            records["branches"][key] = records["branches"].get(key, 0) + count
    return files


# Exclusions: "<file>:<line>[-<last line>] | line, branch or both | text of the first line | reason"

def read_exclusions(path):
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        where = f"{path.name}:{number}"
        if len(parts) != 4 or not all(parts):
            raise CheckError(f"{where}: needs place, kind, text and reason")
        place, kind, text, reason = parts
        file_name, _, line_text = place.rpartition(":")
        first_text, _, last_text = line_text.partition("-")
        if kind not in ("line", "branch", "both") or not first_text.isdigit() \
                or (last_text and not last_text.isdigit()):
            raise CheckError(f"{where}: cannot parse '{line}'")
        source = ROOT / file_name
        if not source.is_file() or not file_name.startswith("rtl/"):
            raise CheckError(f"{where}: {file_name} is not an RTL file")
        source_lines = source.read_text().splitlines()
        line_number = int(first_text)
        last_number = int(last_text or first_text)
        if line_number > len(source_lines) or text not in source_lines[line_number - 1] \
                or last_number < line_number or last_number > len(source_lines):
            raise CheckError(f"{where}: line {line_number} of {file_name} no longer holds '{text}'")
        entries.append({"file": file_name, "lines": range(line_number, last_number + 1),
                        "kind": kind, "where": where, "used": False})
    return entries


def apply_exclusions(files, exclusions):
    excluded = {"lines": 0, "branches": 0}
    for entry in exclusions:
        records = files.get(entry["file"])
        if records is None:
            continue
        if entry["kind"] in ("line", "both"):
            for number in [number for number in records["lines"] if number in entry["lines"]]:
                del records["lines"][number]
                excluded["lines"] += 1
                entry["used"] = True
        if entry["kind"] in ("branch", "both"):
            for key in [key for key in records["branches"] if key[0] in entry["lines"]]:
                del records["branches"][key]
                excluded["branches"] += 1
                entry["used"] = True
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Cover points: each name listed in cover_points.txt must be in the data and hit

def read_cover_list(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line)
    if not names:
        raise CheckError(f"{path} lists no cover point")
    return names


def cover_name(fields):
    if fields["t"] == "user":
        return fields.get("o") or fields.get("h", "").rsplit(".", 1)[-1]
    # Covergroup bins: group.coverpoint.bin
    return fields.get("h", "")


def main():
    parser = argparse.ArgumentParser(description="Checks the coverage of make coverage.")
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--sim", default="coverage", help="simulator name of the test pass")
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch percent")
    parser.add_argument("--exclusions", default=str(HERE / "exclusions.txt"))
    parser.add_argument("--points", default=str(HERE / "cover_points.txt"))
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    base = (ROOT / args.build / "tests" / args.sim) if not Path(args.build).is_absolute() \
        else Path(args.build) / "tests" / args.sim
    failures = []

    def fail(message):
        failures.append(message)
        print(f"FAIL coverage {message}", flush=True)

    try:
        runs = read_results(base / "results.txt")

        # Data of every run that passed; a failed run's data is not counted
        data = []
        for outcome, name, seed, folder in runs:
            path = folder / "coverage.dat"
            if outcome in ("PASS", "KNOWN-PASS"):
                if not path.is_file():
                    fail(f"{name} seed {seed} passed but wrote no coverage data ({path})")
                    continue
                data.append(path)
        if not data:
            raise CheckError("no coverage data to merge")
        print(f"coverage data of {len(data)} passing runs "
              f"({sum(1 for run in runs if run[0] not in ('PASS', 'KNOWN-PASS'))} runs not counted)")

        merged = base / "merged.dat"
        info = base / "merged.info"
        for stale in (merged, info):
            stale.unlink(missing_ok=True)
        run_tool([args.tool, "--write", str(merged)] + [str(path) for path in data])
        # The lcov file and the annotated sources are for reading only
        run_tool([args.tool, "--write-info", str(info), str(merged)])
        run_tool([args.tool, "--annotate", str(base / "annotated"), "--annotate-all", str(merged)])

        points = read_points(merged)
        rtl = count_rtl(points)
        exclusions = read_exclusions(Path(args.exclusions))
        cover_list = read_cover_list(Path(args.points))
    except (CheckError, OSError, UnicodeDecodeError) as error:
        fail(str(error))
        print("coverage: check could not run")
        return 1

    # Lines and branches of the RTL only
    if not rtl:
        fail("no RTL file in the coverage data")
        return 1
    excluded = apply_exclusions(rtl, exclusions)
    for entry in exclusions:
        if not entry["used"]:
            fail(f"exclusion {entry['where']} matches no record")

    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, records in rtl.items():
        figures = units[unit_of(name)]
        figures[0] += sum(1 for count in records["lines"].values() if count)
        figures[1] += len(records["lines"])
        figures[2] += sum(1 for count in records["branches"].values() if count)
        figures[3] += len(records["branches"])
    total = [sum(figures[i] for figures in units.values()) for i in range(4)]

    print(f"{'unit':<18} {'lines':>15} {'branches':>15}")
    for unit in sorted(units) + ["block"]:
        lines_hit, lines, branches_hit, branches = total if unit == "block" else units[unit]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        print(f"{unit:<18} {lines_hit:>6}/{lines:<6} {line_pct:5.1f}% "
              f"{branches_hit:>6}/{branches:<6} {branch_pct:5.1f}%")
        if lines == 0:
            continue
        if line_pct < args.min:
            fail(f"{unit}: lines {line_pct:.1f}% under {args.min:g}%")
        if branches and branch_pct < args.min:
            fail(f"{unit}: branches {branch_pct:.1f}% under {args.min:g}%")
    print(f"excluded: {excluded['lines']} lines and {excluded['branches']} branches "
          f"by {len(exclusions)} entries of {Path(args.exclusions).name}")

    # Cover points, summed over instances and runs
    counts = {}
    benches = defaultdict(set)
    for fields, count in points:
        if fields["t"] in ("user", "covergroup"):
            name = cover_name(fields)
            counts[name] = counts.get(name, 0) + count
            if count and fields["t"] == "user":
                benches[name].add(fields.get("h", "").split(".", 1)[0])
    hit = missed = 0
    for name in cover_list:
        if name not in counts:
            fail(f"cover point {name} is not in the data")
            missed += 1
        elif counts[name] == 0:
            print(f"MISSED cover {name}")
            failures.append(f"cover point {name} missed")
            missed += 1
        else:
            where = ", ".join(sorted(benches[name]))
            print(f"HIT cover {name} ({counts[name]} in {where})" if where
                  else f"HIT cover {name} ({counts[name]})")
            hit += 1
    for name in sorted(set(counts) - set(cover_list)):
        fail(f"cover point {name} is not listed in {Path(args.points).name}")
    print(f"cover points: {hit} hit, {missed} missed of {len(cover_list)}")
    print(f"coverage checks: {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
