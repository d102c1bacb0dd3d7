#!/usr/bin/env python3
"""Generate the top-level review and load cases with both lines live in dv/tests/cases/."""

import argparse
import pathlib
import random
import struct
import sys
from dataclasses import dataclass

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from scapy.layers.inet import IP, TCP  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from tbt_model import engine, feed, order, regprog, risk, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_review_cases.py"
CASES = base.CASES
TRAFFIC_START = 24000
TICK_TO_TRADE = 26
# Main path cycles from cycle 0: token decided, live token shown, order start after the show
DECIDE = 5
SHOW_TO_START = 20
# An order takes 16 words and its idles, so orders closer than this would meet on the port
ORDER_GAP = 24
# Order builder: the start word of a waiting verify-mode order follows the verdict by two cycles
VERIFY_START = 2
CLOSING = 400
X, Y = 0, 1
LINE_A, LINE_B = 0, 1
CODE = engine.CODE
UNIT = engine.UNIT
CODE_CHANNEL_MISMATCH = 0x23
BUY, SELL = engine.BUY, engine.SELL
POSITION_BIT = engine.RISK_REASON_BITS["position"]
ABORT_VERDICT, ABORT_BODY_PARITY = 1, 2
HIST_BASE = 20


# Templates

@dataclass(frozen=True)
class Template:
    msg_type: int
    length: int
    fields: dict
    two_sided: bool = False

    def price_end(self):
        names = ("bid_price", "ask_price") if self.two_sided else ("price",)
        return max(self.fields[n][0] + self.fields[n][1] - 1 for n in names)

    def deciding_end(self, type_end):
        names = ["instrument", "bid_price", "ask_price"] if self.two_sided else [
            "instrument", "side", "price"]
        return max([type_end] + [self.fields[n][0] + self.fields[n][1] - 1 for n in names])


# Price at bytes 8 to 15 and size at 16 to 23, as DR-17 gives them
WIDE_ONE = Template(0x01, 24, {"side": (3, 1), "instrument": (4, 2), "price": (8, 8),
                               "size": (16, 8)})
WIDE_TWO = Template(0x02, 24, {"instrument": (4, 2), "bid_price": (8, 4), "ask_price": (12, 4),
                               "bid_size": (16, 4), "ask_size": (20, 4)}, two_sided=True)
# DR-18 uses a one-byte length at 0 and the type at 1: M1 has its price at 8 to 15, M2 at 4 to 7
MIXED_M1 = Template(0x11, 16, {"side": (2, 1), "instrument": (3, 2), "size": (5, 3),
                               "price": (8, 8)})
MIXED_M2 = Template(0x12, 16, {"side": (2, 1), "instrument": (3, 1), "price": (4, 4),
                               "size": (8, 4)})

WIDE_LAYOUT = {"length": (0, 2), "type": 2, "templates": [WIDE_ONE, WIDE_TWO]}
MIXED_LAYOUT = {"length": (0, 1), "type": 1, "templates": [MIXED_M1, MIXED_M2]}


def extract_config(layout):
    def desc(spec):
        return [spec[0], spec[1], True]

    templates = []
    for tmpl in layout["templates"]:
        entry = {"type": tmpl.msg_type, "instrument": desc(tmpl.fields["instrument"])}
        if tmpl.two_sided:
            for name in ("bid_price", "ask_price", "bid_size", "ask_size"):
                entry[name] = desc(tmpl.fields[name])
        else:
            entry.update(bid_code=0, ask_code=1)
            for name in ("side", "price", "size"):
                entry[name] = desc(tmpl.fields[name])
        templates.append(entry)
    return {"header_len": feed.HEADER_BYTES, "seq": [feed.SEQ_OFFSET, feed.SEQ_WIDTH, True],
            "length": [layout["length"][0], layout["length"][1], True],
            "type": [layout["type"], 1, True], "templates": templates}


@dataclass
class Msg:
    template: Template
    instrument: int
    side: int = 0
    price: int = 0
    size: int = 0
    bid: int = 0
    ask: int = 0
    bid_size: int = 0
    ask_size: int = 0

    def encode(self, layout):
        tmpl = self.template
        body = bytearray(tmpl.length)
        offset, width = layout["length"]
        body[offset:offset + width] = tmpl.length.to_bytes(width, "big")
        body[layout["type"]] = tmpl.msg_type

        def put(name, value):
            offset, width = tmpl.fields[name]
            body[offset:offset + width] = (value & 0xFFFFFFFF).to_bytes(width, "big")

        put("instrument", self.instrument)
        if tmpl.two_sided:
            put("bid_price", self.bid)
            put("ask_price", self.ask)
            put("bid_size", self.bid_size)
            put("ask_size", self.ask_size)
        else:
            put("side", self.side)
            put("price", self.price)
            put("size", self.size)
        return bytes(body)

    def updates(self):
        """(side, price, size) written into the book row."""
        if self.template.two_sided:
            return [(0, self.bid, self.bid_size), (1, self.ask, self.ask_size)]
        return [(self.side, self.price, self.size)]


@dataclass
class Datagram:
    channel: int
    seq: int
    messages: list
    layout: dict

    def payload(self):
        header = struct.pack(">HHIQ", 1, len(self.messages), self.seq & 0xFFFFFFFF, 0)
        return header + b"".join(m.encode(self.layout) for m in self.messages)

    def starts(self):
        offsets, offset = [], feed.HEADER_BYTES
        for message in self.messages:
            offsets.append(offset)
            offset += message.template.length
        return offsets


@dataclass
class Sent:
    """One copy of a datagram on a line."""
    transfer: xgmii.Transfer
    datagram: Datagram
    good: bool

    def byte_cycle(self, payload_index):
        return self.transfer.byte_cycle(feed.udp_payload_offset(self.transfer.frame)
                                        + payload_index)

    def cycle0(self, index):
        message = self.datagram.messages[index]
        return self.byte_cycle(self.datagram.starts()[index] + message.template.price_end())

    def decided(self, index):
        message = self.datagram.messages[index]
        end = message.template.deciding_end(self.datagram.layout["type"])
        return self.byte_cycle(self.datagram.starts()[index] + end) + DECIDE

    def fcs(self):
        return self.transfer.fcs_cycle()

    def verdict(self):
        return self.fcs() + 1

    @property
    def end(self):
        return self.transfer.end_cycle()

    @property
    def cycle(self):
        return self.transfer.cycle


# Merge order of the interface specification, token by token

@dataclass
class Token:
    decided: int
    context: int
    qualifies: bool
    tag: object = None
    shown: int = None
    early: bool = False

    def start(self):
        """Start word of the token's order on an idle port."""
        return self.shown + SHOW_TO_START + (1 if self.early else 0)


def merge(tokens):
    """Show cycles by the merge order: live tokens through the register (line A's early when
    both decide together), waiting tokens in free cycles, oldest first."""
    pending = sorted(tokens, key=lambda t: (t.decided, t.context))
    waiting = {0: [], 1: [], 2: []}
    registered = []
    cycle = pending[0].decided if pending else 0
    index = 0
    while index < len(pending) or any(waiting.values()) or registered:
        decided_now = []
        while index < len(pending) and pending[index].decided == cycle:
            decided_now.append(pending[index])
            index += 1
        live = []
        for token in decided_now:
            if token.context != 2 and token.qualifies and not waiting[token.context]:
                live.append(token)
            else:
                waiting[token.context].append(token)
        shown_now = list(registered)
        registered = []
        if len(live) == 2:
            early, late = sorted(live, key=lambda t: t.context)
            early.early = True
            shown_now.append(early)
            registered = [late]
        else:
            registered = live
        assert len(shown_now) <= 1, f"two live tokens shown in cycle {cycle}"
        if shown_now:
            shown_now[0].shown = cycle
        else:
            heads = [q[0] for q in waiting.values() if q and q[0].decided < cycle]
            if heads:
                oldest = min(heads, key=lambda t: (t.decided, t.context))
                waiting[oldest.context].pop(0)
                oldest.shown = cycle
        cycle += 1
    return tokens


# Configuration

def new_config(layout=WIDE_LAYOUT):
    config = base.base_config(num_pairs=0)
    config["model"] = "risk"
    config["extract"] = extract_config(layout)
    config["risk"] = {}
    config["review"] = {"orders": [], "events": [], "notes": [], "loose_codes": []}
    return config


def add_instrument(config, instrument, channel, session=0, body=True, max_position=None):
    limits = dict(base.LIMITS)
    if max_position is not None:
        limits["max_position"] = max_position
    config["instruments"][str(instrument)] = {
        "channel": channel, "session": session, "band_low": 1, "band_high": 0xFFFFFFF0,
        "limits": limits}
    if body:
        config["bodies"][str(instrument)] = base.body_for(instrument)


def add_pair(config, pair, leg_a, leg_b, mode=engine.MODE_LEAD_LEG, **changes):
    params = base.pair_params(mode=mode, **changes)
    params.update({"leg_a": leg_a, "leg_b": leg_b})
    config["pairs"][str(pair)] = params
    return params


def load_quotes(config, pairs, channel):
    """Two-sided quotes that put every listed pair at z = 0, for the legs of one channel."""
    quotes = []
    for pair in pairs:
        params = config["pairs"][str(pair)]
        for key, bid, ask in (("leg_a", base.BID_A, base.ASK_A), ("leg_b", base.BID_B, base.ASK_B)):
            instrument = params[key]
            if config["instruments"][str(instrument)]["channel"] == channel:
                quotes.append(Msg(WIDE_TWO, instrument, bid=bid, ask=ask, bid_size=100,
                                  ask_size=100))
    return quotes


class Review:
    """A case with its expectations written from the specification."""

    def __init__(self, name, config, layout=WIDE_LAYOUT):
        self.case = scenario.Scenario(name, GENERATOR, config)
        self.layout = layout
        self.host = riskgen.Host(self.case)
        self.expect = config["review"]
        self.book = {}

    def send(self, line, channel, seq, messages, cycle, lane=0, error=None, tag=""):
        datagram = Datagram(channel, seq, messages, self.layout)
        frame = feed.build_frame(base.CHANNELS[channel], datagram)
        transfer = xgmii.Transfer(line, cycle, lane, frame, tag=tag or f"{'ab'[line]}{seq}")
        if error == "fcs":
            transfer.fcs_flip = True
        self.case.transfers.append(transfer)
        sent = Sent(transfer, datagram, error is None)
        if sent.good:
            for message in messages:
                row = self.book.setdefault(message.instrument, {})
                for side, price, size in message.updates():
                    row[side] = (price, size)
        return sent

    def order(self, label, pair, side, qty, price, session=0, start=None, cycle0=None,
              aborted=False, abort_reason=None, host=False, latency=None):
        params = self.case.config["pairs"].get(str(pair), {})
        instrument = params.get("leg_a")
        self.expect["orders"].append({
            "label": label, "pair": pair, "instrument": instrument, "side": side, "qty": qty,
            "price": price, "session": session, "start": start, "cycle0": cycle0,
            "latency": latency if latency is not None else (
                start - cycle0 if start is not None and cycle0 is not None else None),
            "aborted": aborted, "host": host})
        if host:
            return
        aux = pair | (session << 8) | (instrument << 16)
        if aborted:
            self.event("ORDER_ABORT", "ORDER", flags=abort_reason, aux=aux)
            return
        event = {"aux": aux}
        if self.expect["orders"][-1]["latency"] is not None:
            event["data1"] = [self.expect["orders"][-1]["latency"] << 48, 0xFFFF << 48]
        self.event("ORDER_SENT", "ORDER", **event)

    def event(self, name, unit, ident=None, flags=None, aux=None, data0=None, data1=None):
        code = CODE_CHANNEL_MISMATCH if name == "CHANNEL_MISMATCH" else CODE[name]
        self.expect["events"].append({"code": code, "unit": UNIT[unit], "ident": ident,
                                      "flags": flags, "aux": aux, "data0": data0,
                                      "data1": data1})

    def frame_bad(self, sent, channel):
        self.event("FRAME_BAD", "ARB", ident=channel, flags=[sent.transfer.line, 0x1])

    def loose(self, name, reason):
        self.expect["loose_codes"].append(CODE[name])
        self.expect["notes"].append(f"{name} not compared: {reason}")

    def read_book(self, cycle, instruments):
        for instrument in instruments:
            row = self.book[instrument]
            self.expect.setdefault("book", {})[str(instrument)] = {
                str(side): list(value) for side, value in row.items()}
            cycle = self.host.write(cycle, "BOOK_READ", instrument)
            cycle = self.host.read(cycle, "BOOK_FLAGS", 0x1, mask=0x3)
            for side, price_name, size_name in ((0, "BOOK_BID_PRICE", "BOOK_BID_SIZE"),
                                                (1, "BOOK_ASK_PRICE", "BOOK_ASK_SIZE")):
                if side in row:
                    cycle = self.host.read(cycle, price_name, row[side][0])
                    cycle = self.host.read(cycle, size_name, row[side][1])
        return cycle

    def position(self, cycle, instrument, value):
        cycle = self.host.write(cycle, "POS_READ", instrument)
        return self.host.read(cycle, "POS_DATA", value & 0xFFFFFFFF)

    def pair_state(self, cycle, pair, state):
        return self.host.read(cycle, "PAIR_STATUS", state, mask=0x7, index=pair)

    def adjust(self, cycle, instrument, qty):
        return self.host.adjust(cycle, instrument, qty)

    def histogram(self, cycle, latencies):
        """Histogram of the live orders: count, minimum, maximum and the bins they fall in."""
        cycle = self.host.read(cycle, "TIME_HIST_COUNT", len(latencies))
        if latencies:
            cycle = self.host.read(cycle, "TIME_HIST_MIN", min(latencies), mask=0xFFFF)
            cycle = self.host.read(cycle, "TIME_HIST_MAX", max(latencies), mask=0xFFFF)
            for value in sorted(set(latencies)):
                cycle = self.host.read(cycle, "TIME_HIST_BIN", latencies.count(value),
                                       index=min(max(value - HIST_BASE, 0), 31))
        return cycle

    def counters(self, cycle):
        orders = [o for o in self.expect["orders"] if not o["host"]]
        sent = sum(1 for o in orders if not o["aborted"])
        aborted = sum(1 for o in orders if o["aborted"])
        cycle = self.host.read(cycle, "ORDERS_SENT", sent)
        cycle = self.host.read(cycle, "ORDERS_ABORTED", aborted)
        return self.host.read(cycle, "UNVERIFIED_SENDS", 0)

    def finish(self, last_cycle):
        case = self.case
        case.end_cycle = last_cycle + CLOSING
        regprog.program(case)
        first_frame = min(t.cycle for t in case.transfers)
        timed = min([line[0] for line in self.host.lines] + [first_frame])
        assert len(case.script) * base.CYCLES_PER_ACCESS < timed, \
            f"{case.name}: {len(case.script)} table lines run into the traffic"
        self.host.emit(None)
        for line in ("a", "b"):
            transfers = sorted((t for t in case.transfers if t.line == "ab".index(line)),
                               key=lambda t: t.cycle)
            for before, after in zip(transfers, transfers[1:]):
                assert after.cycle > before.end_cycle(), f"{case.name}: frames overlap on {line}"
        starts = sorted(o["start"] for o in self.expect["orders"]
                        if o["start"] is not None and not o["aborted"])
        for before, after in zip(starts, starts[1:]):
            assert after - before >= ORDER_GAP, f"{case.name}: orders {before} and {after} meet"
        return case


def trigger_sell(pair_params):
    """Leg A's bid up by STEP: z goes to +2.5 and the pair sells leg A at the bid less one."""
    return Msg(WIDE_ONE, pair_params["leg_a"], side=0, price=base.BID_A + base.STEP, size=50)


def sell_price(pair_params):
    return base.BID_A + base.STEP - pair_params["aggression"]


def trigger_buy(pair_params):
    """Leg B's bid up by twice STEP: z goes to -2.5 and the pair buys leg A at the ask plus one."""
    return Msg(WIDE_ONE, pair_params["leg_b"], side=0, price=base.BID_B + 2 * base.STEP,
               size=50)


def buy_price(pair_params):
    return base.ASK_A + pair_params["aggression"]


def filler(rng, instruments, count, template=WIDE_ONE):
    """Quotes on instruments no pair uses: bids below 5100 and asks above it, never crossed."""
    quotes = []
    for _ in range(count):
        side = rng.randrange(2)
        price = 5000 + rng.randrange(50) + 100 * side
        quotes.append(Msg(template, rng.choice(instruments), side=side, price=price,
                          size=1 + rng.randrange(900)))
    return quotes


def fillers(config, channel, first, count=6):
    numbers = list(range(first, first + count))
    for instrument in numbers:
        add_instrument(config, instrument, channel, body=False)
    return numbers


# DR-17

def case_dr17():
    """DR-17: 24-byte messages at full rate on both live lines, price at 8 to 15 and sizes at 16
    to 23. Every book row and size is read back, one frame fails in the middle, and every order
    starts in cycle 26."""
    config = new_config()
    rng = random.Random(1017)
    pairs = {X: list(range(0, 8)), Y: list(range(8, 16))}
    for channel, numbers in pairs.items():
        for pair in numbers:
            leg = 100 + 2 * pair
            add_instrument(config, leg, channel, session=pair % 2)
            add_instrument(config, leg + 1, channel, body=False)
            add_pair(config, pair, leg, leg + 1, qty_a=10 + pair)
    spare = {X: fillers(config, X, 300, 8), Y: fillers(config, Y, 320, 8)}
    review = Review("review_dr17", config)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, pairs[X], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, pairs[Y], Y), start + 1, tag="booky")

    # Eight datagrams a line back to back, each with a trigger and a bid and ask on every spare
    def two_sided(instruments):
        return [Msg(WIDE_TWO, i, bid=5000 + rng.randrange(50), ask=5100 + rng.randrange(50),
                    bid_size=1 + rng.randrange(5000), ask_size=1 + rng.randrange(5000))
                for i in instruments]

    tokens = []
    starts = []
    # The lines start together, so their prices land in the same cycles until the bad frame
    cycle = {LINE_A: start + 300, LINE_B: start + 300}
    seq = {X: 1001, Y: 1001}
    for index in range(8):
        for line, channel in ((LINE_A, X), (LINE_B, Y)):
            pair = pairs[channel][index]
            params = config["pairs"][str(pair)]
            # From the bad frame on, line A leaves half of its rows alone, so they must keep
            # the values of the frames before it
            rows = spare[channel][:4] * 2 if line == LINE_A and index >= 4 else spare[channel]
            quotes = two_sided(rows) + two_sided(rows[::-1])
            lane = 4 * (index % 2) if index < 4 else 4 * ((index + line) % 2)
            if line == LINE_A and index == 4:
                # A bad copy without a trigger, then the datagram again, good
                quotes = two_sided(spare[channel]) + two_sided(spare[channel][::-1])
                sent = review.send(line, channel, seq[channel], quotes, cycle[line], lane=lane,
                                   error="fcs", tag=f"a{index}bad")
                review.frame_bad(sent, channel)
                review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
                tokens += [Token(sent.decided(n), line, True, tag=(sent, n, None))
                           for n in range(len(quotes))]
                cycle[line] = sent.end + 2
                quotes = two_sided(rows[::-1]) + two_sided(rows)

            # The trigger takes the first place whose order keeps clear of the others
            probe = Sent(xgmii.Transfer(line, cycle[line], lane, feed.build_frame(
                base.CHANNELS[channel], Datagram(channel, 0, quotes, WIDE_LAYOUT))),
                Datagram(channel, 0, quotes, WIDE_LAYOUT), True)
            place = next(n for n in range(2, len(quotes))
                         if all(abs(probe.cycle0(n) + TICK_TO_TRADE - other) >= ORDER_GAP
                                for other in starts))
            quotes[place] = trigger_sell(params)
            sent = review.send(line, channel, seq[channel], quotes, cycle[line], lane=lane,
                               tag=f"{'ab'[line]}{index}")
            starts.append(sent.cycle0(place) + TICK_TO_TRADE)
            tokens += [Token(sent.decided(n), line, True,
                             tag=(sent, n, pair if n == place else None))
                       for n in range(len(quotes))]
            seq[channel] += 1
            cycle[line] = sent.end + 2
    merge(tokens)
    latencies = []
    for token in tokens:
        sent, number, pair = token.tag
        if pair is None:
            continue
        params = config["pairs"][str(pair)]
        start_cycle = token.start()
        cycle0 = sent.cycle0(number)
        assert start_cycle == cycle0 + TICK_TO_TRADE
        review.order(f"pair {pair} {sent.transfer.tag}", pair, SELL, params["qty_a"],
                     sell_price(params), session=pair % 2, start=start_cycle, cycle0=cycle0)
        latencies.append(start_cycle - cycle0)
    review.expect["orders"].sort(key=lambda o: o["start"])
    end = max(cycle.values()) + 200
    end = review.read_book(end, sorted(spare[X] + spare[Y]))
    end = review.histogram(end, latencies)
    end = review.counters(end)
    review.expect["notes"].append("book rows and sizes of the spare instruments are the last "
                                  "good message's, written from the datagrams")
    return review.finish(end)


# DR-18

def case_dr18():
    """DR-18: on line A, M1 (price at 8 to 15) then M2 (price at 4 to 7) of channel X; on line
    B a qualifying message of channel Y whose price lands with M2's. Each round triggers one of
    the three, and one more round has M2 with line B quiet."""
    config = new_config(MIXED_LAYOUT)
    for pair, channel in ((0, X), (1, X), (2, Y), (3, X)):
        leg = 20 + 2 * pair
        add_instrument(config, leg, channel)
        add_instrument(config, leg + 1, channel, body=False)
        add_pair(config, pair, leg, leg + 1, qty_a=5 + pair)
    quiet = {X: fillers(config, X, 60, 4), Y: fillers(config, Y, 70, 4)}
    review = Review("review_dr18", config, MIXED_LAYOUT)
    rng = random.Random(1018)

    def load(pairs, channel):
        quotes = []
        for pair in pairs:
            params = config["pairs"][str(pair)]
            for key, bid, ask in (("leg_a", base.BID_A, base.ASK_A),
                                  ("leg_b", base.BID_B, base.ASK_B)):
                quotes.append(Msg(MIXED_M1, params[key], side=0, price=bid, size=100))
                quotes.append(Msg(MIXED_M1, params[key], side=1, price=ask, size=100))
        return quotes

    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load([0, 1, 3], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load([2], Y), start, tag="booky")

    def quiet_m1(channel, count):
        return [Msg(MIXED_M1, rng.choice(quiet[channel]), side=s, price=5000 + 100 * s
                    + rng.randrange(50), size=7) for s in [rng.randrange(2) for _ in range(count)]]

    def up(pair, template):
        params = config["pairs"][str(pair)]
        return Msg(template, params["leg_a"], side=0, price=base.BID_A + base.STEP, size=9)

    # (round, trigger on M1, M2 or B, line B present)
    rounds = [("m2_with_b", "m2", True), ("b", "b", True), ("m1", "m1", True),
              ("m2_quiet_b", "m2", False)]
    cycle = start + 300
    seq = {X: 1001, Y: 1001}
    owner = {"m1": 0, "m2": 1, "b": 2}
    spare_pair = 3
    for name, trigger, with_b in rounds:
        pair = owner[trigger]
        m1 = up(pair, MIXED_M1) if trigger == "m1" else Msg(
            MIXED_M1, rng.choice(quiet[X]), side=0, price=5001, size=3)
        m2 = up(pair, MIXED_M2) if trigger == "m2" else Msg(
            MIXED_M2, config["pairs"][str(spare_pair)]["leg_b"], side=1, price=base.ASK_B, size=3)
        a_quotes = quiet_m1(X, 3) + [m1, m2] + quiet_m1(X, 3)
        sent_a = review.send(LINE_A, X, seq[X], a_quotes, cycle, tag=f"a_{name}")
        seq[X] += 1
        tokens = [Token(sent_a.decided(n), LINE_A,
                        a_quotes[n].template.price_end() >= 15, tag=("a", n))
                  for n in range(len(a_quotes))]
        m2_landing = sent_a.cycle0(4)
        b_sent = None
        if with_b:
            b_trigger = up(pair, MIXED_M1) if trigger == "b" else Msg(
                MIXED_M1, rng.choice(quiet[Y]), side=1, price=5120, size=4)
            b_quotes = quiet_m1(Y, 2) + [b_trigger] + quiet_m1(Y, 3)
            # Line B starts so that its third message's price lands with M2's
            probe = Sent(xgmii.Transfer(LINE_B, 0, 0, feed.build_frame(
                base.CHANNELS[Y], Datagram(Y, 0, b_quotes, MIXED_LAYOUT))),
                Datagram(Y, 0, b_quotes, MIXED_LAYOUT), True)
            offset = probe.cycle0(2)
            b_start = m2_landing - offset
            b_sent = review.send(LINE_B, Y, seq[Y], b_quotes, b_start, tag=f"b_{name}")
            assert b_sent.cycle0(2) == m2_landing, "line B's price misses M2's"
            seq[Y] += 1
            tokens += [Token(b_sent.decided(n), LINE_B, True, tag=("b", n))
                       for n in range(len(b_quotes))]
        merge(tokens)
        for token in tokens:
            where, number = token.tag
            sent = sent_a if where == "a" else b_sent
            message = sent.datagram.messages[number]
            trig = (where == "a" and number == 3 and trigger == "m1") or (
                where == "a" and number == 4 and trigger == "m2") or (
                where == "b" and number == 2 and trigger == "b")
            if not trig:
                continue
            params = config["pairs"][str(pair)]
            cycle0 = sent.cycle0(number)
            review.order(f"round {name} {trigger}", pair, SELL, params["qty_a"],
                         sell_price(params), start=token.start(), cycle0=cycle0)
            assert message.instrument == params["leg_a"]
        cycle = max(sent_a.end, b_sent.end if b_sent else 0) + 300
        # Each pair trades once: the next round uses a fresh pair for its trigger
        new_pair = len(config["pairs"])
        channel = Y if trigger == "b" else X
        leg = 20 + 2 * new_pair
        add_instrument(config, leg, channel)
        add_instrument(config, leg + 1, channel, body=False)
        add_pair(config, new_pair, leg, leg + 1, qty_a=5 + new_pair)
        owner[trigger] = new_pair
        review.send(LINE_A if channel == X else LINE_B, channel, seq[channel],
                    load([new_pair], channel), cycle, tag=f"load_{name}")
        seq[channel] += 1
        cycle += 300
    review.expect["notes"].append(
        "M2's token waits one cycle behind line B's live token, so its order starts in cycle 27; "
        "with line B quiet it takes the free cycle after M1 and starts in cycle 26")
    latencies = [o["latency"] for o in review.expect["orders"]]
    end = review.histogram(cycle, latencies)
    end = review.counters(end)
    return review.finish(end)


# DR-19

def case_dr19():
    """DR-19: instrument I (limit 100, position 90) is leg A of a pair of channel X and of a pair
    of channel Y in two lanes. Messages on the two lines land together and each would buy 10:
    line A's goes first and passes, line B's fails on position, I ends at 100. Run with the
    lanes one way round and then the other."""
    config = new_config()
    review = Review("review_dr19", config)
    variants = ((0, 1), (5, 4))
    instruments = []
    for index, (pair_x, pair_y) in enumerate(variants):
        shared = 40 + 10 * index
        add_instrument(config, shared, X, max_position=100)
        add_instrument(config, shared + 1, X, body=False)
        add_instrument(config, shared + 2, Y, body=False)
        add_pair(config, pair_x, shared, shared + 1, qty_a=10)
        add_pair(config, pair_y, shared, shared + 2, qty_a=10)
        instruments.append(shared)
    cycle = TRAFFIC_START - 1000
    for shared in instruments:
        cycle = review.adjust(cycle, shared, 90)

    # Both pairs' legs loaded on their own lines; I is on channel X
    start = TRAFFIC_START
    quotes_x, quotes_y = [], []
    for pair_x, pair_y in variants:
        quotes_x += load_quotes(config, [pair_x, pair_y], X)
        quotes_y += load_quotes(config, [pair_y], Y)
    review.send(LINE_A, X, 1000, quotes_x, start, tag="bookx")
    review.send(LINE_B, Y, 1000, quotes_y, start + 2, tag="booky")
    cycle = start + 400
    seq = 1001
    for index, (pair_x, pair_y) in enumerate(variants):
        params_x, params_y = config["pairs"][str(pair_x)], config["pairs"][str(pair_y)]
        sent_a = review.send(LINE_A, X, seq, [trigger_buy(params_x)], cycle, tag=f"a{index}")
        sent_b = review.send(LINE_B, Y, seq, [trigger_buy(params_y)], cycle, tag=f"b{index}")
        assert sent_a.cycle0(0) == sent_b.cycle0(0)
        cycle0 = sent_a.cycle0(0)
        review.order(f"variant {index} pair {pair_x} buys", pair_x, BUY, 10, buy_price(params_x),
                     start=cycle0 + TICK_TO_TRADE, cycle0=cycle0)
        review.event("RISK_FAIL", "RISK", ident=pair_y, flags=engine.ACT_ENTER_LONG,
                     data0=POSITION_BIT)
        seq += 1
        cycle += 400
    for shared in instruments:
        cycle = review.position(cycle, shared, 100)
    for pair_x, pair_y in variants:
        cycle = review.pair_state(cycle, pair_x, engine.ENTRY_PENDING)
        cycle = review.pair_state(cycle, pair_y, engine.FLAT)
    cycle = review.counters(cycle)
    review.expect["notes"].append("line A's token is shown first (early), so line A's pair "
                                  "passes and line B's fails on position")
    return review.finish(cycle)


# DR-20

def case_dr20():
    """DR-20: channel X in verify mode, Y in cut-through, both pairs on session 0. P1's order
    from a long X frame waits for X's verdict; a Y message 40 cycles after P1's price makes P2
    trade on the idle port in cycle 26, ahead of P1, and the session's sequence stays continuous."""
    config = new_config()
    config["channels"][X]["verify"] = True
    review = Review("review_dr20", config)
    rng = random.Random(1020)
    add_instrument(config, 50, X)
    add_instrument(config, 51, X, body=False)
    add_instrument(config, 52, Y)
    add_instrument(config, 53, Y, body=False)
    p1 = add_pair(config, 0, 50, 51, qty_a=11)
    p2 = add_pair(config, 1, 52, 53, qty_a=22)
    spare_x = fillers(config, X, 60)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, [1], Y), start + 1, tag="booky")
    quotes = filler(rng, spare_x, 2) + [trigger_sell(p1)] + filler(rng, spare_x, 50)
    sent_x = review.send(LINE_A, X, 1001, quotes, start + 400, tag="longx")
    cycle0_x = sent_x.cycle0(2)
    probe = feed.build_frame(base.CHANNELS[Y], Datagram(Y, 0, [trigger_sell(p2)], WIDE_LAYOUT))
    probe_sent = Sent(xgmii.Transfer(LINE_B, 0, 0, probe),
                      Datagram(Y, 0, [trigger_sell(p2)], WIDE_LAYOUT), True)
    sent_y = review.send(LINE_B, Y, 1001, [trigger_sell(p2)],
                         cycle0_x + 40 - probe_sent.cycle0(0), tag="y")
    cycle0_y = sent_y.cycle0(0)
    assert cycle0_y == cycle0_x + 40
    assert sent_x.verdict() > cycle0_y + TICK_TO_TRADE + ORDER_GAP
    review.order("P2 cut-through", 1, SELL, 22, sell_price(p2), start=cycle0_y + TICK_TO_TRADE,
                 cycle0=cycle0_y)
    review.order("P1 after its verdict", 0, SELL, 11, sell_price(p1),
                 start=sent_x.verdict() + VERIFY_START, cycle0=cycle0_x)
    cycle = sent_x.end + 300
    cycle = review.counters(cycle)
    review.expect["notes"].append("P1's start word three cycles after X's good verdict, from the "
                                  "order builder's queue rules")
    return review.finish(cycle)


# DR-21

def case_dr21():
    """DR-21: I has limit 100 and position +100. An X frame makes pair S sell 50 of I, on the
    wire from cycle 26. A Y message ten cycles later makes pair B buy 50 of I (and sell 1 of
    its own leg J). The buy fails on position. Then X's FCS fails and the sell is aborted on the
    wire, and in the second variant the sell is cancelled by a body parity error instead."""
    config = new_config()
    review = Review("review_dr21", config)
    rng = random.Random(1021)
    variants = ("fcs", "parity")
    cycle = TRAFFIC_START - 1500
    plan = []
    for index, variant in enumerate(variants):
        shared = 60 + 10 * index
        add_instrument(config, shared, X, max_position=100)
        add_instrument(config, shared + 1, X, body=False)
        add_instrument(config, shared + 2, Y, session=1)
        seller = 4 * index
        buyer = 4 * index + 1
        # The seller enters short when K (leg B) falls: z rises and S sells leg A (I)
        add_pair(config, seller, shared, shared + 1, qty_a=50)
        # The buyer enters short when J (leg A) rises: it sells 1 of J and buys 50 of I
        # I carries leg A prices, so mu puts the buyer's z at 0 after the load
        add_pair(config, buyer, shared + 2, shared, mode=engine.MODE_BOTH_LEGS, qty_a=1, qty_b=50,
                 mu=(base.BID_A + base.ASK_A - (base.BID_A + base.ASK_A) // 2) * base.Q24)
        cycle = review.adjust(cycle, shared, 100)
        if variant == "parity":
            cycle = review.host.body(cycle, shared, inject=True)
        plan.append((variant, shared, seller, buyer))
    spare_x = fillers(config, X, 90)
    start = TRAFFIC_START
    quotes_x, quotes_y = [], []
    for _, shared, seller, buyer in plan:
        quotes_x += [Msg(WIDE_TWO, shared, bid=base.BID_A, ask=base.ASK_A, bid_size=100,
                         ask_size=100),
                     Msg(WIDE_TWO, shared + 1, bid=base.BID_B, ask=base.ASK_B, bid_size=100,
                         ask_size=100)]
        quotes_y += [Msg(WIDE_TWO, shared + 2, bid=base.BID_A, ask=base.ASK_A, bid_size=100,
                         ask_size=100)]
    review.send(LINE_A, X, 1000, quotes_x, start, tag="bookx")
    review.send(LINE_B, Y, 1000, quotes_y, start + 2, tag="booky")
    cycle = start + 400
    seq = {X: 1001, Y: 1001}
    for variant, shared, seller, buyer in plan:
        down = Msg(WIDE_ONE, shared + 1, side=0, price=base.BID_B - 2 * base.STEP, size=5)
        # The verdict of the bad frame lands eight cycles into the sell
        head = filler(rng, spare_x, 1) + [down]
        tail_count = 1
        while True:
            quotes = head + filler(random.Random(tail_count), spare_x, tail_count)
            probe = Sent(xgmii.Transfer(LINE_A, 0, 0, feed.build_frame(
                base.CHANNELS[X], Datagram(X, 0, quotes, WIDE_LAYOUT))),
                Datagram(X, 0, quotes, WIDE_LAYOUT), True)
            if probe.verdict() - probe.cycle0(1) >= TICK_TO_TRADE + 8:
                break
            tail_count += 1
        error = "fcs" if variant == "fcs" else None
        sent_x = review.send(LINE_A, X, seq[X], quotes, cycle, error=error, tag=f"x_{variant}")
        cycle0_x = sent_x.cycle0(1)
        sell_at = base.BID_A - config["pairs"][str(seller)]["aggression"]
        params_b = config["pairs"][str(buyer)]
        up = Msg(WIDE_ONE, params_b["leg_a"], side=0, price=base.BID_A + base.STEP, size=5)
        probe = Sent(xgmii.Transfer(LINE_B, 0, 0, feed.build_frame(
            base.CHANNELS[Y], Datagram(Y, 0, [up], WIDE_LAYOUT))),
            Datagram(Y, 0, [up], WIDE_LAYOUT), True)
        sent_y = review.send(LINE_B, Y, seq[Y], [up], cycle0_x + 10 - probe.cycle0(0),
                             tag=f"y_{variant}")
        assert sent_y.cycle0(0) == cycle0_x + 10
        seq[Y] += 1
        start_sell = cycle0_x + TICK_TO_TRADE
        if variant == "fcs":
            assert start_sell <= sent_x.verdict() < start_sell + 16
            review.order("sell of I aborted by the bad verdict", seller, SELL, 50,
                         sell_at, start=start_sell, cycle0=cycle0_x, aborted=True,
                         abort_reason=ABORT_VERDICT)
            review.frame_bad(sent_x, X)
            review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
            # The same datagram again, good: the seller's state was rolled back, so it sells again
            cycle = sent_x.end + 400
            again = review.send(LINE_A, X, seq[X], quotes, cycle, tag="x_again")
            cycle0_again = again.cycle0(1)
            review.order("sell of I from the good copy", seller, SELL, 50, sell_at,
                         start=cycle0_again + TICK_TO_TRADE, cycle0=cycle0_again)
            expected_position = 50
            last_frame = again.end
        else:
            review.order("sell of I cancelled by the body parity", seller, SELL, 50,
                         sell_at, aborted=True, abort_reason=ABORT_BODY_PARITY)
            review.expect["orders"][-1]["cancelled"] = True
            review.event("PARITY", "ORDER")
            expected_position = 100
            last_frame = sent_x.end
        seq[X] += 1
        review.event("RISK_FAIL", "RISK", ident=buyer, flags=engine.ACT_ENTER_SHORT,
                     data0=POSITION_BIT)
        cycle = max(last_frame, sent_y.end) + 400
        cycle = review.position(cycle, shared, expected_position)
        cycle = review.position(cycle, params_b["leg_a"], 0)
        cycle = review.pair_state(cycle, buyer, engine.FLAT)
        cycle = review.pair_state(cycle, seller, engine.HALTED if variant == "parity"
                                  else engine.ENTRY_PENDING)
        cycle += 200
    cycle = review.counters(cycle)
    review.expect["notes"].append("the aborted sell is counted in ORDERS_ABORTED, the cancelled "
                                  "one too")
    return review.finish(cycle)


# Counterexamples of the models for both lines live

def case_s12():
    """S12: pair P has leg X on channel X and leg Y on channel Y. Line A's X message moves leg X
    (z to +1.0), line B's Y message moves leg Y one cycle later at the lane (z to +2.5 with X's
    price, +1.5 without). X's FCS fails and Y's is good: the Y message must not trigger. The next
    good message on leg X decides on Y's new price (z = +2.5) and sells."""
    config = new_config()
    review = Review("review_s12", config)
    rng = random.Random(1112)
    add_instrument(config, 80, X)
    add_instrument(config, 81, Y, body=False)
    add_pair(config, 0, 80, 81, qty_a=12)
    spare_x = fillers(config, X, 90)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, [0], Y), start + 1, tag="booky")
    leg_x = Msg(WIDE_ONE, 80, side=0, price=base.BID_A + 4, size=5)
    leg_y = Msg(WIDE_ONE, 81, side=0, price=base.BID_B - 12, size=5)
    # X's verdict comes after the Y message has read X's mirror and before its decision
    tail = 1
    while True:
        quotes = [leg_x] + filler(random.Random(tail), spare_x, tail)
        probe = Sent(xgmii.Transfer(LINE_A, 0, 0, feed.build_frame(
            base.CHANNELS[X], Datagram(X, 0, quotes, WIDE_LAYOUT))),
            Datagram(X, 0, quotes, WIDE_LAYOUT), True)
        if probe.verdict() - probe.cycle0(0) > 12:
            break
        tail += 1
    sent_x = review.send(LINE_A, X, 1001, quotes, start + 400, error="fcs", tag="badx")
    probe = Sent(xgmii.Transfer(LINE_B, 0, 0, feed.build_frame(
        base.CHANNELS[Y], Datagram(Y, 0, [leg_y], WIDE_LAYOUT))), Datagram(Y, 0, [leg_y],
                                                                        WIDE_LAYOUT), True)
    sent_y = review.send(LINE_B, Y, 1001, [leg_y], sent_x.cycle0(0) + 1 - probe.cycle0(0),
                         tag="goody")
    assert sent_y.cycle0(0) == sent_x.cycle0(0) + 1
    assert sent_y.cycle0(0) + 10 < sent_x.verdict() < sent_y.cycle0(0) + 21
    review.frame_bad(sent_x, X)
    review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
    again = review.send(LINE_A, X, 1001, [leg_x], sent_x.end + 300, tag="nextx")
    cycle0 = again.cycle0(0)
    review.order("leg X again, z from Y's price", 0, SELL, 12, base.BID_A + 4 - 1,
                 start=cycle0 + TICK_TO_TRADE, cycle0=cycle0)
    cycle = again.end + 300
    cycle = review.read_book(cycle, [81])
    cycle = review.pair_state(cycle, 0, engine.ENTRY_PENDING)
    cycle = review.counters(cycle)
    return review.finish(cycle)


def case_a12():
    """A12: line A streams a 1,500-byte datagram of channel Y while the first copy of channel
    X's next frame lands on line B ten cycles later. X's frame goes live and its order starts in
    cycle 26. The second copies follow on the other lines."""
    config = new_config()
    review = Review("review_a12", config)
    rng = random.Random(1212)
    add_instrument(config, 84, X)
    add_instrument(config, 85, X, body=False)
    add_instrument(config, 86, Y)
    add_instrument(config, 87, Y, body=False)
    p_x = add_pair(config, 0, 84, 85, qty_a=13)
    p_y = add_pair(config, 1, 86, 87, qty_a=14)
    spare = {X: fillers(config, X, 90), Y: fillers(config, Y, 100)}
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, [1], Y), start + 1, tag="booky")
    long_y = filler(rng, spare[Y], 40) + [trigger_sell(p_y)] + filler(rng, spare[Y], 19)
    sent_y = review.send(LINE_A, Y, 1001, long_y, start + 400, tag="longy")
    assert len(sent_y.transfer.frame) > 1480
    quotes_x = filler(rng, spare[X], 1) + [trigger_sell(p_x)] + filler(rng, spare[X], 4)
    sent_x = review.send(LINE_B, X, 1001, quotes_x, start + 410, tag="x")
    review.order("X live beside Y", 0, SELL, 13, sell_price(p_x),
                 start=sent_x.cycle0(1) + TICK_TO_TRADE, cycle0=sent_x.cycle0(1))
    review.order("Y's own trigger", 1, SELL, 14, sell_price(p_y),
                 start=sent_y.cycle0(40) + TICK_TO_TRADE, cycle0=sent_y.cycle0(40))
    review.send(LINE_B, Y, 1001, long_y, sent_x.end + 2, tag="longy_b")
    review.send(LINE_A, X, 1001, quotes_x, sent_y.end + 2, tag="x_a")
    cycle = sent_y.end + 600
    cycle = review.counters(cycle)
    latencies = [o["latency"] for o in review.expect["orders"]]
    cycle = review.histogram(cycle, latencies)
    return review.finish(cycle)


def case_a12_a13():
    """A12 and A13: channel X's N-1 is live on line A while line B holds N, whose verdict is good
    before N-1 ends. N replays from B's buffer when N-1 closes, and N+1 lands on line A during the
    replay. N+1 must follow N's last message: N ends and N+1 starts with writes to the same
    rows, and the book must hold N+1's values."""
    config = new_config()
    review = Review("review_a12_a13", config)
    rng = random.Random(1213)
    add_instrument(config, 88, X)
    add_instrument(config, 89, X, body=False)
    add_instrument(config, 90, X)
    add_instrument(config, 91, X, body=False)
    p_n = add_pair(config, 0, 88, 89, qty_a=15)
    p_next = add_pair(config, 1, 90, 91, qty_a=16)
    spare = fillers(config, X, 110)
    rows = fillers(config, X, 120, 4)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0, 1], X), start, tag="book")
    sent_prev = review.send(LINE_A, X, 1001, filler(rng, spare, 60), start + 400, tag="nm1")

    def marks(value):
        return [Msg(WIDE_TWO, row, bid=4000 + value + row, ask=6000 + value + row,
                    bid_size=value + row, ask_size=2 * value + row) for row in rows]

    quotes_n = [trigger_sell(p_n)] + filler(rng, spare, 2) + marks(1)
    sent_n = review.send(LINE_B, X, 1002, quotes_n, start + 420, tag="n")
    assert sent_n.verdict() < sent_prev.fcs()
    quotes_next = marks(2) + [trigger_sell(p_next)] + filler(rng, spare, 2)
    sent_next = review.send(LINE_A, X, 1003, quotes_next, sent_prev.end + 2, tag="n1")
    review.order("N's trigger, from the buffer", 0, SELL, 15, sell_price(p_n))
    review.order("N+1's trigger, after N", 1, SELL, 16, sell_price(p_next))
    # N+1 lands while N replays, so it is held in line A's buffer and replayed after N
    review.event("REPLAY", "ARB", ident=X, flags=[LINE_B, 0x1], data0=1002)
    review.event("REPLAY", "ARB", ident=X, flags=[LINE_A, 0x1], data0=1003)
    cycle = sent_next.end + 600
    cycle = review.read_book(cycle, rows)
    cycle = review.pair_state(cycle, 0, engine.ENTRY_PENDING)
    cycle = review.pair_state(cycle, 1, engine.ENTRY_PENDING)
    cycle = review.host.read(cycle, "CHAN_EXPECTED", 1004, index=X)
    cycle = review.counters(cycle)
    return review.finish(cycle)


def case_a14():
    """A14: X's N arrives on line B while N-1 is live on line A, so N replays from B's buffer
    while it still arrives. Line A then carries a long Y frame, which leaves the buffer 8 bytes
    a cycle, so N's good verdict comes before its last replay beat. A second Y frame lands on
    line A in that window with a bad FCS. It must take another id: N's writes stand, the bad
    frame's do not, and its good copy trades in cycle 26."""
    config = new_config()
    review = Review("review_a14", config)
    rng = random.Random(1214)
    add_instrument(config, 92, X)
    add_instrument(config, 93, X, body=False)
    add_instrument(config, 94, Y)
    add_instrument(config, 95, Y, body=False)
    add_instrument(config, 96, Y)
    add_instrument(config, 97, Y, body=False)
    p_n = add_pair(config, 0, 92, 93, qty_a=17)
    p_bad = add_pair(config, 1, 94, 95, qty_a=18)
    p_y1 = add_pair(config, 2, 96, 97, qty_a=19)
    spare = {X: fillers(config, X, 130), Y: fillers(config, Y, 140)}
    rows_x = fillers(config, X, 150, 3)
    rows_y = fillers(config, Y, 160, 3)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, [1, 2], Y), start + 1, tag="booky")

    def marks(rows, value):
        return [Msg(WIDE_TWO, row, bid=4000 + value + row, ask=6000 + value + row,
                    bid_size=value + row, ask_size=2 * value + row) for row in rows]

    sent_prev = review.send(LINE_A, X, 1001, filler(rng, spare[X], 60), start + 400, tag="nm1")
    quotes_n = filler(rng, spare[X], 50) + [trigger_sell(p_n)] + marks(rows_x, 1)
    sent_n = review.send(LINE_B, X, 1002, quotes_n, start + 500, tag="n")
    y1 = [trigger_sell(p_y1)] + filler(rng, spare[Y], 35)
    sent_y1 = review.send(LINE_A, Y, 1001, y1, sent_prev.end + 2, tag="y1")
    bad_y = marks(rows_y, 5) + [trigger_sell(p_bad)]
    sent_bad = review.send(LINE_A, Y, 1002, bad_y, sent_y1.end + 8, error="fcs", tag="y2bad")
    assert sent_n.verdict() < sent_bad.cycle, "the second Y frame must land after N's verdict"
    assert sent_bad.verdict() < sent_bad.cycle0(len(bad_y) - 1) + TICK_TO_TRADE - 3
    review.frame_bad(sent_bad, Y)
    review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
    review.event("REPLAY", "ARB", ident=X, flags=[LINE_B, 0x1], data0=1002)
    # Replay bandwidth: 8 bytes a cycle while Y1 is live on line A, 16 after it
    replay_start = sent_prev.verdict()
    replay_bytes = len(sent_n.transfer.frame) + 12
    by_y1 = 8 * (sent_y1.end - replay_start)
    replay_end = sent_y1.end + max(0, replay_bytes - by_y1) // 16
    review.expect["notes"].append(
        f"N's last replay beat is expected near cycle {replay_end}, its verdict is in cycle "
        f"{sent_n.verdict()}, the bad Y frame lands in cycle {sent_bad.cycle}")
    assert sent_n.verdict() < sent_bad.cycle < replay_end
    good_y = review.send(LINE_A, Y, 1002, bad_y, sent_bad.end + 300, tag="y2good")
    review.order("Y1's trigger, live", 2, SELL, 19, sell_price(p_y1),
                 start=sent_y1.cycle0(0) + TICK_TO_TRADE, cycle0=sent_y1.cycle0(0))
    review.order("N's trigger, from the buffer", 0, SELL, 17, sell_price(p_n))
    last = len(bad_y) - 1
    review.order("Y2's good copy", 1, SELL, 18, sell_price(p_bad),
                 start=good_y.cycle0(last) + TICK_TO_TRADE, cycle0=good_y.cycle0(last))
    cycle = good_y.end + 400
    # Book rows after the good copy of Y2 hold its values; N's rows hold N's
    cycle = review.read_book(cycle, rows_x + rows_y)
    cycle = review.counters(cycle)
    return review.finish(cycle)


def host_frame(session, payload_bytes):
    cfg = base.SESSIONS[session]
    packet = Ether(dst=cfg["mac_dst"], src=cfg["mac_src"]) / IP(
        src=cfg["ip_src"], dst=cfg["ip_dst"], ttl=64, id=0x4444, flags="DF") / TCP(
        sport=cfg["tcp_sport"], dport=cfg["tcp_dport"], seq=0, ack=cfg["ack"], flags="PA",
        window=cfg["window"]) / bytes((i * 13) & 0xFF for i in range(payload_bytes))
    return bytes(packet)


def case_s14():
    """S14: a long host frame holds the order port. X's N triggers pair P and closes good while
    P's order waits; N+1 of X takes the same id and fails its FCS. P's order is sent after the
    host frame with the next sequence number of the session, and P stays ENTRY_PENDING."""
    config = new_config()
    review = Review("review_s14", config)
    rng = random.Random(1314)
    add_instrument(config, 98, X)
    add_instrument(config, 99, X, body=False)
    pair = add_pair(config, 0, 98, 99, qty_a=21)
    spare = fillers(config, X, 170)
    rows = fillers(config, X, 180, 2)
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="book")
    frame = host_frame(0, 1400)
    host_cycle = start + 300
    review.case.host_frames.append(scenario.HostFrame(host_cycle, 0, True, frame))
    beats = (len(frame) + 7) // 8
    port_from = host_cycle + beats + engine.HOST_STORE_CYCLES
    port_until = port_from + order.frame_words(order.with_fcs(frame))
    sent_n = review.send(LINE_A, X, 1001, [trigger_sell(pair)] + filler(rng, spare, 1),
                         port_from + 20, tag="n")
    assert sent_n.cycle0(0) + 23 < port_until - 100
    bad = [Msg(WIDE_TWO, row, bid=4100, ask=6100, bid_size=7, ask_size=8) for row in rows]
    sent_bad = review.send(LINE_A, X, 1002, bad + filler(rng, spare, 2), sent_n.end + 8,
                           error="fcs", tag="n1bad")
    assert sent_bad.verdict() < port_until - 20
    review.frame_bad(sent_bad, X)
    review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
    review.order("host frame", None, None, None, None, host=True)
    review.order("P after the host frame", 0, SELL, 21, sell_price(pair))
    cycle = port_until + 300
    cycle = review.pair_state(cycle, 0, engine.ENTRY_PENDING)
    # The bad frame's row writes leave nothing in the committed row
    cycle = review.host.write(cycle, "BOOK_READ", rows[0])
    for name in ("BOOK_BID_PRICE", "BOOK_ASK_PRICE", "BOOK_BID_SIZE", "BOOK_ASK_SIZE"):
        cycle = review.host.read(cycle, name, 0)
    cycle = review.host.read(cycle, "HOST_FRAMES_SENT", 1)
    cycle = review.counters(cycle)
    return review.finish(cycle)


def case_s15():
    """S15: an X message of an open frame triggers P's long entry (a buy on the wire) and the host
    confirms the fill. A Y message of an open frame reads that state and triggers P's exit. Y's
    FCS fails, then X's frame closes good: P is LONG and the exit leaves nothing on the port."""
    config = new_config()
    review = Review("review_s15", config)
    rng = random.Random(1315)
    add_instrument(config, 102, X)
    add_instrument(config, 103, Y, body=False)
    pair = add_pair(config, 0, 102, 103, qty_a=23)
    spare = {X: fillers(config, X, 190), Y: fillers(config, Y, 200)}
    start = TRAFFIC_START
    review.send(LINE_A, X, 1000, load_quotes(config, [0], X), start, tag="bookx")
    review.send(LINE_B, Y, 1000, load_quotes(config, [0], Y), start + 1, tag="booky")
    entry = Msg(WIDE_ONE, 102, side=0, price=base.BID_A - base.STEP, size=5)
    quotes_x = [entry] + filler(rng, spare[X], 50)
    sent_x = review.send(LINE_A, X, 1001, quotes_x, start + 400, tag="x")
    cycle0_x = sent_x.cycle0(0)
    review.order("P's long entry", 0, BUY, 23, base.ASK_A + 1, start=cycle0_x + TICK_TO_TRADE,
                 cycle0=cycle0_x)
    confirm = cycle0_x + 50
    review.host.command(confirm, 0, riskgen.CMD_CONFIRM_FILL)
    leave = Msg(WIDE_ONE, 103, side=0, price=base.BID_B - 2 * base.STEP, size=5)
    quotes_y = filler(rng, spare[Y], 1) + [leave]
    probe = Sent(xgmii.Transfer(LINE_B, 0, 0, feed.build_frame(
        base.CHANNELS[Y], Datagram(Y, 0, quotes_y, WIDE_LAYOUT))),
        Datagram(Y, 0, quotes_y, WIDE_LAYOUT), True)
    sent_y = review.send(LINE_B, Y, 1001, quotes_y, confirm + 60 - probe.cycle0(1), error="fcs",
                         tag="ybad")
    assert sent_y.verdict() < sent_y.cycle0(1) + TICK_TO_TRADE - 3
    assert sent_x.verdict() > sent_y.verdict() + 10
    review.frame_bad(sent_y, Y)
    review.loose("MSG_OVERRUN", "the blanking of a bad frame may cut a message")
    cycle = sent_x.end + 300
    cycle = review.pair_state(cycle, 0, engine.LONG)
    cycle = review.position(cycle, 102, 23)
    cycle = review.counters(cycle)
    return review.finish(cycle)


# Latency under load

def case_load(seed):
    """Both lines carry channels X and Y, every datagram on both lines, each line with its own
    interleaving of the two channels and a random skew. Every datagram's first copy goes live,
    and every order of a trigger in it starts in cycle 26."""
    rng = random.Random(4000 + seed)
    config = new_config()
    name = f"load_skew_{seed}"
    pairs = {X: [], Y: []}
    count = 16
    for channel in (X, Y):
        for index in range(count):
            pair = 2 * index + channel
            leg = 400 + 2 * pair
            add_instrument(config, leg, channel, session=rng.randrange(2))
            add_instrument(config, leg + 1, channel, body=False)
            add_pair(config, pair, leg, leg + 1, qty_a=1 + rng.randrange(200),
                     aggression=rng.randrange(3))
            pairs[channel].append(pair)
    spare = {X: fillers(config, X, 500, 8), Y: fillers(config, Y, 520, 8)}
    review = Review(name, config)
    seqs = {X: 5000, Y: 9000}
    for channel in (X, Y):
        config["channels"][channel]["expected"] = seqs[channel]

    # Datagrams per channel: the first loads the book, later ones may carry a trigger
    frames = {X: [], Y: []}
    per_channel = 14
    for channel in (X, Y):
        frames[channel].append(load_quotes(config, pairs[channel], channel))
        for _ in range(per_channel - 1):
            frames[channel].append(filler(rng, spare[channel], rng.choice((3, 6, 12, 30, 55))))

    # Each line's own interleaving of the two channels
    def interleave():
        order_x = [(X, k) for k in range(per_channel)]
        order_y = [(Y, k) for k in range(per_channel)]
        out = []
        while order_x or order_y:
            pick = order_x if (order_x and (not order_y or rng.random() < 0.5)) else order_y
            out.append(pick.pop(0))
        return out

    lines = {LINE_A: interleave(), LINE_B: interleave()}
    skew = rng.randrange(-120, 121)
    free = {LINE_A: TRAFFIC_START + max(0, -skew), LINE_B: TRAFFIC_START + max(0, skew)}
    placed = {}
    winner = {}
    queue = {LINE_A: list(lines[LINE_A]), LINE_B: list(lines[LINE_B])}
    sent_of = {}
    while queue[LINE_A] or queue[LINE_B]:
        line = min((l for l in (LINE_A, LINE_B) if queue[l]), key=lambda l: free[l])
        channel, index = queue[line].pop(0)
        cycle = free[line] + rng.choice((0, 0, 1, 2, 5, 20))
        lane = rng.choice((0, 4))
        key = (channel, index)
        if key not in winner:
            # A first copy waits until the previous frame of its channel has its verdict
            if index > 0:
                previous = winner[(channel, index - 1)]
                cycle = max(cycle, previous.verdict() + 4)
            sent = review.send(line, channel, seqs[channel] + index, frames[channel][index],
                               cycle, lane=lane, tag=f"{'ab'[line]}{'xy'[channel]}{index}")
            winner[key] = sent
        else:
            # The second copy never starts before the first
            cycle = max(cycle, winner[key].cycle + 1)
            sent = review.send(line, channel, seqs[channel] + index, frames[channel][index],
                               cycle, lane=lane, tag=f"{'ab'[line]}{'xy'[channel]}{index}c")
        placed.setdefault(key, []).append(sent)
        free[line] = sent.end + 1

    # Triggers go into winners whose orders keep clear of every other order on the port
    starts = []
    plan = []
    for channel in (X, Y):
        candidates = pairs[channel][:]
        for index in range(1, per_channel):
            if not candidates:
                break
            sent = winner[(channel, index)]
            number = rng.randrange(len(sent.datagram.messages))
            cycle0 = sent.cycle0(number)
            start = cycle0 + TICK_TO_TRADE
            if any(abs(start - other) < ORDER_GAP for other in starts):
                continue
            starts.append(start)
            plan.append((channel, index, number, candidates.pop(0)))

    # The triggers are written into both copies, and the frames are laid out again
    review.case.transfers = [t for t in review.case.transfers
                             if not any(t is s.transfer for s in sum(placed.values(), []))]
    review.book = {}
    for channel, index, number, pair in plan:
        frames[channel][index][number] = trigger_sell(config["pairs"][str(pair)])
    for key, copies in placed.items():
        channel, index = key
        for copy in copies:
            transfer = copy.transfer
            resent = review.send(transfer.line, channel, seqs[channel] + index,
                                 frames[channel][index], transfer.cycle, lane=transfer.lane,
                                 tag=transfer.tag)
            assert resent.end == copy.end
            if copy is winner[key]:
                winner[key] = resent
    tokens = {}
    for key, sent in winner.items():
        for number in range(len(sent.datagram.messages)):
            tokens[(key, number)] = Token(sent.decided(number), sent.transfer.line, True)
    merge(list(tokens.values()))
    latencies = []
    for channel, index, number, pair in sorted(plan, key=lambda p: winner[p[:2]].cycle0(p[2])):
        sent = winner[(channel, index)]
        params = config["pairs"][str(pair)]
        cycle0 = sent.cycle0(number)
        assert tokens[((channel, index), number)].start() == cycle0 + TICK_TO_TRADE
        review.order(f"pair {pair} in {sent.transfer.tag}", pair, SELL, params["qty_a"],
                     sell_price(params), session=config["instruments"][str(params["leg_a"])][
                         "session"], start=cycle0 + TICK_TO_TRADE, cycle0=cycle0)
        latencies.append(TICK_TO_TRADE)
    review.expect["notes"].append(f"skew {skew} cycles, {len(plan)} triggers, interleavings "
                                  f"A {''.join('xy'[c] for c, _ in lines[LINE_A])} "
                                  f"B {''.join('xy'[c] for c, _ in lines[LINE_B])}")
    review.expect["measure"] = True
    end = max(s.end for copies in placed.values() for s in copies) + 300
    end = review.histogram(end, latencies)
    end = review.counters(end)
    return review.finish(end)


CASE_BUILDERS = {
    "review_dr17": case_dr17,
    "review_dr18": case_dr18,
    "review_dr19": case_dr19,
    "review_dr20": case_dr20,
    "review_dr21": case_dr21,
    "review_s12": case_s12,
    "review_a12": case_a12,
    "review_a12_a13": case_a12_a13,
    "review_a14": case_a14,
    "review_s14": case_s14,
    "review_s15": case_s15,
}
LOAD_SEEDS = (1, 2, 3, 4)
for _seed in LOAD_SEEDS:
    CASE_BUILDERS[f"load_skew_{_seed}"] = (lambda s: lambda: case_load(s))(_seed)


def compare_with_model(case):
    """Differences between the expectations written here and the reference model's, as lines."""
    import check_review
    try:
        model = risk.model(case)
    except Exception as error:  # noqa: BLE001
        return [f"the model stops: {type(error).__name__}: {error}"]
    lines = []
    sessions = case.config["sessions"]
    mine = [o for o in case.config["review"]["orders"] if not o.get("cancelled")]
    theirs = model.expected.orders
    if len(mine) != len(theirs):
        lines.append(f"{len(mine)} frames expected here, {len(theirs)} by the model")
    for want, other in zip(mine, theirs):
        if want["host"]:
            continue
        fields = check_review.order_fields(other.frame + bytes(4), sessions)
        seen = fields and (fields["session"], fields["side"], fields["qty"], fields["price"])
        if seen != (want["session"], want["side"], want["qty"], want["price"]):
            lines.append(f"{want['label']}: model has {other.label} {seen}")
        elif None not in (want["start"], other.start_cycle) and want["start"] != other.start_cycle:
            lines.append(f"{want['label']}: starts in {want['start']}, model {other.start_cycle}")
    book = model.market.committed["book"]
    for instrument, row in sorted(case.config["review"].get("book", {}).items()):
        top = book[int(instrument)]
        got = {"0": [top.bid, top.bid_size], "1": [top.ask, top.ask_size]}
        for side, value in row.items():
            if got[side] != value:
                lines.append(f"book row {instrument} side {side}: {value}, model {got[side]}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    parser.add_argument("--model", action="store_true",
                        help="also run the reference model on each case and list differences")
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        case.save(args.out / name)
        print(f"wrote {args.out / name}")
        if args.model:
            for line in compare_with_model(scenario.load(args.out / name)):
                print(f"  {line}")


if __name__ == "__main__":
    main()
