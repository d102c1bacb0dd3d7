"""Frame counts, arbiter counts and the committed book after a run, as the host reads them back."""

import heapq
from dataclasses import dataclass, field

from . import arb, engine, rx

REPLAY_FRAMES = 16
# Replay buffer pages per line, their size, the most one frame may use, and the cycles before a
# freed frame's pages can be taken again
PAGES = 64
PAGE_BYTES = 256
MAX_FRAME_PAGES = 8
PAGE_REUSE = 2
# Pair lanes sample the channel status this many cycles after a message's cycle 0
STATUS_SAMPLE = 20
# The model does not time a replay that reads its frame while the frame still arrives, so a
# frame of the channel starting this close behind the replay's estimated end may find the
# channel still carried and be stored and replayed instead of going live
REPLAY_UNSURE = 16


@dataclass
class Walk:
    """A gap's walk over the descriptors, as a timeline item."""
    channel: int
    start: int
    line: int = 0


@dataclass
class LineCounts:
    good: int = 0
    bad: int = 0
    reasons: dict = field(default_factory=dict)


class FlowArbiter(arb.Arbiter):
    """The frame-level arbiter, marking winners whose live or replayed path the spec leaves open,
    with each line's descriptor slots and the early gap that a dropped frame may declare."""

    def __init__(self, channels, slots=REPLAY_FRAMES):
        super().__init__(channels)
        self.maybe_replayed = []
        self.slots = slots
        self.overflow = [0, 0]
        self.line_duplicates = [0, 0]
        self.early_gaps = set()
        self.slot_until = []
        self.slot_frames = []
        self.cut_frames = []

    def run(self, frames):
        """As the arbiter's, with each frame's start taking a slot before its sequence field lands,
        and a held frame cut off where its line's buffer has no page left for it."""
        self.timeline = []
        self.order = 0
        self.frames = frames
        self.walking = set()
        for frame in frames:
            self.schedule(frame.first_payload_cycle + arb.LANDING_DELAY, -1, "sof", frame)
            self.schedule(frame.seq_cycle + arb.LANDING_DELAY, 1, "seq", frame)
            self.schedule(frame.verdict_cycle, 0, "verdict", frame)
        while self.timeline or self.gaps_open():
            if not self.timeline:
                # Gaps whose window runs past the traffic, and the replays they send
                self._expire_gaps(None)
                continue
            cycle, _, line, _, kind, frame = heapq.heappop(self.timeline)
            self._expire_gaps(cycle)
            state = self.channels[frame.channel]
            if kind == "walk":
                self._walk_end(frame, cycle)
            elif kind == "sof":
                # A frame that starts live needs a slot only if it has to be held at its landing
                self._sof(frame.channel, state, frame, cycle)
                if not frame.tentative and self.full(line, cycle):
                    frame.dropped = True
                    self.overflow[line] += 1
                    self._early_gap(line, cycle)
            elif getattr(frame, "dropped", False):
                continue
            elif kind == "cut":
                self._cut(state, frame, cycle)
            elif kind == "seq" and getattr(frame, "no_seq", False):
                continue
            elif kind == "seq":
                self._seq_landed(frame.channel, state, frame, cycle)
                if getattr(frame, "buffered", False):
                    self._plan_cut(frame, cycle)
            else:
                self._verdict(frame.channel, state, frame, cycle)
            self.note_gaps(cycle, kind == "seq")
        self._expire_gaps(None)
        self.note_gaps(None, False)
        return arb.assign_epochs(self.deliveries)

    def gaps_open(self):
        return any(state.gap_since is not None and state.gap_window and channel not in self.walking
                   for channel, state in enumerate(self.channels))

    def full(self, line, cycle):
        return self.taken(line, cycle) >= self.slots or self.pages_used(line, cycle) >= PAGES

    def schedule(self, cycle, priority, kind, frame):
        heapq.heappush(self.timeline, (cycle, priority, frame.line, self.order, kind, frame))
        self.order += 1

    # Pages: a held frame takes one more page every 32 payload words as it arrives
    @staticmethod
    def sof(frame):
        return frame.first_payload_cycle + arb.LANDING_DELAY

    @staticmethod
    def pages_needed(frame):
        last = frame.payload_byte_cycle(max(len(frame.payload), 1) - 1)
        words = last - frame.first_payload_cycle + 1
        return min(MAX_FRAME_PAGES, (words * 8 + PAGE_BYTES - 1) // PAGE_BYTES)

    def pages_taken(self, frame, cycle):
        if cycle < self.sof(frame):
            return 0
        return min(self.pages_needed(frame), 1 + (cycle - self.sof(frame)) * 8 // PAGE_BYTES)

    def pages_used(self, line, cycle, besides=None):
        """Pages of a line in use in `cycle` by its held frames and its replays not yet closed."""
        frames = [h for state in self.channels for h in state.held if h.line == line]
        frames += [state.standby for state in self.channels if state.standby is not None
                   and state.standby.line == line and getattr(state.standby, "buffered", False)]
        used = sum(self.pages_taken(f, cycle) for f in frames if f is not besides)
        used += sum(self.pages_needed(f) for f, _, closes in self.slot_frames
                    if f.line == line and closes + PAGE_REUSE > cycle and f is not besides)
        return used

    def _plan_cut(self, frame, cycle):
        """A held frame that will find no free page for its next 256 bytes is cut off then."""
        for page in range(1, self.pages_needed(frame)):
            when = self.sof(frame) + page * PAGE_BYTES // 8
            if when <= cycle:
                continue
            if self.pages_used(frame.line, when, besides=frame) + page >= PAGES:
                self.schedule(when, 2, "cut", frame)
                return

    def _cut(self, state, frame, cycle):
        """A cut-off copy counts as a bad copy for the arbiter and may declare an early gap."""
        if frame in state.held:
            state.held.remove(frame)
        elif frame is state.standby:
            state.standby = None
        else:
            return
        frame.dropped = True
        self.overflow[frame.line] += 1
        self.cut_frames.append(frame)
        self._early_gap(frame.line, cycle)

    def taken(self, line, cycle):
        """Slots of a line in use in `cycle`: its held and standby frames, and every frame replayed
        from it until its epoch closes."""
        count = len([1 for held_line, free in self.slot_until if held_line == line and free > cycle])
        for state in self.channels:
            count += len([h for h in state.held if h.line == line])
            if state.standby is not None and state.standby.line == line:
                count += int(getattr(state.standby, "buffered", False))
        return count

    def _early_gap(self, line, cycle):
        """The channel of the line's oldest held ahead frame resolves its gap now, when its window
        could run and one of its held ahead copies is already known good."""
        # Frames the model has already sent on for replay are still held until their turn comes
        queued = [frame for frame, opens, _ in self.slot_frames if opens > cycle]
        held = [h for state in self.channels for h in state.held if h.line == line]
        held += [frame for frame in queued if frame.line == line]
        if not held:
            return
        channel = min(held, key=lambda h: h.seq_cycle).channel
        state = self.channels[channel]
        busy = any(frame.channel == channel and closes > cycle
                   for frame, _, closes in self.slot_frames)
        if state.in_flight is not None or busy or state.gap_window == 0 \
                or channel in self.walking:
            return
        if any(h.seq == state.expected for h in state.held):
            return
        if not any(h.good and h.verdict_cycle <= cycle for h in state.held):
            return
        # The window expires at the end of the cycle after the drop
        state.gap_since = cycle + 1 - state.gap_window
        state.early_at = cycle + 1
        self._expire_gaps(cycle + 1)

    # A gap's walk takes GAP_WALK cycles and runs again when, in its last cycle, a sequence field
    # of the channel lands or a frame start or verdict arrives on the line of the frame it found.
    # The channel is re-sorted in the cycle after the walk.
    def _expire_gaps(self, cycle):
        for channel, state in enumerate(self.channels):
            if state.gap_since is None or state.gap_window == 0:
                continue
            at = state.gap_since + state.gap_window
            if cycle is not None and cycle < at:
                continue
            state.gap_since = None
            if not state.held or state.in_flight is not None or channel in self.walking:
                continue
            self.walking.add(channel)
            walk = Walk(channel, at)
            self.schedule(at + arb.GAP_WALK, 3, "walk", walk)

    def _walk_end(self, walk, end):
        channel = walk.channel
        state = self.channels[channel]
        self.walking.discard(channel)
        if not state.held or state.in_flight is not None:
            return
        target = min(state.held, key=lambda h: arb.distance(h.seq, state.expected))
        again = any(f.channel == channel and f.seq_cycle + arb.LANDING_DELAY == end
                    for f in self.frames)
        again = again or any(f.line == target.line and end in (
            f.first_payload_cycle + arb.LANDING_DELAY, f.verdict_cycle) for f in self.frames)
        if again:
            self.walking.add(channel)
            self.schedule(end + arb.GAP_WALK, 3, "walk", walk)
            return
        if getattr(state, "early_at", None) == walk.start:
            self.early_gaps.add((channel, end))
        state.gaps += 1
        state.stale = True
        before = state.expected
        state.expected = target.seq
        self.events.append(("GAP", end, channel, (before, state.expected)))
        self.status_changes.append((end, channel, "stale"))
        self._release_held(channel, state, end + 1)

    def _seq_landed(self, channel, state, frame, cycle):
        if self.known_bad(frame, cycle):
            return
        # The model closes a replay of a known-good frame at once, but its epoch is still open
        # until the replay ends, so the other line's copy landing meanwhile is its standby
        for replayed, _, closes in self.slot_frames:
            if (replayed.channel == channel and replayed.seq == frame.seq and closes > cycle
                    and replayed.line != frame.line and replayed is not frame):
                self.slot_until.append((frame.line, closes))
                if getattr(frame, "tentative", False):
                    self._not_kept(frame, cycle)
                return
        if getattr(frame, "tentative", False) and self.full(frame.line, cycle):
            d = arb.distance(frame.seq, state.expected)
            in_flight = state.in_flight
            ahead = 0 < d < arb.HALF and not (in_flight is None and d == 0)
            standby = in_flight is not None and frame.seq == in_flight.seq \
                and state.standby is None and frame.line != in_flight.line
            if ahead or standby:
                self._not_kept(frame, cycle)
                frame.dropped = True
                self.overflow[frame.line] += 1
                self._early_gap(frame.line, cycle)
                return
        before = state.duplicates
        super()._seq_landed(channel, state, frame, cycle)
        self.line_duplicates[frame.line] += state.duplicates - before
        if frame in state.held or frame is state.standby:
            frame.buffered = True

    # A replay stays in flight, and its standby and the channel's next frames wait, until the
    # replay closes after its last part
    def _close_known(self, channel, state, frame, delivery, cycle):
        if frame.verdict_cycle <= cycle:
            self.schedule(max(cycle, delivery.close_cycle), 0, "verdict", frame)

    def _verdict(self, channel, state, frame, cycle):
        delivery = getattr(frame, "replay_delivery", None)
        if frame is state.in_flight and frame.good and delivery is not None \
                and delivery.close_cycle > cycle:
            self.schedule(delivery.close_cycle, 0, "verdict", frame)
            return
        super()._verdict(channel, state, frame, cycle)

    def _deliver(self, frame, cycle, source):
        delivery = super()._deliver(frame, cycle, source)
        if source == "replay":
            frame.replay_delivery = delivery
        if source == "live" and any(
                d.frame.channel == frame.channel and d.source == "replay"
                and d.close_cycle <= frame.sof_cycle < d.close_cycle + REPLAY_UNSURE
                for d in self.deliveries):
            delivery.uncertain = True
            delivery.timed = False
            self.maybe_replayed.append((cycle, frame.channel, frame))
        if delivery.source == "replay":
            frame.buffered = True
            self.slot_until.append((frame.line, delivery.close_cycle))
            self.slot_frames.append((frame, delivery.open_cycle, delivery.close_cycle))
        return delivery


class FlowModel(engine.Model):
    """The block's model, keeping what the host windows show once the traffic is over."""

    def __init__(self, scenario):
        super().__init__(scenario)
        self.lines = [LineCounts(), LineCounts()]
        self.arbiter = None
        self.silences = []
        self.stale = {}
        self.received = []

    # As the engine's, with the receive results, the line counts and the silences kept
    def make_arbiter(self, channels):
        return FlowArbiter(channels)

    def after_receive(self, matched):
        seq_field = self.config["extract"]["seq"]
        for frame in matched:
            seq_complete(frame, seq_field)
        self.received = matched
        self.lines = [LineCounts(), LineCounts()]
        for frame in matched:
            counts = self.lines[frame.line]
            if frame.good:
                counts.good += 1
            else:
                counts.bad += 1
            for reason in frame.reasons:
                counts.reasons[reason] = counts.reasons.get(reason, 0) + 1

    def before_traffic(self):
        self.silence_events(self.received)
        self.stale_periods()
        self.stale_from = {}

    def arb_events(self, events):
        self.flow_arb_events(events)
        for frame in self.arbiter.cut_frames:
            self.event("FRAME_BAD", "ARB", frame.channel, optional=True, flags=frame.line | 2,
                       data0=frame.seq, data1=0)

    def silence_events(self, frames):
        """Silence windows: a channel without a frame start for the window goes stale once."""
        for entry in self.config.get("silence", []):
            channel, window = entry["channel"], entry["window"]
            starts = sorted(f.first_payload_cycle + arb.LANDING_DELAY for f in frames
                            if f.channel == channel and f.first_payload_cycle + arb.LANDING_DELAY
                            >= entry["from"])
            last = entry["from"]
            for start in starts + [None]:
                if (start is None or start - last >= window) and (
                        self.reset_at is None or last + window < self.reset_at):
                    if start is not None or last + window < self.scenario.end_cycle:
                        self.silences.append((last + window, channel, window))
                if start is not None:
                    last = start

    def stale_periods(self):
        """Cycles in which each channel is stale: from a resolved gap or a silence to the host's
        next clear."""
        starts = [(cycle, channel) for cycle, channel, _ in self.arbiter.status_changes]
        starts += [(cycle, channel) for cycle, channel, _ in self.silences]
        clears = sorted((entry["cycle"], entry["channel"])
                        for entry in self.config.get("stale_clears", []))
        self.stale = {}
        for start, channel in sorted(starts):
            end = min([c for c, ch in clears if ch == channel and c > start], default=1 << 62)
            self.stale.setdefault(channel, []).append((start, end))

    def is_stale(self, channel, cycle):
        return any(start <= cycle < end for start, end in self.stale.get(channel, []))

    def stale_at(self, channel, sample):
        return self.is_stale(channel, sample + 1)

    def expected_at(self, channel, cycle):
        """The channel's expected number after the frames that closed good before `cycle`."""
        closed = [d.frame.seq for d in self.deliveries
                  if d.frame.channel == channel and d.good and d.close_cycle < cycle]
        if not closed:
            return self.config["channels"][channel].get("expected", 0)
        return (max(closed) + 1) & 0xFFFFFFFF

    def flow_arb_events(self, events):
        """The arbiter's events in its own order, with the early flag of a gap and the fields of
        a stale channel."""
        priority = {"FRAME_BAD": 0, "GAP": 2, "REPLAY": 3, "MAYBE_REPLAY": 3, "STALE": 4}
        events = list(events) + [("SILENCE", cycle, channel, window)
                                 for cycle, channel, window in self.silences]
        events += [("MAYBE_REPLAY", cycle, channel, frame)
                   for cycle, channel, frame in self.arbiter.maybe_replayed]
        ordered = sorted(events, key=lambda e: (e[1], priority.get(e[0], 4),
                                                 e[3].line if e[0] == "FRAME_BAD" else e[2]))
        for name, cycle, channel, detail in ordered:
            if name == "GAP":
                early = int((channel, cycle) in self.arbiter.early_gaps)
                self.event(name, "ARB", channel, flags=early, aux=0, data0=detail[0],
                           data1=detail[1])
            elif name == "SILENCE":
                self.event("STALE", "ARB", channel, flags=0, aux=0,
                           data0=self.expected_at(channel, cycle), data1=detail)
            elif name == "STALE":
                self.event(name, "ARB", channel, flags=0, aux=0)
            elif name == "MAYBE_REPLAY":
                self.event("REPLAY", "ARB", channel, optional=True, flags=detail.line,
                           data0=detail.seq, data1=0)
            elif name == "FRAME_BAD" and getattr(detail, "no_seq", False):
                self.event(name, "ARB", channel, flags=detail.line, data0=0, data1=0)
            else:
                engine.Model.arb_events(self, [(name, cycle, channel, detail)])

    def decide(self, cfg, pstate, now, inhibited=False):
        sample = now + STATUS_SAMPLE
        if any(self.is_stale(self.instruments[leg]["channel"], sample)
               for leg in (cfg["leg_a"], cfg["leg_b"])):
            inhibited = True
        return super().decide(cfg, pstate, now, inhibited)

    # A bad winner that may have been dropped from the buffer raises its unit events at most once
    def event(self, name, unit, ident=None, optional=False, **fields):
        super().event(name, unit, ident, optional or getattr(self, "uncertain_bad", False),
                      **fields)

    def committed_book(self):
        return self.market.committed["book"]

    def message_hook(self, token):
        self.uncertain_bad = token.delivery.uncertain and not token.delivery.good


def seq_complete(frame, seq_field):
    """A frame whose UDP payload ends before its sequence field is a runt with no sequence number,
    so it never lands."""
    offset, width, _ = seq_field
    data = frame.transfer.frame
    udp = frame.payload_offset - 8
    udp_length = int.from_bytes(data[udp + 4:udp + 6], "big")
    if udp_length - 8 >= offset + width:
        return
    frame.no_seq = True
    frame.seq = 0
    if "runt" not in frame.reasons:
        frame.reasons.append("runt")
    frame.good = False


def run(scenario):
    model = FlowModel(scenario)
    expected = model.run()
    return model, expected
