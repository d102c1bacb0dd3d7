"""Order frames: session header, patched body, checksums and FCS."""

import struct

from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether

from . import xgmii

HEADER_BYTES = 54
BODY_BYTES = 64
TCP_FLAGS = "PA"


def session_header(session):
    """The 54 stored header bytes of a session, with zero checksums, sequence and IPv4 ID."""
    packet = Ether(dst=session["mac_dst"], src=session["mac_src"]) / IP(
        src=session["ip_src"], dst=session["ip_dst"], ttl=64, id=0, flags="DF",
        len=20 + 20 + BODY_BYTES, chksum=0) / TCP(
        sport=session["tcp_sport"], dport=session["tcp_dport"], seq=0, ack=session.get("ack", 0),
        flags=TCP_FLAGS, window=session.get("window", 65535), chksum=0)
    data = bytes(packet)
    assert len(data) == HEADER_BYTES
    return data


def patch_body(body, patch, side, price, qty, order_id):
    """OR side code, price, size and order ID into the stored body at the descriptor's offsets."""
    out = bytearray(body)
    out[patch["side_offset"]] |= patch["buy_code"] if side == 0 else patch["sell_code"]
    order = "little" if patch.get("little_endian") else "big"
    for offset, value in ((patch["price_offset"], price), (patch["size_offset"], qty),
                          (patch["id_offset"], order_id)):
        for index, byte in enumerate((value & 0xFFFFFFFF).to_bytes(4, order)):
            out[offset + index] |= byte
    return bytes(out)


def order_frame(session, body, ip_id, snd_nxt, side, price, qty, order_id):
    """Ethernet frame without FCS: stored header, patched fields, checksums from scratch."""
    payload = patch_body(body, session["patch"], side, price, qty, order_id)
    packet = Ether(dst=session["mac_dst"], src=session["mac_src"]) / IP(
        src=session["ip_src"], dst=session["ip_dst"], ttl=64, id=ip_id, flags="DF") / TCP(
        sport=session["tcp_sport"], dport=session["tcp_dport"], seq=snd_nxt,
        ack=session.get("ack", 0), flags=TCP_FLAGS, window=session.get("window", 65535)) / payload
    frame = bytes(packet)
    stored = session_header(session)
    patched = set(range(16, 20)) | {24, 25} | set(range(38, 42)) | {50, 51}
    assert all(frame[i] == stored[i] for i in range(HEADER_BYTES) if i not in patched)
    return frame


def with_fcs(frame):
    return frame + xgmii.fcs(frame)


def frame_words(frame_bytes_with_fcs):
    """Number of XGMII words of a frame that starts in lane 0, /T/ word included."""
    lanes = xgmii.PREAMBLE_BYTES + len(frame_bytes_with_fcs) + 1
    return (lanes + 7) // 8


def fcs_word(frame_bytes_with_fcs):
    """Word index, from the /S/ word, that holds the last FCS byte."""
    return (xgmii.PREAMBLE_BYTES + len(frame_bytes_with_fcs) - 1) // 8


def tcp_payload_offset():
    return HEADER_BYTES


def ones_sum(data):
    if len(data) % 2:
        data += b"\0"
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def tcp_payload_length(frame):
    ihl = (frame[14] & 0x0F) * 4
    total = int.from_bytes(frame[16:18], "big")
    data_offset = (frame[14 + ihl + 12] >> 4) * 4
    return total - ihl - data_offset


def patch_host_frame(frame, snd_nxt):
    """A host frame with its TCP sequence number set to snd_nxt and the checksum redone."""
    packet = Ether(frame)
    packet[TCP].seq = snd_nxt
    del packet[TCP].chksum
    return bytes(packet)
