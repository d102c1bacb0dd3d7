#!/usr/bin/env python3
"""Generate the top-level cases in which a pair is stopped or held for a while: a slot row of the
risk gate with bad parity, standing orders past a full table, and a leg remap across channels."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_live_cases as live  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from gen_cases import BID_A, STEP, leg_a  # noqa: E402
from gen_live_cases import expect  # noqa: E402
from tbt_model import engine, regprog, risk, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_hold_cases.py"
WINDOW_RISK = riskgen.WINDOW_RISK
SLOTS_COMMIT = 1 << 17
# Risk PARITY_INJECT bits of a slot row
INJECT_SLOTS_BOTH = 0x2
INJECT_SLOTS_SECOND = 0x20
# PARITY_FAULT bits: both copies of a slot row bad, some pair stopped by a row
FAULT_SLOTS_BOTH = 0x1
FAULT_PAIR_ROW = 0x4
STATUS_PARITY = 0x4
PAIR_LEVEL_ROW = 1 << 16
# PAIR_STATUS bits of the remap marks and the hold
REMAP_BITS = 0x7 << 29
# Lead-leg pairs of the standing order case, and its long frame in 24-byte messages
STANDING_PAIRS = 18
LONG_MESSAGES = 178
LONG_FRAME_LIMIT = 4400
# Message of the open frame that quotes the leg's old instrument again, after the refresh
STALE_INDEX = 50


def quote(instrument, price, size=50):
    return riskgen.quote(instrument, price, size=size)


def slot_commit(host, cycle, instrument, inject=0):
    """A slots commit that moves nothing, so the book sends the instrument's slots to the gate
    again. With `inject` set, the risk window's PARITY_INJECT is written first."""
    if inject:
        cycle = host.write(cycle, "PARITY_INJECT", inject, window=WINDOW_RISK)
    after = host.instrument(cycle, instrument, SLOTS_COMMIT)
    commit = after - risk.STORE_LANDING - riskgen.LINE_SPACING
    copies = {0: 0, INJECT_SLOTS_SECOND: 1, INJECT_SLOTS_BOTH: 2}[inject]
    host.case.config["timeline"].append({"cycle": commit, "op": "slot_update",
                                         "instrument": instrument, "inject": copies})
    return after


def fault_reads(host, cycle, pairs):
    for pair in pairs:
        at = cycle
        cycle = host.read(cycle, "PAIR_LEVEL", lambda m, p=pair, c=at: m.slot_stop_at(c, p),
                          mask=PAIR_LEVEL_ROW, index=pair)
    at = cycle
    cycle = host.read(cycle, "PARITY_FAULT", lambda m, c=at: m.slot_fault_word(c),
                      mask=FAULT_SLOTS_BOTH | FAULT_PAIR_ROW)
    at = cycle
    return host.read(cycle, "STATUS", lambda m, c=at: STATUS_PARITY if m.slot_fault_word(c)
                     else 0, mask=STATUS_PARITY)


def case_risk_slot_copy():
    """Instrument 10 is leg A of pair 0 (lane 0) and of pair 5 (lane 1). Its slot row in the gate
    is written with the second copy bad, and the next adjust finds it: pairs 0 and 5 stop with the
    inhibit bit while pair 1 trades beside them, a second adjust reports the row again, and the
    book's next slot update of 10 lifts the stop, so both pairs trade. Then both copies of the row
    of instrument 14 go bad: every pair stops, and stays stopped after the book has written the
    row again until the host clears PARITY_FAULT bit 0."""
    config = riskgen.risk_config(num_pairs=4)
    base.add_pair(config, 5, leg_a(0), 21)
    case = scenario.Scenario("risk_slot_copy", GENERATOR, config)
    host = riskgen.Host(case)
    t = riskgen.TRAFFIC_START
    base.both_lines(case, 0, base.load_book(1000, [leg_a(p) for p in range(4)],
                                            [base.leg_b(p) for p in range(4)] + [21]),
                    t, tag="book")
    up = BID_A + STEP
    datagrams = []

    # One bad copy: found by an adjust, reported again by the next one and by the slot update
    slot_commit(host, t + 100, leg_a(0), inject=INJECT_SLOTS_SECOND)
    host.adjust(t + 300, leg_a(0), 0)
    fault_reads(host, t + 400, (0, 5, 1))
    datagrams.append((t + 500, [quote(leg_a(0), up), quote(leg_a(1), up)], "copy_bad"))
    host.adjust(t + 800, leg_a(0), 0)
    slot_commit(host, t + 900, leg_a(0))
    fault_reads(host, t + 1100, (0, 5))
    datagrams.append((t + 1200, [quote(leg_a(0), BID_A, size=61)], "copy_rearm"))
    datagrams.append((t + 1400, [quote(leg_a(0), up, size=62)], "copy_trade"))

    # Both copies: every pair stops until the fault is cleared, though the row is written again
    slot_commit(host, t + 1800, leg_a(2), inject=INJECT_SLOTS_BOTH)
    cycle = host.write(t + 2000, "ADJUST_QTY", 0)
    host.error_write(cycle, "ADJUST_COMMIT", leg_a(2), op="adjust", instrument=leg_a(2), qty=0)
    fault_reads(host, t + 2100, ())
    datagrams.append((t + 2200, [quote(leg_a(3), up)], "both_bad"))
    slot_commit(host, t + 2400, leg_a(2))
    fault_reads(host, t + 2600, ())
    datagrams.append((t + 2700, [quote(leg_a(2), up)], "both_written"))
    host.write(t + 2900, "PARITY_FAULT", FAULT_SLOTS_BOTH, op="parity_fault_clear")
    fault_reads(host, t + 3000, ())
    datagrams.append((t + 3100, [quote(leg_a(p), BID_A, size=61) for p in (2, 3)], "both_rearm"))
    datagrams.append((t + 3300, [quote(leg_a(p), up, size=62) for p in (2, 3)], "both_trade"))

    seq = 1001
    for cycle0, quotes, tag in datagrams:
        riskgen.send(case, seq, quotes, cycle0, tag=tag)
        seq += 1
    cycle = host.position(t + 3600, leg_a(0))
    host.counts(cycle)
    case.config["covers"] = ["risk_slot_one_copy"]
    riskgen.finish(case, host, cycle + 100)

    # The stop must show in the outcome: fails with the inhibit bit, then trades
    expected = risk.model(case).expected
    fails = [e for e in expected.events if e.code == engine.CODE["RISK_FAIL"]]
    inhibit = engine.RISK_REASON_BITS["inhibit"]
    expect(sorted(e.ident for e in fails) == [0, 2, 3, 5] and
           all(e.data0 == inhibit for e in fails), f"fails {[(e.ident, e.data0) for e in fails]}")
    for pair in (0, 1, 2, 3, 5):
        expect(live.orders_of(expected, f"pair {pair} leg"), f"pair {pair} does not trade")
    return case


def remap_status(host, cycle, pair):
    return host.read(cycle, "PAIR_STATUS", lambda m, c=cycle: m.remap_status_at(pair, c),
                     mask=REMAP_BITS, index=pair)


def case_remap_hold():
    """Leg A of pair 0 moves from instrument 10 of channel 0 to instrument 30 of channel 1 while a
    1,500-byte frame of channel 0 that wrote 10 just before the move is still open. PAIR_STATUS
    shows REMAP_A and REMAP_WAIT during the move and REMAP_WAIT alone after the refresh. A
    channel 1 quote on 30 that crosses the entry level comes in the hold, and a quote on 10 in the
    open frame no longer reaches the pair, so neither trades. Once the frame has closed, the next
    quote on 30 enters on 30's prices at 26 cycles."""
    config = riskgen.risk_config(num_pairs=2)
    base.add_instrument(config, 30, 0)
    config["instruments"]["30"]["channel"] = 1
    case = scenario.Scenario("remap_hold", GENERATOR, config)
    host = riskgen.Host(case)
    rng = random.Random(263)
    lines = live.Lines(case)
    t = riskgen.TRAFFIC_START
    lines.both(t, 0, 1000, base.load_book(1000, [leg_a(0), leg_a(1)],
                                          [base.leg_b(0), base.leg_b(1)]).messages, tag="book0_")
    lines.both(t + 300, 1, 1000, base.load_book(1000, [30], []).messages, tag="book1_")
    up = BID_A + STEP

    # Channel 0's long frame, on line A only: 10 moves a little first, and later would cross
    start = t + 700
    quotes = [quote(leg_a(0), BID_A + 2)] + live.fillers(STALE_INDEX - 1, rng) + \
        [quote(leg_a(0), up)] + live.fillers(live.BIG_MESSAGES - STALE_INDEX - 1, rng) + \
        [live.PAD]
    old_frame = lines.put(0, start, 0, 1001, quotes, tag="open0_")
    first = live.price_cycle(old_frame, 0)

    # Slots of 10 without pair 0, then those of 30 with it
    old_slots = regprog.slot_word(config, leg_a(0)) & ~0xFF
    cycle = host.write(first + 10, "INST_SLOTS", old_slots)
    mark = cycle
    cycle = host.write(cycle, "INST_COMMIT", SLOTS_COMMIT | leg_a(0))
    cycle = remap_status(host, mark + risk.HOST_LANDING + 5, 0)
    cycle = host.write(cycle + 5, "INST_SLOTS", 0x80)
    commit = cycle
    host.write(commit, "INST_COMMIT", SLOTS_COMMIT | 30)
    done = commit + risk.STORE_LANDING
    case.config["remaps"] = [{"begin": first + 10, "mark": mark, "commit": commit, "cycle": done,
                              "pair": 0, "leg": "a", "instrument": 30, "old": leg_a(0)}]
    case.config["timeline"] += [{"cycle": mark, "op": "remap_mark", "pair": 0},
                                {"cycle": done, "op": "remap", "pair": 0, "leg": "a",
                                 "instrument": 30}]
    remap_status(host, done + 5, 0)

    # Channel 1 crosses on 30 in the hold, then again once channel 0's frame has closed
    held = lines.put(1, done + 5, 1, 1001, [quote(30, up, size=51)] + live.fillers(2, rng),
                     tag="held1_")
    verdict = live.verdict_cycle(old_frame)
    remap_status(host, verdict + 20, 0)
    lines.put(0, lines.free[0], 1, 1001, live.quotes_of(held), tag="held1_copy")
    after = lines.both(verdict + 100, 1, 1002, [quote(30, up, size=52)] + live.fillers(2, rng),
                       tag="after1_")
    lines.put(1, lines.free[1], 0, 1001, quotes[:-1], tag="open0_copy")
    cycle = host.position(verdict + 400, 30)
    cycle = host.position(cycle, leg_a(0))
    host.counts(cycle)
    case.config["covers"] = ["remap_hold_open_frame"]
    riskgen.finish(case, host, cycle + 100)

    # Nothing before the hold ends, then leg A sells 30 at its bid less the aggression
    model = risk.model(case)
    stale = live.price_cycle(old_frame, STALE_INDEX)
    expect(model.remap_hold_end(case.config["remaps"][0]) == verdict,
           "the hold does not end at the open frame's verdict")
    expect(done < live.price_cycle(held, 0) and stale > done and stale < verdict,
           "the crossings do not come in the hold")
    orders = live.orders_of(model.expected, "pair 0 leg")
    expect(len(orders) == 2 and orders[0].start_cycle == live.price_cycle(after[0], 0)
           + engine.TICK_TO_TRADE, f"pair 0 orders {[(o.label, o.start_cycle) for o in orders]}")
    return case


def trigger_run(pairs, rng):
    """A trigger every 18 cycles (six 24-byte messages), so each order finds the port free."""
    quotes = []
    for pair in pairs:
        quotes += [quote(standing_leg(pair), BID_A + STEP)] + live.fillers(5, rng)
    return quotes


def standing_leg(pair):
    return 40 + pair


def case_standing_full():
    """Channel 0's frame on line A is 4,300 bytes long, and its first messages write leg B of 20
    lead-leg pairs. Channel 1's frames on line B then trigger pairs 0 to 17 one every 18 cycles,
    so each order starts in cycle 26 and stands on channel 0's frame after its own has closed.
    Thirteen orders of a good frame take table entries 0 to 12. The next frame's orders leave
    before it fails its FCS: pairs 13 to 15 take entries 13 to 15, and pairs 16 and 17 find the
    table full and are kept by pair. Between them channel 0's own frame triggers pairs 18 and 19,
    whose orders are kept by pair on that frame alone. The bad verdict halts the three entries'
    pairs and then pairs 16 and 17, each with EVT_UNVERIFIED_SEND, and channel 0's good verdict
    retires the rest and clears the masks of pairs 18 and 19 without a halt."""
    config = riskgen.risk_config(num_pairs=0)
    config["max_frame"] = LONG_FRAME_LIMIT
    readers = []
    for pair in range(STANDING_PAIRS + 2):
        reader = 100 + pair // 4
        riskgen.lead_pair(config, pair, standing_leg(pair), reader, 10)
        if pair < STANDING_PAIRS:
            config["instruments"][str(standing_leg(pair))]["channel"] = 1
        if reader not in readers:
            readers.append(reader)
    own = [standing_leg(STANDING_PAIRS), standing_leg(STANDING_PAIRS + 1)]
    case = scenario.Scenario("standing_full", GENERATOR, config)
    host = riskgen.Host(case)
    rng = random.Random(269)
    lines = live.Lines(case)
    t = riskgen.TRAFFIC_START
    legs = [standing_leg(p) for p in range(STANDING_PAIRS)]
    lines.both(t, 0, 1000, base.load_book(1000, own, readers).messages, tag="book0_")
    lines.both(t + 300, 1, 1000, base.load_book(1000, legs, []).messages, tag="book1_")

    # The long frame writes every reader leg first, at its loaded price. A probe of the same
    # length gives its timing, so its own two triggers can be placed between channel 1's.
    start = t + 700
    head = [quote(reader, base.BID_B) for reader in readers]
    fill = live.fillers(LONG_MESSAGES - len(head), rng)
    probe = xgmii.Transfer(0, start, 0, live.frame_of(0, 1001, head + fill))
    good = lines.put(1, live.price_cycle(probe, len(head)) + 10, 1, 1001,
                     trigger_run(range(13), rng), tag="good1_")
    gap = live.fillers(12, rng)
    bad_quotes = trigger_run(range(13, 16), rng) + gap + trigger_run(range(16, 18), rng) + \
        live.fillers(18, rng)
    bad = lines.put(1, good.end_cycle() + 2, 1, 1002, bad_quotes, tag="bad1_", error="fcs")
    cycle0 = live.price_cycle(bad, 12) + engine.ORDER_SPACING
    for pair in (STANDING_PAIRS, STANDING_PAIRS + 1):
        index = next(k for k in range(len(head), LONG_MESSAGES)
                     if live.price_cycle(probe, k) >= cycle0)
        fill[index - len(head)] = quote(standing_leg(pair), BID_A + STEP)
        cycle0 = live.price_cycle(probe, index) + engine.ORDER_SPACING
    expect(cycle0 <= live.price_cycle(bad, 30), "channel 0's triggers overrun pair 16's")
    long_frame = lines.put(0, start, 0, 1001, head + fill, tag="long0_")

    # PAIR_STATUS shows the committed state, which waits for the long frame's verdict
    cycle = live.verdict_cycle(long_frame) + 20
    for pair, state in ((0, engine.ENTRY_PENDING), (13, engine.HALTED), (15, engine.HALTED),
                        (16, engine.HALTED), (17, engine.HALTED), (18, engine.ENTRY_PENDING),
                        (19, engine.ENTRY_PENDING)):
        cycle = host.status(cycle, pair, state)
    lines.put(1, cycle + 100, 1, 1002, live.fillers(4, rng), tag="after1_")
    cycle = host.position(cycle + 300, standing_leg(0))
    cycle = host.position(cycle, standing_leg(STANDING_PAIRS - 1))
    host.counts(cycle)
    case.config["covers"] = ["standing_kept_by_pair"]
    riskgen.finish(case, host, cycle + 100)

    # Every order at 26 cycles and standing, the halts in entry order and then pair order
    model = risk.model(case)
    expected = model.expected
    orders = [o for o in expected.orders if "leg a" in o.label]
    expect(len(orders) == STANDING_PAIRS + 2 and all(o.latency_from is not None for o in orders),
           f"orders {[(o.label, o.start_cycle, o.latency_from) for o in orders]}")
    expect(long_frame.end_cycle() > orders[-1].start_cycle + engine.ORDER_FCS_WORD + 40,
           "the long frame closes before the last order has left")
    sends = [e for e in expected.events if e.code == engine.CODE["UNVERIFIED_SEND"]]
    expect([e.flags for e in sends] == [0, 0, 0, 1, 1] and
           [e.aux & 0xFF for e in sends] == list(range(13, STANDING_PAIRS)),
           f"unverified sends {[e.describe() for e in sends]}")
    expect(model.standing.free_at(orders[15].start_cycle + engine.ORDER_FCS_WORD + 1) == 0,
           "the table is not full")
    return case


CASE_BUILDERS = {
    "risk_slot_copy": case_risk_slot_copy,
    "remap_hold": case_remap_hold,
    "standing_full": case_standing_full,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=base.CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        case.save(args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    sys.exit(main())
