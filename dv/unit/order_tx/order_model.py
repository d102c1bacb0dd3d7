"""Reference model of the order port's frames, written from the order builder's interface section."""

import dataclasses
import struct

BODY_BYTES = 64
HOST_BEAT_BYTES = 8
ORDER_TCP_LEN = 20 + BODY_BYTES
OFS_IP_CSUM = 24
OFS_TCP_SEQ = 38
OFS_TCP_CSUM = 50


@dataclasses.dataclass
class Session:
    index: int
    mac_dst: bytes
    mac_src: bytes
    ip_src: bytes
    ip_dst: bytes
    sport: int
    dport: int
    ack: int
    window: int
    snd_nxt: int
    ip_id: int
    buy_code: int
    sell_code: int
    side: int
    price: int
    size: int
    order_id: int
    little_endian: bool

    def patch_positions(self):
        positions = {self.side}
        for start in (self.price, self.size, self.order_id):
            positions |= set(range(start, start + 4))
        return positions

    def patch_side_word(self):
        return self.side | (self.buy_code << 8) | (self.sell_code << 16)

    def patch_fields_word(self):
        return self.price | (self.size << 8) | (self.order_id << 16) | (int(self.little_endian) << 24)


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for offset in range(0, len(data), 2):
        total += (data[offset] << 8) | data[offset + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data):
    return ~ones_sum(data) & 0xFFFF


def build_header(session, total_len=0, ip_id=0, seq=0):
    """Ethernet, IPv4 and TCP header with the patched fields given (zero by default)."""
    ethernet = session.mac_dst + session.mac_src + b"\x08\x00"
    ip = struct.pack(">BBHHHBBH4s4s", 0x45, 0, total_len, ip_id, 0x4000, 64, 6, 0,
                     session.ip_src, session.ip_dst)
    tcp = struct.pack(">HHIIBBHHH", session.sport, session.dport, seq, session.ack, 0x50, 0x18,
                      session.window, 0, 0)
    return ethernet + ip + tcp


def fill_checksums(frame):
    """Computes the IPv4 and TCP checksums of an untagged frame in place."""
    frame = bytearray(frame)
    ihl = (frame[14] & 0x0F) * 4
    frame[OFS_IP_CSUM:OFS_IP_CSUM + 2] = b"\0\0"
    frame[OFS_IP_CSUM:OFS_IP_CSUM + 2] = struct.pack(">H", checksum(bytes(frame[14:14 + ihl])))
    total_len = struct.unpack(">H", frame[16:18])[0]
    segment = bytearray(frame[14 + ihl:14 + total_len])
    segment[16:18] = b"\0\0"
    pseudo = bytes(frame[26:34]) + struct.pack(">BBH", 0, 6, len(segment))
    value = checksum(pseudo + bytes(segment))
    frame[14 + ihl + 16:14 + ihl + 18] = struct.pack(">H", value)
    return bytes(frame)


def tcp_checksum_ok(frame):
    total_len = struct.unpack(">H", frame[16:18])[0]
    segment = frame[34:14 + total_len]
    pseudo = frame[26:34] + struct.pack(">BBH", 0, 6, len(segment))
    return ones_sum(pseudo + segment) == 0xFFFF


def order_frame(session, body, qty, price, order_id, seq, ip_id):
    """Order frame from the destination address to the end of the body, without FCS."""
    body = bytearray(body)
    size = abs(qty) & 0xFFFFFFFF
    order = "<" if session.little_endian else ">"
    body[session.side] |= session.sell_code if qty < 0 else session.buy_code
    for start, value in ((session.price, price), (session.size, size), (session.order_id, order_id)):
        for index, byte in enumerate(struct.pack(order + "I", value & 0xFFFFFFFF)):
            body[start + index] |= byte
    header = build_header(session, 20 + ORDER_TCP_LEN, ip_id & 0xFFFF, seq & 0xFFFFFFFF)
    return fill_checksums(header + bytes(body))


def host_frame_bytes(session, payload_len, rng):
    """A host TCP frame of the session with its own sequence number and good checksums."""
    header = bytearray(build_header(session, 40 + payload_len, rng.getrandbits(16),
                                    rng.getrandbits(32)))
    payload = bytes(rng.getrandbits(8) for _ in range(payload_len))
    return fill_checksums(bytes(header) + payload)


def host_frame_patched(frame, seq):
    frame = bytearray(frame)
    frame[OFS_TCP_SEQ:OFS_TCP_SEQ + 4] = struct.pack(">I", seq & 0xFFFFFFFF)
    return fill_checksums(bytes(frame))


def tcp_payload(frame):
    total_len = struct.unpack(">H", frame[16:18])[0]
    return total_len - 20 - (frame[46] >> 4) * 4

