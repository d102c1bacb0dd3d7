"""Classic pcap files with nanosecond stamps, as the feed and order captures use them."""

import struct

MAGIC_NS = 0xA1B23C4D
MAGIC_US = 0xA1B2C3D4
LINKTYPE_ETHERNET = 1


def write_pcap(path, records):
    """records: iterable of (time in ns, frame bytes)."""
    with open(path, "wb") as out:
        out.write(struct.pack("<IHHiIII", MAGIC_NS, 2, 4, 0, 0, 65535, LINKTYPE_ETHERNET))
        for stamp, frame in records:
            out.write(struct.pack("<IIII", stamp // 1_000_000_000, stamp % 1_000_000_000,
                                  len(frame), len(frame)))
            out.write(frame)


def read_pcap(path):
    """Returns [(time in ns, frame bytes)]."""
    with open(path, "rb") as source:
        data = source.read()
    magic = struct.unpack("<I", data[:4])[0]
    if magic in (MAGIC_NS, MAGIC_US):
        endian = "<"
    else:
        endian = ">"
        magic = struct.unpack(">I", data[:4])[0]
    scale = 1 if magic == MAGIC_NS else 1000
    records = []
    offset = 24
    while offset + 16 <= len(data):
        seconds, fraction, captured, _ = struct.unpack(endian + "IIII", data[offset:offset + 16])
        offset += 16
        records.append((seconds * 1_000_000_000 + fraction * scale,
                        data[offset:offset + captured]))
        offset += captured
    return records
