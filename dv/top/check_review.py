#!/usr/bin/env python3
"""Post-check of the review and load cases against the expectations their generator wrote."""

import argparse
import collections
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import check_run  # noqa: E402
from tbt_model import engine, order, scenario  # noqa: E402

BODY = order.HEADER_BYTES
SIDE_NAME = {0: "buy", 1: "sell"}


def session_of(data, sessions):
    """The session whose IPv4 destination and TCP destination port the frame carries."""
    ip_dst = ".".join(str(b) for b in data[30:34])
    port = int.from_bytes(data[36:38], "big")
    for number, cfg in sessions.items():
        if cfg["ip_dst"] == ip_dst and cfg["tcp_dport"] == port:
            return int(number)
    return None


def order_fields(data, sessions):
    """Session, side, price, size, order ID and IPv4 ID of a complete order frame."""
    session = session_of(data, sessions)
    if session is None or len(data) < BODY + order.BODY_BYTES:
        return None
    patch = sessions[str(session)]["patch"]
    body = data[BODY:BODY + order.BODY_BYTES]
    endian = "little" if patch.get("little_endian") else "big"

    def word(offset):
        return int.from_bytes(body[offset:offset + 4], endian)

    code = body[patch["side_offset"]]
    side = {patch["buy_code"]: 0, patch["sell_code"]: 1}.get(code)
    return {"session": session, "side": side, "price": word(patch["price_offset"]),
            "qty": word(patch["size_offset"]), "order_id": word(patch["id_offset"]),
            "ip_id": int.from_bytes(data[18:20], "big")}


def compare_orders(report, expect, frames, sessions):
    wanted = [o for o in expect["orders"] if not o.get("cancelled")]
    report.check(len(frames) == len(wanted),
                 f"order port carries {len(wanted)} frames (seen {len(frames)})")
    measured = []
    order_ids = []
    ip_ids = collections.defaultdict(list)
    for index, (want, got) in enumerate(zip(wanted, frames)):
        label = f"frame {index} ({want['label']})"
        if want["start"] is not None:
            report.check(got["cycle"] == want["start"],
                         f"{label} starts in cycle {want['start']} (seen {got['cycle']})")
        if want["aborted"]:
            report.check(got["error"], f"{label} aborted")
            continue
        if not report.check(not got["error"], f"{label} complete"):
            continue
        if want["host"]:
            report.check(session_of(got["data"], sessions) == want["session"],
                         f"{label} on session {want['session']}")
            continue
        fields = order_fields(got["data"], sessions)
        if not report.check(fields is not None, f"{label} is an order of a known session"):
            continue
        for name in ("session", "side", "price", "qty"):
            report.check(fields[name] == want[name],
                         f"{label} {name} {want[name]} (seen {fields[name]})")
        order_ids.append(fields["order_id"])
        ip_ids[fields["session"]].append(fields["ip_id"])
        if want["cycle0"] is not None:
            latency = got["cycle"] - want["cycle0"]
            measured.append(latency)
            report.check(latency == want["latency"],
                         f"{label} latency {want['latency']} from cycle 0 = {want['cycle0']} "
                         f"(seen {latency})")
    report.check(all(b > a for a, b in zip(order_ids, order_ids[1:])),
                 f"order IDs rise in start order ({order_ids})")
    for session, ids in sorted(ip_ids.items()):
        rising = all(((b - a) & 0xFFFF) != 0 and ((b - a) & 0xFFFF) < 0x8000
                     for a, b in zip(ids, ids[1:]))
        report.check(rising, f"IPv4 IDs of session {session} rise in start order ({ids})")
    return measured


def field_matches(want, value):
    if want is None:
        return True
    if isinstance(want, list):
        return not (value ^ want[0]) & want[1]
    return value == want


def describe(event):
    parts = [engine.CODE_NAME.get(event["code"], f"code {event['code']:#x}")]
    for name in ("unit", "ident", "flags", "aux", "data0", "data1"):
        value = event.get(name)
        if isinstance(value, list):
            parts.append(f"{name}={value[0]:#x}/{value[1]:#x}")
        elif value is not None:
            parts.append(f"{name}={value:#x}")
    return " ".join(parts)


def compare_events(report, expect, seen):
    """Every expected event once; every other event is a failure unless its code is loose."""
    left = list(seen)
    for want in expect["events"]:
        found = None
        for event in left:
            if event.code != want["code"]:
                continue
            if all(field_matches(want[name], getattr(event, name))
                   for name in ("unit", "ident", "flags", "aux", "data0", "data1")):
                found = event
                break
        report.check(found is not None, f"event {describe(want)}")
        if found is not None:
            left.remove(found)
    loose = set(expect["loose_codes"])
    extra = [e for e in left if e.code not in loose]
    report.check(not extra, "no other events" + "".join(
        f"\n  unexpected {e.describe()} in cycle {e.cycle}" for e in extra))
    return [e for e in seen if e.code == engine.CODE["ORDER_SENT"]]


def distribution(values):
    counts = collections.Counter(values)
    return ", ".join(f"{value}: {counts[value]}" for value in sorted(counts))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    run_dir = args.run_dir
    report = check_run.Report()

    meta = dict(line.split(None, 1) for line in (run_dir / "meta.txt").read_text().splitlines())
    case_dir = pathlib.Path(meta["case"].strip())
    if not case_dir.is_absolute():
        case_dir = check_run.REPO / case_dir
    case = scenario.load(case_dir)
    expect = case.config.get("review")
    if not report.check(expect is not None, f"case {case.name} holds its expectations"):
        print(f"{report.passes} passed, {report.failures} failed")
        return 1
    sessions = case.config["sessions"]

    frames = check_run.decode_port(run_dir / "ord_words.txt")
    faults = [(f["cycle"], f["faults"]) for f in frames if f["faults"] and not f.get("stray")]
    report.check(not faults, "order port framing: /S/ in lane 0, preamble and SFD"
                 + (f" ({faults})" if faults else ""))
    stray = [f for f in frames if f.get("stray")]
    report.check(not stray, "no data outside frames on the order port")
    frames = [f for f in frames if not f.get("stray")]
    for frame in frames:
        frame["error"] = frame["error"] or bool(frame["faults"])
    check_run.fcs_check(report, frames)
    check_run.tshark_check(report, run_dir / "orders.pcap", frames)

    measured = compare_orders(report, expect, frames, sessions)
    sent = compare_events(report, expect, check_run.read_events(run_dir / "events.txt"))
    stamped = [e.data1 >> 48 for e in sent]
    for note in expect["notes"]:
        print(f"NOTE {note}")
    if measured:
        print(f"MEASURED tick-to-trade on the port, cycles: {distribution(measured)} "
              f"({len(measured)} orders, min {min(measured)}, max {max(measured)})")
    if stamped:
        print(f"MEASURED tick-to-trade in ORDER_SENT, cycles: {distribution(stamped)}")
    print(f"{report.passes} passed, {report.failures} failed")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
