-- Snoop pipeline of one node, one dual-tag bank, cycle by cycle

const
  WAYS: 2;
  SOURCES: 2;
  BUFFER_DEPTH: 2;
  -- a two-bit counter, so a count above WAYS is still seen before it wraps
  COUNTER_MAX: 3;
  PROBED: 0;
  OTHER: 1;
  -- The default run keeps both lines on one counter. Lines with a counter
  -- each double the run time, past the five minutes of make model.
  SEPARATE_HASHES: false;

type
  line_t: 0..1;
  way_t: 0..WAYS - 1;
  source_t: 0..SOURCES - 1;
  hash_t: 0..1;
  counter_t: 0..COUNTER_MAX;
  phase_t: 0..2;
  buffer_index_t: 0..BUFFER_DEPTH - 1;
  buffer_count_t: 0..BUFFER_DEPTH;

  msg_t: enum { READ_SHARED, READ_UNIQUE, UPGRADE, READ_ONCE, WRITE_PARTIAL };
  state_t: enum { LINE_I, LINE_S, LINE_E, LINE_M };
  resp_t: enum { RESP_NONE, RESP_ACK, RESP_NACK };
  action_t: enum { NO_ACTION, SUPPLY_KEEP, SUPPLY_SHARE, GIVE_UP, WRITE_BACK };
  request_t: enum { REQ_SHARED, REQ_UNIQUE, REQ_UPGRADE };
  progress_t: enum { WAITING, ON_RING, WON, FILLING };
  event_t: enum { EV_NONE, EV_ALLOCATE, EV_FILL, EV_GRANT, EV_EVICT, EV_DIRTY,
                  EV_RESERVE, EV_UNRESERVE, EV_CLOSE_WINDOW, EV_EXPIRE_ESCALATION,
                  EV_FILL_OTHER, EV_EVICT_OTHER, EV_FILL_DONE, EV_UNPARK };
  filter_change_t: enum { FILTER_NONE, FILTER_UP, FILTER_DOWN };

  -- Slot in the first stage: 0 empty, 1 own probe coming back, 2 to 21 a
  -- foreign probe to the probed line (message, escalated, source), 22 to 26
  -- a foreign probe to the other line.
  content_t: 0..26;
  -- Trailing response field: none, ack, ack with exclusive, nack
  field_choice_t: 0..3;

  way_entry_t: record
    state: state_t;
    line: line_t;
  end;

  probe_t: record
    line: line_t;
    msg: msg_t;
    escalated: boolean;
    source: source_t;
  end;

  decision_t: record
    resp: resp_t;
    action: action_t;
    invalidate: boolean;
    stale: boolean;
  end;

  mshr_t: record
    busy: boolean;
    request: request_t;
    progress: progress_t;
    exclusive: boolean;
    stale: boolean;
    copy_lost: boolean;
  end;

  buffered_write_t: record
    way: way_t;
    entry: way_entry_t;
  end;

  handover_t: record
    valid: boolean;
    way: way_t;
    entry: way_entry_t;
    opens_window: boolean;
  end;

  filter_op_t: record
    change: filter_change_t;
    hash: hash_t;
  end;

  pipe_t: record
    valid: boolean;
    probe: probe_t;
    count: counter_t;
    read: boolean;
    data: array [way_t] of way_entry_t;
    decision: decision_t;
    way: way_t;
    state: state_t;
    room: boolean;
  end;

var
  phase: phase_t;
  hashes_alias: boolean;

  -- snoop side
  bank: array [way_t] of way_entry_t;
  buffer: array [buffer_index_t] of buffered_write_t;
  buffered: buffer_count_t;
  filter: array [hash_t] of counter_t;
  commit_filter: filter_op_t;
  handover_filter: filter_op_t;
  handover: handover_t;
  pipe: pipe_t;

  -- core side: the owner reply that the L2 can park, the command on its
  -- way to the L2, the data read of an owner reply before its command, and
  -- a core store that landed between the two
  l2: array [way_t] of way_entry_t;
  parked: boolean;
  command_valid: boolean;
  reply_read: boolean;
  store_lost: boolean;

  -- flop tables of the probed line
  own_return: boolean;
  mshr: mshr_t;
  window: boolean;
  reserved: boolean;
  escalation_valid: boolean;
  escalation_source: source_t;

  -- non-pipelined reference
  reference: array [line_t] of state_t;
  reference_stale: boolean;
  port_busy: boolean;

-- Lines, ways and counters

function hash(l: line_t): hash_t;
begin
  if l = PROBED | hashes_alias then return 0; else return 1; end;
end;

function invalidating(m: msg_t): boolean;
begin
  return m = READ_UNIQUE | m = UPGRADE | m = WRITE_PARTIAL;
end;

function owner_state(s: state_t): boolean;
begin
  return s = LINE_E | s = LINE_M;
end;

function holds(e: way_entry_t; l: line_t): boolean;
begin
  return e.state != LINE_I & e.line = l;
end;

function same_entry(a: way_entry_t; b: way_entry_t): boolean;
begin
  if a.state != b.state then return false; end;
  if a.state = LINE_I then return true; end;
  return a.line = b.line;
end;

function l2_state(l: line_t): state_t;
begin
  for w: way_t do
    if holds(l2[w], l) then return l2[w].state; end;
  end;
  return LINE_I;
end;

function l2_way(l: line_t): way_t;
begin
  for w: way_t do
    if holds(l2[w], l) then return w; end;
  end;
  error "line not in the L2";
end;

function has_free_way(): boolean;
begin
  return exists w: way_t do l2[w].state = LINE_I end;
end;

function free_way(): way_t;
begin
  for w: way_t do
    if l2[w].state = LINE_I then return w; end;
  end;
  error "no free way";
end;

function l2_count(h: hash_t): counter_t;
var n: counter_t;
begin
  n := 0;
  for w: way_t do
    if l2[w].state != LINE_I then
      if hash(l2[w].line) = h then n := n + 1; end;
    end;
  end;
  return n;
end;

-- A bank read returns the RAM with buffered writes laid over it, oldest first
function bank_view(w: way_t): way_entry_t;
var e: way_entry_t;
begin
  e := bank[w];
  for i: buffer_index_t do
    if i < buffered then
      if buffer[i].way = w then e := buffer[i].entry; end;
    end;
  end;
  return e;
end;

-- The registered hand-over reaches the bank a cycle after the L2 tags
function way_follows(w: way_t): boolean;
var e: way_entry_t;
begin
  e := bank_view(w);
  if handover.valid then
    if handover.way = w then e := handover.entry; end;
  end;
  return same_entry(e, l2[w]);
end;

function pending(h: hash_t; c: filter_change_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if handover_filter.change = c & handover_filter.hash = h then n := n + 1; end;
  if commit_filter.change = c & commit_filter.hash = h then n := n + 1; end;
  return n;
end;

-- Response rules, the same for the pipeline and the reference

function owning(m: mshr_t): boolean;
begin
  if !m.busy then return false; end;
  return (m.progress = WON | m.progress = FILLING) & (m.request != REQ_SHARED | m.exclusive);
end;

-- Every owner action of the model needs data, so an owner without room for
-- a parked reply nacks. Only the home answers an Upgrade, so a node owner
-- nacks one as a protocol error.
function decide(st: state_t; m: mshr_t; in_window: boolean; is_reserved: boolean;
                blocked: boolean; room: boolean; p: probe_t): decision_t;
var d: decision_t;
begin
  d.resp := RESP_NONE;
  d.action := NO_ACTION;
  if in_window then
    d.resp := RESP_NACK;
  elsif owning(m) then
    d.resp := RESP_NACK;
  elsif owner_state(st) then
    if is_reserved | blocked | !room | p.msg = UPGRADE then
      d.resp := RESP_NACK;
    elsif p.msg = WRITE_PARTIAL & st = LINE_M then
      d.resp := RESP_NACK;
      d.action := WRITE_BACK;
    else
      d.resp := RESP_ACK;
      switch p.msg
      case READ_SHARED: d.action := SUPPLY_SHARE;
      case READ_ONCE: d.action := SUPPLY_KEEP;
      else d.action := GIVE_UP;
      end;
    end;
  elsif st = LINE_S & invalidating(p.msg) & m.busy & m.request = REQ_UPGRADE & m.progress = ON_RING then
    d.resp := RESP_NACK;
  end;
  d.invalidate := st = LINE_S & invalidating(p.msg);
  d.stale := invalidating(p.msg) & m.busy & m.request = REQ_SHARED &
             (m.progress = ON_RING | ((m.progress = WON | m.progress = FILLING) & !m.exclusive));
  return d;
end;

function next_state(st: state_t; d: decision_t; field: resp_t): state_t;
var s: state_t; final: resp_t;
begin
  s := st;
  if field = RESP_NONE then final := d.resp; else final := field; end;
  if field = RESP_NONE & d.resp = RESP_ACK then
    if d.action = SUPPLY_SHARE then s := LINE_S;
    elsif d.action = GIVE_UP then s := LINE_I;
    end;
  end;
  if field = RESP_NONE & d.action = WRITE_BACK then s := LINE_I; end;
  if d.invalidate & final != RESP_NACK then s := LINE_I; end;
  return s;
end;

-- A window opened by the registered hand-over counts as open for the decision
function window_open(): boolean;
begin
  if handover.valid then
    if handover.opens_window then return true; end;
  end;
  return window;
end;

function blocked_by_escalation(p: probe_t): boolean;
begin
  return p.line = PROBED & escalation_valid & escalation_source != p.source;
end;

-- The other line never has an MSHR, a window, a reservation or a record
function decide_line(st: state_t; room: boolean; p: probe_t): decision_t;
var idle: mshr_t;
begin
  if p.line = PROBED then
    return decide(st, mshr, window_open(), reserved, blocked_by_escalation(p), room, p);
  end;
  undefine idle;
  idle.busy := false;
  return decide(st, idle, false, false, false, room, p);
end;

function owner_now(): boolean;
begin
  if owner_state(reference[PROBED]) then return true; end;
  return owning(mshr);
end;

-- The L2 parks core requests to the probed line while the snoop unit holds
-- its lock: at t+2 for a probe whose set was read or met a hand-over at
-- t+1, at t+3 for an owner decision, and at t+4 while its command is
-- offered
procedure core_store(store: boolean; snoop_lock: boolean);
begin
  if store & l2_state(PROBED) = LINE_M & !snoop_lock & !command_valid then
    if reply_read then store_lost := true; end;
  end;
end;

-- Presence filter and dual-tag write buffer

procedure apply_filter(op: filter_op_t);
begin
  if op.change = FILTER_UP then
    assert filter[op.hash] < WAYS "presence filter counter exceeds the ways";
    filter[op.hash] := filter[op.hash] + 1;
  elsif op.change = FILTER_DOWN then
    assert filter[op.hash] > 0 "presence filter counter underflow";
    filter[op.hash] := filter[op.hash] - 1;
  end;
end;

function filter_update(old: way_entry_t; e: way_entry_t): filter_op_t;
var op: filter_op_t;
begin
  op.change := FILTER_NONE;
  undefine op.hash;
  if old.state = LINE_I & e.state != LINE_I then
    op.change := FILTER_UP;
    op.hash := hash(e.line);
  elsif old.state != LINE_I & e.state = LINE_I then
    op.change := FILTER_DOWN;
    op.hash := hash(old.line);
  end;
  return op;
end;

procedure push(w: way_t; e: way_entry_t);
begin
  assert buffered < BUFFER_DEPTH "dual-tag write buffer overflow";
  buffer[buffered].way := w;
  buffer[buffered].entry := e;
  buffered := buffered + 1;
end;

-- Oldest buffered write into the RAM, in a cycle without a bank read
procedure drain();
begin
  if buffered > 0 then
    assert !port_busy "bank written in its read cycle";
    bank[buffer[0].way] := buffer[0].entry;
    for i: buffer_index_t do
      if i + 1 < buffered then buffer[i] := buffer[i + 1]; end;
    end;
    buffered := buffered - 1;
    undefine buffer[buffered];
  end;
end;

-- Core-side change of a way, taken only in the bank-read cycle. The L2
-- writes its tags now, and the snoop unit registers the change for the
-- bank and the window table.
procedure hand_over(w: way_t; e: way_entry_t);
begin
  handover_filter := filter_update(l2[w], e);
  l2[w] := e;
  handover.valid := true;
  handover.way := w;
  handover.entry := e;
  handover.opens_window := false;
end;

procedure clear_handover();
begin
  undefine handover;
  handover.valid := false;
end;

procedure clear_mshr();
begin
  undefine mshr;
  mshr.busy := false;
  undefine reference_stale;
end;

-- Commit of the probe decided in the cycle before

procedure commit(field: resp_t);
var p: probe_t; d: decision_t; r: decision_t; final: resp_t; ns: state_t; e: way_entry_t;
begin
  p := pipe.probe;
  d := pipe.decision;
  r := decide_line(reference[p.line], pipe.room, p);
  assert d.resp = r.resp "pipelined response differs from the reference";
  assert d.action = r.action "pipelined owner action differs from the reference";
  assert d.invalidate = r.invalidate "pipelined sharer invalidation differs from the reference";
  assert d.stale = r.stale "pipelined stale-fill mark differs from the reference";

  if field = RESP_NONE then final := d.resp; else final := field; end;

  -- tables
  if field = RESP_NONE & d.action != NO_ACTION & d.action != SUPPLY_KEEP then
    window := true;
  end;
  if d.invalidate & final != RESP_NACK & p.line = PROBED & mshr.busy then
    if mshr.request = REQ_UPGRADE & mshr.progress = WAITING then
      mshr.copy_lost := true;
    end;
  end;
  if d.stale & final != RESP_NACK then mshr.stale := true; end;
  if p.escalated then
    escalation_valid := true;
    escalation_source := p.source;
  end;

  -- Pipeline: the way found by the decision changes now in the L2 and joins
  -- the write buffer in this cycle, ahead of the next hand-over, because a
  -- hand-over may reuse the way this commit frees.
  ns := next_state(pipe.state, d, field);
  if ns != pipe.state then
    e.state := ns;
    if ns = LINE_I then undefine e.line; else e.line := p.line; end;
    commit_filter := filter_update(l2[pipe.way], e);
    l2[pipe.way] := e;
    push(pipe.way, e);
  end;

  -- A fill of E or M still held for the core belongs to the core
  if field = RESP_NONE & d.action != NO_ACTION & p.line = PROBED & mshr.busy then
    assert mshr.progress != FILLING "line taken while the core has not yet taken its fill";
  end;

  -- Owner command to the L2 in the next cycle, with data for every action
  if field = RESP_NONE & d.action != NO_ACTION & p.line = PROBED then
    command_valid := true;
  end;
  if !(field = RESP_NONE & d.action != NO_ACTION) then reply_read := false; end;

  -- reference
  reference[p.line] := next_state(reference[p.line], r, field);
  if r.stale & final != RESP_NACK then reference_stale := true; end;

  undefine pipe;
  pipe.valid := false;
end;

procedure read_response(field: resp_t; exclusive: boolean);
begin
  if field = RESP_ACK then
    mshr.progress := WON;
    if mshr.request = REQ_SHARED then
      mshr.exclusive := exclusive;
    else
      mshr.exclusive := true;
      undefine mshr.stale;
      undefine reference_stale;
    end;
  else
    mshr.progress := WAITING;
    if mshr.request = REQ_UPGRADE then mshr.request := REQ_UNIQUE; end;
    undefine mshr.stale;
    undefine mshr.exclusive;
    undefine reference_stale;
  end;
  undefine mshr.copy_lost;
  own_return := false;
end;

-- Core side and timers

function legal_event(ev: event_t; r: request_t): boolean;
begin
  if ev != EV_ALLOCATE & r != REQ_SHARED then return false; end;
  switch ev
  case EV_NONE:
    return true;
  case EV_ALLOCATE:
    if mshr.busy then return false; end;
    if r = REQ_UPGRADE then return reference[PROBED] = LINE_S; end;
    return reference[PROBED] = LINE_I;
  case EV_FILL_DONE:
    return mshr.busy & mshr.progress = FILLING;
  case EV_UNPARK:
    return parked;
  case EV_FILL:
    if !(mshr.busy & mshr.progress = WON & mshr.request != REQ_UPGRADE) then return false; end;
    return reference[PROBED] != LINE_I | has_free_way() |
           (mshr.request = REQ_SHARED & !mshr.exclusive & mshr.stale);
  case EV_GRANT:
    return mshr.busy & mshr.progress = WON & mshr.request = REQ_UPGRADE;
  case EV_EVICT:
    return reference[PROBED] != LINE_I & !mshr.busy;
  case EV_DIRTY:
    return reference[PROBED] = LINE_E;
  case EV_RESERVE:
    return !reserved & owner_state(reference[PROBED]);
  case EV_UNRESERVE:
    return reserved;
  case EV_CLOSE_WINDOW:
    return window;
  case EV_EXPIRE_ESCALATION:
    return escalation_valid;
  case EV_FILL_OTHER:
    return reference[OTHER] = LINE_I & has_free_way();
  case EV_EVICT_OTHER:
    return reference[OTHER] != LINE_I;
  end;
  return false;
end;

procedure core_event(ev: event_t; r: request_t);
var e: way_entry_t; w: way_t;
begin
  switch ev
  case EV_NONE:
  case EV_ALLOCATE:
    mshr.busy := true;
    mshr.request := r;
    mshr.progress := WAITING;
    undefine mshr.exclusive;
    undefine mshr.stale;
    if r = REQ_UPGRADE then mshr.copy_lost := false; else undefine mshr.copy_lost; end;
  case EV_FILL:
    -- A stale Read-Only fill serves the waiting access and is not installed
    e.line := PROBED;
    if mshr.request = REQ_UNIQUE then e.state := LINE_M;
    elsif mshr.exclusive then e.state := LINE_E;
    else e.state := LINE_S;
    end;
    if !(e.state = LINE_S & mshr.stale) then
      if l2_state(PROBED) != LINE_I then w := l2_way(PROBED); else w := free_way(); end;
      hand_over(w, e);
    end;
    if !(e.state = LINE_S & reference_stale) then reference[PROBED] := e.state; end;
    mshr.progress := FILLING;
  case EV_GRANT:
    assert reference[PROBED] = LINE_S "Upgrade grant finds no copy";
    e.line := PROBED;
    e.state := LINE_M;
    hand_over(l2_way(PROBED), e);
    reference[PROBED] := LINE_M;
    mshr.progress := FILLING;
  case EV_FILL_DONE:
    clear_mshr();
  case EV_UNPARK:
    parked := false;
  case EV_EVICT:
    undefine e;
    e.state := LINE_I;
    hand_over(l2_way(PROBED), e);
    handover.opens_window := owner_state(reference[PROBED]);
    reference[PROBED] := LINE_I;
    reserved := false;
  case EV_DIRTY:
    e.line := PROBED;
    e.state := LINE_M;
    hand_over(l2_way(PROBED), e);
    reference[PROBED] := LINE_M;
  case EV_RESERVE:
    reserved := true;
  case EV_UNRESERVE:
    reserved := false;
  case EV_CLOSE_WINDOW:
    window := false;
  case EV_EXPIRE_ESCALATION:
    escalation_valid := false;
    undefine escalation_source;
  case EV_FILL_OTHER:
    e.line := OTHER;
    e.state := LINE_S;
    hand_over(free_way(), e);
    reference[OTHER] := LINE_S;
  case EV_EVICT_OTHER:
    undefine e;
    e.state := LINE_I;
    hand_over(l2_way(OTHER), e);
    reference[OTHER] := LINE_I;
  end;
end;

-- Ring inputs

function field_of(f: field_choice_t): resp_t;
begin
  switch f
  case 0: return RESP_NONE;
  case 3: return RESP_NACK;
  else return RESP_ACK;
  end;
end;

function content_probe(c: content_t): probe_t;
var p: probe_t; i: 0..24;
begin
  i := c - 2;
  if i >= 20 then
    p.line := OTHER;
    i := i - 20;
  else
    p.line := PROBED;
  end;
  switch i % 5
  case 0: p.msg := READ_SHARED;
  case 1: p.msg := READ_UNIQUE;
  case 2: p.msg := UPGRADE;
  case 3: p.msg := READ_ONCE;
  else p.msg := WRITE_PARTIAL;
  end;
  p.escalated := (i / 5) % 2 = 1;
  p.source := i / 10;
  return p;
end;

-- Upstream never acks a probe while this node owns the line, and an own
-- Upgrade whose copy is gone comes back nacked.
function legal_field(f: field_choice_t): boolean;
begin
  if pipe.valid then
    if f = 2 then return false; end;
    if f = 1 & pipe.probe.line = PROBED & owner_now() then return false; end;
    return true;
  elsif own_return then
    if f = 0 then return false; end;
    if f = 2 & mshr.request != REQ_SHARED then return false; end;
    if f = 1 & mshr.request = REQ_UPGRADE & reference[PROBED] != LINE_S then return false; end;
    return true;
  else
    return f = 0;
  end;
end;

function legal_slot(c: content_t): boolean;
begin
  if c != 1 then return true; end;
  return !own_return & mshr.busy & mshr.progress = ON_RING;
end;

-- An Upgrade waits a frame behind a commit that may invalidate its copy
function legal_insert(c: content_t; n: boolean): boolean;
begin
  if !n then return true; end;
  if c != 0 | !mshr.busy then return false; end;
  if mshr.progress != WAITING then return false; end;
  if mshr.request = REQ_UPGRADE & pipe.valid then
    if pipe.probe.line = PROBED & pipe.decision.invalidate then return false; end;
  end;
  return true;
end;

-- Start

ruleset a: boolean do
startstate "empty node"
begin
  phase := 0;
  hashes_alias := a;
  for w: way_t do
    bank[w].state := LINE_I;
    undefine bank[w].line;
    l2[w].state := LINE_I;
    undefine l2[w].line;
  end;
  undefine buffer;
  buffered := 0;
  for h: hash_t do filter[h] := 0; end;
  commit_filter.change := FILTER_NONE;
  undefine commit_filter.hash;
  handover_filter.change := FILTER_NONE;
  undefine handover_filter.hash;
  clear_handover();
  undefine pipe;
  pipe.valid := false;
  own_return := false;
  clear_mshr();
  parked := false;
  command_valid := false;
  reply_read := false;
  store_lost := false;
  window := false;
  reserved := false;
  escalation_valid := false;
  undefine escalation_source;
  for l: line_t do reference[l] := LINE_I; end;
  undefine reference_stale;
  port_busy := false;
end;
end;

-- Cycle t+3 of the previous probe and t of the next: commit or response
-- read, filter read, insert
ruleset c: content_t; f: field_choice_t; n: boolean; store: boolean do
rule "probe slot"
  phase = 0 & legal_slot(c) & legal_field(f) & legal_insert(c, n) &
  (store -> l2_state(PROBED) = LINE_M)
==>
var lost: boolean; h: hash_t;
begin
  if n then lost := mshr.request = REQ_UPGRADE & mshr.copy_lost; end;

  drain();

  -- the lock still stands in the commit cycle
  core_store(store, pipe.valid & pipe.probe.line = PROBED & owner_state(pipe.state));

  if pipe.valid then
    commit(field_of(f));
  elsif own_return then
    read_response(field_of(f), f = 2);
  end;

  -- filter read
  if c >= 2 then
    pipe.valid := true;
    pipe.probe := content_probe(c);
    h := hash(pipe.probe.line);
    assert filter[h] != 0 | l2_state(pipe.probe.line) = LINE_I "presence filter zero while the line is held";
    pipe.count := filter[h];
  elsif c = 1 then
    own_return := true;
  end;

  -- insert
  if n then
    if mshr.request = REQ_UPGRADE & lost then mshr.request := REQ_UNIQUE; end;
    if mshr.request = REQ_UPGRADE then
      assert reference[PROBED] = LINE_S "Upgrade inserted without a valid copy";
    end;
    mshr.progress := ON_RING;
    undefine mshr.copy_lost;
    if mshr.request = REQ_SHARED then
      mshr.stale := false;
      reference_stale := false;
    end;
  end;

  phase := 1;
end;
end;

-- Cycle t+1: bank read, hand-over, filter update of the commit
-- The command enters the L2 ahead of any core request of this cycle, so a
-- store in this cycle comes after it, and it parks when it waits for an L1
-- recall
ruleset ev: event_t; r: request_t; recall: boolean do
rule "bank read"
  phase = 1 & legal_event(ev, r) & (recall -> command_valid)
==>
begin
  if command_valid then
    reply_read := false;
    if recall then
      assert !parked "owner reply parked without room";
      parked := true;
    end;
  end;
  command_valid := false;

  if pipe.valid then
    if pipe.count != 0 then
      port_busy := true;
      pipe.read := true;
      for w: way_t do pipe.data[w] := bank_view(w); end;
    else
      pipe.read := false;
      for w: way_t do
        assert !holds(bank_view(w), pipe.probe.line) "bank read skipped while the line is held";
      end;
    end;
    undefine pipe.count;
  end;

  if !port_busy then drain(); end;
  port_busy := false;

  core_event(ev, r);

  apply_filter(commit_filter);
  commit_filter.change := FILTER_NONE;
  undefine commit_filter.hash;

  phase := 2;
end;
end;

-- Cycle t+2: decision, bank write, window write and filter update of the
-- hand-over
ruleset store: boolean do
rule "decide"
  phase = 2 & (store -> l2_state(PROBED) = LINE_M)
==>
var view: array [way_t] of way_entry_t; st: state_t; hit_way: way_t; p: probe_t;
    lock: boolean;
begin
  lock := false;
  if pipe.valid then
    p := pipe.probe;

    -- read data, then the registered hand-over
    for w: way_t do
      if pipe.read then
        view[w] := pipe.data[w];
      else
        view[w].state := LINE_I;
        undefine view[w].line;
      end;
      if handover.valid then
        if handover.way = w then view[w] := handover.entry; end;
      end;
    end;

    -- the lock comes from registers, so it also covers probes that find no owner
    lock := p.line = PROBED & (pipe.read | handover.valid);

    st := LINE_I;
    hit_way := 0;
    for w: way_t do
      if holds(view[w], p.line) then
        st := view[w].state;
        hit_way := w;
      end;
    end;
    -- room as the L2 shows it, counting every command taken before now
    pipe.room := !parked;
    pipe.decision := decide_line(st, pipe.room, p);
    pipe.state := st;
    pipe.way := hit_way;
    undefine pipe.read;
    undefine pipe.data;

    -- an owner reply's data is read early, overlapping the decision
    if pipe.decision.action != NO_ACTION & p.line = PROBED then reply_read := true; end;
  end;
  core_store(store, lock);

  drain();
  if handover.valid then
    push(handover.way, handover.entry);
    if handover.opens_window then window := true; end;
  end;
  clear_handover();

  apply_filter(handover_filter);
  handover_filter.change := FILTER_NONE;
  undefine handover_filter.hash;

  phase := 0;
end;
end;

assume "hash case selected" hashes_alias | SEPARATE_HASHES;

-- Checks

invariant "dual tags follow the L2"
  forall w: way_t do way_follows(w) end;

invariant "L2 follows the reference"
  forall l: line_t do l2_state(l) = reference[l] end;

invariant "one way per line"
  !(l2[0].state != LINE_I & l2[1].state != LINE_I & l2[0].line = l2[1].line);

invariant "presence filter counts the ways of its hash"
  forall h: hash_t do
    filter[h] + pending(h, FILTER_UP) = l2_count(h) + pending(h, FILTER_DOWN)
  end;

invariant "no core store between an owner's data read and its command"
  !store_lost;
