#!/usr/bin/env python3
"""Generate the top-level cases that reach the risk gate's and order builder's rarer outcomes in
dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_inhibit_cases as inhibit  # noqa: E402
import gen_live_cases as live  # noqa: E402
from gen_live_cases import ASK_A, BID_A, STEP, X, expect  # noqa: E402
from tbt_model import engine, feed, regprog, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_cover_cases.py"
# A session that has no header committed
NO_HEADER_SESSION = 2


def fail_bits(expected, code):
    return [e for e in expected.events if e.code == engine.CODE[code]]


def case_risk_fail_price():
    """Instrument 10 is quoted at a bid of 1 with its ask moved up to keep pair 0's z at 0. A
    higher ask then makes pair 0 sell leg A at the bid less its aggression of 1, which is below 1,
    so the lane's pre-check fails the action with the price bit. Pair 1 trades in the same
    datagram. Pair 0 trades both legs, because the leg B quantity that EVT_RISK_FAIL carries in
    lead leg only mode is not specified."""
    config = live.live_config(channels=(X,))
    live.add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_BOTH_LEGS)
    live.add_pair(config, 1, 30, 31, X, X, mode=engine.MODE_LEAD_LEG)
    case = scenario.Scenario("risk_fail_price", GENERATOR, config)
    rng = random.Random(229)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([30], [11, 31])})
    low = feed.Quote(10, two_sided=True, bid_price=1, ask_price=BID_A + ASK_A - 1, bid_size=5,
                     ask_size=100)
    lines.both(cycle, X, 1001, [low] + live.fillers(1, rng), tag="low_")
    lines.both(cycle + 400, X, 1002, [feed.Quote(10, side=1, price=BID_A + ASK_A - 1 + STEP,
                                                 size=100), inhibit.trigger_a(30)] +
               live.fillers(1, rng), tag="trigger_")
    case.config["covers"] = ["risk_fail_price"]
    case.end_cycle = cycle + 1400
    regprog.program(case)
    _, expected = inhibit.model_of(case)
    inhibit.closing(case, expected)
    fails = fail_bits(expected, "RISK_FAIL")
    expect(len(fails) == 1 and fails[0].ident == 0 and
           fails[0].data0 == engine.RISK_REASON_BITS["price"], "no price fail on pair 0")
    expect(len(inhibit.pair_orders(expected, 1)) == 1, "pair 1 does not trade")
    return case


def case_abort_no_header():
    """Instrument 40, leg A of pair 0, belongs to a session whose header was never committed.
    Pair 0's order is cancelled at its start check with EVT_ORDER_ABORT reason 4 and no byte on
    the port. It has taken an order ID, so pair 1's order that follows carries the next one."""
    config = live.live_config(channels=(X,))
    live.add_pair(config, 0, 40, 11, X, X, mode=engine.MODE_LEAD_LEG)
    live.add_pair(config, 1, 30, 31, X, X, mode=engine.MODE_LEAD_LEG)
    config["instruments"]["40"]["session"] = NO_HEADER_SESSION
    case = scenario.Scenario("abort_no_header", GENERATOR, config)
    rng = random.Random(233)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([40, 30], [11, 31])})
    lines.both(cycle, X, 1001, [inhibit.trigger_a(40)] + live.fillers(1, rng), tag="cancel_")
    lines.both(cycle + 400, X, 1002, [inhibit.trigger_a(30)] + live.fillers(1, rng),
               tag="next_")
    case.config["covers"] = ["abort_no_header"]
    case.end_cycle = cycle + 1400
    regprog.program(case)
    _, expected = inhibit.model_of(case)
    inhibit.closing(case, expected)
    aborts = fail_bits(expected, "ORDER_ABORT")
    expect(len(aborts) == 1 and aborts[0].flags == engine.ABORT_NO_HEADER, "no abort, reason 4")
    expect(not fail_bits(expected, "PARITY"), "a parity event")
    expect(expected.counters["ORDERS_ABORTED"] == 1, "ORDERS_ABORTED is not 1")
    expect([o.label.split(" leg")[0] for o in expected.orders] == ["pair 1"],
           f"orders {[o.label for o in expected.orders]}")
    return case


def case_queue_full():
    """One datagram triggers ten pairs that trade both legs and then four that trade leg A only,
    three cycles apart. The order port takes an order every 18 cycles, so the queue of 16 fills.
    Actions that find fewer free slots than legs fail with the queue_full bit, and a one-leg
    action takes the last free slot."""
    config = live.live_config(channels=(X,))
    both, lead = 10, 4
    for pair in range(both + lead):
        mode = engine.MODE_BOTH_LEGS if pair < both else engine.MODE_LEAD_LEG
        live.add_pair(config, pair, 100 + 2 * pair, 101 + 2 * pair, X, X, mode=mode)
    pairs = range(both + lead)
    # A departure from the queue must not fall within a cycle of a check that it decides, so
    # a filler is moved through the burst until none does
    for pad_at in range(both + lead):
        try:
            return queue_burst(config, pairs, pad_at)
        except engine.ModelError:
            continue
    raise live.CaseError("every burst meets a departure")


def queue_burst(config, pairs, pad_at):
    case = scenario.Scenario("queue_full", GENERATOR, config)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {
        X: ([100 + 2 * p for p in pairs], [101 + 2 * p for p in pairs])})
    quotes = [inhibit.trigger_a(100 + 2 * p) for p in pairs]
    quotes.insert(pad_at, base.filler(1, random.Random(239))[0])
    burst, _ = lines.both(cycle, X, 1001, quotes, tag="burst_")
    case.config["covers"] = ["risk_fail_queue_full", "order_queue_full"]
    case.end_cycle = cycle + 1600
    regprog.program(case)
    model, expected = inhibit.model_of(case)
    inhibit.closing(case, expected)
    fails = [e.ident for e in fail_bits(expected, "RISK_FAIL")
             if e.data0 == engine.RISK_REASON_BITS["queue_full"]]
    expect(fails, "no action fails with the queue_full bit alone")
    first = live.price_cycle(burst, 0)
    full = [c for c in range(first, first + 400)
            if model.queue_listed(c, c - 1) == engine.QUEUE_SLOTS]
    expect(full, "the queue never holds 16 entries")
    print(f"queue_full: filler at {pad_at}, pairs {fails} fail, 16 entries in {full[0]} to "
          f"{full[-1]}")
    return case


def case_wait_start():
    """Tokens of a template whose price ends at offset 11 do not qualify, so they go through the
    wait queue, and their orders are timed from the cycle the token is shown. First such a token
    alone on an idle port, then one decided in the same cycle as a live price of line B on an
    instrument no pair trades, which is shown first and delays the waiting token by a cycle."""
    config = live.live_config()
    live.add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_LEAD_LEG)
    live.add_pair(config, 1, 12, 13, X, X, mode=engine.MODE_LEAD_LEG)
    case = scenario.Scenario("wait_start", GENERATOR, config)
    rng = random.Random(241)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([10, 12], [11, 13])})
    plans = []
    for index, (pair, beside) in enumerate(((0, False), (1, True))):
        start = cycle + 400 * index
        waiting = [feed.Quote(10 + 2 * pair, side=0, price=BID_A + STEP, size=50,
                              layout=feed.SHORT_PRICE)] + live.fillers(2, rng)
        on_a = lines.put(0, start, X, 1001 + index, waiting, tag=f"wait{index}_")
        c0 = live.price_cycle(on_a, 0, feed.SHORT_PRICE)
        if beside:
            other = [feed.Quote(250, side=0, price=5000, size=10)] + live.fillers(2, rng)
            for offset, lane in [(d, lane) for d in (-1, 0, 1) for lane in (0, 4)]:
                probe = xgmii.Transfer(1, start + offset, lane, live.frame_of(live.Y, 1000, other))
                if live.price_cycle(probe, 0) == c0:
                    break
            else:
                raise live.CaseError("no start puts both prices in one cycle")
            lines.put(1, start + offset, live.Y, 1000, other, lane=lane, tag="beside_")
        lines.put(1, on_a.end_cycle() + 20, X, 1001 + index, waiting, tag=f"wait{index}_copy_")
        plans.append((pair, c0, beside, on_a))
    case.config["covers"] = ["wait_queue_order_timed"]
    case.end_cycle = cycle + 1400
    regprog.program(case)
    model, expected = inhibit.model_of(case)
    inhibit.closing(case, expected)
    starts = []
    for pair, c0, beside, on_a in plans:
        token = [t for t in model.tokens if t.delivery.frame.transfer is on_a][0]
        expect(not token.live and token.shown == token.decided + 1 + int(beside),
               f"pair {pair}: token decided in {token.decided} is shown in {token.shown}")
        found = inhibit.pair_orders(expected, pair)
        expect(len(found) == 1 and found[0].start_cycle is not None,
               f"pair {pair}: no timed order")
        starts.append(found[0].start_cycle - c0)
    expect(starts[1] == starts[0] + 1, f"starts after cycle 0: {starts}")
    return case


CASE_BUILDERS = {
    "risk_fail_price": case_risk_fail_price,
    "abort_no_header": case_abort_no_header,
    "queue_full": case_queue_full,
    "wait_start": case_wait_start,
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
