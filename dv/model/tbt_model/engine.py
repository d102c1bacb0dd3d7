"""Transaction-level model of the whole block: expected orders, events and latencies."""

import copy
import heapq
from dataclasses import dataclass, field

from . import arb, extract, order, rx, scenario, xgmii, zmath

TICK_TO_TRADE = 26
UNIT = {"CTRL": 0x0, "RX_A": 0x1, "RX_B": 0x2, "ARB": 0x3, "EXTRACT": 0x4, "BOOK": 0x5,
        "LANE": 0x6, "RISK": 0x7, "ORDER": 0x8, "TIME": 0x9}
CODE = {"FRAME_BAD": 0x01, "GAP": 0x02, "STALE": 0x03, "REPLAY": 0x04, "MSG_SHORT": 0x10,
        "MSG_OVERRUN": 0x11, "BAND": 0x20, "CROSSED": 0x21, "PARITY": 0x22, "TRIGGER": 0x30,
        "RISK_FAIL": 0x31, "PENDING_TIMEOUT": 0x32, "UNVERIFIED_SEND": 0x33, "SHADOW": 0x34,
        "ORDER_SENT": 0x40, "ORDER_ABORT": 0x41, "HOST_FRAME_DROP": 0x42, "KILL": 0x50,
        "HEARTBEAT_LAPSE": 0x51, "CHANNEL_MISMATCH": 0x23}
CODE_NAME = {v: k for k, v in CODE.items()}

FLAT, ENTRY_PENDING, LONG, SHORT, EXIT_PENDING, HALTED = range(6)
STATE_NAME = ["FLAT", "ENTRY_PENDING", "LONG", "SHORT", "EXIT_PENDING", "HALTED"]
ACT_NONE, ACT_ENTER_LONG, ACT_ENTER_SHORT, ACT_EXIT = range(4)
MODE_OFF, MODE_SHADOW, MODE_LEAD_LEG, MODE_BOTH_LEGS = range(4)
BUY, SELL = 0, 1
NUM_LANES = 4
# A message takes its parameter bank in cycle 8, when the book shows it to the lanes
LANE_ENTRY = 8
RISK_REASON_BITS = {"heartbeat": 1 << 0, "kill": 1 << 1, "queue_full": 1 << 2,
                    "global_tokens": 1 << 3, "pair_tokens": 1 << 4, "position": 1 << 5,
                    "collar": 1 << 6, "notional": 1 << 7, "qty": 1 << 8, "price": 1 << 9,
                    "inhibit": 1 << 10}
RESET_SYNC_EDGES = 3
HOST_STORE_CYCLES = 8
# Main path, counted from the cycle a token is shown on ext_book_token (cycle 6 of a live token,
# 5 of an early one). The lanes read the leg mirrors and decide, then the gate pushes.
TOKEN_SHOWN = 6
DECIDED = 5
LANE_READ = 2
TRIGGER_READ = 13
ACTION = 15
PUSH = 17
# A bad verdict on a message's frames squashes it in the lane up to the cycle before its action,
# and the lane's event is then not raised. The gate drops the action up to the cycle before the
# push, with no result, and the order builder drops the push in its own cycle.
EARLY_HOLD = 1
# A start decision of the order builder, taken in the cycle of the push, puts the start word on
# the port three cycles later. The order itself starts one cycle after the decision.
START_WORD = 3
START_TO_WORD = 2
RISK_PUSH = TOKEN_SHOWN + PUSH
ORDER_START = START_WORD
# A waiting order starts in the cycle of the good verdict that empties its dep
VERIFY_START = START_TO_WORD
# A verdict this close to a read of another frame's state leaves the read open
READ_GUARD = 2
# The lanes use the channel status shown this many cycles after cycle 0 (TRIGGER_READ after the
# token is shown), and a buffered token's decision may come this much after the model's estimate
STATUS_SAMPLE = 19
UNTIMED_DECISION_REACH = 300
# A replay whose frame's verdict is this close to its start may or may not take an id
REPLAY_EPOCH_MARGIN = 8
ORDER_FCS_WORD = 16
ORDER_SPACING = 18
ABORT_GAP = 4
ABORT_NO_HEADER = 4
QUEUE_SLOTS = 16
CANCEL_WINDOW = 2
# A slot commit's refresh waits from D+1. The update goes to the gate in C+5 and the gate answers
# four cycles later when no order done is in its way, so D+1 is C+10.
REFRESH_WAIT = 10
# Margins where the model does not know the port's timing
HOST_MARGIN = 16
# Host frame store: four beats to a row, and a row write may wait behind reads and stalls
ROW_BEATS = 4
ROW_SLACK = 8
HOST_STORE_PARITY = 5
# A timed register write has acted within this many cycles of its script cycle
WRITE_LANDING = 12
UNKNOWN_START = 60
IDLE_MARGIN = 100
# Time of day increment at reset, 2.56 ns
TOD_INCR_NS = 2
TOD_INCR_FRAC = 0x8F5C28F6


class ModelError(Exception):
    """The case puts an outcome inside a window the model cannot resolve to the cycle."""


@dataclass(frozen=True)
class Span:
    """An event field known only to lie in low..high, both included, modulo 2^width."""
    low: int
    high: int
    width: int = 32

    def holds(self, value):
        size = 1 << self.width
        return (value - self.low) % size <= (self.high - self.low) % size


@dataclass
class Event:
    """One event record; fields left None are not compared."""
    code: int
    unit: int = None
    ident: int = None
    flags: int = None
    aux: int = None
    data0: int = None
    data1: int = None
    cycle: int = None

    @classmethod
    def from_beats(cls, cycle, beats):
        b0 = beats[0]
        return cls(code=b0 >> 56, unit=(b0 >> 52) & 0xF, flags=(b0 >> 48) & 0xF,
                   ident=(b0 >> 32) & 0xFFFF, aux=b0 & 0xFFFFFFFF, data0=beats[1],
                   data1=beats[2], cycle=cycle)

    def matches(self, other):
        """Fields given as (value, mask) are compared under the mask."""
        for name in ("code", "unit", "ident", "flags", "aux", "data0", "data1"):
            want = getattr(self, name)
            if want is None:
                continue
            if isinstance(want, Span):
                if not want.holds(getattr(other, name)):
                    return False
                continue
            value, mask = want if isinstance(want, tuple) else (want, (1 << 64) - 1)
            if (getattr(other, name) ^ value) & mask:
                return False
        return True

    def describe(self):
        parts = [CODE_NAME.get(self.code, f"code {self.code:#x}")]
        for name in ("unit", "ident", "flags", "aux", "data0", "data1"):
            value = getattr(self, name)
            if isinstance(value, Span):
                parts.append(f"{name}={value.low:#x}..{value.high:#x}")
            elif isinstance(value, tuple):
                parts.append(f"{name}={value[0]:#x}/{value[1]:#x}")
            elif value is not None:
                parts.append(f"{name}={value:#x}")
        return " ".join(parts)


@dataclass
class ExpectedOrder:
    label: str
    frame: bytes
    session: int
    aborted: bool = False
    start_cycle: int = None
    latency_from: int = None
    epoch: int = 0
    lane: int = 0
    tag: str = ""

    def wire_bytes(self):
        return order.with_fcs(self.frame)


@dataclass
class Expected:
    orders: list = field(default_factory=list)
    events: list = field(default_factory=list)
    decisions: list = field(default_factory=list)
    model_notes: list = field(default_factory=list)
    dropped_by_verdict: int = 0
    counters: dict = field(default_factory=dict)


@dataclass
class Top:
    bid: int = 0
    ask: int = 0
    bid_size: int = 0
    ask_size: int = 0
    bid_valid: bool = False
    ask_valid: bool = False
    committed_bid: int = 0
    committed_ask: int = 0


@dataclass
class PairState:
    state: int = FLAT
    armed: bool = False
    position_sign: int = 0
    in_flight: bool = False
    cooldown_until: int = 0
    pending_since: int = 0
    leg_a: Top = field(default_factory=Top)
    leg_b: Top = field(default_factory=Top)


def time_of_day(steps):
    """Nanoseconds after `steps` increments from reset. The fraction's carry reaches the count one
    cycle late, so the carries of the first steps - 1 increments are in."""
    if steps <= 0:
        return 0
    return TOD_INCR_NS * steps + (((steps - 1) * TOD_INCR_FRAC) >> 32)


def leg_present(top, select):
    """Whether the sides the price select uses are all present: the bid, the ask, or both for
    the mid."""
    bid = top.bid_valid and top.bid != 0
    ask = top.ask_valid and top.ask != 0
    if select == zmath.PRICE_SEL_BID:
        return bid
    if select == zmath.PRICE_SEL_ASK:
        return ask
    return bid and ask


TRIGGER_FIELDS_SKIP = ("leg_a", "leg_b")


def trigger_fields(pstate):
    return {k: v for k, v in vars(pstate).items() if k not in TRIGGER_FIELDS_SKIP}


class Store:
    """Committed state and the open frames' writes.

    A book row, a crossed flag and a leg mirror have at most one open writer, the open frame of
    the instrument's channel, kept beside the committed value. A pair's trigger state is the
    committed version and a chain of speculative versions, each with the set of open frames it
    depends on. Frames are named by their delivery index, and the pool id is only for the
    records."""

    def __init__(self, instruments, pairs):
        self.committed = {"book": {i: Top() for i in instruments},
                          "pairs": {p: PairState() for p in pairs}, "crossed": set()}
        self.book = {}
        self.crossed = {}
        self.mirrors = {}
        self.versions = {p: [] for p in pairs}
        self.most_versions = {}

    # Rows with one writer
    def book_read(self, instrument):
        spec = self.book.get(instrument)
        return spec[1] if spec is not None else self.committed["book"][instrument]

    def book_write(self, instrument, owner):
        if owner is None:
            return self.committed["book"][instrument]
        spec = self.book.get(instrument)
        if spec is None or spec[0] != owner:
            spec = (owner, copy.deepcopy(self.committed["book"][instrument]))
            self.book[instrument] = spec
        return spec[1]

    def book_owner(self, instrument):
        spec = self.book.get(instrument)
        return spec[0] if spec is not None else None

    def is_crossed(self, instrument):
        spec = self.crossed.get(instrument)
        return spec[1] if spec is not None else instrument in self.committed["crossed"]

    def set_crossed(self, instrument, value, owner):
        if owner is None:
            (self.committed["crossed"].add if value else self.committed["crossed"].discard)(
                instrument)
        else:
            self.crossed[instrument] = (owner, value)

    def mirror_read(self, pair, leg):
        spec = self.mirrors.get((pair, leg))
        if spec is not None:
            return spec
        return None, getattr(self.committed["pairs"][pair], "leg_" + leg)

    def mirror_write(self, pair, leg, owner, top):
        if owner is None:
            setattr(self.committed["pairs"][pair], "leg_" + leg, top)
            self.mirrors.pop((pair, leg), None)
        else:
            self.mirrors[(pair, leg)] = (owner, top)

    # Trigger state versions
    def trigger_read(self, pair, verdicts, cycle):
        """The newest version as the lane sees it in `cycle`, and the open frames it depends on.
        `verdicts` maps a frame to (cycle shown, good)."""
        mask = set()
        state = self.committed["pairs"][pair]
        for version_mask, version in self.versions[pair]:
            if any(not verdicts[d][1] and verdicts[d][0] <= cycle for d in version_mask):
                break
            mask = {d for d in version_mask if verdicts[d][0] > cycle}
            state = version
        return state, mask

    def trigger_write(self, pair, state, mask):
        if not mask:
            committed = self.committed["pairs"][pair]
            for name, value in trigger_fields(state).items():
                setattr(committed, name, value)
            self.versions[pair] = []
            return
        chain = self.versions[pair]
        version = copy.deepcopy(state)
        version.leg_a = version.leg_b = None
        if chain and set(chain[-1][0]) == set(mask):
            chain[-1] = (frozenset(mask), version)
        else:
            chain.append((frozenset(mask), version))
        self.most_versions[pair] = max(self.most_versions.get(pair, 0), len(chain))

    def trigger_copies(self, pair):
        return [self.committed["pairs"][pair]] + [v for _, v in self.versions[pair]]

    # Verdicts
    def apply_verdict(self, frame, good):
        for table in (self.book, self.crossed):
            for key, (owner, value) in list(table.items()):
                if owner != frame:
                    continue
                del table[key]
                if good and table is self.book:
                    self.committed["book"][key] = value
                elif good:
                    self.set_crossed(key, value, None)
        for (pair, leg), (owner, top) in list(self.mirrors.items()):
            if owner == frame:
                del self.mirrors[(pair, leg)]
                if good:
                    setattr(self.committed["pairs"][pair], "leg_" + leg, top)
        for pair, chain in self.versions.items():
            if not chain:
                continue
            kept = []
            for mask, version in chain:
                if frame in mask and not good:
                    break
                kept.append((mask - {frame}, version))
            while kept and not kept[0][0]:
                committed = self.committed["pairs"][pair]
                for name, value in trigger_fields(kept[0][1]).items():
                    setattr(committed, name, value)
                kept.pop(0)
            self.versions[pair] = kept


class View:
    """An open frame's view for the book stage, whose reads see its own writes."""

    def __init__(self, store, owner):
        self.store = store
        self.owner = owner

    def __getitem__(self, key):
        if key == "book":
            return _BookView(self)
        if key == "crossed":
            return _CrossedView(self)
        raise KeyError(key)


class _BookView:
    def __init__(self, view):
        self.view = view

    def __getitem__(self, instrument):
        return self.view.store.book_write(instrument, self.view.owner)

    def __setitem__(self, instrument, top):
        if self.view.owner is None:
            self.view.store.committed["book"][instrument] = top
        else:
            self.view.store.book[instrument] = (self.view.owner, top)


class _CrossedView:
    def __init__(self, view):
        self.view = view

    def add(self, instrument):
        self.view.store.set_crossed(instrument, True, self.view.owner)

    def discard(self, instrument):
        self.view.store.set_crossed(instrument, False, self.view.owner)

    def __contains__(self, instrument):
        return self.view.store.is_crossed(instrument)


@dataclass
class Token:
    """One price token on the decision path."""
    delivery: object
    message: object
    decided: int
    context: int
    live: bool = False
    early: bool = False
    shown: int = None
    cycle0: int = None
    size_decided: int = None
    size_shown: int = None


def merge_order(tokens, holds=frozenset()):
    """Shown cycles on ext_book_token as the interface's merge order gives them. `holds` are the
    cycles with book_ext_hold set, and no waiting token is shown in a kept cycle, one that follows
    a cycle with the hold set that showed a token."""
    by_cycle = {}
    for token in tokens:
        token.live = token.early = False
        by_cycle.setdefault(token.decided, []).append(token)
    waiting = {arb.CTX_LIVE_A: [], arb.CTX_LIVE_B: [], arb.CTX_BUF: []}
    taken = set()
    cycles = sorted(by_cycle)
    position = 0
    cycle = cycles[0] if cycles else 0
    while position < len(cycles) or any(waiting.values()):
        if not any(waiting.values()) and cycle < cycles[position]:
            cycle = cycles[position]
        empty = {ctx: not queue for ctx, queue in waiting.items()}
        live = []
        if position < len(cycles) and cycles[position] == cycle:
            for token in sorted(by_cycle[cycle], key=lambda t: t.context):
                if token.context != arb.CTX_BUF and token.message.qualifies and \
                        empty[token.context] and token.delivery.timed:
                    live.append(token)
                else:
                    waiting[token.context].append(token)
            position += 1
        for token in live:
            token.live = True
        if len(live) == 2:
            live[0].early = True
            live[0].shown = cycle
            live[1].shown = cycle + 1
            taken.update((cycle, cycle + 1))
        elif live:
            live[0].shown = cycle + 1
            taken.add(cycle + 1)
        if cycle not in taken and not (cycle - 1 in holds and cycle - 1 in taken):
            heads = [queue[0] for queue in waiting.values() if queue and queue[0].decided < cycle]
            if heads:
                oldest = min(heads, key=lambda t: (t.decided, t.context))
                waiting[oldest.context].pop(0)
                oldest.shown = cycle
                taken.add(cycle)
        cycle += 1
    return tokens


def size_order(tokens):
    """Shown cycles on ext_book_size. The skid takes a cycle's size tokens in decision order,
    line A, line B, then the buffer, and shows one a cycle from the cycle after the decision."""
    free = None
    for token in sorted(tokens, key=lambda t: (t.size_decided, t.context)):
        shown = token.size_decided + 1
        if free is not None:
            shown = max(shown, free)
        token.size_shown = shown
        free = shown + 1
    return tokens


@dataclass
class OrderEntry:
    """One leg order from the gate's push to its end in the order builder."""
    instrument: int
    signed_qty: int
    pair: int
    session: int
    leg: dict
    label: str
    push: int
    hold: int
    dep: frozenset
    verify: bool
    action: int
    last_leg: bool
    epoch: int
    delivery: object
    cycle0: int = None
    now: int = None
    known: bool = True
    live: bool = True
    dropped_at: int = None
    start: int = None
    ends: int = None
    outcome: str = None
    order_id: int = None


class Model:
    """The block at transaction level. Every frame on the merged stream is split into price tokens
    in the merge order; each token updates the book and the pairs of its instrument at its cycle,
    beside the other frames that are open, and the verdicts are applied in their own cycles. Orders
    go through a queue model of the order builder.

    Entry points: run() gives the Expected record; after it, deliveries, tokens, entries (the
    order queue's records with their outcomes), market (the committed state), position() and
    channel_mismatches hold the run. Subclasses hook in through make_arbiter, after_receive,
    before_traffic, open_delivery, message_hook, verdict_hook, decide, risk_ok, push_allowed,
    start_check and order_done."""

    def __init__(self, scenario):
        self.scenario = scenario
        self.config = scenario.config
        self.expected = Expected()
        self.instruments = {int(k): v for k, v in self.config.get("instruments", {}).items()}
        self.pairs_cfg = {int(k): v for k, v in self.config.get("pairs", {}).items()}
        self.sessions = {int(k): v for k, v in self.config.get("sessions", {}).items()}
        self.bodies = {int(k): bytes.fromhex(v) for k, v in self.config.get("bodies", {}).items()}
        self.segment = 0
        self.reset_at = None
        self.delivery = None
        self.clear()

    def clear(self):
        """State after reset and the register script that follows it."""
        self.market = Store(self.instruments, self.pairs_cfg)
        self.positions = {i: 0 for i in self.instruments}
        self.order_log = []
        self.standing = None
        self.pair_marks = set()
        self.session_state = {s: {"snd_nxt": cfg.get("snd_nxt", 0), "ip_id": cfg.get("ip_id", 0)}
                              for s, cfg in self.sessions.items()}
        self.order_id = self.config.get("order_id", 0)
        self.port_free = 0
        self.port_known = True
        self.queue = []
        self.entries = []
        self.order_events = []
        self.actions = 0
        self.agenda = []
        self.agenda_order = 0
        self.verdicts = {}
        self.forced = None
        self.gate_cycle = None
        self.now = 0
        self.channel_mismatches = 0
        self.host_guess = None
        self.bad_rows = {}
        self.host_log = []
        self.parity_log = []

    # Instrument slots: pair p lives in lane p mod 4 at row p div 4
    def slots(self, instrument):
        found = []
        for pair, cfg in sorted(self.pairs_cfg.items(), key=lambda item: item[0] % NUM_LANES):
            if cfg["leg_a"] == instrument:
                found.append((pair, "a"))
            if cfg["leg_b"] == instrument:
                found.append((pair, "b"))
        return found

    def event(self, name, unit, ident=None, optional=False, **fields):
        event = Event(CODE[name], UNIT[unit], ident, **fields)
        event.segment = self.segment
        event.optional = optional
        self.expected.events.append(event)

    def order_event(self, cycle, name, ident=None, optional=False, **fields):
        """Order builder events, put in the unit's sequence by cycle when the segment ends."""
        event = Event(CODE[name], UNIT["ORDER"], ident, **fields)
        event.segment = self.segment
        event.optional = optional
        self.order_events.append((cycle, len(self.order_events), event))

    # Book
    def apply_book(self, message, state):
        cfg = self.instruments.get(message.instrument)
        if cfg is None:
            return None
        if cfg.get("channel", 0) != self.delivery.frame.channel:
            # A row has one open writer, so the price token and the size token of a message on
            # another channel's instrument are both dropped, counted and reported. Both raise
            # their events three cycles after they are shown, and the price event goes first in
            # a tie. The size token is never decided before the price token, so it comes first
            # only when the price token waited in the merge.
            channels = (self.delivery.frame.channel << 32) | cfg.get("channel", 0)
            if message.two_sided:
                prices = (message.bid_price << 32) | message.ask_price
                sizes = (message.bid_size << 32) | message.ask_size
            else:
                shift = 32 if message.side == 0 else 0
                prices, sizes = message.price << shift, message.size << shift
            price_event = dict(flags=0, aux=self.book_aux(message), data0=channels, data1=prices)
            size_event = dict(flags=8, aux=self.size_aux(), data0=channels, data1=sizes)
            size_first = self.token.size_shown < self.token.shown
            for fields in (size_event, price_event) if size_first else (price_event, size_event):
                self.event("CHANNEL_MISMATCH", "BOOK", message.instrument, **fields)
            self.channel_mismatches += 2
            return None
        top = state["book"][message.instrument]
        if message.two_sided:
            updates = [(0, message.bid_price, message.bid_size),
                       (1, message.ask_price, message.ask_size)]
        else:
            updates = [(message.side, message.price, message.size)]
        low, high = cfg.get("band_low", 0), cfg.get("band_high", 0xFFFFFFFF)
        if any(not low <= price <= high for _, price, _ in updates):
            bid = updates[0][1] if message.two_sided or message.side == 0 else 0
            ask = updates[-1][1] if message.two_sided or message.side == 1 else 0
            self.event("BAND", "BOOK", message.instrument, flags=0, aux=self.book_aux(message),
                       data0=(bid << 32) | ask, data1=(low << 32) | high)
            return None
        was_crossed = top.bid_valid and top.ask_valid and top.bid >= top.ask
        before = (top.bid << 32) | top.ask
        for side, price, size in updates:
            if side == 0:
                top.bid, top.bid_size, top.bid_valid = price, size, price != 0
            else:
                top.ask, top.ask_size, top.ask_valid = price, size, price != 0
        crossed = top.bid_valid and top.ask_valid and top.bid >= top.ask
        if crossed and not was_crossed:
            self.event("CROSSED", "BOOK", message.instrument, flags=0,
                       aux=self.book_aux(message), data0=(top.bid << 32) | top.ask,
                       data1=before)
        if crossed:
            state["crossed"].add(message.instrument)
        else:
            state["crossed"].discard(message.instrument)
        return top

    def open_bit(self, cycle, margin):
        """Value and compare mask of a book event's open bit for a token past its masks in
        `cycle`. A verdict within `margin` cycles of it, or a frame the model does not time,
        leaves the bit uncompared."""
        delivery = self.delivery
        if delivery.epoch is None:
            return 0, 1
        if not delivery.timed or abs(delivery.close_cycle - cycle) <= margin:
            return 0, 0
        return int(delivery.close_cycle > cycle), 1

    def book_aux(self, message):
        """Context, template, channel, early, open and pool id of a price token, as the book's
        events carry them. The stamp above them is not compared."""
        delivery, token = self.delivery, self.token
        past_masks = token.shown + 1 + int(token.early)
        open_value, open_mask = self.open_bit(past_masks, 1)
        value = (delivery.context << 14) | (message.template << 10) | \
            (delivery.frame.channel << 8) | (int(token.early) << 3) | (open_value << 2) | \
            (delivery.epoch or 0)
        mask = 0xFFF8 | (open_mask << 2) | (3 if delivery.epoch_sure else 0)
        return value, mask

    def size_aux(self):
        """Channel, open and pool id of a size token. The skid is modelled without the verdicts
        that empty its places, so the open bit is compared only far from the frame's verdict."""
        delivery = self.delivery
        open_value, open_mask = self.open_bit(self.token.size_shown, 12)
        value = (delivery.frame.channel << 8) | (open_value << 2) | (delivery.epoch or 0)
        return value, 0x300 | (open_mask << 2) | (3 if delivery.epoch_sure else 0)

    # Pair lane decision on exact compares
    def decide(self, cfg, pstate, now, inhibited=False):
        """Returns (action, z in 2^-40 or None); sets armed when a quiet z is inside the window."""
        # A side with a zero price is absent, and so is a leg whose chosen price needs it
        for leg, select in ((pstate.leg_a, cfg["price_sel_a"]), (pstate.leg_b, cfg["price_sel_b"])):
            if not leg_present(leg, select):
                return ACT_NONE, None
        price_a = zmath.half_ticks(pstate.leg_a.bid, pstate.leg_a.ask, cfg["price_sel_a"])
        price_b = zmath.half_ticks(pstate.leg_b.bid, pstate.leg_b.ask, cfg["price_sel_b"])
        r = zmath.residual(price_a, price_b, cfg["beta"], cfg["mu"])
        z40 = zmath.z_exact(r, cfg["recip"])
        entry = zmath.threshold40(cfg["entry"])
        exit_level = zmath.threshold40(cfg["exit"])
        rearm = zmath.threshold40(cfg["entry"] - cfg.get("hysteresis", 0))
        action = ACT_NONE
        can_act = cfg["mode"] != MODE_OFF and pstate.state != HALTED and not inhibited
        if can_act and pstate.state == FLAT and pstate.armed and now >= pstate.cooldown_until:
            if z40 >= entry:
                action = ACT_ENTER_SHORT
            elif z40 <= -entry:
                action = ACT_ENTER_LONG
        elif can_act and pstate.state == LONG and z40 >= -exit_level:
            action = ACT_EXIT
        elif can_act and pstate.state == SHORT and z40 <= exit_level:
            action = ACT_EXIT
        if action == ACT_NONE and -rearm < z40 < rearm:
            pstate.armed = True
        return action, z40

    def params(self, pair, now):
        """The pair's active bank for a message that enters the lane at `now`."""
        params = self.pairs_cfg[pair]
        for swap in self.config.get("swaps", []):
            if str(pair) in swap["pairs"] and now >= swap["cycle"]:
                params = dict(params, **swap["pairs"][str(pair)])
        return params

    def leg_orders(self, pair, cfg, pstate, action, state):
        if action == ACT_ENTER_LONG:
            sides = (BUY, SELL)
        elif action == ACT_ENTER_SHORT:
            sides = (SELL, BUY)
        else:
            sides = (SELL, BUY) if pstate.state == LONG else (BUY, SELL)
        legs = [("a", cfg["leg_a"], sides[0], cfg["qty_a"], pstate.leg_a)]
        if cfg["mode"] == MODE_BOTH_LEGS:
            legs.append(("b", cfg["leg_b"], sides[1], cfg["qty_b"], pstate.leg_b))
        orders = []
        for leg, instrument, side, qty, mirror in legs:
            aggression = cfg.get("aggression", 0)
            price = mirror.ask + aggression if side == BUY else mirror.bid - aggression
            orders.append({"leg": leg, "instrument": instrument, "side": side, "qty": qty,
                           "price": price, "present": mirror.bid_valid or mirror.ask_valid,
                           "committed": mirror.committed_bid + mirror.committed_ask})
        return orders

    def queued(self, cycle):
        """Orders that count as queued for a check in `cycle`, which are those of every earlier
        action that passed the gate and have not been dropped or ended."""
        self.advance_orders(cycle)
        found = []
        for entry in self.entries:
            if entry.outcome == "refused":
                continue
            bad = self.drop_cycle(entry)
            if bad is not None and bad <= cycle and (entry.start is None or entry.start > bad):
                continue
            if entry.ends is not None and entry.ends <= cycle:
                continue
            found.append(entry)
        return found

    def position(self, instrument, cycle):
        return self.positions[instrument] + sum(qty for when, inst, qty in self.order_log
                                                if inst == instrument and when < cycle)

    def risk_ok(self, orders, pair):
        """Lane pre-checks and the gate's position check, reporting every reason that holds.
        A queued order never gives credit, so queued buys count against the long limit and
        queued sells against the short limit."""
        reasons = set()
        gate = self.gate_cycle
        queue = self.queued(gate) if gate is not None else [e for e in self.entries if e.live]
        for leg in orders:
            limits = self.instruments[leg["instrument"]].get("limits", {})
            buy = leg["side"] == BUY
            queued = sum(e.signed_qty for e in queue if e.instrument == leg["instrument"]
                         and (e.signed_qty > 0) == buy)
            position = self.position(leg["instrument"], gate if gate is not None else 1 << 62)
            position += queued
            headroom = limits["max_position"] - position if buy else (
                limits["max_position"] + position)
            if not leg["present"] or leg["price"] > 0xFFFFFFFF or leg["price"] < 1:
                reasons.add("price")
            if leg["qty"] > limits["max_qty"]:
                reasons.add("qty")
            if leg["qty"] * leg["price"] > limits["max_notional"]:
                reasons.add("notional")
            # The collar is taken from the committed top that the leg's last message carried
            if abs(2 * leg["price"] - leg["committed"]) > limits["collar"]:
                reasons.add("collar")
            if headroom < leg["qty"]:
                reasons.add("position")
        if gate is not None and self.queue_short(gate - 1, len(orders)):
            reasons.add("queue_full")
        return not reasons, reasons

    def queue_listed(self, sample, push_by):
        """Entries pushed up to cycle `push_by` and still listed in `sample`. An entry is listed
        from the cycle after its push up to its ord_risk_done, or until the cycle of the bad
        verdict, kill or lapse that drops it before its start."""
        self.advance_orders(sample)
        listed = 0
        for entry in self.entries:
            if entry.outcome == "refused" or entry.push is None or entry.push > push_by:
                continue
            if getattr(entry, "dropped_at", None) is not None and entry.dropped_at < sample:
                continue
            if entry.ends is not None and entry.ends < sample:
                continue
            listed += 1
        return listed

    def queue_short(self, sample, legs):
        """The gate's queue check of an action sampled in its cycle 21: the free slots then, less
        the pushes shown in cycles 21 and 22 and those of lower lanes in the action's own cycle,
        must hold its legs. A departure within a cycle of the sample that would change the answer
        is refused."""
        answers = {self.queue_listed(at, sample + 2) > QUEUE_SLOTS - legs
                   for at in (sample - 1, sample, sample + 1)}
        if len(answers) > 1:
            raise ModelError(f"queue check in cycle {sample} meets an order's departure")
        return answers.pop()

    def build(self, leg, session, order_id):
        cfg = self.sessions[session]
        sstate = self.session_state[session]
        body = self.bodies[leg["instrument"]]
        return order.order_frame(cfg, body, sstate["ip_id"], sstate["snd_nxt"], leg["side"],
                                 leg["price"], leg["qty"], order_id)

    def run(self):
        """Frames between resets are modelled segment by segment; reset clears every state."""
        resets = sorted(self.scenario.resets)
        bounds = [(0, None)]
        for assert_cycle, release in resets:
            bounds[-1] = (bounds[-1][0], assert_cycle)
            bounds.append((release + RESET_SYNC_EDGES, None))
        for index, (begin, end) in enumerate(bounds):
            self.segment = index
            self.reset_at = end
            if index:
                self.clear()
            self.expected.counters = {"ORDERS_SENT": 0, "ORDERS_ABORTED": 0,
                                      "UNVERIFIED_SENDS": 0, "FIRST_LATENCY": None}
            # Tables are invalid after reset until the register script has loaded them again
            loaded = self.config.get("tables_from", {}).get(str(index), begin)
            transfers = [t for t in self.scenario.transfers
                         if t.cycle >= max(begin, loaded) and (end is None or t.end_cycle() < end)]
            self.host_pending = [f for f in self.scenario.host_frames
                                 if f.cycle >= begin and (end is None or f.cycle < end)]
            self.store_faults(begin, end)
            self.run_segment(transfers)
            self.advance_orders(None)
            self.drain_timeline(None)
            self.flush_host(None)
            for _, _, event in sorted(self.order_events, key=lambda item: item[:2]):
                self.expected.events.append(event)
            self.order_events = []
        return self.expected

    def store_faults(self, begin, end):
        """The row of each host frame that takes a PARITY_INJECT bit 2 write of the order window,
        which is the next row written after the write acts."""
        self.bad_rows = {}
        injects = sorted(a["cycle"] for a in self.config.get("timeline", [])
                         if a["op"] == "store_inject" and a["cycle"] >= begin
                         and (end is None or a["cycle"] < end))
        rows = []
        for host in self.host_pending:
            offers = host.offers()
            for first in range(0, len(offers), ROW_BEATS):
                last = min(first + ROW_BEATS, len(offers)) - 1
                rows.append((offers[last] + 1, host, first // ROW_BEATS))
        for inject in injects:
            landed = inject + WRITE_LANDING
            for written, host, row in rows:
                if written + ROW_SLACK >= inject and written <= landed:
                    raise ModelError(f"store injection at {inject} meets the write of row {row} "
                                     f"of the host frame at {host.cycle}")
            later = [(written, host, row) for written, host, row in rows if written > landed]
            if later:
                _, host, row = later[0]
                self.bad_rows.setdefault(id(host), row)

    def flush_host(self, before):
        """Host frames that start ahead of the order starting in `before` (all when None). A
        ready order goes first, so a frame that waits for the port starts when the port frees,
        and one that finds the port idle starts at an estimate."""
        while self.host_pending:
            host = self.host_pending[0]
            ready = host.offers()[-1] + 1 + HOST_STORE_CYCLES
            start = max(self.port_free, ready)
            idle = before is not None and self.port_free < before
            if idle and abs(ready - before) <= HOST_MARGIN:
                raise ModelError(f"host frame at {host.cycle}, ready near {ready}, meets the order "
                                 f"start at {before} on an idle port")
            if before is not None and start >= before:
                return
            self.host_pending.pop(0)
            exact = self.port_known and self.port_free != self.host_guess and \
                ready + HOST_MARGIN <= self.port_free
            frame = host.frame
            row = self.bad_rows.get(id(host))
            if host.patch and host.session in self.session_state:
                frame = order.patch_host_frame(frame, self.session_state[host.session]["snd_nxt"])
                if row is None:
                    advance = order.tcp_payload_length(frame)
                    sstate = self.session_state[host.session]
                    sstate["snd_nxt"] = (sstate["snd_nxt"] + advance) & 0xFFFFFFFF
            words = order.frame_words(order.with_fcs(frame)) + 1
            if self.reset_at is not None and start >= self.reset_at:
                continue
            expected = ExpectedOrder(f"host frame session {host.session}", frame, host.session,
                                     start_cycle=start if exact else None, tag="host")
            self.expected.orders.append(expected)
            margin = 0 if exact else HOST_MARGIN
            if row is not None:
                # The abort word takes the place of the row's first beat, data word 4r
                abort = start + 1 + ROW_BEATS * row
                words = ROW_BEATS * row + ABORT_GAP
                expected.aborted = True
                expected.abort_data_bytes = 8 * ROW_BEATS * row + 4
                expected.abort_prefix = True
                expected.label += f", row {row} bad"
                self.order_event(abort, "PARITY", host.session, flags=HOST_STORE_PARITY,
                                 aux=host.session << 8, data0=0, data1=0)
                self.parity_log.append((abort, margin))
                self.host_log.append((abort, False, margin))
            else:
                self.host_log.append((start + order.fcs_word(order.with_fcs(frame)), True, margin))
            words += margin
            if self.reset_at is not None and start + words > self.reset_at:
                expected.aborted = True
                continue
            self.port_free = start + words
            self.host_guess = None if exact else self.port_free

    def store_counts_at(self, cycle):
        """HOST_FRAMES_SENT and PARITY_ERRORS of the order window as a read in `cycle` finds
        them."""
        for when, margin in [(c, m) for c, _, m in self.host_log] + self.parity_log:
            if cycle - 2 - margin <= when <= cycle + WRITE_LANDING + 2 + margin:
                raise ModelError(f"order window count read at {cycle} meets a frame end at {when}")
        sent = sum(1 for when, good, _ in self.host_log if good and when < cycle)
        parity = sum(1 for when, _ in self.parity_log if when < cycle)
        return sent, parity

    # Receive and arbitration
    def make_arbiter(self, channels):
        return arb.Arbiter(channels)

    def after_receive(self, matched):
        """Hook for the frames that matched a channel, before arbitration."""

    def run_segment(self, transfers):
        cfg_channels = self.config.get("channels", [])
        seq_field = self.config["extract"]["seq"]
        frames = [rx.receive(t, cfg_channels, seq_field, self.config.get("max_frame", 1518))
                  for t in transfers]
        matched = [f for f in frames if not f.ignored]
        self.after_receive(matched)
        arbiter = self.make_arbiter(cfg_channels)
        deliveries = arbiter.run(matched)
        self.arbiter = arbiter
        self.deliveries = deliveries
        self.stale_from = {}
        for cycle, channel, _ in arbiter.status_changes:
            self.stale_from.setdefault(channel, cycle)
        self.before_traffic()
        self.run_deliveries(deliveries)
        self.arb_events(arbiter.events)

    def before_traffic(self):
        """Hook after arbitration, before the first token."""

    def arb_events(self, events):
        """The arbiter's events in its own order: cycle, then source priority."""
        priority = {"FRAME_BAD": 0, "GAP": 2, "REPLAY": 3, "STALE": 4}
        ordered = sorted(events, key=lambda e: (e[1], priority[e[0]],
                                                 e[3].line if e[0] == "FRAME_BAD" else 0))
        for name, cycle, channel, detail in ordered:
            if name == "FRAME_BAD":
                reason = rx.reason_bits(detail.reasons)
                exact = detail.reasons == ["fcs"]
                landed = getattr(detail, "landed_before_verdict", True)
                if not landed and not getattr(detail, "no_seq", False):
                    # The specification does not say whether a landing after the verdict is
                    # reported, so only the line is compared
                    flags, data0 = (detail.line, 0x1), None
                elif landed:
                    flags, data0 = detail.line | (1 << 1), detail.seq
                else:
                    flags, data0 = detail.line, 0
                self.event(name, "ARB", channel, flags=flags, aux=reason if exact else None,
                           data0=data0, data1=0)
            elif name == "REPLAY":
                self.event(name, "ARB", channel, flags=detail.line, aux=self.replay_epoch(detail),
                           data0=detail.seq, data1=0)
            elif name == "GAP":
                self.event(name, "ARB", channel, flags=0, data0=detail[0], data1=detail[1])
            else:
                self.event(name, "ARB", channel)

    def replay_epoch(self, frame):
        """Pool id of a replay for its event, or None where the model's replay start is too close
        to the frame's own verdict to say whether the replay takes an id."""
        replays = [d for d in self.deliveries if d.frame is frame and d.source == "replay"]
        if len(replays) != 1:
            return None
        delivery = replays[0]
        if abs(frame.verdict_cycle - delivery.open_cycle) < REPLAY_EPOCH_MARGIN or \
                not delivery.epoch_sure:
            return None
        return delivery.epoch or 0

    # Tokens and verdicts in cycle order
    def tokens_of(self, delivery):
        frame = delivery.frame
        messages, msg_events = extract.extract(frame.payload, self.config["extract"])
        delivery.messages = messages
        delivery.msg_events = msg_events
        tokens = []
        for message in messages:
            # The size token waits for the prices as well as for the last size field
            last = max([message.price_end] + [end for _, end in message.size_ends])
            if delivery.timed:
                cycle0 = frame.payload_byte_cycle(message.price_end)
                decided = cycle0 + DECIDED
                size_decided = frame.payload_byte_cycle(last) + DECIDED
            else:
                # The model does not time a buffered frame's beats, so its tokens only keep
                # their order behind the frame's first part
                cycle0 = None
                decided = delivery.open_cycle + DECIDED + message.price_end // arb.MERGED_BYTES
                size_decided = delivery.open_cycle + DECIDED + last // arb.MERGED_BYTES
            tokens.append(Token(delivery, message, decided, delivery.context, cycle0=cycle0,
                                size_decided=size_decided))
        return tokens

    def schedule(self, cycle, priority, kind, item):
        heapq.heappush(self.agenda, (cycle, priority, self.agenda_order, kind, item))
        self.agenda_order += 1

    def run_deliveries(self, deliveries):
        tokens = []
        for delivery in deliveries:
            if delivery.source != "withdrawn":
                tokens += self.tokens_of(delivery)
            else:
                delivery.messages, delivery.msg_events = [], []
            if delivery.epoch is not None:
                self.verdicts[delivery.index] = (delivery.close_cycle, delivery.good)
                self.schedule(delivery.close_cycle, 0, "verdict", delivery)
            self.schedule(delivery.open_cycle, 1, "open", delivery)
        merge_order(tokens)
        size_order(tokens)
        self.tokens = tokens
        for token in tokens:
            self.schedule(token.shown + LANE_READ, 2, "token", token)
        self.drain_timeline(self.advance_orders)

    def drain_timeline(self, before_step):
        while self.agenda:
            cycle, _, _, kind, item = heapq.heappop(self.agenda)
            self.now = cycle
            if before_step is not None:
                before_step(cycle)
            if kind == "verdict":
                self.market.apply_verdict(item.index, item.good)
                self.verdict_hook(item)
            elif kind == "open":
                self.open_delivery(item)
            elif kind == "token":
                self.run_token(item)
            elif kind == "call":
                item()

    def open_delivery(self, delivery):
        """Extractor events of a frame, in the order its frames open."""
        if not self.port_known and delivery.open_cycle > self.port_free + IDLE_MARGIN:
            self.port_known = True
        ident = ((delivery.frame.channel << 8) | (delivery.epoch or 0),
                 0x3FF if delivery.epoch_sure else 0x300)
        replay = int(delivery.source == "replay")
        for name, _ in delivery.msg_events:
            if name in ("MSG_SHORT", "MSG_OVERRUN"):
                self.event(name, "EXTRACT", ident, flags=replay)
        if not delivery.good and delivery.source == "live":
            # Beats after a bad verdict lose their bytes, so the last message may overrun
            blanked = self.blanked_overrun(delivery)
            if blanked is None:
                self.event("MSG_OVERRUN", "EXTRACT", ident, flags=0, optional=True)
            elif blanked:
                aux, data0 = blanked
                self.event("MSG_OVERRUN", "EXTRACT", ident, flags=0, aux=aux, data0=data0,
                           data1=0)

    def blanked_overrun(self, delivery):
        """The EVT_MSG_OVERRUN of a live frame whose FCS or /E/ fails at its full length, as
        (aux, data0), or () when its blanking starts on a message boundary. None where the
        model does not follow the blanking: another reason, a frame cut short or padded, or a
        message that is not whole in the payload."""
        frame = delivery.frame
        transfer = frame.transfer
        length = len(frame.payload)
        if set(frame.reasons) - {"fcs", "xgmii_error"} or not delivery.timed or length == 0 or \
                len(transfer.frame) != frame.payload_offset + length or delivery.msg_events:
            return None

        # The verdict is shown in F+1 and broadcast at once, so the parts shown from F+2 on,
        # the MAC beats of port words F-1 on, carry no byte
        def lane0_offset(index):
            return index - (transfer.lane + xgmii.PREAMBLE_BYTES + frame.payload_offset
                            + index) % 8

        last_word = frame.payload_byte_cycle(length - 1)
        eof_offset = lane0_offset(length - 1)
        blank = eof_offset - 8 * (last_word - (transfer.fcs_cycle() - 1))
        config = self.config["extract"]
        length_field = extract._field(config["length"])
        start = config["header_len"]
        while start < length:
            size = length_field.unpack(frame.payload, start)
            if start >= blank:
                return ()
            if start + size > blank:
                landed = start + length_field.end <= blank
                return ((size if landed else 0) << 16) | start, (eof_offset + 1) & 0xFFFF
            start += size
        return ()

    def frame_open(self, delivery, cycle):
        """Whether the frame's id is still open for a record in `cycle`. A verdict applies to every
        record in the cycle it is shown."""
        return delivery.epoch is not None and delivery.close_cycle > cycle

    def bad_cycle(self, frames):
        """First cycle in which one of `frames` is shown bad, or None."""
        bad = [self.verdicts[d][0] for d in frames if not self.verdicts[d][1]]
        return min(bad) if bad else None

    def guard(self, frames, cycle, what):
        for frame in frames:
            shown, good = self.verdicts[frame]
            if not good and abs(shown - cycle) <= READ_GUARD:
                raise ModelError(f"{what} in cycle {cycle} meets the bad verdict in cycle {shown}")

    def message_hook(self, token):
        """Hook at the start of each token, before its book write."""

    def verdict_hook(self, delivery):
        """Hook after a frame's verdict has been applied."""

    def frames_open(self, cycle):
        """Frames whose ids are open in `cycle`."""
        return [d for d in self.deliveries if d.epoch is not None and d.open_cycle <= cycle
                < d.close_cycle]

    # Host cycles of the book's RAMs
    def host_accesses(self, requests):
        """Host cycles of table reads and slot commits that wait from the cycles W of `requests`,
        each (W, kind) with kind "read", "commit" or "commit_refresh", in the order the book takes
        them. A host cycle shows no token. A cycle that the host takes and that is kept is lost to
        the waiting tokens, and the book allows two lost cycles in a stretch, which starts in a
        cycle that shows no token, is not kept and follows one with an empty bad mask. An access
        raises book_ext_hold from W when the stretch has lost at most one cycle by W-1 (none for a
        commit's old-entry read), and then takes W if it shows no token, otherwise the first later
        cycle that no live token takes. Otherwise it takes the first cycle from W on that starts
        a stretch. Returns (table cycle, refresh cycle or None) for each request and leaves the
        tokens shown as the holds move them."""
        bad = {d.close_cycle for d in self.deliveries if d.epoch is not None and not d.good}
        holds = set()
        lost = set()

        def take(wait_from, budget):
            merge_order(self.tokens, holds)
            shown = {t.shown for t in self.tokens}
            kept = {c + 1 for c in holds if c in shown}

            def starts(cycle):
                return cycle not in shown and cycle not in kept and cycle - 1 not in bad

            begin = wait_from - 1
            while begin > 0 and not starts(begin):
                begin -= 1
            if len([c for c in lost if begin <= c < wait_from]) > budget:
                cycle = wait_from
                while not starts(cycle):
                    cycle += 1
                return cycle
            cycle = wait_from
            if cycle in shown:
                live = {t.shown for t in self.tokens if t.live}
                cycle += 1
                while cycle in live:
                    cycle += 1
                lost.add(cycle)
            holds.update(range(wait_from, cycle + 1))
            return cycle

        taken = []
        for wait_from, kind in requests:
            table = take(wait_from, 0 if kind != "read" else 1)
            refresh = take(table + REFRESH_WAIT, 1) if kind == "commit_refresh" else None
            taken.append((table, refresh))
        merge_order(self.tokens, holds)
        return taken

    def run_token(self, token):
        delivery = token.delivery
        message = token.message
        self.delivery = delivery
        self.token = token
        read = token.shown + LANE_READ
        own_open = self.frame_open(delivery, read)
        if delivery.epoch is not None and not delivery.good and delivery.close_cycle <= read:
            # A bad frame's token after its verdict writes nothing
            return
        owner = delivery.index if own_open else None
        self.message_hook(token)
        cycle0 = token.cycle0 if token.live else None
        now = token.cycle0 if token.cycle0 is not None else delivery.open_cycle
        state = View(self.market, owner)
        top = self.apply_book(message, state)
        if top is None:
            return
        for pair, leg in self.slots(message.instrument):
            self.run_pair(token, pair, leg, top, owner, now, cycle0)

    def run_pair(self, token, pair, leg, top, owner, now, cycle0):
        message = token.message
        cfg = self.params(pair, now + LANE_ENTRY)
        read = token.shown + LANE_READ
        decision = token.shown + TRIGGER_READ

        # Own leg mirror written, other leg and trigger state read
        mirror = Top(top.bid, top.ask, top.bid_size, top.ask_size, top.bid_valid, top.ask_valid)
        before = self.market.committed["book"][message.instrument]
        mirror.committed_bid, mirror.committed_ask = before.bid, before.ask
        self.market.mirror_write(pair, leg, owner, mirror)
        other = "b" if leg == "a" else "a"
        other_owner, other_mirror = self.market.mirror_read(pair, other)
        dep = set()
        if owner is not None:
            dep.add(owner)
        if other_owner is not None and other_owner != owner:
            self.guard([other_owner], read, f"pair {pair} mirror read")
            dep.add(other_owner)
        frames = set().union(*[mask for mask, _ in self.market.versions[pair]])
        self.guard(frames - {owner}, decision, f"pair {pair} trigger read")
        trigger, trigger_mask = self.market.trigger_read(pair, self.verdicts, decision)
        dep |= trigger_mask
        pstate = copy.deepcopy(trigger)
        pstate.leg_a = mirror if leg == "a" else copy.deepcopy(other_mirror)
        pstate.leg_b = mirror if leg == "b" else copy.deepcopy(other_mirror)
        before_fields = trigger_fields(pstate)

        # A bad verdict on any frame it depends on, shown before the decision, squashes it
        bad = self.bad_cycle(dep)
        if bad is not None and bad < token.shown + ACTION:
            return
        late_squash = bad is not None and bad <= token.shown + PUSH
        inhibited = any(self.market.is_crossed(i) for i in (cfg["leg_a"], cfg["leg_b"])) or any(
            self.stale_from.get(self.instruments[i]["channel"], 1 << 62) <= now
            for i in (cfg["leg_a"], cfg["leg_b"]))
        channels = {self.instruments[i]["channel"] for i in (cfg["leg_a"], cfg["leg_b"])}
        inhibited = self.gap_held(channels, token, now) or inhibited
        self.pair_now = (pair, token, dep, late_squash)
        action, z40 = self.decide(cfg, pstate, now, inhibited)
        self.expected.decisions.append((pair, message.index, action, z40))
        if action != ACT_NONE:
            pstate.armed = False
            self.act(token, pair, cfg, pstate, action, z40, dep, late_squash, cycle0, now)
        if trigger_fields(pstate) != before_fields:
            self.market.trigger_write(pair, pstate, dep)

    # Channel status as the lane samples it for the decision
    def stale_at(self, channel, sample):
        return self.stale_from.get(channel, 1 << 62) <= sample - STATUS_SAMPLE

    def gap_held(self, channels, token, now):
        """Whether a gap on one of `channels` holds back the decision of `token`. The lane samples
        the status in cycle 19 of a live token, one cycle before its decision, which a token that
        waited in the extractor makes later. A buffered token's decision comes somewhere after
        the model's estimate, so a status edge within that reach, or within the slack of an edge
        the model does not time, is refused unless a stale flag covers it."""
        spans = [(channel, span) for channel in channels
                 for span in getattr(self.arbiter, "gap_spans", {}).get(channel, [])]
        if not spans:
            return False
        timed = token.delivery.timed
        low = token.shown + TRIGGER_READ if timed else now + STATUS_SAMPLE
        high = low if timed else low + UNTIMED_DECISION_REACH
        reach = 0
        for _, (first, last, first_slack, last_slack) in spans:
            for edge, slack in ((first, first_slack), (last + 1, last_slack)):
                if edge - slack <= high and edge + slack > low:
                    reach = max(reach, slack, 1)
        sample = range(low - reach, high + reach + 1) if reach else (low,)

        def held(cycle):
            return any(self.arbiter.gap_shown(channel, cycle) or self.stale_at(channel, cycle)
                       for channel in channels)

        seen = {held(cycle) for cycle in sample}
        if len(seen) > 1:
            raise ModelError(f"decision of message {token.message.index} sampled near cycle {low} "
                             f"meets a gap status edge of channels {sorted(channels)}")
        return any(self.arbiter.gap_shown(channel, low) for channel in channels)

    def act(self, token, pair, cfg, pstate, action, z40, dep, late_squash, cycle0, now):
        delivery = token.delivery
        legs = self.leg_orders(pair, cfg, pstate, action, None)
        if cfg["mode"] == MODE_SHADOW:
            new_state = self.next_state(pstate, action, filled=True)
            report, saturated = zmath.z_reported(z40)
            self.event("SHADOW", "LANE", pair, flags=int(saturated), aux=(new_state << 4) | action,
                       data0=report & ((1 << 64) - 1))
            pstate.state = new_state
            return
        bad = self.bad_cycle(dep)
        if bad is not None and bad < token.shown + PUSH:
            return
        self.gate_cycle = token.shown + PUSH - 1 if delivery.timed else None
        ok, reason = self.risk_ok(legs, pair)
        self.gate_cycle = None
        if not ok:
            quantities = [leg_order["qty"] for leg_order in legs] + [0]
            data1 = (quantities[1] << 32) | quantities[0]
            if len(legs) == 1:
                # The leg B quantity of an action that carries leg A only is not specified
                data1 = (data1, 0xFFFFFFFF)
            self.event("RISK_FAIL", "RISK", pair, flags=action,
                       data0=sum(RISK_REASON_BITS[r] for r in reason), data1=data1)
            return
        pstate.state = self.next_state(pstate, action, filled=False)
        if late_squash:
            return
        if not delivery.timed and not delivery.good:
            return
        verify = self.config["channels"][delivery.frame.channel].get("verify", False)
        self.actions += 1
        for index, leg_order in enumerate(legs):
            session = self.instruments[leg_order["instrument"]]["session"]
            entry = OrderEntry(
                instrument=leg_order["instrument"],
                signed_qty=leg_order["qty"] if leg_order["side"] == BUY else -leg_order["qty"],
                pair=pair, session=session, leg=leg_order,
                label=f"pair {pair} leg {leg_order['leg']} msg {token.message.index} "
                      f"frame {delivery.index}",
                push=token.shown + PUSH if delivery.timed else None,
                hold=EARLY_HOLD if token.early else 0, dep=frozenset(dep), verify=verify,
                action=self.actions, last_leg=index == len(legs) - 1,
                epoch=delivery.epoch or 0, delivery=delivery, cycle0=cycle0, now=now,
                known=delivery.timed)
            if not delivery.timed:
                entry.push = delivery.open_cycle + UNKNOWN_START - START_WORD
            if not self.push_allowed(entry):
                entry.outcome = "refused"
                entry.live = False
                continue
            self.entries.append(entry)
            self.queue.append(entry)

    @staticmethod
    def next_state(pstate, action, filled):
        if action in (ACT_ENTER_LONG, ACT_ENTER_SHORT):
            if filled:
                return LONG if action == ACT_ENTER_LONG else SHORT
            return ENTRY_PENDING
        if action == ACT_EXIT:
            return FLAT if filled else EXIT_PENDING
        return pstate.state

    def start_time(self, start):
        """Time of day in an order's start word cycle, for cases that compare it. Cases that
        write the time registers leave it out."""
        if not self.config.get("time_of_day") or start is None:
            return None
        releases = [release for _, release in sorted(self.scenario.resets)]
        release = releases[self.segment - 1] if self.segment else scenario.FIRST_RELEASE
        return time_of_day(start - (scenario.first_ready_cycle(release) - 1))

    def hist_samples(self):
        """Tick-to-trade histogram samples after run(): for every order of a live frame whose
        start word left, the cycles from cycle 0 of its deciding price to its start word. An
        order of a replayed or held frame is not sampled."""
        samples = []
        for entry in self.entries:
            if entry.outcome not in ("sent", "unverified", "aborted"):
                continue
            if entry.delivery.source != "live":
                continue
            if entry.cycle0 is None or entry.start is None:
                raise ModelError(f"{entry.label}: an order of a live frame without a timed start")
            samples.append(entry.start - entry.cycle0)
        return samples

    def take_ip_id(self, session):
        """Every frame that starts uses the session's IPv4 ID, an aborted one included."""
        sstate = self.session_state[session]
        sstate["ip_id"] = (sstate["ip_id"] + 1) & 0xFFFF

    def order_aux(self, entry):
        return entry.pair | (entry.session << 8) | (entry.instrument << 16)

    # Order builder hooks
    def push_allowed(self, entry):
        """Whether the gate's push of `entry` reaches the queue."""
        return True

    def start_check(self, entry, decision):
        """None to start, "drop" to leave the queue unstarted, or a cancel record
        (flags, ident) for a frame cancelled at its start check."""
        return None

    def order_done(self, entry):
        """Hook when an entry has its outcome."""

    # Order builder
    def ready_cycle(self, entry):
        """First start decision cycle of an entry, or None if a bad verdict drops it first."""
        ready = entry.push + entry.hold
        if entry.verify:
            shown = [self.verdicts[d][0] for d in entry.dep]
            if shown:
                ready = max(ready, max(shown) + VERIFY_START - START_WORD)
        return ready

    def drop_cycle(self, entry):
        return self.bad_cycle(entry.dep)

    def order_epoch(self, entry):
        """Pool id of the order's own frame, as its events carry it, and its compare mask."""
        delivery = entry.delivery
        return delivery.epoch or 0, 0xFF if delivery.epoch_sure else 0

    def dep_field(self, entry, cycle):
        """Pool mask of the entry's dep still open in `cycle`, after that cycle's good mask."""
        value, sure = 0, True
        for frame in entry.dep:
            shown, good = self.verdicts[frame]
            if shown < cycle or (shown == cycle and good):
                continue
            delivery = next(d for d in self.deliveries if d.index == frame)
            value |= 1 << (delivery.epoch or 0)
            sure = sure and delivery.epoch_sure
        return value, 0xFF if sure else 0

    def advance_orders(self, until):
        """Start decisions before `until` (all when None), oldest ready entry first, the legs of
        one action back to back."""
        while self.queue:
            earliest = min(self.ready_cycle(e) for e in self.queue)
            decision = max(earliest, self.port_free - START_WORD)
            if self.forced is not None and self.forced in self.queue:
                decision = max(self.ready_cycle(self.forced), self.port_free - START_WORD)
            if until is not None and decision >= until:
                return
            # A bad verdict in the start cycle itself still drops the entry
            dropped = [e for e in self.queue if self.drop_cycle(e) is not None
                       and self.drop_cycle(e) <= decision + 1]
            for entry in dropped:
                self.drop(entry, self.drop_cycle(entry))
            if dropped:
                continue
            if self.forced is not None and self.forced in self.queue:
                entry = self.forced
            else:
                ready = [e for e in self.queue if self.ready_cycle(e) <= decision]
                entry = ready[0]
            start = decision + START_WORD
            self.flush_host(start)
            if self.port_free > start:
                continue
            # Behind a host frame that started at an estimate, the order's start is not known
            if self.port_free == self.host_guess and self.ready_cycle(entry) < decision:
                self.port_known = False
            self.forced = None
            if not entry.last_leg:
                following = [e for e in self.queue if e.action == entry.action and e is not entry]
                self.forced = following[0] if following else None
            self.queue.remove(entry)
            self.start_order(entry, decision)

    def drop(self, entry, cycle):
        self.queue.remove(entry)
        entry.live = False
        entry.dropped_at = cycle
        entry.outcome = "dropped"
        self.expected.dropped_by_verdict += 1
        if self.forced is entry:
            self.forced = None
        self.order_done(entry)

    def start_order(self, entry, decision):
        session = entry.session
        start = decision + START_WORD
        known = entry.known and self.port_known
        if self.reset_at is not None and start >= self.reset_at:
            entry.live = False
            entry.outcome = "reset"
            return
        check = self.start_check(entry, decision)
        if check == "drop":
            entry.live = False
            entry.dropped_at = decision
            entry.outcome = "stopped"
            self.order_done(entry)
            return
        if check is None and session not in self.sessions:
            # A session whose header was never committed cancels the order at its start check,
            # as a parity error does, but without EVT_PARITY or a halt
            check = (ABORT_NO_HEADER, None, None)
        order_id = self.order_id
        self.order_id += 1
        entry.order_id = order_id
        entry.start = start
        aux = self.order_aux(entry)
        if check is not None:
            # Cancelled at the start check, before the start word
            flags, ident, parity_flags = check
            if session in self.session_state:
                self.take_ip_id(session)
            entry.ends = start
            entry.outcome = "cancelled"
            entry.live = False
            self.expected.counters["ORDERS_ABORTED"] += 1
            self.order_event(start, "ORDER_ABORT", order_id & 0xFFFF, flags=flags, aux=aux,
                             data0=0, data1=(order_id, 0xFFFFFFFF))
            if parity_flags is not None:
                self.order_event(start, "PARITY", ident, flags=parity_flags, aux=aux, data0=0,
                                 data1=0)
                self.parity_log.append((start, 0))
            self.port_free = start + START_TO_WORD
            self.order_done(entry)
            return
        frame = self.build(entry.leg, session, order_id)
        self.take_ip_id(session)
        bad = self.drop_cycle(entry)
        fcs_cycle = start + ORDER_FCS_WORD
        epoch, epoch_mask = self.order_epoch(entry)
        if bad is not None:
            dep, dep_mask = self.dep_field(entry, bad)
            epoch_field = (order_id | (epoch << 32) | (dep << 40),
                           0xFFFFFFFF | (epoch_mask << 32) | (dep_mask << 40))
        if not known and bad is not None and bad < fcs_cycle:
            self.expected.model_notes.append(
                f"{entry.label}: bad verdict with an unknown start, outcome not checked")
            self.port_known = False
            self.port_free = start + ORDER_SPACING
            entry.live = False
            entry.outcome = "unknown"
            return
        if bad is not None and bad < start:
            # Started, then cancelled before its start word
            entry.ends = bad + 1
            entry.outcome = "cancelled"
            entry.live = False
            self.port_free = bad + 1 + START_TO_WORD
            self.expected.counters["ORDERS_ABORTED"] += 1
            self.order_event(bad + 1, "ORDER_ABORT", order_id & 0xFFFF, flags=1, aux=aux,
                             data0=0, data1=epoch_field)
            self.order_done(entry)
            return
        if bad is not None and bad < fcs_cycle:
            expected = ExpectedOrder(entry.label, frame, session, aborted=True, start_cycle=start,
                                     epoch=entry.epoch, lane=entry.delivery.frame.transfer.lane,
                                     tag=entry.delivery.frame.transfer.tag)
            expected.abort_data_bytes = 8 * (bad - start) + 4
            self.expected.orders.append(expected)
            self.port_free = bad + ABORT_GAP
            entry.ends = bad + 1
            entry.outcome = "aborted"
            entry.live = False
            self.expected.counters["ORDERS_ABORTED"] += 1
            self.order_event(bad + 1, "ORDER_ABORT", order_id & 0xFFFF, flags=1, aux=aux,
                             data0=self.start_time(start), data1=epoch_field)
            self.order_done(entry)
            return

        latency_from = entry.cycle0 if known and not entry.verify and entry.cycle0 is not None \
            and start == entry.cycle0 + TICK_TO_TRADE else None
        expected = ExpectedOrder(entry.label, frame, session,
                                 start_cycle=start if known else None,
                                 latency_from=latency_from, epoch=entry.epoch,
                                 lane=entry.delivery.frame.transfer.lane,
                                 tag=entry.delivery.frame.transfer.tag)
        entry.expected = expected
        self.expected.orders.append(expected)
        self.port_free = start + ORDER_SPACING
        entry.ends = fcs_cycle
        entry.live = False
        if not known:
            self.port_known = False
        if self.reset_at is not None and start + ORDER_SPACING > self.reset_at:
            expected.aborted = True
            entry.outcome = "reset"
            return

        # Order committed once its last FCS byte left
        entry.outcome = "sent"
        self.expected.counters["ORDERS_SENT"] += 1
        if latency_from is not None:
            self.expected.counters["FIRST_LATENCY"] = TICK_TO_TRADE
        sstate = self.session_state[session]
        sstate["snd_nxt"] = (sstate["snd_nxt"] + order.BODY_BYTES) & 0xFFFFFFFF
        self.order_log.append((fcs_cycle, entry.instrument, entry.signed_qty))
        shown = [self.verdicts[d][0] for d in entry.dep]
        unverified = any(v > fcs_cycle for v in shown)
        flags = int(unverified) if known and all(abs(v - fcs_cycle) > 1 for v in shown) else None
        stamp_mask = 0xFFFFFFFF | ((0xFFFF << 48) if latency_from is not None else 0)
        self.order_event(fcs_cycle, "ORDER_SENT", order_id & 0xFFFF, flags=flags, aux=aux,
                         data0=self.start_time(start if known else None),
                         data1=(order_id | (TICK_TO_TRADE << 48), stamp_mask))
        if unverified or bad is not None:
            self.stand(entry, fcs_cycle, bad, aux, order_id,
                       lambda: (epoch | (dep << 8), epoch_mask | (dep_mask << 8)))
        self.order_done(entry)

    def stand(self, entry, fcs_cycle, bad, aux, order_id, data0):
        """A standing order takes the lowest free entry of the table, or is kept by its pair when
        all 16 are taken. A bad verdict halts each hit entry, lowest first, and then each marked
        pair once, lowest first."""
        from . import standing
        if self.standing is None:
            self.standing = standing.StandingTable()
        closes = [self.verdicts[d][0] for d in entry.dep]
        if bad is not None:
            release = (bad, bad + standing.HALT_REACH)
        else:
            release = (max(closes) + 1, max(closes) + 1)
        index = self.standing.place(fcs_cycle, release, entry.label)
        entry.standing_entry = index
        if bad is None:
            return
        entry.outcome = "unverified"
        self.schedule(bad + 1, 0, "call", lambda pair=entry.pair: self.halt(pair))
        if index is not None:
            # Raised after the abort of an order on the wire that the same verdict ends
            self.expected.counters["UNVERIFIED_SENDS"] += 1
            self.order_event(bad + 2 + index / 64, "UNVERIFIED_SEND", order_id & 0xFFFF, flags=0,
                             aux=aux, data0=data0(), data1=order_id)
        elif (entry.pair, bad) not in self.pair_marks:
            self.pair_marks.add((entry.pair, bad))
            self.expected.counters["UNVERIFIED_SENDS"] += 1
            self.order_event(bad + 2.5 + entry.pair / 1024, "UNVERIFIED_SEND", 0, flags=1,
                             aux=entry.pair, data0=0, data1=0)

    def halt(self, pair):
        for pstate in self.market.trigger_copies(pair):
            pstate.state = HALTED


def run(scenario):
    return Model(scenario).run()
