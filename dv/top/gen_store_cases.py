#!/usr/bin/env python3
"""Generate the top-level cases of the order builder's host frame store in dv/tests/cases/."""

import argparse
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import gen_cases as base  # noqa: E402
import gen_risk_cases as riskgen  # noqa: E402
from gen_cases import BID_A, STEP, TICK_TO_TRADE, leg_a  # noqa: E402
from scapy.layers.inet import IP, TCP  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from tbt_model import engine, scenario  # noqa: E402

GENERATOR = "dv/top/gen_store_cases.py"
WINDOW_ORDER = riskgen.WINDOW_ORDER
INJECT_HOST_STORE = 0x4
TRAFFIC_START = riskgen.TRAFFIC_START
# Orders of one datagram go out back to back, one frame every 18 cycles
ORDER_SPACING = engine.ORDER_SPACING


def session_segment(session, payload_bytes, seed):
    """A TCP segment of a session's connection as the host's stack hands it over, without FCS.
    The builder replaces its sequence number."""
    cfg = base.SESSIONS[session]
    payload = bytes((seed + 29 * i) & 0xFF for i in range(payload_bytes))
    packet = Ether(dst=cfg["mac_dst"], src=cfg["mac_src"]) / IP(
        src=cfg["ip_src"], dst=cfg["ip_dst"], ttl=64, id=0x5000 + seed, flags="DF") / TCP(
        sport=cfg["tcp_sport"], dport=cfg["tcp_dport"], seq=0x0BAD0000 + seed, ack=cfg["ack"],
        flags="PA", window=cfg["window"]) / payload
    return bytes(packet)


def host_frame(case, session, payload_bytes, seed, ready, gap=None):
    """A flagged host frame whose beats are offered so that the store lists it near `ready`.
    `gap` = (beat, pause) holds that beat back for `pause` cycles."""
    frame = session_segment(session, payload_bytes, seed)
    beats = (len(frame) + 7) // 8
    pause = gap[1] if gap else 0
    first = ready - engine.HOST_STORE_CYCLES - beats - pause
    gaps = {gap[0]: first + gap[0] + pause} if gap else {}
    host = scenario.HostFrame(first, session, True, frame, gaps)
    assert host.offers()[-1] + 1 + engine.HOST_STORE_CYCLES == ready
    case.host_frames.append(host)
    return host


def trigger(case, pairs, cycle0, seq, tag):
    """One datagram whose first message is priced in `cycle0` and triggers every pair of
    `pairs`. Returns the start cycle of the first leg."""
    quotes = [riskgen.quote(leg_a(pair), BID_A + STEP) for pair in pairs]
    first = riskgen.send(case, seq, quotes, cycle0 - riskgen.price_offset(quotes), tag)
    assert riskgen.price_cycle(first, 0) == cycle0
    return cycle0 + TICK_TO_TRADE


def store_counts(host, cycle):
    after = host.read(cycle, "HOST_FRAMES_SENT", lambda m: m.store_counts_at(cycle)[0])
    return host.read(after, "PARITY_ERRORS", lambda m: m.store_counts_at(after)[1])


def inject(host, cycle):
    """PARITY_INJECT bit 2 of the order window, read back while no row has used it."""
    cycle = host.write(cycle, "PARITY_INJECT", INJECT_HOST_STORE, window=WINDOW_ORDER,
                       op="store_inject")
    return host.read(cycle, "PARITY_INJECT", INJECT_HOST_STORE, window=WINDOW_ORDER)


def case_parity_host_store():
    """A host frame store row with its first beat's parity inverted, met by orders on the port.
    The third row of a four-row frame is bad, so the frame's first 64 bytes go out, sequence
    number patched, before the abort word. Later the first row of a frame is bad, so its abort
    word follows the start word. Each bad frame is followed by a good frame of its session that
    reuses the sequence number, and orders and host frames wait behind each other."""
    case = scenario.Scenario("parity_host_store", GENERATOR, riskgen.risk_config(num_pairs=7))
    host = riskgen.Host(case)
    base.book_for(case, 1000, TRAFFIC_START, range(7))

    # Four legs on the port from S1, and the first frame listed while they go out, so it starts
    # when the port frees in S1 + 72. Beats 8 on wait until the injection has been read back.
    s1 = trigger(case, (0, 1), TRAFFIC_START + 400, 1001, "burst1_")
    host_start = s1 + 4 * ORDER_SPACING
    pause = 90
    first = host_frame(case, 0, 66, 1, s1 + 2 * ORDER_SPACING, gap=(8, pause))
    cycle = inject(host, first.gaps[8] - pause + 30)
    assert cycle < first.gaps[8] - 10

    # Pair 2's legs are pushed after the host frame started and go out after its abort word in
    # data word 8, and the good frame of session 0 waits behind them
    trigger(case, (2,), host_start + 3 - engine.RISK_PUSH, 1002, "burst2_")
    host_frame(case, 0, 46, 2, host_start + 20)
    after_abort = host_start + 8 + engine.ABORT_GAP
    good_start = after_abort + 2 * ORDER_SPACING

    # Pair 3's legs are pushed while the good frame is on the port
    trigger(case, (3,), good_start + 6 - engine.RISK_PUSH, 1003, "burst3_")
    cycle = host.read(good_start + 200, "PARITY_INJECT", 0, window=WINDOW_ORDER)
    cycle = store_counts(host, cycle)

    # First row bad: three frames of session 1 are listed while pairs 4 to 6 go out. The good
    # one ahead keeps the bad frame's event clear of the last order's, and the bad frame's beats
    # come after the injection has been read back.
    s4 = cycle + 500
    host_frame(case, 1, 10, 3, s4 + 18)
    inject(host, s4 + 30)
    host_frame(case, 1, 10, 4, s4 + 76)
    host_frame(case, 1, 26, 5, s4 + 88)
    trigger(case, (4, 5, 6), s4 - TICK_TO_TRADE, 1004, "burst4_")
    cycle = host.read(s4 + 400, "PARITY_INJECT", 0, window=WINDOW_ORDER)
    cycle = store_counts(host, cycle)
    case.config["covers"] = ["parity_order_host_store"]
    return riskgen.finish(case, host, cycle + 100)


CASE_BUILDERS = {
    "parity_host_store": case_parity_host_store,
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
    main()
