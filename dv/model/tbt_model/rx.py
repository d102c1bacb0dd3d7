"""Receive MAC: what each feed frame looks like to the arbiter."""

from dataclasses import dataclass, field

from . import feed, xgmii

MIN_FRAME = 64
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_VLAN = 0x8100
PROTO_UDP = 17


@dataclass
class RxFrame:
    transfer: xgmii.Transfer
    ignored: bool = False
    ignore_reason: str = ""
    channel: int = -1
    seq: int = 0
    good: bool = True
    reasons: list = field(default_factory=list)
    payload: bytes = b""
    payload_offset: int = 0
    seq_cycle: int = 0
    first_payload_cycle: int = 0
    fcs_cycle: int = 0

    @property
    def line(self):
        return self.transfer.line

    @property
    def verdict_cycle(self):
        """One cycle after the word holding /T/: F+1, or F+2 when /T/ opens a new word."""
        return self.transfer.end_cycle() + 1

    def payload_byte_cycle(self, index):
        return self.transfer.byte_cycle(self.payload_offset + index)


def ip_checksum_ok(header):
    total = 0
    for i in range(0, len(header), 2):
        total += int.from_bytes(header[i:i + 2], "big")
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


def receive(transfer, channels, seq_field, max_frame):
    """Classify one frame: ignored (not arbitrated) or matched with its verdict."""
    frame = RxFrame(transfer)
    frame.fcs_cycle = transfer.fcs_cycle()
    # Headers are read from the wire, where a frame cut short may end inside them
    wire = transfer.wire_bytes()
    data = wire
    if transfer.lane not in (0, 4):
        frame.ignored = True
        frame.ignore_reason = "start lane"
        return frame

    # Header walk
    offset = 12
    ethertype = int.from_bytes(data[offset:offset + 2], "big")
    offset += 2
    if ethertype == ETHERTYPE_VLAN:
        ethertype = int.from_bytes(data[offset + 2:offset + 4], "big")
        offset += 4
    if ethertype != ETHERTYPE_IPV4 or len(data) < offset + 20:
        frame.ignored = True
        frame.ignore_reason = "not IPv4"
        return frame
    version = data[offset] >> 4
    ihl = data[offset] & 0x0F
    ip_header = data[offset:offset + 4 * ihl]
    ip_total = int.from_bytes(data[offset + 2:offset + 4], "big")
    protocol = data[offset + 9]
    ip_dst = ".".join(str(b) for b in data[offset + 16:offset + 20])
    udp = offset + 4 * ihl
    udp_dport = int.from_bytes(data[udp + 2:udp + 4], "big")
    udp_length = int.from_bytes(data[udp + 4:udp + 6], "big")
    match = [i for i, c in enumerate(channels)
             if c.get("valid", True) and c["ip_dst"] == ip_dst and c["udp_dport"] == udp_dport]
    if protocol != PROTO_UDP or not match:
        frame.ignored = True
        frame.ignore_reason = "no channel"
        return frame
    frame.channel = match[0]
    frame.payload_offset = udp + 8
    frame.payload = transfer.frame[udp + 8:udp + udp_length] if udp_length >= 8 else b""

    # A frame cut short before its predicted end is judged at its end word, and every byte past
    # the payload offset, its FCS bytes included, counts as payload
    predicted = max(MIN_FRAME, offset + ip_total + 4)
    frame.cut = len(wire) < predicted
    if frame.cut:
        frame.payload = data[udp + 8:]

    # Verdict reasons
    if not xgmii.fcs_ok(wire):
        frame.reasons.append("fcs")
    if transfer.error_byte >= 0:
        frame.reasons.append("xgmii_error")
    if version != 4 or ihl < 5:
        frame.reasons.append("ip_header")
    elif not ip_checksum_ok(ip_header):
        frame.reasons.append("ip_checksum")
    if udp_length < 8 or udp_length != ip_total - 4 * ihl or (
            not frame.cut and udp + udp_length > len(data)):
        frame.reasons.append("udp_length")
    offset_field, width, big_endian = seq_field
    if len(wire) < MIN_FRAME or (frame.cut and len(wire) < udp + 8 + offset_field + width + 4):
        frame.reasons.append("runt")
    if len(wire) > max_frame:
        frame.reasons.append("oversize")
    if frame.cut:
        frame.reasons.append("truncated")
    frame.good = not frame.reasons

    raw = frame.payload[offset_field:offset_field + width]
    frame.seq = int.from_bytes(raw, "big" if big_endian else "little")
    frame.seq_cycle = frame.payload_byte_cycle(offset_field + width - 1)
    frame.first_payload_cycle = frame.payload_byte_cycle(0)
    if frame.cut and len(raw) < width:
        frame.no_seq = True
        frame.seq = 0
    if frame.cut and not frame.payload:
        # The only beat is the end word, which holds no payload byte
        frame.first_payload_cycle = transfer.end_cycle()
    return frame


def datagram_seq(payload):
    return int.from_bytes(payload[feed.SEQ_OFFSET:feed.SEQ_OFFSET + feed.SEQ_WIDTH], "big")


REASON_BITS = ["truncated", "oversize", "runt", "udp_length", "ip_header", "ip_checksum",
               "xgmii_error", "fcs"]


def reason_bits(reasons):
    """The MAC's reason record as a byte: fcs in bit 7 down to truncated in bit 0."""
    return sum(1 << REASON_BITS.index(r) for r in reasons)
