#!/usr/bin/env python3
"""Post-check of a top-level run against the reference model, tshark and zlib."""

import argparse
import pathlib
import shutil
import subprocess
import sys
import zlib

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from tbt_model import engine, pcapio, scenario, xgmii  # noqa: E402

TSHARK_PREFS = ["-o", "eth.fcs:TRUE", "-o", "eth.check_fcs:TRUE", "-o", "ip.check_checksum:TRUE",
                "-o", "tcp.check_checksum:TRUE", "-o", "tcp.analyze_sequence_numbers:FALSE"]
TSHARK_FIELDS = ["frame.number", "eth.fcs.status", "ip.checksum.status", "tcp.checksum.status",
                 "ip.src", "tcp.srcport", "ip.dst", "tcp.dstport", "tcp.seq_raw", "tcp.len"]
STATUS_GOOD = "1"


class Report:
    def __init__(self):
        self.failures = 0
        self.passes = 0

    def check(self, ok, what):
        if ok:
            self.passes += 1
            print(f"PASS {what}")
        else:
            self.failures += 1
            print(f"FAIL {what}")
        return ok


def read_segments(path):
    """Order port words split at every reset: [(words, cut by reset)]."""
    segments = [([], False)]
    in_reset = False
    for line in path.read_text().splitlines():
        cycle, ctrl, data, reset = line.split()
        if int(reset):
            if not in_reset and segments[-1][0]:
                segments[-1] = (segments[-1][0], True)
                segments.append(([], False))
            in_reset = True
            continue
        in_reset = False
        segments[-1][0].append((int(cycle), int(ctrl, 16), int(data, 16)))
    return segments


def decode_port(path):
    frames = []
    for words, cut in read_segments(path):
        decoded = xgmii.decode_stream(words)
        if cut and decoded and "unterminated" in decoded[-1]["faults"]:
            decoded[-1]["faults"].remove("unterminated")
            decoded[-1]["error"] = True
            decoded[-1]["cut_by_reset"] = True
        frames += decoded
    return frames


def read_events(path):
    events = []
    for line in path.read_text().splitlines():
        fields = line.split()
        beats = [int(f, 16) for f in fields[1:5]]
        events.append(engine.Event.from_beats(int(fields[0]), beats))
    return events


def tshark_check(report, pcap_path, frames):
    """IPv4 and TCP checksums, FCS, and TCP sequence continuity per session.

    The monitor's own pcap is checked against the decoded words, and its complete frames go to
    tshark.
    """
    records = pcapio.read_pcap(pcap_path)
    flags = [line.split() for line in pcap_path.with_name("ord_frames.txt").read_text().splitlines()
             if line.strip()]
    same = len(records) == len(frames) == len(flags) and all(
        data == frame["data"] for (_, data), frame in zip(records, frames))
    report.check(same, f"monitor pcap holds the {len(frames)} frames decoded from the port words")
    good = [(stamp, data) for (stamp, data), flag in zip(records, flags) if flag[2] == "0"]
    filtered = pcap_path.with_name("orders_good.pcap")
    pcapio.write_pcap(filtered, good)
    if shutil.which("tshark") is None:
        report.check(False, "tshark is installed")
        return
    result = subprocess.run(["tshark", "-n", "-r", str(filtered), *TSHARK_PREFS, "-T", "fields",
                             "-E", "separator=,", *sum((["-e", f] for f in TSHARK_FIELDS), [])],
                            capture_output=True, text=True, check=False)
    if not report.check(result.returncode == 0, f"tshark reads {filtered.name}"):
        print(result.stderr)
        return
    rows = [line.split(",") for line in result.stdout.splitlines() if line]
    report.check(len(rows) == len(good), f"tshark sees {len(good)} complete frames")
    bad = [r for r in rows if r[1] != STATUS_GOOD or r[2] != STATUS_GOOD or r[3] != STATUS_GOOD]
    report.check(not bad, "tshark: FCS, IPv4 and TCP checksums good on every complete frame"
                 + (f" (bad: {[r[0] for r in bad]})" if bad else ""))
    sessions = {}
    broken = []
    for row in rows:
        if not row[8]:
            broken.append(row[0])
            continue
        key = tuple(row[4:8])
        seq = int(row[8])
        length = int(row[9] or 0)
        if key in sessions and sessions[key] != seq:
            broken.append(row[0])
        sessions[key] = (seq + length) & 0xFFFFFFFF
    report.check(not broken, "TCP sequence continuous in every session"
                 + (f" (breaks at frames {broken})" if broken else ""))


def fcs_check(report, frames):
    wrong = []
    for index, frame in enumerate(frames):
        data = frame["data"]
        if len(data) < 4:
            wrong.append(index)
            continue
        good = zlib.crc32(data[:-4]).to_bytes(4, "little") == data[-4:]
        if good == frame["error"]:
            wrong.append(index)
    report.check(not wrong, "zlib CRC-32: complete frames good, aborted frames bad"
                 + (f" (frames {wrong})" if wrong else ""))


def abort_word(report, label, want, got):
    """A frame aborted at a known word: the bytes before it as expected, then the abort word's
    four bytes, the CRC register over those bytes without the final inversion."""
    sent = want.abort_data_bytes - 4
    wire = want.wire_bytes()[:sent]
    data = got["data"]
    report.check(len(data) == want.abort_data_bytes,
                 f"{label} abort word after {sent} data bytes (seen {len(data) - 4})")
    report.check(data[:sent] == wire, f"{label} bytes before the abort word"
                 + ("" if data[:sent] == wire else
                    f"\n  expected {wire.hex()}\n  seen     {data[:sent].hex()}"))
    crc = (zlib.crc32(wire) ^ 0xFFFFFFFF).to_bytes(4, "little")
    report.check(data[sent:] == crc, f"{label} abort word holds the running CRC {crc.hex()} "
                 f"(seen {data[sent:].hex()})")


def compare_orders(report, expected, frames, covers):
    seen = [f for f in frames]
    report.check(len(seen) == len(expected),
                 f"order port carries {len(expected)} frames (seen {len(seen)})")
    for index, (want, got) in enumerate(zip(expected, seen)):
        label = f"frame {index} ({want.label})"
        if want.aborted:
            if report.check(got["error"], f"{label} aborted") and want.tag != "host":
                covers.add("fcs_bad_on_wire")
            if getattr(want, "abort_prefix", False):
                abort_word(report, label, want, got)
            elif getattr(want, "abort_data_bytes", None) is not None:
                report.check(len(got["data"]) == want.abort_data_bytes,
                             f"{label} abort word in the cycle after the verdict "
                             f"({want.abort_data_bytes} bytes before /E/, seen {len(got['data'])})")
            if want.start_cycle is not None:
                report.check(got["cycle"] == want.start_cycle,
                             f"{label} starts in cycle {want.start_cycle} (seen {got['cycle']})")
            continue
        report.check(not got["error"], f"{label} complete")
        report.check(got["data"] == want.wire_bytes(), f"{label} bytes"
                     + ("" if got["data"] == want.wire_bytes() else
                        f"\n  expected {want.wire_bytes().hex()}\n  seen     {got['data'].hex()}"))
        if want.start_cycle is not None:
            report.check(got["cycle"] == want.start_cycle,
                         f"{label} starts in cycle {want.start_cycle} (seen {got['cycle']})")
        if want.latency_from is not None:
            latency = got["cycle"] - want.latency_from
            if report.check(latency == engine.TICK_TO_TRADE,
                            f"{label} latency {latency} cycles from cycle 0 = {want.latency_from}"):
                if "load" in want.tag:
                    covers.add("lat_full_load")
                else:
                    covers.add(f"lat_quiet_lane{want.lane}")


def compare_events(report, expected, seen, case):
    """Each unit's events in order; the control unit may interleave units freely.

    Events raised before the last reset may be lost with the queue, so only the events after it
    are compared.
    """
    if case.resets:
        last = max(release for _, release in case.resets) + scenario.RESET_SYNC_EDGES
        segment = len(case.resets)
        expected = [e for e in expected if getattr(e, "segment", 0) == segment]
        seen = [e for e in seen if e.cycle >= last]
    units = sorted({e.unit for e in expected} | {e.unit for e in seen})
    for unit in units:
        want = [e for e in expected if e.unit == unit]
        got = [e for e in seen if e.unit == unit]

        # An optional event may appear once at most, anywhere in its unit's sequence
        for maybe in [e for e in want if getattr(e, "optional", False)]:
            want.remove(maybe)
            found = [g for g in got if maybe.matches(g)]
            if found:
                got.remove(found[0])
        report.check(len(got) == len(want),
                     f"unit {unit:#x}: {len(want)} events (seen {len(got)})")
        for index, (w, g) in enumerate(zip(want, got)):
            ok = w.matches(g)
            report.check(ok, f"unit {unit:#x} event {index}: {w.describe()}"
                         + ("" if ok else f", seen {g.describe()}"))


def reference(case, frames, landings):
    """The risk cases carry host actions at fixed cycles, which the risk model follows. The
    register port's latency is not specified, so the cycles in which the risk window took the
    CONTROL, HEARTBEAT and GLOBAL_DEPTH writes come from the run. Without them an order start
    that meets the landing of a kill write may go either way, and the starts seen on the port
    settle it."""
    if case.config.get("model") == "risk":
        from tbt_model import risk
        return risk.run(case, observed={f["cycle"] for f in frames}, landings=landings)
    return engine.run(case)


def register_writes(run_dir):
    """(cycle of the response, address, value) of every write the register driver made."""
    writes = []
    for line in (run_dir / "axil_log.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] == "W":
            writes.append((int(fields[0]) - 1, int(fields[2], 16), int(fields[3], 16)))
    return writes


RISK_CONTROL = 0x70000
RESPONSE_NAMES = {0: "OKAY", 2: "SLVERR"}
RISK_HEARTBEAT = 0x7000C
RISK_GLOBAL_DEPTH = 0x70020
RISK_WINDOW_OFFSET = {"control": RISK_CONTROL & 0xFFFF, "heartbeat": RISK_HEARTBEAT & 0xFFFF,
                      "depth_write": RISK_GLOBAL_DEPTH & 0xFFFF}

# The risk gate section's bounds on the last new /S/ word: w+3 after a kill written in cycle w,
# and h+W+4 after a heartbeat lapse, h being the cycle of the last beat and W the window
KILL_TO_LAST_START = 3
LAPSE_TO_LAST_START = 4


def read_risk_host(run_dir):
    """(cycle taken, address, data) of every write the risk window took."""
    path = run_dir / "risk_host.txt"
    if not path.exists():
        return None
    writes = []
    for line in path.read_text().splitlines():
        cycle, write, address, data = line.split()
        if int(write):
            writes.append((int(cycle), int(address, 16), int(data, 16)))
    return writes


def read_risk_parity(run_dir):
    """Cycles in which risk_time_stat.parity pulsed, which are those the gate pushed an
    EVT_PARITY in."""
    path = run_dir / "risk_parity.txt"
    if not path.exists():
        return None
    return [int(line) for line in path.read_text().split()]


def window_landings(report, run_dir, case):
    """Cycle in which the risk window took each CONTROL, HEARTBEAT and GLOBAL_DEPTH write of the
    timeline."""
    actions = [a for a in case.config.get("timeline", []) if a["op"] in RISK_WINDOW_OFFSET]
    if not actions:
        return {}
    taken = read_risk_host(run_dir)
    if not report.check(taken is not None, "risk window log risk_host.txt written"):
        return {}
    landings = {}
    used = set()
    for action in sorted(actions, key=lambda a: a["cycle"]):
        offset = RISK_WINDOW_OFFSET[action["op"]]
        found = [w for w in taken if w[1] == offset and w[0] >= action["cycle"] and w not in used
                 and (action["op"] == "heartbeat" or w[2] == action["value"])]
        if report.check(found, f"risk window took the {action['op']} write of cycle "
                        f"{action['cycle']}"):
            used.add(found[0])
            landings[(action["op"], action["cycle"])] = found[0][0]
    return landings


def stop_bound(report, run_dir, case, frames, landings, start_log):
    """New /S/ words after a kill write or a heartbeat lapse, against the risk gate's bound.

    Each stop is measured from the cycle the risk window took the write. A placing reaches the
    bound when an order's /S/ word comes exactly in the last allowed cycle, and passes it when
    the model has the next order's start word one cycle later, dropped. A sweep must have both."""
    config = case.config
    writes = register_writes(run_dir)
    starts = sorted(f["cycle"] for f in frames)
    dropped = {start for start, stopped in start_log if stopped}
    stops = []
    for scheduled, released in config.get("kills", []):
        kill = landings.get(("control", scheduled))
        release = landings.get(("control", released))
        if not report.check(kill is not None and release is not None,
                            f"kill write of cycle {scheduled} and its release taken"):
            continue
        answers = [w[0] for w in writes if w[1] == RISK_CONTROL and w[0] >= scheduled]
        if report.check(answers and answers[0] > kill, f"kill write of cycle {scheduled} taken "
                        "by the risk window before its response"):
            print(f"MEASURED kill write of cycle {scheduled}: taken by the risk window in "
                  f"w = {kill} (script {kill - scheduled:+d}), bvalid in w{answers[0] - kill:+d}")
        stops.append(("kill", "w", kill, kill + KILL_TO_LAST_START, release))
    window = config.get("risk", {}).get("heartbeat_window")
    beats = sorted(cycle for (op, _), cycle in landings.items() if op == "heartbeat")
    for scheduled in config.get("lapse_beats", []):
        beat = landings.get(("heartbeat", scheduled))
        following = [b for b in beats if beat is not None and b > beat]
        if not report.check(beat is not None and following,
                            f"last beat of cycle {scheduled} and the beat after the lapse taken"):
            continue
        stops.append(("heartbeat lapse", "h+W", beat + window, beat + window + LAPSE_TO_LAST_START,
                      following[0]))
    reached = 0
    passed = 0
    figures = []
    for name, base_name, base, bound, end in stops:
        before = [s for s in starts if s <= end]
        late = [s for s in before if s > bound]
        last = max(before) if before else None
        if last is not None:
            figures.append(last - base)
            print(f"MEASURED {name} at {base_name} = {base}: last /S/ in {base_name}"
                  f"{last - base:+d}, bound {base_name}{bound - base:+d}")
        else:
            print(f"MEASURED {name} at {base_name} = {base}: no /S/ before it ended")
        if bound in before:
            reached += 1
        if bound + 1 in dropped and bound + 1 not in before:
            passed += 1
        report.check(not late, f"no new /S/ word after {base_name}{bound - base:+d} = {bound} for "
                     f"the {name}" + (f" (/S/ in {late})" if late else ""))
    if config.get("stop_edges"):
        report.check(reached > 0, f"a placing has an /S/ word in the last allowed cycle "
                     f"({reached} of {len(stops)})")
        report.check(passed > 0, f"a placing has the next start word one cycle past the bound, "
                     f"dropped ({passed} of {len(stops)})")
    if figures:
        print(f"MEASURED latest /S/ after a stop: {max(figures):+d} cycles from its base, "
              f"{reached} placings at the bound and {passed} one past it")


def parity_pulses(report, run_dir, pushes):
    """The model's EVT_PARITY push cycles against the run's risk_time_stat.parity pulses."""
    if pushes is None:
        return
    pulses = read_risk_parity(run_dir)
    if not report.check(pulses is not None, "risk gate parity log risk_parity.txt written"):
        return
    print(f"MEASURED risk_time_stat.parity pulses in {pulses}")
    missing = sorted(set(pushes) - set(pulses))
    extra = sorted(set(pulses) - set(pushes))
    report.check(sorted(pulses) == sorted(set(pushes)), f"risk_time_stat.parity pulses in the "
                 f"{len(set(pushes))} cycles the model pushes EVT_PARITY"
                 + (f" (missing {missing}, extra {extra})" if missing or extra else ""))


def stop_meetings(report, case, landings, pushes):
    """Placings in which a kill, a lapse and a parity error of the gate are meant to meet.

    Each placing must have its writes taken by the risk window in exactly the cycles it was
    built for. Its EVT_PARITY is pushed in the model's cycle, g+3 after the GLOBAL_DEPTH write
    taken in g, the lapse in h+W+2 and the kill in w+1. The placings together must push one
    EVT_PARITY in the cycle of the stop event and another in the cycle before it."""
    meetings = case.config.get("meetings", [])
    if not meetings:
        return
    window = case.config.get("risk", {}).get("heartbeat_window")
    reached = {}
    for meeting in meetings:
        what = meeting["what"]
        reached.setdefault(what, set())
        beat = landings.get(("heartbeat", meeting["beat"])) if "beat" in meeting else None
        kill = landings.get(("control", meeting["kill"])) if "kill" in meeting else None
        write = landings.get(("depth_write", meeting["write"])) if "write" in meeting else None
        if what == "kill at lapse":
            if not report.check(beat is not None and kill is not None,
                                f"{what}: beat of cycle {meeting['beat']} and kill of cycle "
                                f"{meeting['kill']} taken"):
                continue
            print(f"MEASURED {what}: h = {beat}, kill taken in w = h+W{kill - beat - window:+d}")
            report.check(kill == beat + window + 1, f"{what}: kill taken by the risk window in "
                         f"h+W+1 = {beat + window + 1} (seen {kill})")
            continue
        if not report.check(write is not None and pushes is not None,
                            f"{what}: GLOBAL_DEPTH write of cycle {meeting['write']} taken and "
                            "its EVT_PARITY placed by the model"):
            continue
        found = [c for c in pushes if c > write]
        if not report.check(found, f"{what}: EVT_PARITY pushed after the GLOBAL_DEPTH write "
                            f"taken in {write}"):
            continue
        parity = found[0]
        if what == "parity at lapse":
            if not report.check(beat is not None, f"{what}: beat of cycle {meeting['beat']} "
                                "taken"):
                continue
            base = beat + window
            print(f"MEASURED {what}: h = {beat}, GLOBAL_DEPTH taken in h+W{write - base:+d}, "
                  f"EVT_PARITY pushed in h+W{parity - base:+d}, EVT_HEARTBEAT_LAPSE in h+W+2")
            report.check(write == base + 1 - meeting["offset"], f"{what}: GLOBAL_DEPTH taken in "
                         f"h+W{1 - meeting['offset']:+d} = {base + 1 - meeting['offset']} "
                         f"(seen {write})")
            reached[what].add(parity - (base + 2))
        else:
            if not report.check(kill is not None, f"{what}: kill of cycle {meeting['kill']} "
                                "taken"):
                continue
            print(f"MEASURED {what}: GLOBAL_DEPTH taken in {write}, kill in w = {write}"
                  f"{kill - write:+d}, EVT_PARITY pushed in w{parity - kill:+d}, EVT_KILL in w+1")
            report.check(kill == write + meeting["spacing"], f"{what}: kill taken "
                         f"{meeting['spacing']} cycles after GLOBAL_DEPTH (seen {kill - write})")
            reached[what].add(parity - (kill + 1))
    for what, offsets in reached.items():
        if what == "kill at lapse":
            continue
        report.check({-1, 0} <= offsets, f"{what}: placings push EVT_PARITY in the cycle of the "
                     f"stop event and in the cycle before it (seen {sorted(offsets)} cycles from "
                     "the stop event's push)")


def register_answers(run_dir):
    """(cycle of the response, address, value, response) of every write answered, and the number
    of accesses that reset cut, in log order."""
    answers = []
    cut = 0
    for line in (run_dir / "axil_log.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) == 5 and fields[1] == "W":
            answers.append((int(fields[0]) - 1, int(fields[2], 16), int(fields[3], 16),
                            int(fields[4])))
        elif len(fields) == 3 and fields[1] == "A":
            cut += 1
    return answers, cut


def port_kill_bound(report, run_dir, case, frames, landings):
    """New /S/ words after a kill, counted from the cycle the kill write's address and data have
    both been taken on the register port, while other writes may still be unanswered. Every write
    must be answered exactly once, in the order of the handshakes."""
    kills = case.config.get("port_kills", [])
    if not kills:
        return
    path = run_dir / "axil_handshakes.txt"
    if not report.check(path.exists(), "register port handshakes axil_handshakes.txt written"):
        return
    handshakes = []
    for line in path.read_text().splitlines():
        cycle, address, value = line.split()
        handshakes.append((int(cycle), int(address, 16), int(value, 16)))
    answers, cut = register_answers(run_dir)
    taken = [(address, value) for _, address, value in handshakes]
    answered = [(address, value) for _, address, value, _ in answers]
    report.check(cut == 0 and taken == answered,
                 f"every write answered once in the order of its handshake ({len(taken)} taken, "
                 f"{len(answered)} answered, {cut} cut)")
    early = [(h[0], a[0], f"{h[1]:05x}") for h, a in zip(handshakes, answers) if a[0] <= h[0]]
    report.check(not early, "every write answered after its handshake"
                 + (f" (handshake, answer, address: {early})" if early else ""))
    starts = sorted(f["cycle"] for f in frames)
    for kill in kills:
        found = [i for i, (c, address, value) in enumerate(handshakes) if address == RISK_CONTROL
                 and value == kill["value"] and c >= kill["cycle"] - 1]
        if not report.check(found, f"kill write of cycle {kill['cycle']} taken on the port"):
            continue
        a = handshakes[found[0]][0]
        held = kill.get("held")
        if held is not None:
            index = [i for i, (c, address, _) in enumerate(handshakes)
                     if address == held["address"] and c >= held["cycle"] - 1]
            if report.check(index and index[0] < len(answers),
                            f"{held['name']} of cycle {held['cycle']} taken and answered"):
                first = handshakes[index[0]][0]
                answer, response = answers[index[0]][0], answers[index[0]][3]
                print(f"MEASURED {held['name']} taken on the port in {first} and answered "
                      f"{RESPONSE_NAMES.get(response, response)} in {answer} "
                      f"({answer - first:+d}), kill taken in a = {a}")
                if held["waits"]:
                    report.check(answer > a, f"kill taken on the port in {a} while "
                                 f"{held['name']} was unanswered (answered in {answer})")
                if "response" in held:
                    report.check(RESPONSE_NAMES.get(response) == held["response"],
                                 f"{held['name']} answers {held['response']} (seen "
                                 f"{RESPONSE_NAMES.get(response, response)})")
                if "answered_after" in held:
                    report.check(answer - first == held["answered_after"],
                                 f"{held['name']} answered {held['answered_after']} cycles "
                                 f"after its handshake (seen {answer - first})")
        release = landings.get(("control", kill["release"]))
        late = [s for s in starts if s > a + kill["bound"]
                and (release is None or s <= release)]
        before = [s for s in starts if s <= a + kill["bound"]]
        print(f"MEASURED kill write of cycle {kill['cycle']} taken on the port in a = {a}, "
              f"last /S/ up to a{kill['bound']:+d} in {max(before) if before else None}")
        report.check(not late, f"no new /S/ word after a{kill['bound']:+d} = {a + kill['bound']}"
                     + (f" (/S/ in {late})" if late else ""))


def answer_bounds(report, run_dir, case):
    """Register writes that must answer within a number of cycles of their scripted cycle."""
    writes = register_writes(run_dir)
    for bound in case.config.get("answer_bounds", []):
        answers = [w[0] + 1 for w in writes
                   if w[1] == bound["address"] and w[0] + 1 >= bound["issued"]]
        if not report.check(answers, f"{bound['name']} answered in the register log"):
            continue
        cycles = answers[0] - bound["issued"]
        print(f"MEASURED {bound['name']}: answered {cycles} cycles after its scripted cycle")
        report.check(cycles <= bound["within"], f"{bound['name']} answers within "
                     f"{bound['within']} cycles (seen {cycles})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    run_dir = args.run_dir
    report = Report()

    meta = dict(line.split(None, 1) for line in (run_dir / "meta.txt").read_text().splitlines())
    case_dir = pathlib.Path(meta["case"].strip())
    if not case_dir.is_absolute():
        case_dir = REPO / case_dir
    case = scenario.load(case_dir)

    frames = decode_port(run_dir / "ord_words.txt")
    faults = [(f["cycle"], f["faults"]) for f in frames if f["faults"] and not f.get("stray")]
    report.check(not faults, "order port framing: /S/ in lane 0, preamble and SFD"
                 + (f" ({faults})" if faults else ""))
    stray = [f for f in frames if f.get("stray")]
    report.check(not stray, "no data outside frames on the order port")
    frames = [f for f in frames if not f.get("stray")]
    for frame in frames:
        frame["error"] = frame["error"] or bool(frame["faults"])

    landings = window_landings(report, run_dir, case)
    expected = reference(case, frames, landings)
    pushes = getattr(expected, "parity_pushes", None)
    parity_pulses(report, run_dir, pushes)
    fcs_check(report, frames)
    tshark_check(report, run_dir / "orders.pcap", frames)
    covers = set()
    compare_orders(report, expected.orders, frames, covers)
    compare_events(report, expected.events, read_events(run_dir / "events.txt"), case)
    stop_bound(report, run_dir, case, frames, landings, getattr(expected, "start_log", []))
    answer_bounds(report, run_dir, case)
    port_kill_bound(report, run_dir, case, frames, landings)
    stop_meetings(report, case, landings, pushes)
    for note in expected.model_notes:
        print(f"NOTE {note}")

    # Cover points: those the checks above reached, and the case's own once everything passed
    if report.failures == 0:
        covers.update(case.config.get("covers", []))
        if any(e.code == engine.CODE["UNVERIFIED_SEND"] for e in expected.events):
            covers.add("fcs_bad_after_fcs")
        if expected.dropped_by_verdict:
            covers.add("fcs_bad_before_start")
    (run_dir / "cover.txt").write_text("".join(f"{name}\n" for name in sorted(covers)))

    print(f"{report.passes} passed, {report.failures} failed")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
