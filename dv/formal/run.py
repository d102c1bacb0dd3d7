#!/usr/bin/env python3
"""Run the SymbiYosys proofs in dv/formal, each in its own folder under BUILD/formal.

A proof passes only when sby exits with 0 and its log ends in DONE (PASS). A failed, undecided
or timed-out proof, or one that does not build, fails the run.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
MODE_LINE = re.compile(r"^\s*mode\s+(\w+)", re.M)
DEPTH_LINE = re.compile(r"^\s*depth\s+(\d+)", re.M)
ENGINE_LINE = re.compile(r"^\[engines\]\s*\n\s*(.+)$", re.M)


def describe(sby):
    text = sby.read_text()
    mode = MODE_LINE.search(text)
    depth = DEPTH_LINE.search(text)
    engine = ENGINE_LINE.search(text)
    parts = [mode.group(1) if mode else "?"]
    if depth:
        parts.append(f"depth {depth.group(1)}")
    if engine:
        parts.append(engine.group(1).strip())
    return ", ".join(parts)


def run_one(sby, build, timeout):
    workdir = build / sby.stem
    log_path = build / f"{sby.stem}.log"
    start = time.monotonic()
    with log_path.open("w") as log:
        process = subprocess.Popen(["sby", "-f", sby.name, "-d", str(workdir)], cwd=sby.parent,
                                   stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    done = DONE_LINE.findall(text)
    if code is None:
        return False, f"timed out after {timeout} s", seconds, log_path
    if code != 0 or not done or done[-1][0] != "PASS":
        status = done[-1][0] if done else "no result"
        return False, f"{status}, exit {code}", seconds, log_path
    return True, "", seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds a proof may take")
    parser.add_argument("--filter", default="", help="regular expression on proof names")
    parser.add_argument("--open", action="store_true",
                        help="run the proofs that do not close yet (dv/formal/open) instead")
    args = parser.parse_args()

    folder = HERE / "open" if args.open else HERE
    proofs = sorted(p for p in folder.glob("*.sby") if re.search(args.filter, p.stem))
    build = (Path(args.build) / "formal").resolve()
    build.mkdir(parents=True, exist_ok=True)
    if not proofs:
        print("FAIL formal: no proof found")
        print("0 passed, 1 failed")
        return 1
    if subprocess.run(["sh", "-c", "command -v sby"], capture_output=True).returncode != 0:
        print("FAIL formal: sby is not on PATH")
        print(f"0 passed, {len(proofs)} failed")
        return 1

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, p, build, args.timeout): p for p in proofs}
        for future in concurrent.futures.as_completed(futures):
            sby = futures[future]
            ok, reason, seconds, log_path = future.result()
            if ok:
                passed += 1
                print(f"PASS formal {sby.stem} ({describe(sby)}, {seconds:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"FAIL formal {sby.stem} ({describe(sby)}, {reason}, {seconds:.0f} s, "
                      f"log {log_path})", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
