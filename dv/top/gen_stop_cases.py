#!/usr/bin/env python3
"""Generate the cases in which a kill, a heartbeat lapse and a risk gate parity error meet."""

import argparse
import pathlib
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

import gen_cases as base  # noqa: E402
import gen_flow_cases as flow_cases  # noqa: E402
import gen_risk_cases as risk_cases  # noqa: E402
from gen_bound_cases import OfferingHost  # noqa: E402
from gen_cases import BID_A, STEP, leg_a  # noqa: E402
from gen_risk_cases import TRAFFIC_START, WINDOW_RISK  # noqa: E402
from tbt_model import risk, scenario  # noqa: E402

GENERATOR = "dv/top/gen_stop_cases.py"
CASES = base.CASES

WINDOW = 100
CONTROL_BOTH = risk.CONTROL_KILL | risk.CONTROL_HEARTBEAT
INJECT_GLOBAL_BUCKET = 1 << 4
DEPTH = 0xFFFF

# The orders of one datagram start 18 cycles apart, the fourth 80 cycles after its price
FOURTH_START = 80

# The window takes the GLOBAL_DEPTH write in g = h+W+1-offset before a lapse, and the kill
# `spacing` cycles after the write. EVT_PARITY is raised in g+2, so offset 2 raises it with the
# lapse and spacing 2 with the kill. The other placings raise it up to two cycles after the stop
# event and up to four cycles before it.
LAPSE_OFFSETS = range(7)
KILL_SPACINGS = (2, 3, 4, 5)

# The order builder answers HEADER_COMMIT 23 cycles after its request, and risk window writes are
# taken beside it in the cycle they are offered
HELD_SESSION = 0
HELD_TO_DEPTH = 4


def stop_config(name, num_pairs, **risk_settings):
    config = risk_cases.risk_config(num_pairs=num_pairs, **risk_settings)
    config["evt_ready"] = [(0, 100)]
    return scenario.Scenario(name, GENERATOR, config)


def bucket_fault(case, cycle, repair):
    """A GLOBAL_DEPTH write stored with bad parity stops every pair until it is written again.
    Its EVT_PARITY is tied to the write, so the model pushes it three cycles after the window
    takes the write."""
    case.config["timeline"].append({"cycle": cycle, "op": "risk_fault", "end": repair,
                                    "pairs": "all", "exact": False})
    case.config["timeline"].append({"cycle": cycle, "op": "risk_fault_event",
                                    "write": "depth_write"})


def case_kill_at_lapse():
    """The kill is taken by the risk window in h+W+1, so the switch is set and the lapse shows in
    the same cycle. Both events must leave, lapse first, and the fourth of eight queued orders
    has its start word in h+W+4, the last cycle both bounds allow."""
    case = stop_config("risk_kill_at_lapse", 6, heartbeat_window=WINDOW)
    host = risk_cases.Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(6))

    beat = TRAFFIC_START + 1000
    host.read(beat - 100, "CTRL_EVT_OVERFLOW", 0)
    host.control(beat - 50, risk.CONTROL_HEARTBEAT)
    # Without the run's landings an order start near either stop may go both ways
    host.write(beat, "HEARTBEAT", 1, op="heartbeat", tolerant=True)
    kill = beat + WINDOW + 1
    host.write(kill, "CONTROL", CONTROL_BOTH, op="control", value=CONTROL_BOTH, tolerant=True)

    # The window takes the beat in h = beat + 1, so h+W+4 is kill + 4
    quotes = [risk_cases.quote(leg_a(pair), BID_A + STEP) for pair in range(4)]
    cycle0 = kill + 4 - FOURTH_START
    risk_cases.send(case, 1001, quotes, cycle0 - risk_cases.price_offset(quotes), tag="queue")

    # Stopped: STATUS, no dropped event, a trigger that fails with both bits
    after = kill + 200
    host.risk_status(after)
    host.read(after + 20, "CTRL_EVT_OVERFLOW", 0)
    risk_cases.send(case, 1002, [risk_cases.quote(leg_a(4), BID_A + STEP)], after + 100,
                    tag="stopped")
    host.counts(after + 300)

    # A beat ends the lapse and CONTROL = 0 the kill, then pair 5 trades
    release = after + 500
    host.heartbeat(release)
    host.control(release + 20, 0)
    host.risk_status(release + 100)
    risk_cases.send(case, 1003, [risk_cases.quote(leg_a(5), BID_A + STEP)], release + 200,
                    tag="released")
    cycle = host.position(release + 400, leg_a(5))
    cycle = host.counts(cycle)
    host.read(cycle, "CTRL_EVT_OVERFLOW", 0)
    case.config["kills"] = [(kill, release + 20)]
    case.config["lapse_beats"] = [beat]
    case.config["meetings"] = [{"what": "kill at lapse", "beat": beat, "kill": kill}]
    return risk_cases.finish(case, host, release + 500)


def case_parity_at_lapse():
    """GLOBAL_DEPTH written with bad parity a little before each of seven heartbeat lapses, one
    cycle earlier each time, so that its EVT_PARITY is raised from two cycles after the lapse to
    four cycles before it. Every EVT_PARITY and every EVT_HEARTBEAT_LAPSE must leave, EVT_PARITY
    first when they are raised together. Each lapse ends with the next beat, and the bucket is
    written again after it."""
    case = stop_config("risk_parity_at_lapse", 2, heartbeat_window=WINDOW)
    host = risk_cases.Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(2))

    beat = TRAFFIC_START + 1000
    host.read(beat - 100, "CTRL_EVT_OVERFLOW", 0)
    host.control(beat - 50, risk.CONTROL_HEARTBEAT)
    meetings = []
    repair = None
    for offset in LAPSE_OFFSETS:
        host.heartbeat(beat)
        if repair is not None:
            host.write(repair, "GLOBAL_DEPTH", DEPTH)

        # The window takes the beat in h = beat + 1 and the write in h+W+1-offset
        write = beat + 1 + WINDOW - offset
        host.write(write - 12, "PARITY_INJECT", INJECT_GLOBAL_BUCKET, window=WINDOW_RISK)
        host.write(write, "GLOBAL_DEPTH", DEPTH, op="depth_write", value=DEPTH)
        meetings.append({"what": "parity at lapse", "beat": beat, "write": write,
                         "offset": offset})
        host.risk_status(beat + WINDOW + 30)
        beat += WINDOW + 60
        repair = beat + 12
        bucket_fault(case, write, repair)

    host.heartbeat(beat)
    host.write(repair, "GLOBAL_DEPTH", DEPTH)
    host.control(beat + 30, 0)
    cycle = host.risk_status(beat + 100)
    cycle = host.read(cycle, "PARITY_FAULT", 0, mask=0xF)
    host.read(cycle, "CTRL_EVT_OVERFLOW", 0)
    case.config["meetings"] = meetings
    return risk_cases.finish(case, host, beat + 200)


def case_parity_at_kill():
    """GLOBAL_DEPTH written with bad parity and then the kill, both beside a HEADER_COMMIT that
    the order builder holds, so the risk window takes them 2 to 5 cycles apart. At a spacing of 2
    the EVT_PARITY is raised in the cycle the window takes the kill, and at 3 in the cycle before.
    Every EVT_PARITY and every EVT_KILL must leave, EVT_PARITY first when they are raised together.
    Each kill is taken back and the bucket written again before the next placing."""
    case = stop_config("risk_parity_at_kill", 2)
    host = OfferingHost(case)
    base.book_for(case, 1000, TRAFFIC_START, range(2))

    cycle = TRAFFIC_START + 1000
    host.read(cycle - 100, "CTRL_EVT_OVERFLOW", 0)
    cycle = host.header(cycle, HELD_SESSION)
    meetings = []
    kills = []
    for spacing in KILL_SPACINGS:
        host.write(cycle, "PARITY_INJECT", INJECT_GLOBAL_BUCKET, window=WINDOW_RISK)
        held = cycle + 20
        write = held + HELD_TO_DEPTH
        kill = write + spacing
        host.offer(held, "HEADER_COMMIT", HELD_SESSION)
        host.offer(write, "GLOBAL_DEPTH", DEPTH, op="depth_write", value=DEPTH)
        host.offer(kill, "CONTROL", risk.CONTROL_KILL, op="control", value=risk.CONTROL_KILL)
        meetings.append({"what": "parity at kill", "write": write, "kill": kill,
                         "spacing": spacing})
        host.risk_status(held + 80)
        release = held + 100
        host.control(release, 0)
        kills.append((kill, release))
        repair = release + 20
        host.write(repair, "GLOBAL_DEPTH", DEPTH)
        bucket_fault(case, write, repair)
        cycle = held + 200

    cycle = host.risk_status(cycle)
    cycle = host.read(cycle, "PARITY_FAULT", 0, mask=0xF)
    host.read(cycle, "CTRL_EVT_OVERFLOW", 0)
    case.config["kills"] = kills
    case.config["meetings"] = meetings
    return risk_cases.finish(case, host, cycle + 100)


CASE_BUILDERS = {
    "risk_kill_at_lapse": case_kill_at_lapse,
    "risk_parity_at_lapse": case_parity_at_lapse,
    "risk_parity_at_kill": case_parity_at_kill,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        flow_cases.save(case, args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    main()
