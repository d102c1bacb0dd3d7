#!/usr/bin/env python3
"""Generate the top-level flow cases (throughput, feed health, event queue, resets) in dv/tests/cases/."""

import argparse
import pathlib
import random
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

import gen_cases  # noqa: E402
from gen_cases import (ASK_A, BID_A, CHANNELS, CLOSING_READS,  # noqa: E402
                       CYCLES_PER_ACCESS, STEP, add_instrument, add_pair, base_config,
                       book_for, both_lines, leg_a, leg_b, load_book)
from tbt_model import feed, flow, regprog, scenario, xgmii  # noqa: E402

GENERATOR = "dv/top/gen_flow_cases.py"
CASES = gen_cases.CASES

# Full line rate: 12 bytes of gap on average, starts on 4-byte boundaries (deficit idle count)
GAP_BYTES = 12
ALIGN = 4
WORD = 8
# 60 messages of 24 bytes fill the 1,500-byte IPv4 datagram as far as they go (1,484 bytes)
FULL_MESSAGES = 60
MODE_SHADOW = 1
EVENT_QUEUE_DEPTH = 64
ERR_SNAPSHOT = 1 << 0
ERR_CLEAR = 1 << 1
IRQ_WAITING = 1 << 0
IRQ_OVERFLOW = 1 << 1
IRQ_CAUSES = 0x7F
BAND_INSTRUMENT = 300
BAND_PRICE = 5000
BOOK_VALID = 0x1
SIZE_VALID = 0x10
# Both rows' valid, speculative and parity bits; the committed slots and epochs are not known
BOOK_FLAGS_KNOWN = 0xBB


class Stream:
    """Back-to-back frames on both lines, B a fixed number of cycles behind A."""

    def __init__(self, case, start_cycle, skew):
        self.case = case
        self.position = start_cycle * WORD
        self.skew = skew
        self.deficit = 0

    def send(self, channel, datagram, bad_line=None, tag=""):
        frame = feed.build_frame(CHANNELS[channel], datagram)
        cycle, lane = divmod(self.position, WORD)
        copies = [xgmii.Transfer(0, cycle, lane, frame, tag=tag + "a"),
                  xgmii.Transfer(1, cycle + self.skew, lane, frame, tag=tag + "b")]
        if bad_line is not None:
            copies[bad_line].fcs_flip = True
        self.case.transfers += copies
        self.advance(frame)
        return copies

    def advance(self, frame):
        """/T/ follows the FCS; the next start keeps the average gap at 12 bytes."""
        terminate = self.position + xgmii.PREAMBLE_BYTES + len(frame) + 4
        ideal = terminate + GAP_BYTES
        down = ideal - ideal % ALIGN
        if self.deficit + (ideal - down) <= ALIGN - 1:
            self.deficit += ideal - down
            self.position = down
        else:
            up = down + ALIGN if ideal % ALIGN else down
            self.deficit = max(0, self.deficit - (up - ideal))
            self.position = up
        assert self.position // WORD > terminate // WORD

    @property
    def cycle(self):
        return self.position // WORD


def read_book(prog, instruments, book, cycle):
    """Every row of `instruments` loaded with BOOK_READ and compared with the committed book."""
    for instrument in instruments:
        top = book[instrument]
        prog.write("BOOK_READ", instrument, cycle=cycle)
        cycle = 0
        written = any((top.bid, top.ask, top.bid_size, top.ask_size))
        prog.read("BOOK_FLAGS", BOOK_VALID | SIZE_VALID if written else 0, mask=BOOK_FLAGS_KNOWN)
        prog.read("BOOK_BID_PRICE", top.bid)
        prog.read("BOOK_ASK_PRICE", top.ask)
        prog.read("BOOK_BID_SIZE", top.bid_size)
        prog.read("BOOK_ASK_SIZE", top.ask_size)
        prog.read("SPEC_BID_PRICE", top.bid)


def read_range(prog, name, low, high, index=0):
    """A read logged by the testbench and checked against [low, high] by the post-check."""
    if low == high:
        prog.read(name, low, index=index)
        return
    address = prog.address(name, index)
    prog.case.log_read(address)
    prog.case.config.setdefault("read_ranges", []).append(
        {"name": name, "address": address, "low": low, "high": high})


def read_feed_counts(prog, model, channels=(0,)):
    """Receive and arbiter counters of the run against the model's."""
    for line, window in ((0, 0x1), (1, 0x2)):
        counts = model.lines[line]
        prog.read("FRAMES_GOOD", counts.good, window=window)
        prog.read("FRAMES_BAD", counts.bad, window=window)
        prog.read("BAD_FCS", counts.reasons.get("fcs", 0), window=window)
    prog.read("LINE_BAD_A", model.lines[0].bad)
    prog.read("LINE_BAD_B", model.lines[1].bad)
    prog.read("LINE_OVERFLOW_A", model.arbiter.overflow[0])
    prog.read("LINE_OVERFLOW_B", model.arbiter.overflow[1])
    # Frames still held at the end keep their pages
    end = model.scenario.end_cycle
    free = [flow.PAGES - model.arbiter.pages_used(line, end) for line in (0, 1)]
    prog.read("BUFFER_FREE_PAGES", free[0] | (free[1] << 16))
    for channel in channels:
        state = model.arbiter.channels[channel]
        prog.read("CHAN_EXPECTED", state.expected, index=channel)
        prog.read("CHAN_GAPS", state.gaps, index=channel)
        # Winners that landed close behind a replay may have been replayed too
        maybe = len([m for m in model.arbiter.maybe_replayed if m[1] == channel])
        read_range(prog, "CHAN_REPLAYS", state.replays, state.replays + maybe, index=channel)
        prog.read("CHAN_DUPLICATES", state.duplicates, index=channel)
        stale = int(model.is_stale(channel, model.scenario.end_cycle))
        gap = int(bool(state.held) and state.in_flight is None)
        in_flight = int(state.in_flight is not None)
        prog.read("CHAN_STATUS", stale | (gap << 1) | (in_flight << 2), mask=0x7, index=channel)


def closing_reads(case, book_rows=(), feed_counts=True, channels=(0,)):
    """Order counters, feed counters and book rows, read after the traffic from the model's run."""
    model, expected = flow.run(case)
    counters = expected.counters
    prog = regprog.Programmer(case)
    first = len(case.script)
    prog.read("ORDERS_SENT", counters["ORDERS_SENT"])
    prog.read("ORDERS_ABORTED", counters["ORDERS_ABORTED"])
    prog.read("UNVERIFIED_SENDS", counters["UNVERIFIED_SENDS"])
    if counters["FIRST_LATENCY"] is not None:
        prog.read("TIME_HIST_MIN", counters["FIRST_LATENCY"], mask=0xFFFF)
    if feed_counts:
        read_feed_counts(prog, model, channels)
    read_book(prog, sorted(book_rows), model.committed_book(), 0)

    # The reads start once the last frame and its orders are through
    accesses = len(case.script) - first
    start = case.end_cycle - CLOSING_READS
    op, _, address, value, mask, limit = case.script[first]
    case.script[first] = (op, start, address, value, mask, limit)
    case.end_cycle = start + accesses * CYCLES_PER_ACCESS + CLOSING_READS
    return case


def program_first(case):
    """The tables loaded after the first reset; returns the first cycle free for traffic."""
    regprog.program(case)
    loaded = len(case.script) * CYCLES_PER_ACCESS + scenario.first_ready_cycle(
        scenario.FIRST_RELEASE)
    return (loaded // 1000 + 2) * 1000


def case_throughput(datagrams=1000, seed=101):
    """Both lines at full rate with 60-message datagrams, one copy in 100 failing its FCS on a
    random line, and the sequence number wrapping half way. Every message leaves a trace: filler
    quotes carry a serial number into the book, four shadow pairs take turns to enter, exit and
    re-arm, and 48 live pairs trade once each."""
    rng = random.Random(seed)
    live_pairs = list(range(48))
    shadow_pairs = list(range(48, 52))
    config = base_config(num_pairs=0)
    config["channels"] = config["channels"][:1]
    first_seq = (1 << 32) - 2 - datagrams // 2
    config["channels"][0]["expected"] = first_seq
    for pair in live_pairs:
        add_pair(config, pair, leg_a(pair), leg_b(pair))
    for pair in shadow_pairs:
        add_pair(config, pair, leg_a(pair), leg_b(pair), mode=MODE_SHADOW)
    fillers = list(range(300, 332))
    for instrument in fillers:
        add_instrument(config, instrument, 0)
    unknown = list(range(600, 632))
    for instrument in fillers:
        del config["bodies"][str(instrument)]
    case = scenario.Scenario("throughput", GENERATOR, config)
    traffic_start = program_first(case)

    # Book load, two datagrams at a quiet pace
    seq = first_seq
    chunks = [live_pairs[:26], live_pairs[26:] + shadow_pairs]
    for part, chunk in enumerate(chunks):
        datagram = load_book(seq, [leg_a(p) for p in chunk], [leg_b(p) for p in chunk])
        both_lines(case, 0, datagram, traffic_start + 400 * part, tag=f"book{part}_")
        seq += 1

    # One copy in 100 fails its FCS, never both copies of one datagram
    total_copies = 2 * datagrams
    bad = {}
    for index in rng.sample(range(datagrams), total_copies // 100):
        bad[index] = rng.randrange(2)

    stream = Stream(case, traffic_start + 1000, gen_cases.SKEW)
    serial = 0
    shadow_step = {pair: 0 for pair in shadow_pairs}
    triggers = iter(live_pairs)
    trigger_every = datagrams // (len(live_pairs) + 1)
    for index in range(datagrams):
        quotes = []
        for _ in range(FULL_MESSAGES - 2):
            serial += 1
            side = rng.randrange(2)
            if rng.randrange(4) == 0:
                instrument = rng.choice(unknown)
            else:
                instrument = rng.choice(fillers)
            price = (5000 if side == 0 else 6000) + serial % 1000
            quotes.append(feed.Quote(instrument, side=side, price=price, size=serial))

        # Shadow pair of this datagram: enter at z = 2.5, exit at 0, re-arm at 0
        pair = shadow_pairs[index % len(shadow_pairs)]
        step = shadow_step[pair]
        shadow_step[pair] = (step + 1) % 3
        price = BID_A + STEP if step == 0 else BID_A
        quotes.insert(rng.randrange(len(quotes) + 1),
                      feed.Quote(leg_a(pair), side=0, price=price, size=1 + index % 97))

        # A live trigger now and then, otherwise a quote on an unknown instrument
        # Triggers go only into datagrams with two good copies: a bad winner close behind a
        # replay may go live or be dropped from the buffer, and its orders would differ
        if index % trigger_every == trigger_every // 2 and index not in bad:
            live = next(triggers, None)
        else:
            live = None
        if live is not None:
            quote = feed.Quote(leg_a(live), side=0, price=BID_A + STEP, size=50)
        else:
            quote = feed.Quote(rng.choice(unknown), side=1, price=ASK_A, size=index)
        quotes.insert(rng.randrange(len(quotes) + 1), quote)

        datagram = feed.Datagram(0, seq, quotes)
        stream.send(0, datagram, bad_line=bad.get(index), tag=f"d{index}_")
        seq = (seq + 1) & 0xFFFFFFFF

    case.end_cycle = stream.cycle + gen_cases.SKEW + 600
    case.config["covers"] = ["throughput_full_rate"]
    rows = fillers + [leg_a(p) for p in live_pairs + shadow_pairs] + [
        leg_b(p) for p in live_pairs + shadow_pairs]
    return closing_reads(case, book_rows=rows)


def script_index(case):
    """Index of the next register script line, which is also its line in the run's access log."""
    return len(case.script)


def band_quotes(instrument, count, first_size):
    return [feed.Quote(instrument, side=index % 2, price=BAND_PRICE + index, size=first_size + index)
            for index in range(count)]


def case_event_queue():
    """The event sink holds ready low while 100 band events arrive: 64 are queued, 36 dropped and
    counted, and the overflow cause raises the interrupt. The queue then drains, the cause and the
    count are cleared, and a second burst with the level cause enabled passes whole."""
    config = base_config(num_pairs=0)
    add_instrument(config, BAND_INSTRUMENT, 0)
    config["instruments"][str(BAND_INSTRUMENT)].update(band_low=1000, band_high=2000)
    case = scenario.Scenario("event_queue", GENERATOR, config)
    start = program_first(case)
    prog = regprog.Programmer(case)
    prog.write("CTRL_IRQ_ENABLE", IRQ_OVERFLOW)
    case.config["evt_ready"] = [(0, 0)]

    # First burst: 100 band events with nothing taken from the stream
    both_lines(case, 0, feed.Datagram(0, 1000, band_quotes(BAND_INSTRUMENT, 50, 1)), start,
               tag="burst0_")
    both_lines(case, 0, feed.Datagram(0, 1001, band_quotes(BAND_INSTRUMENT, 50, 51)),
               start + 400, tag="burst1_")
    burst = 100
    irq_rise = script_index(case)
    prog.read("CTRL_EVT_LEVEL", EVENT_QUEUE_DEPTH, cycle=start + 1200)
    prog.read("CTRL_EVT_OVERFLOW", burst - EVENT_QUEUE_DEPTH)
    prog.read("CTRL_IRQ_STATUS", IRQ_WAITING | IRQ_OVERFLOW, mask=IRQ_CAUSES)
    prog.read("BAND_COUNT", burst)

    # Drain, then clear the overflow cause and the count
    drain = start + 1600
    case.config["evt_ready"].append((drain, 100))
    prog.poll("CTRL_EVT_LEVEL", 0, limit=400)
    case.script[-1] = case.script[-1][:1] + (drain,) + case.script[-1][2:]
    irq_fall_after = script_index(case)
    prog.read("CTRL_IRQ_STATUS", IRQ_OVERFLOW, mask=IRQ_CAUSES)
    prog.write("CTRL_IRQ_STATUS", IRQ_OVERFLOW)
    irq_fall_before = script_index(case)
    prog.read("CTRL_IRQ_STATUS", 0, mask=IRQ_CAUSES)
    prog.read("CTRL_EVT_OVERFLOW", burst - EVENT_QUEUE_DEPTH)
    prog.write("CTRL_EVT_CTRL", 1)
    prog.read("CTRL_EVT_OVERFLOW", 0)
    prog.write("CTRL_IRQ_ENABLE", IRQ_WAITING)

    # Second burst with the sink ready: every event passes and the level cause follows the queue
    second = start + 3000
    both_lines(case, 0, feed.Datagram(0, 1002, band_quotes(BAND_INSTRUMENT, 10, 101)), second,
               tag="burst2_")
    closing = script_index(case)
    prog.read("CTRL_EVT_LEVEL", 0, cycle=second + 800)
    prog.read("CTRL_EVT_OVERFLOW", 0)
    prog.read("CTRL_IRQ_STATUS", 0, mask=IRQ_CAUSES)
    prog.read("BAND_COUNT", burst + 10)
    case.config["queue_drops"] = [{"unit": 0x5, "first": EVENT_QUEUE_DEPTH,
                                   "count": burst - EVENT_QUEUE_DEPTH}]
    # The interrupt line as the post-check reads it, at the cycles these accesses were logged
    case.config["irq_levels"] = [(irq_rise, 1), (irq_fall_after, 1), (irq_fall_before, 0),
                                 (closing, 0)]
    case.config["irq_steady"] = [(irq_rise, irq_fall_after)]
    case.config["irq_rises"] = [(irq_fall_before, closing, 1)]
    case.end_cycle = second + 1200
    case.config["covers"] = ["event_queue_full"]
    return closing_reads(case, feed_counts=False)


def channel_pair(config, pair, channel):
    """A pair whose two legs belong to `channel`."""
    add_pair(config, pair, leg_a(pair), leg_b(pair))
    for instrument in (leg_a(pair), leg_b(pair)):
        config["instruments"][str(instrument)]["channel"] = channel


def trigger(pair):
    return feed.Quote(leg_a(pair), side=0, price=BID_A + STEP, size=50)


def case_silence():
    """Channel 1 falls silent for longer than its silence window: it goes stale once, its pair is
    held back while channel 0's pair trades, and after the host clears the mark the pair trades
    again. The channel then falls silent a second time and is marked again."""
    config = base_config(num_pairs=0)
    channel_pair(config, 0, 1)
    channel_pair(config, 1, 0)
    case = scenario.Scenario("silence", GENERATOR, config)
    start = program_first(case)
    prog = regprog.Programmer(case)
    rng = random.Random(43)
    window = 1500
    period = 400

    seqs = [1000, 1000]
    for channel, pair in ((1, 0), (0, 1)):
        datagram = load_book(seqs[channel], [leg_a(pair)], [leg_b(pair)])
        both_lines(case, channel, datagram, start + 200 * channel, tag=f"book{channel}_")
        seqs[channel] += 1

    def send(channel, cycle, quotes, tag):
        both_lines(case, channel, feed.Datagram(channel, seqs[channel], quotes), cycle, tag=tag)
        seqs[channel] += 1

    # Both channels busy, then channel 1's window is set while its frames keep coming
    cycle = start + period
    write_at = start + 1000
    prog.write("CHAN_SILENCE_WINDOW", window, index=1, cycle=write_at)
    config["silence"] = [{"channel": 1, "window": window, "from": write_at}]
    for _ in range(10):
        send(1, cycle, gen_cases.filler(3, rng), "live1_")
        send(0, cycle + 150, gen_cases.filler(3, rng), "live0_")
        cycle += period
    last_start = cycle - period

    # Channel 1 silent: stale after the window, channel 0 trades in the meantime
    stale_at = last_start + window
    cycle = last_start + period
    while cycle < stale_at + 300:
        quotes = gen_cases.filler(3, rng)
        if cycle > stale_at:
            quotes.insert(1, trigger(1))
        send(0, cycle, quotes, "quiet0_")
        cycle += period

    # A trigger on the stale channel is held back; the frame itself restarts the window
    send(1, stale_at + 300, [trigger(0)] + gen_cases.filler(2, rng), "held1_")
    held_at = stale_at + 300
    prog.read("CHAN_STATUS", 0x1, mask=0x1, index=1, cycle=held_at + 300)
    prog.read("CHAN_STATUS", 0x0, mask=0x1, index=0)
    send(1, held_at + 600, gen_cases.filler(2, rng), "keep1_")
    clear_at = held_at + 800
    prog.write("CHAN_STATUS", 0x1, index=1, cycle=clear_at)
    config["stale_clears"] = [{"channel": 1, "cycle": clear_at + CYCLES_PER_ACCESS}]
    prog.read("CHAN_STATUS", 0x0, mask=0x1, index=1)

    # Cleared: the pair trades again, then the channel falls silent and is marked again
    send(1, clear_at + 300, gen_cases.filler(2, rng) + [trigger(0)], "again1_")
    last_start = clear_at + 300
    second_stale = last_start + window
    prog.read("CHAN_STATUS", 0x1, mask=0x1, index=1, cycle=second_stale + 200)
    case.end_cycle = second_stale + 600
    case.config["covers"] = ["silence_stale", "stale_clear"]
    return closing_reads(case, feed_counts=False)


def case_gap_early():
    """Datagram 1001 is lost on both lines, and line A carries 1002 to 1018 back to back while
    line B lags by 3,000 cycles. Channel 1's 2002 arrives among them after its 2001 was lost too.
    Line A's descriptor slots run out, so channel 0, which owns the oldest held frame, declares its
    gap at once rather than after its 20,000-cycle window, and its held frames replay in order.
    Channel 1 is left alone until its own 6,000-cycle window expires. The gap marks channel 0 stale,
    which holds back a trigger in 1004 until the host clears it; line B's copies then deliver the
    rest."""
    config = base_config(num_pairs=0)
    channel_pair(config, 0, 0)
    channel_pair(config, 1, 0)
    config["channels"][0]["gap_window"] = 20000
    config["channels"][1].update(gap_window=6000, expected=2001)
    case = scenario.Scenario("gap_early", GENERATOR, config)
    start = program_first(case)
    prog = regprog.Programmer(case)
    rng = random.Random(47)

    both_lines(case, 0, load_book(1000, [leg_a(0), leg_a(1)], [leg_b(0), leg_b(1)]), start,
               tag="book")
    lag = 3000
    line_b_start = start + 400 + lag
    datagrams = []
    for seq in range(1002, 1026):
        quotes = gen_cases.filler(3, rng)
        if seq == 1004:
            quotes.insert(1, trigger(0))
        if seq == 1022:
            quotes.insert(2, trigger(1))
        datagrams.append(feed.Datagram(0, seq, quotes))
    datagrams.insert(3, feed.Datagram(1, 2002, gen_cases.filler(3, rng)))

    def send(line, stream, datagram):
        frame = feed.build_frame(CHANNELS[datagram.channel], datagram)
        cycle, lane = divmod(stream.position, WORD)
        case.transfers.append(xgmii.Transfer(line, cycle, lane, frame,
                                             tag=f"{'ab'[line]}{datagram.seq}"))
        stream.advance(frame)
        return cycle

    # Line A only up to 1018, two frames past its slots
    line_a = Stream(case, start + 400, 0)
    for datagram in datagrams:
        if datagram.seq > 1018 and datagram.channel == 0:
            break
        landed = send(0, line_a, datagram)
        if datagram.channel == 1:
            window_end = landed + 6000
    early_by = line_a.cycle + 200

    # The host clears channel 0's stale mark before line B's copies arrive
    clear_at = line_b_start - 1000
    prog.read("CHAN_STATUS", 0x1, mask=0x1, cycle=clear_at - 200)
    prog.read("CHAN_GAPS", 1)
    prog.write("CHAN_STATUS", 0x1, cycle=clear_at)
    config["stale_clears"] = [{"channel": 0, "cycle": clear_at + CYCLES_PER_ACCESS}]
    prog.read("CHAN_STATUS", 0x0, mask=0x1)
    prog.read("CHAN_GAPS", 0, index=1)

    line_b = Stream(case, line_b_start, 0)
    for datagram in datagrams:
        send(1, line_b, datagram)
    case.end_cycle = max(line_b.cycle, window_end + 400) + 800
    case.config["event_deadlines"] = [{"code": 0x02, "unit": 0x3, "before": early_by}]
    case.config["covers"] = ["gap_early_slots", "stale_clear"]
    return closing_reads(case, feed_counts=True, channels=(0, 1))


def case_gap_pages():
    """Datagram 1001 is lost on both lines, and line A carries 1002 to 1013 back to back, each
    1,502 bytes long, while line B lags by 3,000 cycles. Ten held frames take 60 of line A's 64
    pages, so 1012 finds no page for its fifth 256 bytes: it is cut off and counted, and the gap is
    declared at once. The held frames replay in order, 1013 is held in the pages they free, and
    line B delivers 1012 and the rest."""
    config = base_config(num_pairs=0)
    channel_pair(config, 0, 0)
    config["channels"] = config["channels"][:1]
    config["channels"][0]["gap_window"] = 20000
    case = scenario.Scenario("gap_pages", GENERATOR, config)
    start = program_first(case)
    prog = regprog.Programmer(case)
    rng = random.Random(61)

    both_lines(case, 0, load_book(1000, [leg_a(0)], [leg_b(0)]), start, tag="book")
    datagrams = []
    for seq in range(1002, 1018):
        quotes = gen_cases.filler(FULL_MESSAGES, rng)
        if seq == 1016:
            quotes.insert(30, trigger(0))
            quotes.pop()
        datagrams.append(feed.Datagram(0, seq, quotes))

    def send(line, stream, datagram):
        frame = feed.build_frame(CHANNELS[0], datagram)
        cycle, lane = divmod(stream.position, WORD)
        case.transfers.append(xgmii.Transfer(line, cycle, lane, frame,
                                             tag=f"{'ab'[line]}{datagram.seq}"))
        stream.advance(frame)

    line_a = Stream(case, start + 400, 0)
    for datagram in datagrams:
        if datagram.seq > 1013:
            break
        send(0, line_a, datagram)
    early_by = line_a.cycle

    # The host clears the stale mark before line B's copies arrive
    line_b = Stream(case, start + 400 + 3000, 0)
    clear_at = line_b.cycle - 300
    prog.write("CHAN_STATUS", 0x1, cycle=clear_at)
    config["stale_clears"] = [{"channel": 0, "cycle": clear_at + CYCLES_PER_ACCESS}]
    for datagram in datagrams:
        send(1, line_b, datagram)
    case.end_cycle = line_b.cycle + 800
    case.config["event_deadlines"] = [{"code": 0x02, "unit": 0x3, "before": early_by}]
    case.config["covers"] = ["gap_early_pages"]
    return closing_reads(case, book_rows=[leg_a(0), leg_b(0)], feed_counts=True)


def reprogram(case, ready):
    """First cycle after a reset: the scratch register read back at its reset value, then the
    tables loaded again. Returns the cycle by which the tables are loaded."""
    prog = regprog.Programmer(case)
    prog.read("CTRL_SCRATCH", 0, cycle=ready)
    first = len(case.script)
    regprog.program(case, start=0)
    return ready + (len(case.script) - first + 1) * CYCLES_PER_ACCESS


def first_cycle_accesses(case, ready, rng, tag, lines=(0,)):
    """A feed frame on each of `lines`, a host frame and a ready event sink in the first cycle
    after reset. The feed frames find no channel entry, since reset empties the channel table."""
    stray = feed.Datagram(0, 5000, gen_cases.filler(2, rng))
    for line in lines:
        case.transfers.append(xgmii.Transfer(line, ready, 0, feed.build_frame(CHANNELS[0], stray),
                                             tag=f"{tag}first{line}"))
    case.host_frames.append(scenario.HostFrame(ready, 2, False,
                                               gen_cases.host_tcp_frame(45000, b"x" * 40)))
    case.config["evt_ready"] += [(ready - 2, 100), (ready + 50, 70)]


def ignored_counts(case, cycle, lines=(0,)):
    """The first-cycle frames are the only frames the empty channel table ignored. A frame that
    was on a line when reset ended is ignored without a count."""
    prog = regprog.Programmer(case)
    prog.read("IGNORED_CHANNEL", int(0 in lines), window=0x1, cycle=cycle)
    prog.read("IGNORED_CHANNEL", int(1 in lines), window=0x2)
    prog.read("IGNORED_FRAMING", 0, window=0x1)
    prog.read("IGNORED_FRAMING", 0, window=0x2)


def case_reset_points():
    """Reset three times in mid-traffic. First with a 60-message frame on both lines, a host frame
    half sent, a register write in flight and events waiting behind a stalled sink; then one cycle
    after an order's start word; then in the middle of a replay. After each reset every port is
    used in its first cycle, and the block is loaded again and trades."""
    config = base_config(num_pairs=2)
    config["tables_from"] = {}
    config["evt_ready"] = []
    case = scenario.Scenario("reset_points", GENERATOR, config)
    start = program_first(case)
    prog = regprog.Programmer(case)
    rng = random.Random(53)

    # Segment 0: book, a trade, then bad copies on line B fill the event queue behind a stalled sink
    book_for(case, 1000, start, [0, 1])
    both_lines(case, 0, feed.Datagram(0, 1001, [trigger(0)]), start + 300, tag="s0trade")
    stall = start + 700
    config["evt_ready"].append((stall, 0))
    seq = 1002
    cycle = stall + 100
    for index in range(6):
        both_lines(case, 0, feed.Datagram(0, seq, gen_cases.filler(2, rng)), cycle,
                   tag=f"s0bad{index}_", b_error="fcs")
        seq += 1
        cycle += 60

    # Reset 1: a long frame on both lines, a host frame in its beats and a write in flight
    long_frame = feed.Datagram(0, seq, gen_cases.filler(FULL_MESSAGES, rng))
    first, second = both_lines(case, 0, long_frame, cycle + 100, tag="s0cut")
    assert_1 = first.cycle + 60
    case.host_frames.append(scenario.HostFrame(assert_1 - 12, 1, False,
                                               gen_cases.host_tcp_frame(45001, b"y" * 400)))
    case.script.append(("Z", assert_1 - 1, prog.address("CTRL_SCRATCH"), 0x12345678, 0, 0))
    config["cut_accesses"] = {"register": 1, "host": 1}
    # Line A's copy ends in reset, and line B's copy is still on the line when reset ends
    release_1 = first.end_cycle() + 5
    assert second.cycle < assert_1 and second.end_cycle() > release_1 + 3
    case.resets.append((assert_1, release_1))
    ready = scenario.first_ready_cycle(release_1)

    # Segment 1: first-cycle accesses, tables, book and an order that reset cuts one cycle in
    first_cycle_accesses(case, ready, rng, "s1")
    loaded = reprogram(case, ready)
    config["tables_from"]["1"] = loaded
    ignored_counts(case, loaded)
    book_at = loaded + 400
    book_for(case, 1000, book_at, [0, 1])
    trade, _ = both_lines(case, 0, feed.Datagram(0, 1001, [trigger(0)]), book_at + 300,
                          tag="s1trade")
    cycle0 = trade.byte_cycle(gen_cases.udp_payload(trade.frame) + feed.HEADER_BYTES
                              + feed.ONE_SIDED.price.end)
    assert_2 = cycle0 + gen_cases.TICK_TO_TRADE + 1
    release_2 = assert_2 + 12
    case.resets.append((assert_2, release_2))
    ready = scenario.first_ready_cycle(release_2)

    # Segment 2: the same on both lines, then line A's copy fails and reset cuts line B's copy
    # in its replay
    first_cycle_accesses(case, ready, rng, "s2", lines=(0, 1))
    loaded = reprogram(case, ready)
    config["tables_from"]["2"] = loaded
    ignored_counts(case, loaded, lines=(0, 1))
    book_at = loaded + 400
    book_for(case, 1000, book_at, [0, 1])
    both_lines(case, 0, feed.Datagram(0, 1001, [trigger(1)]), book_at + 300, tag="s2trade")
    replayed = feed.Datagram(0, 1002, gen_cases.filler(FULL_MESSAGES, rng))
    first, second = both_lines(case, 0, replayed, book_at + 600, tag="s2replay", a_error="fcs",
                               skew=40)
    assert_3 = first.end_cycle() + 20
    assert assert_3 < second.end_cycle()
    release_3 = assert_3 + 5

    # A slow sink drags line A's EVT_FRAME_BAD across the reset, which cuts it between beats
    config["evt_ready"].append((first.end_cycle(), 10))
    case.resets.append((assert_3, release_3))
    ready = scenario.first_ready_cycle(release_3)

    # Segment 3: the same, then a trade and the closing reads
    first_cycle_accesses(case, ready, rng, "s3")
    loaded = reprogram(case, ready)
    config["tables_from"]["3"] = loaded
    ignored_counts(case, loaded)
    book_at = loaded + 400
    book_for(case, 1000, book_at, [0, 1])
    both_lines(case, 0, feed.Datagram(0, 1001, [trigger(1)]), book_at + 300, tag="s3trade")
    case.end_cycle = book_at + 900
    case.config["covers"] = ["reset_mid_feed", "reset_mid_host", "reset_mid_axil",
                             "reset_events_waiting", "reset_order_start", "reset_mid_replay",
                             "first_cycle_access"]
    return closing_reads(case, book_rows=[leg_a(0), leg_b(0), leg_a(1), leg_b(1)],
                         feed_counts=False)


class RawDatagram:
    """A UDP payload given byte for byte."""

    def __init__(self, payload):
        self.data = payload

    def payload(self):
        return self.data


def corrupt(transfer, offset, change):
    """The frame with `change` added to its 16-bit big-endian field at `offset`."""
    frame = bytearray(transfer.frame)
    value = (int.from_bytes(frame[offset:offset + 2], "big") + change) & 0xFFFF
    frame[offset:offset + 2] = value.to_bytes(2, "big")
    transfer.frame = bytes(frame)


IP_CHECKSUM = 14 + 10
UDP_LENGTH = 14 + 20 + 4
ERROR_COUNTERS = ("FCS", "HEADER", "RUNT", "LENGTH")
REASON_COUNTER = {"fcs": "FCS", "xgmii_error": "FCS", "ip_checksum": "HEADER",
                  "ip_header": "HEADER", "runt": "RUNT", "udp_length": "LENGTH",
                  "oversize": "LENGTH", "truncated": "LENGTH"}


def error_counts(model):
    """Expected error counters per line: a frame adds one to each counter that one of its reasons
    maps to, and one only."""
    counts = {}
    for line, name in ((0, "A"), (1, "B")):
        for counter in ERROR_COUNTERS:
            counts[f"TIME_ERR_{counter}_{name}"] = 0
        counts[f"TIME_ERR_DUPLICATE_{name}"] = model.arbiter.line_duplicates[line]
    for frame in model.received:
        name = "AB"[frame.line]
        for counter in {REASON_COUNTER[reason] for reason in frame.reasons}:
            counts[f"TIME_ERR_{counter}_{name}"] += 1
    return counts


def case_error_counts():
    """Every kind of receive error on one line while the other line's copy is good, runts on both
    lines, and duplicates on both: the error counters of the time and statistics window, read
    through a snapshot, then taken and cleared in one write."""
    config = base_config(num_pairs=1)
    config["channels"] = config["channels"][:1]
    case = scenario.Scenario("error_counts", GENERATOR, config)
    start = program_first(case)
    rng = random.Random(59)
    book_for(case, 1000, start, [0])

    cycle = start + 300
    seq = 1001
    errors = [("a", "fcs"), ("b", "fcs"), ("a", "xgmii"), ("a", "ip_checksum"),
              ("b", "ip_checksum"), ("b", "udp_length"), ("b", "oversize"), ("a", "fcs")]
    for index, (line, kind) in enumerate(errors):
        quotes = gen_cases.filler(3, rng)
        first, second = both_lines(case, 0, feed.Datagram(0, seq, quotes), cycle,
                                   tag=f"e{index}_{kind}_",
                                   a_error=kind if line == "a" and kind in ("fcs", "xgmii") else None,
                                   b_error=kind if line == "b" and kind in ("fcs", "xgmii") else None)
        target = first if line == "a" else second
        if kind == "oversize":
            # Same number, but 62 messages: 1,550 bytes on the line, past MAX_FRAME_LEN
            quotes = gen_cases.filler(FULL_MESSAGES + 2, rng)
            target.frame = feed.build_frame(CHANNELS[0], feed.Datagram(0, seq, quotes))
        elif kind == "ip_checksum":
            corrupt(target, IP_CHECKSUM, 1)
        elif kind == "udp_length":
            corrupt(target, UDP_LENGTH, 2)
        seq += 1
        cycle = max(first.end_cycle(), second.end_cycle()) + 60

    # Runts: datagrams that end inside the sequence field, one on each line
    for line in (0, 1):
        frame = feed.build_frame(CHANNELS[0], RawDatagram(bytes(6)))
        case.transfers.append(xgmii.Transfer(line, cycle, 0, frame, tag=f"runt{line}"))
        cycle += 60

    # A second copy on line A of a datagram already delivered
    both_lines(case, 0, feed.Datagram(0, 1001, gen_cases.filler(3, rng)), cycle, tag="again",
               b_copy=False)
    cycle += 200

    model, _ = flow.run(case)
    counts = error_counts(model)
    prog = regprog.Programmer(case)
    prog.write("TIME_ERR_CTRL", ERR_SNAPSHOT, cycle=cycle + 200)
    for name, value in counts.items():
        prog.read(name, value)
    prog.write("TIME_ERR_CTRL", ERR_SNAPSHOT | ERR_CLEAR)
    for name, value in counts.items():
        prog.read(name, value)
    prog.write("TIME_ERR_CTRL", ERR_SNAPSHOT)
    for name in counts:
        prog.read(name, 0)
    case.config["error_counts"] = counts
    case.end_cycle = cycle + 200 + 100 * CYCLES_PER_ACCESS
    case.config["covers"] = ["error_counters"]
    return closing_reads(case, book_rows=[leg_a(0), leg_b(0)], feed_counts=False)


def save(case, folder):
    """The case folder, with the event sink's ready schedule added to its control file."""
    case.save(folder)
    lines = [f"EVT_READY {cycle} {percent}" for cycle, percent in case.config.get("evt_ready", [])]
    if lines:
        control = pathlib.Path(folder) / "control.txt"
        control.write_text(control.read_text() + "\n".join(lines) + "\n")


CASE_BUILDERS = {
    "throughput": case_throughput,
    "event_queue": case_event_queue,
    "silence": case_silence,
    "gap_early": case_gap_early,
    "gap_pages": case_gap_pages,
    "reset_points": case_reset_points,
    "error_counts": case_error_counts,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    args = parser.parse_args()
    for name in args.names or CASE_BUILDERS:
        case = CASE_BUILDERS[name]()
        save(case, args.out / name)
        print(f"wrote {args.out / name}")


if __name__ == "__main__":
    main()
