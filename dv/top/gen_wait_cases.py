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
from tbt_model import engine, feed, regprog, risk, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_wait_cases.py"
CASES = gen_cases.CASES

# Line A carries channel 0 and line B channel 1, back to back, B this many cycles behind, so the
# frame gaps of the two lines never meet
STREAM_MESSAGES = 86
STREAM_FRAMES = 16
LINE_B_DELAY = 95
STREAM_PAIRS = 8
TRIGGER_FRAMES = range(3, 3 + STREAM_PAIRS)
# A host that waits for each response offers the kill only once the held access has given up, so
# its triggers come a frame later to stay past the kill's bound from that offer
SERIAL_TRIGGER_FRAMES = range(4, 4 + STREAM_PAIRS)
# The held access is offered this long after the stream starts, once both lines are busy and
# before the first trigger
HELD_AFTER = 150
HEARTBEATS = 4
QUIET_INSTRUMENT = bound.QUIET_INSTRUMENT
# A slot of lane 1, row 10 (pair 41, never programmed) for the quiet instrument, so its commit
# moves a lane and has a refresh
QUIET_SLOTS = (0x80 | (10 << 1)) << 8
SLOTS_COMMIT = 1 << 17
# A pair on no lane that trades, for the pair command
IDLE_PAIR = 20

# Channel 2 fills the cycles that the live lines leave free. Its frames 1001 and up are held in
# line B's buffer ahead of the stream, and 1000 is line B's first frame of the stream, so they are
# replayed once both lines are busy and get room only in the frame gaps of either line
REPLAY_CHANNEL = feed.Channel("239.1.1.3", 30003)
REPLAY_FILLERS = range(500, 508)
REPLAY_HELD = 2
REPLAY_MESSAGES = 90
REPLAY_LEAD = 800
# The replay has started by then, and the stream's next free cycle is a frame period away
REPLAY_HELD_AFTER = 250
# The commit ahead of the held INST_READ is offered shortly before line A's first frame ends,
# so that its old-entry read waits far less than HOST_WAIT_CYCLES
COMMIT_HELD_AFTER = 700
# The first and last words of a live frame hold 8 payload bytes less than two full words and
# leave the buffer no room, so the stream leaves a cycle free in every second frame gap however
# the replay fills them. The lines therefore carry long frames, which puts those cycles a frame
# apart. Channel 2's frame 1000 is short, so the replay starts early.
REPLAY_STREAM_MESSAGES = 375
REPLAY_FIRST_MESSAGES = 20
REPLAY_MAX_FRAME = 9000
# Line A's frames 1 to 8 carry the triggers near their start, so that a late kill lets orders out.
# Every trigger's order would start later than the kill's bound from its offer, so none may start
# once the kill is offered. Behind a slot commit the kill is offered only once the commit has
# answered, so there the triggers sit further into the frames.
REPLAY_TRIGGER_FRAMES = range(1, 1 + STREAM_PAIRS)
REPLAY_TRIGGER_AT = 20
LATE_TRIGGER_AT = 200
# Line A's first frame ends 764 cycles into the stream and line B's first long frame 143 cycles
# later. A slot commit offered 200 cycles before the first takes its old-entry read there and its
# refresh at the second, so it is answered about 350 cycles after it was taken unless it answers
# before its refresh.
SLOT_COMMIT_HELD_AFTER = 564
# With the replay the datagrams have no header, because a header's bytes hold the buffer's room
# in a live frame and give no token, which would leave a cycle free at every live frame. The low
# byte of the sequence number goes in the first quote's unused byte 3 instead. It lands in the
# first word, so a frame withdrawn at its landing is blanked from a message boundary and raises
# no overrun.
SEQ_IN_QUOTE = [3, 1, True]
SEQ_MASK = 0xFF
# Lane 0 rows for pairs that never trade, whose legs give every stream instrument a slot on the
# lane of pairs 0 and 20, so that lane takes a message in every cycle of the stream
LANE_ZERO_ROWS = [row for row in range(2, 64) if row not in (IDLE_PAIR // 4,)]
# Fillers of each channel in those cases, few enough for the pairs to load before the traffic
LANE_ZERO_FILLERS = 2


class BareDatagram(feed.Datagram):
    """A datagram without a header, whose first quote carries the sequence number."""

    def payload(self):
        body = bytearray(b"".join(m.encode() for m in self.messages))
        body[SEQ_IN_QUOTE[0]] = self.seq & SEQ_MASK
        return bytes(body)


def numbered(channel, seq, quotes, bare):
    return (BareDatagram if bare else feed.Datagram)(channel, seq, quotes)


def busy_lines(case, start, replay=False, fillers=None, trigger_at=REPLAY_TRIGGER_AT,
               trigger_frames=TRIGGER_FRAMES):
    """Back-to-back datagrams of 86 two-sided 16-byte quotes on both lines. One quote of each of
    line A's `trigger_frames` moves leg A of a pair by a tick. With `replay` set, the datagrams are
    long and bare, the triggers come early, as quote `trigger_at` of line A's frames 1 to 8, and
    line B's first frame is channel 2's frame 1000. `fillers` are the quiet instruments of each
    channel. Returns the last cycle of traffic."""
    fillers = fillers or {0: bound.FILLERS[0], 1: bound.FILLERS[1], 2: REPLAY_FILLERS}
    positions = {0: start * flow_cases.WORD, 1: (start + LINE_B_DELAY) * flow_cases.WORD}
    seqs = {0: 1001, 1: 1000}
    triggers = []
    for index in range(STREAM_FRAMES):
        for line in (0, 1):
            quiet = fillers[line]
            channel = CHANNELS[line]
            if replay and line == 1 and index == 0:
                quiet = fillers[2]
                channel = REPLAY_CHANNEL
            messages = REPLAY_STREAM_MESSAGES if replay else STREAM_MESSAGES
            if channel is REPLAY_CHANNEL:
                messages = REPLAY_FIRST_MESSAGES
            quotes = [bound.short_quote(quiet[(index + k) % len(quiet)], 5000 + k % 256,
                                        5100 + k % 256, k % 256 + 1) for k in range(messages)]
            frames, at = trigger_frames, messages // 2
            if replay:
                frames, at = REPLAY_TRIGGER_FRAMES, trigger_at
            if line == 0 and index in frames:
                pair = index - frames[0]
                quotes[at] = bound.short_quote(leg_a(pair), BID_A + STEP, ASK_A + STEP, 50)
                triggers.append(pair)
            if channel is REPLAY_CHANNEL:
                datagram = numbered(2, 1000, quotes, replay)
            else:
                datagram = numbered(line, seqs[line], quotes, replay)
                seqs[line] += 1
            frame = feed.build_frame(channel, datagram)
            stream = flow_cases.Stream(case, 0, 0)
            stream.position = positions[line]
            cycle, lane = divmod(stream.position, flow_cases.WORD)
            case.transfers.append(xgmii.Transfer(line, cycle, lane, frame,
                                                 tag=f"{'abz'[datagram.channel]}{datagram.seq}"))
            stream.advance(frame)
            positions[line] = stream.position
    assert triggers == list(range(STREAM_PAIRS))
    return max(positions.values()) // flow_cases.WORD


def held_replay(case, start, quiet=REPLAY_FILLERS):
    """Channel 2's frames 1001 and up on line B from `start`, back to back, each as long as a
    frame of MAX_FRAME_LEN's reset value allows. They are ahead, so line B's buffer holds them."""
    stream = flow_cases.Stream(case, start, 0)
    for number in range(REPLAY_HELD):
        seq = 1001 + number
        quotes = [bound.short_quote(quiet[(number + k) % len(quiet)],
                                    5000 + k, 5100 + k, k + 1) for k in range(REPLAY_MESSAGES)]
        frame = feed.build_frame(REPLAY_CHANNEL, numbered(2, seq, quotes, True))
        cycle, lane = divmod(stream.position, flow_cases.WORD)
        case.transfers.append(xgmii.Transfer(1, cycle, lane, frame, tag=f"z{seq}"))
        stream.advance(frame)
    return stream.cycle


def replay_config(config):
    """Channel 2 beside the stream's two, with its quiet fillers, and datagrams without a
    header."""
    config["channels"].append({"ip_dst": REPLAY_CHANNEL.ip_dst,
                               "udp_dport": REPLAY_CHANNEL.udp_dport, "expected": 1000,
                               "verify": False, "gap_window": 4000, "silence_window": 0})
    config["extract"]["header_len"] = 0
    config["extract"]["seq"] = SEQ_IN_QUOTE
    for channel in config["channels"]:
        channel["expected"] &= SEQ_MASK
    config["max_frame"] = REPLAY_MAX_FRAME
    for instrument in REPLAY_FILLERS:
        gen_cases.add_instrument(config, instrument, 0)
        config["instruments"][str(instrument)]["channel"] = 2
        del config["bodies"][str(instrument)]


def lane_zero_config(config, fillers):
    """Pairs on lane 0 in mode off, with every stream instrument that has no slot on lane 0 yet
    as a leg."""
    on_lane = {config["pairs"][str(p)][leg] for p in range(0, STREAM_PAIRS, 4)
               for leg in ("leg_a", "leg_b")}
    legs = [leg_a(p) for p in range(STREAM_PAIRS) if leg_a(p) not in on_lane]
    legs += [instrument for channel in sorted(fillers) for instrument in fillers[channel]]
    rows = iter(LANE_ZERO_ROWS)
    for first, second in zip(legs[0::2], legs[1::2]):
        pair = 4 * next(rows)
        config["pairs"][str(pair)] = dict(gen_cases.pair_params(mode=engine.MODE_OFF),
                                          leg_a=first, leg_b=second)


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


def wait_case(name, held, offered, before=(), check_staging=None, data=None, replay=False,
              lane_zero=False, staged_slots=False, held_after=None, trigger_at=REPLAY_TRIGGER_AT,
              trigger_frames=TRIGGER_FRAMES):
    """`held` is (script op, register, word, index, expected response) of the access that the
    traffic holds, offered HELD_AFTER cycles into the stream. It answers SLVERR when it gives up
    and OKAY when it is a slot commit. With `offered` set the host offers
    four HEARTBEAT writes and then the kill, each as soon as the one before has been handshaken.
    Otherwise the host wants to kill two cycles after the held access but offers it only once
    that access has been answered. `before` are lines offered right ahead of the held access.
    `replay` fills the cycles that the live lines leave free with channel 2's replay, and
    `lane_zero` gives every stream instrument a slot on lane 0."""
    config = bound.stream_config()
    if replay:
        replay_config(config)
    fillers = {0: bound.FILLERS[0], 1: bound.FILLERS[1], 2: REPLAY_FILLERS}
    if lane_zero:
        fillers = {channel: quiet[:LANE_ZERO_FILLERS] for channel, quiet in fillers.items()}
        lane_zero_config(config, fillers)
    case = scenario.Scenario(name, GENERATOR, config)
    host = WaitingHost(case)
    start = risk_cases.TRAFFIC_START
    if replay:
        book = gen_cases.load_book(1000, [leg_a(p) for p in range(STREAM_PAIRS)],
                                   [gen_cases.leg_b(p) for p in range(STREAM_PAIRS)])
        book = numbered(0, 1000, book.messages, True)
        gen_cases.both_lines(case, 0, book, start, tag="book")
    else:
        gen_cases.book_for(case, 1000, start, range(STREAM_PAIRS))
    stream_start = start + 400
    if replay:
        held_end = held_replay(case, start + 300, fillers[2])
        stream_start = start + 300 + REPLAY_LEAD
        assert held_end < stream_start + LINE_B_DELAY
        held_after = held_after or REPLAY_HELD_AFTER
    held_after = held_after or HELD_AFTER
    end = busy_lines(case, stream_start, replay=replay, fillers=fillers, trigger_at=trigger_at,
                     trigger_frames=trigger_frames)

    # Staging of the quiet instrument's new slots, well before the stream
    if staged_slots:
        host.write(start + 200, "INST_SLOTS", QUIET_SLOTS)

    issued = stream_start + held_after
    cycle = issued
    for op, register, word, index in before:
        host.line(cycle, op, register, word, index)
        cycle += 1
    op, register, word, index, response = held
    held_cycle = cycle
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
        "offered": offered,
        "held": {"name": register, "op": op, "cycle": held_cycle,
                 "address": prog.address(register, index), "word": word,
                 "response": response,
                 "answer": "give_up" if response == "SLVERR" else "slot_commit"},
        "kill": {"cycle": kill, "address": prog.address("CONTROL"), "release": release},
        "heartbeats": [{"cycle": at, "address": prog.address("HEARTBEAT")} for at in heartbeats]}
    if data is not None:
        case.config["waits"]["held"]["data"] = data
    cycle = release + 100
    if check_staging is not None:
        staging, before_word, after_word = check_staging
        case.config["waits"]["staging"] = {"address": prog.address(staging),
                                           "cycle": cycle, "unchanged": before_word,
                                           "loaded": after_word}
        host.line(cycle, "L", staging)
        cycle += risk_cases.LINE_SPACING
    cycle = host.risk_status(cycle)
    cycle = host.counts(cycle)
    return risk_cases.finish(case, host, cycle + 100)


def case_wait_book_read_serial():
    """BOOK_READ held by the stream, and the kill wanted two cycles later by a host that offers a
    write only once the access before it has been answered."""
    return wait_case("wait_book_read_serial", ("V", "BOOK_READ", leg_a(0), 0, "SLVERR"),
                     offered=False, trigger_frames=SERIAL_TRIGGER_FRAMES)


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


def case_wait_inst_read():
    """A slot commit that moves a lane loses two cycles of the stretch to its old-entry read and
    its refresh, so the INST_READ right behind it finds the hold budget spent and waits for the
    stretch to end, which channel 2's replay puts off. Four HEARTBEAT writes and the kill are
    offered beside the read. INST_SLOTS shows afterwards whether the read loaded the entry."""
    commit = ("V", "INST_COMMIT", SLOTS_COMMIT | QUIET_INSTRUMENT, 0)
    config = bound.stream_config()
    loaded = regprog.slot_word(config, leg_a(0))
    return wait_case("wait_inst_read", ("M", "INST_READ", leg_a(0), 0, "SLVERR"), offered=True,
                     before=[commit], check_staging=("INST_SLOTS", QUIET_SLOTS, loaded),
                     replay=True, staged_slots=True, held_after=COMMIT_HELD_AFTER,
                     trigger_at=LATE_TRIGGER_AT)


def case_wait_pair_read():
    """A read of pair 0's PAIR_BETA, which needs a cycle without a lane message, while lane 0
    takes one in every cycle, with four HEARTBEAT writes and the kill offered beside it."""
    beta = bound.stream_config()["pairs"]["0"]["beta"]
    return wait_case("wait_pair_read", ("Y", "PAIR_BETA", 0, 0, "SLVERR"), offered=True,
                     data=beta, replay=True, lane_zero=True)


def case_wait_pair_command():
    """CLEAR_HALT on a pair that never trades, which reads its bank in a cycle without a lane
    message, while lane 0 takes one in every cycle, with four HEARTBEAT writes and the kill
    offered beside it."""
    return wait_case("wait_pair_command",
                     ("M", "PAIR_COMMAND", risk.CMD_CLEAR_HALT, IDLE_PAIR, "SLVERR"),
                     offered=True, replay=True, lane_zero=True)


def case_wait_slot_commit():
    """A slot commit of the quiet instrument that moves lane 1 to a new row, whose old-entry read
    and refresh each wait for the end of a long live frame, with four HEARTBEAT writes and the
    kill offered beside it. The commit answers OKAY before its refresh."""
    return wait_case("wait_slot_commit",
                     ("M", "INST_COMMIT", SLOTS_COMMIT | QUIET_INSTRUMENT, 0, "OKAY"),
                     offered=True, staged_slots=True, replay=True,
                     held_after=SLOT_COMMIT_HELD_AFTER)


CASE_BUILDERS = {
    "wait_book_read_serial": case_wait_book_read_serial,
    "wait_book_read_offered": case_wait_book_read_offered,
    "wait_book_clear": case_wait_book_clear,
    "wait_inst_read": case_wait_inst_read,
    "wait_pair_read": case_wait_pair_read,
    "wait_pair_command": case_wait_pair_command,
    "wait_slot_commit": case_wait_slot_commit,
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
