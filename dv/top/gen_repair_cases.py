#!/usr/bin/env python3
"""Generate the top-level cases of body sums, absent legs, abort times and replayed histogram
samples in dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from gen_cases import ASK_B, BID_A, BID_B, Q24, STEP, leg_a, leg_b  # noqa: E402
from tbt_model import engine, feed, order, regprog, risk, scenario, xgmii, zmath  # noqa: E402

GENERATOR = "dv/top/gen_repair_cases.py"
CASES = base.CASES
TRAFFIC_START = base.TRAFFIC_START
# A body commit or load has written BODY_SUM well within this many cycles
SUM_SETTLE = 100
# Spacing of the timed register lines of the body cases
LINE_SPACING = 10
# Histogram settings at reset: bin 0 counts a latency of 20 cycles, and there are 32 bins
HIST_BASE = 0x14
HIST_BINS = 32
# Verdict cycle of the bad trigger frames, counted from the order's start word
ABORT_SWEEP = (-1, 0, 1, 2)
PAD_TYPE = feed.TYPE_UNKNOWN
# INST_COMMIT field SLOTS
COMMIT_SLOTS = 1 << 17


class CaseError(Exception):
    """The model's expectation is not the one the case was built for."""


# Body sums

def body_with(fill, patch, rng=None):
    """A 64-byte body of `fill` bytes (or random bytes from 0xC0 to 0xFF) with zeros at every
    patched position of `patch`."""
    if rng is None:
        body = bytearray([fill] * order.BODY_BYTES)
    else:
        body = bytearray(rng.randrange(0xC0, 0x100) for _ in range(order.BODY_BYTES))
    body[patch["side_offset"]] = 0
    for offset in (patch["price_offset"], patch["size_offset"], patch["id_offset"]):
        body[offset:offset + 4] = bytes(4)
    return bytes(body)


def halfword_total(body):
    return sum(int.from_bytes(body[i:i + 2], "big") for i in range(0, len(body), 2))


def timed_body_reads(case, cycle, instrument):
    """BODY_COMMIT of the instrument's body again and BODY_LOAD of it, each followed by a read of
    BODY_SUM once it has settled."""
    prog = regprog.Programmer(case)
    body = bytes.fromhex(case.config["bodies"][str(instrument)])
    total = order.ones_sum(body)
    for index, word in enumerate(regprog.staged_words(body)):
        prog.write("BODY_STAGE", word, index=index, cycle=cycle)
        cycle += LINE_SPACING
    prog.write("BODY_COMMIT", instrument, cycle=cycle)
    cycle += SUM_SETTLE
    prog.read("BODY_SUM", total, mask=0xFFFF, cycle=cycle)
    cycle += LINE_SPACING
    prog.write("BODY_LOAD", instrument, cycle=cycle)
    cycle += SUM_SETTLE
    prog.read("BODY_SUM", total, mask=0xFFFF, cycle=cycle)
    return cycle + LINE_SPACING


def case_body_sum():
    """Bodies whose halfwords add up to 0x100000 or more: all 0xFF outside the patch fields of
    either descriptor, and random bytes from 0xC0 to 0xFF. BODY_SUM is read back after a commit
    and a load, then pair 0 trades the all-0xFF bodies and pair 1 the random one on session 0
    right behind, so the session's next order is checked too."""
    config = base.base_config(num_pairs=0)
    base.add_pair(config, 0, leg_a(0), leg_b(0))
    base.add_pair(config, 1, leg_a(1), leg_b(1), mode=engine.MODE_LEAD_LEG)
    rng = random.Random(401)
    bodies = {leg_a(0): body_with(0xFF, base.PATCH), leg_b(0): body_with(0xFF, base.PATCH_LE),
              leg_a(1): body_with(None, base.PATCH, rng)}
    for instrument, body in bodies.items():
        if halfword_total(body) < 0x100000:
            raise CaseError(f"body of {instrument} adds up to {halfword_total(body):#x}")
        config["bodies"][str(instrument)] = body.hex()
    if order.ones_sum(bodies[leg_a(0)]) != 0x00FF:
        raise CaseError("the all-0xFF body of session 0 does not sum to 0x00FF")
    case = scenario.Scenario("repair_body_sum", GENERATOR, config)
    base.book_for(case, 1000, TRAFFIC_START, [0, 1])
    trigger = feed.Datagram(0, 1001, [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50),
                                      feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=50)])
    base.both_lines(case, 0, trigger, TRAFFIC_START + 300, tag="trigger")
    case.end_cycle = TRAFFIC_START + 1000
    regprog.program(case)
    cycle = TRAFFIC_START - 1500
    if len(case.script) * base.CYCLES_PER_ACCESS >= cycle:
        raise CaseError("the tables are still loading when the body lines start")
    for instrument in bodies:
        cycle = timed_body_reads(case, cycle, instrument)
    if cycle >= TRAFFIC_START:
        raise CaseError("the body lines run into the traffic")
    model = engine.Model(case)
    model.run()
    sessions = [o.session for o in model.expected.orders]
    if sessions != [0, 1, 0]:
        raise CaseError(f"orders on sessions {sessions}, not 0, 1 and 0")
    closing_reads(case, model)
    return case


# Absent legs

def quote(instrument, price, side=0, size=50):
    return feed.Quote(instrument, side=side, price=price, size=size)


def actions_of(model, pairs):
    """Actions the model has each pair take over the whole case."""
    taken = {pair: 0 for pair in pairs}
    for pair, _, action, _ in model.expected.decisions:
        if pair in taken and action != engine.ACT_NONE:
            taken[pair] += 1
    return taken


def slot_byte(pair, leg):
    return (0x80 | ((pair // 4) << 1) | (1 if leg == "b" else 0)) << (8 * (pair % 4))


def case_absent_remap():
    """Leg B of three armed pairs moves to an instrument that was committed and never quoted,
    one pair each in lead-leg, shadow and both-legs mode. Then leg A's bid moves by one tick,
    half a tick of the mid, which with leg B at zero would be far past the entry level. Leg B
    is absent, so no pair decides, arms, sends or reports."""
    config = riskgen.risk_config(num_pairs=0)
    modes = (engine.MODE_LEAD_LEG, engine.MODE_SHADOW, engine.MODE_BOTH_LEGS)
    for pair, mode in enumerate(modes):
        base.add_pair(config, pair, leg_a(pair), leg_b(pair), mode=mode)
    moved = {pair: 30 + pair for pair in range(len(modes))}
    for pair, instrument in moved.items():
        base.add_instrument(config, instrument, 1)
    case = scenario.Scenario("repair_absent_remap", GENERATOR, config)
    host = riskgen.Host(case)
    t = riskgen.TRAFFIC_START
    base.book_for(case, 1000, t, range(len(modes)))

    # Old instrument without the slot, then the new one with it
    config["remaps"] = []
    cycle = t + 300
    for pair, instrument in moved.items():
        first = cycle
        old_slots = regprog.slot_word(config, leg_b(pair)) & ~(0xFF << (8 * (pair % 4)))
        cycle = host.write(cycle, "INST_SLOTS", old_slots)
        cycle = host.write(cycle, "INST_COMMIT", COMMIT_SLOTS | leg_b(pair))
        cycle = host.write(cycle + 40, "INST_SLOTS", slot_byte(pair, "b"))
        commit = cycle
        cycle = host.write(cycle, "INST_COMMIT", COMMIT_SLOTS | instrument)
        done = commit + risk.STORE_LANDING
        config["remaps"].append({"begin": first, "cycle": done, "pair": pair, "leg": "b",
                                 "instrument": instrument})
        config["timeline"].append({"cycle": done, "op": "remap", "pair": pair, "leg": "b",
                                   "instrument": instrument})
        cycle = done + LINE_SPACING
    moves = cycle + 200
    quotes = [quote(leg_a(pair), BID_A + 1) for pair in range(len(modes))]
    riskgen.send(case, 1001, quotes, moves, tag="half_tick")
    cycle = moves + 300
    for pair in range(len(modes)):
        cycle = host.status(cycle, pair, engine.FLAT)
    cycle = host.counts(cycle)
    riskgen.finish(case, host, cycle + 100)
    taken = actions_of(risk.model(case), range(len(modes)))
    if any(taken.values()):
        raise CaseError(f"the model has the pairs act: {taken}")
    return case


def case_absent_clear():
    """Leg B of four armed pairs is priced by its ask (pairs 0 and 2) or its mid (pairs 1 and
    3), in lead-leg mode (0, 1) and shadow mode (2, 3). BOOK_CLEAR empties each leg B row, and
    a bid-only quote then writes leg B with its ask at zero, so leg B is absent and no pair
    decides. A two-sided quote of leg B after that makes it whole again and rearms the pairs,
    and leg A's move then enters every pair, which shows that the pairs still trade."""
    config = riskgen.risk_config(num_pairs=0)
    selects = (zmath.PRICE_SEL_ASK, zmath.PRICE_SEL_MID)
    modes = (engine.MODE_LEAD_LEG, engine.MODE_SHADOW)
    pairs = {}
    for mode_index, mode in enumerate(modes):
        for select_index, select in enumerate(selects):
            pair = 2 * mode_index + select_index
            # An ask-priced leg B is 20 half ticks above the mid, which mu takes out
            mu = -(ASK_B - BID_B) // 2 * Q24 if select == zmath.PRICE_SEL_ASK else 0
            base.add_pair(config, pair, leg_a(pair), leg_b(pair), mode=mode, price_sel_b=select,
                          mu=mu)
            pairs[pair] = (mode, select)
    case = scenario.Scenario("repair_absent_clear", GENERATOR, config)
    host = riskgen.Host(case)
    t = riskgen.TRAFFIC_START
    base.book_for(case, 1000, t, pairs)

    cycle = t + 300
    for pair in pairs:
        cycle = host.write(cycle, "BOOK_CLEAR", leg_b(pair), op="book_clear",
                           instrument=leg_b(pair))
    one_sided = cycle + 200
    riskgen.send(case, 1001, [quote(leg_b(pair), BID_B) for pair in pairs], one_sided,
                 tag="bid_only")
    cycle = one_sided + 300
    for pair in pairs:
        cycle = host.status(cycle, pair, engine.FLAT)
    whole = cycle + 100
    riskgen.send(case, 1002, [feed.Quote(leg_b(pair), two_sided=True, bid_price=BID_B,
                                         ask_price=ASK_B, bid_size=100, ask_size=100)
                              for pair in pairs], whole, tag="whole")
    trade = whole + 300
    riskgen.send(case, 1003, [quote(leg_a(pair), BID_A + STEP) for pair in pairs], trade,
                 tag="trade")
    cycle = trade + 400
    cycle = host.counts(cycle)
    riskgen.finish(case, host, cycle + 100)
    taken = actions_of(risk.model(case), pairs)
    if set(taken.values()) != {1}:
        raise CaseError(f"the model has the pairs act {taken} times, not once each at the end")
    return case


# Abort time of day

def tuned_trigger(pair, offset, lane=0):
    """A datagram whose only trigger is its first message, with fillers and a pad behind it so
    that the frame's verdict comes `offset` cycles after the order's start word."""
    rng = random.Random(500 + pair)
    for count in range(4, 12):
        for extra in range(feed.MSG_BYTES):
            quotes = [quote(leg_a(pair), BID_A + STEP)] + base.filler(count, rng)
            quotes.append(feed.Quote(0, msg_type=PAD_TYPE, length=16 + extra))
            datagram = feed.Datagram(0, 1001, quotes)
            transfer = xgmii.Transfer(0, 0, lane, feed.build_frame(base.CHANNELS[0], datagram))
            price = feed.udp_payload_offset(transfer.frame) + feed.HEADER_BYTES + \
                feed.ONE_SIDED.price_end()
            start = transfer.byte_cycle(price) + engine.TICK_TO_TRADE
            verdict = transfer.fcs_cycle() + 1
            if verdict - start == offset:
                return datagram
    raise CaseError(f"no datagram puts the verdict {offset} cycles from the start word")


def case_abort_tod():
    """Cut-through orders whose frame's FCS fails with the verdict one cycle before the start
    word S, in S, and one and two cycles after it. EVT_ORDER_ABORT carries the time of day of
    cycle S once the start word has left and 0 when it never left. A good frame's order then
    shows the same time of day at its start word in EVT_ORDER_SENT."""
    config = base.base_config(num_pairs=0)
    for pair in range(len(ABORT_SWEEP) + 1):
        base.add_pair(config, pair, leg_a(pair), leg_b(pair), mode=engine.MODE_LEAD_LEG)
    config["time_of_day"] = True
    case = scenario.Scenario("repair_abort_tod", GENERATOR, config)
    base.book_for(case, 1000, TRAFFIC_START, range(len(ABORT_SWEEP) + 1))
    cycle = TRAFFIC_START + 300
    for pair, offset in enumerate(ABORT_SWEEP):
        base.both_lines(case, 0, tuned_trigger(pair, offset), cycle, tag=f"verdict{offset:+d}_",
                        a_error="fcs", b_copy=False)
        cycle += 300
    good = len(ABORT_SWEEP)
    trigger = feed.Datagram(0, 1001, [quote(leg_a(good), BID_A + STEP)])
    base.both_lines(case, 0, trigger, cycle, tag="good")
    base.finish(case, cycle + 300)
    model = engine.Model(case)
    model.run()
    outcomes = [entry.outcome for entry in model.entries]
    if outcomes != ["cancelled", "aborted", "aborted", "aborted", "sent"]:
        raise CaseError(f"order outcomes {outcomes}")
    for entry, offset in zip(model.entries, ABORT_SWEEP):
        if entry.start is None or model.drop_cycle(entry) - entry.start != offset:
            raise CaseError(f"{entry.label}: verdict not {offset} cycles from the start word")
    # The case is about the abort times, so the histogram is left unread
    closing_reads(case, model, hist=False)
    return case


# Histogram of live orders

def case_hist_replay():
    """Pair 0 trades on a live frame and its two orders are counted. Then pair 1's trigger frame
    fails its FCS on line A and its good copy comes on line B one cycle later, so it is held and
    replayed. The replay's orders are not of a live frame and leave the histogram as it was."""
    case = scenario.Scenario("repair_hist_replay", GENERATOR, base.base_config(num_pairs=2))
    rng = random.Random(601)
    base.book_for(case, 1000, TRAFFIC_START, [0, 1])
    live = feed.Datagram(0, 1001, [quote(leg_a(0), BID_A + STEP)])
    base.both_lines(case, 0, live, TRAFFIC_START + 300, tag="live")
    replayed = feed.Datagram(0, 1002, base.filler(3, rng) + [quote(leg_a(1), BID_A + STEP)])
    base.both_lines(case, 0, replayed, TRAFFIC_START + 600, tag="standby", a_error="fcs", skew=1)
    base.finish(case, TRAFFIC_START + 900)
    model = engine.Model(case)
    model.run()
    replays = [d for d in model.deliveries if d.source == "replay"]
    if len(replays) != 1 or len([o for o in model.expected.orders if not o.aborted]) != 4:
        raise CaseError("the case is built for one replay and four orders")
    closing_reads(case, model)
    return case


def closing_reads(case, model, hist=True):
    """Order counters and the tick-to-trade histogram, read after the traffic."""
    counters = model.expected.counters
    prog = regprog.Programmer(case)
    cycle = case.end_cycle - base.CLOSING_READS
    for name in ("ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"):
        prog.read(name, counters[name], cycle=cycle)
        cycle = 0
    if not hist:
        return
    latencies = model.hist_samples()
    prog.read("TIME_HIST_COUNT", len(latencies))
    if latencies:
        prog.read("TIME_HIST_MIN", min(latencies), mask=0xFFFF)
        prog.read("TIME_HIST_MAX", max(latencies), mask=0xFFFF)
    bins = [0] * HIST_BINS
    for latency in latencies:
        bins[min(max(latency - HIST_BASE, 0), HIST_BINS - 1)] += 1
    for index, count in enumerate(bins):
        prog.read("TIME_HIST_BIN", count, index=index)


CASE_BUILDERS = {
    "repair_body_sum": case_body_sum,
    "repair_absent_remap": case_absent_remap,
    "repair_absent_clear": case_absent_clear,
    "repair_abort_tod": case_abort_tod,
    "repair_hist_replay": case_hist_replay,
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
