#!/usr/bin/env python3
"""Generate the top-level cases of host table accesses beside live traffic in dv/tests/cases/."""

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
import gen_risk_cases as riskgen  # noqa: E402
from gen_live_cases import BID_A, STEP, X, Y, Z, expect  # noqa: E402
from tbt_model import engine, feed, regprog, risk, scenario  # noqa: E402

GENERATOR = "dv/top/gen_host_cases.py"

# 16-byte messages, so each line decides one token every two cycles. The live layout's price
# ends at offset 15 and qualifies, the waiting layout's ends at 11 and does not.
LIVE_MESSAGE = feed.Template(msg_type=0x05, length=16, instrument=feed.Field(4, 2),
                             side=feed.Field(3, 1), size=feed.Field(8, 4),
                             price=feed.Field(12, 4))
WAIT_MESSAGE = riskgen.SHORT_MESSAGE

SLOTS_BIT = 1 << 17
# Messages per datagram of the two streams, and of the frame that is replayed. The replay must end
# before the first access in the traffic, because the model does not time buffer tokens and they
# decide where the extractor's queues empty. It has line A's stream offset at 8 bytes a cycle
# beside line B's frames, and the gaps of three frames of both lines after that.
STREAM_MESSAGES = 60
REPLAY_MESSAGES = 24
# The register port's latency to the book is not specified. The post-check tries every latency
# up to this one, and the generator keeps each access's window inside the full-rate traffic.
LATENCY_SPAN = 16
# A slot commit's refresh read comes this many cycles after the start of its wait at most
REFRESH_REACH = 14
# Line A's stream starts this many cycles after line B's, about half a frame, and each access
# comes this long after the start of one of A's frames, once its tokens flow
STREAM_OFFSET = 64
ACCESS_AFTER_START = 20
# First message of line B's datagram that may carry a trigger, so that it lands beside a read
TRIGGER_SPOT = 30

X_STREAM = range(40, 48)
Y_STREAM = range(50, 58)
Z_STREAM = range(60, 64)


def template_entry(layout):
    entry = {"type": layout.msg_type, "bid_code": 0, "ask_code": 1}
    for name in ("instrument", "side", "price", "size"):
        spec = getattr(layout, name)
        entry[name] = [spec.offset, spec.width, spec.big_endian]
    return entry


def stream_quotes(instruments, layout, count, rng):
    """Bids below 5100 and asks from 6000 up, so no stream quote crosses a row."""
    quotes = []
    for _ in range(count):
        side = rng.randrange(2)
        quotes.append(feed.Quote(rng.choice(instruments), side=side,
                                 price=5000 + 1000 * side + rng.randrange(100),
                                 size=1 + rng.randrange(50), layout=layout))
    return quotes


def message_cycle(transfer, index, layout):
    """Cycle 0 of message `index` of a datagram of 16-byte messages."""
    offset = feed.udp_payload_offset(transfer.frame) + feed.HEADER_BYTES + \
        layout.length * index + layout.price.end
    return transfer.byte_cycle(offset)


def host_config():
    config = live.live_config(channels=(X, Y, Z))
    config["model"] = "risk"
    config["risk"] = {}
    config["extract"]["templates"] += [template_entry(LIVE_MESSAGE), template_entry(WAIT_MESSAGE)]
    live.add_pair(config, 0, 10, 11, X, X, mode=engine.MODE_LEAD_LEG)
    base.add_instrument(config, 30, 0)
    config["instruments"]["30"]["channel"] = X
    for pair in range(1, 5):
        live.add_pair(config, pair, base.leg_a(pair), base.leg_b(pair), Y, Y,
                      mode=engine.MODE_LEAD_LEG)
    for channel, instruments in ((X, X_STREAM), (Y, Y_STREAM), (Z, Z_STREAM)):
        for instrument in instruments:
            base.add_instrument(config, instrument, 0)
            config["instruments"][str(instrument)]["channel"] = channel
    return config


def access(case, name, kind, issued, address, value, idle):
    case.config.setdefault("host_cycles", []).append(
        {"name": name, "kind": kind, "issued": issued, "address": address, "value": value,
         "idle": idle})


def case_host_live_tokens():
    """Both lines at full rate: line A carries channel X's datagrams of a layout that does not
    qualify, so its tokens wait, and line B carries channel Y's of a qualifying one, so every
    cycle shows a live token of B or a waiting token of A. A frame of channel Z fails on line A
    and is replayed from line B's buffer beside B's first frames. The slot commits of a leg's
    remap and four instrument table reads are timed once on an idle feed and again in the
    traffic, where each waits only for B's live tokens, each in a stretch of waiting tokens of
    its own. Pairs on Y trade beside the reads at 26 cycles, the remapped pair trades on its
    instrument afterwards, and the rows are read back."""
    config = host_config()
    case = scenario.Scenario("host_live_tokens", GENERATOR, config)
    host = riskgen.Host(case)
    prog = regprog.Programmer(case)
    commit_address = prog.address("INST_COMMIT")
    read_address = prog.address("INST_READ")
    rng = random.Random(263)
    lines = live.Lines(case)
    legs_y = [base.leg_a(p) for p in range(1, 5)], [base.leg_b(p) for p in range(1, 5)]
    cycle = live.load_books(lines, riskgen.TRAFFIC_START, {X: ([10, 30], [11]), Y: legs_y})

    # Idle feed: leg A of pair 0 moves from 10 to 30, and 11's entry is read
    idle = cycle + 200
    host.write(idle, "INST_SLOTS", regprog.slot_word(config, 10) & ~0xFF)
    host.write(idle + 10, "INST_COMMIT", SLOTS_BIT | 10)
    access(case, "idle commit of 10", "commit", idle + 10, commit_address, SLOTS_BIT | 10, True)
    host.write(idle + 100, "INST_SLOTS", 0x80)
    host.write(idle + 110, "INST_COMMIT", SLOTS_BIT | 30)
    access(case, "idle commit of 30", "commit_refresh", idle + 110, commit_address,
           SLOTS_BIT | 30, True)
    moved = idle + 110 + risk.STORE_LANDING
    remaps = [{"begin": idle, "cycle": moved, "pair": 0, "leg": "a", "instrument": 30}]
    host.write(idle + 200, "INST_READ", 11)
    access(case, "idle read of 11", "read", idle + 200, read_address, 11, True)
    host.read(idle + 210, "INST_SLOTS", regprog.slot_word(config, 11))

    # Channel Z's frame fails on line A, and B's copy waits in B's buffer for its replay
    start = idle + 400
    z_quotes = stream_quotes(Z_STREAM, LIVE_MESSAGE, REPLAY_MESSAGES, rng)
    lines.put(0, start, Z, 1000, z_quotes, tag="zbad", error="fcs")
    lines.put(1, start + 1, Z, 1000, z_quotes, tag="zstandby")

    # Full-rate streams, line A's half a frame behind line B's, so that B's frame ends first in
    # every access window. Pair p triggers on line B in datagram 4 + p, next to a table read, and
    # no order ends while the gate takes a slot update.
    triggers = {}
    seq = {X: 1001, Y: 1001}
    stream = {X: [], Y: []}
    lines.free[0] = lines.free[1] + STREAM_OFFSET
    for index in range(12):
        for line, channel, instruments, layout in ((1, Y, Y_STREAM, LIVE_MESSAGE),
                                                   (0, X, X_STREAM, WAIT_MESSAGE)):
            quotes = stream_quotes(instruments, layout, STREAM_MESSAGES, rng)
            pair = index - 4
            spot = None
            if channel == Y and 1 <= pair <= 4:
                spot = TRIGGER_SPOT + rng.randrange(8)
                quotes[spot] = feed.Quote(base.leg_a(pair), side=0, price=BID_A + STEP, size=5,
                                          layout=LIVE_MESSAGE)
            transfer = lines.put(line, lines.free[line], channel, seq[channel], quotes,
                                 tag=f"s{channel}_{index}_")
            seq[channel] += 1
            stream[channel].append(transfer)
            if spot is not None:
                triggers[pair] = message_cycle(transfer, spot, LIVE_MESSAGE)

    # Accesses while both frames carry tokens: pair 0's leg back to 10, then four table reads
    placed = [frame.cycle + ACCESS_AFTER_START + number
              for number, frame in enumerate(stream[X][3:9])]
    commit_out, commit_back = placed[0], placed[1]
    host.write(commit_out - 10, "INST_SLOTS", 0)
    host.write(commit_out, "INST_COMMIT", SLOTS_BIT | 30)
    access(case, "commit of 30 in traffic", "commit", commit_out, commit_address,
           SLOTS_BIT | 30, False)
    host.write(commit_back - 10, "INST_SLOTS", regprog.slot_word(config, 10))
    host.write(commit_back, "INST_COMMIT", SLOTS_BIT | 10)
    access(case, "commit of 10 in traffic", "commit_refresh", commit_back, commit_address,
           SLOTS_BIT | 10, False)
    back = commit_back + risk.STORE_LANDING
    remaps.append({"begin": commit_out - 10, "cycle": back, "pair": 0, "leg": "a",
                   "instrument": 10})
    for pair, at in zip(range(1, 5), placed[2:]):
        instrument = base.leg_b(pair)
        host.write(at, "INST_READ", instrument)
        access(case, f"read of {instrument} in traffic", "read", at, read_address, instrument,
               False)
        host.read(at + 10, "INST_SLOTS", regprog.slot_word(config, instrument))
        host.read(at + 20, "INST_CHANNEL", Y | (config["instruments"][str(instrument)]["session"]
                                               << 4))
    case.config["remaps"] = remaps
    for remap in remaps:
        case.config["timeline"].append({"cycle": remap["cycle"], "op": "remap",
                                        "pair": 0, "leg": "a", "instrument": remap["instrument"]})

    # After the traffic, pair 0 trades on 10 again
    after = max(lines.free) + 300
    on_10, _ = lines.both(after, X, seq[X], [feed.Quote(10, side=0, price=BID_A + STEP,
                                                         size=5)], tag="back")
    case.config["covers"] = ["host_cycle_beside_live_tokens"]
    case.config["host_latencies"] = [0, LATENCY_SPAN]
    case = riskgen.finish(case, host, after + 400)
    model = risk.model(case)
    expected = model.expected
    rows = [10, 11, 30] + list(X_STREAM) + list(Y_STREAM) + list(Z_STREAM)
    flow_cases.read_book(regprog.Programmer(case), rows, model.market.committed["book"], 0)

    # The case is built for these outcomes
    for pair, c0 in sorted(triggers.items()):
        live.expect_start(expected, f"pair {pair} leg a", c0 + engine.TICK_TO_TRADE,
                          "trigger beside the accesses")
    live.expect_start(expected, "pair 0 leg a", live.price_cycle(on_10, 0) +
                      engine.TICK_TO_TRADE, "remapped back")
    replays = [d for d in model.deliveries if d.source == "replay"]
    expect(len(replays) == 1 and replays[0].frame.channel == Z, "no replay of channel Z")
    shown = {t.shown for t in model.tokens}
    first = min(item["issued"] for item in case.config["host_cycles"] if not item["idle"])
    expect(all(t.shown < first - 200 for t in model.tokens if not t.delivery.timed),
           "a buffer token near the accesses")
    for item in case.config["host_cycles"]:
        window = range(item["issued"], item["issued"] + LATENCY_SPAN + REFRESH_REACH)
        if item["idle"]:
            expect(not shown & set(window), f"{item['name']} meets a token")
            continue
        expect(set(window) <= shown, f"{item['name']}: a cycle without a token")
        expect(all(t.delivery.context == 1 for t in model.tokens if t.live and t.shown in window),
               f"{item['name']}: a live token of line A")

    # Every access finds the budget of its stretch, at any latency the post-check tries
    busy = sorted((a for a in case.config["host_cycles"] if not a["idle"]),
                  key=lambda a: a["issued"])
    for latency in range(LATENCY_SPAN + 1):
        requests = [(a["issued"] + latency, a["kind"]) for a in busy]
        for (wait_from, kind), (table, refresh) in zip(requests, model.host_accesses(requests)):
            expect(table - wait_from <= 2
                   and (refresh is None or refresh - table <= engine.REFRESH_WAIT + 2),
                   f"an access of cycle {wait_from} waits for its stretch to end")
    return case


CASE_BUILDERS = {
    "host_live_tokens": case_host_live_tokens,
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
