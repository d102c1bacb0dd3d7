#!/usr/bin/env python3
"""Generate the top-level cases with both feed lines live in dv/tests/cases/."""

import argparse
import pathlib
import random
import shutil
import subprocess
import sys
import tempfile
import zlib

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import check_run  # noqa: E402
import gen_cases as base  # noqa: E402
import gen_flow_cases as flow_cases  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from tbt_model import engine, feed, flow, pcapio, regprog, risk, rx, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_live_cases.py"
CASES = base.CASES
TRAFFIC_START = base.TRAFFIC_START
TICK_TO_TRADE = engine.TICK_TO_TRADE
BID_A, ASK_A, BID_B, ASK_B, STEP = base.BID_A, base.ASK_A, base.BID_B, base.ASK_B, base.STEP
X, Y, Z = 0, 1, 2
CHANNELS = base.CHANNELS + [feed.Channel("239.1.1.3", 30003)]
# 60 one-sided messages and a 16-byte message of unknown type fill a 1,500-byte IPv4 datagram
BIG_MESSAGES = 60
PAD = feed.Quote(0, msg_type=feed.TYPE_UNKNOWN, length=16)
# Leg B's ask this far down adds 1.5 to z, and leg A's bid up by this much adds 1.0
LEG_B_DOWN = 12
LEG_A_UP = 4
# Traffic start of the case with 24 pairs, once their tables are loaded
FULL_LOAD_START = 17000
# Datagram offset of the sequence field in the case with starts in one cycle on both lines
SAME_START_SEQ_OFFSET = 10
# Orders of one two-leg action occupy the port this long
ACTION_SPAN = 2 * engine.ORDER_SPACING


class CaseError(Exception):
    """The model's expectation for a case is not the one the case was built for."""


def live_config(channels=(X, Y), verify=()):
    config = base.base_config(num_pairs=0)
    config["channels"] = []
    for channel in channels:
        config["channels"].append({
            "ip_dst": CHANNELS[channel].ip_dst, "udp_dport": CHANNELS[channel].udp_dport,
            "expected": 1000, "verify": channel in verify, "gap_window": 4000,
            "silence_window": 0})
    return config


def add_pair(config, pair, leg_a, leg_b, channel_a, channel_b, **changes):
    base.add_pair(config, pair, leg_a, leg_b, **changes)
    config["instruments"][str(leg_a)]["channel"] = channel_a
    config["instruments"][str(leg_b)]["channel"] = channel_b


def add_instrument_x(config, instrument):
    base.add_instrument(config, instrument, 0)
    config["instruments"][str(instrument)]["channel"] = X


def frame_of(channel, seq, quotes):
    return feed.build_frame(CHANNELS[channel], feed.Datagram(channel, seq, quotes))


class Lines:
    """Frames placed on the two lines, each after its line's last frame has ended."""

    def __init__(self, case):
        self.case = case
        self.free = [0, 0]

    def put(self, line, cycle, channel, seq, quotes, lane=0, tag="", error=None):
        frame = frame_of(channel, seq, quotes)
        cycle = max(cycle, self.free[line])
        transfer = xgmii.Transfer(line, cycle, lane, frame, tag=tag)
        if error == "fcs":
            transfer.fcs_flip = True
        self.case.transfers.append(transfer)
        self.free[line] = transfer.end_cycle() + 2
        return transfer

    def both(self, cycle, channel, seq, quotes, skew=base.SKEW, tag=""):
        first = self.put(0, cycle, channel, seq, quotes, tag=tag + "a")
        second = self.put(1, cycle + skew, channel, seq, quotes, tag=tag + "b")
        return first, second


def price_cycle(transfer, index, template=feed.ONE_SIDED):
    """Cycle 0 of message `index` of a datagram of 24-byte messages."""
    offset = feed.udp_payload_offset(transfer.frame) + feed.HEADER_BYTES + \
        feed.MSG_BYTES * index + template.price_end()
    return transfer.byte_cycle(offset)


def verdict_cycle(transfer):
    return transfer.end_cycle() + 1


def fillers(count, rng):
    return base.filler(count, rng)


def load_books(lines, cycle, channel_legs, seq=1000):
    """One book datagram per channel on both lines: {channel: (legs at A's prices, legs at B's)}."""
    for channel, (legs_a, legs_b) in sorted(channel_legs.items()):
        datagram = base.load_book(seq, legs_a, legs_b)
        lines.both(cycle, channel, seq, datagram.messages, tag=f"book{channel}_")
        cycle += 300
    return cycle


def model_run(case):
    model = engine.Model(case)
    return model, model.run()


def orders_of(expected, label_part):
    return [o for o in expected.orders if label_part in o.label]


def expect(condition, what):
    if not condition:
        raise CaseError(what)


def expect_start(expected, label_part, cycle, what):
    found = orders_of(expected, label_part)
    expect(found, f"{what}: no order for {label_part}")
    expect(found[0].start_cycle == cycle and not found[0].aborted,
           f"{what}: {label_part} starts in {found[0].start_cycle}, expected {cycle}")
    return found


def check_frames(expected, name):
    """The model's complete order frames through zlib and tshark: FCS, IPv4 and TCP checksums,
    and TCP sequence numbers that continue in every session."""
    frames = [o.wire_bytes() for o in expected.orders if not o.aborted]
    for frame in frames:
        expect(zlib.crc32(frame[:-4]).to_bytes(4, "little") == frame[-4:], f"{name}: FCS")
    if shutil.which("tshark") is None:
        raise CaseError("tshark is not installed")
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "orders.pcap"
        pcapio.write_pcap(path, [(index * 1000, frame) for index, frame in enumerate(frames)])
        fields = sum((["-e", f] for f in check_run.TSHARK_FIELDS), [])
        result = subprocess.run(["tshark", "-n", "-r", str(path), *check_run.TSHARK_PREFS,
                                 "-T", "fields", "-E", "separator=,", *fields],
                                capture_output=True, text=True, check=False)
    expect(result.returncode == 0, f"{name}: tshark fails: {result.stderr}")
    rows = [line.split(",") for line in result.stdout.splitlines() if line]
    expect(len(rows) == len(frames), f"{name}: tshark sees {len(rows)} of {len(frames)} frames")
    following = {}
    for row in rows:
        expect(row[1:4] == [check_run.STATUS_GOOD] * 3, f"{name}: frame {row[0]} checksums")
        key = tuple(row[4:8])
        seq = int(row[8])
        expect(following.get(key, seq) == seq, f"{name}: TCP sequence breaks at {row[0]}")
        following[key] = (seq + int(row[9] or 0)) & 0xFFFFFFFF


def finish(case, last_cycle, book_rows=()):
    """Tables, then the closing counter reads and the committed rows."""
    case.end_cycle = last_cycle + 600
    regprog.program(case)
    first_frame = min(t.cycle for t in case.transfers)
    assert len(case.script) * base.CYCLES_PER_ACCESS < first_frame, "traffic starts before tables"
    model, expected = model_run(case)
    counters = expected.counters
    prog = regprog.Programmer(case)
    cycle = case.end_cycle - base.CLOSING_READS
    for name in ("ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"):
        prog.read(name, counters[name], cycle=cycle)
        cycle = 0
    if counters["FIRST_LATENCY"] is not None:
        prog.read("TIME_HIST_MIN", counters["FIRST_LATENCY"], mask=0xFFFF)
    flow_cases.read_book(prog, sorted(book_rows), model.market.committed["book"], 0)
    check_frames(expected, case.name)
    return case, model, expected


# Cases

def case_live_winner():
    """Line A streams a 1,500-byte datagram of channel X. Ten cycles after it starts, line B's
    first copy of channel Y's next datagram arrives, and its first price triggers an order that
    starts in cycle 26. Then the same with the lines swapped, so that each line wins one."""
    config = live_config()
    add_pair(config, 0, 10, 11, Y, Y)
    add_pair(config, 1, 12, 13, Y, Y)
    add_instrument_x(config, 20)
    case = scenario.Scenario("live_winner", GENERATOR, config)
    rng = random.Random(71)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {Y: ([10, 12], [11, 13]), X: ([20], [])})
    cycle0 = {}
    for round_, (big_line, pair, seq_x, seq_y) in enumerate(((0, 0, 1001, 1001),
                                                              (1, 1, 1002, 1002))):
        start = cycle + 600 * round_
        other = 1 - big_line
        big = fillers(BIG_MESSAGES, rng) + [PAD]
        x_first = lines.put(big_line, start, X, seq_x, big, tag=f"x{round_}_big")
        trigger = [feed.Quote(base.leg_a(0) if pair == 0 else 12, side=0, price=BID_A + STEP,
                              size=50)] + fillers(3, rng)
        y_first = lines.put(other, start + 10, Y, seq_y, trigger, tag=f"y{round_}_first")
        lines.put(big_line, x_first.end_cycle() + 2, Y, seq_y, trigger, tag=f"y{round_}_copy")
        lines.put(other, y_first.end_cycle() + 2, X, seq_x, big, tag=f"x{round_}_copy")
        cycle0[pair] = price_cycle(y_first, 0)
    case.config["covers"] = ["live_winner_beside_other_line"]
    case, model, expected = finish(case, cycle + 1600)
    for pair, c0 in cycle0.items():
        found = expect_start(expected, f"pair {pair} leg a", c0 + TICK_TO_TRADE, "live winner")
        expect(found[0].latency_from == c0, f"pair {pair}: latency not measured")
    return case


def case_live_same_cycle():
    """Both lines live with a price of each landing in the same cycle: only line A's triggers,
    then only line B's, then both, where line B's orders wait for the port. Frames start in lane
    0 and in lane 4."""
    config = live_config()
    rounds = []
    for lane in (0, 4):
        for which in ("a", "b", "both"):
            rounds.append((lane, which))
    for index in range(len(rounds)):
        add_pair(config, 2 * index, 100 + 4 * index, 101 + 4 * index, X, X)
        add_pair(config, 2 * index + 1, 102 + 4 * index, 103 + 4 * index, Y, Y)
    case = scenario.Scenario("live_same_cycle", GENERATOR, config)
    rng = random.Random(73)
    lines = Lines(case)
    legs_x = ([100 + 4 * i for i in range(len(rounds))], [101 + 4 * i for i in range(len(rounds))])
    legs_y = ([102 + 4 * i for i in range(len(rounds))], [103 + 4 * i for i in range(len(rounds))])
    cycle = load_books(lines, TRAFFIC_START, {X: legs_x, Y: legs_y})
    checks = []
    seq = 1001
    for index, (lane, which) in enumerate(rounds):
        start = cycle + 400 * index
        price_x = BID_A + STEP if which in ("a", "both") else BID_A
        price_y = BID_A + STEP if which in ("b", "both") else BID_A
        tail = fillers(2, rng)
        quotes_x = [feed.Quote(100 + 4 * index, side=0, price=price_x, size=50)] + tail
        quotes_y = [feed.Quote(102 + 4 * index, side=0, price=price_y, size=50)] + tail
        on_a = lines.put(0, start, X, seq, quotes_x, lane=lane, tag=f"s{index}x_")
        on_b = lines.put(1, start, Y, seq, quotes_y, lane=lane, tag=f"s{index}y_")
        lines.put(0, on_a.end_cycle() + 2, Y, seq, quotes_y, lane=lane, tag=f"s{index}yc_")
        lines.put(1, on_b.end_cycle() + 2, X, seq, quotes_x, lane=lane, tag=f"s{index}xc_")
        seq += 1
        c0_a, c0_b = price_cycle(on_a, 0), price_cycle(on_b, 0)
        expect(c0_a == c0_b, f"round {index}: prices land in {c0_a} and {c0_b}")
        checks.append((index, which, c0_a))
    case.config["covers"] = ["live_same_cycle_prices"]
    case, model, expected = finish(case, cycle + 400 * len(rounds) + 400)
    for index, which, c0 in checks:
        pair_x, pair_y = 2 * index, 2 * index + 1
        if which == "a":
            expect_start(expected, f"pair {pair_x} leg a", c0 + TICK_TO_TRADE, "line A alone")
            expect(not orders_of(expected, f"pair {pair_y} leg"), "line B traded alone")
        elif which == "b":
            expect_start(expected, f"pair {pair_y} leg a", c0 + TICK_TO_TRADE, "line B alone")
            expect(not orders_of(expected, f"pair {pair_x} leg"), "line A traded alone")
        else:
            expect_start(expected, f"pair {pair_x} leg a", c0 + TICK_TO_TRADE, "both, A first")
            expect_start(expected, f"pair {pair_y} leg a", c0 + TICK_TO_TRADE + ACTION_SPAN,
                         "both, B behind A's action")
    early = {t.cycle0 for t in model.tokens if t.early}
    expect(all(c0 in early for _, _, c0 in checks), "line A's price is not early")
    return case


def case_live_cross_pair():
    """A pair with leg A on channel X and leg B on channel Y. X's frame moves leg A, then Y's
    message reads that speculative price and triggers. X's frame then fails, and the bad verdict
    squashes the decision, aborts the order on the wire, or comes after the orders' FCS left, so
    they stand and the pair halts. Y's own book writes stand, and the pair's state, the buckets,
    the positions and the session sequence numbers are read back before a good copy of X's
    datagram trades again where the pair was not halted."""
    config = riskgen.risk_config()
    config["channels"] = live_config()["channels"]
    variants = (("squash", 16, engine.FLAT), ("abort", 32, engine.FLAT),
                ("stand", 72, engine.HALTED))
    legs = [(10 + 10 * index, 11 + 10 * index) for index in range(len(variants))]
    for index, (leg_a, leg_b) in enumerate(legs):
        add_pair(config, 4 * index, leg_a, leg_b, X, Y)
    case = scenario.Scenario("live_cross_pair", GENERATOR, config)
    host = riskgen.Host(case)
    riskgen.freeze_buckets(host, global_depth=20, pair_depth=4)
    rng = random.Random(79)
    lines = Lines(case)
    cycle = load_books(lines, riskgen.TRAFFIC_START, {X: ([a for a, _ in legs], []),
                                                      Y: ([], [b for _, b in legs])})
    seq_x, seq_y = 1001, 1001
    plans = []
    for index, (name, verdict_after, state) in enumerate(variants):
        leg_a, leg_b = legs[index]
        pair = 4 * index
        start = cycle + 1000 * index
        x_quote = feed.Quote(leg_a, side=0, price=BID_A + LEG_A_UP, size=50)
        y_quote = feed.Quote(leg_b, side=1, price=ASK_B - LEG_B_DOWN, size=70)
        y_frame = lines.put(1, start + 16, Y, seq_y, [y_quote] + fillers(2, rng),
                            tag=f"{name}_y")
        c0_y = price_cycle(y_frame, 0)

        # X's frame is long enough for its verdict to come `verdict_after` cycles after c0_y
        for count in range(1, 200):
            probe = xgmii.Transfer(0, start, 0, frame_of(X, seq_x, [x_quote] + fillers(
                count, random.Random(count))))
            if verdict_cycle(probe) >= c0_y + verdict_after:
                break
        x_frame = lines.put(0, start, X, seq_x, [x_quote] + fillers(count, rng),
                            tag=f"{name}_xbad", error="fcs")
        lines.put(0, x_frame.end_cycle() + 2, Y, seq_y, [y_quote] + fillers(2, rng),
                  tag=f"{name}_ycopy")

        # Read back once the verdict is through, then X's datagram again, good on both lines
        read = start + 300
        read = host.status(read, pair, state)
        read = host.levels(read, pairs=(pair,))
        for instrument in (leg_a, leg_b):
            read = host.position(read, instrument)
        again = lines.both(start + 500, X, seq_x, [x_quote] + fillers(2, rng),
                           tag=f"{name}_xgood")
        plans.append((index, name, c0_y, price_cycle(again[0], 0)))
        seq_x += 1
        seq_y += 1
    case.config["covers"] = ["cross_channel_pair_rollback"]
    last = cycle + 1000 * len(variants) + 600
    host.counts(last - 100)
    riskgen.finish(case, host, last)
    model = risk.model(case)
    expected = model.expected
    check_frames(expected, case.name)
    for index, name, c0_y, c0_again in plans:
        pair = 4 * index
        first = orders_of(expected, f"pair {pair} leg")
        if name == "squash":
            expect(len(first) == 2 and first[0].start_cycle == c0_again + TICK_TO_TRADE,
                   f"squash: orders {[(o.label, o.start_cycle) for o in first]}")
        elif name == "abort":
            expect(first[0].aborted and first[0].start_cycle == c0_y + TICK_TO_TRADE,
                   "abort: the first order is not cut on the wire")
            expect(len(first) == 3 and first[1].start_cycle == c0_again + TICK_TO_TRADE,
                   f"abort: orders {[(o.label, o.start_cycle) for o in first]}")
        else:
            expect(len(first) == 2 and not any(o.aborted for o in first),
                   f"stand: orders {[(o.label, o.start_cycle) for o in first]}")
            expect(first[0].start_cycle == c0_y + TICK_TO_TRADE, "stand: first order late")
        committed = model.market.committed["book"]
        expect(committed[legs[index][1]].ask == ASK_B - LEG_B_DOWN, f"{name}: Y's row lost")
    unverified = [e for e in expected.events if e.code == engine.CODE["UNVERIFIED_SEND"]]
    expect(len(unverified) == 2, f"{len(unverified)} unverified sends")
    return case


def case_live_two_verdicts():
    """Frames of X on line A and of Y on line B of one length, started together, so both
    verdicts are shown in one cycle: first X good and Y bad, then X bad and Y good. Each frame's
    first price triggers its own pair."""
    config = live_config()
    for index in range(2):
        add_pair(config, 4 * index, 10 + 10 * index, 11 + 10 * index, X, X)
        add_pair(config, 4 * index + 1, 12 + 10 * index, 13 + 10 * index, Y, Y)
    case = scenario.Scenario("live_two_verdicts", GENERATOR, config)
    rng = random.Random(83)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {X: ([10, 20], [11, 21]), Y: ([12, 22], [13, 23])})
    plans = []
    seq = [1001, 1001]
    for index, bad_line in enumerate((1, 0)):
        start = cycle + 600 * index
        tail = fillers(14, rng)
        quotes_x = [feed.Quote(10 + 10 * index, side=0, price=BID_A + STEP, size=50)] + tail
        quotes_y = [feed.Quote(12 + 10 * index, side=0, price=BID_A + STEP, size=50)] + tail
        on_a = lines.put(0, start, X, seq[X], quotes_x, tag=f"v{index}x_",
                         error="fcs" if bad_line == 0 else None)
        on_b = lines.put(1, start, Y, seq[Y], quotes_y, tag=f"v{index}y_",
                         error="fcs" if bad_line == 1 else None)
        expect(verdict_cycle(on_a) == verdict_cycle(on_b), "verdicts not in one cycle")
        plans.append((index, bad_line, price_cycle(on_a, 0), verdict_cycle(on_a)))
        # The bad frame's number is sent again in the next round
        seq[1 - bad_line] += 1
    case.config["covers"] = ["two_verdicts_one_cycle"]
    case, model, expected = finish(case, cycle + 1400)
    for index, bad_line, c0, verdict in plans:
        good_pair = 4 * index + 1 - bad_line
        bad_pair = 4 * index + bad_line
        good = orders_of(expected, f"pair {good_pair} leg")
        expect(len(good) == 2 and not any(o.aborted for o in good),
               f"verdicts {index}: good frame's orders {[(o.label, o.aborted) for o in good]}")
        bad = orders_of(expected, f"pair {bad_pair} leg")
        expect(all(o.aborted or o.start_cycle + engine.ORDER_FCS_WORD < verdict for o in bad),
               f"verdicts {index}: a bad frame's order completes after the verdict")
    return case


def case_live_replay():
    """A replay from line B's buffer runs while both lines carry live frames of the other two
    channels, whose orders start in cycle 26."""
    config = live_config(channels=(X, Y, Z))
    add_pair(config, 0, 10, 11, X, X)
    add_pair(config, 1, 12, 13, Y, Y)
    add_pair(config, 2, 14, 15, Z, Z)
    case = scenario.Scenario("live_replay", GENERATOR, config)
    rng = random.Random(89)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {X: ([10], [11]), Y: ([12], [13]), Z: ([14], [15])})

    # X's copy on A fails, and B's copy 20 cycles behind is replayed from B's buffer. Its update
    # of leg B of pair 0 leaves z inside the window
    quotes = [feed.Quote(11, side=1, price=ASK_B + 2, size=10)] + fillers(BIG_MESSAGES - 1, rng)
    bad = lines.put(0, cycle, X, 1001, quotes, tag="xbad", error="fcs")
    standby = lines.put(1, cycle + 20, X, 1001, quotes, tag="xstandby")

    # Live frames of Y on A and Z on B during the replay, their prices 40 cycles apart or more
    y_frame = lines.put(0, bad.end_cycle() + 30, Y, 1001, [
        feed.Quote(12, side=0, price=BID_A + STEP, size=50)] + fillers(40, rng), tag="ylive")
    z_frame = lines.put(1, standby.end_cycle() + 10, Z, 1001, fillers(14, rng) + [
        feed.Quote(14, side=0, price=BID_A + STEP, size=50)] + fillers(26, rng), tag="zlive")
    lines.put(1, lines.free[1], Y, 1001, quotes_of(y_frame), tag="ycopy")
    lines.put(0, lines.free[0], Z, 1001, quotes_of(z_frame), tag="zcopy")
    case.config["covers"] = ["replay_beside_live_lines"]
    case, model, expected = finish(case, cycle + 1200, book_rows=[11])
    replays = [d for d in model.deliveries if d.source == "replay"]
    expect(replays, "no replay")
    replay = replays[0]
    # The replay starts before B's copy has ended, so its frame takes an id beside the live ones
    lives = [d for d in model.deliveries if d.frame.transfer in (y_frame, z_frame)
             and d.source == "live"]
    expect(sorted(d.epoch for d in [replay] + lives) == [0, 1, 2], "three ids are not open")
    for pair, frame, index in ((1, y_frame, 0), (2, z_frame, 14)):
        c0 = price_cycle(frame, index)
        expect(replay.open_cycle <= c0 + 6 and c0 <= replay.close_cycle,
               f"pair {pair}: price in {c0} outside the replay {replay.open_cycle} to "
               f"{replay.close_cycle}")
        expect_start(expected, f"pair {pair} leg a", c0 + TICK_TO_TRADE, "live beside replay")
    return case


def quotes_of(transfer):
    """The one-sided quotes of a frame, to send its datagram again."""
    _, messages = feed.parse_payload(transfer.frame[feed.udp_payload_offset(transfer.frame):])
    quotes = []
    for _, body in messages:
        tmpl = feed.TEMPLATES[body[2]]
        quotes.append(feed.Quote(tmpl.instrument.unpack(body), side=tmpl.side.unpack(body),
                                 price=tmpl.price.unpack(body), size=tmpl.size.unpack(body)))
    return quotes


def case_live_verify_mixed():
    """Channel X in verify mode and Y in cut-through. Pair 0 has leg A on X and leg B on Y, and
    X's message decides it, so its orders wait for X's verdict. Meanwhile Y's messages decide
    pair 1 (both legs on Y) and pair 2 (leg A on X, leg B on Y). Pair 2's decision reads X's
    speculative leg A, so it depends on both frames, but Y's cut-through lets its orders start in
    cycle 26 ahead of the waiting ones."""
    config = live_config(verify=(X,))
    add_pair(config, 0, 10, 11, X, Y)
    add_pair(config, 1, 12, 13, Y, Y)
    add_pair(config, 2, 14, 15, X, Y)
    case = scenario.Scenario("live_verify_mixed", GENERATOR, config)
    rng = random.Random(97)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {X: ([10, 14], []), Y: ([12], [11, 13, 15])})
    x_quotes = [feed.Quote(10, side=0, price=BID_A + STEP, size=50),
                feed.Quote(14, side=0, price=BID_A + LEG_A_UP, size=50)] + fillers(40, rng)
    x_frame = lines.put(0, cycle, X, 1001, x_quotes, tag="xverify")
    y_quotes = [feed.Quote(12, side=0, price=BID_A + STEP, size=50)] + fillers(14, rng) + [
        feed.Quote(15, side=1, price=ASK_B - LEG_B_DOWN, size=50)] + fillers(10, rng)
    y_frame = lines.put(1, cycle + 4, Y, 1001, y_quotes, tag="ycut")
    lines.put(1, lines.free[1], X, 1001, x_quotes, tag="xcopy")
    lines.put(0, lines.free[0], Y, 1001, y_quotes, tag="ycopy")
    case.config["covers"] = ["verify_and_cut_through_one_pair"]
    case, model, expected = finish(case, cycle + 1200)
    c0_y1, c0_y2 = price_cycle(y_frame, 0), price_cycle(y_frame, 15)
    verdict = verdict_cycle(x_frame)
    expect_start(expected, "pair 1 leg a", c0_y1 + TICK_TO_TRADE, "cut-through beside verify")
    expect_start(expected, "pair 2 leg a", c0_y2 + TICK_TO_TRADE, "cut-through on mixed pair")
    mixed = [e for e in model.entries if e.pair == 2]
    expect(len(mixed[0].dep) == 2, "pair 2 does not depend on both frames")
    waiting = orders_of(expected, "pair 0 leg a")
    expect(waiting and waiting[0].start_cycle >= verdict + engine.VERIFY_START,
           "verify order does not wait for its verdict")
    expect(expected.orders.index(waiting[0]) > expected.orders.index(
        orders_of(expected, "pair 2 leg b")[0]), "verify order ahead of the ready ones")
    return case


def case_live_channel_mismatch():
    """A quote for an instrument of channel X arrives in a datagram of channel Y: its price and
    size tokens are dropped and reported, the row keeps its price and the pair does not trade.
    The same quote on channel X then trades. Its live price token is shown with its size token,
    so the price token's event comes first. A second foreign quote, of a template that does not
    qualify, has its price token wait behind line B's live token while its size token, decided in
    the same cycle, goes straight through the skid, so the size token's event comes first."""
    config = live_config()
    add_pair(config, 0, 10, 11, X, X)
    case = scenario.Scenario("live_channel_mismatch", GENERATOR, config)
    rng = random.Random(101)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {X: ([10], [11])})
    quote = feed.Quote(10, side=0, price=BID_A + STEP, size=50)
    lines.both(cycle, Y, 1000, [quote] + fillers(2, rng), tag="foreign")
    right = lines.both(cycle + 300, X, 1001, [quote] + fillers(2, rng), tag="own")

    # Price and sizes of the waiting quote end in one word, and line B's price lands with them
    waiting = [feed.Quote(10, side=0, price=BID_A - STEP, size=60, layout=feed.SHORT_PRICE)]
    waiting += fillers(2, rng)
    live = fillers(3, rng)
    later = cycle + 600
    for lane_a in (0, 4):
        probe = xgmii.Transfer(0, later, lane_a, frame_of(Y, 1001, waiting))
        c0_a = price_cycle(probe, 0, feed.SHORT_PRICE)
        size_end = feed.udp_payload_offset(probe.frame) + feed.HEADER_BYTES + \
            feed.SHORT_PRICE.size.end
        if probe.byte_cycle(size_end) == c0_a:
            break
    else:
        raise CaseError("no lane puts the waiting quote's price and size in one word")
    for start, lane_b in [(later + d, lane) for d in (-1, 0, 1) for lane in (0, 4)]:
        probe = xgmii.Transfer(1, start, lane_b, frame_of(X, 1002, live))
        if price_cycle(probe, 0) == c0_a:
            break
    else:
        raise CaseError("no start puts line B's price in the waiting quote's word")
    lines.put(0, later, Y, 1001, waiting, lane=lane_a, tag="foreign_wait")
    lines.put(1, start, X, 1002, live, lane=lane_b, tag="beside")
    lines.put(0, lines.free[0], X, 1002, live, tag="beside_copy")
    lines.put(1, lines.free[1], Y, 1001, waiting, tag="foreign_wait_copy")
    case.config["covers"] = ["channel_mismatch"]
    case, model, expected = finish(case, later + 500, book_rows=[10, 11])
    mismatches = [e for e in expected.events if e.code == engine.CODE["CHANNEL_MISMATCH"]]
    expect(len(mismatches) == 4 and model.channel_mismatches == 4,
           f"{len(mismatches)} mismatch events")
    expect([e.flags for e in mismatches] == [0, 8, 8, 0],
           f"mismatch flags in the order {[e.flags for e in mismatches]}")
    # The book spreads the two pulses over two cycles, so the counter takes both
    prog = regprog.Programmer(case)
    prog.write("TIME_ERR_CTRL", 1)
    prog.read("TIME_ERR_CHANNEL_MISMATCH", model.channel_mismatches)
    expect_start(expected, "pair 0 leg a", price_cycle(right[0], 0) + TICK_TO_TRADE,
                 "own channel")
    expect(len(expected.orders) == 2, "a foreign quote traded")
    return case


def case_live_buffer_full():
    """Channel X loses a datagram on both lines, so the next ones are held on both lines until
    the slots run out and the gap is declared. Channel Y keeps trading live in cycle 26."""
    config = live_config()
    config["channels"][X]["gap_window"] = 6000
    add_pair(config, 0, 10, 11, Y, Y)
    add_pair(config, 1, 12, 13, Y, Y)
    add_pair(config, 2, 14, 15, Y, Y)
    case = scenario.Scenario("live_buffer_full", GENERATOR, config)
    rng = random.Random(103)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {Y: ([10, 12, 14], [11, 13, 15])})
    seq_y = 1001
    triggers = iter((10, 12, 14))
    checks = []
    for index in range(20):
        seq_x = 1002 + index
        lines.both(lines.free[0], X, seq_x, fillers(8, rng), skew=3, tag=f"held{index}_")
        if index % 6 == 3:
            instrument = next(triggers)
            y_pair = (instrument - 10) // 2
            quotes = [feed.Quote(instrument, side=0, price=BID_A + STEP, size=50)]
            lines.both(lines.free[0], Y, seq_y, quotes, skew=3, tag=f"y{index}_")
            checks.append((y_pair, seq_y))
            seq_y += 1
    case.config["covers"] = ["buffer_full_both_lines"]
    case.end_cycle = max(lines.free) + 600
    regprog.program(case)
    model, expected = flow.run(case)
    check_frames(expected, case.name)
    flow_cases.closing_reads(case, book_rows=[10, 11, 12, 13, 14, 15], channels=(X, Y))
    expect(sum(model.arbiter.overflow) > 0, "no slot ran out")
    lines_won = set()
    for pair, seq in checks:
        winner = [d for d in model.deliveries if d.frame.channel == Y and d.frame.seq == seq
                  and d.source != "withdrawn"]
        expect(len(winner) == 1 and winner[0].source == "live", f"Y {seq} not live")
        lines_won.add(winner[0].frame.line)
        c0 = price_cycle(winner[0].frame.transfer, 0)
        expect_start(expected, f"pair {pair} leg a", c0 + TICK_TO_TRADE, "live beside full buffer")
    # A frame that starts live needs no slot unless it is held, so line A's copy wins even
    # while X's held frames fill line A's slots
    expect(lines_won == {0}, f"Y won on lines {lines_won}")
    return case


def case_live_wait_queue():
    """A message of a template whose price ends at offset 11 does not qualify, so its token waits.
    Line B's qualifying price lands in the same cycle and is shown first, so its orders start in
    cycle 26 and the waiting token's orders follow them on the port."""
    config = live_config()
    add_pair(config, 0, 10, 11, X, X)
    add_pair(config, 2, 14, 15, Y, Y)
    case = scenario.Scenario("live_wait_queue", GENERATOR, config)
    rng = random.Random(107)
    lines = Lines(case)
    cycle = load_books(lines, TRAFFIC_START, {X: ([10], [11]), Y: ([14], [15])})
    waiting = [feed.Quote(10, side=0, price=BID_A + STEP, size=50, layout=feed.SHORT_PRICE)]
    waiting += fillers(4, rng)
    live = [feed.Quote(14, side=0, price=BID_A + STEP, size=50)] + fillers(4, rng)
    on_a = lines.put(0, cycle, X, 1001, waiting, tag="wait")
    c0_a = price_cycle(on_a, 0, feed.SHORT_PRICE)
    for start, lane in [(cycle + d, lane) for d in (-1, 0, 1) for lane in (0, 4)]:
        probe = xgmii.Transfer(1, start, lane, frame_of(Y, 1001, live))
        if price_cycle(probe, 0) == c0_a:
            break
    else:
        raise CaseError("no start puts both prices in one cycle")
    on_b = lines.put(1, start, Y, 1001, live, lane=lane, tag="live")
    lines.put(0, lines.free[0], Y, 1001, live, tag="livecopy")
    lines.put(1, lines.free[1], X, 1001, waiting, tag="waitcopy")
    case.config["covers"] = ["wait_queue_behind_live"]
    case, model, expected = finish(case, cycle + 800)
    c0_b = price_cycle(on_b, 0)
    expect_start(expected, "pair 2 leg a", c0_b + TICK_TO_TRADE, "live beside a waiting token")
    order = [o.label.split(" msg")[0] for o in expected.orders]
    expect(order == ["pair 2 leg a", "pair 2 leg b", "pair 0 leg a", "pair 0 leg b"],
           f"port order {order}")
    token = [t for t in model.tokens if t.delivery.frame.transfer is on_a][0]
    expect(not token.live and token.shown == token.decided + 2, "the token did not wait")
    return case


def case_live_same_start():
    """Copies of one frame start on both lines in the same cycle, line A's in lane 4 and line B's
    in lane 0. The sequence field is programmed at datagram offset 10, so B's lands a word before
    A's. Both start live, B's copy wins at its landing and A's is withdrawn, so the order of B's
    first price starts in cycle 26."""
    config = live_config(channels=(X,))
    config["extract"]["seq"] = [SAME_START_SEQ_OFFSET, 4, True]
    add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_LEAD_LEG)
    case = scenario.Scenario("live_same_start", GENERATOR, config)
    rng = random.Random(251)

    def frame(seq, quotes):
        # The sequence number sits in the middle of the header's time field
        datagram = feed.Datagram(X, seq, quotes, send_time=seq << 16)
        return feed.build_frame(CHANNELS[X], datagram)

    def put(line, cycle, lane, seq, quotes, tag):
        transfer = xgmii.Transfer(line, cycle, lane, frame(seq, quotes), tag=tag)
        case.transfers.append(transfer)
        return transfer

    load = base.load_book(1000, [10], [11]).messages
    put(0, TRAFFIC_START, 0, 1000, load, "book_a")
    put(1, TRAFFIC_START + base.SKEW, 0, 1000, load, "book_b")
    cycle = TRAFFIC_START + 400
    quotes = [feed.Quote(10, side=0, price=BID_A + STEP, size=50)] + fillers(2, rng)
    received = [rx.receive(xgmii.Transfer(line, cycle, lane, frame(1001, quotes)),
                           config["channels"], config["extract"]["seq"], config["max_frame"])
                for line, lane in ((0, 4), (1, 0))]
    expect(received[0].first_payload_cycle == received[1].first_payload_cycle,
           "first payload words in different cycles")
    expect(received[1].seq_cycle < received[0].seq_cycle, "line B's sequence field lands later")
    put(0, cycle, 4, 1001, quotes, "same_a_")
    on_b = put(1, cycle, 0, 1001, quotes, "same_b_")
    case.config["covers"] = ["live_same_start_both_lines"]
    case, model, expected = finish(case, cycle + 600)
    expect_start(expected, "pair 0 leg a", price_cycle(on_b, 0) + TICK_TO_TRADE,
                 "line B's copy of a same-cycle start")
    return case


def case_live_full_load():
    """Both lines at full rate, line A with channel X's datagrams and line B with channel Y's,
    back to back with B 28 bytes behind, so that many prices of the two lines land in one cycle.
    One- and two-sided triggers in every other datagram of each line, at random messages, all
    start in cycle 26, early ones included, from frames that start in lanes 0 and 4."""
    config = live_config()
    datagrams = 24
    triggers = {X: list(range(datagrams // 2)), Y: list(range(datagrams // 2, datagrams))}
    for channel, pairs in triggers.items():
        for pair in pairs:
            add_pair(config, pair, 100 + 2 * pair, 101 + 2 * pair, channel, channel)
    case = scenario.Scenario("live_full_load", GENERATOR, config)
    rng = random.Random(109)
    lines = Lines(case)
    # The tables of 24 pairs take about 1,900 accesses
    start = load_books(lines, FULL_LOAD_START, {
        channel: ([100 + 2 * p for p in pairs], [101 + 2 * p for p in pairs])
        for channel, pairs in triggers.items()}) + 200
    checks = []
    for line, channel in ((0, X), (1, Y)):
        stream = flow_cases.Stream(case, start, 0)
        stream.position += 28 * line
        pairs = iter(triggers[channel])
        for index in range(datagrams):
            quotes = fillers(flow_cases.FULL_MESSAGES - 1, rng)
            spot = None
            # Line A triggers in odd datagrams and line B in even ones, in the first half, so
            # that the port is idle for every trigger
            if index % 2 == 1 - line:
                pair = next(pairs)
                spot = rng.randrange(len(quotes) // 2)
                if rng.randrange(2):
                    trigger = feed.Quote(100 + 2 * pair, two_sided=True, bid_price=BID_A + STEP,
                                         ask_price=ASK_A + STEP, bid_size=5, ask_size=5)
                else:
                    trigger = feed.Quote(100 + 2 * pair, side=0, price=BID_A + STEP, size=5)
                quotes.insert(spot, trigger)
            frame = frame_of(channel, 1001 + index, quotes)
            cycle, lane = divmod(stream.position, flow_cases.WORD)
            transfer = xgmii.Transfer(line, cycle, lane, frame, tag=f"full{line}_{index}_")
            case.transfers.append(transfer)
            stream.advance(frame)
            if spot is not None:
                template = feed.TWO_SIDED if trigger.two_sided else feed.ONE_SIDED
                checks.append((pair, price_cycle(transfer, spot, template), lane))
    case.config["covers"] = ["latency_both_lines_full"]
    last = max(t.end_cycle() for t in case.transfers)
    case, model, expected = finish(case, last + 200)
    for pair, c0, _ in checks:
        found = expect_start(expected, f"pair {pair} leg a", c0 + TICK_TO_TRADE, "full load")
        expect(found[0].latency_from == c0, f"pair {pair}: latency not measured")
    expect({lane for _, _, lane in checks} == {0, 4}, "starts in one lane only")
    early = [t for t in model.tokens if t.early and t.cycle0 in {c0 for _, c0, _ in checks}]
    expect(early, "no trigger of line A is early")
    return case


def sized_for_verdict(line, start, channel, seq, first, low, high):
    """Fillers and 16-byte pads behind `first` that put the frame's verdict in [low, high]."""
    for count in range(1, 200):
        for pads in range(3):
            probe = xgmii.Transfer(line, start, 0, frame_of(channel, seq, [first] + fillers(
                count, random.Random(count)) + [PAD] * pads))
            if low <= verdict_cycle(probe) <= high:
                return count, pads
    raise CaseError(f"no frame ends between {low} and {high}")


def case_live_versions():
    """Two speculative versions of one pair's trigger state. The pair starts disarmed, with leg A
    on X three steps of z too high. X's message brings z to 1.0 and arms it, then Y's message
    moves leg B so that z is 2.5 and the pair enters, depending on both open frames. A bad
    verdict 22 or 23 cycles after Y's price comes after the entry's trigger-state write and drops
    its action before the gate's result. With X bad both versions go and the pair stays disarmed,
    and with Y bad only X's arming stays. With both good the entry stands. A good copy of Y's
    datagram then trades only where the pair is armed and flat."""
    config = live_config()
    variants = (("x_bad", X), ("y_bad", Y), ("both_good", None))
    legs = [(10 + 10 * index, 11 + 10 * index) for index in range(len(variants))]
    for index, (leg_a, leg_b) in enumerate(legs):
        add_pair(config, 4 * index, leg_a, leg_b, X, Y)
    case = scenario.Scenario("live_versions", GENERATOR, config)
    rng = random.Random(113)
    lines = Lines(case)
    book_x = [feed.Quote(a, two_sided=True, bid_price=BID_A + 3 * LEG_A_UP, ask_price=ASK_A,
                         bid_size=1, ask_size=1) for a, _ in legs]
    lines.both(TRAFFIC_START, X, 1000, book_x, tag="bookx_")
    cycle = load_books(lines, TRAFFIC_START + 300, {Y: ([], [b for _, b in legs])})
    seq = {X: 1001, Y: 1001}
    plans = []
    for index, (name, bad) in enumerate(variants):
        leg_a, leg_b = legs[index]
        start = cycle + 800 * index
        x_quote = feed.Quote(leg_a, side=0, price=BID_A + LEG_A_UP, size=50)
        y_quote = feed.Quote(leg_b, side=1, price=ASK_B - LEG_B_DOWN, size=70)
        probe = xgmii.Transfer(1, start + 16, 0, frame_of(Y, seq[Y], [y_quote]))
        c0_y = price_cycle(probe, 0)
        ends = {channel: (c0_y + 22, c0_y + 23) if channel == bad else (c0_y + 60, c0_y + 70)
                for channel in (X, Y)}
        x_count, x_pads = sized_for_verdict(0, start, X, seq[X], x_quote, *ends[X])
        y_count, y_pads = sized_for_verdict(1, start + 16, Y, seq[Y], y_quote, *ends[Y])
        lines.put(0, start, X, seq[X], [x_quote] + fillers(x_count, rng) + [PAD] * x_pads,
                  tag=f"{name}_x", error="fcs" if bad == X else None)
        lines.put(1, start + 16, Y, seq[Y], [y_quote] + fillers(y_count, rng) + [PAD] * y_pads,
                  tag=f"{name}_y", error="fcs" if bad == Y else None)
        for channel in (X, Y):
            if channel != bad:
                seq[channel] += 1

        # Y's datagram once more, good on both lines
        again = lines.both(start + 400, Y, seq[Y], [y_quote] + fillers(2, rng),
                           tag=f"{name}_yagain")
        seq[Y] += 1
        plans.append((index, name, c0_y, price_cycle(again[0], 0)))
    case.config["covers"] = ["two_speculative_versions"]
    case, model, expected = finish(case, cycle + 800 * len(variants) + 400)
    for index, name, c0_y, c0_again in plans:
        pair = 4 * index
        found = orders_of(expected, f"pair {pair} leg a")
        starts = [o.start_cycle for o in found if not o.aborted]
        if name == "both_good":
            expect(starts == [c0_y + TICK_TO_TRADE], f"{name}: orders start in {starts}")
        elif name == "x_bad":
            expect(not found, f"{name}: the pair traded in {starts}")
        else:
            expect(starts == [c0_again + TICK_TO_TRADE], f"{name}: orders start in {starts}")
        expect(model.market.most_versions.get(pair) == 2, f"{name}: one version at most")
    return case


CASE_BUILDERS = {
    "live_winner": case_live_winner,
    "live_same_cycle": case_live_same_cycle,
    "live_cross_pair": case_live_cross_pair,
    "live_two_verdicts": case_live_two_verdicts,
    "live_replay": case_live_replay,
    "live_verify_mixed": case_live_verify_mixed,
    "live_channel_mismatch": case_live_channel_mismatch,
    "live_buffer_full": case_live_buffer_full,
    "live_wait_queue": case_live_wait_queue,
    "live_full_load": case_live_full_load,
    "live_same_start": case_live_same_start,
    "live_versions": case_live_versions,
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
