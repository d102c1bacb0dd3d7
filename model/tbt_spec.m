-- Speculation pipeline, cycle by cycle: one pair on instruments X (leg A) and Y (leg B)

const
  QUEUE_DEPTH: 2;

type
  inst_t: 0..1;
  bit_t: 0..1;
  slot_t: 0..1;
  stage_t: 1..4;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  -- sequence numbers counted from the committed snd_nxt
  snd_offset_t: 0..2;

  trig_state_t: enum { FLAT, ENTRY_PENDING, LONG, EXIT_PENDING, HALTED };
  token_kind_t: enum { NO_TOKEN, PRICE, SIZE, HOST };
  host_cmd_t: enum { CONFIRM_FILL, REJECT, CLEAR_HALT, FORCE_FLAT };
  verdict_t: enum { NO_VERDICT, VERDICT_GOOD, VERDICT_BAD };
  source_state_t: enum { SRC_IDLE, SRC_OPEN, SRC_TAIL };
  port_t: enum { PORT_IDLE, PORT_ADVANCE, PORT_FCS_LEFT, PORT_KILL };

  row_t: record
    price: bit_t;
    size: bit_t;
  end;

  book_entry_t: record
    slot: array [slot_t] of row_t;
    committed: slot_t;
    flag: boolean;
  end;

  mirror_row_t: array [inst_t] of bit_t;

  mirror_t: record
    slot: array [slot_t] of mirror_row_t;
    committed: slot_t;
    flag: boolean;
  end;

  trig_rec_t: record
    state: trig_state_t;
    action: boolean;
  end;

  trigger_t: record
    slot: array [slot_t] of trig_rec_t;
    committed: slot_t;
    flag: boolean;
  end;

  token_t: record
    kind: token_kind_t;
    spec: boolean;
    inst: inst_t;
    value: bit_t;
    row: row_t;
    mirror: mirror_row_t;
    host: host_cmd_t;
    trigger: boolean;
  end;

  order_t: record
    valid: boolean;
    spec: boolean;
    stamp: snd_offset_t;
    serial: boolean;
  end;

  source_t: record
    state: source_state_t;
    messages: 0..2;
    size_allowed: boolean;
  end;

var
  book: book_entry_t;
  mirror: mirror_t;
  trig: trigger_t;
  halt: boolean;

  stage: array [stage_t] of token_t;

  queue: array [queue_index_t] of order_t;
  queue_count: queue_count_t;
  build: order_t;
  wire: order_t;
  snd_next: snd_offset_t;
  standing: boolean;

  source: source_t;

  -- reference state for the checks
  ref_book: row_t;
  ref_book_committed: row_t;
  ref_mirror: mirror_row_t;
  ref_mirror_committed: mirror_row_t;
  ref_trig: trig_rec_t;
  ref_trig_committed: trig_rec_t;
  action_serial: boolean;

function token_none(): token_t;
var
  t: token_t;
begin
  undefine t;
  t.kind := NO_TOKEN;
  return t;
end;

function writes_book(t: token_t): boolean;
begin
  return (t.kind = PRICE & t.inst = 0) | t.kind = SIZE;
end;

-- Two-slot entries

function book_view(): row_t;
begin
  if book.flag then
    return book.slot[1 - book.committed];
  endif;
  return book.slot[book.committed];
end;

function mirror_view(): mirror_row_t;
begin
  if mirror.flag then
    return mirror.slot[1 - mirror.committed];
  endif;
  return mirror.slot[mirror.committed];
end;

function trig_view(): trig_rec_t;
begin
  if trig.flag then
    return trig.slot[1 - trig.committed];
  endif;
  return trig.slot[trig.committed];
end;

function can_trigger(): boolean;
var
  rec: trig_rec_t;
begin
  rec := trig_view();
  return !halt & !rec.action & (rec.state = FLAT | rec.state = LONG);
end;

function action_flagged(): boolean;
var
  rec: trig_rec_t;
begin
  rec := trig_view();
  return rec.action;
end;

-- A write by the open epoch goes to the other slot and sets the flag.
-- Every other write goes to the committed slot, and it never finds a
-- speculative copy there that it would have to update as well.
procedure book_write(row: row_t; spec: boolean);
begin
  if spec then
    book.slot[1 - book.committed] := row;
    book.flag := true;
  else
    assert !book.flag "late book write meets a speculative copy";
    book.slot[book.committed] := row;
  endif;
end;

procedure mirror_write(row: mirror_row_t; spec: boolean);
begin
  if spec then
    mirror.slot[1 - mirror.committed] := row;
    mirror.flag := true;
  else
    assert !mirror.flag "late pair row write meets a speculative copy";
    mirror.slot[mirror.committed] := row;
  endif;
end;

-- The pair flops are read and written in one cycle.
procedure trig_write(rec: trig_rec_t; spec: boolean);
begin
  if spec then
    trig.slot[1 - trig.committed] := rec;
    trig.flag := true;
  else
    assert !trig.flag "late pair state write meets a speculative copy";
    trig.slot[trig.committed] := rec;
  endif;
  ref_trig := rec;
  if !spec then
    ref_trig_committed := rec;
  endif;
end;

function stable_state(s: trig_state_t): trig_state_t;
begin
  switch s
  case ENTRY_PENDING: return FLAT;
  case EXIT_PENDING: return LONG;
  else return s;
  endswitch;
end;

function host_apply(rec: trig_rec_t; cmd: host_cmd_t): trig_rec_t;
var
  r: trig_rec_t;
begin
  r := rec;
  switch cmd
  case CONFIRM_FILL:
    if r.state = ENTRY_PENDING then
      r.state := LONG;
    elsif r.state = EXIT_PENDING then
      r.state := FLAT;
    endif;
  case REJECT:
    r.state := stable_state(r.state);
  case CLEAR_HALT:
    if r.state = HALTED then
      r.state := FLAT;
    endif;
  case FORCE_FLAT:
    r.state := FLAT;
  endswitch;
  return r;
end;

-- Host commands write both slots, each from its own value.
procedure trig_host(cmd: host_cmd_t);
begin
  trig.slot[trig.committed] := host_apply(trig.slot[trig.committed], cmd);
  if trig.flag then
    trig.slot[1 - trig.committed] := host_apply(trig.slot[1 - trig.committed], cmd);
  endif;
  ref_trig := host_apply(ref_trig, cmd);
  ref_trig_committed := host_apply(ref_trig_committed, cmd);
  if cmd = CLEAR_HALT then
    halt := false;
  endif;
end;

-- The action flag clears in both slots once the action's last order is gone.
procedure action_done();
begin
  trig.slot[trig.committed].action := false;
  if trig.flag then
    trig.slot[1 - trig.committed].action := false;
  endif;
  ref_trig.action := false;
  ref_trig_committed.action := false;
end;

-- Order queue

procedure clear_order(var o: order_t);
begin
  undefine o;
  o.valid := false;
end;

procedure queue_push(spec: boolean);
begin
  assert queue_count < QUEUE_DEPTH "order queue overflow";
  queue[queue_count].valid := true;
  queue[queue_count].spec := spec;
  queue[queue_count].serial := action_serial;
  queue_count := queue_count + 1;
end;

procedure queue_pop();
begin
  for i: queue_index_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  clear_order(queue[queue_count]);
end;

procedure queue_drop_spec();
var
  kept: queue_count_t;
begin
  kept := 0;
  for i: queue_index_t do
    if i < queue_count & !queue[i].spec then
      queue[kept] := queue[i];
      kept := kept + 1;
    endif;
  endfor;
  for i: queue_index_t do
    if i >= kept then
      clear_order(queue[i]);
    endif;
  endfor;
  queue_count := kept;
end;

function orders_left(): boolean;
begin
  return queue_count > 0 | build.valid | wire.valid;
end;

function action_in_flight(): boolean;
begin
  return orders_left() | (stage[4].kind = PRICE & stage[4].trigger);
end;

function snd_in_use(): snd_offset_t;
begin
  return (wire.valid ? 1 : 0) + (build.valid ? 1 : 0);
end;

-- What the next read of each entry would see, in-flight writes included
function book_next_read(): row_t;
begin
  if writes_book(stage[2]) then
    return stage[2].row;
  elsif writes_book(stage[3]) then
    return stage[3].row;
  endif;
  return book_view();
end;

function mirror_next_read(): mirror_row_t;
begin
  if stage[3].kind = PRICE then
    return stage[3].mirror;
  endif;
  return mirror_view();
end;

procedure check_rollback();
begin
  assert book_next_read() = ref_book_committed "book differs from its state before the bad frame";
  assert mirror_next_read() = ref_mirror_committed "pair row differs from its state before the bad frame";
  assert trig_view() = ref_trig_committed "pair state differs from its state before the bad frame";
  for i: queue_index_t do
    assert !(i < queue_count & queue[i].spec) "bad frame's order still queued";
  endfor;
  assert !(build.valid & build.spec) "bad frame's order still being built";
  assert !(wire.valid & wire.spec) "bad frame's order still on the wire";
  assert snd_next = snd_in_use() "session sequence space not returned";
end;

-- An entry whose flag is clear keeps its committed copy in slot 0 between
-- cycles. Its other slot is dead, so it is left undefined.
procedure canonical();
begin
  if !book.flag then
    book.slot[0] := book.slot[book.committed];
    undefine book.slot[1];
    book.committed := 0;
  endif;
  if !mirror.flag then
    mirror.slot[0] := mirror.slot[mirror.committed];
    undefine mirror.slot[1];
    mirror.committed := 0;
  endif;
  if !trig.flag then
    trig.slot[0] := trig.slot[trig.committed];
    undefine trig.slot[1];
    trig.committed := 0;
  endif;
  if !action_in_flight() then
    action_serial := false;
  endif;
end;

-- One clock cycle. Stage 1 is the token entering this cycle. Every stage
-- reads the state as it was at the start of the cycle, writes land at its
-- end, and the verdict is applied after them.
procedure clock(entry: token_t; verdict: verdict_t; trigger: boolean; risk_pass: boolean;
                port: port_t);
var
  row: row_t;
  mirror_row: mirror_row_t;
  rec: trig_rec_t;
  view: trig_rec_t;
  moved: array [stage_t] of token_t;
  spec_orders: boolean;
begin
  stage[1] := entry;
  moved := stage;
  view := trig_view();

  -- stage 1, book read with forwarding from stages 2 and 3, newest first
  if writes_book(stage[1]) then
    if writes_book(stage[2]) then
      cover "book read forwarded from the newer of two writes" writes_book(stage[3]);
      row := stage[2].row;
    elsif writes_book(stage[3]) then
      row := stage[3].row;
    else
      row := book_view();
    endif;
    assert row = ref_book "book read sees a wrong value";
    if stage[1].kind = PRICE then
      row.price := stage[1].value;
    else
      row.size := stage[1].value;
    endif;
    ref_book := row;
    if !stage[1].spec then
      ref_book_committed := row;
    endif;
    moved[1].row := row;
  endif;

  -- stage 2, pair row read with forwarding from stage 3
  if stage[2].kind = PRICE then
    if stage[3].kind = PRICE then
      cover "pair row forwarded between the two legs" stage[3].inst != stage[2].inst;
      mirror_row := stage[3].mirror;
    else
      mirror_row := mirror_view();
    endif;
    assert mirror_row = ref_mirror "pair row read sees a wrong value";
    mirror_row[stage[2].inst] := stage[2].value;
    ref_mirror := mirror_row;
    if !stage[2].spec then
      ref_mirror_committed := mirror_row;
    endif;
    moved[2].mirror := mirror_row;
  endif;

  -- stage 3 reads the pair flops
  if stage[3].kind = PRICE then
    assert view = ref_trig "decision reads a wrong pair state";
    cover "decision reads a speculative pair state" trig.flag;
  endif;

  -- stage 4, risk
  if stage[4].kind = PRICE & stage[4].trigger then
    if risk_pass & queue_count = 0 then
      queue_push(stage[4].spec);
      queue_push(stage[4].spec);
    else
      rec := view;
      rec.state := stable_state(rec.state);
      rec.action := false;
      trig_write(rec, stage[4].spec);
    endif;
  endif;

  -- stage 3, book and pair row writes, decision, host command
  moved[3].trigger := false;
  switch stage[3].kind
  case PRICE:
    if stage[3].inst = 0 then
      book_write(stage[3].row, stage[3].spec);
    endif;
    mirror_write(stage[3].mirror, stage[3].spec);
    if trigger then
      rec := view;
      rec.state := (view.state = FLAT) ? ENTRY_PENDING : EXIT_PENDING;
      rec.action := true;
      trig_write(rec, stage[3].spec);
      action_serial := !action_serial;
      moved[3].trigger := true;
    endif;
  case SIZE:
    cover "late size write after its epoch closed good" !stage[3].spec;
    book_write(stage[3].row, stage[3].spec);
  case HOST:
    cover "host command while the open epoch holds the pair" trig.flag;
    cover "host command and risk result in one cycle" stage[4].kind = PRICE & stage[4].trigger;
    -- A host command lands after a risk result of the same cycle, so it
    -- wins the state field.
    trig_host(stage[3].host);
  endswitch;

  -- advance, keeping only the fields the next stage uses
  stage[4] := token_none();
  if moved[3].kind = PRICE & moved[3].trigger then
    stage[4].kind := PRICE;
    stage[4].spec := moved[3].spec;
    stage[4].trigger := true;
  endif;
  stage[3] := moved[2];
  if stage[3].kind != NO_TOKEN & stage[3].kind != HOST then
    undefine stage[3].value;
  endif;
  stage[2] := moved[1];
  if stage[2].kind = SIZE then
    undefine stage[2].value;
    undefine stage[2].inst;
  endif;
  stage[1] := token_none();

  -- transmit
  switch port
  case PORT_FCS_LEFT:
    -- snd_nxt commits, so every offset moves down by one
    assert wire.stamp = 0 "order sent with a wrong sequence number";
    if wire.spec then
      standing := true;
    endif;
    clear_order(wire);
    snd_next := snd_next - 1;
    if build.valid then
      build.stamp := build.stamp - 1;
    endif;
    if !orders_left() then
      cover "last order of a speculative action leaves" trig.flag;
      action_done();
    endif;
  case PORT_ADVANCE:
    if !wire.valid & build.valid then
      wire := build;
      clear_order(build);
    endif;
    if !build.valid & queue_count > 0 then
      build := queue[0];
      build.stamp := snd_next;
      snd_next := snd_next + 1;
      queue_pop();
    endif;
  case PORT_KILL:
    cover "kill while an order is on the wire" wire.valid;
    -- kill drops queued orders, the one on the wire finishes
    while queue_count > 0 do
      queue_pop();
    endwhile;
    if build.valid then
      clear_order(build);
      snd_next := snd_next - 1;
    endif;
    if !orders_left() then
      action_done();
    endif;
  endswitch;

  -- verdict broadcast
  switch verdict
  case VERDICT_GOOD:
    cover "good verdict with its messages still in the pipeline"
      exists s: stage_t do stage[s].kind != NO_TOKEN & stage[s].spec endexists;
    if book.flag then
      book.committed := 1 - book.committed;
      book.flag := false;
    endif;
    if mirror.flag then
      mirror.committed := 1 - mirror.committed;
      mirror.flag := false;
    endif;
    if trig.flag then
      trig.committed := 1 - trig.committed;
      trig.flag := false;
    endif;
    for s: stage_t do
      if stage[s].kind != NO_TOKEN then
        stage[s].spec := false;
      endif;
    endfor;
    for i: queue_index_t do
      if i < queue_count then
        queue[i].spec := false;
      endif;
    endfor;
    if build.valid then
      build.spec := false;
    endif;
    if wire.valid then
      wire.spec := false;
    endif;
    standing := false;
    ref_book_committed := ref_book;
    ref_mirror_committed := ref_mirror;
    ref_trig_committed := ref_trig;
    source.state := SRC_TAIL;

  case VERDICT_BAD:
    cover "bad verdict with its messages still in the pipeline"
      exists s: stage_t do stage[s].kind != NO_TOKEN & stage[s].spec endexists;
    cover "bad verdict aborts the order on the wire" wire.valid & wire.spec;
    cover "bad verdict after an order left, pair halted" standing;
    cover "bad verdict with a late write of the closed epoch in flight"
      exists s: stage_t do stage[s].kind != NO_TOKEN & !stage[s].spec & stage[s].kind != HOST endexists;
    book.flag := false;
    mirror.flag := false;
    trig.flag := false;
    for s: stage_t do
      if stage[s].kind != NO_TOKEN & stage[s].spec then
        stage[s] := token_none();
      endif;
    endfor;
    spec_orders := (wire.valid & wire.spec) | (build.valid & build.spec);
    queue_drop_spec();
    if build.valid & build.spec then
      clear_order(build);
    endif;
    if wire.valid & wire.spec then
      -- abort
      clear_order(wire);
    endif;
    if spec_orders then
      snd_next := snd_in_use();
    endif;
    if standing then
      halt := true;
      standing := false;
    endif;
    ref_book := ref_book_committed;
    ref_mirror := ref_mirror_committed;
    ref_trig := ref_trig_committed;
    undefine source;
    source.state := SRC_IDLE;
    check_rollback();
  endswitch;

  canonical();
end;

-- Inputs of one cycle

function choice_ok(choose: boolean): boolean;
begin
  return !choose | (stage[4].kind = PRICE & stage[4].trigger)
         | (stage[3].kind = PRICE & can_trigger());
end;

function verdict_ok(verdict: verdict_t): boolean;
begin
  return verdict = NO_VERDICT | source.state = SRC_OPEN;
end;

-- choose is the decision at stage 3 or the risk result at stage 4. They
-- never apply together, because an action in flight blocks the decision.
procedure cycle(entry: token_t; verdict: verdict_t; choose: boolean; port: port_t);
begin
  clock(entry, verdict, choose & stage[3].kind = PRICE & can_trigger(),
        choose & stage[4].kind = PRICE & stage[4].trigger, port);
end;

-- A price token never shares a cycle with its frame's verdict, which
-- follows the price on the port.
ruleset inst: inst_t; value: bit_t; choose: boolean do
  rule "price token"
    (source.state = SRC_IDLE | source.messages < 2) & choice_ok(choose)
  ==>
  var
    entry: token_t;
  begin
    if source.state = SRC_IDLE then
      source.state := SRC_OPEN;
      source.messages := 0;
    endif;
    source.messages := source.messages + 1;
    source.size_allowed := inst = 0;
    entry := token_none();
    entry.kind := PRICE;
    entry.inst := inst;
    entry.value := value;
    entry.spec := source.state = SRC_OPEN;
    cycle(entry, NO_VERDICT, choose, PORT_IDLE);
  end;
endruleset;

ruleset value: bit_t; verdict: verdict_t; choose: boolean do
  rule "late size token"
    source.state != SRC_IDLE & source.size_allowed & verdict_ok(verdict) & choice_ok(choose)
  ==>
  var
    entry: token_t;
  begin
    source.size_allowed := false;
    entry := token_none();
    entry.kind := SIZE;
    entry.inst := 0;
    entry.value := value;
    entry.spec := source.state = SRC_OPEN;
    cycle(entry, verdict, choose, PORT_IDLE);
  end;
endruleset;

-- Host commands enter the lane between messages.
ruleset cmd: host_cmd_t; verdict: verdict_t; choose: boolean do
  rule "host command"
    verdict_ok(verdict) & choice_ok(choose)
  ==>
  var
    entry: token_t;
  begin
    entry := token_none();
    entry.kind := HOST;
    entry.spec := false;
    entry.host := cmd;
    cycle(entry, verdict, choose, PORT_IDLE);
  end;
endruleset;

-- A token and a port event never share a cycle, since neither reads what
-- the other writes.
ruleset verdict: verdict_t; choose: boolean; port: port_t do
  rule "no token"
    verdict_ok(verdict) & choice_ok(choose)
    & (port = PORT_ADVANCE -> ((build.valid & !wire.valid) | (queue_count > 0 & !build.valid)))
    & (port = PORT_FCS_LEFT -> wire.valid)
    & (port = PORT_KILL -> (build.valid | queue_count > 0))
  ==>
  begin
    cycle(token_none(), verdict, choose, port);
  end;
endruleset;

-- A closed frame's last token has entered.
rule "frame tail ends"
  source.state = SRC_TAIL
==>
begin
  undefine source;
  source.state := SRC_IDLE;
end;

startstate
begin
  undefine book;
  book.slot[0].price := 0;
  book.slot[0].size := 0;
  book.committed := 0;
  book.flag := false;
  ref_book := book.slot[0];
  ref_book_committed := book.slot[0];
  undefine mirror;
  mirror.slot[0][0] := 0;
  mirror.slot[0][1] := 0;
  mirror.committed := 0;
  mirror.flag := false;
  ref_mirror := mirror.slot[0];
  ref_mirror_committed := mirror.slot[0];
  undefine trig;
  trig.slot[0].state := FLAT;
  trig.slot[0].action := false;
  trig.committed := 0;
  trig.flag := false;
  ref_trig := trig.slot[0];
  ref_trig_committed := trig.slot[0];
  halt := false;
  for s: stage_t do
    stage[s] := token_none();
  endfor;
  for i: queue_index_t do
    clear_order(queue[i]);
  endfor;
  queue_count := 0;
  clear_order(build);
  clear_order(wire);
  snd_next := 0;
  standing := false;
  undefine source;
  source.state := SRC_IDLE;
  action_serial := false;
end;

-- Checks

invariant "at most one action of the pair in flight"
  (forall i: queue_index_t do
     i < queue_count -> queue[i].serial = action_serial
   endforall)
  & (build.valid -> build.serial = action_serial)
  & (wire.valid -> wire.serial = action_serial)
  & ((stage[4].kind = PRICE & stage[4].trigger) -> !orders_left());

invariant "the action flag is set exactly while an action is in flight"
  action_in_flight() = action_flagged();

invariant "sequence numbers in use are contiguous"
  snd_next = snd_in_use()
  & (wire.valid -> wire.stamp = 0)
  & (build.valid -> build.stamp = (wire.valid ? 1 : 0));

liveness "every state can drain"
  source.state = SRC_IDLE & !orders_left()
  & forall s: stage_t do stage[s].kind = NO_TOKEN endforall;
