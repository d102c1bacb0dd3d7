"""Risk gate and pair commands at cycle level: kill, heartbeat, buckets, positions and timeouts."""

from . import engine, scenario
from .engine import (ACT_ENTER_LONG, ACT_ENTER_SHORT, BUY, ENTRY_PENDING, EXIT_PENDING, FLAT,
                     HALTED, LONG, SHORT)

# Main path cycles, counted from cycle 0 of the deciding price
POSITION_READ = 18
DECISION = 20
PAIR_BUCKET = 21
GATE = 22
PUSH = engine.RISK_PUSH
# From an order's start decision to its start word, and from the start word to its last FCS byte
START_WORD = 3
DONE = 16

# A body commit sums for 17 cycles and a header commit for 21 before its bank swaps in
STORE_LANDING = 60

# A timed register write is issued at its script cycle and has acted within this many cycles
HOST_LANDING = 12
# The lanes' timeout scan visits each of a lane's 64 rows once in this many cycles
SCAN = 64
SCAN_SLACK = 8

CMD_CONFIRM_FILL = 1
CMD_REJECT = 2
CMD_CLEAR_HALT = 3
CMD_FORCE_STATE = 4

CONTROL_KILL = 1 << 0
CONTROL_HEARTBEAT = 1 << 1

STATUS_STOPPED = 1 << 0
STATUS_LAPSED = 1 << 1


ModelError = engine.ModelError

# The gate's shared event queue takes the kill, lapse and parity events of one cycle in this order
STOP_EVENT_RANK = {"risk_fault_event": 0, "lapse": 1, "kill_event": 2}

# A pair table or global bucket write with bad parity raises EVT_PARITY two cycles after the
# window takes it, and every gate event is pushed into its queue the cycle after it is raised
TABLE_PARITY_RAISE = 2
EVENT_PUSH = 1


def timeline_order(action):
    return action["cycle"], STOP_EVENT_RANK.get(action["op"], 0)


def near(cycle, low, high):
    return low <= cycle <= high


class Stop:
    """One interval in which new orders are stopped, with the uncertainty of both of its ends.

    A tolerant stop answers None for an order start inside the uncertainty of its beginning,
    which the run itself then settles. An exact stop begins in one known cycle."""

    def __init__(self, reason, begin, end=None, tolerant=False, exact=False, pushed=None):
        self.reason = reason
        self.begin = begin
        self.end = end
        self.tolerant = tolerant
        self.exact = exact
        self.pushed = begin[1] if pushed is None else pushed

    def holds(self, cycle, what, settle=False):
        low, high = self.begin
        if near(cycle, low, high) and not self.exact:
            if self.tolerant and settle:
                return None
            raise ModelError(f"{what} in cycle {cycle} meets the {self.reason} start "
                             f"({low} to {high})")
        if cycle < low:
            return False
        if self.end is None:
            return True
        low, high = self.end
        if near(cycle, low, high):
            raise ModelError(f"{what} in cycle {cycle} meets the {self.reason} end "
                             f"({low} to {high})")
        return cycle < low


class RiskModel(engine.Model):
    def __init__(self, scenario, observed=None, landings=None):
        self.observed = observed
        self.landings = landings or {}
        self.start_log = []
        self.uncertain = []
        self.config = scenario.config
        self.timeline = sorted(scenario.config.get("timeline", []), key=timeline_order)
        self.stops = self.stop_schedule()

        # Stop events go in at the cycle they are pushed, w+1 for a kill and h+W+2 for a lapse
        pushed = [{"cycle": stop.pushed, "op": "lapse" if stop.reason == "heartbeat" else
                   "kill_event"} for stop in self.stops]
        self.timeline = sorted(self.timeline + pushed, key=timeline_order)
        self.slot_faults = self.slot_row_faults()
        self.timeline = sorted(self.timeline + [op for fault in self.slot_faults
                                                for op in fault["ops"]],
                               key=timeline_order)
        self.parity_pushes = None
        if landings is not None:
            self.timeline = self.placed_parity()
        self.snapshots = {}
        super().__init__(scenario)

    def clear(self):
        super().clear()
        # A period of one refills faster than actions can take, so only a stopped bucket counts
        risk = self.config.get("risk", {})
        unlimited = 1 << 40
        self.global_level = risk.get("global_level", unlimited)
        self.pair_levels = {p: risk.get("pair_level", unlimited) for p in range(256)}
        self.token_log = []
        self.token_orders = {}
        self.rates = {}
        self.message_cycles = []
        self.row_injects = []
        self.size_injects = []
        self.racing_adjusts = []
        self.bad_size_rows = {}
        self.bad_rows = {}
        self.row_inhibit = set()
        self.row_cleared = set()
        self.entry_inhibit = set()
        self.mirror_injects = []
        self.remap_versions = {}
        self.hold_ends = {}
        self.armed_legs = []
        self.bad_legs = {}
        self.lane_parity_errors = [0] * engine.NUM_LANES
        self.delivery = None
        self.message_now = 0
        self.filling = {}
        self.gate_cycles = []
        self.fail_reasons = []
        self.last_close = None
        self.position_log = []
        self.pass_count = 0
        self.fail_count = 0
        self.pending_actions = list(self.timeline)
        self.current = None
        self.fired_timeouts = []
        self.starts = []

    # Kill and heartbeat: every interval of stopped orders, from the timeline and the cycles in
    # which the risk window took the writes, where the run gives them. The switch is set from
    # w+1 and the lapse shows from h+W+2, and both stop what the gate decides from that cycle.
    def stop_schedule(self):
        stops = []
        kill = None
        heartbeat_on = False
        window = self.config.get("risk", {}).get("heartbeat_window", 0)
        last_beat = None
        beat_tolerant = False
        lapse = None
        beat_taken = None
        for action in self.timeline:
            cycle = action["cycle"]
            landing = (cycle, cycle + HOST_LANDING)
            taken = self.landings.get((action["op"], cycle))
            if lapse is None and heartbeat_on and last_beat is not None:
                lapse = self.lapse(last_beat, beat_taken, window, beat_tolerant)
                if lapse.begin[0] < cycle:
                    stops.append(lapse)
                else:
                    lapse = None
            if action["op"] == "control":
                value = action["value"]
                if value & CONTROL_KILL and kill is None:
                    if taken is None:
                        kill = Stop("kill", landing, tolerant=action.get("tolerant", False),
                                    pushed=cycle)
                    else:
                        kill = Stop("kill", (taken + 1, taken + 1), exact=True)
                    stops.append(kill)
                elif not value & CONTROL_KILL and kill is not None:
                    kill.end = landing
                    kill = None
                heartbeat_on = bool(value & CONTROL_HEARTBEAT)
            elif action["op"] == "heartbeat_window":
                window = action["value"]
            elif action["op"] == "heartbeat":
                last_beat = landing
                beat_taken = taken
                beat_tolerant = action.get("tolerant", False)
                if lapse is not None:
                    lapse.end = landing
                    lapse = None
        if lapse is None and heartbeat_on and last_beat is not None:
            stops.append(self.lapse(last_beat, beat_taken, window, False))
        return stops

    def placed_parity(self):
        """An EVT_PARITY tied to a host write of the pair table or the global bucket is pushed
        in g+3, g being the cycle the risk window took the write. The cases that tie them tie
        every EVT_PARITY of the gate, so the run's parity pulses can be checked against the list.
        The generator has no landings and leaves these events at their script cycles."""
        ops = [a for a in self.timeline if a["op"] == "risk_fault_event"]
        tied = [a for a in ops if "write" in a]
        if not tied:
            return self.timeline
        if len(tied) != len(ops):
            raise ModelError("a case ties either every EVT_PARITY of the gate to its write or none")
        moved = {}
        for op in tied:
            taken = self.landings.get((op["write"], op["cycle"]))
            if taken is None:
                raise ModelError(f"EVT_PARITY of the {op['write']} write of cycle {op['cycle']}: "
                                 "the run does not show the write taken")
            moved[id(op)] = dict(op, cycle=taken + TABLE_PARITY_RAISE + EVENT_PUSH)
        self.parity_pushes = sorted(op["cycle"] for op in moved.values())
        return sorted([moved.get(id(a), a) for a in self.timeline], key=timeline_order)

    @staticmethod
    def lapse(last_beat, taken, window, tolerant):
        if taken is not None:
            return Stop("heartbeat", (taken + window + 2, taken + window + 2), exact=True)
        return Stop("heartbeat", (last_beat[0] + window + 1, last_beat[1] + window + 1),
                    tolerant=tolerant)

    def stopped(self, cycle, what):
        return {stop.reason for stop in self.stops if stop.holds(cycle, what)}

    # Host actions that change state, taken in cycle order as the traffic reaches them
    def advance(self, cycle):
        self.scan_timeouts(cycle)
        while self.pending_actions and self.pending_actions[0]["cycle"] <= cycle:
            action = self.pending_actions.pop(0)
            self.scan_timeouts(action["cycle"])
            handler = getattr(self, "host_" + action["op"], None)
            if handler is not None:
                handler(action)

    def pair_copies(self, pair):
        return self.market.trigger_copies(pair)

    def host_kill_event(self, action):
        self.stop_event("KILL")

    def host_lapse(self, action):
        self.stop_event("HEARTBEAT_LAPSE")

    def stop_event(self, name):
        self.event(name, "RISK", 0, flags=0, aux=0, data0=0, data1=0)

    def host_global_period(self, action):
        self.set_period(action, None)

    def host_pair_period(self, action):
        self.set_period(action, "pair")

    def set_period(self, action, which):
        """Period 1 fills the bucket at once; a later period of 0 freezes it full."""
        risk = self.config["risk"]
        depth = risk["pair_depth"] if which else risk["global_depth"]
        cycle = action["cycle"]
        if action["value"] == 1:
            self.filling[which] = cycle
            level = 1 << 40
        elif action["value"] == 0:
            since = self.filling.get(which)
            if since is not None and cycle - since < depth + 2 * HOST_LANDING:
                raise ModelError(f"bucket stopped at {cycle} before it is full")
            level = depth
            self.filling[which] = None
        else:
            raise ModelError("the model knows bucket periods of 0 and 1 only")
        if which:
            self.pair_levels = {p: level for p in self.pair_levels}
        else:
            self.global_level = level
        self.token_log.append((cycle, "set", which, level))
        self.token_log.append((cycle + HOST_LANDING + depth + 2, "settled", which, level))

    def host_adjust(self, action):
        low = action["cycle"]
        if action.get("race"):
            # An adjust may meet an order's start or done in the update stage. Either order of
            # the two gives the same sum, and a position check it meets must not depend on it.
            self.racing_adjusts.append((low, action["instrument"], action["qty"]))
        else:
            self.check_quiet(low, f"adjust of instrument {action['instrument']}")
        self.positions[action["instrument"]] += action["qty"]
        self.position_log.append((low + HOST_LANDING, action["instrument"], action["qty"]))

    def host_command(self, action):
        pair = action["pair"]
        cycle = action["cycle"]
        params = self.params(pair, cycle)
        for pstate in self.pair_copies(pair):
            self.apply_command(pstate, params, action["command"], action.get("state"), cycle)

    def apply_command(self, pstate, params, command, state, cycle):
        direction = LONG if getattr(pstate, "direction", 0) >= 0 else SHORT
        if command == CMD_CONFIRM_FILL:
            if pstate.state == ENTRY_PENDING:
                pstate.state = direction
                pstate.deadline = None
            elif pstate.state == EXIT_PENDING:
                pstate.state = FLAT
                pstate.armed = False
                pstate.deadline = None
                self.start_cooldown(pstate, params, cycle)
        elif command == CMD_REJECT:
            if pstate.state == ENTRY_PENDING:
                pstate.state = FLAT
                pstate.armed = False
                pstate.deadline = None
            elif pstate.state == EXIT_PENDING:
                pstate.state = direction
                pstate.deadline = None
        elif command == CMD_CLEAR_HALT:
            if pstate.state == HALTED:
                pstate.state = FLAT
                pstate.armed = False
                pstate.deadline = None
                pstate.cooldown_window = None
        elif command == CMD_FORCE_STATE:
            if state == HALTED:
                pstate.state = HALTED
                return
            pstate.state = state
            pstate.armed = False
            pstate.deadline = None
            if state in (LONG, SHORT):
                pstate.direction = 1 if state == LONG else -1
            if state in (ENTRY_PENDING, EXIT_PENDING) and params["pending_timeout"]:
                pstate.deadline = cycle + params["pending_timeout"]
                # The timeout starts in the cycle that answers the write
                pstate.deadline_span = (pstate.deadline, pstate.deadline + HOST_LANDING)

    def start_cooldown(self, pstate, params, cycle):
        low = cycle + params["cooldown"]
        pstate.cooldown_window = (low, low + HOST_LANDING + SCAN + SCAN_SLACK)

    # Pending timeouts, found by the scan up to one sweep late
    def scan_timeouts(self, cycle):
        due = []
        for pair, pstate in self.market.committed["pairs"].items():
            deadline = getattr(pstate, "deadline", None)
            if deadline is None or pstate.state not in (ENTRY_PENDING, EXIT_PENDING):
                continue
            if cycle > deadline + SCAN + SCAN_SLACK:
                span = getattr(pstate, "deadline_span", (deadline, deadline))
                due.append((deadline, pair, pstate.state, span))
        origin = self.lane_count_origin()
        for deadline, pair, pending, (low, high) in sorted(due):
            for copy_state in self.pair_copies(pair):
                if copy_state.state in (ENTRY_PENDING, EXIT_PENDING):
                    copy_state.state = HALTED
                    copy_state.deadline = None
            self.fired_timeouts.append((pair, deadline))
            # Data0 is the deadline in the lane's count and data1 the count of the scan's visit,
            # 0 to SCAN - 1 cycles after it
            low, high = low - origin, high - origin
            data0 = low & 0xFFFFFFFF if low == high else engine.Span(low, high)
            self.event("PENDING_TIMEOUT", "LANE", pair, flags=0, aux=pending, data0=data0,
                       data1=engine.Span(low, high + SCAN - 1))

    def lane_count_origin(self):
        """Port cycle in which the lanes' cycle count is 0. With rst_n high from cycle r, the
        synchronized reset deasserts in cycle r + 2, where the count still holds its reset value,
        and the count moves on from the next edge."""
        releases = [release for _, release in sorted(self.scenario.resets)]
        release = releases[self.segment - 1] if self.segment else scenario.FIRST_RELEASE
        return scenario.first_ready_cycle(release) - 1

    def host_snapshot(self, action):
        if not self.frames_open(action["cycle"]) and self.last_close is not None and \
                action["cycle"] <= self.last_close + 2:
            raise ModelError(f"snapshot {action['name']} at {action['cycle']} meets the verdict "
                             f"in cycle {self.last_close}")
        pairs = {pair: (pstate.state, getattr(pstate, "direction", 0))
                 for pair, pstate in self.market.committed["pairs"].items()}
        self.snapshots[action["name"]] = {"cycle": action["cycle"], "pairs": pairs,
                                          "pass": self.pass_count, "fail": self.fail_count}

    def check_quiet(self, cycle, what):
        """Nothing the model orders by cycle may fall inside a host write's landing window."""
        for start in self.starts:
            if near(start - START_WORD, cycle - 1, cycle + HOST_LANDING + 1):
                raise ModelError(f"{what} at {cycle} meets an order start decision")

    # Book parity: a bad row reads as empty and inhibits the instrument until BOOK_CLEAR, a bad
    # instrument entry drops every token on it until the entry is committed again
    def message_cycle(self, message):
        delivery = self.delivery
        if delivery.timed:
            return delivery.frame.payload_byte_cycle(message.price_end)
        return delivery.open_cycle

    def apply_book(self, message, state):
        now = self.message_cycle(message)
        self.message_now = now
        instrument = message.instrument
        self.message_cycles.append((now, instrument))
        # Only the price token of a message reports an entry fault
        entry_fault = self.store_bad("inst_commit", instrument, now + 5, f"token on {instrument}")
        if entry_fault == "slots_both":
            self.event("PARITY", "BOOK", instrument, flags=4, data0=0, data1=0)
            return None
        if entry_fault in ("slots", "slots_copy"):
            # One copy of the route part fails: the other is used, and the token is merged and
            # sent with inhibit, its EVT_PARITY in place of EVT_BAND or EVT_CROSSED
            events = len(self.expected.events)
            top = self.apply_trusted(message, state, now)
            book = {engine.CODE["BAND"], engine.CODE["CROSSED"]}
            self.expected.events[events:] = [e for e in self.expected.events[events:]
                                             if e.code not in book]
            self.event("PARITY", "BOOK", instrument, flags=4, data0=0, data1=0)
            if top is not None:
                self.entry_inhibit.add(instrument)
                state["crossed"].add(instrument)
            return top
        return self.apply_trusted(message, state, now, entry_fault)

    def apply_trusted(self, message, state, now, entry_fault=None):
        instrument = message.instrument
        if entry_fault == "limits":
            # Not merged: the lanes get the row's view as it was, with inhibit set. The injection
            # also inverts the size path's band copy, so the size token is dropped with an
            # EVT_PARITY of its own, first only when its token was shown first.
            price = dict(flags=2, data0=0, data1=0)
            size = dict(flags=0xA, data0=0, data1=0)
            size_first = self.token.size_shown < self.token.shown
            for fields in (size, price) if size_first else (price, size):
                self.event("PARITY", "BOOK", instrument, **fields)
            self.entry_inhibit.add(instrument)
            state["crossed"].add(instrument)
            return state["book"][instrument]
        if instrument in self.entry_inhibit:
            self.entry_inhibit.discard(instrument)
            top = state["book"][instrument]
            if not (top.bid_valid and top.ask_valid and top.bid >= top.ask):
                state["crossed"].discard(instrument)
        for inject in [c for c in self.row_injects if c < now]:
            # Sizes are written in their own array, so nothing rewrites the price row
            self.row_injects.remove(inject)
            self.bad_rows[instrument] = now
        if instrument in self.bad_rows and now > self.bad_rows[instrument] + 3:
            del self.bad_rows[instrument]
            self.event("PARITY", "BOOK", instrument, flags=1, data0=0, data1=0)
            for book in (self.market.committed["book"], state["book"]):
                book[instrument] = engine.Top()
            self.row_inhibit.add(instrument)
        if instrument in self.row_cleared:
            self.row_cleared.discard(instrument)
            self.row_inhibit.discard(instrument)
        # A bad size row reads as zero sizes and is written back good by the token that finds
        # it. The lanes are not told.
        for inject in [c for c in self.size_injects if c < now]:
            self.size_injects.remove(inject)
            self.bad_size_rows[instrument] = now
        if instrument in self.bad_size_rows and now > self.bad_size_rows[instrument] + 3:
            del self.bad_size_rows[instrument]
            self.event("PARITY", "BOOK", instrument, flags=8, data0=0, data1=0)
            for book in (self.market.committed["book"], state["book"]):
                book[instrument].bid_size = 0
                book[instrument].ask_size = 0
        top = super().apply_book(message, state)
        if top is not None and instrument in self.row_inhibit:
            state["crossed"].add(instrument)
        return top

    def host_book_inject(self, action):
        for now, _ in self.message_cycles:
            if near(now + 8, action["cycle"] - 1, action["cycle"] + HOST_LANDING):
                raise ModelError(f"row injection at {action['cycle']} meets a token")
        self.row_injects.append(action["cycle"] + HOST_LANDING)

    def host_size_inject(self, action):
        for now, _ in self.message_cycles:
            if near(now + 8, action["cycle"] - 1, action["cycle"] + HOST_LANDING):
                raise ModelError(f"size row injection at {action['cycle']} meets a token")
        self.size_injects.append(action["cycle"] + HOST_LANDING)

    def host_book_clear(self, action):
        instrument = action["instrument"]
        self.market.committed["book"][instrument] = engine.Top()
        self.market.book.pop(instrument, None)
        self.market.crossed.pop(instrument, None)
        self.market.committed["crossed"].discard(instrument)
        if instrument in self.row_inhibit:
            self.row_cleared.add(instrument)

    # Lane parity: a bad bank, mirror leg or limit entry stops the message on its own pair
    def lane_parity(self, pair, cfg, pstate, now):
        """Returns the RAM bits of the parity errors the message meets."""
        bits = 0
        if self.store_bad("param_bank", pair, now + engine.LANE_ENTRY, f"message of pair {pair}"):
            bits |= 2
        if self.store_bad("lane_limits", pair, now + engine.LANE_ENTRY,
                          f"message of pair {pair}"):
            bits |= 4
        for leg in self.bad_legs.pop(pair, ()):
            bits |= 1
            mirror = pstate.leg_a if leg == "a" else pstate.leg_b
            mirror.bid_valid = mirror.ask_valid = False
            _, stored = self.market.mirror_read(pair, leg)
            stored.bid_valid = stored.ask_valid = False
        return bits

    # Leg remaps: the pair is held from the first commit to the refresh, then trades on the new
    # instrument's prices, limits and position
    def params(self, pair, now):
        self.param_pair = pair
        params = super().params(pair, now)
        for remap in self.config.get("remaps", []):
            if remap["pair"] != pair:
                continue
            if near(now, remap["begin"], remap["cycle"]):
                raise ModelError(f"message of pair {pair} in cycle {now} meets its remap")
            if now > remap["cycle"]:
                params = dict(params, **{"leg_" + remap["leg"]: remap["instrument"]})
        return params

    def slots(self, instrument):
        now = self.message_now + engine.LANE_ENTRY
        found = []
        for pair in sorted(self.pairs_cfg, key=lambda p: p % engine.NUM_LANES):
            # A remap only meets the messages of the instruments it moves between
            legs = {self.pairs_cfg[pair]["leg_a"], self.pairs_cfg[pair]["leg_b"]}
            legs |= {r["instrument"] for r in self.config.get("remaps", []) if r["pair"] == pair}
            if instrument not in legs:
                continue
            params = self.params(pair, now)
            if params["leg_a"] == instrument:
                found.append((pair, "a"))
            if params["leg_b"] == instrument:
                found.append((pair, "b"))
        return found

    def host_remap(self, action):
        """The refresh writes the new instrument's view and committed top into the leg."""
        instrument = action["instrument"]
        view = self.market.book_read(instrument)
        committed = self.market.committed["book"][instrument]
        mirror = engine.Top(view.bid, view.ask, view.bid_size, view.ask_size, view.bid_valid,
                            view.ask_valid, committed.bid, committed.ask)
        self.market.mirror_write(action["pair"], action["leg"], self.market.book_owner(instrument),
                                 mirror)

    # Remap hold: a leg moved while frames it depended on are open holds its pair, as if marked,
    # until the last of them has its verdict. The model collects the versions' ids at the mark and
    # the open frames that wrote the old instrument before it. Tokens of the new instrument
    # before the refresh would be collected too, which the model does not follow.
    def host_remap_mark(self, action):
        ids = set().union(*[mask for mask, _ in self.market.versions[action["pair"]]])
        self.remap_versions[(action["pair"], action["cycle"])] = ids

    def remap_hold_end(self, remap):
        key = (remap["pair"], remap["mark"])
        if key in self.hold_ends:
            return self.hold_ends[key]
        mark = remap["mark"]
        collected = set(self.remap_versions.get(key, set()))
        for token in self.tokens:
            instrument = token.message.instrument
            if instrument == remap["instrument"] and mark - 2 <= token.shown <= remap["cycle"]:
                raise ModelError(f"a token on {instrument} in cycle {token.shown} comes before "
                                 "its refresh")
            if instrument != remap["old"]:
                continue
            if near(token.shown + engine.LANE_READ, mark - 4, mark + HOST_LANDING):
                raise ModelError(f"a token on {instrument} in cycle {token.shown} meets the "
                                 f"mark of pair {remap['pair']}")
            delivery = token.delivery
            if token.shown + engine.LANE_READ < mark and delivery.epoch is not None and \
                    delivery.open_cycle <= mark < delivery.close_cycle:
                collected.add(delivery.index)
        closes = [self.verdicts[index][0] for index in collected if index in self.verdicts]
        end = max(closes) if closes and max(closes) > mark else None
        self.hold_ends[key] = end
        return end

    def remap_held(self, pair, now):
        for remap in self.config.get("remaps", []):
            if remap["pair"] != pair or "mark" not in remap or now <= remap["cycle"]:
                continue
            end = self.remap_hold_end(remap)
            if end is None:
                continue
            if near(now + DECISION, end - 2, end + 2):
                raise ModelError(f"decision of pair {pair} in cycle {now + DECISION} meets the "
                                 f"end of its remap hold in {end}")
            if now + DECISION < end:
                return True
        return False

    def remap_status_at(self, pair, cycle):
        """PAIR_STATUS bits 29 to 31: the leg's remap mark and the hold."""
        value = 0
        for remap in self.config.get("remaps", []):
            if remap["pair"] != pair or "mark" not in remap:
                continue
            mark, commit, done = remap["mark"], remap["commit"], remap["cycle"]
            end = self.remap_hold_end(remap)
            edges = [(mark - 2, mark + HOST_LANDING + 2), (commit - 2, done + 2)]
            if end is not None:
                edges.append((end - HOST_LANDING - 2, end + 2))
            for low, high in edges:
                if near(cycle, low, high):
                    raise ModelError(f"PAIR_STATUS read of pair {pair} at {cycle} meets its "
                                     f"remap ({low} to {high})")
            if mark < cycle < commit:
                value |= 1 << (29 if remap["leg"] == "a" else 30)
            if end is None and mark < cycle < done:
                raise ModelError(f"PAIR_STATUS read of pair {pair} at {cycle}: a mark without "
                                 "open frames is not modelled")
            if end is not None and mark < cycle < end:
                value |= 1 << 31
        return value

    def host_mirror_inject(self, action):
        self.mirror_injects.append(action)

    # Pair lane decision: cooldown window, then the engine's exact compares
    def decide(self, cfg, pstate, now, inhibited=False):
        self.advance(now + DECISION - 1)
        self.current = (cfg, now)
        # The engine asks for the pair's parameters just before each decision
        pair = self.param_pair
        for inject in list(self.mirror_injects):
            if inject["cycle"] + HOST_LANDING < now and inject["pair"] == pair:
                self.mirror_injects.remove(inject)
                self.armed_legs.append((pair, inject["leg"], now))
        for armed in [a for a in self.armed_legs if a[0] == pair and a[2] < now]:
            self.armed_legs.remove(armed)
            self.bad_legs.setdefault(pair, []).append(armed[1])
        if self.remap_held(pair, now):
            return engine.ACT_NONE, None
        bits = self.lane_parity(pair, cfg, pstate, now)
        if bits:
            self.event("PARITY", "LANE", pair, flags=0, aux=bits, data0=0)
            self.lane_parity_errors[pair % engine.NUM_LANES] += 1
            return engine.ACT_NONE, None
        deadline = getattr(pstate, "deadline", None)
        if deadline is not None and pstate.state in (ENTRY_PENDING, EXIT_PENDING) and near(
                now + DECISION, deadline, deadline + SCAN + SCAN_SLACK):
            raise ModelError(f"decision in cycle {now + DECISION} inside the timeout scan after "
                             f"{deadline}")
        window = getattr(pstate, "cooldown_window", None)
        if window is not None:
            if near(now + DECISION, window[0], window[1]) and pstate.state == FLAT:
                raise ModelError(f"decision in cycle {now + DECISION} inside the cooldown end "
                                 f"{window}")
            pstate.cooldown_until = window[1] - DECISION + 1
        return super().decide(cfg, pstate, now, inhibited)

    def next_state(self, pstate, action, filled):
        new_state = engine.Model.next_state(pstate, action, filled)
        cfg, now = self.current
        if action == ACT_ENTER_LONG:
            pstate.direction = 1
        elif action == ACT_ENTER_SHORT:
            pstate.direction = -1
        if new_state in (ENTRY_PENDING, EXIT_PENDING) and cfg["pending_timeout"]:
            pstate.deadline = now + DECISION + cfg["pending_timeout"]
            pstate.deadline_span = (pstate.deadline, pstate.deadline)
        return new_state

    def event(self, name, unit, ident=None, optional=False, **fields):
        """A lead-leg action still carries the pair's leg B quantity in its leg B order."""
        if name == "RISK_FAIL" and self.current is not None:
            cfg, _ = self.current
            fields["data1"] = (cfg["qty_b"] << 32) | cfg["qty_a"]
        super().event(name, unit, ident, optional, **fields)

    # Gate: lane pre-checks, then tokens, kill and heartbeat
    def risk_ok(self, orders, pair):
        cfg, now = self.current
        ok, reasons = super().risk_ok(orders, pair)
        reasons = set(reasons)
        # Queued orders of the other side give no credit to the position check
        reasons.discard("position")
        if self.position_fails(orders, now):
            reasons.add("position")
        # The collar is centred on each leg's committed top, and a leg with none fails it
        reasons.discard("collar")
        if self.collar_fails(orders):
            reasons.add("collar")
        # A token is one leg order, charged when its FCS leaves and back when it is dropped
        legs = len(orders)
        if self.free_tokens(now, pair) < legs:
            reasons.add("pair_tokens")
        if self.free_tokens(now, None) < legs:
            reasons.add("global_tokens")
        reasons |= self.stopped(now + GATE, f"pair {pair} gate check")
        if self.parity_stopped(pair, now + PAIR_BUCKET):
            reasons.add("inhibit")
        self.gate_cycles.append((now + GATE, not reasons))
        self.fail_reasons.append(set(reasons))
        if reasons:
            self.fail_count += 1
            return False, reasons
        self.pass_count += 1
        for leg in orders:
            self.token_orders[(pair, now, leg["leg"])] = {
                "pair": pair, "push": now + PUSH, "end": None, "done": None}
        return True, reasons

    # Buckets charged on send: a check sees the committed level less every promised order
    def bucket_level(self, cycle, pair, what, datapath=False):
        """Committed level at `cycle`: the last fill, less the orders sent since, plus the pair's
        own refills when its row runs at a rate. A gate check (`datapath`) and an order's charge
        are both exact, so only a host read needs the wide window around a charge."""
        level, since, depth = 1 << 40, -1, None
        for when, kind, who, value in sorted(self.token_log, key=lambda t: t[0]):
            if kind != "set" or when >= cycle:
                continue
            if (pair is None and who is None) or (pair is not None and who in ("pair", pair)):
                if value is None:
                    value = self.pair_depth(pair)
                level, since, depth = value, when, value
        changes = []
        for record in self.token_orders.values():
            done = record["done"]
            if done is None or (pair is not None and record["pair"] != pair):
                continue
            if since <= done < cycle + HOST_LANDING + 2:
                changes.append((done, -1))
        rate = self.rates.get(pair) if pair is not None else None
        if rate is not None:
            written, period = rate
            refill = written + period
            while refill < cycle + HOST_LANDING + 2:
                if refill > since:
                    changes.append((refill, +1))
                refill += period
        changes.sort()
        for index, (when, step) in enumerate(changes):
            margin = 2 if datapath and step < 0 else HOST_LANDING + 2
            if near(when, cycle - margin, cycle + margin):
                raise ModelError(f"{what} in cycle {cycle} meets a bucket change at {when}")
            if step > 0 and any(abs(other - when) <= 2 * HOST_LANDING
                                for other, other_step in changes[:index] + changes[index + 1:]
                                if other_step < 0):
                raise ModelError(f"a refill at {when} meets an order sent next to it")
            if when >= cycle:
                break
            level = min(depth, level + 1) if step > 0 else max(0, level - 1)
        return level

    def free_tokens(self, now, pair):
        check = now + PAIR_BUCKET
        level = self.bucket_level(check, pair, f"bucket check of pair {pair}", datapath=True)
        promised = 0
        for record in self.token_orders.values():
            if pair is not None and record["pair"] != pair:
                continue
            if record["push"] > now + PUSH or (pair is not None and record["push"] == now + PUSH):
                continue
            if record["end"] is not None and record["end"] < check:
                continue
            if record["done"] is not None and record["done"] < check:
                continue
            promised += 1
        return level - promised

    def pair_depth(self, pair):
        risk = self.config["risk"]
        return risk.get("pair_rows", {}).get(str(pair), (1, risk.get("pair_depth")))[1]

    def host_pair_row(self, action):
        """A pair row written with a period of 0 freezes the pair full at its depth."""
        self.token_log.append((action["cycle"], "set", action["pair"], action["depth"]))

    def host_pair_rate(self, action):
        """A pair row written with a period: full at its depth, then one token a period."""
        pair = action["pair"]
        self.rates[pair] = (action["cycle"], action["period"])
        self.token_log.append((action["cycle"], "set", pair, action["depth"]))

    def token_end(self, entry, end=None, done=None):
        record = self.token_orders.get((entry.pair, entry.now, entry.leg["leg"]))
        if record is not None:
            record["end"], record["done"] = end, done

    def parity_stopped(self, pair, cycle):
        """Risk table faults stop the pairs they name, from their detection to their repair."""
        stopped = False
        for action in self.timeline:
            if action["op"] != "risk_fault":
                continue
            if action["pairs"] != "all" and pair not in action["pairs"]:
                continue
            begin, end = action["cycle"], action["end"]
            slack = 0 if action.get("exact") else HOST_LANDING
            if near(cycle, begin - 1, begin + slack) or near(cycle, end - 1, end + HOST_LANDING):
                raise ModelError(f"gate check of pair {pair} in cycle {cycle} meets a parity "
                                 f"fault from {begin} to {end}")
            if begin < cycle < end:
                stopped = True
        return stopped

    # Slot rows of the gate, kept twice. A bad copy is found by the next update of the
    # instrument (an adjust or a slot update), and every later update reports it again. With one
    # good copy the row still names its pairs, so only those stop, until the book's next slot
    # update. With both copies bad every pair stops until the host clears PARITY_FAULT bit 0.
    def slot_row_faults(self):
        faults = []
        rows = {}
        for action in self.timeline:
            op = action["op"]
            cycle = action["cycle"]
            if op == "slot_update":
                instrument = action["instrument"]
                row = rows.pop(instrument, None)
                if row is not None:
                    row["ops"].append({"cycle": cycle, "op": "risk_fault_event"})
                    if row["begin"] is None:
                        row["begin"] = cycle
                    if row["copies"] == 1:
                        row["end"] = cycle
                    else:
                        row["written"] = cycle
                if action.get("inject"):
                    if row is not None and row["copies"] == 2:
                        raise ModelError(f"slot row of {instrument} injected again before the "
                                         "fault is cleared")
                    row = {"instrument": instrument, "copies": action["inject"], "begin": None,
                           "end": None, "written": None, "ops": [], "injected": cycle}
                    rows[instrument] = row
                    faults.append(row)
            elif op == "adjust" and action["instrument"] in rows:
                row = rows[action["instrument"]]
                row["ops"].append({"cycle": cycle, "op": "risk_fault_event"})
                if row["begin"] is None:
                    row["begin"] = cycle
            elif op == "parity_fault_clear":
                for row in faults:
                    if row["copies"] == 2 and row["written"] is not None and row["end"] is None:
                        row["end"] = cycle
        for row in faults:
            if row["begin"] is None:
                continue
            if row["copies"] == 1:
                pairs = sorted(int(p) for p, cfg in self.config["pairs"].items()
                               if row["instrument"] in (cfg["leg_a"], cfg["leg_b"]))
                if any(remap["pair"] in pairs for remap in self.config.get("remaps", [])):
                    raise ModelError("a slot row fault on a remapped pair is not modelled")
            else:
                pairs = "all"
            row["pairs"] = pairs
            end = row["end"] if row["end"] is not None else 1 << 40
            row["ops"].append({"cycle": row["begin"], "op": "risk_fault", "end": end,
                               "pairs": pairs})
        return faults

    def slot_fault_check(self, instrument, cycle, what):
        """Orders done on a faulty row would find it too, which the model does not follow."""
        for row in self.slot_faults:
            end = row["end"] if row["end"] is not None else 1 << 40
            if row["instrument"] == instrument and row["injected"] - 1 <= cycle <= end + \
                    HOST_LANDING:
                raise ModelError(f"{what} in cycle {cycle} meets the faulty slot row of "
                                 f"{instrument}")

    def slot_stop_at(self, cycle, pair):
        """PAIR_LEVEL bit 16 of a pair stopped by a slot row with one bad copy."""
        for row in self.slot_faults:
            if row.get("pairs") in (None, "all") or pair not in row["pairs"]:
                continue
            end = row["end"] if row["end"] is not None else 1 << 40
            for edge in (row["begin"], end):
                if near(cycle, edge - 2, edge + HOST_LANDING + 2):
                    raise ModelError(f"PAIR_LEVEL read of pair {pair} at {cycle} meets a slot "
                                     f"row edge at {edge}")
            if row["begin"] < cycle < end:
                return 1 << 16
        return 0

    def slot_fault_word(self, cycle):
        """PARITY_FAULT bit 0 (both copies bad) and bit 2 (a pair stopped by a slot row)."""
        value = 0
        for row in self.slot_faults:
            if row.get("pairs") is None:
                continue
            end = row["end"] if row["end"] is not None else 1 << 40
            for edge in (row["begin"], end):
                if near(cycle, edge - 2, edge + HOST_LANDING + 2):
                    raise ModelError(f"PARITY_FAULT read at {cycle} meets a slot row edge at "
                                     f"{edge}")
            if row["begin"] < cycle < end:
                value |= 1 if row["pairs"] == "all" else 1 << 2
        return value

    def host_risk_fault_event(self, action):
        self.stop_event("PARITY")

    def collar_fails(self, orders):
        """Both legs are measured from their committed tops, which the book's committed rows hold
        for the message's own leg and for the other leg's last verified message alike."""
        fails = False
        for leg in orders:
            top = self.market.committed["book"][leg["instrument"]]
            if not top.bid or not top.ask:
                fails = True
                continue
            collar = self.instruments[leg["instrument"]]["limits"]["collar"]
            if abs(2 * leg["price"] - (top.bid + top.ask)) > collar:
                fails = True
        return fails

    def position_fails(self, orders, now):
        """A queued order never gives credit: a buy adds the queued buys of its instrument to the
        committed position, a sell the queued sells."""
        fails = False
        queue = self.queued(now + POSITION_READ)
        for leg in orders:
            instrument = leg["instrument"]
            buy = leg["side"] == BUY
            limit = self.instruments[instrument]["limits"]["max_position"]
            queued = 0
            for entry in queue:
                if entry.instrument != instrument:
                    continue
                if (entry.signed_qty > 0) == buy:
                    queued += entry.signed_qty
            for change, changed, qty in self.position_log:
                if changed == instrument and (qty > 0) != buy and near(
                        change, now + POSITION_READ - 2, now + POSITION_READ + 2):
                    raise ModelError(f"an order on {instrument} done in cycle {change} meets the "
                                     f"position sample of a message in cycle {now}")
            position = self.positions[instrument] + sum(
                qty for change, changed, qty in self.order_log
                if changed == instrument and change < now + POSITION_READ) + queued
            headroom = limit - position if buy else limit + position
            if headroom < leg["qty"]:
                fails = True
            for landing, changed, qty in self.racing_adjusts:
                if changed == instrument and near(landing, now + POSITION_READ - HOST_LANDING - 2,
                                                  now + POSITION_READ + 2):
                    outcomes = {room < leg["qty"] for room in (headroom, headroom + qty,
                                                                headroom - qty)}
                    if len(outcomes) > 1:
                        raise ModelError(f"adjust of {instrument} at {landing} decides the "
                                         f"position check of a message in cycle {now}")
        return fails

    def open_delivery(self, delivery):
        self.advance(delivery.open_cycle)
        super().open_delivery(delivery)

    def verdict_hook(self, delivery):
        self.last_close = delivery.close_cycle

    def run(self):
        expected = super().run()
        self.advance(self.scenario.end_cycle)
        expected.parity_pushes = self.parity_pushes
        deadlines = sorted(deadline for _, deadline in self.fired_timeouts)
        for first, second in zip(deadlines, deadlines[1:]):
            if second - first <= SCAN + SCAN_SLACK + HOST_LANDING:
                raise ModelError(f"timeouts at {first} and {second} may fire in either order")
        expected.start_log = self.start_log
        return expected

    # Order builder: kill and lapse stop pushes and starts, parity cancels a start
    def push_allowed(self, entry):
        if entry.known and self.stopped(entry.push, f"{entry.label} push"):
            self.token_end(entry, end=entry.push)
            return False
        return True

    def start_check(self, entry, decision):
        if not entry.known or not self.port_known:
            return None
        start = decision + START_WORD
        what = entry.label
        if self.store_bad("body_commit", entry.instrument, start, what):
            flags, ident = 2, entry.instrument
        elif self.store_bad("header_commit", entry.session, start, what):
            flags, ident = 3, entry.session
        else:
            flags = None
        answers = [stop.holds(decision, f"{entry.label} start", settle=True)
                   for stop in self.stops]
        dropped = any(answers)
        if not dropped and None in answers:
            # A start that meets the landing of a kill write: the run shows which it was
            self.uncertain.append((entry.instrument, start))
            dropped = self.observed is None or start not in self.observed
        self.start_log.append((start, dropped))
        if dropped and flags is not None:
            raise ModelError(f"{entry.label}: kill and a parity cancel on one order")
        if dropped:
            self.token_end(entry, end=decision)
            return "drop"
        if flags is None:
            return None
        self.parity_errors = getattr(self, "parity_errors", 0) + 1
        for pstate in self.pair_copies(entry.pair):
            pstate.state = HALTED
            pstate.deadline = None
        self.starts.append(start)
        self.token_end(entry, end=start)
        return flags, ident, flags

    def order_done(self, entry):
        if entry.outcome in ("sent", "unverified"):
            if entry.expected.start_cycle is None:
                return
            if self.drop_cycle(entry) is not None and self.stops_any(entry):
                raise ModelError(f"{entry.label}: kill and a bad verdict on one order")
            self.starts.append(entry.start)
            self.token_end(entry, done=entry.start + DONE)
            self.slot_fault_check(entry.instrument, entry.start + DONE, f"{entry.label} done")
            self.position_log.append((entry.start + DONE, entry.instrument, entry.signed_qty))
        elif entry.outcome in ("aborted", "cancelled", "dropped"):
            if entry.outcome != "dropped" and entry.start is not None:
                self.starts.append(entry.start)
            self.token_end(entry, end=entry.ends if entry.ends is not None else entry.dropped_at)

    def stops_any(self, entry):
        return False

    # Parity injected into the order builder's stores
    def store_bad(self, op, key, cycle, what):
        bad = False
        for action in self.timeline:
            if action["op"] != op or action["key"] != key:
                continue
            if near(cycle, action["cycle"] - 1, action["cycle"] + STORE_LANDING):
                raise ModelError(f"{what} in cycle {cycle} meets the {op} of {key} at "
                                 f"{action['cycle']}")
            if action["cycle"] < cycle:
                bad = action["bad"]
        return bad

    # Reads the generator puts into the register script
    def position_at(self, instrument, cycle):
        if any(inst == instrument for inst, _ in self.uncertain):
            raise ModelError(f"position of {instrument} depends on a start the run settles")
        for change, inst, _ in self.position_log:
            if inst == instrument and near(change, cycle - 2, cycle + HOST_LANDING + 2):
                raise ModelError(f"position read of {instrument} at {cycle} meets a change at "
                                 f"{change}")
        base = self.config.get("positions", {}).get(str(instrument), 0)
        return base + sum(qty for change, inst, qty in self.position_log
                          if inst == instrument and change < cycle)

    def levels_at(self, cycle, pair=None):
        """Global level, or the pair's, from every change before the read and none near it."""
        for when, kind, who, _ in self.token_log:
            if kind in ("set", "settled") and (who is None) == (pair is None) and near(
                    when, cycle - 2, cycle + HOST_LANDING + 2):
                raise ModelError(f"level read at {cycle} meets a bucket change at {when}")
        return self.bucket_level(cycle, pair, "level read")

    def counts_at(self, cycle):
        """Passed and failed actions before a read of PASS_COUNT and FAIL_COUNT."""
        for gate, _ in self.gate_cycles:
            if near(gate, cycle - 2, cycle + HOST_LANDING + 2):
                raise ModelError(f"count read at {cycle} meets a gate check at {gate}")
        passed = sum(1 for gate, ok in self.gate_cycles if gate < cycle and ok)
        failed = sum(1 for gate, ok in self.gate_cycles if gate < cycle and not ok)
        return passed, failed

    def reason_counts(self):
        """Failed actions by reason bit, as the error counters of time and statistics add them."""
        counts = [0] * len(engine.RISK_REASON_BITS)
        for reasons in self.fail_reasons:
            for reason in reasons:
                counts[engine.RISK_REASON_BITS[reason].bit_length() - 1] += 1
        return counts

    def parity_count(self):
        return sum(1 for event in self.expected.events if event.code == engine.CODE["PARITY"])

    def status_at(self, cycle):
        value = 0
        for stop in self.stops:
            if stop.holds(cycle, "STATUS read"):
                value |= STATUS_STOPPED
                if stop.reason == "heartbeat":
                    value |= STATUS_LAPSED
        return value


def run(scenario, observed=None, landings=None):
    """`observed` holds the start cycles seen on the order port, which settle the starts that
    meet a kill write's landing. `landings` maps (op, script cycle) of a CONTROL or HEARTBEAT
    write to the cycle the risk window took it, which makes the stop it begins exact, and the
    same for a table write whose EVT_PARITY is tied to it."""
    return RiskModel(scenario, observed, landings).run()


def model(scenario):
    """The model after its run, for the reads that the generator adds."""
    risk_model = RiskModel(scenario)
    risk_model.run()
    return risk_model
