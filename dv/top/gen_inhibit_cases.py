#!/usr/bin/env python3
"""Generate the top-level inhibit cases (gap, crossed book, band) in dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_flow_cases as flow_cases  # noqa: E402
import gen_live_cases as live  # noqa: E402
from gen_live_cases import ASK_A, ASK_B, BID_A, STEP, X, Y, Z, expect, orders_of  # noqa: E402
from tbt_model import arb, engine, feed, regprog, rx, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_inhibit_cases.py"
# Leg B's ask this far down adds 3.0 to z, past the entry level of 2.0
LEG_B_TRIGGER = 24
# Leg A's bid up by this much takes the book to bid equal to ask
CROSS_UP = ASK_A - BID_A
BAND_LOW = 9000
BAND_HIGH = 11000


def landing(transfer, config):
    """Cycle in which the arbiter classifies the frame at its sequence field."""
    frame = rx.receive(transfer, config["channels"], config["extract"]["seq"],
                       config.get("max_frame", 1518))
    return frame.seq_cycle + arb.LANDING_DELAY


def placed_to_land(line, earliest, channel, seq, quotes, config, at):
    """A frame on `line`, started no earlier than `earliest`, whose sequence field lands in `at`."""
    frame = live.frame_of(channel, seq, quotes)
    for start in range(earliest, at):
        if landing(xgmii.Transfer(line, start, 0, frame), config) == at:
            return start
    raise live.CaseError(f"no start after {earliest} lands channel {channel} in {at}")


def trigger_b(instrument):
    return feed.Quote(instrument, side=1, price=ASK_B - LEG_B_TRIGGER, size=70)


def trigger_a(instrument):
    return feed.Quote(instrument, side=0, price=BID_A + STEP, size=50)


def model_of(case):
    model = engine.Model(case)
    return model, model.run()


def pair_orders(expected, pair):
    return orders_of(expected, f"pair {pair} leg")


def case_inhibit_gap():
    """Channel X misses frame 1001 and holds 1002, so its gap status runs from the cycle after
    1002's sequence field lands to the landing of the late 1001. Pairs with a leg on X are probed
    through their other leg, on channels Y and Z, with decisions that sample the status one cycle
    either side of each edge, and one in the middle. A pair on Y trades in the middle of the gap."""
    config = live.live_config(channels=(X, Y, Z))
    probes = {0: Y, 1: Z, 2: Y, 3: Y, 4: Z}
    for pair, channel in probes.items():
        live.add_pair(config, pair, 10 + 2 * pair, 11 + 2 * pair, X, channel, mode=engine.MODE_LEAD_LEG)
    live.add_pair(config, 5, 30, 31, Y, Y, mode=engine.MODE_LEAD_LEG)
    case = scenario.Scenario("inhibit_gap", GENERATOR, config)
    rng = random.Random(211)
    lines = live.Lines(case)
    legs_on = {channel: [11 + 2 * p for p, c in probes.items() if c == channel] for channel in (Y, Z)}
    cycle = live.load_books(lines, base.TRAFFIC_START, {
        X: ([10 + 2 * p for p in probes], []), Y: ([30], legs_on[Y] + [31]), Z: ([], legs_on[Z])})
    seq = {X: 1001, Y: 1001, Z: 1001}

    def probe_pair(start, pair_y, pair_z):
        """A probe on Y (line A) and one cycle later on Z (line B); their cycles 0."""
        on_y = lines.put(0, start, Y, seq[Y], [trigger_b(11 + 2 * pair_y)] + live.fillers(1, rng),
                         tag=f"probe{pair_y}_")
        on_z = lines.put(1, start + 1, Z, seq[Z], [trigger_b(11 + 2 * pair_z)] +
                         live.fillers(1, rng), tag=f"probe{pair_z}_")
        seq[Y] += 1
        seq[Z] += 1
        return live.price_cycle(on_y, 0), live.price_cycle(on_z, 0)

    # Rise: pair 0 samples the status in the landing cycle of 1002, pair 1 in the cycle after
    start = cycle + 400
    c0_rise, c0_rise_z = probe_pair(start, 0, 1)
    expect(c0_rise_z == c0_rise + 1, "rise probes are not one cycle apart")
    rise = c0_rise + engine.STATUS_SAMPLE
    ahead_quotes = live.fillers(1, rng)
    ahead_start = placed_to_land(0, lines.free[0], X, 1002, ahead_quotes, config, rise)
    lines.put(0, ahead_start, X, 1002, ahead_quotes, tag="ahead_")
    gap_first = rise + 1

    # Middle: pair 2 on Y is held and pair 5 on Y trades
    middle = start + 200
    lines.put(0, middle, Y, seq[Y], [trigger_b(15), trigger_a(30)] + live.fillers(1, rng),
              tag="middle_")
    seq[Y] += 1
    read = middle + 80
    prog_reads = [(read, "CHAN_STATUS", 0x2, X)]

    # Fall: 1001 lands where pair 3 samples the status in the landing cycle and pair 4 after it
    fall_start = middle + 200
    c0_fall, c0_fall_z = probe_pair(fall_start, 3, 4)
    expect(c0_fall_z == c0_fall + 1, "fall probes are not one cycle apart")
    fall = c0_fall + engine.STATUS_SAMPLE
    late_quotes = live.fillers(1, rng)
    late_start = placed_to_land(0, lines.free[0], X, 1001, late_quotes, config, fall)
    lines.put(0, late_start, X, 1001, late_quotes, tag="late_")
    gap_last = fall
    lines.put(1, fall_start + 200, X, 1001, late_quotes, tag="late_copy_")
    lines.put(1, fall_start + 300, X, 1002, ahead_quotes, tag="ahead_copy_")
    prog_reads.append((fall_start + 500, "CHAN_STATUS", 0x0, X))

    case.config["covers"] = ["gap_inhibit_edges"]
    case.end_cycle = fall_start + 1200
    regprog.program(case)
    model, expected = model_of(case)
    spans = model.arbiter.gap_spans[X]
    expect([s[:2] for s in spans] == [[gap_first, gap_last]],
           f"gap of X shown in {spans}, expected {gap_first} to {gap_last}")
    prog = regprog.Programmer(case)
    for at, name, value, index in prog_reads:
        prog.read(name, value, mask=0x7, index=index, cycle=at)
    closing(case, expected)
    traded = {p for p in range(6) if pair_orders(expected, p)}
    expect(traded == {0, 4, 5}, f"pairs traded: {sorted(traded)}")
    for pair, c0 in ((0, c0_rise), (4, c0_fall_z)):
        found = pair_orders(expected, pair)
        expect(found[0].start_cycle == c0 + engine.TICK_TO_TRADE, f"pair {pair} starts late")
    expect(pair_orders(expected, 5)[0].start_cycle is not None, "pair 5 has no start")
    return case


def closing(case, expected, book_rows=(), sizes=True):
    counters = expected.counters
    prog = regprog.Programmer(case)
    cycle = case.end_cycle - base.CLOSING_READS
    for name in ("ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"):
        prog.read(name, counters[name], cycle=cycle)
        cycle = 0
    for instrument, top in book_rows:
        prog.write("BOOK_READ", instrument)
        prog.read("BOOK_FLAGS", flow_cases.BOOK_VALID | flow_cases.SIZE_VALID,
                  mask=flow_cases.BOOK_FLAGS_KNOWN)
        prog.read("BOOK_BID_PRICE", top.bid)
        prog.read("BOOK_ASK_PRICE", top.ask)
        prog.read("SPEC_BID_PRICE", top.bid)
        prog.read("SPEC_ASK_PRICE", top.ask)
        if sizes:
            prog.read("BOOK_BID_SIZE", top.bid_size)
            prog.read("BOOK_ASK_SIZE", top.ask_size)
            prog.read("SPEC_BID_SIZE", top.bid_size)
            prog.read("SPEC_ASK_SIZE", top.ask_size)
    live.check_frames(expected, case.name)


def case_inhibit_crossed():
    """A bid up to the ask crosses instrument 10, which is leg A of pair 0 and leg B of pair 1.
    Both pairs are held on the crossing message, on a later message of their other legs and on a
    second crossed update of 10, which raises no second event. Pair 2 trades meanwhile. The ask
    moving up uncrosses 10, and both pairs trade on that message."""
    config = live.live_config(channels=(X,))
    live.add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_LEAD_LEG)
    live.add_pair(config, 1, 21, 10, X, X, mode=engine.MODE_LEAD_LEG, beta=base.Q24)
    live.add_pair(config, 2, 30, 31, X, X, mode=engine.MODE_LEAD_LEG)
    case = scenario.Scenario("inhibit_crossed", GENERATOR, config)
    rng = random.Random(223)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([10, 21, 30], [11, 31])})
    seq = 1001
    steps = (
        ("cross", [feed.Quote(10, side=0, price=BID_A + CROSS_UP, size=60), trigger_a(30)]),
        ("held", [feed.Quote(11, side=1, price=ASK_B - LEG_B_TRIGGER, size=70),
                  feed.Quote(21, side=0, price=BID_A - STEP, size=50),
                  feed.Quote(10, side=0, price=BID_A + CROSS_UP + 5, size=61)]),
        ("uncross", [feed.Quote(10, side=1, price=ASK_A + 30, size=80)]),
    )
    first_cycles = {}
    for index, (name, quotes) in enumerate(steps):
        on_a, _ = lines.both(cycle + 400 * index, X, seq, quotes + live.fillers(1, rng),
                             tag=f"{name}_")
        first_cycles[name] = on_a
        seq += 1
    case.config["covers"] = ["crossed_inhibit"]
    case.end_cycle = cycle + 400 * len(steps) + 900
    regprog.program(case)
    model, expected = model_of(case)
    prog = regprog.Programmer(case)
    prog.read("CROSSED_COUNT", 1, cycle=case.end_cycle - base.CLOSING_READS - 100)
    closing(case, expected, [(10, model.market.committed["book"][10])])
    crossed = [e for e in expected.events if e.code == engine.CODE["CROSSED"]]
    expect(len(crossed) == 1, f"{len(crossed)} crossed events")
    starts = {p: [o.start_cycle for o in pair_orders(expected, p)] for p in range(3)}
    uncross = live.price_cycle(first_cycles["uncross"], 0) + engine.TICK_TO_TRADE
    cross = live.price_cycle(first_cycles["cross"], 1) + engine.TICK_TO_TRADE
    expect(starts == {0: [uncross], 1: [uncross + live.ACTION_SPAN // 2], 2: [cross]},
           f"order starts {starts}, uncrossed in {uncross}, crossed in {cross}")
    return case


def band_config():
    config = live.live_config(channels=(X,))
    live.add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_LEAD_LEG)
    live.add_pair(config, 1, 30, 31, X, X, mode=engine.MODE_LEAD_LEG)
    config["instruments"]["10"].update(band_low=BAND_LOW, band_high=BAND_HIGH)
    return config


BAND_QUOTES = [
    feed.Quote(10, two_sided=True, bid_price=BID_A + 15, ask_price=BAND_HIGH + 1, bid_size=333,
               ask_size=444),
    feed.Quote(10, side=0, price=BAND_LOW - 1, size=555),
]


def case_inhibit_band():
    """Two quotes on instrument 10 fall outside its band: a two-sided one whose ask is one above
    the band and whose bid lies inside it, and a bid one below. Had either been merged, pair 0
    would trade. Both are dropped with EVT_BAND and counted, pair 1 trades in the same datagram,
    and the next quote inside the band moves the row as loaded, so pair 0 trades on it. The book
    row's prices and flags are read back, and its sizes in the case that follows."""
    case = scenario.Scenario("inhibit_band", GENERATOR, band_config())
    rng = random.Random(227)
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([10, 30], [11, 31])})
    band, _ = lines.both(cycle, X, 1001, BAND_QUOTES + [trigger_a(30)] + live.fillers(1, rng),
                         tag="band_")
    inside, _ = lines.both(cycle + 400, X, 1002, [feed.Quote(10, side=1, price=ASK_A + 10,
                                                             size=90)] + live.fillers(1, rng),
                           tag="inside_")
    case.config["covers"] = ["band_drop_no_decision"]
    case.end_cycle = cycle + 1400
    regprog.program(case)
    model, expected = model_of(case)
    prog = regprog.Programmer(case)
    prog.read("BAND_COUNT", 2, cycle=case.end_cycle - base.CLOSING_READS - 100)
    top = model.market.committed["book"][10]
    expect((top.bid, top.ask) == (BID_A, ASK_A + 10), f"row 10 holds {top.bid}/{top.ask}")
    closing(case, expected, [(10, top)], sizes=False)
    bands = [e for e in expected.events if e.code == engine.CODE["BAND"]]
    expect(len(bands) == 2, f"{len(bands)} band events")
    starts = {p: [o.start_cycle for o in pair_orders(expected, p)] for p in range(2)}
    expect(starts == {0: [live.price_cycle(inside, 0) + engine.TICK_TO_TRADE],
                      1: [live.price_cycle(band, 2) + engine.TICK_TO_TRADE]},
           f"order starts {starts}")
    return case


def case_inhibit_band_sizes():
    """The band quotes of the case before, alone after the load: the row's sizes stay as
    loaded."""
    case = scenario.Scenario("inhibit_band_sizes", GENERATOR, band_config())
    lines = live.Lines(case)
    cycle = live.load_books(lines, base.TRAFFIC_START, {X: ([10, 30], [11, 31])})
    lines.both(cycle, X, 1001, list(BAND_QUOTES), tag="band_")
    case.end_cycle = cycle + 1000
    regprog.program(case)
    model, expected = model_of(case)
    top = model.market.committed["book"][10]
    expect((top.bid_size, top.ask_size) == (100, 100), "row 10 sizes moved in the model")
    prog = regprog.Programmer(case)
    prog.read("BAND_COUNT", 2, cycle=case.end_cycle - base.CLOSING_READS - 100)
    closing(case, expected, [(10, top)])
    return case


CASE_BUILDERS = {
    "inhibit_gap": case_inhibit_gap,
    "inhibit_crossed": case_inhibit_crossed,
    "inhibit_band": case_inhibit_band,
    "inhibit_band_sizes": case_inhibit_band_sizes,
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
