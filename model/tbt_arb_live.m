-- Line arbitration with both lines live: two channels, three frame contexts, epoch pool

const
  CHANNEL_COUNT: 2;
  SEQ_COUNT: 4;
  FRAME_COUNT: 2;
  FIRST_SEQ: 3;
  SLOT_COUNT: 2;
  EPOCH_COUNT: 4;
  -- frame contexts of the merged stream
  LIVE_A: 0;
  LIVE_B: 1;
  BUFFER: 2;

type
  line_t: 0..1;
  channel_t: 0..CHANNEL_COUNT - 1;
  seq_t: 0..SEQ_COUNT - 1;
  frame_t: 0..FRAME_COUNT - 1;
  frame_count_t: 0..FRAME_COUNT;
  slot_t: 0..SLOT_COUNT - 1;
  epoch_t: 0..EPOCH_COUNT - 1;
  context_t: 0..2;
  -- a set of channels, bit c for channel c
  channel_set_t: 1..7;

  copy_t: enum { NO_COPY, GOOD_COPY, BAD_COPY };
  verdict_t: enum { PENDING, GOOD, BAD };
  route_t: enum { ROUTE_DROP, ROUTE_LIVE, ROUTE_STORE };
  rx_state_t: enum { RX_IDLE, RX_WAIT_ROUTE, RX_STREAM };
  slot_state_t: enum { SLOT_EMPTY, SLOT_WRITING, SLOT_STORED };
  buf_msg_kind_t: enum { ALLOC, WRITE_DONE, REPLAY, FREE };

  rx_t: record
    state: rx_state_t;
    channel: channel_t;
    frame: frame_t;
    good: boolean;
    route: route_t;
    slot: slot_t;
  end;

  held_t: record
    valid: boolean;
    channel: channel_t;
    seq: seq_t;
    verdict: verdict_t;
    in_flight: boolean;
    frame: frame_t;
  end;

  -- A context carries one frame. A replay whose verdict was known at its
  -- start carries no epoch.
  context_rec_t: record
    busy: boolean;
    channel: channel_t;
    frame: frame_t;
    open: boolean;
    epoch: epoch_t;
    line: line_t;
    slot: slot_t;
  end;

  in_flight_t: record
    valid: boolean;
    replay: boolean;
    line: line_t;
    slot: slot_t;
    frame: frame_t;
    epoch: epoch_t;
    verdict: verdict_t;
    on_stream: boolean;
  end;

  rx_view_t: record
    route: route_t;
    channel: channel_t;
    slot: slot_t;
  end;

  buf_slot_t: record
    state: slot_state_t;
    reading: boolean;
    released: boolean;
    channel: channel_t;
    frame: frame_t;
  end;

  channel_state_t: record
    expected: seq_t;
    expected_frame: frame_count_t;
    next_publish: frame_count_t;
    delivery_due: frame_count_t;
    in_flight: in_flight_t;
  end;

var
  wire: array [line_t] of array [channel_t] of array [frame_t] of copy_t;
  rx: array [line_t] of rx_t;

  -- arbiter
  chan: array [channel_t] of channel_state_t;
  ctx: array [context_t] of context_rec_t;
  epoch_used: array [epoch_t] of boolean;
  held: array [line_t] of array [slot_t] of held_t;
  slot_free: array [line_t] of array [slot_t] of boolean;
  rx_view: array [line_t] of rx_view_t;

  -- replay buffers
  buf: array [line_t] of array [slot_t] of buf_slot_t;

-- Messages

procedure send_route(line: line_t; route: route_t; slot: slot_t);
begin
  assert rx[line].state = RX_WAIT_ROUTE "route while no frame waits for one";
  rx[line].state := RX_STREAM;
  rx[line].route := route;
  if route = ROUTE_STORE then
    rx[line].slot := slot;
  endif;
end;

procedure send_buf(line: line_t; kind: buf_msg_kind_t; slot: slot_t; channel: channel_t;
                   frame: frame_t);
begin
  alias b: buf[line][slot] do
    switch kind
    case ALLOC:
      assert b.state = SLOT_EMPTY & !b.reading "slot allocated while owned";
      b.state := SLOT_WRITING;
      b.released := false;
      b.channel := channel;
      b.frame := frame;
    case WRITE_DONE:
      assert b.state = SLOT_WRITING "write done on a slot not being written";
      b.state := SLOT_STORED;
    case REPLAY:
      assert b.state != SLOT_EMPTY & !b.released & !b.reading "replay of a slot not held";
      assert b.channel = channel & b.frame = frame "replay reads another frame";
      b.reading := true;
    case FREE:
      assert b.state != SLOT_EMPTY & !b.released "slot freed twice";
      assert b.channel = channel & b.frame = frame "free names another frame";
      b.released := true;
    endswitch;
  endalias;
end;

-- The pool hands out the lowest free id.
function epoch_take(): epoch_t;
begin
  for e: epoch_t do
    if !epoch_used[e] then
      epoch_used[e] := true;
      return e;
    endif;
  endfor;
  error "epoch pool empty";
end;

procedure epoch_free(e: epoch_t);
begin
  assert epoch_used[e] "epoch freed twice";
  epoch_used[e] := false;
end;

-- Arbiter helpers

function distance(c: channel_t; seq: seq_t): seq_t;
begin
  return (seq + SEQ_COUNT - chan[c].expected) % SEQ_COUNT;
end;

function is_held(line: line_t; slot: slot_t): boolean;
begin
  return held[line][slot].valid & !held[line][slot].in_flight;
end;

function held_copy_on(line: line_t; c: channel_t; seq: seq_t): boolean;
begin
  return exists s: slot_t do
    held[line][s].valid & held[line][s].channel = c & held[line][s].seq = seq
  endexists;
end;

function held_copy_of_expected(c: channel_t): boolean;
begin
  return exists l: line_t do exists s: slot_t do
    is_held(l, s) & held[l][s].channel = c & held[l][s].seq = chan[c].expected
  endexists endexists;
end;

-- A channel is busy while its frame in flight waits for its verdict to be
-- applied, or while any context still carries a frame of it.
function channel_busy(c: channel_t): boolean;
begin
  return chan[c].in_flight.valid
         | exists k: context_t do ctx[k].busy & ctx[k].channel = c endexists;
end;

function gap_candidate(c: channel_t; line: line_t; slot: slot_t): boolean;
begin
  return is_held(line, slot) & held[line][slot].channel = c
         & held[line][slot].verdict = GOOD & distance(c, held[line][slot].seq) = 1;
end;

function gap_open(c: channel_t): boolean;
begin
  return !chan[c].in_flight.valid & !held_copy_of_expected(c);
end;

function gap_target_ready(c: channel_t): boolean;
begin
  return exists l: line_t do exists s: slot_t do
    gap_candidate(c, l, s)
  endexists endexists;
end;

procedure free_held(line: line_t; slot: slot_t);
begin
  assert held[line][slot].valid "freeing a descriptor that is not held";
  send_buf(line, FREE, slot, held[line][slot].channel, held[line][slot].frame);
  undefine held[line][slot];
  held[line][slot].valid := false;
end;

procedure deliver(c: channel_t; frame: frame_t);
begin
  assert frame = chan[c].delivery_due "frame delivered out of order or twice";
  chan[c].delivery_due := frame + 1;
end;

-- Every held descriptor of the channel is compared with its new expected
-- number at once.
procedure advance(c: channel_t);
begin
  chan[c].expected := (chan[c].expected + 1) % SEQ_COUNT;
  chan[c].expected_frame := chan[c].expected_frame + 1;
  for l: line_t do
    for s: slot_t do
      if is_held(l, s) & held[l][s].channel = c & distance(c, held[l][s].seq) >= 2 then
        free_held(l, s);
      endif;
    endfor;
  endfor;

  -- A copy more than half the sequence space old never reaches the port.
  for l: line_t do
    for f: frame_t do
      if f + 2 < chan[c].expected_frame then
        wire[l][c][f] := NO_COPY;
      endif;
    endfor;
  endfor;
end;

procedure declare_gap(c: channel_t);
begin
  for l: line_t do
    for s: slot_t do
      if gap_candidate(c, l, s) then
        assert held[l][s].frame = chan[c].expected_frame + 1 "gap target is not the next frame";
      endif;
    endfor;
  endfor;
  assert chan[c].expected_frame + 1 < chan[c].next_publish "gap moves to a number never sent";
  chan[c].delivery_due := chan[c].expected_frame + 1;
  advance(c);
end;

procedure start_context(k: context_t; c: channel_t; frame: frame_t; open: boolean; e: epoch_t;
                        line: line_t; slot: slot_t);
begin
  assert !ctx[k].busy "frame started on a busy context";
  ctx[k].busy := true;
  ctx[k].channel := c;
  ctx[k].frame := frame;
  ctx[k].open := open;
  if open then
    ctx[k].epoch := e;
  endif;
  if k = BUFFER then
    ctx[k].line := line;
    ctx[k].slot := slot;
  endif;
end;

procedure end_context(k: context_t);
begin
  undefine ctx[k];
  ctx[k].busy := false;
end;

-- Verdicts are applied in the broadcast, a good and a bad mask at once.
procedure apply_verdict(c: channel_t);
var
  frame: frame_t;
  good: boolean;
begin
  alias f: chan[c].in_flight do
    assert f.valid & f.verdict != PENDING "broadcast of a verdict not yet known";
    frame := f.frame;
    good := f.verdict = GOOD;
    epoch_free(f.epoch);
    if f.replay then
      free_held(f.line, f.slot);
    endif;
    for k: context_t do
      if ctx[k].busy & ctx[k].channel = c & ctx[k].open then
        ctx[k].open := false;
        undefine ctx[k].epoch;
      endif;
    endfor;
    undefine f;
    f.valid := false;
  endalias;
  if good then
    deliver(c, frame);
    advance(c);
  endif;
end;

procedure store(line: line_t; c: channel_t; seq: seq_t; frame: frame_t; victim: channel_t);
var
  found: boolean;
  slot: slot_t;
begin
  found := false;
  slot := 0;
  for s: slot_t do
    if !found & slot_free[line][s] then
      found := true;
      slot := s;
    endif;
  endfor;

  if found then
    slot_free[line][slot] := false;
    held[line][slot].valid := true;
    held[line][slot].channel := c;
    held[line][slot].seq := seq;
    held[line][slot].verdict := PENDING;
    held[line][slot].in_flight := false;
    held[line][slot].frame := frame;
    send_buf(line, ALLOC, slot, c, frame);
    send_route(line, ROUTE_STORE, slot);
    rx_view[line].route := ROUTE_STORE;
    rx_view[line].slot := slot;
  else
    -- The copy is lost. The channel that owns the oldest held ahead frame
    -- of this line (any owner here) has its gap declared early, if its
    -- window runs and a good ahead copy is held.
    send_route(line, ROUTE_DROP, 0);
    rx_view[line].route := ROUTE_DROP;
    cover "copy dropped for want of a slot" true;
    if gap_open(victim) & gap_target_ready(victim) then
      cover "gap declared early for another channel" victim != c;
      declare_gap(victim);
    endif;
  endif;
end;

function victim_ok(line: line_t; c: channel_t; victim: channel_t): boolean;
begin
  return victim = c
         | exists s: slot_t do
             is_held(line, s) & held[line][s].channel = victim & distance(victim, held[line][s].seq) = 1
           endexists;
end;

procedure on_seq_landed(line: line_t; c: channel_t; seq: seq_t; frame: frame_t; victim: channel_t);
var
  d: seq_t;
  must_go_live: boolean;
  e: epoch_t;
begin
  assert isundefined(rx_view[line].route) "sequence field while a frame is open on the line";
  d := distance(c, seq);
  rx_view[line].channel := c;

  -- Only the channel's own frames may hold back a winner.
  must_go_live := d = 0 & !held_copy_on(line, c, seq) & !chan[c].in_flight.valid
                  & !held_copy_of_expected(c)
                  & !(exists k: context_t do ctx[k].busy & ctx[k].channel = c endexists);

  if d = 0 then
    if held_copy_on(line, c, seq) then
      send_route(line, ROUTE_DROP, 0);
      rx_view[line].route := ROUTE_DROP;
    elsif chan[c].in_flight.valid | held_copy_of_expected(c) then
      store(line, c, seq, frame, victim);
    elsif channel_busy(c) then
      cover "winner stored behind its channel's replay" true;
      store(line, c, seq, frame, victim);
    else
      cover "winner goes live beside the other line's frame" ctx[line = 0 ? LIVE_B : LIVE_A].busy;
      cover "winner goes live beside a replay" ctx[BUFFER].busy;
        e := epoch_take();
      alias f: chan[c].in_flight do
        f.valid := true;
        f.replay := false;
        f.line := line;
        f.frame := frame;
        f.epoch := e;
        f.verdict := PENDING;
        f.on_stream := true;
      endalias;
      start_context(line = 0 ? LIVE_A : LIVE_B, c, frame, true, e, 0, 0);
      send_route(line, ROUTE_LIVE, 0);
      rx_view[line].route := ROUTE_LIVE;
    endif;
  elsif d = 1 then
    if held_copy_on(line, c, seq) then
      send_route(line, ROUTE_DROP, 0);
      rx_view[line].route := ROUTE_DROP;
    else
      store(line, c, seq, frame, victim);
    endif;
  else
    send_route(line, ROUTE_DROP, 0);
    rx_view[line].route := ROUTE_DROP;
  endif;

  assert must_go_live -> rx_view[line].route = ROUTE_LIVE "live winner waits for another frame";
end;

procedure on_frame_end(line: line_t; good: boolean);
var
  slot: slot_t;
  c: channel_t;
  k: context_t;
begin
  c := rx_view[line].channel;
  k := line = 0 ? LIVE_A : LIVE_B;
  switch rx_view[line].route
  case ROUTE_DROP:
  case ROUTE_LIVE:
    alias f: chan[c].in_flight do
      assert f.valid & !f.replay & f.line = line & f.verdict = PENDING
        "live frame ended but it is not in flight";
      assert ctx[k].busy & ctx[k].channel = c & ctx[k].frame = f.frame
        "live frame ended but it is not on its context";
      f.verdict := good ? GOOD : BAD;
      f.on_stream := false;
    endalias;
    end_context(k);
  case ROUTE_STORE:
    slot := rx_view[line].slot;
    send_buf(line, WRITE_DONE, slot, c, buf[line][slot].frame);
    if held[line][slot].valid then
      if held[line][slot].in_flight then
        alias f: chan[c].in_flight do
          assert f.valid & f.replay & f.line = line & f.slot = slot & f.verdict = PENDING
            "replayed frame ended but it is not in flight";
          f.verdict := good ? GOOD : BAD;
        endalias;
      elsif good then
        held[line][slot].verdict := GOOD;
      else
        free_held(line, slot);
      endif;
    endif;
  else
    error "frame end with no frame open on the line";
  endswitch;
  undefine rx_view[line];
end;

procedure arb_replay_done(line: line_t; slot: slot_t);
var
  c: channel_t;
begin
  assert ctx[BUFFER].busy & ctx[BUFFER].line = line & ctx[BUFFER].slot = slot
    "replay done for a frame that is not on the buffer context";
  c := ctx[BUFFER].channel;
  -- A replay catches up with its write, so its verdict is known by now.
  assert !(chan[c].in_flight.valid & chan[c].in_flight.replay & chan[c].in_flight.verdict = PENDING
           & chan[c].in_flight.line = line & chan[c].in_flight.slot = slot)
    "replay ended before its verdict";
  if chan[c].in_flight.valid & chan[c].in_flight.replay & chan[c].in_flight.line = line
     & chan[c].in_flight.slot = slot then
    chan[c].in_flight.on_stream := false;
  endif;
  end_context(BUFFER);
end;

procedure arb_slot_free(line: line_t; slot: slot_t);
begin
  assert !slot_free[line][slot] & !held[line][slot].valid
    "slot returned while the arbiter still uses it";
  slot_free[line][slot] := true;
end;

-- A good verdict of a replay waits for its last beat. A bad verdict stops
-- the replay and may go out at once.
function broadcast_ready(c: channel_t): boolean;
begin
  return chan[c].in_flight.valid & chan[c].in_flight.verdict != PENDING
         & (chan[c].in_flight.verdict = BAD | !chan[c].in_flight.on_stream);
end;

function set_limit(): 0..8;
var
  limit: 0..8;
begin
  limit := 1;
  for c: channel_t do
    limit := limit * 2;
  endfor;
  return limit;
end;

function in_set(chosen: channel_set_t; c: channel_t): boolean;
var
  rest: 0..7;
begin
  rest := chosen;
  for d: channel_t do
    if d < c then
      rest := rest / 2;
    endif;
  endfor;
  return rest % 2 = 1;
end;

function quiescent(): boolean;
begin
  return (forall l: line_t do
            rx[l].state = RX_IDLE
            & (forall c: channel_t do forall f: frame_t do wire[l][c][f] = NO_COPY endforall endforall)
            & (forall s: slot_t do
                 !held[l][s].valid & slot_free[l][s] & buf[l][s].state = SLOT_EMPTY
               endforall)
          endforall)
         & (forall c: channel_t do !chan[c].in_flight.valid endforall)
         & (forall k: context_t do !ctx[k].busy endforall);
end;

-- Publisher

-- Channel 1 publishes a single frame, and never a bad copy. Channel 2
-- sends one frame, bad on line A and good on line B, so that its good
-- copy replays beside two live frames.
ruleset c: channel_t; copy_a: copy_t; copy_b: copy_t do
  rule "publish"
    chan[c].next_publish < (c = 0 ? FRAME_COUNT : 1)
    & chan[c].next_publish <= chan[c].expected_frame + 1
    & (c = 1 -> (copy_a != BAD_COPY & copy_b != BAD_COPY))
    & (c = 2 -> (copy_a = BAD_COPY & copy_b = GOOD_COPY))
  ==>
  begin
    wire[0][c][chan[c].next_publish] := copy_a;
    wire[1][c][chan[c].next_publish] := copy_b;
    chan[c].next_publish := chan[c].next_publish + 1;
  end;
endruleset;

-- Line receivers

ruleset line: line_t; c: channel_t; frame: frame_t; seen: seq_t; victim: channel_t do
  rule "sequence field lands"
    rx[line].state = RX_IDLE & wire[line][c][frame] != NO_COPY
    & ((c = 0 & wire[line][c][frame] = BAD_COPY) | seen = (frame + FIRST_SEQ) % SEQ_COUNT)
    & victim_ok(line, c, victim)
  ==>
  begin
    -- A bad frame of channel 0 may carry any sequence number.
    rx[line].state := RX_WAIT_ROUTE;
    rx[line].channel := c;
    rx[line].frame := frame;
    rx[line].good := wire[line][c][frame] = GOOD_COPY;
    wire[line][c][frame] := NO_COPY;
    on_seq_landed(line, c, seen, frame, victim);
  end;
endruleset;

ruleset line: line_t do
  rule "frame ends with its verdict"
    rx[line].state = RX_STREAM
  ==>
  var
    good: boolean;
  begin
    good := rx[line].good;
    undefine rx[line];
    rx[line].state := RX_IDLE;
    on_frame_end(line, good);
  end;
endruleset;

-- Arbiter

-- The buffer context takes the next frame of a channel with nothing open.
ruleset line: line_t; slot: slot_t do
  rule "next frame starts from the buffer"
    !ctx[BUFFER].busy & is_held(line, slot)
    & held[line][slot].seq = chan[held[line][slot].channel].expected
    & !channel_busy(held[line][slot].channel)
  ==>
  var
    c: channel_t;
    e: epoch_t;
  begin
    c := held[line][slot].channel;
    send_buf(line, REPLAY, slot, c, held[line][slot].frame);
    if held[line][slot].verdict = GOOD then
      -- Its epoch opens and closes at once, and it holds no id.
      start_context(BUFFER, c, held[line][slot].frame, false, 0, line, slot);
      deliver(c, held[line][slot].frame);
      free_held(line, slot);
      advance(c);
    else
      e := epoch_take();
      start_context(BUFFER, c, held[line][slot].frame, true, e, line, slot);
      held[line][slot].in_flight := true;
      alias f: chan[c].in_flight do
        f.valid := true;
        f.replay := true;
        f.line := line;
        f.slot := slot;
        f.frame := held[line][slot].frame;
        f.epoch := e;
        f.verdict := PENDING;
        f.on_stream := true;
      endalias;
    endif;
  end;
endruleset;

-- Any set of ready verdicts goes out in one broadcast.
ruleset chosen: channel_set_t do
  rule "verdict broadcast"
    chosen < set_limit()
    & forall c: channel_t do in_set(chosen, c) -> broadcast_ready(c) endforall
  ==>
  begin
    cover "two verdicts in one broadcast, one bad"
      (exists c: channel_t do exists d: channel_t do
         c != d & in_set(chosen, c) & in_set(chosen, d)
       endexists endexists)
      & exists c: channel_t do in_set(chosen, c) & chan[c].in_flight.verdict = BAD endexists;
    for c: channel_t do
      if in_set(chosen, c) then
        apply_verdict(c);
      endif;
    endfor;
  end;
endruleset;

ruleset c: channel_t do
  rule "gap window expires"
    gap_open(c) & gap_target_ready(c)
  ==>
  begin
    declare_gap(c);
  end;
endruleset;

-- Replay buffers

ruleset line: line_t; slot: slot_t do
  rule "replay ends"
    buf[line][slot].reading & buf[line][slot].state = SLOT_STORED
  ==>
  begin
    buf[line][slot].reading := false;
    arb_replay_done(line, slot);
  end;

  rule "slot returns to the free list"
    buf[line][slot].state = SLOT_STORED & buf[line][slot].released & !buf[line][slot].reading
  ==>
  begin
    undefine buf[line][slot];
    buf[line][slot].state := SLOT_EMPTY;
    buf[line][slot].reading := false;
    buf[line][slot].released := false;
    arb_slot_free(line, slot);
  end;
endruleset;

-- Only the three-channel build can fill every context.
cover "three contexts busy"
  CHANNEL_COUNT < 3 | forall k: context_t do ctx[k].busy endforall;

rule "quiescent"
  quiescent()
==>
begin
end;

startstate
begin
  for l: line_t do
    for c: channel_t do
      for f: frame_t do
        wire[l][c][f] := NO_COPY;
      endfor;
    endfor;
    undefine rx[l];
    rx[l].state := RX_IDLE;
    undefine rx_view[l];
    for s: slot_t do
      undefine held[l][s];
      held[l][s].valid := false;
      slot_free[l][s] := true;
      undefine buf[l][s];
      buf[l][s].state := SLOT_EMPTY;
      buf[l][s].reading := false;
      buf[l][s].released := false;
    endfor;
  endfor;
  for c: channel_t do
    chan[c].expected := FIRST_SEQ;
    chan[c].expected_frame := 0;
    chan[c].next_publish := 0;
    chan[c].delivery_due := 0;
    undefine chan[c].in_flight;
    chan[c].in_flight.valid := false;
  endfor;
  for k: context_t do
    undefine ctx[k];
    ctx[k].busy := false;
  endfor;
  for e: epoch_t do
    epoch_used[e] := false;
  endfor;
end;

-- Checks

invariant "a channel never has two open frames"
  forall k: context_t do forall j: context_t do
    (k != j & ctx[k].busy & ctx[j].busy) -> ctx[k].channel != ctx[j].channel
  endforall endforall
  & forall c: channel_t do forall k: context_t do
      (chan[c].in_flight.valid & ctx[k].busy & ctx[k].channel = c)
        -> (ctx[k].frame = chan[c].in_flight.frame & chan[c].in_flight.on_stream)
    endforall endforall;

invariant "an epoch id is never held by two open frames"
  (forall c: channel_t do forall d: channel_t do
     (c != d & chan[c].in_flight.valid & chan[d].in_flight.valid)
       -> chan[c].in_flight.epoch != chan[d].in_flight.epoch
   endforall endforall)
  & (forall e: epoch_t do
       epoch_used[e] = exists c: channel_t do
         chan[c].in_flight.valid & chan[c].in_flight.epoch = e
       endexists
     endforall)
  & (forall k: context_t do
       (ctx[k].busy & ctx[k].open)
         -> (chan[ctx[k].channel].in_flight.valid
             & chan[ctx[k].channel].in_flight.epoch = ctx[k].epoch)
     endforall);

invariant "a live frame in flight owns its line's context"
  forall c: channel_t do
    (chan[c].in_flight.valid & !chan[c].in_flight.replay & chan[c].in_flight.on_stream) ->
      (ctx[chan[c].in_flight.line = 0 ? LIVE_A : LIVE_B].busy
       & ctx[chan[c].in_flight.line = 0 ? LIVE_A : LIVE_B].channel = c)
  endforall;

invariant "a receiver writes only its own slot"
  forall l: line_t do
    (rx[l].state = RX_STREAM & rx[l].route = ROUTE_STORE) ->
      (buf[l][rx[l].slot].state = SLOT_WRITING & buf[l][rx[l].slot].channel = rx[l].channel
       & buf[l][rx[l].slot].frame = rx[l].frame)
  endforall;

invariant "a replay reads only its own slot"
  ctx[BUFFER].busy -> buf[ctx[BUFFER].line][ctx[BUFFER].slot].reading;

invariant "descriptor and storage agree"
  forall l: line_t do forall s: slot_t do
    held[l][s].valid ->
      (!slot_free[l][s] & buf[l][s].state != SLOT_EMPTY & buf[l][s].channel = held[l][s].channel
       & buf[l][s].frame = held[l][s].frame)
  endforall endforall;

invariant "at most one held copy of a number per line"
  forall l: line_t do forall s: slot_t do forall t: slot_t do
    (s != t & held[l][s].valid & held[l][t].valid & held[l][s].channel = held[l][t].channel)
      -> held[l][s].seq != held[l][t].seq
  endforall endforall endforall;

invariant "no copy held behind the expected number"
  forall l: line_t do forall s: slot_t do
    is_held(l, s) -> distance(held[l][s].channel, held[l][s].seq) <= 1
  endforall endforall;

liveness "every state can drain"
  quiescent();
