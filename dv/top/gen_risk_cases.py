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
# Some cases load more than twenty instruments, so traffic starts later than in the base cases
TRAFFIC_START = 12000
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
    # A start settled by the run leaves ORDERS_SENT to the port comparison
    names = ["ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"]
    if model.uncertain:
        names.remove("ORDERS_SENT")
    for name in names:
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
    case.config["kills"] = [(kill, release)]
    host.risk_status(release + 100)
    send(case, 1003, [quote(leg_a(5), BID_A + STEP)], release + 300, tag="released")
    cycle = host.position(release + 500, leg_a(5))
    host.counts(cycle)
    return finish(case, host, release + 600)


def case_kill_sweep():
    """Eighteen kills, one cycle later each time against the queued orders' start decisions, so
    that one of them lands in the last cycle in which an order may still start."""
    case = scenario.Scenario("risk_kill_sweep", GENERATOR, risk_config(num_pairs=4))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4))
    cycle = TRAFFIC_START + 300
    kills = []
    for episode in range(18):
        if episode:
            for pair in range(4):
                host.command(cycle - 300 + 10 * pair, pair, CMD_FORCE_STATE, engine.FLAT)
            send(case, 1000 + 2 * episode, [quote(leg_a(p), BID_A) for p in range(4)],
                 cycle - 200, tag=f"rearm{episode}_")
        cycle0 = stop_traffic(case, host, range(4), cycle, 1001 + 2 * episode)

        # The fourth order starts in cycle0 + 80 and the fifth decides in cycle0 + 95
        kill = cycle0 + 84 + episode
        host.write(kill, "CONTROL", risk.CONTROL_KILL, op="control", value=risk.CONTROL_KILL,
                   tolerant=True)
        release = kill + 200
        host.control(release, 0)
        kills.append((kill, release))
        cycle += 800
    case.config["kills"] = kills
    host.counts(cycle)
    return finish(case, host, cycle + 100)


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


# Limits and buckets

def lead_pair(config, pair, instrument_a, instrument_b, qty):
    base.add_pair(config, pair, instrument_a, instrument_b, mode=engine.MODE_LEAD_LEG, qty_a=qty)


def case_limits():
    """Notional, collar, position and size failures, then the position check across messages
    (60 + 60 against 100 from messages three cycles apart, and from two lanes of one message)."""
    config = risk_config()
    for pair, (instrument_a, instrument_b) in enumerate(((20, 21), (22, 23), (24, 25), (26, 27))):
        base.add_pair(config, pair, instrument_a, instrument_b)
    limits = config["instruments"]
    # A short entry sells 10 of leg A at 10009
    limits["20"]["limits"]["max_notional"] = 10 * 10009 - 1
    limits["22"]["limits"]["collar"] = 1
    limits["24"]["limits"]["max_position"] = 9
    limits["26"]["limits"]["max_qty"] = 9

    # Instrument 30 is leg A of pairs 4, 5 and 6, instrument 40 of pairs 7 and 8
    lead_pair(config, 4, 30, 31, 60)
    lead_pair(config, 5, 30, 33, 60)
    lead_pair(config, 6, 30, 35, 30)
    lead_pair(config, 7, 40, 41, 60)
    lead_pair(config, 8, 40, 43, 60)
    for instrument in (30, 40):
        limits[str(instrument)]["limits"]["max_position"] = 100
    case = scenario.Scenario("risk_limits", GENERATOR, config)
    host = Host(case)
    base.both_lines(case, 0, base.load_book(1000, [20, 22, 24, 26, 30, 40],
                                            [21, 23, 25, 27, 31, 33, 35, 41, 43]),
                    TRAFFIC_START, tag="book")

    # One message a pair, each failing its own check
    send(case, 1001, [quote(instrument, BID_A + STEP) for instrument in (20, 22, 24, 26)],
         TRAFFIC_START + 300, tag="limits")

    # Leg B quotes put z at -2.5, so each pair buys 30: M1 passes, M2 three cycles later fails,
    # M3 six cycles after M1 sees M1's order in the queue and passes
    long_quote = BID_B + 2 * STEP
    send(case, 1002, [quote(31, long_quote), quote(33, long_quote), quote(35, long_quote)],
         TRAFFIC_START + 600, tag="r2_")

    # One quote on 40: lane 0 (pair 8) sells 60 and passes, lane 3 (pair 7) fails
    send(case, 1003, [quote(40, BID_A + STEP)], TRAFFIC_START + 900, tag="lanes")

    cycle = TRAFFIC_START + 1200
    for instrument in (20, 21, 22, 24, 26, 30, 40):
        cycle = host.position(cycle, instrument)
    host.counts(cycle)
    case.config["covers"] = ["risk_cross_message_position"]
    return finish(case, host, cycle + 100)


def case_tokens():
    """Buckets frozen after the load: a pair runs dry on its exit and re-entry, the global
    bucket runs dry across lanes of one message, and a refill lets the next action pass."""
    config = risk_config(num_pairs=8)
    for pair, lane_row in ((9, 2), (10, 2)):
        lead_pair(config, pair, 50, 51 + 2 * (pair - 9), 10)
    case = scenario.Scenario("risk_tokens", GENERATOR, config)
    host = Host(case)
    freeze_buckets(host, global_depth=6, pair_depth=2)
    config["risk"].update(global_level=6, pair_level=2)
    base.both_lines(case, 0, base.load_book(1000, [leg_a(p) for p in range(8)] + [50],
                                            [leg_b(p) for p in range(8)] + [51, 53]),
                    TRAFFIC_START, tag="book")
    t = TRAFFIC_START
    seq = iter(range(1001, 1100))

    # Pair 0: entry, fill, exit, fill, rearm, then the re-entry finds its bucket empty
    send(case, next(seq), [quote(leg_a(0), BID_A + STEP)], t + 300, tag="entry")
    host.command(t + 600, 0, CMD_CONFIRM_FILL)
    send(case, next(seq), [quote(leg_a(0), BID_A)], t + 900, tag="exit")
    host.command(t + 1200, 0, CMD_CONFIRM_FILL)
    send(case, next(seq), [quote(leg_a(0), BID_A, size=60)], t + 1500, tag="rearm")
    send(case, next(seq), [quote(leg_a(0), BID_A + STEP)], t + 1800, tag="dry")
    host.levels(t + 2000, pairs=(0, 1))

    # Pairs 1 to 3 take three of the four global tokens left, then lane 1 of one message takes
    # the last and lane 2 fails
    send(case, next(seq), [quote(leg_a(p), BID_A + STEP) for p in (1, 2, 3)], t + 2100,
         tag="three")
    send(case, next(seq), [quote(50, BID_A + STEP)], t + 2400, tag="race")
    send(case, next(seq), [quote(leg_a(4), BID_A + STEP)], t + 2700, tag="global_dry")
    host.levels(t + 3000, pairs=(1, 4, 9, 10))

    # Refill at a period of one, frozen again: pair 5 passes
    cycle = host.write(t + 3100, "GLOBAL_PERIOD", 1, op="global_period", value=1)
    host.write(t + 3300, "GLOBAL_PERIOD", 0, op="global_period", value=0)
    send(case, next(seq), [quote(leg_a(5), BID_A + STEP)], t + 3500, tag="refilled")
    cycle = host.levels(t + 3800, pairs=(5,))
    host.counts(cycle)
    return finish(case, host, cycle + 100)


def case_verify_dr4():
    """Verify mode with four two-leg actions queued behind a bad FCS: the queue empties at the
    verdict, and positions and buckets read right after hold no trace of them."""
    case = scenario.Scenario("risk_verify_dr4", GENERATOR, risk_config(num_pairs=6, verify=True))
    host = Host(case)
    freeze_buckets(host, global_depth=30, pair_depth=3)
    case.config["risk"].update(global_level=30, pair_level=3)
    rng = random.Random(43)
    base.book_for(case, 1000, TRAFFIC_START, range(6))
    t = TRAFFIC_START

    good = [quote(leg_a(p), BID_A + STEP) for p in (0, 1)] + base.filler(6, rng)
    send(case, 1001, good, t + 300, tag="good")

    # Four triggers, then 30 messages of filler, so the queue is full of waiting orders well
    # before the verdict
    quotes = [quote(leg_a(p), BID_A + STEP) for p in (2, 3, 4, 5)] + base.filler(30, rng)
    bad = send(case, 1002, quotes, t + 700, tag="bad", a_error="fcs", b_copy=False)
    last_push = price_cycle(bad, 3) + risk.PUSH
    verdict = bad.end_cycle() + 1
    queued_read = last_push + 10
    assert queued_read + risk.HOST_LANDING + 2 < verdict
    host.read(queued_read, "ORDER_STATUS", 8, mask=0x1F)

    cycle = host.read(verdict + 3, "ORDER_STATUS", 0, mask=0x1F)
    cycle = host.levels(cycle, pairs=(2, 5))
    for instrument in (leg_a(2), leg_b(2), leg_a(5), leg_a(0)):
        cycle = host.position(cycle, instrument)

    # The good copy: the same four pairs trade from committed state
    again = send(case, 1002, quotes, t + 1100, tag="again")
    cycle = again.end_cycle() + 300
    cycle = host.levels(cycle, pairs=(2, 5))
    for instrument in (leg_a(2), leg_b(2), leg_a(5)):
        cycle = host.position(cycle, instrument)
    host.counts(cycle)
    case.config["covers"] = ["verify_queue_clear"]
    return finish(case, host, cycle + 100)


# Host pair commands

def case_pair_commands():
    """Confirm fill, reject, clear halt and force state, pending timeouts, and a confirm fill
    inside an open epoch that ends bad and one that ends good."""
    config = risk_config(num_pairs=0)
    for pair in range(7):
        changes = {}
        if pair == 0:
            changes["cooldown"] = 1500
        if pair in (2, 4):
            changes["pending_timeout"] = 600 if pair == 2 else 400
        base.add_pair(config, pair, leg_a(pair), leg_b(pair), **changes)
    case = scenario.Scenario("risk_pair_commands", GENERATOR, config)
    host = Host(case)
    rng = random.Random(47)
    base.book_for(case, 1000, TRAFFIC_START, range(7))
    t = TRAFFIC_START
    up = BID_A + STEP
    datagrams = []

    # Entries of pairs 0, 2, 5 and 6; pair 1 halted, pair 3 forced long, pair 4 forced pending
    host.command(t + 100, 1, CMD_FORCE_STATE, engine.HALTED)
    host.command(t + 110, 3, CMD_FORCE_STATE, engine.LONG)
    host.command(t + 120, 4, CMD_FORCE_STATE, engine.ENTRY_PENDING)
    host.status(t + 200, 3, engine.LONG, direction_bit=True)
    datagrams.append((t + 300, [quote(leg_a(p), up) for p in (0, 2, 5, 6)], "entries"))
    datagrams.append((t + 400, [quote(leg_a(1), up)], "halted"))
    host.status(t + 500, 0, engine.ENTRY_PENDING)
    host.status(t + 510, 1, engine.HALTED)

    # Pair 0: fill, exit, reject, exit again, fill, then the cooldown holds a re-entry back
    host.command(t + 600, 0, CMD_CONFIRM_FILL)
    host.status(t + 650, 0, engine.SHORT, direction_bit=True)
    datagrams.append((t + 900, [quote(leg_a(0), BID_A), quote(leg_a(3), BID_A)], "exits"))
    host.status(t + 1100, 0, engine.EXIT_PENDING)
    host.status(t + 1110, 3, engine.EXIT_PENDING)
    host.command(t + 1200, 0, CMD_REJECT)
    host.status(t + 1250, 0, engine.SHORT)
    datagrams.append((t + 1500, [quote(leg_a(0), BID_A, size=70)], "exit_again"))
    host.command(t + 1800, 0, CMD_CONFIRM_FILL)
    host.status(t + 1850, 0, engine.FLAT)
    datagrams.append((t + 2000, [quote(leg_a(0), BID_A, size=80)], "rearm"))
    datagrams.append((t + 2300, [quote(leg_a(0), up)], "cooling"))
    datagrams.append((t + 3600, [quote(leg_a(0), up, size=90)], "cooled"))

    # Pair 1: cleared, then it must rearm before it enters
    host.command(t + 700, 1, CMD_CLEAR_HALT)
    host.status(t + 750, 1, engine.FLAT)
    datagrams.append((t + 1000, [quote(leg_a(1), up, size=60)], "disarmed"))
    datagrams.append((t + 1300, [quote(leg_a(1), BID_A)], "arm1"))
    datagrams.append((t + 1600, [quote(leg_a(1), up)], "enter1"))

    # Pairs 2 and 4 time out into HALTED; pair 2 is cleared again
    host.status(t + 1120, 2, engine.HALTED)
    host.status(t + 1130, 4, engine.HALTED)
    host.command(t + 1400, 2, CMD_CLEAR_HALT)
    host.status(t + 1450, 2, engine.FLAT)

    # Pair 5: the fill lands inside a long bad frame that moved the pair's leg, pair 6 inside a
    # long good one; both fills stand after the verdict and both pairs exit afterwards
    for pair, cycle in ((5, t + 2600), (6, t + 3000)):
        quotes = [quote(leg_a(pair), up, size=55)] + base.filler(50, rng)
        datagrams.append((cycle, quotes, f"open{pair}_"))
    datagrams.append((t + 3300, [quote(leg_a(5), BID_A), quote(leg_a(6), BID_A)], "exit56"))

    seq = 1001
    for cycle, quotes, tag in sorted(datagrams, key=lambda d: d[0]):
        bad = tag == "open5_"
        frame = send(case, seq, quotes, cycle, tag=tag, a_error="fcs" if bad else None,
                     b_copy=not bad)
        if not bad:
            seq += 1
        if tag.startswith("open"):
            pair = int(tag[4])
            fill = price_cycle(frame, 0) + 60
            assert fill + risk.HOST_LANDING < frame.end_cycle()
            host.command(fill, pair, CMD_CONFIRM_FILL)
            host.status(frame.end_cycle() + 20, pair, engine.SHORT, direction_bit=True)
    case.config["covers"] = ["confirm_fill_open_epoch"]
    return finish(case, host, t + 3900)


def case_swap_traffic():
    """New banks for pairs 0 to 2 are staged and swapped in while both lines carry back-to-back
    datagrams: triggers before the swap use the old banks, after it the new ones."""
    config = risk_config(num_pairs=6)
    for pair in range(3):
        config["pairs"][str(pair)]["entry"] = 3 * Q16
    case = scenario.Scenario("risk_swap_traffic", GENERATOR, config)
    host = Host(case)
    rng = random.Random(53)
    base.book_for(case, 1000, TRAFFIC_START, range(6))
    up = BID_A + STEP

    # Back-to-back datagrams of 30 messages; the triggers ride in datagrams 1 and 12
    cycle = TRAFFIC_START + 300
    frames = []
    for index in range(14):
        quotes = base.filler(30, rng)
        if index == 1:
            quotes[5:5] = [quote(leg_a(p), up) for p in (0, 1, 2, 3)]
        if index == 12:
            quotes[5:5] = [quote(leg_a(p), up, size=60) for p in (0, 1, 2, 4)]
        first = send(case, 1001 + index, quotes, cycle, tag=f"load{index}_",
                     lane=4 * (index % 2))
        frames.append(first)
        cycle = first.end_cycle() + 2

    # Staging and commits from datagram 2 on, the swap in the middle of datagram 9
    new_bank = dict(config["pairs"]["0"], entry=2 * Q16, qty_a=20, qty_b=7, aggression=2)
    stage = frames[1].end_cycle() + 20
    for pair in range(3):
        bank = dict(new_bank, leg_a=leg_a(pair), leg_b=leg_b(pair))
        for name, value in regprog.lane_words(bank):
            stage = host.write(stage, name, value)
        stage = host.write(stage, "PAIR_CONTROL", regprog.PAIR_COMMIT | regprog.PAIR_SWAP_REQUEST,
                           index=pair)
    swap = (frames[9].cycle + frames[9].end_cycle()) // 2
    assert stage < swap and swap + risk.HOST_LANDING < frames[12].cycle
    host.write(swap, "SWAP", 1)
    case.config["swaps"] = [{"cycle": swap + risk.HOST_LANDING,
                             "pairs": {str(p): dict(new_bank, leg_a=leg_a(p), leg_b=leg_b(p))
                                       for p in range(3)}}]
    cycle = host.read(cycle + 300, "PAIR_QTY_A", 20, index=0)
    cycle = host.read(cycle, "PAIR_ENTRY", 2 * Q16, index=2)
    cycle = host.read(cycle, "PAIR_QTY_A", 10, index=4)
    host.counts(cycle)
    case.config["covers"] = ["swap_under_load"]
    return finish(case, host, cycle + 100)


CASE_BUILDERS = {
    "risk_kill": case_kill,
    "risk_kill_sweep": case_kill_sweep,
    "risk_heartbeat": case_heartbeat,
    "risk_limits": case_limits,
    "risk_tokens": case_tokens,
    "risk_verify_dr4": case_verify_dr4,
    "risk_pair_commands": case_pair_commands,
    "risk_swap_traffic": case_swap_traffic,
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
