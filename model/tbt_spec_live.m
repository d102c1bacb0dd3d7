-- Speculation pipeline with an open frame on each leg's channel, cycle by cycle

const
  -- Two channels with lowest-free allocation never hold more than two ids
  -- of the pool of four.
  EPOCH_COUNT: 2;
  QUEUE_DEPTH: 1;
  VERSION_COUNT: 2;
  MESSAGES_PER_FRAME: 2;

type
  channel_t: 0..1;
  bit_t: 0..1;
  slot_t: 0..1;
  stage_t: 1..3;
  epoch_t: 0..EPOCH_COUNT - 1;
  -- reference worlds, bit c set when channel c's open frame is included
  world_t: 0..3;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  version_index_t: 0..VERSION_COUNT - 1;
  version_count_t: 0..VERSION_COUNT;
  -- sequence numbers counted from the committed snd_nxt
  snd_offset_t: 0..2;
  every_kind_t: 0..2;

  mask_t: array [epoch_t] of boolean;

  trig_state_t: enum { FLAT, ENTRY_PENDING, LONG, EXIT_PENDING, HALTED };
  token_kind_t: enum { NO_TOKEN, PRICE, HOST };
  host_cmd_t: enum { CONFIRM_FILL, CLEAR_HALT, TIMEOUT };
  verdict_t: enum { NO_VERDICT, VERDICT_GOOD, VERDICT_BAD };
  port_t: enum { PORT_IDLE, PORT_ADVANCE, PORT_FCS_LEFT, PORT_KILL };

  -- one leg's mirror, written only by messages of that leg's channel
  mirror_t: record
    slot: array [slot_t] of bit_t;
    committed: slot_t;
    flag: boolean;
    writer: epoch_t;
  end;

  trig_rec_t: record
    state: trig_state_t;
    action: boolean;
  end;

  version_t: record
    mask: mask_t;
    rec: trig_rec_t;
  end;

  token_t: record
    kind: token_kind_t;
    channel: channel_t;
    open: boolean;
    epoch: epoch_t;
    value: bit_t;
    mask: mask_t;
    host: host_cmd_t;
    decide: boolean;
    trigger: boolean;
  end;

  order_t: record
    valid: boolean;
    mask: mask_t;
    verify: boolean;
    stamp: snd_offset_t;
    serial: boolean;
  end;

  source_t: record
    open: boolean;
    messages: 0..MESSAGES_PER_FRAME;
    epoch: epoch_t;
  end;

  ref_t: record
    mirror: array [channel_t] of bit_t;
    mirror_dep: array [channel_t] of world_t;
    trig: trig_rec_t;
    trig_dep: world_t;
  end;

var
  mirror: array [channel_t] of mirror_t;
  committed: trig_rec_t;
  version: array [version_index_t] of version_t;
  version_count: version_count_t;
  halt: boolean;

  stage: array [stage_t] of token_t;

  queue: array [queue_index_t] of order_t;
  queue_count: queue_count_t;
  build: order_t;
  wire: order_t;
  snd_next: snd_offset_t;
  standing: mask_t;

  source: array [channel_t] of source_t;
  epoch_used: array [epoch_t] of boolean;
  verify_mode: array [channel_t] of boolean;

  -- state as if only the frames of a world had been received
  ref: array [world_t] of ref_t;
  action_serial: boolean;

-- Masks

function mask_none(): mask_t;
var
  m: mask_t;
begin
  for e: epoch_t do
    m[e] := false;
  endfor;
  return m;
end;

function mask_union(a: mask_t; b: mask_t): mask_t;
var
  m: mask_t;
begin
  for e: epoch_t do
    m[e] := a[e] | b[e];
  endfor;
  return m;
end;

function mask_empty(m: mask_t): boolean;
begin
  return forall e: epoch_t do !m[e] endforall;
end;

function mask_meets(a: mask_t; b: mask_t): boolean;
begin
  return exists e: epoch_t do a[e] & b[e] endexists;
end;

function mask_within(a: mask_t; b: mask_t): boolean;
begin
  return forall e: epoch_t do a[e] -> b[e] endforall;
end;

function mask_clear(m: mask_t; removed: mask_t): mask_t;
var
  r: mask_t;
begin
  for e: epoch_t do
    r[e] := m[e] & !removed[e];
  endfor;
  return r;
end;

-- The channels whose open frames a mask names
function world_of(m: mask_t): world_t;
var
  w: world_t;
begin
  w := 0;
  for c: channel_t do
    if source[c].open & m[source[c].epoch] then
      w := w + (c = 0 ? 1 : 2);
    endif;
  endfor;
  return w;
end;

function world_has(w: world_t; c: channel_t): boolean;
begin
  return (c = 0 & (w = 1 | w = 3)) | (c = 1 & (w = 2 | w = 3));
end;

function world_within(a: world_t; b: world_t): boolean;
begin
  return forall c: channel_t do world_has(a, c) -> world_has(b, c) endforall;
end;

function world_open(): world_t;
begin
  return (source[0].open ? 1 : 0) + (source[1].open ? 2 : 0);
end;

-- Pair versions

function newest(): trig_rec_t;
begin
  if version_count > 0 then
    return version[version_count - 1].rec;
  endif;
  return committed;
end;

function newest_action(): boolean;
var
  rec: trig_rec_t;
begin
  rec := newest();
  return rec.action;
end;

function newest_pending(): boolean;
var
  rec: trig_rec_t;
begin
  rec := newest();
  return rec.state = ENTRY_PENDING | rec.state = EXIT_PENDING;
end;

function newest_mask(): mask_t;
begin
  if version_count > 0 then
    return version[version_count - 1].mask;
  endif;
  return mask_none();
end;

-- The version a reader that depends on the frames of world w sees
function trig_in_world(w: world_t): trig_rec_t;
var
  rec: trig_rec_t;
begin
  rec := committed;
  for i: version_index_t do
    if i < version_count then
      if world_within(world_of(version[i].mask), w) then
        rec := version[i].rec;
      endif;
    endif;
  endfor;
  return rec;
end;

function mirror_in_world(c: channel_t; w: world_t): bit_t;
begin
  if mirror[c].flag & world_has(w, c) then
    return mirror[c].slot[1 - mirror[c].committed];
  endif;
  return mirror[c].slot[mirror[c].committed];
end;

-- What the next read of a leg's mirror sees in world w, the write in
-- stage 2 included
function mirror_next(c: channel_t; w: world_t): bit_t;
begin
  if stage[2].kind = PRICE then
    if stage[2].channel = c & (!stage[2].open | world_has(w, c)) then
      return stage[2].value;
    endif;
  endif;
  return mirror_in_world(c, w);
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
  case CLEAR_HALT:
    if r.state = HALTED then
      r.state := FLAT;
    endif;
  case TIMEOUT:
    if r.state = ENTRY_PENDING | r.state = EXIT_PENDING then
      r.state := HALTED;
    endif;
  endswitch;
  return r;
end;

-- Writes that reach every version
function every_apply(rec: trig_rec_t; kind: every_kind_t; cmd: host_cmd_t): trig_rec_t;
var
  r: trig_rec_t;
begin
  r := rec;
  switch kind
  case 0:
    -- risk failure
    r.state := stable_state(r.state);
    r.action := false;
  case 1:
    r := host_apply(r, cmd);
  case 2:
    -- last order of the action gone
    r.action := false;
  endswitch;
  return r;
end;

procedure write_every(kind: every_kind_t; cmd: host_cmd_t);
begin
  committed := every_apply(committed, kind, cmd);
  for i: version_index_t do
    if i < version_count then
      version[i].rec := every_apply(version[i].rec, kind, cmd);
    endif;
  endfor;
  for w: world_t do
    ref[w].trig := every_apply(ref[w].trig, kind, cmd);
  endfor;
end;

-- A decision writes the newest version when its mask equals the newest
-- mask, and adds a version when its mask is larger.
procedure write_decision(rec: trig_rec_t; m: mask_t);
var
  d: world_t;
begin
  assert mask_within(newest_mask(), m) "decision mask misses the version it read";
  if mask_empty(m) then
    committed := rec;
  elsif m = newest_mask() then
    version[version_count - 1].rec := rec;
  else
    assert version_count < VERSION_COUNT "pair needs a third speculative version";
    version[version_count].mask := m;
    version[version_count].rec := rec;
    version_count := version_count + 1;
  endif;

  d := world_of(m);
  for w: world_t do
    if world_within(d, w) then
      ref[w].trig := rec;
      ref[w].trig_dep := d;
    endif;
  endfor;
end;

function can_trigger(): boolean;
var
  rec: trig_rec_t;
begin
  rec := newest();
  return !halt & !rec.action & (rec.state = FLAT | rec.state = LONG);
end;

-- Order queue

procedure clear_order(var o: order_t);
begin
  undefine o;
  o.valid := false;
end;

procedure queue_push(m: mask_t; verify: boolean);
begin
  assert queue_count < QUEUE_DEPTH "order queue overflow";
  queue[queue_count].valid := true;
  queue[queue_count].mask := m;
  queue[queue_count].verify := verify;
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

function orders_left(): boolean;
begin
  return queue_count > 0 | build.valid | wire.valid;
end;

function action_in_flight(): boolean;
begin
  return orders_left() | (stage[3].kind = PRICE & stage[3].trigger);
end;

function snd_in_use(): snd_offset_t;
begin
  return (wire.valid ? 1 : 0) + (build.valid ? 1 : 0);
end;

-- An order in verify mode waits for the good verdict of every id in its mask.
function head_ready(): boolean;
begin
  return queue_count > 0 & (!queue[0].verify | mask_empty(queue[0].mask));
end;

-- Verdict broadcast

procedure apply_verdicts(good: mask_t; bad: mask_t; good_world: world_t; bad_world: world_t);
var
  kept: version_count_t;
  survivors: array [version_index_t] of version_t;
  aborted: boolean;
  next_ref: array [world_t] of ref_t;
  from: world_t;
begin
  -- mirrors
  for c: channel_t do
    if mirror[c].flag then
      if good[mirror[c].writer] then
        mirror[c].committed := 1 - mirror[c].committed;
        mirror[c].flag := false;
      elsif bad[mirror[c].writer] then
        mirror[c].flag := false;
      endif;
    endif;
  endfor;

  -- pair versions: drop those that read a bad frame, clear good bits,
  -- promote an empty mask to committed, merge equal neighbours
  kept := 0;
  undefine survivors;
  for i: version_index_t do
    if i < version_count then
      if !mask_meets(version[i].mask, bad) then
        version[i].mask := mask_clear(version[i].mask, good);
        if mask_empty(version[i].mask) then
          committed := version[i].rec;
        elsif kept = 0 then
          survivors[0] := version[i];
          kept := 1;
        elsif survivors[kept - 1].mask = version[i].mask then
          survivors[kept - 1] := version[i];
        else
          survivors[kept] := version[i];
          kept := kept + 1;
        endif;
      endif;
    endif;
  endfor;
  undefine version;
  for i: version_index_t do
    if i < kept then
      version[i] := survivors[i];
    endif;
  endfor;
  version_count := kept;

  -- pipeline stages: a message of a bad frame and an action that read one
  -- are squashed, while a message that only read a bad frame keeps its own
  -- mirror write and loses its decision
  for s: stage_t do
    if stage[s].kind = PRICE then
      if (s = 3 & mask_meets(stage[s].mask, bad)) | (stage[s].open & bad[stage[s].epoch]) then
        undefine stage[s];
        stage[s].kind := NO_TOKEN;
      else
        if mask_meets(stage[s].mask, bad) then
          cover "message keeps its own write and loses its decision" true;
          stage[s].decide := false;
        endif;
        stage[s].mask := mask_clear(mask_clear(stage[s].mask, bad), good);
        if stage[s].open & good[stage[s].epoch] then
          stage[s].open := false;
          undefine stage[s].epoch;
        endif;
      endif;
    endif;
  endfor;

  -- orders
  kept := 0;
  for i: queue_index_t do
    if i < queue_count then
      if !mask_meets(queue[i].mask, bad) then
        queue[kept] := queue[i];
        queue[kept].mask := mask_clear(queue[kept].mask, good);
        kept := kept + 1;
      endif;
    endif;
  endfor;
  for i: queue_index_t do
    if i >= kept then
      clear_order(queue[i]);
    endif;
  endfor;
  queue_count := kept;
  aborted := false;
  if build.valid then
    if mask_meets(build.mask, bad) then
      clear_order(build);
      aborted := true;
    else
      build.mask := mask_clear(build.mask, good);
    endif;
  endif;
  if wire.valid then
    if mask_meets(wire.mask, bad) then
      cover "bad verdict aborts the order on the wire" true;
      clear_order(wire);
      aborted := true;
    else
      wire.mask := mask_clear(wire.mask, good);
    endif;
  endif;
  if aborted then
    snd_next := snd_in_use();
  endif;
  if mask_meets(standing, bad) then
    cover "bad verdict after an order left, pair halted" true;
    halt := true;
  endif;
  standing := mask_clear(mask_clear(standing, bad), good);

  -- reference: worlds without a bad frame survive, good frames join every world
  for w: world_t do
    from := w;
    for c: channel_t do
      if world_has(good_world, c) & !world_has(from, c) then
        from := from + (c = 0 ? 1 : 2);
      endif;
      if world_has(bad_world, c) & world_has(from, c) then
        from := from - (c = 0 ? 1 : 2);
      endif;
    endfor;
    next_ref[w] := ref[from];
  endfor;
  ref := next_ref;
  for w: world_t do
    for c: channel_t do
      if world_has(good_world, c) then
        if world_has(ref[w].mirror_dep[c], c) then
          ref[w].mirror_dep[c] := 0;
        endif;
      endif;
    endfor;
    for c: channel_t do
      if world_has(good_world, c) & world_has(ref[w].trig_dep, c) then
        ref[w].trig_dep := ref[w].trig_dep - (c = 0 ? 1 : 2);
      endif;
    endfor;
  endfor;
end;

-- Only the frames still open can tell worlds apart. Idle slots, versions
-- and ids are left undefined.
procedure canonical();
begin
  for c: channel_t do
    if !mirror[c].flag then
      mirror[c].slot[0] := mirror[c].slot[mirror[c].committed];
      undefine mirror[c].slot[1];
      mirror[c].committed := 0;
      undefine mirror[c].writer;
    endif;
  endfor;
  for w: world_t do
    for c: channel_t do
      if !source[c].open & world_has(w, c) then
        ref[w] := ref[w - (c = 0 ? 1 : 2)];
      endif;
    endfor;
  endfor;
  if !action_in_flight() then
    action_serial := false;
  endif;
end;

function worlds_match(): boolean;
var
  rec: trig_rec_t;
begin
  for w: world_t do
    rec := trig_in_world(w);
    if rec != ref[w].trig then
      return false;
    endif;
    for c: channel_t do
      if mirror_next(c, w) != ref[w].mirror[c] then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- One clock cycle. Every stage reads the state as it was at the start of
-- the cycle, writes land at its end, and the verdicts are applied last.
procedure clock(entry: token_t; verdict: array [channel_t] of verdict_t; trigger: boolean;
                risk_pass: boolean; port: port_t);
var
  moved: array [stage_t] of token_t;
  other: channel_t;
  value: bit_t;
  dep: mask_t;
  own: world_t;
  rec: trig_rec_t;
  m: mask_t;
  good: mask_t;
  bad: mask_t;
  good_world: world_t;
  bad_world: world_t;
  w: world_t;
begin
  stage[1] := entry;
  moved := stage;
  w := world_open();

  -- stage 1, read of the other leg's mirror, forwarded from stage 2
  if stage[1].kind = PRICE then
    other := 1 - stage[1].channel;
    dep := mask_none();
    if stage[2].kind = PRICE & stage[2].channel = other then
      cover "mirror read forwarded from the other channel's open frame" stage[2].open;
      value := stage[2].value;
      if stage[2].open then
        dep[stage[2].epoch] := true;
      endif;
    else
      value := mirror_in_world(other, 3);
      if mirror[other].flag then
        dep[mirror[other].writer] := true;
      endif;
    endif;
    assert value = ref[w].mirror[other] "mirror read sees a wrong value";
    moved[1].mask := mask_union(stage[1].mask, dep);
    assert world_of(moved[1].mask)
           = ref[w].mirror_dep[other] + (stage[1].open ? (stage[1].channel = 0 ? 1 : 2) : 0)
      "token mask differs from what it read";

    -- the own leg's write counts in message order
    own := stage[1].open ? (stage[1].channel = 0 ? 1 : 2) : 0;
    for v: world_t do
      if world_within(own, v) then
        ref[v].mirror[stage[1].channel] := stage[1].value;
        ref[v].mirror_dep[stage[1].channel] := own;
      endif;
    endfor;
  endif;

  -- stage 3, risk
  if stage[3].kind = PRICE & stage[3].trigger then
    if risk_pass & queue_count = 0 then
      queue_push(stage[3].mask, verify_mode[stage[3].channel]);
    else
      write_every(0, CONFIRM_FILL);
    endif;
  endif;

  -- stage 2, own leg's mirror write, decision, host command
  moved[2].trigger := false;
  switch stage[2].kind
  case PRICE:
    alias mr: mirror[stage[2].channel] do
      if stage[2].open then
        assert !(mr.flag & mr.writer != stage[2].epoch) "mirror has two open writers";
        mr.slot[1 - mr.committed] := stage[2].value;
        mr.flag := true;
        mr.writer := stage[2].epoch;
      else
        assert !mr.flag "late mirror write meets a speculative copy";
        mr.slot[mr.committed] := stage[2].value;
      endif;
    endalias;
    if stage[2].decide then
      assert newest() = ref[w].trig & world_of(newest_mask()) = ref[w].trig_dep
        "decision reads a wrong pair state";
    endif;
    if trigger then
      m := mask_union(stage[2].mask, newest_mask());
      cover "decision depends on both open frames" world_of(m) = 3;
      cover "decision adds a second version" version_count = 1 & m != newest_mask();
      rec := newest();
      rec.state := (rec.state = FLAT) ? ENTRY_PENDING : EXIT_PENDING;
      rec.action := true;
      write_decision(rec, m);
      action_serial := !action_serial;
      moved[2].trigger := true;
      moved[2].mask := m;
    endif;
  case HOST:
    cover "host command with two versions" version_count = 2;
    write_every(1, stage[2].host);
    if stage[2].host = CLEAR_HALT then
      halt := false;
    endif;
  endswitch;

  -- advance, keeping only what the next stage uses
  undefine stage[3];
  stage[3].kind := NO_TOKEN;
  if moved[2].kind = PRICE & moved[2].trigger then
    stage[3].kind := PRICE;
    stage[3].channel := moved[2].channel;
    stage[3].open := false;
    stage[3].mask := moved[2].mask;
    stage[3].trigger := true;
  endif;
  stage[2] := moved[1];
  undefine stage[1];
  stage[1].kind := NO_TOKEN;

  -- transmit
  switch port
  case PORT_FCS_LEFT:
    assert wire.stamp = 0 "order sent with a wrong sequence number";
    standing := mask_union(standing, wire.mask);
    clear_order(wire);
    snd_next := snd_next - 1;
    if build.valid then
      build.stamp := build.stamp - 1;
    endif;
    if !orders_left() then
      write_every(2, CONFIRM_FILL);
    endif;
  case PORT_ADVANCE:
    if !wire.valid & build.valid then
      wire := build;
      clear_order(build);
    endif;
    if !build.valid & head_ready() then
      cover "verify order starts after its verdicts" queue[0].verify;
      build := queue[0];
      build.stamp := snd_next;
      snd_next := snd_next + 1;
      queue_pop();
    endif;
  case PORT_KILL:
    while queue_count > 0 do
      queue_pop();
    endwhile;
    if build.valid then
      clear_order(build);
      snd_next := snd_next - 1;
    endif;
    if !orders_left() then
      write_every(2, CONFIRM_FILL);
    endif;
  endswitch;

  -- verdict broadcast, good and bad masks
  good := mask_none();
  bad := mask_none();
  good_world := 0;
  bad_world := 0;
  for c: channel_t do
    if verdict[c] != NO_VERDICT then
      assert source[c].open "verdict with no open frame";
      if verdict[c] = VERDICT_GOOD then
        good[source[c].epoch] := true;
        good_world := good_world + (c = 0 ? 1 : 2);
      else
        bad[source[c].epoch] := true;
        bad_world := bad_world + (c = 0 ? 1 : 2);
      endif;
    endif;
  endfor;
  if good_world != 0 | bad_world != 0 then
    cover "two verdicts in one cycle, one good and one bad" good_world != 0 & bad_world != 0;
    cover "two good verdicts in one cycle" good_world = 3;
    apply_verdicts(good, bad, good_world, bad_world);
    for c: channel_t do
      if verdict[c] != NO_VERDICT then
        epoch_used[source[c].epoch] := false;
        undefine source[c];
        source[c].open := false;
      endif;
    endfor;
    assert worlds_match() "state after the verdicts differs from its reference";
  endif;

  canonical();
end;

-- Inputs of one cycle

function choice_ok(choose: boolean): boolean;
begin
  return !choose | (stage[3].kind = PRICE & stage[3].trigger)
         | (stage[2].kind = PRICE & stage[2].decide & can_trigger());
end;

function verdict_ok(c: channel_t; verdict: verdict_t): boolean;
begin
  return verdict = NO_VERDICT | source[c].open;
end;

procedure cycle(entry: token_t; verdict_0: verdict_t; verdict_1: verdict_t; choose: boolean;
                port: port_t);
var
  verdict: array [channel_t] of verdict_t;
begin
  verdict[0] := verdict_0;
  verdict[1] := verdict_1;
  clock(entry, verdict, choose & stage[2].kind = PRICE & stage[2].decide & can_trigger(),
        choose & stage[3].kind = PRICE & stage[3].trigger, port);
end;

-- A price token never shares a cycle with its own frame's verdict. A frame
-- takes the lowest free epoch id with its first token.
ruleset c: channel_t; value: bit_t; other_verdict: verdict_t; choose: boolean do
  rule "price token"
    (!source[c].open | source[c].messages < (c = 0 ? MESSAGES_PER_FRAME : 1))
    & verdict_ok(1 - c, other_verdict) & choice_ok(choose)
  ==>
  var
    entry: token_t;
    found: boolean;
  begin
    if !source[c].open then
      found := false;
      for e: epoch_t do
        if !found & !epoch_used[e] then
          found := true;
          epoch_used[e] := true;
          source[c].epoch := e;
        endif;
      endfor;
      assert found "epoch pool empty";
      source[c].open := true;
      source[c].messages := 0;
    endif;
    source[c].messages := source[c].messages + 1;
    undefine entry;
    entry.kind := PRICE;
    entry.channel := c;
    entry.open := true;
    entry.epoch := source[c].epoch;
    entry.value := value;
    entry.decide := true;
    entry.mask := mask_none();
    entry.mask[source[c].epoch] := true;
    if c = 0 then
      cycle(entry, NO_VERDICT, other_verdict, choose, PORT_IDLE);
    else
      cycle(entry, other_verdict, NO_VERDICT, choose, PORT_IDLE);
    endif;
  end;
endruleset;

-- Host commands and the timeout scan enter the lane between messages, in
-- cycles without a verdict.
ruleset cmd: host_cmd_t; choose: boolean do
  rule "host command"
    choice_ok(choose) & (cmd = TIMEOUT -> newest_pending())
  ==>
  var
    entry: token_t;
  begin
    undefine entry;
    entry.kind := HOST;
    entry.host := cmd;
    cycle(entry, NO_VERDICT, NO_VERDICT, choose, PORT_IDLE);
  end;
endruleset;

ruleset verdict_0: verdict_t; verdict_1: verdict_t; choose: boolean; port: port_t do
  rule "no token"
    verdict_ok(0, verdict_0) & verdict_ok(1, verdict_1) & choice_ok(choose)
    & (port = PORT_ADVANCE -> ((build.valid & !wire.valid) | (head_ready() & !build.valid)))
    & (port = PORT_FCS_LEFT -> wire.valid)
    & (port = PORT_KILL -> (build.valid | queue_count > 0))
  ==>
  var
    entry: token_t;
  begin
    undefine entry;
    entry.kind := NO_TOKEN;
    cycle(entry, verdict_0, verdict_1, choose, port);
  end;
endruleset;

-- Channel 0 runs cut-through and channel 1 verify.
startstate
  begin
    undefine mirror;
    for c: channel_t do
      mirror[c].slot[0] := 0;
      mirror[c].committed := 0;
      mirror[c].flag := false;
    endfor;
    committed.state := FLAT;
    committed.action := false;
    undefine version;
    version_count := 0;
    halt := false;
    undefine stage;
    for s: stage_t do
      stage[s].kind := NO_TOKEN;
    endfor;
    for i: queue_index_t do
      clear_order(queue[i]);
    endfor;
    queue_count := 0;
    clear_order(build);
    clear_order(wire);
    snd_next := 0;
    standing := mask_none();
    undefine source;
    for c: channel_t do
      source[c].open := false;
    endfor;
    for e: epoch_t do
      epoch_used[e] := false;
    endfor;
    verify_mode[0] := false;
    verify_mode[1] := true;
    for w: world_t do
      for c: channel_t do
        ref[w].mirror[c] := 0;
        ref[w].mirror_dep[c] := 0;
      endfor;
      ref[w].trig := committed;
      ref[w].trig_dep := 0;
    endfor;
    action_serial := false;
  end;

-- Checks

invariant "no mask names a free epoch id"
  forall e: epoch_t do
    !epoch_used[e] ->
      ((forall s: stage_t do stage[s].kind = PRICE -> !stage[s].mask[e] endforall)
       & (forall i: version_index_t do i < version_count -> !version[i].mask[e] endforall)
       & (forall i: queue_index_t do i < queue_count -> !queue[i].mask[e] endforall)
       & (build.valid -> !build.mask[e]) & (wire.valid -> !wire.mask[e]) & !standing[e]
       & !(exists c: channel_t do mirror[c].flag & mirror[c].writer = e endexists))
  endforall;

invariant "an epoch id is held by one open frame"
  !(source[0].open & source[1].open & source[0].epoch = source[1].epoch);

invariant "pair versions nest"
  (version_count = 2 ->
     (mask_within(version[0].mask, version[1].mask) & version[0].mask != version[1].mask))
  & forall i: version_index_t do i < version_count -> !mask_empty(version[i].mask) endforall;

invariant "at most one action of the pair in flight"
  (forall i: queue_index_t do
     i < queue_count -> queue[i].serial = action_serial
   endforall)
  & (build.valid -> build.serial = action_serial)
  & (wire.valid -> wire.serial = action_serial)
  & ((stage[3].kind = PRICE & stage[3].trigger) -> !orders_left());

invariant "the action flag is set exactly while an action is in flight"
  action_in_flight() = newest_action()
  & action_in_flight() = ref[world_open()].trig.action;

invariant "sequence numbers in use are contiguous"
  snd_next = snd_in_use()
  & (wire.valid -> wire.stamp = 0)
  & (build.valid -> build.stamp = (wire.valid ? 1 : 0));

invariant "a verify-mode order leaves only after its verdicts"
  (build.valid & build.verify -> mask_empty(build.mask))
  & (wire.valid & wire.verify -> mask_empty(wire.mask));

liveness "every state can drain"
  !source[0].open & !source[1].open & !orders_left()
  & forall s: stage_t do stage[s].kind = NO_TOKEN endforall;
