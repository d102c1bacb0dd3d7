"""Register addresses read from the register tables of the interface specification."""

import pathlib
import re
from dataclasses import dataclass

DOC_DIR = pathlib.Path(__file__).resolve().parents[3] / "doc" / "interface"
WINDOW_SHIFT = 16
# Tables of one entry per pair are sized at the default pair count, as the block is tested
NUM_PAIRS = 256

# Host port timing. An access that waits for a free datapath cycle gives up HOST_WAIT_CYCLES
# cycles after its first cycle s on its unit's port (interface specification, Register map), and
# every book request is answered by s + HOST_ANSWER_BOUND, the longest bound of any window (book
# section, Wait limit). The port shows an access from the cycle after its handshake and its
# response in the cycle after the answer (control unit section), so a give-up's response comes
# GIVE_UP_RESPONSE cycles after the handshake in the book and the pair lanes alike.
HOST_WAIT_CYCLES = 256
HOST_ANSWER_BOUND = HOST_WAIT_CYCLES + 10
GIVE_UP_RESPONSE = HOST_WAIT_CYCLES + 2
# Last /S/ word of a new order after the cycle o in which the kill is offered: o + B + 3 with B
# the longest answer bound (risk gate section, Kill switch and heartbeat)
KILL_OFFER_TO_LAST_START = HOST_ANSWER_BOUND + 3


@dataclass(frozen=True)
class Register:
    window: int
    offset: int
    name: str
    access: str
    reset: object
    stride: int = 0
    count: int = 1

    def address(self, index=0):
        if index >= self.count:
            raise IndexError(f"{self.name}[{index}] past its {self.count} entries")
        return (self.window << WINDOW_SHIFT) | (self.offset + index * self.stride)


def _tables(text):
    """Yield (caption, rows) for every list-table; rows are lists of cell strings."""
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        line = lines[i]
        if line.strip().startswith(".. list-table::"):
            caption = line.strip()[len(".. list-table::"):].strip()
            indent = len(line) - len(line.lstrip())
            i += 1
            rows = []
            while i < len(lines):
                current = lines[i]
                if current.strip() and len(current) - len(current.lstrip()) <= indent:
                    break
                stripped = current.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                i += 1
            yield caption, rows
            continue
        i += 1


def _plain(cell):
    return cell.replace("``", "").strip()


def load(doc_dir=DOC_DIR):
    """All registers of every unit section, by name."""
    registers = {}
    for path in sorted(pathlib.Path(doc_dir).glob("*.rst")):
        text = path.read_text()
        for caption, rows in _tables(text):
            if not rows or [c.strip() for c in rows[0][:5]] != [
                    "Offset", "Name", "Access", "Reset", "Description"]:
                continue
            windows = [int(w, 16) for w in re.findall(r"0x([0-9A-Fa-f]+)", caption)]
            if not windows:
                continue
            for row in rows[1:]:
                if len(row) < 5:
                    continue
                offset = int(_plain(row[0]), 16)
                name = _plain(row[1])
                reset_text = _plain(row[3])
                reset = int(reset_text, 16) if reset_text.lower().startswith("0x") else None
                stride = 0
                count = 1
                found = re.search(r"(\d+) entries, stride (0x[0-9A-Fa-f]+)", row[4])
                per_pair = re.search(r"One entry per pair, stride (0x[0-9A-Fa-f]+)", row[4])
                if found:
                    count = int(found.group(1))
                    stride = int(found.group(2), 16)
                elif per_pair:
                    count = NUM_PAIRS
                    stride = int(per_pair.group(1), 16)
                for index, window in enumerate(windows):
                    key = name if len(windows) == 1 else f"{name}@{window:X}"
                    registers[key] = Register(window, offset, name, _plain(row[2]), reset, stride,
                                              count)
                    if index == 0 and len(windows) > 1:
                        registers.setdefault(name, registers[key])
                    # Names that several units use (PARITY_INJECT) are also kept by window
                    registers[f"{name}@{window:X}"] = registers[key]
    return registers
