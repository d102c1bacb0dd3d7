-- Line arbitration and replay for one channel, two lines, 2-bit sequence numbers

const
  SEQ_COUNT: 4;
  FRAME_COUNT: 3;
  FIRST_SEQ: 3;
  SLOT_COUNT: 2;

type
  line_t: 0..1;
  seq_t: 0..SEQ_COUNT - 1;
  frame_t: 0..FRAME_COUNT - 1;
  frame_count_t: 0..FRAME_COUNT;
  slot_t: 0..SLOT_COUNT - 1;

  copy_t: enum { NO_COPY, GOOD_COPY, BAD_COPY };
  verdict_t: enum { PENDING, GOOD };
  route_t: enum { ROUTE_DROP, ROUTE_LIVE, ROUTE_STORE };
  rx_state_t: enum { RX_IDLE, RX_WAIT_ROUTE, RX_STREAM };
  slot_state_t: enum { SLOT_EMPTY, SLOT_WRITING, SLOT_STORED };
  buf_msg_kind_t: enum { ALLOC, WRITE_DONE, REPLAY, FREE };

  rx_t: record
    state: rx_state_t;
    frame: frame_t;
    good: boolean;
    route: route_t;
    slot: slot_t;
  end;

  held_t: record
    valid: boolean;
    seq: seq_t;
    verdict: verdict_t;
    in_flight: boolean;
    frame: frame_t;
  end;

  stream_t: record
    busy: boolean;
    replay: boolean;
    line: line_t;
    slot: slot_t;
  end;

  in_flight_t: record
    valid: boolean;
    replay: boolean;
    line: line_t;
    slot: slot_t;
    frame: frame_t;
  end;

  rx_view_t: record
    route: route_t;
    slot: slot_t;
  end;

  buf_slot_t: record
    state: slot_state_t;
    reading: boolean;
    released: boolean;
    frame: frame_t;
  end;

var
  -- publisher and wires
  next_publish: frame_count_t;
  wire: array [line_t] of array [frame_t] of copy_t;

  -- line receivers
  rx: array [line_t] of rx_t;

  -- arbiter
  expected: seq_t;
  expected_frame: frame_count_t;
  in_flight: in_flight_t;
  stream: stream_t;
  held: array [line_t] of array [slot_t] of held_t;
  slot_free: array [line_t] of array [slot_t] of boolean;
  rx_view: array [line_t] of rx_view_t;

  -- replay buffers
  buf: array [line_t] of array [slot_t] of buf_slot_t;

  -- extractor side, for the checks
  delivery_due: frame_count_t;

-- Messages

-- Messages take effect in the step that sends them. Each receiver checks
-- that its state expects the message.

procedure send_route(line: line_t; route: route_t; slot: slot_t);
begin
  assert rx[line].state = RX_WAIT_ROUTE "route while no frame waits for one";
  rx[line].state := RX_STREAM;
  rx[line].route := route;
  if route = ROUTE_STORE then
    rx[line].slot := slot;
  endif;
end;

procedure send_buf(line: line_t; kind: buf_msg_kind_t; slot: slot_t; frame: frame_t);
begin
  alias b: buf[line][slot] do
    switch kind
    case ALLOC:
      assert b.state = SLOT_EMPTY & !b.reading "slot allocated while owned";
      b.state := SLOT_WRITING;
      b.released := false;
      b.frame := frame;
    case WRITE_DONE:
      assert b.state = SLOT_WRITING "write done on a slot not being written";
      b.state := SLOT_STORED;
    case REPLAY:
      cover "replay follows a write in progress" b.state = SLOT_WRITING;
      assert b.state != SLOT_EMPTY & !b.released & !b.reading "replay of a slot not held";
      assert b.frame = frame "replay reads another frame";
      b.reading := true;
    case FREE:
      cover "slot freed while its replay reads" b.reading;
      assert b.state != SLOT_EMPTY & !b.released "slot freed twice";
      assert b.frame = frame "free names another frame";
      b.released := true;
    endswitch;
  endalias;
end;

-- Arbiter helpers

function distance(seq: seq_t): seq_t;
begin
  return (seq + SEQ_COUNT - expected) % SEQ_COUNT;
end;

function is_held(line: line_t; slot: slot_t): boolean;
begin
  return held[line][slot].valid & !held[line][slot].in_flight;
end;

function held_copy_on(line: line_t; seq: seq_t): boolean;
begin
  return exists s: slot_t do
    held[line][s].valid & held[line][s].seq = seq
  endexists;
end;

function held_copy_of_expected(): boolean;
begin
  return exists l: line_t do exists s: slot_t do
    is_held(l, s) & held[l][s].seq = expected
  endexists endexists;
end;

function gap_candidate(line: line_t; slot: slot_t): boolean;
begin
  return is_held(line, slot) & held[line][slot].verdict = GOOD
         & distance(held[line][slot].seq) = 1;
end;

-- The gap window runs while no copy of the expected number is in flight or
-- held. Its expiry moves the expected number only to a good ahead copy.
function gap_open(): boolean;
begin
  return !in_flight.valid & !held_copy_of_expected();
end;

function gap_target_ready(): boolean;
begin
  return exists l: line_t do exists s: slot_t do
    gap_candidate(l, s)
  endexists endexists;
end;

procedure free_held(line: line_t; slot: slot_t);
begin
  assert held[line][slot].valid "freeing a descriptor that is not held";
  send_buf(line, FREE, slot, held[line][slot].frame);
  undefine held[line][slot];
  held[line][slot].valid := false;
end;

procedure deliver(frame: frame_t);
begin
  assert frame = delivery_due "frame delivered out of order or twice";
  delivery_due := frame + 1;
end;

-- Every held descriptor is compared with the new expected number at once.
procedure advance();
begin
  expected := (expected + 1) % SEQ_COUNT;
  expected_frame := expected_frame + 1;
  for l: line_t do
    for s: slot_t do
      if is_held(l, s) & distance(held[l][s].seq) >= 2 then
        free_held(l, s);
      endif;
    endfor;
  endfor;

  cover "both held copies of the next number re-sorted"
    forall l: line_t do exists s: slot_t do
      is_held(l, s) & held[l][s].seq = expected
    endexists endforall;

  -- A copy more than half the sequence space old never reaches the port.
  for l: line_t do
    for f: frame_t do
      if f + 2 < expected_frame then
        wire[l][f] := NO_COPY;
      endif;
    endfor;
  endfor;
end;

procedure close_in_flight(good: boolean);
var
  frame: frame_t;
begin
  frame := in_flight.frame;
  if in_flight.replay then
    free_held(in_flight.line, in_flight.slot);
  endif;
  undefine in_flight;
  in_flight.valid := false;
  if good then
    deliver(frame);
    advance();
  endif;
end;

procedure declare_gap();
begin
  for l: line_t do
    for s: slot_t do
      if gap_candidate(l, s) then
        assert held[l][s].frame = expected_frame + 1 "gap target is not the next frame";
      endif;
    endfor;
  endfor;
  assert expected_frame + 1 < next_publish "gap moves to a number never sent";
  delivery_due := expected_frame + 1;
  advance();
end;

procedure store(line: line_t; seq: seq_t; frame: frame_t);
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
    held[line][slot].seq := seq;
    held[line][slot].verdict := PENDING;
    held[line][slot].in_flight := false;
    held[line][slot].frame := frame;
    send_buf(line, ALLOC, slot, frame);
    send_route(line, ROUTE_STORE, slot);
    rx_view[line].route := ROUTE_STORE;
    rx_view[line].slot := slot;
  else
    -- No slot on this line, so the copy is lost. The gap is declared early
    -- only if its window is running and a good ahead copy is held.
    send_route(line, ROUTE_DROP, 0);
    rx_view[line].route := ROUTE_DROP;
    cover "copy dropped for want of a slot" true;
    if gap_open() & gap_target_ready() then
      cover "gap declared early" true;
      declare_gap();
    endif;
  endif;
end;

procedure on_seq_landed(line: line_t; seq: seq_t; frame: frame_t);
var
  d: seq_t;
begin
  assert isundefined(rx_view[line].route) "sequence field while a frame is open on the line";
  d := distance(seq);

  if d = 0 then
    if held_copy_on(line, seq) then
      send_route(line, ROUTE_DROP, 0);
      rx_view[line].route := ROUTE_DROP;
    elsif in_flight.valid | held_copy_of_expected() then
      store(line, seq, frame);
    elsif stream.busy then
      cover "winner waits in the buffer" true;
      store(line, seq, frame);
    else
      in_flight.valid := true;
      in_flight.replay := false;
      in_flight.line := line;
      in_flight.frame := frame;
      stream.busy := true;
      stream.replay := false;
      stream.line := line;
      send_route(line, ROUTE_LIVE, 0);
      rx_view[line].route := ROUTE_LIVE;
    endif;
  elsif d = 1 then
    if held_copy_on(line, seq) then
      send_route(line, ROUTE_DROP, 0);
      rx_view[line].route := ROUTE_DROP;
    else
      store(line, seq, frame);
    endif;
  else
    send_route(line, ROUTE_DROP, 0);
    rx_view[line].route := ROUTE_DROP;
  endif;
end;

procedure on_frame_end(line: line_t; good: boolean);
var
  slot: slot_t;
begin
  switch rx_view[line].route
  case ROUTE_DROP:
  case ROUTE_LIVE:
    assert in_flight.valid & !in_flight.replay & in_flight.line = line
      "live frame ended but it is not in flight";
    assert stream.busy & !stream.replay & stream.line = line
      "live frame ended but it is not on the stream";
    undefine stream;
    stream.busy := false;
    close_in_flight(good);
    cover "standby replays after a bad winner" !good & held_copy_of_expected();
  case ROUTE_STORE:
    slot := rx_view[line].slot;
    send_buf(line, WRITE_DONE, slot, buf[line][slot].frame);
    if held[line][slot].valid then
      if held[line][slot].in_flight then
        close_in_flight(good);
      elsif good then
        held[line][slot].verdict := GOOD;
      else
        cover "held ahead copy freed at its bad verdict" distance(held[line][slot].seq) = 1;
        free_held(line, slot);
      endif;
    endif;
  else
    error "frame end with no frame open on the line";
  endswitch;
  undefine rx_view[line];
end;

procedure arb_replay_done(line: line_t; slot: slot_t);
begin
  assert stream.busy & stream.replay & stream.line = line & stream.slot = slot
    "replay done for a frame that is not on the stream";
  assert !(in_flight.valid & in_flight.replay & in_flight.line = line & in_flight.slot = slot)
    "replay ended before its verdict";
  undefine stream;
  stream.busy := false;
end;

procedure arb_slot_free(line: line_t; slot: slot_t);
begin
  assert !slot_free[line][slot] & !held[line][slot].valid
    "slot returned while the arbiter still uses it";
  slot_free[line][slot] := true;
end;

function quiescent(): boolean;
begin
  return (forall l: line_t do
            rx[l].state = RX_IDLE
            & (forall f: frame_t do wire[l][f] = NO_COPY endforall)
            & (forall s: slot_t do
                 !held[l][s].valid & slot_free[l][s] & buf[l][s].state = SLOT_EMPTY
               endforall)
          endforall)
         & !in_flight.valid & !stream.busy;
end;

-- Publisher

ruleset copy_a: copy_t; copy_b: copy_t do
  rule "publish"
    next_publish < FRAME_COUNT & next_publish <= expected_frame + 1
  ==>
  begin
    wire[0][next_publish] := copy_a;
    wire[1][next_publish] := copy_b;
    next_publish := next_publish + 1;
  end;
endruleset;

-- Line receivers

ruleset line: line_t; frame: frame_t; seen: seq_t do
  rule "sequence field lands"
    rx[line].state = RX_IDLE & wire[line][frame] != NO_COPY
    & (wire[line][frame] = BAD_COPY | seen = (frame + FIRST_SEQ) % SEQ_COUNT)
  ==>
  begin
    -- A bad frame may carry any sequence number.
    rx[line].state := RX_WAIT_ROUTE;
    rx[line].frame := frame;
    rx[line].good := wire[line][frame] = GOOD_COPY;
    wire[line][frame] := NO_COPY;
    on_seq_landed(line, seen, frame);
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

-- Two held copies of the expected number may wait, and either can go first.
ruleset line: line_t; slot: slot_t do
  rule "next frame starts from the buffer"
    !stream.busy & !in_flight.valid & is_held(line, slot) & held[line][slot].seq = expected
  ==>
  begin
    send_buf(line, REPLAY, slot, held[line][slot].frame);
    stream.busy := true;
    stream.replay := true;
    stream.line := line;
    stream.slot := slot;
    if held[line][slot].verdict = GOOD then
      -- Its epoch opens and closes at once.
      deliver(held[line][slot].frame);
      free_held(line, slot);
      advance();
    else
      held[line][slot].in_flight := true;
      in_flight.valid := true;
      in_flight.replay := true;
      in_flight.line := line;
      in_flight.slot := slot;
      in_flight.frame := held[line][slot].frame;
    endif;
  end;
endruleset;

cover "gap window open with only a pending ahead copy"
  gap_open() & !gap_target_ready()
  & exists l: line_t do exists s: slot_t do
      is_held(l, s) & distance(held[l][s].seq) = 1
    endexists endexists;

cover "sequence number wraps with a frame held"
  expected = 0 & expected_frame = 1 & exists l: line_t do exists s: slot_t do
      is_held(l, s)
    endexists endexists;

rule "gap window expires"
  gap_open() & gap_target_ready()
==>
begin
  declare_gap();
end;

-- Replay buffers

ruleset line: line_t; slot: slot_t do
  -- A replay that catches up with the write ends with it.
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

rule "quiescent"
  quiescent()
==>
begin
end;

startstate
begin
  next_publish := 0;
  for l: line_t do
    for f: frame_t do
      wire[l][f] := NO_COPY;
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
  expected := FIRST_SEQ;
  expected_frame := 0;
  undefine in_flight;
  in_flight.valid := false;
  undefine stream;
  stream.busy := false;
  delivery_due := 0;
end;

-- Checks

invariant "a live frame in flight owns the stream"
  (in_flight.valid & !in_flight.replay) ->
    (stream.busy & !stream.replay & stream.line = in_flight.line);

invariant "a receiver writes only its own slot"
  forall l: line_t do
    (rx[l].state = RX_STREAM & rx[l].route = ROUTE_STORE) ->
      (buf[l][rx[l].slot].state = SLOT_WRITING & buf[l][rx[l].slot].frame = rx[l].frame)
  endforall;

invariant "a replay reads only its own slot"
  (stream.busy & stream.replay) -> buf[stream.line][stream.slot].reading;

invariant "descriptor and storage agree"
  forall l: line_t do forall s: slot_t do
    held[l][s].valid ->
      (!slot_free[l][s] & buf[l][s].state != SLOT_EMPTY & buf[l][s].frame = held[l][s].frame)
  endforall endforall;

invariant "at most one held copy of a number per line"
  forall l: line_t do forall s: slot_t do forall t: slot_t do
    (s != t & held[l][s].valid & held[l][t].valid) -> held[l][s].seq != held[l][t].seq
  endforall endforall endforall;

invariant "no copy held behind the expected number"
  forall l: line_t do forall s: slot_t do
    is_held(l, s) -> distance(held[l][s].seq) <= 1
  endforall endforall;

liveness "every state can drain"
  quiescent();
