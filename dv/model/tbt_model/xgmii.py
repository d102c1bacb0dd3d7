"""XGMII word layout of Ethernet frames, shared by the stimulus writer and the model."""

import zlib
from dataclasses import dataclass

IDLE = 0x07
START = 0xFB
TERM = 0xFD
ERROR = 0xFE
PREAMBLE = bytes([0x55] * 6 + [0xD5])
PREAMBLE_BYTES = 8
CYCLE_NS = 2.56


def fcs(frame):
    return zlib.crc32(frame).to_bytes(4, "little")


def fcs_ok(frame_with_fcs):
    return fcs(frame_with_fcs[:-4]) == frame_with_fcs[-4:]


@dataclass
class Transfer:
    """One frame on a feed line: where it starts and what is done to it."""
    line: int
    cycle: int
    lane: int
    frame: bytes
    error_byte: int = -1
    fcs_flip: bool = False
    tag: str = ""

    def wire_bytes(self):
        data = bytearray(self.frame + fcs(self.frame))
        if self.fcs_flip:
            data[-1] ^= 0x01
        return bytes(data)

    def words(self):
        """[(ctrl, data)] from the word holding /S/ to the word holding /T/."""
        lanes = [(IDLE, 1)] * self.lane + [(START, 1)]
        lanes += [(b, 0) for b in PREAMBLE]
        for index, byte in enumerate(self.wire_bytes()):
            lanes.append((ERROR, 1) if index == self.error_byte else (byte, 0))
        lanes.append((TERM, 1))
        while len(lanes) % 8:
            lanes.append((IDLE, 1))
        words = []
        for base in range(0, len(lanes), 8):
            data = 0
            ctrl = 0
            for lane, (byte, is_ctrl) in enumerate(lanes[base:base + 8]):
                data |= byte << (8 * lane)
                ctrl |= is_ctrl << lane
            words.append((ctrl, data))
        return words

    def byte_cycle(self, index):
        """Cycle in which frame byte `index` (0 = first destination address byte) is on the port."""
        return self.cycle + (self.lane + PREAMBLE_BYTES + index) // 8

    def fcs_cycle(self):
        return self.byte_cycle(len(self.frame) + 3)

    def end_cycle(self):
        return self.cycle + len(self.words()) - 1


def stimulus_lines(transfers):
    """Feed stimulus for the testbench: a header per frame, then its words."""
    lines = []
    previous_end = -1
    for transfer in sorted(transfers, key=lambda t: t.cycle):
        if transfer.cycle <= previous_end:
            raise ValueError(f"frame at cycle {transfer.cycle} overlaps the one before")
        words = transfer.words()
        lines.append(f"F {transfer.cycle} {len(words)}")
        lines.extend(f"{ctrl:02x} {data:016x}" for ctrl, data in words)
        previous_end = transfer.end_cycle()
    return lines


def decode_stream(words):
    """Split captured (cycle, ctrl, data) words into frames.

    Returns a list of dicts: cycle of /S/, lane, bytes after the SFD up to /T/,
    whether a control character other than /T/ sat inside, and protocol faults.
    """
    frames = []
    current = None
    for cycle, ctrl, data in words:
        for lane in range(8):
            byte = (data >> (8 * lane)) & 0xFF
            is_ctrl = (ctrl >> lane) & 1
            if current is None:
                if is_ctrl and byte == START:
                    current = {"cycle": cycle, "lane": lane, "pre": bytearray(),
                               "data": bytearray(), "error": False, "faults": []}
                elif not (is_ctrl and byte in (IDLE, ERROR)):
                    frames.append({"cycle": cycle, "lane": lane, "pre": b"", "data": b"",
                                   "error": True, "faults": [f"stray byte {byte:02x}"],
                                   "stray": True})
                continue
            if len(current["pre"]) < 7:
                if is_ctrl:
                    current["faults"].append("control in preamble")
                    current["error"] = True
                    frames.append(current)
                    current = None
                    continue
                current["pre"].append(byte)
                continue
            if is_ctrl:
                if byte == TERM:
                    frames.append(current)
                    current = None
                elif byte == ERROR:
                    current["error"] = True
                else:
                    current["error"] = True
                    current["faults"].append(f"control {byte:02x} in frame")
                    frames.append(current)
                    current = None
                continue
            current["data"].append(byte)
    if current is not None:
        current["faults"].append("unterminated")
        frames.append(current)
    for frame in frames:
        frame["data"] = bytes(frame["data"])
        if frame.get("stray"):
            continue
        if bytes(frame["pre"]) != PREAMBLE:
            frame["faults"].append("bad preamble or SFD")
        if frame["lane"] != 0:
            frame["faults"].append(f"start in lane {frame['lane']}")
    return frames
