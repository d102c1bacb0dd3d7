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
from tbt_model import engine, feed, order, regprog, risk, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_risk_cases.py"
CASES = base.CASES
# Some cases load more than twenty instruments, so traffic starts later than in the base cases
TRAFFIC_START = 12000
# Timed register lines are issued this far apart, so each one starts on its own cycle
LINE_SPACING = 10
# Bucket periods are frozen this long before the traffic
FREEZE = 2000

WINDOW_BOOK = engine.UNIT["BOOK"]
WINDOW_LANE = engine.UNIT["LANE"]
WINDOW_RISK = engine.UNIT["RISK"]
WINDOW_ORDER = engine.UNIT["ORDER"]

# Book PARITY_INJECT bits of the instrument entry's two parts
BOOK_INJECT = {"limits": 2, "slots": 4, "slots_copy": 16, "slots_both": 20}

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

    def write(self, cycle, name, word, index=0, window=None, **action):
        self.lines.append((cycle, "W", (name, window), word, index, None))
        if action:
            self.case.config["timeline"].append(dict(action, cycle=cycle))
        return cycle + LINE_SPACING

    def read(self, cycle, name, expect, mask=0xFFFFFFFF, index=0, window=None):
        """`expect` is a value or a function of the model after its run."""
        self.lines.append((cycle, "R", (name, window), expect, index, mask))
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

    def error_write(self, cycle, name, word, index=0, window=None, **action):
        self.lines.append((cycle, "E", (name, window), word, index, None))
        if action:
            self.case.config["timeline"].append(dict(action, cycle=cycle))
        return cycle + LINE_SPACING

    def body(self, cycle, instrument, inject=False):
        """Commit an instrument's body again, with its parity inverted when `inject` is set."""
        if inject:
            cycle = self.write(cycle, "PARITY_INJECT", 1, window=WINDOW_ORDER)
        words = regprog.staged_words(bytes.fromhex(self.case.config["bodies"][str(instrument)]))
        for index, word in enumerate(words):
            cycle = self.write(cycle, "BODY_STAGE", word, index=index)
        return self.write(cycle, "BODY_COMMIT", instrument, op="body_commit", key=instrument,
                          bad=inject) + risk.STORE_LANDING

    def header(self, cycle, session, inject=False):
        """Commit a session's header again, with its bank's parity inverted when `inject` is set."""
        if inject:
            cycle = self.write(cycle, "PARITY_INJECT", 2, window=WINDOW_ORDER)
        config = self.case.config["sessions"][str(session)]
        for index, word in enumerate(regprog.staged_words(order.session_header(config))):
            cycle = self.write(cycle, "HEADER_STAGE", word, index=index)
        patch = config["patch"]
        cycle = self.write(cycle, "PATCH_SIDE", patch["side_offset"] | (patch["buy_code"] << 8)
                           | (patch["sell_code"] << 16))
        cycle = self.write(cycle, "PATCH_FIELDS", patch["price_offset"]
                           | (patch["size_offset"] << 8) | (patch["id_offset"] << 16)
                           | (int(patch.get("little_endian", False)) << 24))
        return self.write(cycle, "HEADER_COMMIT", session, op="header_commit", key=session,
                          bad=inject) + risk.STORE_LANDING

    def instrument(self, cycle, instrument, mask, inject=None, error=False):
        """Stage an instrument's stored fields and commit those `mask` selects. `inject` names
        the part of the entry ("limits" or "slots") stored with its parity inverted, and `error`
        expects the error answer of a repair."""
        config = self.case.config
        entry = config["instruments"][str(instrument)]
        limits = entry["limits"]
        if inject:
            cycle = self.write(cycle, "PARITY_INJECT", BOOK_INJECT[inject], window=WINDOW_BOOK)
        for name, value in (("INST_CHANNEL", entry["channel"] | (entry["session"] << 4)),
                            ("INST_SLOTS", regprog.slot_word(config, instrument)),
                            ("INST_BAND_LOW", entry["band_low"]),
                            ("INST_BAND_HIGH", entry["band_high"]),
                            ("INST_MAX_QTY", limits["max_qty"]),
                            ("INST_MAX_POSITION", limits["max_position"]),
                            ("INST_MAX_NOTIONAL_LO", limits["max_notional"] & 0xFFFFFFFF),
                            ("INST_MAX_NOTIONAL_HI", limits["max_notional"] >> 32),
                            ("INST_COLLAR_LO", limits["collar"] & 0xFFFFFFFF),
                            ("INST_COLLAR_HI", limits["collar"] >> 32)):
            cycle = self.write(cycle, name, value)
        commit = self.error_write if error else self.write
        return commit(cycle, "INST_COMMIT", mask | instrument, op="inst_commit", key=instrument,
                      bad=inject or False) + risk.STORE_LANDING

    def error_counts(self, cycle):
        """A snapshot of the error counters: risk fails by reason, parity errors and aborts."""
        cycle = self.write(cycle, "TIME_ERR_CTRL", 1)
        for bit in range(len(engine.RISK_REASON_BITS)):
            cycle = self.read(cycle, "TIME_ERR_RISK_FAIL", lambda m, b=bit: m.reason_counts()[b],
                              index=bit)
        cycle = self.read(cycle, "TIME_ERR_PARITY", lambda m: m.parity_count())
        return self.read(cycle, "TIME_ERR_ABORT",
                         lambda m: m.expected.counters["ORDERS_ABORTED"])

    def emit(self, model):
        prog = regprog.Programmer(self.case)
        last = 0
        for cycle, op, (name, window), value, index, mask in sorted(self.lines,
                                                                      key=lambda line: line[0]):
            if cycle - last < LINE_SPACING:
                raise risk.ModelError(f"register line {name} at {cycle} follows another at {last}")
            last = cycle
            if op == "W":
                prog.write(name, value, index=index, window=window, cycle=cycle)
            elif op == "E":
                self.case.error_write(prog.address(name, index, window), value, cycle=cycle)
            elif op == "X":
                self.case.error_read(prog.address(name, index, window), cycle=cycle)
            else:
                value = value(model) if callable(value) else value
                prog.read(name, value, mask=mask, index=index, window=window, cycle=cycle)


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
        config["pair_rows"] = {p: (1, pair_depth) for p in host.case.config["pairs"]}
        cycle = freeze_rows(host, cycle)
    return cycle


def price_cycle(transfer, index, two_sided=False):
    """Cycle 0 of message `index` of a datagram of 24-byte messages."""
    template = feed.TWO_SIDED if two_sided else feed.ONE_SIDED
    offset = feed.udp_payload_offset(transfer.frame) + feed.HEADER_BYTES + \
        feed.MSG_BYTES * index + template.price_end()
    return transfer.byte_cycle(offset)


def price_offset(quotes):
    """Cycles from a datagram's start to cycle 0 of its first message, on a quiet line."""
    frame = feed.build_frame(base.CHANNELS[0], feed.Datagram(0, 0, quotes))
    return price_cycle(xgmii.Transfer(0, 0, 0, frame), 0)


def quote(instrument, price, side=0, size=50):
    return feed.Quote(instrument, side=side, price=price, size=size)


def send(case, seq, quotes, cycle, tag, **options):
    first, _ = base.both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle, tag=tag, **options)
    return first


def finish(case, host, last_cycle):
    """Tables first, then the timed lines with the model's values, then the closing reads."""
    case.end_cycle = last_cycle + 600
    host.error_counts(last_cycle + 20)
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
    """Kill lands while the fourth of eight queued orders is on the wire. The buckets are frozen,
    so their levels show what the sent and the dropped orders cost."""
    case = scenario.Scenario("risk_kill", GENERATOR, risk_config(num_pairs=6))
    host = Host(case)
    freeze_buckets(host, global_depth=40, pair_depth=4)
    case.config["risk"].update(global_level=40, pair_level=4)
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
    cycle = host.levels(cycle, pairs=range(4))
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
    """Eighteen kills, one cycle later each time against the queued orders' start words, which
    come every 18 cycles. Whatever the register port's latency, one placing then has an /S/ word
    in w+3, the last allowed cycle, and another has the next start word due in w+4."""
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
    case.config["stop_edges"] = True
    host.counts(cycle)
    return finish(case, host, cycle + 100)


def case_heartbeat_sweep():
    """Eighteen heartbeat lapses, one cycle later each time against the queued orders' start
    words, so that one placing has an /S/ word in h+W+4 and another has the next one due in
    h+W+5. Each lapse ends with the next beat, and the pairs are forced flat and rearmed."""
    window = 400
    config = risk_config(num_pairs=4, heartbeat_window=window)
    case = scenario.Scenario("risk_heartbeat_sweep", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4))
    beat = host.heartbeat(TRAFFIC_START - 1000)
    host.control(beat, risk.CONTROL_HEARTBEAT)
    host.heartbeat(TRAFFIC_START - 300)
    last_beats = []
    cycle = TRAFFIC_START
    for episode in range(18):
        if episode:
            for pair in range(4):
                host.command(cycle + 10 * pair, pair, CMD_FORCE_STATE, engine.FLAT)
            send(case, 1000 + 2 * episode, [quote(leg_a(p), BID_A) for p in range(4)],
                 cycle + 100, tag=f"rearm{episode}_")

        # The last beat lands so that the lapse meets the fifth order's start decision
        beat = cycle + 200
        host.write(beat, "HEARTBEAT", 1, op="heartbeat", tolerant=True)
        last_beats.append(beat)
        lapse = beat + window + 1
        cycle0 = lapse + episode - 84 - 4
        quotes = [quote(leg_a(pair), BID_A + STEP) for pair in range(4)]
        send(case, 1001 + 2 * episode, quotes, cycle0 - price_offset(quotes),
             tag=f"queue{episode}_")
        cycle = lapse + 300
        host.heartbeat(cycle)
        cycle += 100
    case.config["lapse_beats"] = last_beats
    case.config["stop_edges"] = True
    host.heartbeat(cycle + 100)
    host.counts(cycle + 200)
    return finish(case, host, cycle + 300)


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
    case.config["lapse_beats"] = [beats[-1]]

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


def freeze_rows(host, cycle, rates=None):
    """Rewrite every pair's row with a period of 0, or with its own period from `rates`, so the
    pair buckets start full and refill only at their own rate."""
    config = host.case.config
    rates = rates or {}
    for pair in sorted(int(p) for p in config["pairs"]):
        period, depth = config["risk"]["pair_rows"][str(pair)]
        if pair in rates:
            cycle = host.write(cycle, "PAIR_TABLE", rates[pair] | (depth << 16), index=pair,
                               op="pair_rate", pair=pair, period=rates[pair], depth=depth)
        else:
            cycle = host.write(cycle, "PAIR_TABLE", depth << 16, index=pair, op="pair_row",
                               pair=pair, depth=depth)
    return cycle


def case_tokens():
    """Buckets count leg orders and charge them when sent. Every pair has its own depth, pair 7
    refills at its own rate, and an order dropped by a bad frame gives its token back."""
    config = risk_config(num_pairs=8)
    for pair in (9, 10):
        lead_pair(config, pair, 50, 51 + 2 * (pair - 9), 10)
    depths = {0: 4, 1: 2, 2: 2, 3: 2, 4: 2, 5: 2, 6: 2, 7: 2, 9: 1, 10: 1}
    config["risk"]["pair_rows"] = {str(p): (1, depth) for p, depth in depths.items()}
    case = scenario.Scenario("risk_tokens", GENERATOR, config)
    host = Host(case)
    config["risk"].update(global_depth=11, global_period=1)
    host.case.config["timeline"].append({"cycle": 0, "op": "global_period", "value": 1})
    cycle = host.write(TRAFFIC_START - FREEZE, "GLOBAL_PERIOD", 0, op="global_period", value=0)
    freeze_rows(host, cycle, rates={7: 700})
    base.both_lines(case, 0, base.load_book(1000, [leg_a(p) for p in range(8)] + [50],
                                            [leg_b(p) for p in range(8)] + [51, 53]),
                    TRAFFIC_START, tag="book")
    t = TRAFFIC_START
    up = BID_A + STEP
    datagrams = []

    # Pair 0 (depth 4): entry, fill, exit, fill, rearm, then no token is left for a re-entry
    datagrams.append((t + 300, [quote(leg_a(0), up)], "entry"))
    host.command(t + 600, 0, CMD_CONFIRM_FILL)
    datagrams.append((t + 900, [quote(leg_a(0), BID_A)], "exit"))
    host.command(t + 1200, 0, CMD_CONFIRM_FILL)
    datagrams.append((t + 1500, [quote(leg_a(0), BID_A, size=60)], "rearm"))
    datagrams.append((t + 1800, [quote(leg_a(0), up)], "dry"))
    host.levels(t + 2000, pairs=(0, 1))

    # Pairs 1 to 3 take six of the seven global tokens left, then lane 1 of one message takes
    # the last and lane 2 fails, and pair 4 finds the bucket empty
    datagrams.append((t + 2100, [quote(leg_a(p), up) for p in (1, 2, 3)], "three"))
    datagrams.append((t + 2400, [quote(50, up)], "race"))
    datagrams.append((t + 2700, [quote(leg_a(4), up)], "global_dry"))
    host.levels(t + 3000, pairs=(1, 4, 9, 10))

    # A bad frame's orders give their tokens back: refill the global bucket, drop pair 5's orders
    # with a bad FCS before they start, and then trade them from the good copy
    host.write(t + 3100, "GLOBAL_PERIOD", 1, op="global_period", value=1)
    host.write(t + 3300, "GLOBAL_PERIOD", 0, op="global_period", value=0)
    datagrams.append((t + 3500, [quote(leg_a(5), up)] + base.filler(4, random.Random(61)),
                      "bad5_"))
    datagrams.append((t + 3800, [quote(leg_a(5), up)] + base.filler(4, random.Random(61)),
                      "good5_"))
    host.levels(t + 4100, pairs=(5,))

    # Pair 7 refills one token every 700 cycles: its exit right after the entry's orders fails,
    # and the exit after two more tokens passes
    datagrams.append((t + 4450, [quote(leg_a(7), up)], "entry7"))
    host.command(t + 4600, 7, CMD_CONFIRM_FILL)
    datagrams.append((t + 4700, [quote(leg_a(7), BID_A)], "early7"))
    datagrams.append((t + 5900, [quote(leg_a(7), BID_A, size=60)], "late7"))
    cycle = host.levels(t + 6300, pairs=(7,))
    host.counts(cycle)

    seq = 1001
    for cycle0, quotes, tag in sorted(datagrams, key=lambda d: d[0]):
        bad = tag == "bad5_"
        send(case, seq, quotes, cycle0, tag=tag, a_error="fcs" if bad else None,
             b_copy=not bad)
        if not bad:
            seq += 1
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


def case_dr21():
    """A queued sell gives no credit to a later buy: instrument I (limit 100, position +100) is
    sold by one pair while a later message makes another pair buy it. The buy must fail with the
    sell on the wire and good, with the sell cancelled by a parity error, and with the sell cut
    by a bad FCS."""
    config = risk_config()
    case = scenario.Scenario("risk_dr21", GENERATOR, config)
    host = Host(case)
    rng = random.Random(59)
    variants = (("wire", 3, None, 20), ("parity", 2, "parity", 20), ("fcs", 3, "fcs", 6))
    books_a, books_b = [], []
    for index, (name, _, _, _) in enumerate(variants):
        # I is leg A of the selling pair (lane 0) and leg B of the buying pair (lane 1)
        instrument = 60 + 10 * index
        seller, buyer = 4 * index, 4 * index + 1
        lead_pair(config, seller, instrument, instrument + 1, 50)
        base.add_pair(config, buyer, instrument + 2, instrument, qty_a=1, qty_b=50,
                      mu=(BID_A + base.ASK_A - (BID_A + base.ASK_A) // 2) * Q24)
        config["instruments"][str(instrument)]["limits"]["max_position"] = 100
        books_a += [instrument, instrument + 2]
        books_b += [instrument + 1]
    base.both_lines(case, 0, base.load_book(1000, books_a, books_b), TRAFFIC_START, tag="book")
    cycle = TRAFFIC_START - FREEZE + 200
    for index, (name, _, error, _) in enumerate(variants):
        instrument = 60 + 10 * index
        cycle = host.adjust(cycle, instrument, 100)
        if error == "parity":
            cycle = host.body(cycle, instrument, inject=True)

    # M1 raises I's bid: the seller sells 50 of I and the buyer's z falls to -1.25. M2, two or
    # three messages later, raises the buyer's leg A: z = 2.25, a short entry that buys 50 of I.
    # The bad frame ends while the sell is on the wire.
    seq = 1001
    for index, (name, gap, error, tail) in enumerate(variants):
        instrument = 60 + 10 * index
        quotes = [quote(instrument, BID_A + STEP)] + base.filler(gap - 1, rng) + [
            quote(instrument + 2, BID_A + 14)] + base.filler(tail, rng)
        send(case, seq, quotes, TRAFFIC_START + 300 * (index + 1), tag=name,
             a_error="fcs" if error == "fcs" else None, b_copy=error != "fcs")
        if error != "fcs":
            seq += 1
    cycle = TRAFFIC_START + 1300
    for index in range(len(variants)):
        cycle = host.position(cycle, 60 + 10 * index)
    host.counts(cycle)
    case.config["covers"] = ["queued_sell_no_credit"]
    return finish(case, host, cycle + 100)


# Host pair commands

def case_pair_commands():
    """Confirm fill, reject, clear halt and force state, pending timeouts, and a confirm fill
    inside an open epoch that ends bad and one that ends good."""
    config = risk_config(num_pairs=0)
    timeouts = {2: 600, 4: 400}
    for pair in range(7):
        changes = {}
        if pair == 0:
            changes["cooldown"] = 1500
        if pair in timeouts:
            changes["pending_timeout"] = timeouts[pair]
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


# Parity

def case_parity_order():
    """Parity injected into a body and into a session header: the order is cancelled before its
    start word, its pair halts and the other pairs keep trading; a clean commit repairs it."""
    case = scenario.Scenario("risk_parity_order", GENERATOR, risk_config(num_pairs=4))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4))
    t = TRAFFIC_START
    up = BID_A + STEP

    # Leg A of pair 0 gets a bad body before the traffic, and BODY_LOAD refuses it
    cycle = host.body(t - FREEZE + 200, leg_a(0), inject=True)
    host.error_write(cycle, "BODY_LOAD", leg_a(0))

    # Pair 0's leg A is cancelled, its leg B follows three cycles later, pair 1 trades
    send(case, 1001, [quote(leg_a(0), up), quote(leg_a(1), up)], t + 300, tag="body")
    host.status(t + 500, 0, engine.HALTED)
    host.status(t + 510, 1, engine.ENTRY_PENDING)
    host.read(t + 520, "PARITY_ERRORS", 1)

    # Session 1's new bank is bad: pair 2's leg B is cancelled, pair 3 waits for the repair
    cycle = host.header(t + 600, 1, inject=True)
    send(case, 1002, [quote(leg_a(2), up)], cycle + 100, tag="header")
    cycle = host.status(cycle + 300, 2, engine.HALTED)
    cycle = host.read(cycle, "PARITY_ERRORS", 2)

    # Clean commits, then the halted pairs are cleared, rearmed and trade again
    cycle = host.header(cycle + 100, 1)
    cycle = host.body(cycle, leg_a(0))
    cycle = host.read(cycle, "SESSION_STATUS", 0x4, mask=0x6, index=1)
    cycle = host.command(cycle, 0, CMD_CLEAR_HALT)
    cycle = host.command(cycle, 2, CMD_CLEAR_HALT)
    send(case, 1003, [quote(leg_a(p), BID_A) for p in (0, 2)], cycle + 100, tag="rearm")
    send(case, 1004, [quote(leg_a(p), up) for p in (0, 2, 3)], cycle + 400, tag="repaired")
    cycle = host.read(cycle + 700, "PARITY_ERRORS", 2)
    cycle = host.position(cycle, leg_a(0))
    host.counts(cycle)
    case.config["covers"] = ["parity_order_body", "parity_order_header"]
    return finish(case, host, cycle + 100)


def case_parity_book():
    """A book row and both parts of an instrument entry with parity injected: the row's pairs are
    inhibited until BOOK_CLEAR, a bad band and limits part inhibits the entry's pairs and a bad
    slots part drops its tokens until the entry is committed again, and the other pairs keep
    trading."""
    case = scenario.Scenario("risk_parity_book", GENERATOR, risk_config(num_pairs=5))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(5))
    t = TRAFFIC_START
    up = BID_A + STEP
    datagrams = []

    # Row of leg A of pair 0: the next token after the injection writes it, the one after that
    # finds it empty. Sizes go to their own array, so the quote's size token leaves the row as
    # written.
    host.write(t + 200, "PARITY_INJECT", 1, window=WINDOW_BOOK, op="book_inject")
    datagrams.append((t + 300, [quote(leg_a(0), BID_A, size=51)], "row_write", {"lane": 4}))
    datagrams.append((t + 600, [quote(leg_a(0), up), quote(leg_a(1), up)], "row_found"))
    host.write(t + 900, "BOOK_CLEAR", leg_a(0), op="book_clear", instrument=leg_a(0))
    datagrams.append((t + 1000, [feed.Quote(leg_a(0), two_sided=True, bid_price=BID_A,
                                            ask_price=base.ASK_A, bid_size=100, ask_size=100)],
                      "row_again"))
    datagrams.append((t + 1300, [quote(leg_a(0), up)], "row_trade"))

    # Entry of leg A of pair 2 (slots part) and of pair 4 (band and limits part), each until a
    # repair commit, which answers with an error
    host.instrument(t + 1400, leg_a(2), regprog.INST_COMMIT_ALL, inject="slots")
    host.instrument(t + 1600, leg_a(4), regprog.INST_COMMIT_ALL, inject="limits")
    datagrams.append((t + 1900, [quote(leg_a(p), up) for p in (2, 4, 3)], "entry_bad"))
    host.instrument(t + 2100, leg_a(2), regprog.INST_COMMIT_ALL, error=True)
    host.instrument(t + 2300, leg_a(4), regprog.INST_COMMIT_ALL, error=True)
    datagrams.append((t + 2600, [quote(leg_a(p), up, size=60) for p in (2, 4)], "entry_trade"))

    seq = 1001
    for cycle0, quotes, tag, *options in sorted(datagrams, key=lambda d: d[0]):
        send(case, seq, quotes, cycle0, tag=tag, **(options[0] if options else {}))
        seq += 1
    cycle = host.read(t + 2900, "PARITY_COUNT", lambda m: m.parity_count(), window=WINDOW_BOOK)
    host.counts(cycle)
    case.config["covers"] = ["parity_book_row", "parity_book_entry"]
    return finish(case, host, cycle + 100)


def case_book_route_copy():
    """The instrument entry holds its channel, session and slots twice. A parity fault in the
    first copy (leg A of pair 0) or the second (leg A of pair 1) leaves the other in use, so a
    quote on the instrument is merged and sent with inhibit and raises EVT_PARITY with flag bit 2,
    while a fault in both copies (leg A of pair 2) drops the quote. After the repair commits, a
    quote that leaves leg A's prices as they are clears the inhibit, and pairs 0 and 1 trade on
    the merged bid while pair 2 finds its row as loaded. Pair 3 trades throughout."""
    case = scenario.Scenario("book_route_copy", GENERATOR, risk_config(num_pairs=4))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4))
    t = TRAFFIC_START
    up = BID_A + STEP
    faults = ((0, "slots"), (1, "slots_copy"), (2, "slots_both"))
    for index, (pair, inject) in enumerate(faults):
        host.instrument(t + 200 * (index + 1), leg_a(pair), regprog.INST_COMMIT_ALL, inject=inject)
    datagrams = [(t + 900, [quote(leg_a(p), up) for p in range(4)], "faulty")]
    for index, (pair, _) in enumerate(faults):
        host.instrument(t + 1100 + 200 * index, leg_a(pair), regprog.INST_COMMIT_ALL, error=True)
    datagrams.append((t + 1800, [quote(leg_a(p), base.ASK_A, side=1) for p, _ in faults],
                      "repaired"))
    seq = 1001
    for cycle0, quotes, tag in datagrams:
        send(case, seq, quotes, cycle0, tag=tag)
        seq += 1
    cycle = host.read(t + 2100, "PARITY_COUNT", lambda m: m.parity_count(), window=WINDOW_BOOK)
    host.counts(cycle)
    case.config["covers"] = ["parity_book_route_copy"]
    return finish(case, host, cycle + 100)


def case_parity_lane():
    """A parameter bank, a mirror leg and a limit entry with parity injected, one pair each: the
    pair's messages raise EVT_PARITY and do not act, the others trade, and a rewrite repairs it."""
    config = risk_config(num_pairs=4)
    case = scenario.Scenario("risk_parity_lane", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4))
    t = TRAFFIC_START
    up = BID_A + STEP
    datagrams = []

    # Pair 0's new bank is stored bad and swapped in; the other lanes' armed bits are taken back
    cycle = host.write(t + 100, "PARITY_INJECT", 2, window=WINDOW_LANE)
    for name, value in regprog.lane_words(config["pairs"]["0"]):
        cycle = host.write(cycle, name, value)
    cycle = host.write(cycle, "PAIR_CONTROL", regprog.PAIR_COMMIT | regprog.PAIR_SWAP_REQUEST)
    cycle = host.write(cycle, "SWAP", 1, op="param_bank", key=0, bad=True)
    host.write(cycle, "PARITY_INJECT", 0, window=WINDOW_LANE)
    datagrams.append((t + 600, [quote(leg_a(0), up), quote(leg_a(1), up)], "bank_bad"))
    host.lines.append((t + 800, "X", ("PAIR_QTY_A", None), 0, 0, None))
    cycle = t + 900
    for name, value in regprog.lane_words(config["pairs"]["0"]):
        cycle = host.write(cycle, name, value)
    cycle = host.write(cycle, "PAIR_CONTROL", regprog.PAIR_COMMIT | regprog.PAIR_SWAP_REQUEST)
    host.write(cycle, "SWAP", 1, op="param_bank", key=0, bad=False)
    datagrams.append((t + 1400, [quote(leg_a(0), up, size=60)], "bank_good"))

    # Pair 2's leg A mirror: written bad by the next message, found by a message on leg B
    host.write(t + 1600, "PARITY_INJECT", 1, window=WINDOW_LANE, op="mirror_inject", pair=2,
               leg="a")
    datagrams.append((t + 1700, [quote(leg_a(2), BID_A, size=52)], "mirror_write"))
    host.write(t + 1800, "PARITY_INJECT", 0, window=WINDOW_LANE)
    datagrams.append((t + 2000, [quote(leg_b(2), base.ASK_B, side=1, size=53)], "mirror_found"))
    datagrams.append((t + 2300, [quote(leg_a(2), up)], "mirror_trade"))

    # Pair 3's leg A limits: a limit commit stores them bad, the next one repairs them
    cycle = host.write(t + 2500, "PARITY_INJECT", 4, window=WINDOW_LANE)
    cycle = host.write(cycle, "INST_MAX_QTY", base.LIMITS["max_qty"])
    cycle = host.write(cycle, "INST_COMMIT", (1 << 19) | leg_a(3), op="lane_limits", key=3,
                       bad=True)
    host.write(cycle + 40, "PARITY_INJECT", 0, window=WINDOW_LANE)
    datagrams.append((t + 2800, [quote(leg_a(3), up)], "limits_bad"))
    cycle = host.write(t + 3000, "INST_MAX_QTY", base.LIMITS["max_qty"])
    host.write(cycle, "INST_COMMIT", (1 << 19) | leg_a(3), op="lane_limits", key=3, bad=False)
    datagrams.append((t + 3300, [quote(leg_a(3), up, size=60)], "limits_good"))

    seq = 1001
    for cycle0, quotes, tag in sorted(datagrams, key=lambda d: d[0]):
        send(case, seq, quotes, cycle0, tag=tag)
        seq += 1
    cycle = t + 3600
    for pair in range(4):
        cycle = host.read(cycle, "PAIR_STATUS", lambda m, p=pair: m.lane_parity_errors[p] << 16,
                          mask=0xFF0000, index=pair)
    host.counts(cycle)
    case.config["covers"] = ["parity_lane_bank", "parity_lane_mirror", "parity_lane_limits"]
    return finish(case, host, cycle + 100)


def case_parity_risk():
    """Parity injected into each table of the risk gate: the pair table and the mirrors stop one
    pair, a position the pairs of its instrument, the global bucket and the slots every pair, each
    until its repair, and the other pairs keep trading meanwhile."""
    config = risk_config(num_pairs=7)
    case = scenario.Scenario("risk_parity_risk", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(7))
    t = TRAFFIC_START
    up = BID_A + STEP
    datagrams = []
    row = 1 | (0xFF << 16)

    # Each fault stops its pairs from the cycle it is found, which raises EVT_PARITY
    def fault(begin, end, pairs, exact=False):
        case.config["timeline"].append({"cycle": begin, "op": "risk_fault", "end": end,
                                        "pairs": pairs, "exact": exact})
        case.config["timeline"].append({"cycle": begin, "op": "risk_fault_event"})

    # A faulty entry read again by an update or a lane read raises the event once more
    def found_again(cycle):
        case.config["timeline"].append({"cycle": cycle, "op": "risk_fault_event"})

    def rearm_and_trade(pair, cycle):
        datagrams.append((cycle, [quote(leg_a(pair), BID_A, size=61)], f"rearm{pair}_"))
        datagrams.append((cycle + 200, [quote(leg_a(pair), up, size=62)], f"trade{pair}_"))

    # Pair table row of pair 0
    cycle = host.write(t + 200, "PARITY_INJECT", 8, window=WINDOW_RISK)
    written = cycle
    host.write(cycle, "PAIR_TABLE", row, index=0)
    fault(written, t + 700, [0])
    datagrams.append((t + 400, [quote(leg_a(0), up), quote(leg_a(1), up)], "table_bad"))
    host.read(t + 550, "PAIR_LEVEL", 1 << 17, mask=0x30000, index=0)
    host.read(t + 560, "PARITY_FAULT", 0x8, mask=0xF)
    host.write(t + 700, "PAIR_TABLE", row, index=0)
    rearm_and_trade(0, t + 900)

    # Global bucket
    cycle = host.write(t + 1300, "PARITY_INJECT", 0x10, window=WINDOW_RISK)
    host.write(cycle, "GLOBAL_DEPTH", 0xFFFF)
    fault(cycle, t + 1700, "all")
    datagrams.append((t + 1450, [quote(leg_a(2), up)], "global_bad"))
    host.read(t + 1600, "PARITY_FAULT", 0x2, mask=0xF)
    host.write(t + 1700, "GLOBAL_DEPTH", 0xFFFF)
    rearm_and_trade(2, t + 1900)

    # Position of leg A of pair 3: written bad by one adjust, found by the next, which also
    # writes pair 3's mirror row bad, so the lane read of the next message finds that too; POS_SET
    # finds the position once more before it repairs both
    cycle = host.write(t + 2400, "PARITY_INJECT", 1, window=WINDOW_RISK)
    cycle = host.adjust(cycle, leg_a(3), 0)
    cycle = host.write(cycle + 20, "ADJUST_QTY", 0)
    host.error_write(cycle, "ADJUST_COMMIT", leg_a(3))
    fault(cycle, t + 2900, [3])
    datagrams.append((t + 2700, [quote(leg_a(3), up)], "position_bad"))
    host.write(t + 2880, "ADJUST_QTY", 0)
    cycle = host.write(t + 2900, "POS_SET", leg_a(3))
    found_again(cycle)
    rearm_and_trade(3, t + 3100)

    # Mirror rows of leg A of pair 4: written bad by an adjust, found by the lane read of the
    # next message on the pair, whose action then fails
    cycle = host.write(t + 3500, "PARITY_INJECT", 4, window=WINDOW_RISK)
    host.adjust(cycle, leg_a(4), 0)
    datagrams.append((t + 3700, [quote(leg_a(4), up)], "mirror_bad"))
    host.adjust(t + 3950, leg_a(4), 0)
    rearm_and_trade(4, t + 4200)

    # Slot row of leg A of pair 5: written bad by the book's slot update of a slots commit that
    # moves nothing, found by the next adjust and again by the slot update of the repair, which
    # reads the old row; every pair stops until the book writes the row again and the fault is
    # cleared
    cycle = host.write(t + 4600, "PARITY_INJECT", 2, window=WINDOW_RISK)
    cycle = host.instrument(cycle, leg_a(5), 1 << 17)
    cycle = host.write(cycle + 20, "ADJUST_QTY", 0)
    host.error_write(cycle, "ADJUST_COMMIT", leg_a(5))
    fault(cycle, t + 5400, "all")
    datagrams.append((t + 5000, [quote(leg_a(6), up)], "slots_bad"))
    found_again(host.instrument(t + 5100, leg_a(5), 1 << 17) - risk.STORE_LANDING)
    host.write(t + 5400, "PARITY_FAULT", 1)
    datagrams.append((t + 5600, [quote(leg_a(5), up)], "slots_trade"))

    seq = 1001
    frames = {}
    for cycle0, quotes, tag in sorted(datagrams, key=lambda d: d[0]):
        frames[tag] = send(case, seq, quotes, cycle0, tag=tag)
        seq += 1
    found = price_cycle(frames["mirror_bad"], 0) + risk.POSITION_READ
    fault(found, t + 3950, [4], exact=True)
    found_again(price_cycle(frames["position_bad"], 0) + risk.POSITION_READ)
    cycle = host.read(t + 5800, "PARITY_FAULT", 0, mask=0xF)
    host.counts(cycle)
    case.config["covers"] = ["parity_risk_tables"]
    return finish(case, host, cycle + 100)


# Leg remap

def case_remap():
    """Leg A of pair 0 moves from instrument 10 to instrument 30 while both lines carry
    back-to-back datagrams. The host writes each instrument's slots once, and the pair then trades
    on 30's prices, limits and position."""
    config = risk_config(num_pairs=4)
    base.add_instrument(config, 30, 0, dict(base.LIMITS, max_position=45))
    case = scenario.Scenario("risk_remap", GENERATOR, config)
    host = Host(case)
    rng = random.Random(67)
    base.both_lines(case, 0, base.load_book(1000, [leg_a(p) for p in range(4)],
                                            [leg_b(p) for p in range(4)]), TRAFFIC_START,
                    tag="book")
    host.adjust(TRAFFIC_START - FREEZE + 200, 30, 40)
    t = TRAFFIC_START
    # Leg B's bid and ask up 20 ticks each move z by -5
    def leg_b_quote(shift, size):
        return feed.Quote(leg_b(0), two_sided=True, bid_price=BID_B + shift,
                          ask_price=base.ASK_B + shift, bid_size=size, ask_size=size)

    # Instrument 30 quotes two ticks above 10, so z on it is +1; pair 0 is armed on 10
    datagrams = [(t + 300, [feed.Quote(30, two_sided=True, bid_price=BID_A + 2,
                                       ask_price=base.ASK_A + 2, bid_size=70, ask_size=70)],
                  "quote30")]

    # Filler datagrams back to back from t + 600 on, with the remap commits in the middle
    cycle = t + 600
    frames = []
    for index in range(16):
        quotes = base.filler(30, rng)
        frames.append((cycle, quotes, f"load{index}_"))
        cycle += 110
    datagrams += frames
    old_slots = regprog.slot_word(config, leg_a(0)) & ~0xFF
    first = t + 900
    cycle = host.write(first, "INST_SLOTS", old_slots)
    cycle = host.write(cycle, "INST_COMMIT", (1 << 17) | leg_a(0))
    cycle = host.write(cycle + 40, "INST_SLOTS", 0x80)
    commit = cycle
    host.write(cycle, "INST_COMMIT", (1 << 17) | 30)
    done = commit + risk.STORE_LANDING
    case.config["remaps"] = [{"begin": first, "cycle": done, "pair": 0, "leg": "a",
                              "instrument": 30}]
    case.config["timeline"].append({"cycle": done, "op": "remap", "pair": 0, "leg": "a",
                                    "instrument": 30})

    # After the remap: z = -4, a long entry that buys 10 of 30 against a position of 40 and a
    # limit of 45 fails; after an adjust of -40 it rearms and buys at 30's ask
    after = t + 600 + 16 * 110 + 200
    datagrams.append((after, [leg_b_quote(20, 70)], "remapped_fail"))
    host.adjust(after + 200, 30, -40)
    datagrams.append((after + 400, [leg_b_quote(0, 71)], "rearm"))
    datagrams.append((after + 700, [leg_b_quote(20, 72)], "remapped_trade"))

    # Instrument 10 no longer reaches pair 0
    datagrams.append((after + 1000, [quote(leg_a(0), BID_A + STEP)], "old_leg"))
    seq = 1001
    for cycle0, quotes, tag in sorted(datagrams, key=lambda d: d[0]):
        send(case, seq, quotes, cycle0, tag=tag)
        seq += 1
    cycle = host.position(after + 1300, 30)
    cycle = host.position(cycle, leg_a(0))
    host.counts(cycle)
    case.config["covers"] = ["remap_under_load"]
    return finish(case, host, cycle + 100)


# A 16-byte message, so a replay at 16 bytes a cycle shows a token in every cycle
SHORT_MESSAGE = feed.Template(msg_type=0x04, length=16, instrument=feed.Field(4, 2),
                              side=feed.Field(3, 1), price=feed.Field(8, 4),
                              size=feed.Field(12, 4))
# The slot commit's answer, counted from its scripted cycle, without a wait for the buffer tokens
REFRESH_ANSWER_BOUND = 40


def case_remap_refresh():
    """Leg A of pair 0 moves from instrument 10 to instrument 30, and 30's commit is written while
    a stored datagram of 50 16-byte messages replays at 16 bytes a cycle, one buffer token in every
    cycle. The old-entry read and the refresh take cycles of buffer tokens, holding them back, so
    the commit answers within its bound instead of after the run. The pair then trades on 30."""
    config = risk_config(num_pairs=4)
    base.add_instrument(config, 30, 0)
    short = {"type": SHORT_MESSAGE.msg_type, "bid_code": 0, "ask_code": 1}
    for name in ("instrument", "side", "price", "size"):
        spec = getattr(SHORT_MESSAGE, name)
        short[name] = [spec.offset, spec.width, spec.big_endian]
    config["extract"]["templates"].append(short)
    case = scenario.Scenario("remap_refresh", GENERATOR, config)
    host = Host(case)
    rng = random.Random(257)
    base.both_lines(case, 0, base.load_book(1000, [leg_a(p) for p in range(4)] + [30],
                                            [leg_b(p) for p in range(4)]), TRAFFIC_START,
                    tag="book")
    t = TRAFFIC_START
    old_slots = regprog.slot_word(config, leg_a(0)) & ~0xFF
    first = t + 300
    cycle = host.write(first, "INST_SLOTS", old_slots)
    cycle = host.write(cycle, "INST_COMMIT", (1 << 17) | leg_a(0))
    host.write(cycle + 40, "INST_SLOTS", 0x80)

    # 1001 on line A for about 190 cycles, and 1002 of short messages on line B beside it, held
    # as an ahead frame and replayed once 1001 closes good
    start = t + 600
    long_frame = send(case, 1001, base.filler(60, rng), start, tag="long", b_copy=False)
    run = [feed.Quote(200 + rng.randrange(40), side=rng.randrange(2), price=5000 + index,
                      size=10, layout=SHORT_MESSAGE) for index in range(50)]
    frame = feed.build_frame(base.CHANNELS[0], feed.Datagram(0, 1002, run))
    case.transfers.append(xgmii.Transfer(1, start + 10, 0, frame, tag="run"))
    replay = long_frame.end_cycle() + 1
    commit = replay + 12
    host.write(commit, "INST_COMMIT", (1 << 17) | 30)
    done = commit + risk.STORE_LANDING
    case.config["remaps"] = [{"begin": first, "cycle": done, "pair": 0, "leg": "a",
                              "instrument": 30}]
    case.config["timeline"].append({"cycle": done, "op": "remap", "pair": 0, "leg": "a",
                                    "instrument": 30})
    address = regprog.Programmer(case).address("INST_COMMIT", 0, None)
    case.config["answer_bounds"] = [{"name": "INST_COMMIT of 30", "address": address,
                                     "issued": commit, "within": REFRESH_ANSWER_BOUND}]

    # After the remap, 30's bid up moves z to 2.5
    after = done + 300
    send(case, 1003, [quote(30, BID_A + STEP)], after, tag="remapped")
    cycle = host.position(after + 300, 30)
    host.counts(cycle)
    case.config["covers"] = ["refresh_beside_buffer_tokens"]
    return finish(case, host, cycle + 100)


# Pending timeouts

def case_pending_timeout():
    """Pending timeouts of entries, an exit and a forced state on pairs of every lane, with the
    deadline and the firing count of each EVT_PENDING_TIMEOUT compared."""
    config = risk_config(num_pairs=0)
    timeouts = {0: 300, 1: 2000, 2: 700, 3: 800, 5: 833}
    for pair in range(6):
        base.add_pair(config, pair, leg_a(pair), leg_b(pair),
                      pending_timeout=timeouts.get(pair, 0))
    case = scenario.Scenario("risk_pending_timeout", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(6))
    t = TRAFFIC_START
    up = BID_A + STEP

    # Pair 3 forced pending, pairs 0, 1, 2 and 5 enter, pair 4 (no timeout) enters and waits
    host.command(t + 100, 3, CMD_FORCE_STATE, engine.ENTRY_PENDING)
    send(case, 1001, [quote(leg_a(p), up) for p in (0, 1, 2, 4)], t + 300, tag="entries")
    send(case, 1002, [quote(leg_a(5), up)], t + 420, tag="late_entry", lane=4)

    # Pair 1 is filled and its exit times out instead
    host.command(t + 600, 1, CMD_CONFIRM_FILL)
    send(case, 1003, [quote(leg_a(1), BID_A)], t + 900, tag="exit")
    cycle = t + 3400
    for pair in range(6):
        cycle = host.status(cycle, pair, engine.ENTRY_PENDING if pair == 4 else engine.HALTED)
    host.counts(cycle)
    case.config["covers"] = ["pending_timeout_record"]
    return finish(case, host, cycle + 100)


# Book size rows

def case_parity_size():
    """A size row with parity injected: the next size token on it finds the error, reads zero
    sizes and writes the row back good, with EVT_PARITY and no inhibit, so the message still
    triggers its pair."""
    case = scenario.Scenario("risk_parity_size", GENERATOR, risk_config(num_pairs=3))
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(3))
    t = TRAFFIC_START
    up = BID_A + STEP

    # The bid size token of the first quote writes the bad row, the second quote finds it
    host.write(t + 200, "PARITY_INJECT", 8, window=WINDOW_BOOK, op="size_inject")
    send(case, 1001, [quote(leg_a(0), BID_A, size=51)], t + 300, tag="size_write")
    send(case, 1002, [quote(leg_a(0), up, size=52), quote(leg_a(1), up)], t + 600,
         tag="size_found")
    send(case, 1003, [quote(leg_a(2), up, size=53)], t + 900, tag="other")
    cycle = t + 1200
    for instrument in (leg_a(0), leg_a(2)):
        cycle = host.write(cycle, "BOOK_READ", instrument)
        for name, field in (("BOOK_BID_PRICE", "bid"), ("BOOK_ASK_PRICE", "ask"),
                            ("BOOK_BID_SIZE", "bid_size"), ("BOOK_ASK_SIZE", "ask_size")):
            cycle = host.read(cycle, name, lambda m, i=instrument, f=field:
                              getattr(m.market.committed["book"][i], f))
    cycle = host.read(cycle, "PARITY_COUNT", lambda m: m.parity_count(), window=WINDOW_BOOK)
    host.counts(cycle)
    case.config["covers"] = ["parity_book_size"]
    return finish(case, host, cycle + 100)


# Host adjusts against passing orders

ADJUST_ROUNDS = 3


def case_adjust_race():
    """Review DR-8: adjusts of the traded instruments land on every phase of eight queued orders'
    start decisions and FCS ends. Each round triggers four new pairs, and every position is read
    back once the orders and adjusts are done."""
    config = risk_config(num_pairs=4 * ADJUST_ROUNDS)
    case = scenario.Scenario("risk_adjust_race", GENERATOR, config)
    host = Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(4 * ADJUST_ROUNDS))
    rng = random.Random(88)
    instruments = []
    cycle0s = []
    for round_index in range(ADJUST_ROUNDS):
        pairs = range(4 * round_index, 4 * round_index + 4)
        legs = [leg(p) for p in pairs for leg in (leg_a, leg_b)]
        instruments += legs
        cycle0 = stop_traffic(case, host, pairs, TRAFFIC_START + 300 + 600 * round_index,
                              1001 + round_index)
        cycle0s.append(cycle0)

        # Commits 20 cycles apart against orders 18 apart, starting one cycle later each round,
        # so the landings walk across every phase of the starts and the FCS ends
        commit = cycle0 + 10 + round_index - LINE_SPACING
        for index in range(9):
            instrument = legs[index % len(legs)]
            qty = rng.choice((-7, -3, 2, 5, 11))
            host.write(commit, "ADJUST_QTY", qty & 0xFFFFFFFF)
            host.write(commit + LINE_SPACING, "ADJUST_COMMIT", instrument, op="adjust",
                       instrument=instrument, qty=qty, race=True)
            commit += 2 * LINE_SPACING
    cycle = TRAFFIC_START + 300 + 600 * ADJUST_ROUNDS
    for instrument in instruments:
        cycle = host.position(cycle, instrument)
    host.counts(cycle)
    case.config["covers"] = ["adjust_meets_orders"]
    return finish(case, host, cycle + 100)


# DR-21 across channels

def case_dr21_channels():
    """The bad FCS variant of risk_dr21 with the sell and the buy in frames of two channels: the
    seller's frame on channel 0 ends bad while its sell is on the wire, and the buy comes from a
    good channel 1 frame while the sell is queued, so it must fail on position."""
    config = risk_config()
    case = scenario.Scenario("risk_dr21_channels", GENERATOR, config)
    host = Host(case)
    rng = random.Random(61)
    instrument = 60
    seller, buyer = 0, 1
    lead_pair(config, seller, instrument, instrument + 1, 50)
    base.add_pair(config, buyer, instrument + 2, instrument, qty_a=1, qty_b=50,
                  mu=(BID_A + base.ASK_A - (BID_A + base.ASK_A) // 2) * Q24)
    config["instruments"][str(instrument)]["limits"]["max_position"] = 100
    config["instruments"][str(instrument + 2)]["channel"] = 1
    base.both_lines(case, 0, base.load_book(1000, [instrument], [instrument + 1]), TRAFFIC_START,
                    tag="book0")
    book1 = base.load_book(1000, [instrument + 2], [])
    book1.channel = 1
    base.both_lines(case, 1, book1, TRAFFIC_START + 150, tag="book1")
    host.adjust(TRAFFIC_START - FREEZE + 200, instrument, 100)

    # M1 on channel 0 makes the seller sell 50 of I and ends its frame while the sell is on the
    # wire. M2 on channel 1, on line B ten cycles after M1, makes the buyer buy 50 of I.
    start = TRAFFIC_START + 400
    head = base.filler(1, rng) + [quote(instrument, BID_A + STEP)]
    tail = 6
    while True:
        quotes = head + base.filler(tail, random.Random(tail))
        probe = xgmii.Transfer(0, start, 0, feed.build_frame(base.CHANNELS[0],
                                                             feed.Datagram(0, 1001, quotes)))
        if probe.end_cycle() - price_cycle(probe, 1) >= engine.TICK_TO_TRADE + 8:
            break
        tail += 1
    sell_frame, _ = base.both_lines(case, 0, feed.Datagram(0, 1001, quotes), start, tag="sell",
                                    a_error="fcs", b_copy=False)
    sell_cycle0 = price_cycle(sell_frame, 1)
    buy = [quote(instrument + 2, BID_A + 14)]
    line_b = sell_cycle0 + 10 - price_offset(buy)
    line_a = sell_frame.end_cycle() + 20
    base.both_lines(case, 1, feed.Datagram(1, 1001, buy), line_a, tag="buy",
                    skew=line_b - line_a)
    assert sell_frame.end_cycle() > sell_cycle0 + risk.GATE + 10, "the sell's verdict is too early"
    cycle = host.position(start + 800, instrument)
    host.counts(cycle)
    case.config["covers"] = ["queued_sell_no_credit_channels"]
    return finish(case, host, cycle + 100)


CASE_BUILDERS = {
    "risk_kill": case_kill,
    "risk_kill_sweep": case_kill_sweep,
    "risk_heartbeat": case_heartbeat,
    "risk_heartbeat_sweep": case_heartbeat_sweep,
    "risk_limits": case_limits,
    "risk_tokens": case_tokens,
    "risk_verify_dr4": case_verify_dr4,
    "risk_pair_commands": case_pair_commands,
    "risk_swap_traffic": case_swap_traffic,
    "risk_parity_order": case_parity_order,
    "risk_dr21": case_dr21,
    "risk_parity_book": case_parity_book,
    "risk_parity_lane": case_parity_lane,
    "risk_parity_risk": case_parity_risk,
    "risk_remap": case_remap,
    "risk_pending_timeout": case_pending_timeout,
    "risk_parity_size": case_parity_size,
    "risk_adjust_race": case_adjust_race,
    "risk_dr21_channels": case_dr21_channels,
    "book_route_copy": case_book_route_copy,
    "remap_refresh": case_remap_refresh,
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
