"""Frame counts, arbiter counts and the committed book after a run, as the host reads them back."""

from dataclasses import dataclass, field

from . import arb, engine, rx

# A replay that has caught up with its writer ends some cycles after the frame's verdict, and the
# specification bounds only its first beat. A live landing this close behind a replay may therefore
# find the stream busy or free, so the model accepts either for it.
REPLAY_TAIL = 64
# A bad verdict up to this cycle after a message's cycle 0 squashes it before its action leaves
SQUASH_LAST = 19


@dataclass
class LineCounts:
    good: int = 0
    bad: int = 0
    reasons: dict = field(default_factory=dict)


class FlowArbiter(arb.Arbiter):
    """The frame-level arbiter, marking winners whose live or replayed path the spec leaves open."""

    def __init__(self, channels):
        super().__init__(channels)
        self.replay_until = -1
        self.maybe_replayed = []

    def _deliver(self, frame, cycle, source):
        uncertain = source == "live" and self.busy_until <= cycle < self.replay_until
        delivery = super()._deliver(frame, cycle, source)
        delivery.uncertain = uncertain

        # A winner that finds the stream busy waits in its buffer and is replayed from there
        if source == "live" and delivery.source == "replay":
            state = self.channels[frame.channel]
            state.replays += 1
            self.events.append(("REPLAY", delivery.open_cycle, frame.channel, frame))
        if uncertain:
            delivery.timed = False
            self.maybe_replayed.append((cycle, frame.channel, frame))
        if uncertain or delivery.source == "replay":
            self.replay_until = max(self.replay_until, frame.verdict_cycle + REPLAY_TAIL)
        return delivery


class FlowModel(engine.Model):
    """The block's model, keeping what the host windows show once the traffic is over."""

    def __init__(self, scenario):
        super().__init__(scenario)
        self.lines = [LineCounts(), LineCounts()]
        self.arbiter = None

    # As the engine's, with the receive results and the arbiter kept
    def run_segment(self, transfers):
        cfg_channels = self.config.get("channels", [])
        seq_field = self.config["extract"]["seq"]
        frames = [rx.receive(t, cfg_channels, seq_field, self.config.get("max_frame", 1518))
                  for t in transfers]
        matched = [f for f in frames if not f.ignored]
        self.lines = [LineCounts(), LineCounts()]
        for frame in matched:
            counts = self.lines[frame.line]
            if frame.good:
                counts.good += 1
            else:
                counts.bad += 1
            for reason in frame.reasons:
                counts.reasons[reason] = counts.reasons.get(reason, 0) + 1
        arbiter = FlowArbiter(cfg_channels)
        deliveries = arbiter.run(matched)
        self.arbiter = arbiter
        self.deliveries = deliveries
        self.stale_from = {}
        for cycle, channel, _ in arbiter.status_changes:
            self.stale_from.setdefault(channel, cycle)
        for epoch, delivery in enumerate(deliveries):
            self.uncertain_bad = delivery.uncertain and not delivery.good
            self.delivery = delivery
            self.run_epoch(epoch, delivery)
            self.uncertain_bad = False
            self.delivery = None
        self.arb_events(arbiter.events)
        for _, channel, frame in arbiter.maybe_replayed:
            self.event("REPLAY", "ARB", channel, optional=True, flags=frame.line, data0=frame.seq,
                       data1=0)

    def decide(self, cfg, pstate, now, inhibited=False):
        delivery = getattr(self, "delivery", None)
        if (delivery is not None and delivery.timed and not delivery.good
                and delivery.close_cycle <= now + SQUASH_LAST):
            return engine.ACT_NONE, None
        return super().decide(cfg, pstate, now, inhibited)

    # A bad winner that may have been dropped from the buffer raises its unit events at most once
    def event(self, name, unit, ident=None, optional=False, **fields):
        super().event(name, unit, ident, optional or getattr(self, "uncertain_bad", False),
                      **fields)

    def committed_book(self):
        return self.market.committed["book"]


def run(scenario):
    model = FlowModel(scenario)
    expected = model.run()
    return model, expected
