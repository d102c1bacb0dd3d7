"""Transaction-level model of the whole block: expected orders, events and latencies."""

import copy
from dataclasses import dataclass, field

from . import arb, extract, order, rx, zmath

TICK_TO_TRADE = 26
UNIT = {"CTRL": 0x0, "RX_A": 0x1, "RX_B": 0x2, "ARB": 0x3, "EXTRACT": 0x4, "BOOK": 0x5,
        "LANE": 0x6, "RISK": 0x7, "ORDER": 0x8, "TIME": 0x9}
CODE = {"FRAME_BAD": 0x01, "GAP": 0x02, "STALE": 0x03, "REPLAY": 0x04, "MSG_SHORT": 0x10,
        "MSG_OVERRUN": 0x11, "BAND": 0x20, "CROSSED": 0x21, "PARITY": 0x22, "TRIGGER": 0x30,
        "RISK_FAIL": 0x31, "PENDING_TIMEOUT": 0x32, "UNVERIFIED_SEND": 0x33, "SHADOW": 0x34,
        "ORDER_SENT": 0x40, "ORDER_ABORT": 0x41, "HOST_FRAME_DROP": 0x42, "KILL": 0x50,
        "HEARTBEAT_LAPSE": 0x51}
CODE_NAME = {v: k for k, v in CODE.items()}

FLAT, ENTRY_PENDING, LONG, SHORT, EXIT_PENDING, HALTED = range(6)
STATE_NAME = ["FLAT", "ENTRY_PENDING", "LONG", "SHORT", "EXIT_PENDING", "HALTED"]
ACT_NONE, ACT_ENTER_LONG, ACT_ENTER_SHORT, ACT_EXIT = range(4)
MODE_OFF, MODE_SHADOW, MODE_LEAD_LEG, MODE_BOTH_LEGS = range(4)
BUY, SELL = 0, 1
NUM_LANES = 4
# A message takes its parameter bank in cycle 7
LANE_ENTRY = 7
RISK_REASON_BITS = {"heartbeat": 1 << 0, "kill": 1 << 1, "queue_full": 1 << 2,
                    "global_tokens": 1 << 3, "pair_tokens": 1 << 4, "position": 1 << 5,
                    "collar": 1 << 6, "notional": 1 << 7, "qty": 1 << 8, "price": 1 << 9,
                    "inhibit": 1 << 10}
RESET_SYNC_EDGES = 3
HOST_STORE_CYCLES = 8
# Order builder timing, from the push in cycle 22
RISK_PUSH = 22
ORDER_START = 4
VERIFY_START = 3
ORDER_FCS_WORD = 16
ORDER_SPACING = 18
ABORT_GAP = 4
CANCEL_WINDOW = 2
# Margins where the model does not know the port's timing
HOST_MARGIN = 16
UNKNOWN_START = 60
IDLE_MARGIN = 100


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
            value, mask = want if isinstance(want, tuple) else (want, (1 << 64) - 1)
            if (getattr(other, name) ^ value) & mask:
                return False
        return True

    def describe(self):
        parts = [CODE_NAME.get(self.code, f"code {self.code:#x}")]
        for name in ("unit", "ident", "flags", "aux", "data0", "data1"):
            value = getattr(self, name)
            if isinstance(value, tuple):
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


class Speculative:
    """Committed state plus the open epoch's copy; a good verdict commits, a bad one drops."""

    def __init__(self, committed):
        self.committed = committed
        self.open = None

    def view(self):
        return self.open if self.open is not None else self.committed

    def begin(self):
        self.open = copy.deepcopy(self.committed)

    def close(self, good):
        if good and self.open is not None:
            self.committed = self.open
        self.open = None


class Model:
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
        self.clear()

    def clear(self):
        """State after reset and the register script that follows it."""
        self.market = Speculative({"book": {i: Top() for i in self.instruments},
                                   "pairs": {p: PairState() for p in self.pairs_cfg},
                                   "crossed": set()})
        self.positions = {i: 0 for i in self.instruments}
        self.session_state = {s: {"snd_nxt": cfg.get("snd_nxt", 0), "ip_id": cfg.get("ip_id", 0)}
                              for s, cfg in self.sessions.items()}
        self.order_id = self.config.get("order_id", 0)
        self.port_free = 0
        self.port_known = True
        self.queue = []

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

    # Book
    def apply_book(self, message, state):
        cfg = self.instruments.get(message.instrument)
        if cfg is None:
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
            self.event("BAND", "BOOK", message.instrument, flags=0, data0=(bid << 32) | ask,
                       data1=(low << 32) | high)
            return None
        was_crossed = top.bid_valid and top.ask_valid and top.bid >= top.ask
        for side, price, size in updates:
            if side == 0:
                top.bid, top.bid_size, top.bid_valid = price, size, price != 0
            else:
                top.ask, top.ask_size, top.ask_valid = price, size, price != 0
        crossed = top.bid_valid and top.ask_valid and top.bid >= top.ask
        if crossed and not was_crossed:
            self.event("CROSSED", "BOOK", message.instrument, flags=0,
                       data0=(top.bid << 32) | top.ask, data1=(top.bid_size << 32) | top.ask_size)
        if crossed:
            state["crossed"].add(message.instrument)
        else:
            state["crossed"].discard(message.instrument)
        return top

    # Pair lane decision on exact compares
    def decide(self, cfg, pstate, now, inhibited=False):
        """Returns (action, z in 2^-40 or None); sets armed when a quiet z is inside the window."""
        legs = (pstate.leg_a, pstate.leg_b)
        if not all(leg.bid_valid or leg.ask_valid for leg in legs):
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

    def risk_ok(self, orders, pair):
        """Lane pre-checks and the gate's position check; every reason that holds is reported."""
        reasons = set()
        for leg in orders:
            limits = self.instruments[leg["instrument"]].get("limits", {})
            signed_qty = leg["qty"] if leg["side"] == BUY else -leg["qty"]
            queued = sum(q["signed_qty"] for q in self.queue
                         if q["instrument"] == leg["instrument"] and q["live"])
            position = self.positions[leg["instrument"]] + queued
            headroom = limits["max_position"] - position if leg["side"] == BUY else (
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
        return not reasons, reasons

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
            self.run_segment(transfers)
            self.flush_host(None)
        return self.expected

    def flush_host(self, before):
        """Host frames stored before `before` (all when None) go out ahead of later orders."""
        while self.host_pending:
            host = self.host_pending[0]
            beats = (len(host.frame) + 7) // 8
            ready = host.cycle + beats + HOST_STORE_CYCLES
            if before is not None and ready >= before:
                return
            self.host_pending.pop(0)
            frame = host.frame
            if host.patch and host.session in self.session_state:
                frame = order.patch_host_frame(frame, self.session_state[host.session]["snd_nxt"])
                advance = order.tcp_payload_length(frame)
                sstate = self.session_state[host.session]
                sstate["snd_nxt"] = (sstate["snd_nxt"] + advance) & 0xFFFFFFFF
            start = max(self.port_free, ready)
            words = order.frame_words(order.with_fcs(frame)) + 1 + HOST_MARGIN
            if self.reset_at is not None and start >= self.reset_at:
                continue
            expected = ExpectedOrder(f"host frame session {host.session}", frame, host.session,
                                     tag="host")
            self.expected.orders.append(expected)
            if self.reset_at is not None and start + words > self.reset_at:
                expected.aborted = True
                continue
            self.port_free = start + words

    def run_segment(self, transfers):
        cfg_channels = self.config.get("channels", [])
        seq_field = self.config["extract"]["seq"]
        frames = [rx.receive(t, cfg_channels, seq_field, self.config.get("max_frame", 1518))
                  for t in transfers]
        matched = [f for f in frames if not f.ignored]
        arbiter = arb.Arbiter(cfg_channels)
        deliveries = arbiter.run(matched)
        self.stale_from = {}
        for cycle, channel, _ in arbiter.status_changes:
            self.stale_from.setdefault(channel, cycle)
        for epoch, delivery in enumerate(deliveries):
            self.run_epoch(epoch, delivery)
        self.arb_events(arbiter.events)

    def arb_events(self, events):
        """The arbiter's events in its own order: cycle, then source priority."""
        priority = {"FRAME_BAD": 0, "GAP": 2, "REPLAY": 3, "STALE": 4}
        ordered = sorted(events, key=lambda e: (e[1], priority[e[0]],
                                                 e[3].line if e[0] == "FRAME_BAD" else 0))
        for name, cycle, channel, detail in ordered:
            if name == "FRAME_BAD":
                reason = rx.reason_bits(detail.reasons)
                exact = detail.reasons == ["fcs"]
                self.event(name, "ARB", channel, flags=detail.line | (1 << 1),
                           aux=reason if exact else None, data0=detail.seq, data1=0)
            elif name == "REPLAY":
                self.event(name, "ARB", channel, flags=detail.line, data0=detail.seq, data1=0)
            elif name == "GAP":
                self.event(name, "ARB", channel, flags=0, data0=detail[0], data1=detail[1])
            else:
                self.event(name, "ARB", channel)

    def run_epoch(self, epoch, delivery):
        frame = delivery.frame
        if not self.port_known and delivery.open_cycle > self.port_free + IDLE_MARGIN:
            self.port_known = True
        self.market.begin()
        state = self.market.view()
        messages, msg_events = extract.extract(frame.payload, self.config["extract"])
        for name, offset in msg_events:
            if name in ("MSG_SHORT", "MSG_OVERRUN"):
                self.event(name, "EXTRACT")
        if not delivery.good and delivery.source == "live":
            # Beats after a bad verdict lose their bytes, so the last message may overrun
            self.event("MSG_OVERRUN", "EXTRACT", flags=0, optional=True)
        epoch_orders = []
        for message in messages:
            cycle0 = frame.payload_byte_cycle(message.price_end) if delivery.timed else None
            now = cycle0 if cycle0 is not None else delivery.open_cycle
            top = self.apply_book(message, state)
            if top is None:
                continue
            for pair, leg in self.slots(message.instrument):
                cfg = self.params(pair, now + LANE_ENTRY)
                pstate = state["pairs"][pair]
                mirror = pstate.leg_a if leg == "a" else pstate.leg_b
                mirror.bid, mirror.ask = top.bid, top.ask
                mirror.bid_valid, mirror.ask_valid = top.bid_valid, top.ask_valid
                before = self.market.committed["book"][message.instrument]
                mirror.committed_bid, mirror.committed_ask = before.bid, before.ask
                inhibited = bool({cfg["leg_a"], cfg["leg_b"]} & state["crossed"]) or any(
                    self.stale_from.get(self.instruments[i]["channel"], 1 << 62) <= now
                    for i in (cfg["leg_a"], cfg["leg_b"]))
                action, z40 = self.decide(cfg, pstate, now, inhibited)
                self.expected.decisions.append((pair, message.index, action, z40))
                if action == ACT_NONE:
                    continue
                pstate.armed = False
                legs = self.leg_orders(pair, cfg, pstate, action, state)
                if cfg["mode"] == MODE_SHADOW:
                    new_state = self.next_state(pstate, action, filled=True)
                    report, saturated = zmath.z_reported(z40)
                    self.event("SHADOW", "LANE", pair, flags=int(saturated),
                               aux=(new_state << 4) | action,
                               data0=report & ((1 << 64) - 1))
                    pstate.state = new_state
                    continue
                ok, reason = self.risk_ok(legs, pair)
                if not ok:
                    quantities = [leg_order["qty"] for leg_order in legs] + [0]
                    self.event("RISK_FAIL", "RISK", pair, flags=action,
                               data0=sum(RISK_REASON_BITS[r] for r in reason),
                               data1=(quantities[1] << 32) | quantities[0])
                    continue
                pstate.state = self.next_state(pstate, action, filled=False)
                for leg_order in legs:
                    session = self.instruments[leg_order["instrument"]]["session"]
                    entry = {"instrument": leg_order["instrument"],
                             "signed_qty": leg_order["qty"] if leg_order["side"] == BUY
                             else -leg_order["qty"], "live": True, "pair": pair,
                             "session": session, "leg": leg_order, "cycle0": cycle0,
                             "label": f"pair {pair} leg {leg_order['leg']} msg {message.index} "
                                      f"epoch {epoch}"}
                    self.queue.append(entry)
                    epoch_orders.append(entry)
        self.send(epoch_orders, delivery, epoch)
        self.market.close(delivery.good)

    @staticmethod
    def next_state(pstate, action, filled):
        if action in (ACT_ENTER_LONG, ACT_ENTER_SHORT):
            if filled:
                return LONG if action == ACT_ENTER_LONG else SHORT
            return ENTRY_PENDING
        if action == ACT_EXIT:
            return FLAT if filled else EXIT_PENDING
        return pstate.state

    def take_ip_id(self, session):
        """Every frame that starts uses the session's IPv4 ID, an aborted one included."""
        sstate = self.session_state[session]
        sstate["ip_id"] = (sstate["ip_id"] + 1) & 0xFFFF

    def order_aux(self, entry):
        return entry["pair"] | (entry["session"] << 8) | (entry["instrument"] << 16)

    def send(self, entries, delivery, epoch):
        """Start cycles, aborts at a bad verdict and commits, as the order builder gives them."""
        verify = self.config["channels"][delivery.frame.channel].get("verify", False)
        verdict = delivery.close_cycle
        unverified_events = []
        self.send_entries(entries, delivery, epoch, verify, verdict, unverified_events)

        # The bad verdict comes after every standing order's ORDER_SENT
        for order_id, aux in unverified_events:
            self.event("UNVERIFIED_SEND", "ORDER", order_id & 0xFFFF, flags=0, aux=aux,
                       data1=order_id)

    def send_entries(self, entries, delivery, epoch, verify, verdict, unverified_events):
        for entry in entries:
            session = entry["session"]
            self.queue.remove(entry)
            entry["live"] = False
            if delivery.source == "replay" and not delivery.good:
                continue
            if verify and not delivery.good:
                continue

            # Start cycle: 26 after cycle 0 on an idle port, 18 after the previous order's start
            known = entry["cycle0"] is not None and self.port_known
            if known:
                push = entry["cycle0"] + RISK_PUSH
                start = max(push + ORDER_START, self.port_free)
                if verify:
                    start = max(start, verdict + VERIFY_START)
            else:
                start = max(self.port_free, delivery.open_cycle + UNKNOWN_START)
            self.flush_host(start)
            if known and start < self.port_free:
                start = self.port_free
            fcs_cycle = start + ORDER_FCS_WORD
            expected_start = start if known else None
            latency_from = entry["cycle0"] if known and not verify and start == (
                entry["cycle0"] + TICK_TO_TRADE) else None
            if self.reset_at is not None and start >= self.reset_at:
                continue

            # Bad verdict before the last FCS byte: dropped, cancelled or cut with the abort word
            if not delivery.good and verdict < fcs_cycle:
                if not known:
                    self.expected.model_notes.append(
                        f"{entry['label']}: bad verdict with an unknown start, outcome not checked")
                    self.port_known = False
                    continue
                if verdict <= start - CANCEL_WINDOW - 1:
                    self.expected.dropped_by_verdict += 1
                    continue
                order_id = self.order_id
                self.order_id += 1
                frame = self.build(entry["leg"], session, order_id)
                self.take_ip_id(session)
                if verdict >= start:
                    expected = ExpectedOrder(entry["label"], frame, session, aborted=True,
                                             start_cycle=start, epoch=epoch,
                                             lane=delivery.frame.transfer.lane,
                                             tag=delivery.frame.transfer.tag)
                    expected.abort_data_bytes = 8 * (verdict - start) + 4
                    self.expected.orders.append(expected)
                    self.port_free = verdict + ABORT_GAP
                else:
                    self.port_free = max(self.port_free, verdict + 1)
                    self.port_known = False
                self.expected.counters["ORDERS_ABORTED"] += 1
                self.event("ORDER_ABORT", "ORDER", order_id & 0xFFFF, flags=1,
                           aux=self.order_aux(entry), data1=(order_id, 0xFFFFFFFF))
                continue

            order_id = self.order_id
            self.order_id += 1
            frame = self.build(entry["leg"], session, order_id)
            self.take_ip_id(session)
            expected = ExpectedOrder(entry["label"], frame, session, start_cycle=expected_start,
                                     latency_from=latency_from, epoch=epoch,
                                     lane=delivery.frame.transfer.lane,
                                     tag=delivery.frame.transfer.tag)
            self.expected.orders.append(expected)
            self.port_free = start + ORDER_SPACING
            if self.reset_at is not None and start + ORDER_SPACING > self.reset_at:
                expected.aborted = True
                continue

            # The last FCS byte left: the order commits
            self.expected.counters["ORDERS_SENT"] += 1
            if latency_from is not None:
                self.expected.counters["FIRST_LATENCY"] = TICK_TO_TRADE
            sstate = self.session_state[session]
            sstate["snd_nxt"] = (sstate["snd_nxt"] + order.BODY_BYTES) & 0xFFFFFFFF
            self.positions[entry["instrument"]] += entry["signed_qty"]
            unverified = verdict > fcs_cycle
            flags = int(unverified) if known and abs(verdict - fcs_cycle) > 1 else None
            stamp_mask = 0xFFFFFFFF | ((0xFFFF << 48) if latency_from is not None else 0)
            self.event("ORDER_SENT", "ORDER", order_id & 0xFFFF, flags=flags,
                       aux=self.order_aux(entry),
                       data1=(order_id | (TICK_TO_TRADE << 48), stamp_mask))
            if not delivery.good:
                self.expected.counters["UNVERIFIED_SENDS"] += 1
                unverified_events.append((order_id, self.order_aux(entry)))
                self.market.committed["pairs"][entry["pair"]].state = HALTED
            if not known:
                self.port_known = False


def run(scenario):
    return Model(scenario).run()
