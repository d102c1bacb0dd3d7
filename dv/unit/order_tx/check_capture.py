#!/usr/bin/env python3
"""Checks the frames captured on the order port against the reference model, zlib and tshark."""

import argparse
import pathlib
import shutil
import struct
import subprocess
import sys
import zlib

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from order_model import (  # noqa: E402
    BODY_BYTES,
    OFS_TCP_CSUM,
    Session,
    host_frame_patched,
    order_frame,
    tcp_checksum_ok,
    tcp_payload,
)

PCAP_ETHERNET = 1


def read_memh(path):
    values = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        values.extend(int(token, 16) for token in line.split())
    return values


def bytes_of(words, count):
    return b"".join(struct.pack("<I", word) for word in words)[:count]


def load_cases(folder):
    folder = pathlib.Path(folder)
    sessions = []
    flat = read_memh(folder / "sessions.memh")
    for index in range(len(flat) // 18):
        words = flat[18 * index:18 * index + 18]
        header = bytes_of(words[:14], 54)
        side_word, fields_word = words[14], words[15]
        sessions.append(Session(
            index=index, mac_dst=header[0:6], mac_src=header[6:12], ip_src=header[26:30],
            ip_dst=header[30:34], sport=struct.unpack(">H", header[34:36])[0],
            dport=struct.unpack(">H", header[36:38])[0],
            ack=struct.unpack(">I", header[42:46])[0], window=struct.unpack(">H", header[48:50])[0],
            snd_nxt=words[16], ip_id=words[17] & 0xFFFF, buy_code=(side_word >> 8) & 0xFF,
            sell_code=(side_word >> 16) & 0xFF, side=side_word & 0x3F, price=fields_word & 0x3F,
            size=(fields_word >> 8) & 0x3F, order_id=(fields_word >> 16) & 0x3F,
            little_endian=bool((fields_word >> 24) & 1)))
    flat = read_memh(folder / "bodies.memh")
    bodies = [(flat[17 * i], bytes_of(flat[17 * i + 1:17 * i + 17], BODY_BYTES))
              for i in range(len(flat) // 17)]
    beats = read_memh(folder / "host_frames.memh")
    hosts = []
    position = 0
    while beats[position]:
        head = beats[position]
        length = head & 0xFFFF
        count = (length + 7) // 8
        data = b"".join(struct.pack("<Q", beat) for beat in beats[position + 1:position + 1 + count])
        hosts.append(((head >> 48) & 3, bool((head >> 50) & 1), data[:length]))
        position += 1 + count
    config = read_memh(folder / "config.memh")
    return sessions, bodies, hosts, config[1]


class Checker:
    def __init__(self, cases):
        self.sessions, self.bodies, self.hosts, self.first_order_id = cases
        self.failures = 0
        self.reset_state()

    def reset_state(self):
        self.snd = [session.snd_nxt for session in self.sessions]
        self.ip_id = [session.ip_id for session in self.sessions]
        self.order_id = self.first_order_id
        self.first_seq = list(self.snd)

    def fail(self, message):
        self.failures += 1
        print(f"FAIL {message}")

    def body(self, instrument, version):
        matches = [body for number, body in self.bodies if number == instrument]
        return matches[version] if version < len(matches) else None

    def take_order_id(self, session):
        order_id, ip_id = self.order_id, self.ip_id[session]
        self.order_id = (self.order_id + 1) & 0xFFFFFFFF
        self.ip_id[session] = (self.ip_id[session] + 1) & 0xFFFF
        return order_id, ip_id

    def expected_orders(self, item):
        session = self.sessions[item["session"]]
        order_id, ip_id = self.take_order_id(session.index)
        frames = []
        for version in item["versions"]:
            body = self.body(item["instrument"], version)
            frames.append(order_frame(session, body, item["qty"], item["price"], order_id,
                                      self.snd[session.index], ip_id))
        return frames

    def run_segment(self, frames, expect, good_frames):
        orders = [item for item in expect if item["kind"] == "order"]
        hosts = [item for item in expect if item["kind"] == "host"]
        for number, (status, data) in enumerate(frames):
            while orders and orders[0]["outcome"] in ("cancelled", "dropped"):
                item = orders.pop(0)
                if item["outcome"] == "cancelled":
                    self.take_order_id(item["session"])
            while hosts and hosts[0]["outcome"] == "dropped":
                hosts.pop(0)
            if status == "good":
                if len(data) < 64 or zlib.crc32(data[:-4]) & 0xFFFFFFFF != struct.unpack("<I", data[-4:])[0]:
                    self.fail(f"frame {number}: bad FCS")
                    continue
                frame = data[:-4]
                if orders and orders[0]["outcome"] == "sent":
                    saved = (self.order_id, list(self.ip_id))
                    candidates = self.expected_orders(orders[0])
                    if frame in candidates:
                        item = orders.pop(0)
                        self.snd[item["session"]] = (self.snd[item["session"]] + BODY_BYTES) & 0xFFFFFFFF
                        good_frames.append((frame, True))
                        continue
                    self.order_id, self.ip_id = saved[0], saved[1]
                if hosts and hosts[0]["outcome"] == "sent":
                    session, patch, original = self.hosts[hosts[0]["index"]]
                    expected = host_frame_patched(original, self.snd[session]) if patch else original
                    same = (len(frame) == len(expected) and frame[:OFS_TCP_CSUM] == expected[:OFS_TCP_CSUM]
                            and frame[OFS_TCP_CSUM + 2:] == expected[OFS_TCP_CSUM + 2:])
                    if same and tcp_checksum_ok(frame):
                        hosts.pop(0)
                        if patch:
                            self.snd[session] = (self.snd[session] + tcp_payload(frame)) & 0xFFFFFFFF
                        good_frames.append((frame, patch))
                        continue
                self.fail(f"frame {number}: matches neither the next order nor the next host frame")
                return
            else:
                if hosts and hosts[0]["outcome"] == "aborted" and not (orders and orders[0]["outcome"] == "aborted"):
                    session, patch, original = self.hosts[hosts.pop(0)["index"]]
                    expected = host_frame_patched(original, self.snd[session]) if patch else original
                    if not expected.startswith(data[:min(len(data) - 4, 38)]):
                        self.fail(f"frame {number}: aborted host frame differs from the stored frame")
                    continue
                if not orders or orders[0]["outcome"] != "aborted":
                    self.fail(f"frame {number}: aborted frame where none was expected")
                    return
                candidates = self.expected_orders(orders.pop(0))
                # The abort word brings four bytes of its own; a late abort also follows part of the FCS
                prefix = data[:-4]
                if not any(candidate[:len(prefix)] == prefix[:len(candidate)] for candidate in candidates):
                    self.fail(f"frame {number}: aborted frame differs from the order before the abort")
        for item in orders:
            if item["outcome"] == "cancelled":
                self.take_order_id(item["session"])
            elif item["outcome"] != "dropped":
                self.fail(f"order {item} never seen on the port")
        for item in hosts:
            if item["outcome"] != "dropped":
                self.fail(f"host frame {item['index']} never seen on the port")


def read_capture(path):
    segments = [[]]
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "reset":
            segments.append([])
        else:
            segments[-1].append((fields[0], bytes.fromhex(fields[1]) if len(fields) > 1 else b""))
    return segments


def read_expect(path):
    segments = [[]]
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "reset":
            segments.append([])
        elif fields[0] == "order":
            segments[-1].append(dict(kind="order", session=int(fields[1]), instrument=int(fields[2]),
                                     qty=int(fields[3]), price=int(fields[4]), outcome=fields[5],
                                     versions=[int(v) for v in fields[6].split(",")]))
        elif fields[0] == "host":
            segments[-1].append(dict(kind="host", index=int(fields[1]), outcome=fields[2]))
    return segments


def write_pcap(path, frames):
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, PCAP_ETHERNET))
        for number, frame in enumerate(frames):
            out.write(struct.pack("<IIII", number, 0, len(frame), len(frame)))
            out.write(frame)


def tshark_check(checker, pcap, frames, first_seqs):
    if shutil.which("tshark") is None:
        checker.fail("tshark is not installed")
        return
    command = ["tshark", "-r", str(pcap), "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
               "-o", "tcp.analyze_sequence_numbers:FALSE", "-T", "fields", "-E", "separator=,",
               "-e", "frame.number", "-e", "ip.checksum.status", "-e", "tcp.checksum.status",
               "-e", "tcp.srcport", "-e", "tcp.seq_raw", "-e", "tcp.len"]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        checker.fail(f"tshark exit {result.returncode}: {result.stderr.strip()}")
        return
    rows = [line.split(",") for line in result.stdout.splitlines() if line.strip()]
    if len(rows) != len(frames):
        checker.fail(f"tshark read {len(rows)} frames of {len(frames)}")
        return
    next_seq = {}
    for row, (_, in_space) in zip(rows, frames):
        number, ip_status, tcp_status, port, seq, length = row
        if ip_status != "1" or tcp_status != "1":
            checker.fail(f"tshark frame {number}: checksum status ip {ip_status} tcp {tcp_status}")
        if not in_space:
            continue
        port, seq, length = int(port), int(seq), int(length)
        if port in next_seq and next_seq[port] != seq:
            checker.fail(f"tshark frame {number}: sequence {seq:#x}, expected {next_seq[port]:#x}")
        if port not in next_seq and port in first_seqs and first_seqs[port] != seq:
            checker.fail(f"tshark frame {number}: first sequence {seq:#x}, expected {first_seqs[port]:#x}")
        next_seq[port] = (seq + length) & 0xFFFFFFFF
    print(f"tshark checked {len(rows)} frames")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--capture", required=True)
    parser.add_argument("--expect", required=True)
    parser.add_argument("--pcap", required=True)
    args = parser.parse_args()

    checker = Checker(load_cases(args.cases))
    captured = read_capture(args.capture)
    expected = read_expect(args.expect)
    if len(captured) != len(expected):
        checker.fail(f"{len(captured)} reset segments captured, {len(expected)} expected")
        return 1
    total = 0
    for number, (frames, expect) in enumerate(zip(captured, expected)):
        good = []
        checker.run_segment(frames, expect, good)
        pcap = pathlib.Path(f"{args.pcap}.{number}.pcap")
        write_pcap(pcap, [frame for frame, _ in good])
        first = {session.sport: checker.first_seq[session.index] for session in checker.sessions}
        if good:
            tshark_check(checker, pcap, good, first)
        total += len(frames)
        checker.reset_state()
    if checker.failures:
        return 1
    print(f"capture check passed: {total} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
