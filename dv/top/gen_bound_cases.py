#!/usr/bin/env python3
"""Generate the top-level cases of frames cut short, kill bounds and risk parity writes."""

import argparse
import pathlib
import struct
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

import gen_cases  # noqa: E402
import gen_flow_cases as flow_cases  # noqa: E402
import gen_risk_cases as risk_cases  # noqa: E402
from gen_cases import (ASK_A, BID_A, CHANNELS, STEP, add_instrument, add_pair,  # noqa: E402
                       base_config, leg_a, leg_b, load_book)
from gen_risk_cases import WINDOW_RISK, Host  # noqa: E402
from tbt_model import feed, flow, regprog, risk, rx, scenario, xgmii  # noqa: E402
from tbt_model.regs import GIVE_UP_RESPONSE, HOST_WAIT_CYCLES  # noqa: E402

GENERATOR = "dv/top/gen_bound_cases.py"
CASES = gen_cases.CASES

FIRST_SEQ = 10
CUT_SPACING = 150
ROUND_CYCLES = 1200
STATUS_IN_FLIGHT = 1 << 2

# Last new /S/ word no later than a+4, a being the kill write's handshake cycle on the register
# port (interface specification, Risk gate, Kill switch and heartbeat)
KILL_PORT_BOUND = 4

# Two-sided quote of 16 bytes with one-byte sizes, so a busy line decides a price every two cycles
SHORT_TWO_SIDED = feed.Template(msg_type=0x04, length=16, instrument=feed.Field(4, 2),
                                bid_size=feed.Field(6, 1), ask_size=feed.Field(7, 1),
                                bid_price=feed.Field(8, 4), ask_price=feed.Field(12, 4))
STREAM_MESSAGES = 90
STREAM_FRAMES = 24
STREAM_PAIRS = 8
FILLERS = {0: range(300, 308), 1: range(400, 408)}
QUIET_INSTRUMENT = 250
# Book accesses that wait for a cycle free of feed tokens, so a busy stream holds them until they
# give up
HELD_BY_FEED = ("BOOK_READ", "BOOK_CLEAR")
# A token keeps its array's pipeline busy for three cycles after it is shown
BOOK_PIPELINE = 3
PIPELINE_MARGIN = 20
PAIR_LEVEL_PARITY = 1 << 16


class SeqFirstDatagram(feed.Datagram):
    """A datagram whose 4-byte sequence number opens the header."""

    def payload(self):
        body = b"".join(m.encode() for m in self.messages)
        header = struct.pack(">IHHQ", self.seq & 0xFFFFFFFF, 1, len(self.messages),
                             self.send_time)
        return header + body


def cut_transfer(line, cycle, lane, datagram, length, tag):
    """The frame cut short on the wire after `length` bytes, ending in four bytes that fail
    the FCS check."""
    frame = feed.build_frame(CHANNELS[0], datagram)
    return xgmii.Transfer(line, cycle, lane, frame[:length - 4], fcs_flip=True, tag=tag)


def cut_config():
    config = base_config(num_pairs=0)
    config["channels"] = config["channels"][:1]
    config["channels"][0]["expected"] = FIRST_SEQ
    config["extract"]["seq"] = [0, 4, True]
    return config


def case_bound_cut():
    """Frames cut short so that their bad verdict comes with their first payload beat or a
    cycle before it. Each round sends one cut copy of the expected number on one line and then
    the good copies of that number and the next on the other line, 150 cycles apart, the last
    of them trading a pair. Between rounds the host reads the line's bad count and the
    channel's status and expected number."""
    config = cut_config()
    rounds = [
        # line of the cut copy, start lane, cut length, verdict against the sof beat
        (0, 4, 50, "with"),
        (0, 0, 50, "with"),
        (1, 4, 50, "with"),
        (0, 0, 44, "before"),
        (1, 0, 45, "before"),
        (0, 0, 45, "before"),
    ]
    for pair in range(len(rounds)):
        add_pair(config, pair, leg_a(pair), leg_b(pair))
    case = scenario.Scenario("bound_cut", GENERATOR, config)
    start = flow_cases.program_first(case)

    book = load_book(FIRST_SEQ, [leg_a(p) for p in range(len(rounds))],
                     [leg_b(p) for p in range(len(rounds))])
    gen_cases.both_lines(case, 0, SeqFirstDatagram(0, book.seq, book.messages), start,
                         tag="book")
    seq = FIRST_SEQ + 1
    cycle = start + 400
    reads = []
    for index, (line, lane, length, when) in enumerate(rounds):
        quotes = [feed.Quote(200 + index, side=0, price=5000 + index, size=10)]
        cut = cut_transfer(line, cycle, lane, SeqFirstDatagram(0, seq, quotes), length,
                           f"cut{index}_")
        received = rx.receive(cut, config["channels"], config["extract"]["seq"],
                              config["max_frame"])
        sof = received.first_payload_cycle + 2
        if when == "with":
            assert received.verdict_cycle == sof and not getattr(received, "no_seq", False)
        else:
            assert received.verdict_cycle == sof - 1 and received.no_seq
        case.transfers.append(cut)
        other = 1 - line
        for step in range(3):
            messages = list(quotes)
            if step == 2:
                messages.append(feed.Quote(leg_a(index), side=0, price=BID_A + STEP, size=50))
            frame = feed.build_frame(CHANNELS[0], SeqFirstDatagram(0, seq + step, messages))
            case.transfers.append(xgmii.Transfer(other, cycle + (step + 1) * CUT_SPACING, 0,
                                                 frame, tag=f"good{index}_{step}_"))
        reads.append((cycle + 4 * CUT_SPACING + 100, line))
        seq += 3
        cycle += ROUND_CYCLES
    case.end_cycle = cycle

    # Reads between rounds, before the next frame of the cut copy's line
    model, _ = flow.run(case)
    prog = regprog.Programmer(case)
    for at, line in reads:
        bad = [len([f for f in model.received if f.line == side and not f.good
                    and f.verdict_cycle < at]) for side in (0, 1)]
        prog.read("LINE_BAD_A", bad[0], cycle=at)
        prog.read("LINE_BAD_B", bad[1])
        prog.read("CHAN_STATUS", 0, mask=STATUS_IN_FLIGHT)
        prog.read("CHAN_EXPECTED", model.expected_at(0, at))
    return flow_cases.closing_reads(case, book_rows=[leg_a(p) for p in range(len(rounds))],
                                    feed_counts=True)


def short_quote(instrument, bid, ask, size):
    return feed.Quote(instrument, two_sided=True, bid_price=bid, ask_price=ask, bid_size=size,
                      ask_size=size, layout=SHORT_TWO_SIDED)


def stream_config():
    """Pairs on channel 0, quiet fillers of both channels and the 16-byte two-sided template."""
    config = risk_cases.risk_config(num_pairs=STREAM_PAIRS)
    config["extract"]["templates"].append({
        "type": SHORT_TWO_SIDED.msg_type, "instrument": [4, 2, True], "bid_size": [6, 1, True],
        "ask_size": [7, 1, True], "bid_price": [8, 4, True], "ask_price": [12, 4, True]})
    for channel, instruments in FILLERS.items():
        for instrument in instruments:
            add_instrument(config, instrument, 0)
            config["instruments"][str(instrument)]["channel"] = channel
            del config["bodies"][str(instrument)]
    add_instrument(config, QUIET_INSTRUMENT, 0)
    return config


def busy_lines(case, start, quiet_quote=None):
    """Line A carries channel 0 and line B channel 1, back to back, B half a frame behind, so
    that a price token is decided every two cycles on one line or the other. Every second
    datagram of line A from the third on moves the mid of one pair's leg A by a tick, and
    `quiet_quote`, when given, takes the first message of line A's first datagram."""
    streams = {0: flow_cases.Stream(case, start, 0), 1: None}
    seqs = {0: 1001, 1: 1000}
    triggers = {}
    pair = 0
    for index in range(STREAM_FRAMES):
        for line in (0, 1):
            channel = line
            fillers = FILLERS[channel]
            quotes = [short_quote(fillers[(index + k) % len(fillers)], 5000 + k, 5100 + k, k + 1)
                      for k in range(STREAM_MESSAGES)]
            if line == 0 and index == 0 and quiet_quote is not None:
                quotes[0] = quiet_quote
            if line == 0 and index >= 2 and index % 2 == 0 and pair < STREAM_PAIRS:
                quotes[STREAM_MESSAGES // 2] = short_quote(leg_a(pair), BID_A + STEP,
                                                           ASK_A + STEP, 50)
                triggers[pair] = index
                pair += 1
            datagram = feed.Datagram(channel, seqs[channel], quotes)
            seqs[channel] += 1
            frame = feed.build_frame(CHANNELS[channel], datagram)
            if streams[1] is None and line == 1:
                half = (xgmii.PREAMBLE_BYTES + len(frame) + 4 + flow_cases.GAP_BYTES) // 2
                streams[1] = flow_cases.Stream(case, start, 0)
                streams[1].position += half - half % flow_cases.ALIGN
            stream = streams[line]
            cycle, lane = divmod(stream.position, flow_cases.WORD)
            case.transfers.append(xgmii.Transfer(line, cycle, lane, frame,
                                                 tag=f"{'ab'[line]}{datagram.seq}"))
            stream.advance(frame)
    return max(stream.cycle for stream in streams.values())


class OfferingHost(Host):
    """Host lines that may include writes offered without waiting for the answers before them.
    These are N lines of the register script, or M lines when the post-check judges the answer,
    one cycle apart, and they skip the usual spacing."""

    def __init__(self, case):
        super().__init__(case)
        self.offered = []

    def offer(self, cycle, name, word, judged=False, **action):
        self.offered.append((cycle, "M" if judged else "N", name, word))
        if action:
            self.case.config["timeline"].append(dict(action, cycle=cycle))
        return cycle + 1

    def emit(self, model):
        first = len(self.case.script)
        super().emit(model)
        prog = regprog.Programmer(self.case)
        for cycle, code, name, word in sorted(self.offered, reverse=True):
            after = [i for i in range(first, len(self.case.script))
                     if self.case.script[i][1] > cycle]
            at = after[0] if after else len(self.case.script)
            self.case.script.insert(at, (code, cycle, prog.address(name), word & 0xFFFFFFFF, 0, 0))


def kill_case(name, accesses):
    """Host writes that the book or the risk gate may hold, offered while both lines are busy,
    and right behind them the kill, each without waiting for the answers before it. No order may
    start later than KILL_PORT_BOUND cycles after the kill write's handshake on the register port,
    and every write is answered once, in order. A BOOK_READ or BOOK_CLEAR finds no cycle free of
    tokens in the stream, so it gives up and answers SLVERR exactly GIVE_UP_RESPONSE cycles after
    its handshake and changes nothing. BOOK_READ leaves the read-back registers at their reset
    values, and BOOK_CLEAR leaves the quiet instrument's row with the one quote it had before."""
    config = stream_config()
    case = scenario.Scenario(name, GENERATOR, config)
    host = OfferingHost(case)
    start = risk_cases.TRAFFIC_START
    gen_cases.book_for(case, 1000, start, range(STREAM_PAIRS))
    stream_start = start + 400
    held_register, _ = accesses[0]
    gives_up = held_register in HELD_BY_FEED
    quiet = short_quote(QUIET_INSTRUMENT, 7000, 7100, 9) if held_register == "BOOK_CLEAR" else None
    end = busy_lines(case, stream_start, quiet)
    issued = stream_start + 600
    held = {"cycle": issued, "address": regprog.Programmer(case).address(held_register),
            "name": held_register, "waits": gives_up}
    if gives_up:
        held.update(response="SLVERR", answered_after=GIVE_UP_RESPONSE)
    cycle = issued
    for index, (register, value) in enumerate(accesses):
        action = {"op": "heartbeat"} if register == "HEARTBEAT" else {}
        cycle = host.offer(cycle, register, value, judged=index == 0 and gives_up, **action)
    kill = cycle
    host.offer(kill, "CONTROL", risk.CONTROL_KILL, op="control", value=risk.CONTROL_KILL)
    release = end + 400
    host.control(release, 0)
    case.config["kills"] = [(kill, release)]
    case.config["port_kills"] = [{"cycle": kill, "value": risk.CONTROL_KILL, "release": release,
                                  "bound": KILL_PORT_BOUND, "held": held}]
    cycle = host.risk_status(release + 100)
    cycle = host.counts(cycle)
    if held_register == "BOOK_READ":
        for register in ("BOOK_FLAGS", "BOOK_BID_PRICE", "BOOK_ASK_PRICE", "BOOK_BID_SIZE"):
            cycle = host.read(cycle, register, 0)
    case = risk_cases.finish(case, host, cycle + 100)
    model = risk.model(case)
    if gives_up:
        # Every cycle of the wait, with a margin for the port's latency, has a token shown in it
        # or in one of the three before it, so the row access never finds its cycle
        shown = {t.shown for t in model.tokens}
        free = [c for c in range(issued - PIPELINE_MARGIN, issued + HOST_WAIT_CYCLES
                                 + PIPELINE_MARGIN)
                if not shown & set(range(c - BOOK_PIPELINE, c + 1))]
        assert not free, f"{name}: the held access can take cycle {free[0]}"
    if quiet is not None:
        book = model.market.committed["book"]
        top = book[QUIET_INSTRUMENT]
        assert (top.bid, top.ask, top.bid_size, top.ask_size) == (7000, 7100, 9, 9), top
        flow_cases.read_book(regprog.Programmer(case), [QUIET_INSTRUMENT], book, 0)
    return case


def case_bound_kill_book_read():
    return kill_case("bound_kill_book_read", [("BOOK_READ", leg_a(0))])


def case_bound_kill_book_clear():
    return kill_case("bound_kill_book_clear", [("BOOK_CLEAR", QUIET_INSTRUMENT)])


def case_bound_kill_inst_read():
    return kill_case("bound_kill_inst_read", [("INST_READ", leg_a(0))])


def case_bound_kill_heartbeat():
    return kill_case("bound_kill_heartbeat", [("BOOK_READ", leg_a(0)), ("HEARTBEAT", 1)])


def case_bound_parity_write():
    """Each bit of the risk gate's PARITY_INJECT read back after a write of it and after a write
    of 0, and a later write replacing an earlier one. An injection taken back with 0 leaves the
    next position update alone: the adjust of a live position answers without error, raises no
    parity event and stops no pair, which trades again afterwards."""
    config = risk_cases.risk_config(num_pairs=2)
    case = scenario.Scenario("bound_parity_write", GENERATOR, config)
    host = Host(case)
    t = risk_cases.TRAFFIC_START
    gen_cases.book_for(case, 1000, t, range(2))

    cycle = t + 200
    for bit in range(6):
        cycle = host.write(cycle, "PARITY_INJECT", 1 << bit, window=WINDOW_RISK)
        cycle = host.read(cycle, "PARITY_INJECT", 1 << bit, window=WINDOW_RISK)
        cycle = host.write(cycle, "PARITY_INJECT", 0, window=WINDOW_RISK)
        cycle = host.read(cycle, "PARITY_INJECT", 0, window=WINDOW_RISK)
    cycle = host.write(cycle, "PARITY_INJECT", 0x3F, window=WINDOW_RISK)
    cycle = host.write(cycle, "PARITY_INJECT", 0x01, window=WINDOW_RISK)
    cycle = host.read(cycle, "PARITY_INJECT", 0x01, window=WINDOW_RISK)
    cycle = host.write(cycle, "PARITY_INJECT", 0, window=WINDOW_RISK)
    host.read(cycle, "PARITY_INJECT", 0, window=WINDOW_RISK)

    # Pair 0 trades, so leg A holds a position, then an injection is taken back before the adjust
    up = BID_A + STEP
    risk_cases.send(case, 1001, [risk_cases.quote(leg_a(0), up)], t + 800, tag="trade")
    cycle = host.write(t + 1200, "PARITY_INJECT", 1, window=WINDOW_RISK)
    cycle = host.write(cycle, "PARITY_INJECT", 0, window=WINDOW_RISK)
    cycle = host.adjust(cycle, leg_a(0), 7)
    cycle = host.position(cycle + 20, leg_a(0))
    cycle = host.read(cycle, "PAIR_LEVEL", 0, mask=PAIR_LEVEL_PARITY, index=0)
    cycle = host.read(cycle, "PARITY_FAULT", 0, mask=0xF)

    # The pair re-arms and trades again
    risk_cases.send(case, 1002, [risk_cases.quote(leg_a(0), BID_A, size=61)], t + 1600,
                    tag="rearm")
    risk_cases.send(case, 1003, [risk_cases.quote(leg_a(0), up, size=62)], t + 1800,
                    tag="again")
    cycle = host.position(t + 2200, leg_a(0))
    cycle = host.counts(cycle)
    return risk_cases.finish(case, host, cycle + 100)


CASE_BUILDERS = {
    "bound_cut": case_bound_cut,
    "bound_kill_book_read": case_bound_kill_book_read,
    "bound_kill_book_clear": case_bound_kill_book_clear,
    "bound_kill_inst_read": case_bound_kill_inst_read,
    "bound_kill_heartbeat": case_bound_kill_heartbeat,
    "bound_parity_write": case_bound_parity_write,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        flow_cases.save(case, args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    main()
