#!/usr/bin/env python3
"""Post-check of a flow run: the common post-check, then the reads the model bounds by a range."""

import argparse
import json
import pathlib
import shutil
import subprocess
import sys
import zlib

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import check_run  # noqa: E402
from tbt_model import flow  # noqa: E402


def fcs_check(report, frames):
    """As the common check, where an order cut before its first data byte counts as aborted."""
    wrong = []
    for index, frame in enumerate(frames):
        data = frame["data"]
        if len(data) < 4:
            if not frame["error"]:
                wrong.append(index)
            continue
        good = zlib.crc32(data[:-4]).to_bytes(4, "little") == data[-4:]
        if good == frame["error"]:
            wrong.append(index)
    report.check(not wrong, "zlib CRC-32: complete frames good, aborted frames bad"
                 + (f" (frames {wrong})" if wrong else ""))


def tshark_check(report, pcap_path, frames):
    """As the common check, with TCP sequence continuity taken afresh after every reset, since
    the host loads each session's sequence number again."""
    records = check_run.pcapio.read_pcap(pcap_path)
    flags = [line.split() for line in pcap_path.with_name("ord_frames.txt").read_text().splitlines()
             if line.strip()]
    same = len(records) == len(frames) == len(flags) and all(
        data == frame["data"] for (_, data), frame in zip(records, frames))
    report.check(same, f"monitor pcap holds the {len(frames)} frames decoded from the port words")
    good = [(stamp, data) for (stamp, data), flag in zip(records, flags) if flag[2] == "0"]
    good_cycles = [frame["cycle"] for frame, flag in zip(frames, flags) if flag[2] == "0"]
    filtered = pcap_path.with_name("orders_good.pcap")
    check_run.pcapio.write_pcap(filtered, good)
    if shutil.which("tshark") is None:
        report.check(False, "tshark is installed")
        return
    fields = sum((["-e", f] for f in check_run.TSHARK_FIELDS), [])
    result = subprocess.run(["tshark", "-n", "-r", str(filtered), *check_run.TSHARK_PREFS, "-T",
                             "fields", "-E", "separator=,", *fields],
                            capture_output=True, text=True, check=False)
    if not report.check(result.returncode == 0, f"tshark reads {filtered.name}"):
        print(result.stderr)
        return
    rows = [line.split(",") for line in result.stdout.splitlines() if line]
    report.check(len(rows) == len(good), f"tshark sees {len(good)} complete frames")
    bad = [r for r in rows if r[1] != check_run.STATUS_GOOD or r[2] != check_run.STATUS_GOOD
           or r[3] != check_run.STATUS_GOOD]
    report.check(not bad, "tshark: FCS, IPv4 and TCP checksums good on every complete frame"
                 + (f" (bad: {[r[0] for r in bad]})" if bad else ""))
    resets = sorted(assert_cycle for assert_cycle, _ in CASE.resets) if CASE else []
    sessions = {}
    broken = []
    segment = 0
    for row, cycle in zip(rows, good_cycles):
        while segment < len(resets) and cycle >= resets[segment]:
            segment += 1
            sessions = {}
        if not row[8]:
            broken.append(row[0])
            continue
        key = tuple(row[4:8])
        seq = int(row[8])
        length = int(row[9] or 0)
        if key in sessions and sessions[key] != seq:
            broken.append(row[0])
        sessions[key] = (seq + length) & 0xFFFFFFFF
    report.check(not broken, "TCP sequence continuous in every session between resets"
                 + (f" (breaks at frames {broken})" if broken else ""))


CASE = None


def flow_expected(case):
    global CASE
    CASE = case
    return flow.run(case)[1]


def aligns(want, got):
    """True when `got` is `want` in order, each optional event taken or left out."""
    rows = len(want) + 1
    reach = [[False] * (len(got) + 1) for _ in range(rows)]
    reach[len(want)][len(got)] = True
    for i in range(len(want) - 1, -1, -1):
        optional = getattr(want[i], "optional", False)
        for j in range(len(got), -1, -1):
            taken = j < len(got) and want[i].matches(got[j]) and reach[i + 1][j + 1]
            reach[i][j] = taken or (optional and reach[i + 1][j])
    return reach[0][0]


def drop_queued(expected, case):
    """Events the event queue dropped when full: a run of one unit's expected events."""
    for drop in case.config.get("queue_drops", []):
        mine = [e for e in expected if e.unit == drop["unit"]]
        lost = {id(e) for e in mine[drop["first"]:drop["first"] + drop["count"]]}
        expected = [e for e in expected if id(e) not in lost]
    return expected


def compare_events(report, expected, seen, case):
    """Each unit's events in order. An optional event may be missing, but where it is seen it
    takes its own place in the order, so a repeated event is never matched out of turn."""
    if case.resets:
        last = max(release for _, release in case.resets) + check_run.scenario.RESET_SYNC_EDGES
        segment = len(case.resets)
        expected = [e for e in expected if getattr(e, "segment", 0) == segment]
        seen = [e for e in seen if e.cycle >= last]
    expected = drop_queued(expected, case)
    units = sorted({e.unit for e in expected} | {e.unit for e in seen})
    for unit in units:
        want = [e for e in expected if e.unit == unit]
        got = [e for e in seen if e.unit == unit]
        required = len([e for e in want if not getattr(e, "optional", False)])
        if report.check(aligns(want, got), f"unit {unit:#x}: {len(got)} events in order, "
                        f"{required} required and {len(want) - required} optional"):
            continue
        greedy.__call__(report, [e for e in expected if e.unit == unit],
                        [e for e in seen if e.unit == unit], case.__class__(case.name, ""))


greedy = check_run.compare_events


def logged_reads(path):
    """Register reads of the run as (address, value, response), in script order."""
    reads = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] == "R":
            reads.append((int(fields[2], 16), int(fields[3], 16), int(fields[4])))
    return reads


def access_cycles(path):
    """Cycle at which each register script line was logged, in script order."""
    return [int(line.split()[0]) for line in path.read_text().splitlines() if line.strip()]


def irq_changes(path):
    changes = []
    for line in path.read_text().splitlines():
        cycle, value = line.split()
        changes.append((int(cycle), int(value)))
    return changes


def irq_at(changes, cycle):
    value = None
    for when, level in changes:
        if when > cycle:
            break
        value = level
    return value


def check_irq(report, run_dir, config):
    """The interrupt line at logged accesses, steady between two of them, or rising between two."""
    if not any(key in config for key in ("irq_levels", "irq_steady", "irq_rises")):
        return
    cycles = access_cycles(run_dir / "axil_log.txt")
    changes = irq_changes(run_dir / "irq.txt")
    for index, value in config.get("irq_levels", []):
        if not report.check(index < len(cycles), f"register access {index} was logged"):
            continue
        seen = irq_at(changes, cycles[index])
        report.check(seen == value, f"irq is {value} at access {index}, cycle {cycles[index]} "
                     f"(seen {seen})")
    for first, last in config.get("irq_steady", []):
        if first >= len(cycles) or last >= len(cycles):
            report.check(False, f"register accesses {first} and {last} were logged")
            continue
        moved = [c for c in changes if cycles[first] < c[0] <= cycles[last]]
        report.check(not moved, f"irq steady from access {first} to {last}"
                     + (f" (changes {moved})" if moved else ""))
    for first, last, least in config.get("irq_rises", []):
        if first >= len(cycles) or last >= len(cycles):
            report.check(False, f"register accesses {first} and {last} were logged")
            continue
        rises = [c for c in changes if cycles[first] < c[0] <= cycles[last] and c[1] == 1]
        report.check(len(rises) >= least, f"irq rises {len(rises)} times from access {first} "
                     f"to {last}, at least {least}")


def check_deadlines(report, run_dir, config):
    """Events that must have been taken from the stream by a given cycle."""
    events = check_run.read_events(run_dir / "events.txt")
    for entry in config.get("event_deadlines", []):
        found = [e for e in events if e.code == entry["code"] and e.unit == entry["unit"]]
        first = found[0].cycle if found else None
        report.check(first is not None and first < entry["before"],
                     f"event code {entry['code']:#x} of unit {entry['unit']:#x} taken before cycle "
                     f"{entry['before']} (first seen {first})")


def check_cuts(report, run_dir, config):
    """Accesses that the case places across a reset must have been cut by it."""
    cuts = config.get("cut_accesses")
    if not cuts:
        return
    register = [line for line in (run_dir / "axil_log.txt").read_text().splitlines()
                if line.split()[1:2] == ["A"]]
    host = [line for line in (run_dir / "host_log.txt").read_text().splitlines()
            if line.split()[1:2] == ["cut"]]
    report.check(len(register) == cuts["register"],
                 f"{cuts['register']} register access cut by reset (seen {len(register)})")
    report.check(len(host) == cuts["host"],
                 f"{cuts['host']} host frame cut by reset (seen {len(host)})")


def check_ranges(run_dir, case_dir):
    report = check_run.Report()
    config = json.loads((case_dir / "scenario.json").read_text())["config"]
    check_irq(report, run_dir, config)
    check_deadlines(report, run_dir, config)
    check_cuts(report, run_dir, config)
    ranges = config.get("read_ranges", [])
    reads = logged_reads(run_dir / "axil_log.txt")
    for entry in ranges:
        found = [r for r in reads if r[0] == entry["address"]]
        if not report.check(found, f"{entry['name']} was read"):
            continue
        value, response = found[-1][1], found[-1][2]
        report.check(response == 0 and entry["low"] <= value <= entry["high"],
                     f"{entry['name']} = {value} within [{entry['low']}, {entry['high']}]")
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    # The common comparison, with the model that knows which winners may have been replayed
    sys.argv = [sys.argv[0], str(args.run_dir)]
    check_run.engine.run = flow_expected
    check_run.compare_events = compare_events
    check_run.fcs_check = fcs_check
    check_run.tshark_check = tshark_check
    status = check_run.main()

    meta = dict(line.split(None, 1) for line in (args.run_dir / "meta.txt").read_text().splitlines())
    case_dir = pathlib.Path(meta["case"].strip())
    if not case_dir.is_absolute():
        case_dir = check_run.REPO / case_dir
    report = check_ranges(args.run_dir, case_dir)
    if report.passes or report.failures:
        print(f"flow checks: {report.passes} passed, {report.failures} failed")
    return 1 if status or report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
