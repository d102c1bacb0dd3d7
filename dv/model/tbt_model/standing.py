"""The order builder's table of standing orders, and the orders it keeps by pair once full."""

from .engine import ModelError

ENTRIES = 16
# A halted entry is free again once its halt has left, one halt a cycle after the verdict
HALT_REACH = 24
# Release cycles within this many cycles of a new order's FCS end make its placement unsure
EDGE = 2


class StandingTable:
    def __init__(self):
        self.entries = []

    def place(self, fcs_cycle, release, what):
        """Entry taken by an order that stands from `fcs_cycle`, or None when all 16 were taken
        at the start of that cycle, so the order is kept by pair. `release` is the first and last
        cycle from which the entry may be free again. Entries go lowest free first."""
        taken, unsure = set(), set()
        for index, placed, (first, last) in self.entries:
            if placed >= fcs_cycle or last < fcs_cycle - EDGE:
                continue
            if first > fcs_cycle + EDGE:
                taken.add(index)
            else:
                unsure.add(index)
        if len(taken) < ENTRIES <= len(taken) + len(unsure):
            raise ModelError(f"{what}: standing entries {sorted(unsure)} are freed near its FCS "
                             f"end in {fcs_cycle}, with the table nearly full")
        if len(taken) >= ENTRIES:
            return None
        free = set(range(ENTRIES)) - taken
        index = min(free - unsure or free)
        self.entries.append((index, fcs_cycle, release))
        return index

    def free_at(self, cycle):
        """Entries free at the start of `cycle`, for a case's near-full check."""
        return ENTRIES - sum(1 for _, placed, (first, _) in self.entries
                             if placed < cycle < first)
