#!/usr/bin/env python3
"""Generate the top-level cases in which a pair is stopped or held for a while: a slot row of the
risk gate with bad parity, standing orders past a full table, and a leg remap across channels."""

import argparse
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_live_cases as live  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from gen_cases import BID_A, STEP, leg_a  # noqa: E402
from gen_live_cases import expect  # noqa: E402
from tbt_model import engine, regprog, risk, scenario  # noqa: E402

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


CASE_BUILDERS = {
    "risk_slot_copy": case_risk_slot_copy,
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
