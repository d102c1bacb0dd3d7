"""Line arbiter and sequence tracker at frame level: which copy is delivered, when, and how."""

from dataclasses import dataclass, field

SEQ_MOD = 1 << 32
HALF = 1 << 31
MERGED_BYTES = 16
NUM_EPOCHS = 4
EPOCH_SLACK = 4
CTX_LIVE_A, CTX_LIVE_B, CTX_BUF = 0, 1, 2
# Cycles from a port word to the arbiter's view of it, and margins around the merged stream
LANDING_DELAY = 2
LIVE_TAIL = 2
REPLAY_START = 5
# A resolved gap walks every descriptor of both lines
GAP_WALK = 32
# Where the model moves a gap status edge at a verdict, a re-sort or a walk rather than at a
# landing, the edge may lie this many cycles either side
GAP_EDGE_SLACK = 40


@dataclass
class Delivery:
    """One frame on the merged stream. `epoch` is its pool id, or None when its verdict was
    known before its first part, and `close_cycle` is the cycle its verdict is shown in."""
    frame: object
    source: str
    good: bool
    open_cycle: int
    close_cycle: int
    timed: bool
    context: int = CTX_BUF
    epoch: int = None
    index: int = 0
    uncertain: bool = False
    epoch_sure: bool = True

    @property
    def open_at_start(self):
        return self.epoch is not None


def first_part_cycle(delivery):
    """Cycle in which the delivery's first part is shown, and whether the model times it. A live
    frame, kept or withdrawn, shows its first part in the cycle after its sof beat. The model
    does not time a replay's first part."""
    frame = delivery.frame
    if delivery.source in ("live", "withdrawn") and getattr(frame, "sof_cycle", None) is not None:
        return frame.sof_cycle + 1, True
    return delivery.open_cycle, False


def assign_epochs(deliveries):
    """Lowest free id of the pool at each delivery's first part, line A's start before line B's
    before the buffer's in one cycle. An id shown in a verdict in cycle V is free again from V+1.
    A frame whose verdict is known before it opens takes none. An id is marked unsure when a frame
    or a release the model does not time comes within EPOCH_SLACK cycles of the choice."""
    ordered = sorted(deliveries, key=lambda d: (d.open_cycle, d.context))
    for index, delivery in enumerate(ordered):
        delivery.index = index
    starts = {id(d): first_part_cycle(d) for d in deliveries}
    free_from = [(0, True)] * NUM_EPOCHS
    by_start = sorted(deliveries, key=lambda d: (starts[id(d)][0], d.context))
    for delivery in by_start:
        shown, timed = starts[id(delivery)]
        if delivery.source == "replay" and delivery.frame.verdict_cycle <= delivery.open_cycle \
                and delivery.good:
            delivery.epoch = None
            continue
        ids = [i for i in range(NUM_EPOCHS) if free_from[i][0] <= shown]
        if not ids:
            raise RuntimeError(f"no free epoch id in cycle {shown}")
        near = [d for d in deliveries if d is not delivery
                and abs(starts[id(d)][0] - shown) <= EPOCH_SLACK
                and not (timed and starts[id(d)][1])]
        delivery.epoch_sure = not near and not any(
            abs(cycle - shown) <= EPOCH_SLACK for cycle, exact in free_from
            if cycle and not (timed and exact))
        delivery.epoch = ids[0]
        exact = timed and delivery.source in ("live", "withdrawn")
        free_from[ids[0]] = (delivery.close_cycle + 1, exact)
    return deliveries


@dataclass
class ChannelState:
    expected: int
    verify: bool = False
    gap_window: int = 0
    in_flight: object = None
    standby: object = None
    held: list = field(default_factory=list)
    gap_since: int = None
    stale: bool = False
    gap: bool = False
    duplicates: int = 0
    gaps: int = 0
    replays: int = 0


def distance(seq, expected):
    return (seq - expected) % SEQ_MOD


class Arbiter:
    def __init__(self, channels):
        self.channels = [ChannelState(expected=c.get("expected", 0), verify=c.get("verify", False),
                                      gap_window=c.get("gap_window", 0)) for c in channels]
        self.deliveries = []
        self.events = []
        self.busy_until = -1
        self.status_changes = []
        self.line_free = [0, 0]
        self.live_starts = {}
        self.gap_spans = {}

    # A winner goes live in its own line's context and never waits. The buffer context carries one
    # stored frame at a time.
    def _deliver(self, frame, cycle, source):
        if source == "live":
            open_cycle = cycle
            close = frame.verdict_cycle
            timed = True
            context = CTX_LIVE_A if frame.line == 0 else CTX_LIVE_B
        else:
            open_cycle = max(cycle, self.busy_until)
            drain = (len(frame.payload) + MERGED_BYTES - 1) // MERGED_BYTES
            close = max(open_cycle + drain + REPLAY_START, frame.verdict_cycle)
            timed = False
            context = CTX_BUF
            self.busy_until = close + LIVE_TAIL
        delivery = Delivery(frame, source, frame.good, open_cycle, close, timed, context)
        self.deliveries.append(delivery)
        return delivery

    def _withdraw(self, frame, cycle):
        """A tentative live frame that is not kept: its id is broadcast bad in `cycle` and its
        later parts carry no byte, so it sends nothing to the extractor."""
        frame.tentative = False
        delivery = Delivery(frame, "withdrawn", False, frame.sof_cycle, cycle, True,
                            CTX_LIVE_A if frame.line == 0 else CTX_LIVE_B)
        self.deliveries.append(delivery)

    def _not_kept(self, frame, cycle):
        """A tentative frame that lands as anything but the winner. One landing in its own
        first cycle never started live."""
        frame.tentative = False
        if frame.sof_cycle != cycle:
            self._withdraw(frame, cycle + 1)
        else:
            self.line_free[frame.line] = cycle

    def _sof(self, channel, state, frame, cycle):
        """Whether a frame starts live is decided at its first payload beat, before its
        sequence field lands. Frames of one channel that start in one cycle on both lines both
        start live, and their landings keep at most one."""
        frame.sof_cycle = cycle
        if not frame.good and frame.verdict_cycle < cycle:
            frame.tentative = False
            return
        carried = any(d.frame.channel == channel and d.source == "replay"
                      and d.open_cycle <= cycle < d.close_cycle for d in self.deliveries)
        frame.tentative = (state.in_flight is None and not carried
                           and self.line_free[frame.line] <= cycle)
        if frame.tentative:
            self.live_starts.setdefault((cycle, channel), []).append(frame)
            landing = frame.seq_cycle + LANDING_DELAY
            self.line_free[frame.line] = max(frame.verdict_cycle, landing + 1)

    def _release_held(self, channel, state, cycle):
        """Re-sort held copies after the expected number moved or its frame failed."""
        state.held = [h for h in state.held if distance(h.seq, state.expected) < HALF]
        copies = [h for h in state.held if h.seq == state.expected]
        if not copies or state.in_flight is not None:
            return
        copies.sort(key=lambda h: h.seq_cycle)
        first = copies[0]
        state.held.remove(first)
        if len(copies) > 1:
            state.standby = copies[1]
            state.held.remove(copies[1])
        state.in_flight = first
        state.replays += 1
        self.events.append(("REPLAY", cycle, channel, first))
        self._close_known(channel, state, first, self._deliver(first, cycle, "replay"), cycle)

    def _close_known(self, channel, state, frame, delivery, cycle):
        """A replay whose verdict is already known closes after its last part. The frame-level
        model closes it at once."""
        if frame.verdict_cycle <= cycle:
            self._verdict(channel, state, frame, cycle)

    def _verdict(self, channel, state, frame, cycle):
        if getattr(frame, "tentative", False):
            self._withdraw(frame, cycle)
        if not frame.good and not getattr(frame, "bad_reported", False):
            frame.bad_reported = True
            frame.landed_before_verdict = getattr(frame, "landed", False)
            self.events.append(("FRAME_BAD", cycle, channel, frame))
        if frame is state.in_flight:
            state.in_flight = None
            if frame.good:
                state.expected = (state.expected + 1) % SEQ_MOD
                state.standby = None
                state.gap_since = None
                self._release_held(channel, state, cycle)
            else:
                standby = state.standby
                state.standby = None
                if standby is not None:
                    state.in_flight = standby
                    state.replays += 1
                    self.events.append(("REPLAY", cycle, channel, standby))
                    self._close_known(channel, state, standby,
                                      self._deliver(standby, cycle, "replay"), cycle)
                else:
                    self._release_held(channel, state, cycle)
        elif frame is state.standby:
            if not frame.good:
                state.standby = None
        elif frame in state.held and not frame.good:
            state.held.remove(frame)

    def _seq_landed(self, channel, state, frame, cycle):
        if self.known_bad(frame, cycle):
            return
        frame.landed = True
        d = distance(frame.seq, state.expected)
        winner = d == 0 and state.in_flight is None
        if getattr(frame, "tentative", False):
            frame.tentative = False
            if winner:
                state.in_flight = frame
                state.gap_since = None
                self._deliver(frame, cycle, "live")
                self._landed_in_flight(channel, frame, cycle)
                return
            self._not_kept(frame, cycle)
        if state.in_flight is not None and frame.seq == state.in_flight.seq:
            if state.standby is None and frame.line != state.in_flight.line:
                state.standby = frame
            else:
                state.duplicates += 1
        elif winner:
            # A winner that did not start live at its first beat is stored and replayed
            state.in_flight = frame
            state.gap_since = None
            state.replays += 1
            self.events.append(("REPLAY", cycle, channel, frame))
            self._deliver(frame, cycle, "replay")
            self._landed_in_flight(channel, frame, cycle)
        elif d >= HALF or d == 0:
            state.duplicates += 1
        else:
            state.held.append(frame)
            if state.gap_since is None and state.in_flight is None:
                state.gap_since = cycle

    @staticmethod
    def known_bad(frame, cycle):
        """A frame without a sequence number never lands, and one whose bad verdict came first
        is dropped at its landing."""
        if getattr(frame, "no_seq", False):
            return True
        if not frame.good and frame.verdict_cycle <= cycle:
            frame.tentative = False
            return True
        return False

    def _landed_in_flight(self, channel, frame, cycle):
        """A landing that puts a frame in flight keeps a frame of the channel whose first beat
        is in the same cycle from starting live."""
        for other in self.live_starts.get((cycle, channel), []):
            if other is not frame and getattr(other, "tentative", False) \
                    and other.seq_cycle + LANDING_DELAY != cycle:
                other.tentative = False
                self.line_free[other.line] = cycle
        self.live_starts[(cycle, channel)] = []

    def run(self, frames):
        """frames: matched RxFrames of both lines. Events are taken in cycle order."""
        timeline = []
        for frame in frames:
            timeline.append((frame.first_payload_cycle + LANDING_DELAY, -1, frame.line, "sof",
                             frame))
            timeline.append((frame.seq_cycle + LANDING_DELAY, 1, frame.line, "seq", frame))
            timeline.append((frame.verdict_cycle, 0, frame.line, "verdict", frame))
        timeline.sort(key=lambda item: item[:3])
        for cycle, _, _, kind, frame in timeline:
            self._expire_gaps(cycle)
            state = self.channels[frame.channel]
            if kind == "sof":
                self._sof(frame.channel, state, frame, cycle)
            elif kind == "seq":
                self._seq_landed(frame.channel, state, frame, cycle)
            else:
                self._verdict(frame.channel, state, frame, cycle)
            self.note_gaps(cycle, kind == "seq")
        self._expire_gaps(None)
        self.note_gaps(None, False)
        return assign_epochs(self.deliveries)

    def note_gaps(self, cycle, exact):
        """Gap status spans per channel, as [first, last, first slack, last slack] in the cycles
        the status shows. The status follows the held frames of the cycle before, so a frame held
        at its landing in cycle L shows the gap from L+1, and a winner landing in cycle L clears
        it from L+1. Edges moved by anything but a landing carry GAP_EDGE_SLACK."""
        slack = 0 if exact else GAP_EDGE_SLACK
        for channel, state in enumerate(self.channels):
            running = cycle is not None and state.in_flight is None and bool(state.held)
            spans = self.gap_spans.setdefault(channel, [])
            if running and not (spans and spans[-1][1] is None):
                spans.append([cycle + 1, None, slack, 0])
            elif not running and spans and spans[-1][1] is None:
                if cycle is None:
                    spans[-1][1] = 1 << 62
                    continue
                spans[-1][1] = cycle
                spans[-1][3] = slack
                if spans[-1][1] < spans[-1][0]:
                    spans.pop()

    def gap_shown(self, channel, cycle):
        return any(first <= cycle <= last for first, last, _, _ in self.gap_spans.get(channel, []))

    def _expire_gaps(self, cycle):
        """Gaps whose window has run out by `cycle` (all of them when None) are resolved."""
        for channel, state in enumerate(self.channels):
            if state.gap_since is None or state.gap_window == 0:
                continue
            at = state.gap_since + state.gap_window
            if cycle is not None and cycle < at:
                continue
            state.gap_since = None
            if not state.held or state.in_flight is not None:
                continue
            state.gaps += 1
            state.stale = True
            before = state.expected
            state.expected = min(state.held, key=lambda h: distance(h.seq, state.expected)).seq
            self.events.append(("GAP", at, channel, (before, state.expected)))
            self.status_changes.append((at, channel, "stale"))
            self._release_held(channel, state, at + GAP_WALK)
