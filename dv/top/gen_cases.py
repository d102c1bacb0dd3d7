#!/usr/bin/env python3
"""Generate the top-level test cases in dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from scapy.layers.inet import IP, TCP  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from tbt_model import engine, extract, feed, regprog, scenario, xgmii, zmath  # noqa: E402

GENERATOR = "dv/top/gen_cases.py"
CASES = REPO / "dv" / "tests" / "cases"

# Traffic starts once the tables are loaded
TRAFFIC_START = 8000
# A register access takes about six cycles, so a script must leave this many per line
CYCLES_PER_ACCESS = 8
TICK_TO_TRADE = 26
# The swap write starts 40 cycles after the first leg's price and acts within 40 more
SWAP_ISSUE = 40
SWAP_SETTLE = 40
# Counters are read this many cycles before the end of a case
CLOSING_READS = 300
SKEW = 30
Q16 = 1 << 16
Q24 = 1 << 24

CHANNELS = [feed.Channel("239.1.1.1", 30001), feed.Channel("239.1.1.2", 30002)]
PATCH = {"side_offset": 0, "buy_code": 0x42, "sell_code": 0x53, "price_offset": 4,
         "size_offset": 8, "id_offset": 12, "little_endian": False}
PATCH_LE = {"side_offset": 3, "buy_code": 0x01, "sell_code": 0x02, "price_offset": 40,
            "size_offset": 44, "id_offset": 60, "little_endian": True}
SESSIONS = {
    0: {"mac_dst": "02:00:00:00:0b:01", "mac_src": "02:00:00:00:0c:01", "ip_src": "10.30.0.2",
        "ip_dst": "10.40.0.9", "tcp_sport": 50001, "tcp_dport": 9001, "ack": 0x11223344,
        "window": 8192, "snd_nxt": 0x01000000, "ip_id": 0x100, "patch": PATCH},
    1: {"mac_dst": "02:00:00:00:0b:02", "mac_src": "02:00:00:00:0c:01", "ip_src": "10.30.0.2",
        "ip_dst": "10.40.0.10", "tcp_sport": 50002, "tcp_dport": 9001, "ack": 0x55667788,
        "window": 8192, "snd_nxt": 0xFFFFFF00, "ip_id": 0xFFF0, "patch": PATCH_LE},
}
LIMITS = {"max_qty": 1000, "max_position": 100000, "max_notional": 1 << 62, "collar": 1 << 30}

# Book as loaded before the triggers: z is 0 for every pair
BID_A = 10000
ASK_A = 10020
BID_B = 20000
ASK_B = 20040
# Moving leg A's bid by this many ticks puts z at +2.5 (entry is 2.0)
STEP = 10


def leg_a(pair):
    return 10 + 2 * pair


def leg_b(pair):
    return 11 + 2 * pair


def body_for(instrument):
    """A 64-byte order body that is zero at every patch position of both descriptors."""
    body = bytearray(64)
    body[16:24] = b"TBTORDER"
    body[24:26] = instrument.to_bytes(2, "big")
    body[26:40] = bytes((instrument * 7 + i) & 0xFF for i in range(14))
    body[48:60] = bytes((instrument * 5 + i) & 0xFF for i in range(12))
    return body.hex()


def pair_params(**changes):
    params = {"mode": 3, "price_sel_a": zmath.PRICE_SEL_MID, "price_sel_b": zmath.PRICE_SEL_MID,
              "beta": Q24 // 2, "mu": 0, "recip": Q16 // 4, "entry": 2 * Q16, "exit": Q16 // 2,
              "cooldown": 0, "pending_timeout": 1 << 24, "qty_a": 10, "qty_b": 5, "aggression": 1}
    params.update(changes)
    return params


def base_config(num_pairs=1, verify=False):
    channels = []
    for channel in CHANNELS:
        channels.append({"ip_dst": channel.ip_dst, "udp_dport": channel.udp_dport,
                         "expected": 1000, "verify": verify, "gap_window": 4000,
                         "silence_window": 0})
    config = {"channels": channels, "max_frame": 1522, "extract": extract.default_config(),
              "instruments": {}, "pairs": {}, "bodies": {}, "order_id": 1,
              "sessions": {str(k): v for k, v in SESSIONS.items()}}
    for pair in range(num_pairs):
        add_pair(config, pair, leg_a(pair), leg_b(pair))
    return config


def add_instrument(config, instrument, session, limits=None):
    config["instruments"][str(instrument)] = {
        "channel": 0, "session": session, "band_low": 1, "band_high": 0xFFFFFFF0,
        "limits": dict(limits or LIMITS)}
    config["bodies"][str(instrument)] = body_for(instrument)


def add_pair(config, pair, instrument_a, instrument_b, **changes):
    for instrument, session in ((instrument_a, 0), (instrument_b, 1)):
        if str(instrument) not in config["instruments"]:
            add_instrument(config, instrument, session)
    params = pair_params(**changes)
    params.update({"leg_a": instrument_a, "leg_b": instrument_b})
    config["pairs"][str(pair)] = params


def both_lines(case, channel, datagram, cycle, lane=0, skew=SKEW, tag="", a_error=None,
               b_error=None, b_copy=True):
    """The datagram on line A at `cycle` and, unless told not to, on line B `skew` cycles later."""
    frame = feed.build_frame(CHANNELS[channel], datagram)
    first = xgmii.Transfer(0, cycle, lane, frame, tag=tag + "a")
    copies = [first]
    second = None
    if b_copy:
        second = xgmii.Transfer(1, cycle + skew, lane, frame, tag=tag + "b")
        copies.append(second)
    for transfer, error in ((first, a_error), (second, b_error)):
        if transfer is None or error is None:
            continue
        if error == "fcs":
            transfer.fcs_flip = True
        elif error == "xgmii":
            transfer.error_byte = len(frame) - 10
    case.transfers += copies
    return first, second


def load_book(seq, instruments_a, instruments_b):
    quotes = []
    for instrument in instruments_a:
        quotes.append(feed.Quote(instrument, two_sided=True, bid_price=BID_A, ask_price=ASK_A,
                                 bid_size=100, ask_size=100))
    for instrument in instruments_b:
        quotes.append(feed.Quote(instrument, two_sided=True, bid_price=BID_B, ask_price=ASK_B,
                                 bid_size=100, ask_size=100))
    return feed.Datagram(0, seq, quotes)


def book_for(case, seq, cycle, pairs):
    config = case.config["pairs"]
    legs_a = [config[str(p)]["leg_a"] for p in pairs]
    legs_b = [config[str(p)]["leg_b"] for p in pairs]
    return both_lines(case, 0, load_book(seq, legs_a, legs_b), cycle, tag="book")


def filler(count, rng, base=200):
    """Quotes on instruments that no pair uses."""
    return [feed.Quote(base + rng.randrange(40), side=rng.randrange(2),
                       price=5000 + rng.randrange(100), size=10) for _ in range(count)]


def finish(case, last_cycle):
    case.end_cycle = last_cycle + 600
    regprog.program(case)
    first_frame = min(t.cycle for t in case.transfers)
    assert len(case.script) * CYCLES_PER_ACCESS < first_frame, "traffic starts before the tables"
    if "second_program" in case.config:
        regprog.program(case, start=case.config["second_program"])
    return case


def closing_reads(case):
    """Order counters and the smallest tick-to-trade latency, read after the traffic."""
    counters = engine.run(case).counters
    prog = regprog.Programmer(case)
    cycle = case.end_cycle - CLOSING_READS
    for name in ("ORDERS_SENT", "ORDERS_ABORTED", "UNVERIFIED_SENDS"):
        prog.read(name, counters[name], cycle=cycle)
        cycle = 0
    if counters["FIRST_LATENCY"] is not None:
        prog.read("TIME_HIST_MIN", counters["FIRST_LATENCY"], mask=0xFFFF)
    return case


def case_one_pair():
    """One pair end to end: the book is loaded, then leg A's bid moves z past the entry."""
    case = scenario.Scenario("one_pair", GENERATOR, base_config())
    book_for(case, 1000, TRAFFIC_START, [0])
    trigger = feed.Datagram(0, 1001, [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)])
    both_lines(case, 0, trigger, TRAFFIC_START + 200, tag="trigger")
    return finish(case, TRAFFIC_START + 400)


def case_lanes_load():
    """Latency on start lanes 0 and 4, on a quiet line and with both lines at full load."""
    pairs = list(range(8))
    case = scenario.Scenario("lanes_load", GENERATOR, base_config(num_pairs=len(pairs)))
    rng = random.Random(7)
    book_for(case, 1000, TRAFFIC_START, pairs)
    cycle = TRAFFIC_START + 300
    seq = 1001

    # Quiet line, one trigger a frame
    for pair, lane in zip(pairs[:4], (0, 4, 0, 4)):
        datagram = feed.Datagram(0, seq, [feed.Quote(leg_a(pair), side=0, price=BID_A + STEP,
                                                     size=50)])
        both_lines(case, 0, datagram, cycle, lane=lane, tag=f"quiet{pair}_")
        seq += 1
        cycle += 300

    # Full load: back-to-back datagrams of 24-byte messages, a trigger inside every other one
    triggers = iter(pairs[4:])
    for index in range(8):
        quotes = filler(30, rng)
        if index % 2 == 1:
            pair = next(triggers)
            quotes.insert(rng.randrange(len(quotes)),
                          feed.Quote(leg_a(pair), side=0, price=BID_A + STEP, size=5))
        datagram = feed.Datagram(0, seq, quotes)
        first, _ = both_lines(case, 0, datagram, cycle, lane=4 * ((index // 2) % 2),
                              tag=f"load{index}_")
        seq += 1
        cycle = first.end_cycle() + 2
    return finish(case, cycle)


def case_both_legs():
    """Both legs of one pair update in one datagram; the second decides."""
    case = scenario.Scenario("both_legs", GENERATOR, base_config())
    book_for(case, 1000, TRAFFIC_START, [0])
    datagram = feed.Datagram(0, 1001, [
        feed.Quote(leg_a(0), side=0, price=BID_A + 4, size=50),
        feed.Quote(leg_b(0), side=1, price=ASK_B - 12, size=50)])
    both_lines(case, 0, datagram, TRAFFIC_START + 300, tag="legs")
    case.config["covers"] = ["both_legs_one_datagram"]
    return finish(case, TRAFFIC_START + 600)


def case_risk_lanes():
    """One quote triggers pairs in lanes 0 and 1: lane 0 fails its size check, lane 1 sends."""
    config = base_config(num_pairs=0)
    add_pair(config, 0, 10, 11, qty_a=LIMITS["max_qty"] + 1)
    add_pair(config, 1, 10, 13)
    case = scenario.Scenario("risk_lanes", GENERATOR, config)
    both_lines(case, 0, load_book(1000, [10], [11, 13]), TRAFFIC_START, tag="book")
    trigger = feed.Datagram(0, 1001, [feed.Quote(10, side=0, price=BID_A + STEP, size=50)])
    both_lines(case, 0, trigger, TRAFFIC_START + 300, tag="trigger")
    case.config["covers"] = ["risk_lane0_fail_lane1_pass"]
    return finish(case, TRAFFIC_START + 600)


def case_fcs_before():
    """Inbound FCS failures before the order's FCS has left: once before the order starts and
    once while it is on the wire; each is followed by a good trigger that reuses the sequence."""
    case = scenario.Scenario("fcs_before", GENERATOR, base_config(num_pairs=2))
    rng = random.Random(11)
    book_for(case, 1000, TRAFFIC_START, [0, 1])

    # Trigger last in the frame: the verdict comes before the order starts
    quotes = filler(3, rng) + [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)]
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 300, tag="early",
               a_error="fcs", b_copy=False)

    # Trigger first, 36 cycles of frame behind it: the verdict lands while the order is out
    quotes = [feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=50)] + filler(12, rng)
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 600, tag="onwire",
               a_error="fcs", b_copy=False)

    # Good copies: both pairs trigger from committed state
    quotes = [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50),
              feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=50)]
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 900, tag="good")
    return finish(case, TRAFFIC_START + 1200)


def case_fcs_after():
    """Inbound FCS failure after the order's FCS left: the order stands and the pair halts."""
    case = scenario.Scenario("fcs_after", GENERATOR, base_config())
    rng = random.Random(13)
    book_for(case, 1000, TRAFFIC_START, [0])
    quotes = [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)] + filler(30, rng)
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 300, tag="late",
               a_error="fcs", b_copy=False)
    quotes = [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)]
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 700, tag="again")
    return finish(case, TRAFFIC_START + 1000)


def case_standby_replay():
    """A's copy of N fails while B's copy sits buffered and N+1 arrives on both lines."""
    case = scenario.Scenario("standby_replay", GENERATOR, base_config(num_pairs=2))
    rng = random.Random(17)
    book_for(case, 1000, TRAFFIC_START, [0, 1])
    frame_n = feed.Datagram(0, 1001, filler(20, rng) + [
        feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)])
    first, _ = both_lines(case, 0, frame_n, TRAFFIC_START + 300, tag="n_", a_error="fcs", skew=40)
    frame_next = feed.Datagram(0, 1002, [feed.Quote(leg_a(1), side=0, price=BID_A + STEP,
                                                    size=50)] + filler(4, rng))
    both_lines(case, 0, frame_next, first.end_cycle() + 2, tag="n1_", skew=40)
    case.config["covers"] = ["standby_replay_next_arriving"]
    return finish(case, TRAFFIC_START + 800)


def case_rollback():
    """A bad frame's update leaves no trace: the next frame's first message decides on committed
    prices, and would trigger had the bad update survived."""
    case = scenario.Scenario("rollback", GENERATOR, base_config())
    book_for(case, 1000, TRAFFIC_START, [0])
    bad = feed.Datagram(0, 1001, [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)]
                        + filler(1, random.Random(19)))
    first, _ = both_lines(case, 0, bad, TRAFFIC_START + 300, tag="bad", a_error="fcs",
                          b_copy=False)
    again = feed.Datagram(0, 1001, [feed.Quote(leg_b(0), side=1, price=ASK_B, size=70)])
    second, _ = both_lines(case, 0, again, first.end_cycle() + 1, tag="next", b_copy=False)
    moved = feed.Datagram(0, 1002, [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)])
    both_lines(case, 0, moved, second.end_cycle() + 200, tag="moved")
    case.config["covers"] = ["rollback_next_frame"]
    return finish(case, TRAFFIC_START + 900)


def case_z_threshold():
    """z exactly on the entry threshold at the widest prices, both ways, and 2^-40 inside it."""
    config = base_config(num_pairs=0)
    wide = 0xFFFFFFF0
    entry = 0x7FFFFF
    target = entry << 24
    # P_A = 2 * bid of leg A, P_B = 2 * ask of leg B, beta 1.0 and recip 2^-16, so z = -mu * 2^-40
    # once both prices are equal; mu is -target for the short side and +target for the long side
    for pair, mu in enumerate((-target, -(target - 1), target, target - 1)):
        add_pair(config, pair, 10 + 2 * pair, 11 + 2 * pair, price_sel_a=zmath.PRICE_SEL_BID,
                 price_sel_b=zmath.PRICE_SEL_ASK, beta=Q24, mu=mu, recip=1, entry=entry,
                 qty_a=1, qty_b=1, aggression=0)
    # The legs' last messages carry a committed top of zero, so the collar takes the full range
    for instrument in range(10, 18):
        config["instruments"][str(instrument)]["band_high"] = 0xFFFFFFFF
        config["instruments"][str(instrument)]["limits"]["collar"] = (1 << 33) - 1
    case = scenario.Scenario("z_threshold", GENERATOR, config)

    # Legs B at the top of the price range, legs A one tick away, which arms every pair
    quotes = [feed.Quote(11 + 2 * pair, two_sided=True, bid_price=wide - 2, ask_price=wide,
                         bid_size=1, ask_size=1) for pair in range(4)]
    quotes += [feed.Quote(10 + 2 * pair, two_sided=True, bid_price=wide + (1 if mu_sign else -1),
                          ask_price=wide + 2, bid_size=1, ask_size=1)
               for pair, mu_sign in enumerate((False, False, True, True))]
    both_lines(case, 0, feed.Datagram(0, 1000, quotes), TRAFFIC_START, tag="book")

    # Legs A to the same price as legs B: z is exactly +-entry for pairs 0 and 2
    quotes = [feed.Quote(10 + 2 * pair, side=0, price=wide, size=1) for pair in range(4)]
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 300, tag="edge")
    case.config["covers"] = ["z_on_threshold_wide"]
    return finish(case, TRAFFIC_START + 700)


def case_param_swap():
    """A parameter swap lands between the two legs' messages of one datagram: the first message
    decides on the old bank, the second on the new one, each bank whole."""
    config = base_config(num_pairs=1)
    config["pairs"]["0"]["entry"] = 3 * Q16
    case = scenario.Scenario("param_swap", GENERATOR, config)
    book_for(case, 1000, TRAFFIC_START, [0])

    # New bank: lower entry, one half tick of mu, other sizes and aggression
    new_bank = dict(config["pairs"]["0"], entry=2 * Q16, mu=Q24, qty_a=20, qty_b=7, aggression=2)
    finish(case, 0)
    prog = regprog.Programmer(case)
    regprog.stage_pair(prog, 0, new_bank, cycle=TRAFFIC_START + 200)

    # Leg A moves z to 2.5 (below 3.0), then 30 messages later leg B moves it to 2.75, or to 2.5
    # with the new mu, which is above the new entry of 2.0
    quotes = [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)] + filler(
        30, random.Random(29)) + [feed.Quote(leg_b(0), side=0, price=BID_B - 2, size=50)]
    first, _ = both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 600,
                          tag="swap")
    price_end = first.byte_cycle(udp_payload(first.frame) + feed.HEADER_BYTES
                                 + feed.ONE_SIDED.price.end)
    swap_cycle = price_end + SWAP_ISSUE
    case.write(prog.address("SWAP"), 1, cycle=swap_cycle)
    case.config["swaps"] = [{"cycle": swap_cycle + SWAP_SETTLE, "pairs": {"0": new_bank}}]
    case.config["covers"] = ["swap_between_legs"]
    case.end_cycle = TRAFFIC_START + 1200
    return case


def case_verify_mode():
    """Verify mode: orders wait for their frame's good verdict, and a bad frame's queued two-leg
    orders leave no trace in the positions or the session sequence numbers."""
    case = scenario.Scenario("verify_mode", GENERATOR, base_config(num_pairs=4, verify=True))
    rng = random.Random(31)
    book_for(case, 1000, TRAFFIC_START, [0, 1, 2, 3])
    quotes = [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50),
              feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=50)] + filler(6, rng)
    both_lines(case, 0, feed.Datagram(0, 1001, quotes), TRAFFIC_START + 300, tag="good")
    quotes = [feed.Quote(leg_a(2), side=0, price=BID_A + STEP, size=50),
              feed.Quote(leg_a(3), side=0, price=BID_A + STEP, size=50)] + filler(6, rng)
    both_lines(case, 0, feed.Datagram(0, 1002, quotes), TRAFFIC_START + 600, tag="bad",
               a_error="fcs", b_copy=False)
    both_lines(case, 0, feed.Datagram(0, 1002, quotes), TRAFFIC_START + 900, tag="again")
    case.config["covers"] = ["verify_wait"]
    return finish(case, TRAFFIC_START + 1300)


def case_seq_wrap():
    """Sequence numbers across the wrap: channel 0 with line B lagging, channel 1 with
    0xFFFFFFFF lost on both lines, so its gap window expires and the channel goes stale."""
    config = base_config(num_pairs=3)
    config["channels"][0]["expected"] = 0xFFFFFFFE
    config["channels"][1]["expected"] = 0xFFFFFFFE
    config["channels"][1]["gap_window"] = 500
    for instrument in (leg_a(2), leg_b(2)):
        config["instruments"][str(instrument)]["channel"] = 1
    case = scenario.Scenario("seq_wrap", GENERATOR, config)
    rng = random.Random(37)

    # Channel 0: book, then triggers in 0xFFFFFFFF and 0, all copies on B 30 cycles late
    both_lines(case, 0, load_book(0xFFFFFFFE, [leg_a(0), leg_a(1)], [leg_b(0), leg_b(1)]),
               TRAFFIC_START, tag="book0")
    cycle = TRAFFIC_START + 300
    for seq, pair in ((0xFFFFFFFF, 0), (0, 1), (1, None)):
        quotes = filler(2, rng)
        if pair is not None:
            quotes.insert(0, feed.Quote(leg_a(pair), side=0, price=BID_A + STEP, size=50))
        both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle, tag=f"wrap{seq & 3}")
        cycle += 200

    # Channel 1: book, 0xFFFFFFFF lost, then 0 (a trigger for pair 2) and 1
    both_lines(case, 1, load_book(0xFFFFFFFE, [leg_a(2)], [leg_b(2)]), cycle, tag="book1")
    cycle += 200
    quotes = [feed.Quote(leg_a(2), side=0, price=BID_A + STEP, size=50)] + filler(2, rng)
    both_lines(case, 1, feed.Datagram(1, 0, quotes), cycle, tag="held0")
    both_lines(case, 1, feed.Datagram(1, 1, filler(2, rng)), cycle + 100, tag="held1")
    case.config["covers"] = ["seq_wrap", "gap_stale"]
    finish(case, cycle + 1200)

    # Channel 1 ends stale with its gap resolved and expects 2; channel 0 expects 2 as well
    prog = regprog.Programmer(case)
    prog.read("CHAN_STATUS", 0x1, mask=0x3, index=1, cycle=case.end_cycle - 2 * CLOSING_READS)
    prog.read("CHAN_STATUS", 0x0, mask=0x3, index=0)
    prog.read("CHAN_GAPS", 1, index=1)
    prog.read("CHAN_EXPECTED", 2, index=1)
    prog.read("CHAN_EXPECTED", 2, index=0)
    return case


def case_forwarding():
    """DR-1: two quotes on one instrument three cycles apart, live, and the same datagram again
    from a replay at 16 bytes a cycle. The second quote only triggers if it sees the first."""
    case = scenario.Scenario("forwarding", GENERATOR, base_config(num_pairs=2))
    book_for(case, 1000, TRAFFIC_START, [0, 1])

    # Bid to 10004 (z = 1.0), then ask to 10026: z = 2.5 on the merged row, 1.5 on a stale one
    for pair, seq, cycle, error in ((0, 1001, TRAFFIC_START + 300, None),
                                    (1, 1002, TRAFFIC_START + 600, "fcs")):
        quotes = [feed.Quote(leg_a(pair), side=0, price=BID_A + 4, size=50),
                  feed.Quote(leg_a(pair), side=1, price=ASK_A + 6, size=50)] + filler(
                      12, random.Random(41))
        both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle, tag=f"fwd{pair}_",
                   a_error=error, skew=20)
    case.config["covers"] = ["forward_live", "forward_replay"]
    return finish(case, TRAFFIC_START + 1000)


def case_shadow_report():
    """Shadow mode moves the pair as if filled and reports z: saturated on entry, rounded with
    ties away from zero on exit (DR-16)."""
    config = base_config(num_pairs=0)
    add_pair(config, 0, leg_a(0), leg_b(0), mode=1, recip=Q16 * 40, exit=Q16 // 2)
    case = scenario.Scenario("shadow_report", GENERATOR, config)
    book_for(case, 1000, TRAFFIC_START, [0])

    # 10 half ticks at 40 per half tick: z = 400, reported as 0x7FFFFF
    both_lines(case, 0, feed.Datagram(0, 1001, [feed.Quote(leg_a(0), side=0, price=BID_A + 10,
                                                           size=5)]), TRAFFIC_START + 300,
               tag="enter")
    # Back to z = 0: the short exits
    both_lines(case, 0, feed.Datagram(0, 1002, [feed.Quote(leg_a(0), side=0, price=BID_A,
                                                           size=5)]), TRAFFIC_START + 600,
               tag="exit")
    case.config["covers"] = ["z_saturated_report"]
    return finish(case, TRAFFIC_START + 900)


def udp_payload(frame):
    return feed.udp_payload_offset(frame)


def host_tcp_frame(sport, payload):
    """A host frame as the host's TCP stack hands it over, without FCS."""
    packet = Ether(dst="02:00:00:00:0b:07", src="02:00:00:00:0c:01") / IP(
        src="10.30.0.2", dst="10.40.0.77") / TCP(sport=sport, dport=9100, seq=7, flags="PA") / payload
    return bytes(packet)


def case_reset_mid():
    """Reset in mid-traffic with an order on the port, then every port used in the first cycle
    after reset ends, then the block loaded again and trading."""
    case = scenario.Scenario("reset_mid", GENERATOR, base_config(num_pairs=2))
    rng = random.Random(23)
    book_for(case, 1000, TRAFFIC_START, [0, 1])
    trigger = feed.Datagram(0, 1001, [feed.Quote(leg_a(0), side=0, price=BID_A + STEP, size=50)])
    first, _ = both_lines(case, 0, trigger, TRAFFIC_START + 300, tag="cut")
    cycle0 = first.byte_cycle(len(first.frame) - 1)

    # Reset 10 cycles into the order, with a frame on each line across the reset edge
    assert_cycle = cycle0 + TICK_TO_TRADE + 10
    long_frame = feed.Datagram(0, 1002, filler(30, rng))
    s_frame = case.transfers[-1]
    case.transfers.append(xgmii.Transfer(0, first.end_cycle() + 2, 0,
                                         feed.build_frame(CHANNELS[0], long_frame), tag="inreset"))
    short_frame = feed.Datagram(0, 1002, filler(2, rng))
    case.transfers.append(xgmii.Transfer(1, s_frame.end_cycle() + 2, 4,
                                         feed.build_frame(CHANNELS[0], short_frame), tag="edge"))
    release = assert_cycle + 20
    case.resets.append((assert_cycle, release))
    ready = scenario.first_ready_cycle(release)

    # First cycle out of reset: a feed frame on line B, a host frame and a register read
    stray = feed.Datagram(0, 1003, [feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=5)])
    case.transfers.append(xgmii.Transfer(1, ready, 0, feed.build_frame(CHANNELS[0], stray),
                                         tag="first"))
    case.host_frames.append(scenario.HostFrame(ready, 2, False, host_tcp_frame(45000, b"x" * 40)))
    case.config["second_program"] = ready
    case.config["tables_from"] = {"1": ready + TRAFFIC_START // 2}
    case.config["covers"] = ["reset_mid_traffic", "first_cycle_access"]

    # Loaded again, then pair 1 trades
    again = ready + TRAFFIC_START
    book_for(case, 1000, again, [0, 1])
    trigger = feed.Datagram(0, 1001, [feed.Quote(leg_a(1), side=0, price=BID_A + STEP, size=50)])
    both_lines(case, 0, trigger, again + 300, tag="after")
    return finish(case, again + 600)


def case_blank_overrun():
    """Bad live frames whose last beats the arbiter blanks after the verdict: started in lane 0
    the last FCS byte shares the word of the last payload byte and two beats are blanked, started
    in lane 4 it lands in the next word and one is. Each bad copy, with a bad FCS or an /E/, is
    followed by its good copy on line B."""
    case = scenario.Scenario("blank_overrun", GENERATOR, base_config(num_pairs=1))
    rng = random.Random(17)
    book_for(case, 1000, TRAFFIC_START, [0])
    cycle = TRAFFIC_START + 300
    seq = 1001
    for lane, error, count in ((0, "fcs", 3), (4, "fcs", 3), (0, "xgmii", 8), (4, "xgmii", 1),
                               (0, "fcs", 20), (4, "fcs", 0)):
        quotes = filler(count, rng) + [feed.Quote(leg_a(0), side=0, price=BID_A + STEP * (seq % 2),
                                                  size=50)]
        both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle, lane=lane, tag=f"bad{seq}_",
                   a_error=error, skew=400)
        cycle += 800
        seq += 1
    return finish(case, cycle)


CASE_BUILDERS = {
    "one_pair": case_one_pair,
    "lanes_load": case_lanes_load,
    "both_legs": case_both_legs,
    "risk_lanes": case_risk_lanes,
    "fcs_before": case_fcs_before,
    "fcs_after": case_fcs_after,
    "standby_replay": case_standby_replay,
    "rollback": case_rollback,
    "z_threshold": case_z_threshold,
    "reset_mid": case_reset_mid,
    "param_swap": case_param_swap,
    "verify_mode": case_verify_mode,
    "seq_wrap": case_seq_wrap,
    "forwarding": case_forwarding,
    "shadow_report": case_shadow_report,
    "blank_overrun": case_blank_overrun,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = closing_reads(CASE_BUILDERS[name]())
        case.save(args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    main()
