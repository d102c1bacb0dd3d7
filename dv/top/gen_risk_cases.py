#!/usr/bin/env python3
"""Generate the risk gate and pair command cases in dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
from gen_cases import BID_A, BID_B, STEP, Q16, Q24, leg_a, leg_b  # noqa: E402
from tbt_model import engine, feed, regprog, risk, scenario  # noqa: E402

GENERATOR = "dv/top/gen_risk_cases.py"
CASES = base.CASES
TRAFFIC_START = base.TRAFFIC_START
# Timed register lines are issued this far apart, so each one starts on its own cycle
LINE_SPACING = 10
# Bucket periods are frozen this long before the traffic
FREEZE = 2000

CMD_CONFIRM_FILL = risk.CMD_CONFIRM_FILL
CMD_REJECT = risk.CMD_REJECT
CMD_CLEAR_HALT = risk.CMD_CLEAR_HALT
CMD_FORCE_STATE = risk.CMD_FORCE_STATE


class Host:
    """Register lines at fixed cycles, with the state changes the model must know about."""

    def __init__(self, case):
        self.case = case
        self.lines = []
        case.config.setdefault("timeline", [])

    def write(self, cycle, name, word, index=0, **action):
        self.lines.append((cycle, "W", name, word, index, None))
        if action:
            self.case.config["timeline"].append(dict(action, cycle=cycle))
        return cycle + LINE_SPACING

    def read(self, cycle, name, expect, mask=0xFFFFFFFF, index=0):
        """`expect` is a value or a function of the model after its run."""
        self.lines.append((cycle, "R", name, expect, index, mask))
        return cycle + LINE_SPACING

    # Register groups
    def control(self, cycle, value):
        return self.write(cycle, "CONTROL", value, op="control", value=value)

    def heartbeat(self, cycle):
        return self.write(cycle, "HEARTBEAT", 1, op="heartbeat")

    def command(self, cycle, pair, command, state=0):
        return self.write(cycle, "PAIR_COMMAND", command | (state << 4), index=pair, op="command",
                          pair=pair, command=command, state=state)

    def adjust(self, cycle, instrument, qty):
        cycle = self.write(cycle, "ADJUST_QTY", qty & 0xFFFFFFFF)
        return self.write(cycle, "ADJUST_COMMIT", instrument, op="adjust", instrument=instrument,
                          qty=qty)

    def position(self, cycle, instrument):
        at = cycle
        cycle = self.write(cycle, "POS_READ", instrument)
        return self.read(cycle, "POS_DATA", lambda m: m.position_at(instrument, at) & 0xFFFFFFFF)

    def status(self, cycle, pair, state, direction_bit=False):
        mask = 0x7 | (0x8 if direction_bit else 0)
        name = f"status_{pair}_{cycle}"
        self.case.config["timeline"].append({"cycle": cycle, "op": "snapshot", "name": name})

        def expect(model):
            seen, direction = model.snapshots[name]["pairs"][pair]
            if seen != state:
                raise risk.ModelError(f"pair {pair} at {cycle}: model has state "
                                      f"{engine.STATE_NAME[seen]}, case expects "
                                      f"{engine.STATE_NAME[state]}")
            return state | (0x8 if direction < 0 else 0)
        return self.read(cycle, "PAIR_STATUS", expect, mask=mask, index=pair)

    def levels(self, cycle, pairs=()):
        cycle = self.read(cycle, "GLOBAL_LEVEL", lambda m: m.levels_at(cycle))
        for pair in pairs:
            at = cycle
            cycle = self.read(cycle, "PAIR_LEVEL", lambda m, p=pair, c=at: m.levels_at(c, p),
                              index=pair)
        return cycle

    def risk_status(self, cycle):
        return self.read(cycle, "STATUS", lambda m: m.status_at(cycle), mask=0x3)

    def counts(self, cycle):
        cycle = self.read(cycle, "PASS_COUNT", lambda m: m.counts_at(cycle)[0])
        return self.read(cycle, "FAIL_COUNT", lambda m: m.counts_at(cycle)[1])

    def emit(self, model):
        prog = regprog.Programmer(self.case)
        last = 0
        for cycle, op, name, value, index, mask in sorted(self.lines, key=lambda line: line[0]):
            if cycle - last < LINE_SPACING:
                raise risk.ModelError(f"register line {name} at {cycle} follows another at {last}")
            last = cycle
            if op == "W":
                prog.write(name, value, index=index, cycle=cycle)
            else:
                value = value(model) if callable(value) else value
                prog.read(name, value, mask=mask, index=index, cycle=cycle)


def risk_config(num_pairs=0, verify=False, **risk_settings):
    config = base.base_config(num_pairs=num_pairs, verify=verify)
    config["model"] = "risk"
    config["risk"] = dict(risk_settings)
    return config


def freeze_buckets(host, global_depth=None, pair_depth=None):
    """Fill the buckets at a period of one during the load, then stop refilling."""
    config = host.case.config["risk"]
    cycle = TRAFFIC_START - FREEZE
    if global_depth is not None:
        config.update(global_depth=global_depth, global_period=1)
        host.case.config["timeline"].append({"cycle": 0, "op": "global_period", "value": 1})
        cycle = host.write(cycle, "GLOBAL_PERIOD", 0, op="global_period", value=0)
    if pair_depth is not None:
        config.update(pair_depth=pair_depth, pair_period=1)
        host.case.config["timeline"].append({"cycle": 0, "op": "pair_period", "value": 1})
        cycle = host.write(cycle, "PAIR_PERIOD", 0, op="pair_period", value=0)
    return cycle


def price_cycle(transfer, index, two_sided=False):
    """Cycle 0 of message `index` of a datagram of 24-byte messages."""
    template = feed.TWO_SIDED if two_sided else feed.ONE_SIDED
    offset = feed.udp_payload_offset(transfer.frame) + feed.HEADER_BYTES + \
        feed.MSG_BYTES * index + template.price_end()
    return transfer.byte_cycle(offset)


def quote(instrument, price, side=0, size=50):
    return feed.Quote(instrument, side=side, price=price, size=size)


def send(case, seq, quotes, cycle, tag, **options):
    first, _ = base.both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle, tag=tag, **options)
    return first


def finish(case, host, last_cycle):
    """Tables first, then the timed lines with the model's values, then the closing reads."""
    case.end_cycle = last_cycle + 600
    regprog.program(case)
    assert len(case.script) * base.CYCLES_PER_ACCESS < TRAFFIC_START - FREEZE, \
        "timed lines start before the tables are loaded"
    model = risk.model(case)
    host.emit(model)
    counters = model.expected.counters
    prog = regprog.Programmer(case)
    cycle = case.end_cycle - base.CLOSING_READS
    for name in ("ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"):
        prog.read(name, counters[name], cycle=cycle)
        cycle = 0
    if counters["FIRST_LATENCY"] is not None:
        prog.read("TIME_HIST_MIN", counters["FIRST_LATENCY"], mask=0xFFFF)
    return case


# Kill and heartbeat

def stop_traffic(case, host, pairs, cycle, seq):
    """One datagram triggers four pairs, so eight orders queue 18 cycles apart."""
    quotes = [quote(leg_a(pair), BID_A + STEP) for pair in pairs]
    first = send(case, seq, quotes, cycle, tag=f"queue{seq}_")
    return price_cycle(first, 0)


def case_kill():
    """Kill lands while the fourth of eight queued orders is on the wire."""
    case = scenario.Scenario("risk_kill", GENERATOR, risk_config(num_pairs=6))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(6))
    cycle0 = stop_traffic(case, host, range(4), TRAFFIC_START + 300, 1001)

    # The fourth order starts in cycle0 + 80 and the fifth would decide in cycle0 + 95
    kill = cycle0 + 80
    host.control(kill, risk.CONTROL_KILL)
    case.config["kill_write"] = kill

    # While killed: a trigger fails with the kill bit, positions hold the sent orders only
    after = kill + 300
    send(case, 1002, [quote(leg_a(4), BID_A + STEP)], after, tag="killed")
    cycle = host.risk_status(after + 200)
    for instrument in (leg_a(0), leg_b(0), leg_a(1), leg_b(1), leg_a(2), leg_b(3)):
        cycle = host.position(cycle, instrument)
    cycle = host.counts(cycle)

    # Released: pair 5 trades and both sessions continue their sequence
    release = after + 600
    host.control(release, 0)
    case.config["kill_release"] = release
    host.risk_status(release + 100)
    send(case, 1003, [quote(leg_a(5), BID_A + STEP)], release + 300, tag="released")
    cycle = host.position(release + 500, leg_a(5))
    host.counts(cycle)
    return finish(case, host, release + 600)


def case_heartbeat():
    """The heartbeat lapses while the fourth of eight queued orders is on the wire."""
    window = 1500
    config = risk_config(num_pairs=7, heartbeat_window=window)
    case = scenario.Scenario("risk_heartbeat", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(7))

    # Beats every 1000 cycles while the heartbeat is enabled, then none
    beat = host.heartbeat(TRAFFIC_START - 1000)
    host.control(beat, risk.CONTROL_HEARTBEAT)
    beats = [TRAFFIC_START - 100, TRAFFIC_START + 900]
    for cycle in beats:
        host.heartbeat(cycle)
    trade = send(case, 1001, [quote(leg_a(4), BID_A + STEP)], TRAFFIC_START + 300, tag="beating")
    lapse = beats[-1] + window + 1
    case.config["lapse_beat"] = beats[-1]

    # Eight orders queued so that the lapse lands on the fourth one's wire time
    first = price_cycle(trade, 0)
    cycle0 = lapse - 80
    first_transfer_cycle = cycle0 - (price_cycle(trade, 0) - trade.cycle)
    assert first_transfer_cycle > first + 200
    stop_traffic(case, host, range(4), first_transfer_cycle, 1002)

    # Lapsed: a trigger fails with the heartbeat bit, STATUS shows the lapse
    after = lapse + 300
    send(case, 1003, [quote(leg_a(5), BID_A + STEP)], after, tag="lapsed")
    host.risk_status(after + 200)
    host.counts(after + 220)

    # A beat ends the lapse and pair 6 trades
    host.heartbeat(after + 400)
    host.risk_status(after + 500)
    send(case, 1004, [quote(leg_a(6), BID_A + STEP)], after + 700, tag="beating_again")
    host.heartbeat(after + 900)
    cycle = host.position(after + 1000, leg_a(6))
    host.counts(cycle)
    return finish(case, host, after + 1100)


CASE_BUILDERS = {
    "risk_kill": case_kill,
    "risk_heartbeat": case_heartbeat,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        case.save(args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    main()
