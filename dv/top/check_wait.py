#!/usr/bin/env python3
"""Post-check of a host access held by the feeds beside a kill: the common checks, then the held
access's answer, the take and answer of each HEARTBEAT write and the kill's take, against the
interface specification, and the last new order start against the kill's offer."""

import argparse
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_run  # noqa: E402
from tbt_model import scenario  # noqa: E402
from tbt_model.regs import (GIVE_UP_RESPONSE, HOST_ANSWER_BOUND, HOST_WAIT_CYCLES,  # noqa: E402
                            KILL_OFFER_TO_LAST_START)

RESPONSES = {"OKAY": 0, "SLVERR": 2}
NAMES = {value: name for name, value in RESPONSES.items()}
WINDOW_OFFSET = 0xFFFF

# Slot commit (book section, Slot commits and leg remaps). The old-entry read C marks the new row
# of a lane that moves from an invalid slot in C+4, the gate answers in D = C+9, or C+10 behind an
# order done, the commit answers in D+1 and the refresh record follows in R+2, R >= D+1.
NEW_MARK = 4
SLOT_DONE = (9, 10)
REFRESH_AFTER_DONE = 3
# A risk window write is on the gate's port in the cycle after its handshake, and the gate answers
# a HEARTBEAT or CONTROL write in the cycle after that (control unit section)
GATE_ANSWER = 2


def read_log(run_dir):
    """(response cycle, kind, address, value, response) of every access answered. The driver logs
    each answer one cycle after its response."""
    found = []
    for line in (run_dir / "axil_log.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] in ("W", "R"):
            found.append((int(fields[0]) - 1, fields[1], int(fields[2], 16), int(fields[3], 16),
                          int(fields[4])))
    return found


def read_offers(run_dir):
    """(cycle, code, address) of every access offered, and of every offered read taken (T). An
    access is logged one cycle before its valids are first high, a T line in its handshake."""
    path = run_dir / "axil_offers.txt"
    if not path.exists():
        return None
    rows = []
    for line in path.read_text().splitlines():
        cycle, code, address = line.split()
        rows.append((int(cycle) + (0 if code == "T" else 1), code, int(address, 16)))
    return rows


def read_handshakes(run_dir):
    rows = []
    for line in (run_dir / "axil_handshakes.txt").read_text().splitlines():
        cycle, address, value = line.split()
        rows.append((int(cycle), int(address, 16), int(value, 16)))
    return rows


def read_book_host(run_dir):
    """(cycle, kind, fields) of the book's host port and slot commit events."""
    path = run_dir / "book_host.txt"
    if not path.exists():
        return None
    rows = []
    for line in path.read_text().splitlines():
        cycle, kind, *fields = line.split()
        rows.append((int(cycle), kind, fields))
    return rows


def check_slot_commit(report, run_dir, held, taken, answer):
    """A slot commit's answer in D+1, its response in D+2 and its refresh record after both."""
    book = read_book_host(run_dir)
    if not report.check(book is not None, "book host log book_host.txt written"):
        return
    offset = held["address"] & WINDOW_OFFSET
    shown = [c for c, kind, fields in book if kind == "S" and int(fields[1], 16) == offset
             and c > taken]
    if not report.check(shown, f"{held['name']} shown on the book's port"):
        return
    s = shown[0]
    answered = [c for c, kind, _ in book if kind == "A" and c >= s]
    marks = [c for c, kind, _ in book if kind == "M" and c >= s]
    done = [c for c, kind, _ in book if kind == "D" and c >= s]
    if not report.check(answered and marks and done, f"{held['name']} marked a lane, got the "
                        "gate's answer and answered"):
        return
    d = done[0]
    read = marks[0] - NEW_MARK
    refresh = [c for c, kind, _ in book if kind == "F" and c > d]
    print(f"MEASURED {held['name']} shown in s = {s}, old-entry read C = {read} (s{read - s:+d}), "
          f"gate answer D = C{d - read:+d}, answer D{answered[0] - d:+d}, response "
          f"D{answer - d:+d}, refresh record "
          f"{'none' if not refresh else f'D{refresh[0] - d:+d}'}")
    report.check(s == taken + 1, f"{held['name']} on the book's port in the cycle after its "
                 f"handshake (seen {s - taken:+d})")
    report.check(read < s + HOST_WAIT_CYCLES, f"old-entry read by s+{HOST_WAIT_CYCLES - 1} "
                 f"(seen s{read - s:+d})")
    report.check(d - read in SLOT_DONE, f"gate answers in C+{SLOT_DONE[0]} or C+{SLOT_DONE[1]} "
                 f"(seen C{d - read:+d})")
    report.check(answered[0] == d + 1, f"commit answers in D+1 (seen D{answered[0] - d:+d})")
    report.check(answer == d + 2, f"response in D+2 (seen D{answer - d:+d})")
    if report.check(refresh, "refresh record after the gate's answer"):
        report.check(refresh[0] >= d + REFRESH_AFTER_DONE, f"refresh record in D+"
                     f"{REFRESH_AFTER_DONE} or later (seen D{refresh[0] - d:+d})")
        report.check(refresh[0] > answered[0], f"refresh record after the commit's answer "
                     f"(seen {refresh[0] - answered[0]:+d})")


def check_waits(report, run_dir, case, frames, landings):
    waits = case.config["waits"]
    offers = read_offers(run_dir)
    if not report.check(offers is not None, "register offers axil_offers.txt written"):
        return
    log = read_log(run_dir)
    handshakes = read_handshakes(run_dir)
    held = waits["held"]
    kill = waits["kill"]

    # The held access, from its handshake to its response
    first_offer = [c for c, code, address in offers if code != "T"
                   and address == held["address"] and c >= held["cycle"]]
    if held["op"] == "Y":
        taken = [c for c, code, address in offers if code == "T" and address == held["address"]
                 and c >= held["cycle"]]
        kind = "R"
    else:
        taken = [c for c, address, _ in handshakes if address == held["address"]
                 and c >= held["cycle"]]
        kind = "W"
    answers = [r for r in log if r[1] == kind and r[2] == held["address"]
               and taken and r[0] > taken[0]]
    if not report.check(first_offer and taken and answers, f"{held['name']} of cycle "
                        f"{held['cycle']} offered, taken and answered"):
        return
    held_taken = taken[0]
    held_answer = answers[0]
    answer = held_answer[0]
    response = NAMES.get(held_answer[4], str(held_answer[4]))
    print(f"MEASURED {held['name']} taken in {held_taken}, response {response} in {answer} "
          f"({answer - held_taken:+d})")
    report.check(response == held["response"], f"{held['name']} answers {held['response']} "
                 f"(seen {response})")
    if held["answer"] == "give_up":
        report.check(answer - held_taken == GIVE_UP_RESPONSE, f"{held['name']} gives up with "
                     f"its response {GIVE_UP_RESPONSE} cycles after its handshake "
                     f"(seen {answer - held_taken})")
    else:
        check_slot_commit(report, run_dir, held, held_taken, answer)
    if held.get("data") is not None and held_answer[4] == RESPONSES["OKAY"]:
        report.check(held_answer[3] == held["data"], f"{held['name']} reads "
                     f"{held['data']:08x} (seen {held_answer[3]:08x})")

    # Staging loaded by a read that answered OKAY, and left alone by one that answered SLVERR
    staging = waits.get("staging")
    if staging is not None:
        reads = [r for r in log if r[1] == "R" and r[2] == staging["address"]
                 and r[0] >= staging["cycle"]]
        want = staging["loaded"] if held_answer[4] == RESPONSES["OKAY"] else staging["unchanged"]
        if report.check(reads, "staging read back after the run"):
            report.check(reads[0][3] == want, f"staging holds {want:08x} after a "
                         f"{'loading' if held_answer[4] == 0 else 'refused'} read "
                         f"(seen {reads[0][3]:08x})")

    # HEARTBEAT writes beside the held access, matched in order. Each is taken in the cycle it is
    # offered, as fewer than four risk window writes wait, and is on the gate's port in the next.
    # Behind a held write the first response follows the held one, the rest keep their order.
    # Beside a held read each response is shown in the cycle after the gate's answer.
    held_write = kind == "W"
    beat_address = waits["heartbeats"][0]["address"] if waits["heartbeats"] else None
    beat_offers = [c for c, code, address in offers if code != "T" and address == beat_address
                   and c > first_offer[0]]
    beat_taken = [c for c, address, _ in handshakes if address == beat_address and c > held_taken]
    beat_done = [r[0] for r in log if r[1] == "W" and r[2] == beat_address and r[0] > held_taken]
    previous = answer if held_write else None
    for index, beat in enumerate(waits["heartbeats"]):
        landed = landings.get(("heartbeat", beat["cycle"]))
        if not report.check(index < min(len(beat_offers), len(beat_taken), len(beat_done))
                            and landed is not None, f"HEARTBEAT {index} offered, taken, on the "
                            "gate's port and answered"):
            previous = None
            continue
        offer, take, done = beat_offers[index], beat_taken[index], beat_done[index]
        print(f"MEASURED HEARTBEAT {index}: offered in o = {offer}, taken o{take - offer:+d}, on "
              f"the gate's port o{landed - offer:+d}, response o{done - offer:+d}")
        report.check(take == offer, f"HEARTBEAT {index} taken in the cycle it is offered "
                     f"(seen o{take - offer:+d})")
        report.check(landed == take + 1, f"HEARTBEAT {index} on the gate's port in the cycle after "
                     f"its handshake (seen {landed - take:+d})")
        if held_write:
            if index == 0:
                report.check(done == answer + 1, f"HEARTBEAT 0 response in the cycle after the "
                             f"held write's (seen {done - answer:+d})")
            elif previous is not None:
                report.check(done > previous, f"HEARTBEAT {index} response after the one before")
        else:
            report.check(done == take + GATE_ANSWER + 1, f"HEARTBEAT {index} response in the cycle "
                         f"after the gate's answer, t+{GATE_ANSWER + 1} (seen {done - take:+d})")
        previous = done

    # The kill, from the cycle o in which it is first offered. A fifth risk window write behind a
    # held write is taken two cycles after the held write's response, otherwise in o. For the host
    # that waits for each response, o can come no earlier than the cycle after the held response.
    kill_offers = [c for c, code, address in offers if code != "T"
                   and address == kill["address"] and c > first_offer[0]]
    kill_taken = [c for c, address, value in handshakes if address == kill["address"]
                  and c > held_taken]
    w = landings.get(("control", kill["cycle"]))
    if not report.check(kill_offers and kill_taken and w is not None, f"kill of cycle "
                        f"{kill['cycle']} offered, taken and on the gate's port"):
        return
    o, a = kill_offers[0], kill_taken[0]
    behind_four = waits["offered"] and held_write and len(waits["heartbeats"]) == 4
    expected = answer + 2 if behind_four else o
    report.check(a == expected, f"kill taken in {'the held response +2' if behind_four else 'o'} "
                 f"= {expected} (seen {a})")
    if not waits["offered"]:
        report.check(o > answer, f"kill offered after the held response in {answer}, the first "
                     f"cycle it could be offered being {answer + 1} (seen {o})")
    report.check(w == a + 1, f"kill on the gate's port in the cycle after its handshake "
                 f"(seen {w - a:+d})")
    report.check(w <= o + HOST_ANSWER_BOUND, f"kill on the gate's port by o+{HOST_ANSWER_BOUND} "
                 f"(seen o{w - o:+d})")

    # No new order starts later than the bound after the kill's offer, up to the release
    release = landings.get(("control", kill["release"]))
    starts = sorted(f["cycle"] for f in frames
                    if f["cycle"] >= o and (release is None or f["cycle"] <= release))
    bound = o + KILL_OFFER_TO_LAST_START
    late = [s for s in starts if s > bound]
    print(f"MEASURED kill offered in o = {o}"
          + (f" (held response {answer}, so first possible {answer + 1})"
             if not waits["offered"] else "")
          + f", taken in o{a - o:+d}, on the gate's port in w = o{w - o:+d}, last /S/ from o "
          f"{'none' if not starts else f'o{starts[-1] - o:+d}'}, {len(late)} late, bound "
          f"o+{KILL_OFFER_TO_LAST_START}")
    report.check(not late, f"no new /S/ word after o+{KILL_OFFER_TO_LAST_START} = {bound}"
                 + (f" ({len(late)} in {late[0]} to {late[-1]})" if late else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    sys.argv = [sys.argv[0], str(args.run_dir)]
    status = check_run.main()

    meta = dict(line.split(None, 1) for line in (args.run_dir / "meta.txt").read_text().splitlines())
    case_dir = pathlib.Path(meta["case"].strip())
    if not case_dir.is_absolute():
        case_dir = check_run.REPO / case_dir
    case = scenario.load(case_dir)
    report = check_run.Report()
    frames = [f for f in check_run.decode_port(args.run_dir / "ord_words.txt")
              if not f.get("stray")]
    landings = check_run.window_landings(report, args.run_dir, case)
    check_waits(report, args.run_dir, case, frames, landings)
    print(f"held access checks: {report.passes} passed, {report.failures} failed")

    # The case's own cover points stand only when every check passed
    if report.failures:
        covers = args.run_dir / "cover.txt"
        own = set(case.config.get("covers", []))
        kept = [name for name in covers.read_text().split() if name not in own]
        covers.write_text("".join(f"{name}\n" for name in kept))
    return 1 if status or report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
