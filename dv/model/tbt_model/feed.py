"""The firm's feed datagrams as the testbench builds them."""

import struct
from dataclasses import dataclass, field

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

# Datagram header
HEADER_BYTES = 16
SEQ_OFFSET = 4
SEQ_WIDTH = 4
COUNT_OFFSET = 2

# Message templates
TYPE_ONE_SIDED = 0x01
TYPE_TWO_SIDED = 0x02
TYPE_UNKNOWN = 0x7F
MSG_BYTES = 24


@dataclass(frozen=True)
class Field:
    offset: int
    width: int
    big_endian: bool = True

    @property
    def end(self):
        return self.offset + self.width - 1

    def pack(self, value):
        order = "big" if self.big_endian else "little"
        return (value & ((1 << (8 * self.width)) - 1)).to_bytes(self.width, order)

    def unpack(self, data, base=0):
        order = "big" if self.big_endian else "little"
        return int.from_bytes(data[base + self.offset:base + self.end + 1], order)


LENGTH_FIELD = Field(0, 2)
TYPE_FIELD = Field(2, 1)


@dataclass(frozen=True)
class Template:
    """Field descriptors of one message type; absent fields are None."""
    msg_type: int
    length: int
    instrument: Field
    side: Field = None
    price: Field = None
    size: Field = None
    bid_price: Field = None
    ask_price: Field = None
    bid_size: Field = None
    ask_size: Field = None

    @property
    def two_sided(self):
        return self.bid_price is not None

    def price_end(self):
        """Message offset of the last byte of the deciding price."""
        if self.two_sided:
            return max(self.bid_price.end, self.ask_price.end)
        return self.price.end


# One-sided quote whose price ends at offset 15, so that the template qualifies for 26 cycles
ONE_SIDED = Template(
    msg_type=TYPE_ONE_SIDED,
    length=MSG_BYTES,
    instrument=Field(4, 2),
    side=Field(3, 1),
    price=Field(12, 4),
    size=Field(8, 4),
)

# Two-sided quote with the bid price ending at 13 and the ask price at 17
TWO_SIDED = Template(
    msg_type=TYPE_TWO_SIDED,
    length=MSG_BYTES,
    instrument=Field(4, 2),
    bid_size=Field(6, 4),
    bid_price=Field(10, 4),
    ask_price=Field(14, 4),
    ask_size=Field(18, 4),
)

# A one-sided layout whose price ends at offset 11, which does not qualify
TYPE_SHORT_PRICE = 0x03
SHORT_PRICE = Template(
    msg_type=TYPE_SHORT_PRICE,
    length=MSG_BYTES,
    instrument=Field(4, 2),
    side=Field(3, 1),
    price=Field(8, 4),
    size=Field(12, 4),
)

TEMPLATES = {t.msg_type: t for t in (ONE_SIDED, TWO_SIDED, SHORT_PRICE)}


@dataclass
class Quote:
    """One message: a one-sided quote (side, price, size) or a two-sided one."""
    instrument: int
    side: int = 0
    price: int = 0
    size: int = 0
    bid_price: int = 0
    ask_price: int = 0
    bid_size: int = 0
    ask_size: int = 0
    two_sided: bool = False
    msg_type: int = None
    length: int = None
    layout: object = None

    def template(self):
        if self.layout is not None:
            return self.layout
        return TWO_SIDED if self.two_sided else ONE_SIDED

    def encode(self):
        tmpl = self.template()
        length = self.length if self.length is not None else tmpl.length
        msg_type = self.msg_type if self.msg_type is not None else tmpl.msg_type
        body = bytearray(max(length, tmpl.length))
        body[0:2] = LENGTH_FIELD.pack(length)
        body[2:3] = TYPE_FIELD.pack(msg_type)
        fields = [(tmpl.instrument, self.instrument)]
        if tmpl.two_sided:
            fields += [(tmpl.bid_price, self.bid_price), (tmpl.ask_price, self.ask_price),
                       (tmpl.bid_size, self.bid_size), (tmpl.ask_size, self.ask_size)]
        else:
            fields += [(tmpl.side, self.side), (tmpl.price, self.price), (tmpl.size, self.size)]
        for spec, value in fields:
            body[spec.offset:spec.end + 1] = spec.pack(value)
        return bytes(body[:length])


@dataclass
class Channel:
    ip_dst: str
    udp_dport: int
    ip_src: str = "10.20.0.1"
    udp_sport: int = 40000
    mac_dst: str = "01:00:5e:01:01:01"
    mac_src: str = "02:00:00:00:0a:01"


@dataclass
class Datagram:
    channel: int
    seq: int
    messages: list = field(default_factory=list)
    send_time: int = 0

    def payload(self):
        body = b"".join(m.encode() for m in self.messages)
        header = struct.pack(">HHIQ", 1, len(self.messages), self.seq & 0xFFFFFFFF,
                             self.send_time)
        return header + body


def build_frame(channel, datagram, vlan=None, ip_options=b""):
    """Ethernet frame without FCS, as scapy lays it out."""
    ether = Ether(dst=channel.mac_dst, src=channel.mac_src)
    if vlan is not None:
        ether = ether / Dot1Q(vlan=vlan)
    packet = ether / IP(src=channel.ip_src, dst=channel.ip_dst, ttl=8,
                        options=ip_options) / UDP(sport=channel.udp_sport,
                                                  dport=channel.udp_dport) / datagram.payload()
    frame = bytes(packet)
    if len(frame) < 60:
        frame = frame + bytes(60 - len(frame))
    return frame


def udp_payload_offset(frame):
    """Byte offset of the UDP payload in an Ethernet frame (no preamble, no FCS)."""
    offset = 12
    ethertype = int.from_bytes(frame[offset:offset + 2], "big")
    offset += 2
    while ethertype in (0x8100, 0x88A8):
        ethertype = int.from_bytes(frame[offset + 2:offset + 4], "big")
        offset += 4
    ihl = frame[offset] & 0x0F
    return offset + 4 * ihl + 8


def parse_payload(payload):
    """Split a datagram payload into (seq, [(message offset, bytes)])."""
    seq = int.from_bytes(payload[SEQ_OFFSET:SEQ_OFFSET + SEQ_WIDTH], "big")
    messages = []
    offset = HEADER_BYTES
    while offset + 3 <= len(payload):
        length = LENGTH_FIELD.unpack(payload, offset)
        messages.append((offset, payload[offset:offset + length]))
        if length < 16:
            break
        offset += length
    return seq, messages
