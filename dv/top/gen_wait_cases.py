#!/usr/bin/env python3
"""Generate the top-level cases of host accesses held by dense feed traffic beside a kill."""

import argparse
import pathlib
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

import gen_bound_cases as bound  # noqa: E402
import gen_cases  # noqa: E402
import gen_flow_cases as flow_cases  # noqa: E402
import gen_risk_cases as risk_cases  # noqa: E402
from gen_cases import ASK_A, BID_A, CHANNELS, STEP, leg_a  # noqa: E402
from gen_risk_cases import Host  # noqa: E402
from tbt_model import feed, regprog, risk, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_wait_cases.py"
CASES = gen_cases.CASES

# Longest wait of a host access for a free datapath cycle (HOST_WAIT_CYCLES of the package), and
# the bounds checked against it. KILL_BOUND runs from the host's wish to kill to the last /S/ of a
# new order, ANSWER_BOUND from the handshake of a held access or a heartbeat to its response.
HOST_WAIT_CYCLES = 256
KILL_BOUND = HOST_WAIT_CYCLES + 40
ANSWER_BOUND = HOST_WAIT_CYCLES + 40

# Line A carries channel 0 and line B channel 1, back to back, B this many cycles behind, so the
# frame gaps of the two lines never meet
STREAM_MESSAGES = 86
STREAM_FRAMES = 16
LINE_B_DELAY = 95
STREAM_PAIRS = 8
TRIGGER_FRAMES = range(3, 3 + STREAM_PAIRS)
# The held access is offered this long after the stream starts, once both lines are busy and
# before the first trigger
HELD_AFTER = 150
HEARTBEATS = 4
QUIET_INSTRUMENT = bound.QUIET_INSTRUMENT


def busy_lines(case, start):
    """Back-to-back datagrams of 86 two-sided 16-byte quotes on both lines. One quote of each of
    line A's frames 3 to 10 moves leg A of a pair by a tick. Returns the last cycle of traffic."""
    positions = {0: start * flow_cases.WORD, 1: (start + LINE_B_DELAY) * flow_cases.WORD}
    seqs = {0: 1001, 1: 1000}
    triggers = []
    for index in range(STREAM_FRAMES):
        for line in (0, 1):
            fillers = bound.FILLERS[line]
            quotes = [bound.short_quote(fillers[(index + k) % len(fillers)], 5000 + k, 5100 + k,
                                        k + 1) for k in range(STREAM_MESSAGES)]
            if line == 0 and index in TRIGGER_FRAMES:
                pair = index - TRIGGER_FRAMES[0]
                quotes[STREAM_MESSAGES // 2] = bound.short_quote(leg_a(pair), BID_A + STEP,
                                                                 ASK_A + STEP, 50)
                triggers.append(pair)
            datagram = feed.Datagram(line, seqs[line], quotes)
            seqs[line] += 1
            frame = feed.build_frame(CHANNELS[line], datagram)
            stream = flow_cases.Stream(case, 0, 0)
            stream.position = positions[line]
            cycle, lane = divmod(stream.position, flow_cases.WORD)
            case.transfers.append(xgmii.Transfer(line, cycle, lane, frame,
                                                 tag=f"{'ab'[line]}{datagram.seq}"))
            stream.advance(frame)
            positions[line] = stream.position
    assert triggers == list(range(STREAM_PAIRS))
    return max(positions.values()) // flow_cases.WORD


class WaitingHost(Host):
    """Timed register lines, and lines that go into the script as they are, one cycle apart
    or less, skipping the spacing of the timed ones."""

    def __init__(self, case):
        super().__init__(case)
        self.raw = []

    def line(self, cycle, code, name, word=0, index=0, window=None, **action):
        self.raw.append((cycle, code, name, word, index, window))
        if action:
            self.case.config["timeline"].append(dict(action, cycle=cycle))

    def emit(self, model):
        first = len(self.case.script)
        super().emit(model)
        prog = regprog.Programmer(self.case)
        for cycle, code, name, word, index, window in sorted(self.raw, key=lambda r: r[0],
                                                             reverse=True):
            after = [i for i in range(first, len(self.case.script))
                     if self.case.script[i][1] > cycle]
            at = after[0] if after else len(self.case.script)
            address = prog.address(name, index, window)
            self.case.script.insert(at, (code, cycle, address, word & 0xFFFFFFFF, 0, 0))


def wait_case(name, held, offered):
    """`held` is (script op, register, word, index, expected response) of the access that the
    traffic holds, offered HELD_AFTER cycles into the stream. With `offered` set the host offers
    four HEARTBEAT writes and then the kill, each as soon as the one before has been handshaken.
    Otherwise the host wants to kill two cycles after the held access but offers it only once
    that access has been answered."""
    config = bound.stream_config()
    case = scenario.Scenario(name, GENERATOR, config)
    host = WaitingHost(case)
    start = risk_cases.TRAFFIC_START
    gen_cases.book_for(case, 1000, start, range(STREAM_PAIRS))
    stream_start = start + 400
    end = busy_lines(case, stream_start)

    op, register, word, index, response = held
    held_cycle = stream_start + HELD_AFTER
    host.line(held_cycle, op, register, word, index)
    heartbeats = []
    if offered:
        for beat in range(HEARTBEATS):
            at = held_cycle + 2 * (beat + 1)
            host.line(at, "N", "HEARTBEAT", 1, op="heartbeat")
            heartbeats.append(at)
        kill = held_cycle + 2 * (HEARTBEATS + 1)
        host.line(kill, "N", "CONTROL", risk.CONTROL_KILL, op="control",
                  value=risk.CONTROL_KILL)
    else:
        kill = held_cycle + 2
        host.line(kill, "W", "CONTROL", risk.CONTROL_KILL, op="control",
                  value=risk.CONTROL_KILL)
    release = end + 400
    host.control(release, 0)
    case.config["kills"] = [(kill, release)]

    prog = regprog.Programmer(case)
    case.config["waits"] = {
        "kill_bound": KILL_BOUND, "answer_bound": ANSWER_BOUND, "offered": offered,
        "held": {"name": register, "op": op, "cycle": held_cycle,
                 "address": prog.address(register, index), "word": word,
                 "response": response},
        "kill": {"cycle": kill, "address": prog.address("CONTROL"), "release": release},
        "heartbeats": [{"cycle": at, "address": prog.address("HEARTBEAT")} for at in heartbeats]}
    cycle = host.risk_status(release + 100)
    cycle = host.counts(cycle)
    return risk_cases.finish(case, host, cycle + 100)


def case_wait_book_read_serial():
    """BOOK_READ held by the stream, and the kill wanted two cycles later by a host that offers a
    write only once the access before it has been answered."""
    return wait_case("wait_book_read_serial", ("V", "BOOK_READ", leg_a(0), 0, "SLVERR"),
                     offered=False)


def case_wait_book_read_offered():
    """BOOK_READ held by the stream, four HEARTBEAT writes taken beside it and the kill offered
    right behind them."""
    return wait_case("wait_book_read_offered", ("M", "BOOK_READ", leg_a(0), 0, "SLVERR"),
                     offered=True)


def case_wait_book_clear():
    """BOOK_CLEAR of an instrument that nothing quotes, held by the stream, with four HEARTBEAT
    writes and the kill offered beside it."""
    return wait_case("wait_book_clear", ("M", "BOOK_CLEAR", QUIET_INSTRUMENT, 0, "SLVERR"),
                     offered=True)


CASE_BUILDERS = {
    "wait_book_read_serial": case_wait_book_read_serial,
    "wait_book_read_offered": case_wait_book_read_offered,
    "wait_book_clear": case_wait_book_clear,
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
