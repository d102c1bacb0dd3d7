#!/usr/bin/env python3
"""Post-check of a host access held by the feeds beside a kill: the common checks, then the last
new order start against the host's wish to kill, and the answers of the held access and of the
HEARTBEAT writes against their bounds."""

import argparse
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_run  # noqa: E402
from tbt_model import scenario  # noqa: E402

RESPONSES = {"OKAY": 0, "SLVERR": 2}


def read_log(run_dir):
    """(cycle of the response, kind, address, value, response) of every access answered."""
    found = []
    for line in (run_dir / "axil_log.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] in ("W", "R"):
            found.append((int(fields[0]), fields[1], int(fields[2], 16), int(fields[3], 16),
                          int(fields[4])))
    return found


def read_offers(run_dir):
    """(cycle, code, address) of every access offered, and of every offered read taken (T)."""
    path = run_dir / "axil_offers.txt"
    if not path.exists():
        return None
    rows = []
    for line in path.read_text().splitlines():
        cycle, code, address = line.split()
        rows.append((int(cycle), code, int(address, 16)))
    return rows


def read_handshakes(run_dir):
    rows = []
    for line in (run_dir / "axil_handshakes.txt").read_text().splitlines():
        cycle, address, value = line.split()
        rows.append((int(cycle), int(address, 16), int(value, 16)))
    return rows


def check_waits(report, run_dir, case, frames, landings):
    waits = case.config["waits"]
    offers = read_offers(run_dir)
    if not report.check(offers is not None, "register offers axil_offers.txt written"):
        return
    log = read_log(run_dir)
    handshakes = read_handshakes(run_dir)
    held = waits["held"]
    kill = waits["kill"]
    answer_bound = waits["answer_bound"]

    # The host's wish to kill: when it was offered, or for a host that waits for the answers, the
    # cycle it was scripted for
    offered_kill = [c for c, code, address in offers if address == kill["address"]
                    and c >= kill["cycle"] - 1]
    if not report.check(offered_kill, f"kill of cycle {kill['cycle']} offered"):
        return
    wish = offered_kill[0] if waits["offered"] else kill["cycle"]

    # The held access, from its handshake to its answer
    if held["op"] == "Y":
        taken = [c for c, code, address in offers if code == "T" and address == held["address"]
                 and c >= held["cycle"] - 1]
        kind = "R"
    else:
        taken = [c for c, address, _ in handshakes if address == held["address"]
                 and c >= held["cycle"] - 1]
        kind = "W"
    answers = [r for r in log if r[1] == kind and r[2] == held["address"]
               and r[0] >= held["cycle"]]
    held_answer = None
    if report.check(taken and answers, f"{held['name']} of cycle {held['cycle']} taken and "
                    "answered"):
        held_answer = answers[0]
        wait = held_answer[0] - taken[0]
        response = {0: "OKAY", 2: "SLVERR"}.get(held_answer[4], str(held_answer[4]))
        print(f"MEASURED {held['name']} taken in {taken[0]}, answered {response} in "
              f"{held_answer[0]} ({wait:+d}), bound +{answer_bound}")
        report.check(wait <= answer_bound, f"{held['name']} answered within {answer_bound} "
                     f"cycles of its handshake (seen {wait})")
        if held["response"] is not None:
            report.check(held_answer[4] == RESPONSES[held["response"]],
                         f"{held['name']} answers {held['response']} (seen {response})")
        if held.get("data") is not None and held_answer[4] == RESPONSES["OKAY"]:
            report.check(held_answer[3] == held["data"], f"{held['name']} reads "
                         f"{held['data']:08x} (seen {held_answer[3]:08x})")

    # Staging loaded by a read that answered OKAY, and left alone by one that answered SLVERR
    staging = waits.get("staging")
    if staging is not None and held_answer is not None:
        reads = [r for r in log if r[1] == "R" and r[2] == staging["address"]
                 and r[0] >= staging["cycle"]]
        want = staging["loaded"] if held_answer[4] == RESPONSES["OKAY"] else staging["unchanged"]
        if report.check(reads, "staging read back after the run"):
            report.check(reads[0][3] == want, f"staging holds {want:08x} after a "
                         f"{'loading' if held_answer[4] == 0 else 'refused'} read "
                         f"(seen {reads[0][3]:08x})")

    # Every HEARTBEAT write offered beside the access is taken and answered in time
    for beat in waits["heartbeats"]:
        offered = [c for c, code, address in offers if address == beat["address"]
                   and c >= beat["cycle"] - 1]
        taken = [c for c, address, _ in handshakes if address == beat["address"]
                 and c >= beat["cycle"] - 1]
        done = [r[0] for r in log if r[1] == "W" and r[2] == beat["address"]
                and r[0] >= beat["cycle"]]
        if not report.check(offered and taken and done, f"HEARTBEAT of cycle {beat['cycle']} "
                            "offered, taken and answered"):
            continue
        print(f"MEASURED HEARTBEAT of cycle {beat['cycle']}: offered in {offered[0]}, taken "
              f"{taken[0] - offered[0]:+d}, answered {done[0] - offered[0]:+d}")
        report.check(done[0] - offered[0] <= answer_bound, f"HEARTBEAT of cycle {beat['cycle']} "
                     f"answered within {answer_bound} cycles of its offer "
                     f"(seen {done[0] - offered[0]})")

    # No new order starts later than the bound after the wish to kill, up to the release
    release = landings.get(("control", kill["release"]))
    starts = sorted(f["cycle"] for f in frames
                    if f["cycle"] >= wish and (release is None or f["cycle"] <= release))
    bound = wish + waits["kill_bound"]
    late = [s for s in starts if s > bound]
    landed = landings.get(("control", kill["cycle"]))
    print(f"MEASURED kill wished in {wish}, taken by the risk window in "
          f"{'none' if landed is None else f'{landed} ({landed - wish:+d})'}, "
          f"last /S/ before the release "
          f"{'none' if not starts else f'{starts[-1]} ({starts[-1] - wish:+d})'}, "
          f"{len(late)} late, bound +{waits['kill_bound']}")
    report.check(not late, f"no new /S/ word after the wish to kill +{waits['kill_bound']} = "
                 f"{bound}" + (f" ({len(late)} in {late[0]} to {late[-1]})" if late else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    sys.argv = [sys.argv[0], str(args.run_dir)]
    status = check_run.main()

    meta = dict(line.split(None, 1) for line in (args.run_dir / "meta.txt").read_text().splitlines())
    case_dir = pathlib.Path(meta["case"].strip())
    if not case_dir.is_absolute():
        case_dir = check_run.REPO / case_dir
    case = scenario.load(case_dir)
    report = check_run.Report()
    frames = [f for f in check_run.decode_port(args.run_dir / "ord_words.txt")
              if not f.get("stray")]
    landings = check_run.window_landings(report, args.run_dir, case)
    check_waits(report, args.run_dir, case, frames, landings)
    print(f"held access checks: {report.passes} passed, {report.failures} failed")

    # The case's own cover points stand only when every check passed
    if report.failures:
        covers = args.run_dir / "cover.txt"
        own = set(case.config.get("covers", []))
        kept = [name for name in covers.read_text().split() if name not in own]
        covers.write_text("".join(f"{name}\n" for name in kept))
    return 1 if status or report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
