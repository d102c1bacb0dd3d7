#!/usr/bin/env python3
"""Run the mutant table: apply each deliberate test bug to a copy of the tree and run its test.

A mutant is killed when its test fails. A mutant that does not build, or whose line is gone, is
reported so that its row can leave the table; neither counts as a kill. A row with an equivalence
job in dv/mutants/eqy/ is proved equal to the original design instead of run against its test,
and only a finished proof counts. A survivor fails the run unless dv/mutants/waivers.tsv waives
it with a reason (two waivers at most).
"""

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
PROOFS = ROOT / "dv/mutants/eqy"
DESIGN_LIST = "rtl/tbt_top.f"
COPY_ITEMS = ["Makefile", "rtl", "dv", "lint", "tools", "syn"]
MAX_WAIVERS = 2


def read_tsv(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def find_test(pattern):
    """File list and top of the first registered test whose name matches the pattern."""
    for tests in sorted(ROOT.glob("dv/**/tests.txt")):
        for line in tests.read_text().splitlines():
            words = line.split()
            if words and not words[0].startswith("#") and re.search(pattern, words[0]):
                return words[1], words[2]
    return None


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        # The line moved: take the nearest copy of its text, the later one on a tie
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda i: (abs(i - index), i < index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def expand(root, name):
    """Source files of a file list, nested lists included, as paths under root."""
    files = []
    for line in (root / name).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("//"):
            continue
        if words[0] == "-f":
            files += expand(root, words[1])
        else:
            files.append(str(root / words[0]))
    return files


def prove(row, copy, build, timeout, jobs):
    """Run the row's equivalence job: the original tree is gold, the mutated copy is gate."""
    work = build / f"{row['id']}-eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for side, root in (("gold", ROOT), ("gate", copy)):
        (work / f"{side}.f").write_text("\n".join(expand(root, DESIGN_LIST)) + "\n")
    shutil.copy2(PROOFS / f"{row['id']}.eqy", work / "job.eqy")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "proof", "job.eqy"], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except FileNotFoundError:
        return row, "error", "the equivalence checker eqy is not installed"
    except subprocess.TimeoutExpired:
        return row, "error", f"wall-clock time-out of the proof after {timeout} s (not a proof)"
    (work / "result.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return row, "equivalent", ""
    if "Failed to prove equivalence" in result.stdout:
        return row, "error", f"the proof failed or was undecided, see {work / 'result.log'}"
    return row, "error", f"the proof ended without a verdict, see {work / 'result.log'}"


def one(row, build, sim, timeout, proof_timeout, proof_jobs):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)
    if not apply(row, copy):
        return row, "line-gone", "the mutated line is no longer in the file"
    test = find_test(row["test"])
    if test is None:
        return row, "error", f"test {row['test']} is not registered"
    files, top = test
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--timing", "-Wno-lint",
                           "-Wno-style", "-f", files, "--top-module", top],
                          cwd=copy, capture_output=True, text=True, timeout=timeout)
    if lint.returncode != 0:
        return row, "no-build", lint.stderr.strip().splitlines()[-1] if lint.stderr else "lint failed"
    if (PROOFS / f"{row['id']}.eqy").exists():
        return prove(row, copy, build, proof_timeout, proof_jobs)
    try:
        result = subprocess.run(["make", "-s", "test", f"SIM={sim}", f"TESTS={row['test']}",
                                 "BUILD=build"], cwd=copy, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "error", f"wall-clock time-out after {timeout} s (not a kill)"
    (copy / "result.log").write_text(result.stdout + result.stderr)
    if "compile failed" in result.stdout:
        return row, "no-build", "the simulator did not build the mutant"
    if result.returncode != 0 and "FAIL " in result.stdout:
        return row, "killed", ""
    if result.returncode == 0 and " 0 failed" in result.stdout:
        return row, "survived", ""
    return row, "error", "the test run neither passed nor failed cleanly"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", help="only these units")
    parser.add_argument("--id", action="append", help="only these rows")
    parser.add_argument("--sim", required=True, help="simulator name, as make test takes it")
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=3600)
    parser.add_argument("--proof-jobs", type=int, default=1, help="eqy jobs for each proof")
    parser.add_argument("--table", default=str(TABLE),
                        help="table of rows; waivers apply to the mutant table only")
    args = parser.parse_args()

    table = pathlib.Path(args.table).resolve()
    rows = [row for row in read_tsv(table) if (not args.unit or row["unit"] in args.unit)
            and (not args.id or row["id"] in args.id)]
    if not rows:
        print("mutants: the table has no rows to run")
        print("0 passed, 1 failed")
        return 1
    waivers = {row["id"]: row["reason"] for row in read_tsv(WAIVERS)} if table == TABLE else {}
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(one, row, build, args.sim, args.timeout,
                               args.proof_timeout, args.proof_jobs) for row in rows]
        for future in futures:
            row, outcome, detail = future.result()
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']}"
            if outcome == "killed":
                passed += 1
                print(f"PASS mutant {label} killed by {row['test']}")
            elif outcome == "equivalent":
                passed += 1
                print(f"PASS mutant {label} equivalent (proved) by dv/mutants/eqy/{row['id']}.eqy")
            elif outcome == "survived" and row["id"] in waivers:
                passed += 1
                print(f"WAIVED mutant {label} survived ({waivers[row['id']]})")
            else:
                failed += 1
                print(f"FAIL mutant {label} {outcome}" + (f": {detail}" if detail else ""))
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
