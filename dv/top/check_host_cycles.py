#!/usr/bin/env python3
"""Post-check of host table accesses beside live traffic: the common checks, then each access's
answer against the cycles the book's host rule gives it."""

import argparse
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_run  # noqa: E402
from tbt_model import risk, scenario  # noqa: E402

# Host cycles that each kind of access takes before it answers, and the most one of them waits
# past W under the hold while only one live context shows live tokens, which never come in two
# cycles in a row. A slot commit answers in D+1 and its refresh follows the answer, so only the
# old-entry read moves the answer.
HOST_CYCLES = {"read": 1, "commit": 1, "commit_refresh": 1}
WAIT_PER_HOST_CYCLE = 2
# A beat shown in cycle 3 of the main path is taken by the extractor
BEAT_TAKEN = 3
# The book's bound on one host cycle's wait: ceil(P/8) + 5 with P the payload bytes still to come
# of the live frame that ends first
BOUND_BEATS = 8
BOUND_SLACK = 5


def book_bound(wait_from, frames):
    """The book's bound on R - W for a wait from `wait_from`."""
    held = []
    for frame in frames:
        taken = [frame.payload_byte_cycle(i) + BEAT_TAKEN for i in range(len(frame.payload))]
        if taken and taken[0] <= wait_from <= taken[-1]:
            held.append(sum(1 for cycle in taken if cycle >= wait_from))
    if len(held) < 2:
        return 2
    return -(-min(held) // BOUND_BEATS) + BOUND_SLACK


def host_waits(model, accesses, latency):
    """Cycles by which each access answers later than on an idle port, by the model's host
    cycles for a register port latency of `latency`. The model still places every refresh,
    because its hold moves the tokens that later accesses wait for."""
    ordered = sorted(accesses, key=lambda a: a["issued"])
    requests = [(a["issued"] + latency, a["kind"]) for a in ordered]
    waits = {}
    for access, (wait_from, _), (table, _) in zip(ordered, requests,
                                                 model.host_accesses(requests)):
        waits[access["name"]] = table - wait_from
    return waits


def answers(run_dir):
    """(cycle logged, address, value) of every write the register driver finished."""
    found = []
    for line in (run_dir / "axil_log.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] == "W":
            found.append((int(fields[0]), int(fields[2], 16), int(fields[3], 16)))
    return found


def check_accesses(report, run_dir, case):
    accesses = case.config.get("host_cycles", [])
    if not report.check(accesses, "the case lists its host accesses"):
        return
    low, high = case.config["host_latencies"]
    latencies = range(low, high + 1)
    model = risk.model(case)
    frames = [d.frame for d in model.deliveries if d.source == "live" and d.timed]
    logged = answers(run_dir)
    delays = {}
    for access in accesses:
        done = [cycle for cycle, address, value in logged if address == access["address"]
                and value == access["value"] and cycle >= access["issued"]]
        if report.check(done, f"{access['name']} answered"):
            delays[access["name"]] = done[0] - access["issued"]
    idle = {a["kind"]: delays.get(a["name"]) for a in accesses if a["idle"]}
    busy = [a for a in accesses if not a["idle"] and a["name"] in delays
            and idle.get(a["kind"]) is not None]
    if not report.check(len(busy) == len([a for a in accesses if not a["idle"]]),
                        "every access in traffic has its idle timing"):
        return

    # Each access waits past its idle timing by the cycles the rule gives, for one latency of the
    # register port that all of them share
    measured = {a["name"]: delays[a["name"]] - idle[a["kind"]] for a in busy}
    predicted = {latency: host_waits(model, busy, latency) for latency in latencies}
    fits = [latency for latency in latencies
            if all(predicted[latency][a["name"]] == measured[a["name"]] for a in busy)]
    for access in busy:
        seen = measured[access["name"]]
        waits = sorted({predicted[latency][access["name"]] for latency in (fits or latencies)})
        print(f"MEASURED {access['name']}: answered {delays[access['name']]} cycles after its "
              f"scripted cycle, {seen} more than on an idle feed (rule {waits})")
        general = book_bound(access["issued"] + (fits or latencies)[0], frames)
        report.check(0 <= seen <= general, f"{access['name']} within the book's bound of "
                     f"{general} cycles (seen {seen})")

        # In these windows only line B shows live tokens (the generator checks it), so a run of
        # live tokens is one cycle long
        bound = HOST_CYCLES[access["kind"]] * WAIT_PER_HOST_CYCLE
        report.check(0 <= seen <= bound, f"{access['name']} waits at most {bound} cycles for "
                     f"line B's live tokens (seen {seen})")
    if report.check(fits, "one register port latency puts every answer in the cycle of the book's "
                    "host rule" + (f" (latencies {fits[0]} to {fits[-1]})" if fits else "")):
        print(f"MEASURED register port to book: {fits[0]} to {fits[-1]} cycles fit")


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
    check_accesses(report, args.run_dir, case)
    print(f"host cycle checks: {report.passes} passed, {report.failures} failed")

    # The case's own cover points stand only when every check passed
    if report.failures:
        covers = args.run_dir / "cover.txt"
        own = set(case.config.get("covers", []))
        kept = [name for name in covers.read_text().split() if name not in own]
        covers.write_text("".join(f"{name}\n" for name in kept))
    return 1 if status or report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
