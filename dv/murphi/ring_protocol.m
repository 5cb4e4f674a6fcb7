-- rumur-flags: --deadlock-detection stuck --pack-state off
-- Ring coherence protocol at the level of messages

const
  NODES: 3;
  LINES: 2;
  STAGES: 6;
  -- A transfer window covers one loop plus one stage. A stop sees each parity
  -- once a frame, so that is the next WINDOW_STEPS commits of the line.
  WINDOW_STEPS: 2;
  VALUES: 3;
  RETRY_LIMIT: 2;
  ESCALATED_RETRIES: 4;
  -- Escalation records live three loops: the next RECORD_STEPS commits.
  RECORD_STEPS: 5;
  -- An LR opens a reservation window of the next RESV_STEPS commits of the
  -- line, about one loop
  RESV_STEPS: 2;
  -- A core accepts a fill or grant within ACCEPT_STEPS ring steps
  ACCEPT_STEPS: 4;
  HOME: 3;
  BRIDGE: 4;
  REQUESTERS: 4;

  -- Scenarios checked in one run, a bit mask in the order of Scenario. All
  -- seven (127) take far longer than the five minutes of the default run,
  -- which checks Maintenance and Atomics.
  SCENARIOS: 80;
  EVICTIONS: true;
  STORE_NODES: 3;
  POWER_NODE: 2;

  -- The home may nack a request once for a state-cache miss, and may leave a
  -- block or notice on the ring once, in scenarios with the adversary
  HOME_MISS_NACKS: true;
  MISS_NACK_ONCE: true;
  HOME_REFUSALS: true;
  -- A node owner may lack room to park a reply that waits for an L1 recall
  -- and nack a probe that is not escalated, once per request, in the
  -- scenarios that have the adversary and room nacks
  ROOM_NACKS: true;
  -- In scenarios with the adversary the home may give up its state entry
  -- GIVE_UPS times, which makes every line of it unknown, and the memory
  -- read of a reply's data may fail READ_ERRORS times
  GIVE_UPS: 1;
  READ_ERRORS: 1;
  -- The home opens its window when it answers an invalidating probe for an
  -- unknown line, as after a FlushLine ack. Without it a node whose Upgrade
  -- is on the ring drops its copy under rule 2 when such an answer acks
  -- another invalidating probe, and if the entry is read well before the
  -- Upgrade arrives, the home acks it without data and the node owns a line
  -- it does not hold. Clearing this shows that case.
  UNKNOWN_ANSWER_WINDOW: true;

  -- Size of each scenario: nodes whose cores issue requests, lines used,
  -- requests outstanding at once over all nodes and the bridge, and whether
  -- the home's nacks and refusals are on
  CORE_NODES: 3;
  CORE_LINES: 1;
  CORE_ACTIVE: 3;
  CORE_ADVERSARY: true;
  CORE_ROOM: true;
  -- With two lines, nodes below LINE0_END use line 0 and nodes from
  -- LINE1_START on use line 1, so node 1 works on both
  LINE0_END: 2;
  LINE1_START: 1;
  TWO_LINE_NODES: 3;
  TWO_LINE_ACTIVE: 1;
  TWO_LINE_ADVERSARY: true;
  TWO_LINE_ROOM: false;
  CROSS_NODES: 2;
  CROSS_ACTIVE: 2;
  CROSS_ADVERSARY: false;
  DMA_NODES: 2;
  DMA_LINES: 1;
  DMA_ACTIVE: 3;
  DMA_ADVERSARY: true;
  DMA_ROOM: false;
  MAINTENANCE_NODES: 2;
  MAINTENANCE_LINES: 1;
  MAINTENANCE_ACTIVE: 2;
  MAINTENANCE_ADVERSARY: true;
  MAINTENANCE_ROOM: true;
  POWER_NODES: 3;
  POWER_LINES: 1;
  POWER_ACTIVE: 2;
  POWER_ADVERSARY: true;
  POWER_ROOM: false;
  ATOMIC_NODES: 2;
  ATOMIC_LINES: 1;
  ATOMIC_ACTIVE: 2;
  ATOMIC_ADVERSARY: true;
  ATOMIC_ROOM: true;

type
  NodeId: 0..NODES-1;
  AgentId: 0..NODES+1;
  LineId: 0..LINES-1;
  Value: 0..VALUES-1;
  SlotId: 0..STAGES-1;
  Window: 0..WINDOW_STEPS+1;
  ResvTimer: 0..RESV_STEPS;
  AcceptTimer: 0..ACCEPT_STEPS;
  RecordTimer: 0..RECORD_STEPS+1;
  RetryCount: 0..RETRY_LIMIT+ESCALATED_RETRIES;
  RequesterIndex: 0..REQUESTERS-1;

  Msg: enum { ReadShared, ReadUnique, Upgrade, ReadOnce, WriteFull, WritePartial,
              CleanLine, FlushLine, EvictNotice };
  -- RespAckUnknown is the home's answer for an unknown line. On the ring it is
  -- an ack with data_follows and no exclusive, and requesters read it only
  -- as that. It is kept apart so that the checks can tell it from an owner's.
  Resp: enum { RespNone, RespAck, RespAckExclusive, RespNack, RespAckUnknown };
  LineState: enum { LineI, LineS, LineE, LineM };
  -- Delivering: the L2 has installed an E or M fill or an Upgrade grant that
  -- the core has not yet accepted. Returning: an E or M fill failed and the
  -- EvictNotice that returns the line waits for the notice buffer.
  Phase: enum { Free, Queued, Holding, InFlight, WaitFill, Delivering, Returning };
  Grant: enum { GrantS, GrantE, GrantM };
  BlockKind: enum { DataReply, WriteBack, DmaWrite };
  Power: enum { PowerOn, PowerDrain, PowerOff };

  -- Every scenario has loads, stores, evictions and escalation. TwoLines and
  -- CrossLines use both lines, Dma adds the bridge, Maintenance clean and
  -- flush, PowerDown lets node POWER_NODE drain, enter bypass and wake, and
  -- Atomics adds LR and SC.
  Scenario: enum { ScCore, ScTwoLines, ScCrossLines, ScDma, ScMaintenance, ScPowerDown,
                   ScAtomics };

  -- One record covers probe and block slots; slot kind is the slot id modulo 3
  Slot: record
    valid: boolean;
    resp: Resp;
    msg: Msg;
    source: AgentId;
    escalated: boolean;
    refused: boolean;
    kind: BlockKind;
    line: LineId;
    dest: AgentId;
    update_home: boolean;
    keep_shared: boolean;
    dirty: boolean;
    partial: boolean;
    -- the header's error field, renamed because error is a keyword
    failed: boolean;
    requester_taken: boolean;
    home_taken: boolean;
    data: Value;
  end;

  Latch: record
    valid: boolean;
    mine: boolean;
    msg: Msg;
    source: AgentId;
    escalated: boolean;
  end;

  EscRecord: record
    timer: RecordTimer;
    source: AgentId;
  end;

  Mshr: record
    phase: Phase;
    msg: Msg;
    line: LineId;
    retries: RetryCount;
    escalated: boolean;
    stale: boolean;
    home_nacked: boolean;
    room_nacked: boolean;
    lr: boolean;
    waited: AcceptTimer;
    grant: Grant;
    ghost: Value;
  end;

  -- broken is set when another agent writes the line while the reservation
  -- lives; an SC that succeeds then is an error
  Reservation: record
    valid: boolean;
    line: LineId;
    window: ResvTimer;
    broken: boolean;
  end;

  BlockOut: record
    valid: boolean;
    kind: BlockKind;
    line: LineId;
    dest: AgentId;
    update_home: boolean;
    keep_shared: boolean;
    dirty: boolean;
    partial: boolean;
    data: Value;
  end;

  NoticeOut: record
    valid: boolean;
    line: LineId;
  end;

  CacheLine: record
    state: LineState;
    data: Value;
  end;

  Tracker: record
    valid: boolean;
    dest: AgentId;
    failed: boolean;
    keep_shared: boolean;
    data: Value;
  end;

var
  ring: array [SlotId] of Slot;
  rot: SlotId;
  cache: array [NodeId] of array [LineId] of CacheLine;
  window: array [AgentId] of array [LineId] of Window;
  escrec: array [AgentId] of array [LineId] of EscRecord;
  latch: array [AgentId] of array [LineId] of Latch;
  mshr: array [AgentId] of Mshr;
  blockq: array [AgentId] of BlockOut;
  noticeq: array [NodeId] of NoticeOut;
  -- Both bits set is the unknown line. Memory's copy of the bits is kept only
  -- while the line is unknown, because a known line's bits are written back
  -- before the entry can be read again.
  dirty: array [LineId] of boolean;
  cached: array [LineId] of boolean;
  mem_dirty: array [LineId] of boolean;
  mem_cached: array [LineId] of boolean;
  give_ups: 0..GIVE_UPS;
  read_errors: 0..READ_ERRORS;
  mem: array [LineId] of Value;
  tracker: array [LineId] of Tracker;
  grant_valid: boolean;
  grant_to: AgentId;
  last_grant: RequesterIndex;
  latest: array [LineId] of Value;
  power: array [NodeId] of Power;
  resv: array [NodeId] of Reservation;
  scenario: Scenario;

-- Helpers

function IsNode(a: AgentId): boolean;
begin
  return a < NODES;
end;

function LineUsed(l: LineId): boolean;
begin
  switch scenario
  case ScCore: return l < CORE_LINES;
  case ScTwoLines, ScCrossLines: return true;
  case ScDma: return l < DMA_LINES;
  case ScMaintenance: return l < MAINTENANCE_LINES;
  case ScPowerDown: return l < POWER_LINES;
  else return l < ATOMIC_LINES;
  endswitch;
end;

function NodeUsed(n: NodeId): boolean;
begin
  switch scenario
  case ScCore: return n < CORE_NODES;
  case ScTwoLines: return n < TWO_LINE_NODES;
  case ScCrossLines: return n < CROSS_NODES;
  case ScDma: return n < DMA_NODES;
  case ScMaintenance: return n < MAINTENANCE_NODES;
  case ScPowerDown: return n < POWER_NODES;
  else return n < ATOMIC_NODES;
  endswitch;
end;

function Adversary(): boolean;
begin
  switch scenario
  case ScCore: return CORE_ADVERSARY;
  case ScTwoLines: return TWO_LINE_ADVERSARY;
  case ScCrossLines: return CROSS_ADVERSARY;
  case ScDma: return DMA_ADVERSARY;
  case ScMaintenance: return MAINTENANCE_ADVERSARY;
  case ScPowerDown: return POWER_ADVERSARY;
  else return ATOMIC_ADVERSARY;
  endswitch;
end;

function RoomNacks(): boolean;
begin
  switch scenario
  case ScCore: return CORE_ROOM;
  case ScTwoLines: return TWO_LINE_ROOM;
  case ScCrossLines: return false;
  case ScDma: return DMA_ROOM;
  case ScMaintenance: return MAINTENANCE_ROOM;
  case ScPowerDown: return POWER_ROOM;
  else return ATOMIC_ROOM;
  endswitch;
end;

function RequesterAgent(i: RequesterIndex): AgentId;
begin
  if i < NODES then return i; else return BRIDGE; endif;
end;

function AgentPosition(a: AgentId): SlotId;
begin
  if a = BRIDGE then return 1;
  elsif a = HOME then return 2;
  else return a + 3;
  endif;
end;

function Invalidating(m: Msg): boolean;
begin
  return m = ReadUnique | m = Upgrade | m = WriteFull | m = WritePartial | m = FlushLine;
end;

function IsAck(r: Resp): boolean;
begin
  return r = RespAck | r = RespAckExclusive | r = RespAckUnknown;
end;

function Unknown(l: LineId): boolean;
begin
  return dirty[l] & cached[l];
end;

-- A block or notice sets both bits whatever they were, so an unknown line
-- becomes known and memory's copy of its bits is no longer needed
procedure SetBits(l: LineId; d: boolean; c: boolean);
begin
  if Unknown(l) then
    undefine mem_dirty[l];
    undefine mem_cached[l];
  endif;
  dirty[l] := d;
  cached[l] := c;
end;

function NextValue(v: Value): Value;
begin
  return (v + 1) % VALUES;
end;

function CarriesOwnership(k: BlockKind; update_home: boolean): boolean;
begin
  return k = WriteBack | k = DmaWrite | (k = DataReply & update_home);
end;

-- Rule 4: the old owner covers the transfer, including a message still queued
function InWindow(a: AgentId; l: LineId): boolean;
begin
  if window[a][l] > 0 then return true; endif;
  if a != HOME then
    if blockq[a].valid then
      if blockq[a].line = l & CarriesOwnership(blockq[a].kind, blockq[a].update_home) then
        return true;
      endif;
    endif;
  endif;
  if IsNode(a) then
    if noticeq[a].valid & noticeq[a].line = l then return true; endif;
  endif;
  return false;
end;

-- A window opened during the stop's own step of this parity is counted down at
-- the end of that step as well, hence one more.
procedure OpenWindow(a: AgentId; l: LineId; in_step: boolean);
var w: Window;
begin
  if in_step then w := WINDOW_STEPS + 1; else w := WINDOW_STEPS; endif;
  if window[a][l] < w then window[a][l] := w; endif;
end;

-- Rule 5: the new owner nacks until its core has accepted the fill or grant
function OwnerInTransit(a: AgentId; l: LineId): boolean;
begin
  if mshr[a].phase = Returning then return mshr[a].line = l; endif;
  return (mshr[a].phase = WaitFill | mshr[a].phase = Delivering) & mshr[a].line = l
         & mshr[a].grant != GrantS;
end;

-- LR reservations
function ReservedLine(n: NodeId; l: LineId): boolean;
begin
  if resv[n].valid then return resv[n].line = l; endif;
  return false;
end;

function ResvWindow(n: NodeId; l: LineId): boolean;
begin
  if ReservedLine(n, l) then return resv[n].window > 0; endif;
  return false;
end;

procedure ClearReservation(n: NodeId; l: LineId);
begin
  if ReservedLine(n, l) then
    undefine resv[n];
    resv[n].valid := false;
  endif;
end;

procedure SetReservation(n: NodeId; l: LineId);
begin
  resv[n].valid := true;
  resv[n].line := l;
  resv[n].window := RESV_STEPS;
  resv[n].broken := false;
end;

procedure BreakReservations(writer: AgentId; l: LineId);
begin
  for m: NodeId do
    if m != writer & ReservedLine(m, l) then resv[m].broken := true; endif;
  endfor;
end;

function RecordForOther(a: AgentId; l: LineId; src: AgentId): boolean;
begin
  return escrec[a][l].timer > 0 & escrec[a][l].source != src;
end;

function Requesting(a: AgentId): boolean;
begin
  return mshr[a].phase = Holding | (mshr[a].phase = InFlight & mshr[a].escalated);
end;

procedure ClearSlot(s: SlotId);
var r: Resp;
begin
  r := ring[s].resp;
  undefine ring[s];
  ring[s].valid := false;
  ring[s].resp := r;
end;

procedure ClearLatch(a: AgentId; l: LineId);
begin
  undefine latch[a][l];
  latch[a][l].valid := false;
end;

procedure FreeMshr(a: AgentId);
begin
  undefine mshr[a];
  mshr[a].phase := Free;
end;

procedure ClearBlockOut(a: AgentId);
begin
  undefine blockq[a];
  blockq[a].valid := false;
end;

procedure ClearNotice(n: NodeId);
begin
  undefine noticeq[n];
  noticeq[n].valid := false;
end;

procedure Invalidate(n: NodeId; l: LineId);
begin
  cache[n][l].state := LineI;
  undefine cache[n][l].data;
  ClearReservation(n, l);
end;

-- Every loss of write permission clears the reservation
procedure Downgrade(n: NodeId; l: LineId);
begin
  cache[n][l].state := LineS;
  ClearReservation(n, l);
end;

procedure Store(n: NodeId; l: LineId);
begin
  BreakReservations(n, l);
  latest[l] := NextValue(latest[l]);
  cache[n][l].state := LineM;
  cache[n][l].data := latest[l];
end;

procedure QueueReply(a: AgentId; l: LineId; dest: AgentId; update_home: boolean; v: Value);
begin
  blockq[a].valid := true;
  blockq[a].kind := DataReply;
  blockq[a].line := l;
  blockq[a].dest := dest;
  blockq[a].update_home := update_home;
  blockq[a].keep_shared := false;
  undefine blockq[a].dirty;
  blockq[a].partial := false;
  blockq[a].data := v;
end;

procedure QueueWriteBack(n: NodeId; l: LineId; keep: boolean);
begin
  blockq[n].valid := true;
  blockq[n].kind := WriteBack;
  blockq[n].line := l;
  undefine blockq[n].dest;
  blockq[n].update_home := false;
  blockq[n].keep_shared := keep;
  blockq[n].dirty := cache[n][l].state = LineM;
  blockq[n].partial := false;
  blockq[n].data := cache[n][l].data;
end;

procedure QueueNotice(n: NodeId; l: LineId);
begin
  noticeq[n].valid := true;
  noticeq[n].line := l;
end;

-- The responder records the value it serves so the fill can be checked on arrival
procedure Serve(requester: AgentId; l: LineId; v: Value);
begin
  assert v = latest[l] "owner serves data that is not the latest store";
  mshr[requester].ghost := v;
end;

-- Node as a snooper, at the trailing slot of a probe it saw one frame earlier

procedure NodeOwner(n: NodeId; l: LineId; m: Msg; src: AgentId; s: SlotId; l1_holds: boolean);
var st: LineState; v: Value;
begin
  st := cache[n][l].state;
  v := cache[n][l].data;
  switch m
  case ReadShared:
    if blockq[n].valid then ring[s].resp := RespNack;
    else
      ring[s].resp := RespAck;
      Serve(src, l, v);
      QueueReply(n, l, src, true, v);
      Downgrade(n, l);
      OpenWindow(n, l, true);
    endif;
  case Upgrade:
    -- unreachable: an Upgrade reaches an installed owner only after the
    -- requester's copy was invalidated, and then the old owner's window or the
    -- new owner's rule 5 has already nacked it
    error "node owner asked to answer an Upgrade";
  case ReadUnique:
    if blockq[n].valid then ring[s].resp := RespNack;
    else
      ring[s].resp := RespAck;
      Serve(src, l, v);
      QueueReply(n, l, src, false, v);
      Invalidate(n, l);
      OpenWindow(n, l, true);
    endif;
  case ReadOnce:
    if blockq[n].valid then ring[s].resp := RespNack;
    else
      ring[s].resp := RespAck;
      Serve(src, l, v);
      QueueReply(n, l, src, false, v);
    endif;
  case WriteFull:
    ring[s].resp := RespAck;
    Invalidate(n, l);
    OpenWindow(n, l, true);
  case WritePartial:
    if st = LineM | l1_holds then
      ring[s].resp := RespNack;
      if !blockq[n].valid then
        QueueWriteBack(n, l, false);
        Invalidate(n, l);
        OpenWindow(n, l, true);
      endif;
    else
      ring[s].resp := RespAck;
      Invalidate(n, l);
      OpenWindow(n, l, true);
    endif;
  case CleanLine:
    if st = LineM then
      if blockq[n].valid then ring[s].resp := RespNack;
      else
        ring[s].resp := RespAck;
        QueueWriteBack(n, l, true);
        Downgrade(n, l);
        OpenWindow(n, l, true);
      endif;
    else
      ring[s].resp := RespAck;
    endif;
  case FlushLine:
    -- A clean line goes back as a write-back too, so the reply rides a block slot
    if blockq[n].valid then ring[s].resp := RespNack;
    else
      ring[s].resp := RespAck;
      QueueWriteBack(n, l, false);
      Invalidate(n, l);
      OpenWindow(n, l, true);
    endif;
  else
    error "node owner asked to answer a message that is not a request";
  endswitch;
end;

-- An owner parks a reply that waits for an L1 recall, and needs room for it
function NeedsRoom(n: NodeId; l: LineId; m: Msg): boolean;
begin
  return m = ReadShared | m = ReadUnique | m = ReadOnce | m = FlushLine
         | (cache[n][l].state = LineM & m = CleanLine);
end;

procedure NodeSnoop(n: NodeId; l: LineId; m: Msg; src: AgentId; esc: boolean; s: SlotId;
                    l1_holds: boolean; no_room: boolean);
var st: LineState;
begin
  st := cache[n][l].state;
  if InWindow(n, l) | OwnerInTransit(n, l) then
    if ring[s].resp = RespNone then ring[s].resp := RespNack; endif;
  elsif st = LineE | st = LineM then
    if ring[s].resp = RespNone then
      if RecordForOther(n, l, src) then ring[s].resp := RespNack;
      elsif ResvWindow(n, l) & !esc then ring[s].resp := RespNack;
      elsif no_room & !esc & NeedsRoom(n, l, m) & !mshr[src].room_nacked then
        ring[s].resp := RespNack;
        mshr[src].room_nacked := true;
      else NodeOwner(n, l, m, src, s, l1_holds);
      endif;
    else
      assert ring[s].resp = RespNack | ring[s].resp = RespAckUnknown
        "two owners answered one probe";
    endif;
  elsif st = LineS & Invalidating(m) then
    if ring[s].resp = RespNack then
      -- the probe failed, the copy stays
    elsif ring[s].resp = RespNone & mshr[n].phase = InFlight & mshr[n].msg = Upgrade
          & mshr[n].line = l then
      ring[s].resp := RespNack;
    else
      Invalidate(n, l);
      if mshr[n].phase = Queued & mshr[n].msg = Upgrade & mshr[n].line = l then
        mshr[n].msg := ReadUnique;
      endif;
    endif;
  endif;

  -- Rule 7: a read fill may be stale on arrival
  if Invalidating(m) & mshr[n].phase != Free & mshr[n].line = l
     & mshr[n].msg = ReadShared & ring[s].resp != RespNack then
    if mshr[n].phase = InFlight | (mshr[n].phase = WaitFill & mshr[n].grant = GrantS) then
      mshr[n].stale := true;
    endif;
  endif;
end;

-- Home as a snooper

procedure HomeAct(l: LineId; m: Msg; src: AgentId; s: SlotId);
begin
  switch m
  case ReadShared:
    Serve(src, l, mem[l]);
    if cached[l] then
      ring[s].resp := RespAck;
    else
      ring[s].resp := RespAckExclusive;
      dirty[l] := true;
      OpenWindow(HOME, l, true);
    endif;
    tracker[l].valid := true;
    tracker[l].dest := src;
    tracker[l].failed := false;
    tracker[l].keep_shared := false;
    tracker[l].data := mem[l];
  case ReadUnique:
    Serve(src, l, mem[l]);
    ring[s].resp := RespAck;
    dirty[l] := true;
    cached[l] := false;
    OpenWindow(HOME, l, true);
    tracker[l].valid := true;
    tracker[l].dest := src;
    tracker[l].failed := false;
    tracker[l].keep_shared := false;
    tracker[l].data := mem[l];
  case Upgrade:
    ring[s].resp := RespAck;
    dirty[l] := true;
    cached[l] := false;
    OpenWindow(HOME, l, true);
  case ReadOnce:
    Serve(src, l, mem[l]);
    ring[s].resp := RespAck;
    tracker[l].valid := true;
    tracker[l].dest := src;
    tracker[l].failed := false;
    tracker[l].keep_shared := false;
    tracker[l].data := mem[l];
  case WriteFull, WritePartial:
    ring[s].resp := RespAck;
    dirty[l] := true;
    cached[l] := false;
    OpenWindow(HOME, l, true);
  case CleanLine:
    ring[s].resp := RespAck;
  case FlushLine:
    ring[s].resp := RespAck;
    cached[l] := false;
    OpenWindow(HOME, l, true);
  else
    error "home asked to answer a message that is not a request";
  endswitch;
end;

-- Answer for an unknown line, which grants nothing and changes no bits
procedure HomeUnknownAnswer(l: LineId; m: Msg; src: AgentId; s: SlotId);
begin
  ring[s].resp := RespAckUnknown;
  if UNKNOWN_ANSWER_WINDOW & Invalidating(m) then OpenWindow(HOME, l, true); endif;
  tracker[l].valid := true;
  tracker[l].dest := src;
  tracker[l].failed := true;
  tracker[l].keep_shared := true;
  undefine tracker[l].data;
end;

procedure HomeSnoop(l: LineId; m: Msg; src: AgentId; s: SlotId; miss: boolean);
begin
  if ring[s].resp != RespNone then
    if IsAck(ring[s].resp) & !dirty[l] & window[HOME][l] = 0 then
      error "two owners answered one probe";
    endif;
  elsif miss then
    ring[s].resp := RespNack;
    mshr[src].home_nacked := true;
  elsif window[HOME][l] > 0 then
    ring[s].resp := RespNack;
  elsif dirty[l] & !cached[l] then
    -- a node or the bridge owns the line
  elsif RecordForOther(HOME, l, src) then
    ring[s].resp := RespNack;
  elsif tracker[l].valid then
    ring[s].resp := RespNack;
  elsif Unknown(l) then
    HomeUnknownAnswer(l, m, src, s);
  else
    HomeAct(l, m, src, s);
  endif;
end;

procedure BridgeSnoop(l: LineId; s: SlotId);
begin
  if InWindow(BRIDGE, l) & ring[s].resp = RespNone then
    ring[s].resp := RespNack;
  endif;
end;

-- Requester reading its own response

procedure Reissue(a: AgentId);
begin
  assert mshr[a].retries < RETRY_LIMIT + ESCALATED_RETRIES "reissue bound exceeded";
  mshr[a].retries := mshr[a].retries + 1;
  if mshr[a].msg = Upgrade then mshr[a].msg := ReadUnique; endif;
  mshr[a].stale := false;
  if mshr[a].escalated | mshr[a].retries >= RETRY_LIMIT then
    mshr[a].phase := Holding;
  else
    mshr[a].phase := Queued;
  endif;
end;

procedure ReadResponse(a: AgentId; l: LineId; r: Resp);
var m: Msg;
begin
  assert mshr[a].phase = InFlight & mshr[a].line = l "response without an outstanding probe";
  assert r != RespNone "probe returned without a response";
  m := mshr[a].msg;
  if r = RespNack then
    Reissue(a);
    return;
  endif;
  mshr[a].escalated := false;

  -- Upgrade, DMA write and maintenance acks with data_follows wait for the reply
  if r = RespAckUnknown & m != ReadShared & m != ReadUnique & m != ReadOnce then
    mshr[a].phase := WaitFill;
    if m = Upgrade then mshr[a].grant := GrantM; else mshr[a].grant := GrantS; endif;
    return;
  endif;

  switch m
  case ReadShared:
    mshr[a].phase := WaitFill;
    if r = RespAckExclusive then mshr[a].grant := GrantE; else mshr[a].grant := GrantS; endif;
  case ReadUnique:
    assert r != RespAckExclusive "unexpected response to ReadUnique";
    mshr[a].phase := WaitFill;
    mshr[a].grant := GrantM;
  case Upgrade:
    assert r = RespAck "unexpected response to Upgrade";
    assert cache[a][l].state = LineS "Upgrade granted without a valid copy";
    cache[a][l].state := LineM;
    mshr[a].phase := Delivering;
    mshr[a].waited := 0;
    mshr[a].grant := GrantM;
  case ReadOnce:
    assert r != RespAckExclusive "unexpected response to ReadOnce";
    mshr[a].phase := WaitFill;
    mshr[a].grant := GrantS;
  case WriteFull, WritePartial:
    assert r = RespAck "unexpected response to a DMA write";
    assert !blockq[a].valid "bridge block buffer busy";
    blockq[a].valid := true;
    blockq[a].kind := DmaWrite;
    blockq[a].line := l;
    undefine blockq[a].dest;
    blockq[a].update_home := false;
    blockq[a].keep_shared := false;
    blockq[a].partial := (m = WritePartial);
    undefine blockq[a].data;
    FreeMshr(a);
  case CleanLine, FlushLine:
    assert r = RespAck "unexpected response to a maintenance probe";
    FreeMshr(a);
  else
    error "response to a message that takes none";
  endswitch;
end;

-- Fill landing at its requester

-- The core has taken the error, so the home may hand the line out as soon as
-- the notice reaches it
procedure ReturnLine(n: NodeId);
begin
  if noticeq[n].valid then
    mshr[n].phase := Returning;
    undefine mshr[n].grant;
    undefine mshr[n].ghost;
  else
    QueueNotice(n, mshr[n].line);
    FreeMshr(n);
  endif;
end;

procedure FailedFill(a: AgentId; s: SlotId);
var l: LineId;
begin
  l := ring[s].line;
  if a = BRIDGE then
    assert mshr[a].msg = ReadOnce | ring[s].keep_shared "DMA write acked by the home with data";
    FreeMshr(a);
    return;
  endif;
  if cache[a][l].state != LineI then Invalidate(a, l); endif;

  -- keep_shared marks a reply that granted nothing
  if mshr[a].grant = GrantS | ring[s].keep_shared then
    FreeMshr(a);
  else
    ReturnLine(a);
  endif;
end;

procedure Fill(a: AgentId; s: SlotId);
var l: LineId; v: Value;
begin
  l := ring[s].line;
  assert mshr[a].phase = WaitFill & mshr[a].line = l "fill without a waiting request";
  if ring[s].failed then
    FailedFill(a, s);
    return;
  endif;
  v := ring[s].data;
  assert v = mshr[a].ghost "fill data differs from the data served";
  if a = BRIDGE then
    assert mshr[a].msg = ReadOnce "DMA write acked with data";
    FreeMshr(a);
    return;
  endif;
  assert mshr[a].msg = ReadShared | mshr[a].msg = ReadUnique "fill for a request without data";
  switch mshr[a].grant
  case GrantS:
    if !mshr[a].stale then
      cache[a][l].state := LineS;
      cache[a][l].data := v;
    endif;
    FreeMshr(a);
  case GrantE:
    cache[a][l].state := LineE;
    cache[a][l].data := v;
    mshr[a].phase := Delivering;
    mshr[a].waited := 0;
  case GrantM:
    cache[a][l].state := LineM;
    cache[a][l].data := v;
    mshr[a].phase := Delivering;
    mshr[a].waited := 0;
  endswitch;
end;

-- Home taking a block

procedure HomeTake(s: SlotId);
var l: LineId;
begin
  l := ring[s].line;
  assert dirty[l] "block for a line the home already owns";
  switch ring[s].kind
  case WriteBack:
    assert ring[s].data = latest[l] "write-back carries stale data";
    if !ring[s].dirty then
      assert ring[s].data = mem[l] "clean write-back differs from memory";
    endif;
    mem[l] := ring[s].data;
    SetBits(l, false, ring[s].keep_shared);
    ClearSlot(s);
  case DmaWrite:
    if ring[s].partial then
      assert mem[l] = latest[l] "partial write merged into stale memory";
    endif;
    BreakReservations(BRIDGE, l);
    latest[l] := NextValue(latest[l]);
    mem[l] := latest[l];
    SetBits(l, false, false);
    ClearSlot(s);
  case DataReply:
    assert ring[s].data = latest[l] "dirty reply carries stale data";
    mem[l] := ring[s].data;
    SetBits(l, false, true);
    ring[s].home_taken := true;
    if ring[s].requester_taken then ClearSlot(s); endif;
  endswitch;
end;

-- One stop acting on the slot in front of it

procedure ProbeStep(a: AgentId; s: SlotId; home_unknown: boolean; home_refuse: boolean;
                    l1_holds: boolean; no_room: boolean);
var l: LineId; removed: boolean; reserved: boolean;
begin
  l := s % 3;
  removed := false;

  -- commit for the probe seen one frame earlier
  if latch[a][l].valid then
    if latch[a][l].mine then
      ReadResponse(a, l, ring[s].resp);
      ring[s].resp := RespNone;
    elsif a = HOME then
      HomeSnoop(l, latch[a][l].msg, latch[a][l].source, s, home_unknown);
    elsif a = BRIDGE then
      BridgeSnoop(l, s);
    else
      NodeSnoop(a, l, latch[a][l].msg, latch[a][l].source, latch[a][l].escalated, s, l1_holds,
                no_room);
    endif;
  else
    assert ring[s].resp = RespNone "response field without a probe";
  endif;
  ClearLatch(a, l);

  -- look at this slot's own message
  if ring[s].valid then
    if ring[s].msg = EvictNotice then
      if a = HOME then
        if home_refuse & !ring[s].refused then
          ring[s].refused := true;
        else
          assert dirty[l] "notice for a line the home owns";
          SetBits(l, false, false);
          ClearSlot(s);
          removed := true;
        endif;
      elsif ring[s].source = a then
        OpenWindow(a, l, true);
      endif;
    elsif ring[s].source = a then
      latch[a][l].valid := true;
      latch[a][l].mine := true;
      latch[a][l].msg := ring[s].msg;
      latch[a][l].source := a;
      latch[a][l].escalated := ring[s].escalated;
      ClearSlot(s);
      removed := true;
    else
      latch[a][l].valid := true;
      latch[a][l].mine := false;
      latch[a][l].msg := ring[s].msg;
      latch[a][l].source := ring[s].source;
      latch[a][l].escalated := ring[s].escalated;
      if ring[s].escalated then
        escrec[a][l].timer := RECORD_STEPS + 1;
        escrec[a][l].source := ring[s].source;
      endif;
    endif;
  endif;

  -- insert
  if !ring[s].valid & !removed & a != HOME then
    reserved := (s < 3) & grant_valid;
    if !reserved | grant_to = a then
      if IsNode(a) & noticeq[a].valid & noticeq[a].line = l then
        ring[s].valid := true;
        ring[s].msg := EvictNotice;
        ring[s].source := a;
        ring[s].escalated := false;
        ring[s].refused := false;
        ClearNotice(a);
        OpenWindow(a, l, true);
      elsif mshr[a].phase = Queued & mshr[a].line = l & !InWindow(a, l) then
        ring[s].valid := true;
        ring[s].msg := mshr[a].msg;
        ring[s].source := a;
        ring[s].escalated := false;
        ring[s].refused := false;
        mshr[a].phase := InFlight;
      elsif mshr[a].phase = Holding & mshr[a].line = l & reserved & !InWindow(a, l) then
        ring[s].valid := true;
        ring[s].msg := mshr[a].msg;
        ring[s].source := a;
        ring[s].escalated := true;
        ring[s].refused := false;
        mshr[a].phase := InFlight;
        mshr[a].escalated := true;
      endif;
    endif;
  endif;

  -- windows and records count this agent's steps of the parity
  if window[a][l] > 0 then window[a][l] := window[a][l] - 1; endif;
  if IsNode(a) then
    if ResvWindow(a, l) then resv[a].window := resv[a].window - 1; endif;
  endif;
  if escrec[a][l].timer > 0 then
    escrec[a][l].timer := escrec[a][l].timer - 1;
    if escrec[a][l].timer = 0 then undefine escrec[a][l].source; endif;
  endif;
end;

procedure BlockStep(a: AgentId; s: SlotId; home_refuse: boolean);
var l: LineId; removed: boolean; done: boolean;
begin
  removed := false;
  if ring[s].valid then
    l := ring[s].line;
    if a = HOME then
      if ring[s].kind = WriteBack | ring[s].kind = DmaWrite
         | (ring[s].kind = DataReply & ring[s].update_home & !ring[s].home_taken) then
        if home_refuse & !ring[s].refused then
          ring[s].refused := true;
        else
          HomeTake(s);
          removed := !ring[s].valid;
        endif;
      endif;
    else
      if ring[s].kind = DataReply & ring[s].dest = a & !ring[s].requester_taken then
        Fill(a, s);
        ring[s].requester_taken := true;
        if !ring[s].update_home | ring[s].home_taken then
          ClearSlot(s);
          removed := true;
        endif;
      endif;
      if ring[s].valid then
        if ring[s].source = a & CarriesOwnership(ring[s].kind, ring[s].update_home)
           & !ring[s].home_taken then
          OpenWindow(a, l, false);
        endif;
      endif;
    endif;
  endif;

  -- insert; only the home may refill a slot it emptied on this pass, and the
  -- escalation grant reserves no block slot
  if !ring[s].valid & (!removed | a = HOME) then
    if a = HOME then
      done := false;
      for k: LineId do
        if !done & tracker[k].valid then
          ring[s].valid := true;
          ring[s].kind := DataReply;
          ring[s].line := k;
          ring[s].source := HOME;
          ring[s].dest := tracker[k].dest;
          ring[s].update_home := false;
          ring[s].keep_shared := tracker[k].keep_shared;
          ring[s].partial := false;
          ring[s].failed := tracker[k].failed;
          ring[s].requester_taken := false;
          ring[s].home_taken := false;
          ring[s].refused := false;
          if !tracker[k].failed then ring[s].data := tracker[k].data; endif;
          undefine tracker[k];
          tracker[k].valid := false;
          done := true;
        endif;
      endfor;
    elsif blockq[a].valid then
      ring[s].valid := true;
      ring[s].kind := blockq[a].kind;
      ring[s].line := blockq[a].line;
      ring[s].source := a;
      if blockq[a].kind = DataReply then
        ring[s].dest := blockq[a].dest;
      endif;
      ring[s].update_home := blockq[a].update_home;
      ring[s].keep_shared := blockq[a].keep_shared;
      if blockq[a].kind = WriteBack then
        ring[s].dirty := blockq[a].dirty;
      endif;
      ring[s].partial := blockq[a].partial;
      ring[s].failed := false;
      ring[s].requester_taken := false;
      ring[s].home_taken := false;
      ring[s].refused := false;
      if blockq[a].kind != DmaWrite then
        ring[s].data := blockq[a].data;
      endif;
      if CarriesOwnership(blockq[a].kind, blockq[a].update_home) then
        OpenWindow(a, blockq[a].line, false);
      endif;
      ClearBlockOut(a);
    endif;
  endif;
end;

-- Data values are kept relative to the latest store of each line, so states
-- that differ only by the absolute value fold together.
function Shift(v: Value; d: Value): Value;
begin
  return (v + VALUES - d) % VALUES;
end;

procedure Normalize();
var d: Value;
begin
  for l: LineId do
    d := latest[l];
    if d != 0 then
      latest[l] := 0;
      mem[l] := Shift(mem[l], d);
      for n: NodeId do
        if cache[n][l].state != LineI then
          cache[n][l].data := Shift(cache[n][l].data, d);
        endif;
      endfor;
      for a: AgentId do
        if mshr[a].phase = WaitFill | mshr[a].phase = InFlight then
          if mshr[a].line = l & !isundefined(mshr[a].ghost) then
            mshr[a].ghost := Shift(mshr[a].ghost, d);
          endif;
        endif;
        if a != HOME then
          if blockq[a].valid then
            if blockq[a].line = l & blockq[a].kind != DmaWrite then
              blockq[a].data := Shift(blockq[a].data, d);
            endif;
          endif;
        endif;
      endfor;
      if tracker[l].valid then
        if !tracker[l].failed then tracker[l].data := Shift(tracker[l].data, d); endif;
      endif;
      for s: SlotId do
        if s % 3 = 2 & ring[s].valid then
          if ring[s].line = l & ring[s].kind != DmaWrite & !ring[s].failed then
            ring[s].data := Shift(ring[s].data, d);
          endif;
        endif;
      endfor;
    endif;
  endfor;
end;

-- A stop in bypass passes every slot unchanged, and nothing may be addressed
-- to it. The product's stop removes a late reply to a node in bypass, but the
-- model has no fill timeout, so a reply here means the drain let the node go
-- while a request still waited.
procedure Bypass(n: NodeId; s: SlotId);
begin
  if ring[s].valid then
    if s % 3 = 2 then
      assert ring[s].source != n "block from a node in bypass";
      if ring[s].kind = DataReply & !ring[s].requester_taken then
        assert ring[s].dest != n "block for a node in bypass";
      endif;
    else
      assert ring[s].source != n "probe from a node in bypass";
    endif;
  endif;

  -- the stop still tracks which probe each response field belongs to, so the
  -- node can ignore the first frame of responses after it rejoins
  if s % 3 < LINES then
    ClearLatch(n, s % 3);
    if ring[s].valid then
      if ring[s].msg != EvictNotice then
        latch[n][s % 3].valid := true;
        latch[n][s % 3].mine := false;
        latch[n][s % 3].msg := ring[s].msg;
        latch[n][s % 3].source := ring[s].source;
        latch[n][s % 3].escalated := ring[s].escalated;
      endif;
    endif;
  endif;
end;

-- Ring master: once per loop it ends or passes the escalation grant, round robin
procedure MasterStep(s: SlotId);
var i: RequesterIndex; found: boolean; c: AgentId;
begin
  if s = 0 then
    if grant_valid then
      if !Requesting(grant_to) then
        grant_valid := false;
        undefine grant_to;
      endif;
    endif;
    if !grant_valid then
      found := false;
      for k: 1..REQUESTERS do
        i := (last_grant + k) % REQUESTERS;
        c := RequesterAgent(i);
        if !found & Requesting(c) then
          grant_valid := true;
          grant_to := c;
          last_grant := i;
          found := true;
        endif;
      endfor;
    endif;
  endif;
end;

-- Choice points inside one ring step: the home may nack for a state-cache miss,
-- the home may leave a block or notice on the ring once, and an Exclusive
-- owner may find its L1 holding the line on a WritePartial.
function SlotAt(p: SlotId): SlotId;
begin
  return (p + STAGES - rot) % STAGES;
end;

function HomeMissChoice(): boolean;
var s: SlotId; l: LineId;
begin
  s := SlotAt(AgentPosition(HOME));
  if !HOME_MISS_NACKS | !Adversary() | s % 3 >= LINES then return false; endif;
  l := s % 3;
  if !latch[HOME][l].valid | latch[HOME][l].mine | ring[s].resp != RespNone
     | escrec[HOME][l].timer > 0 then
    return false;
  endif;
  return !MISS_NACK_ONCE | !mshr[latch[HOME][l].source].home_nacked;
end;

function HomeRefuseChoice(): boolean;
var s: SlotId;
begin
  s := SlotAt(AgentPosition(HOME));
  if !HOME_REFUSALS | !Adversary() | !ring[s].valid | ring[s].refused then
    return false;
  endif;
  if s % 3 = 2 then
    return ring[s].kind = WriteBack | ring[s].kind = DmaWrite
           | (ring[s].kind = DataReply & ring[s].update_home & !ring[s].home_taken);
  else
    return ring[s].msg = EvictNotice;
  endif;
end;

function L1Choice(): boolean;
var s: SlotId; l: LineId; found: boolean;
begin
  found := false;
  for n: NodeId do
    s := SlotAt(AgentPosition(n));
    if s % 3 < LINES then
      l := s % 3;
      if latch[n][l].valid & !latch[n][l].mine then
        if latch[n][l].msg = WritePartial & cache[n][l].state = LineE then
          found := true;
        endif;
      endif;
    endif;
  endfor;
  return found;
end;

function RoomChoice(): boolean;
var s: SlotId; l: LineId; found: boolean; st: LineState;
begin
  if !ROOM_NACKS | !Adversary() | !RoomNacks() then return false; endif;
  found := false;
  for n: NodeId do
    s := SlotAt(AgentPosition(n));
    if s % 3 < LINES & power[n] != PowerOff then
      l := s % 3;
      st := cache[n][l].state;
      if latch[n][l].valid & (st = LineE | st = LineM) & ring[s].resp = RespNone then
        if !latch[n][l].mine & !latch[n][l].escalated then
          if NeedsRoom(n, l, latch[n][l].msg) & !mshr[latch[n][l].source].room_nacked then
            found := true;
          endif;
        endif;
      endif;
    endif;
  endfor;
  return found;
end;

-- The ring waits for a core that has held a fill or grant for ACCEPT_STEPS
-- steps, so every core accepts within that bound
function CoreOverdue(): boolean;
begin
  for n: NodeId do
    if mshr[n].phase = Delivering then
      if mshr[n].waited = ACCEPT_STEPS then return true; endif;
    endif;
  endfor;
  return false;
end;

ruleset choice: 0..15 do
  rule "ring step"
    !CoreOverdue() &
    ((choice & 1) = 0 | HomeMissChoice())
    & ((choice & 2) = 0 | HomeRefuseChoice())
    & ((choice & 4) = 0 | L1Choice())
    & ((choice & 8) = 0 | RoomChoice())
  ==>
  var s: SlotId;
  begin
    for p: SlotId do
      s := SlotAt(p);
      if p = 0 then
        MasterStep(s);
      elsif s % 3 >= LINES & s % 3 != 2 then
        -- probe slot of a parity with no line in this configuration
      elsif s % 3 = 2 then
        if p = 1 then BlockStep(BRIDGE, s, false);
        elsif p = 2 then BlockStep(HOME, s, (choice & 2) != 0);
        elsif power[p - 3] = PowerOff then Bypass(p - 3, s);
        else BlockStep(p - 3, s, false);
        endif;
      else
        if p = 1 then ProbeStep(BRIDGE, s, false, false, false, false);
        elsif p = 2 then ProbeStep(HOME, s, (choice & 1) != 0, (choice & 2) != 0, false, false);
        elsif power[p - 3] = PowerOff then Bypass(p - 3, s);
        else ProbeStep(p - 3, s, false, false, (choice & 4) != 0, (choice & 8) != 0);
        endif;
      endif;
    endfor;

    for n: NodeId do
      if mshr[n].phase = Delivering then mshr[n].waited := mshr[n].waited + 1; endif;
    endfor;
    rot := (rot + 1) % STAGES;
    Normalize();
  end;
endruleset;

-- Core requests

procedure NewRequest(a: AgentId; l: LineId; m: Msg);
begin
  mshr[a].phase := Queued;
  mshr[a].msg := m;
  mshr[a].line := l;
  mshr[a].retries := 0;
  mshr[a].escalated := false;
  mshr[a].stale := false;
  mshr[a].home_nacked := false;
  mshr[a].room_nacked := false;
  mshr[a].lr := false;
  undefine mshr[a].grant;
  undefine mshr[a].ghost;
end;

function RoomForRequest(): boolean;
var count: 0..REQUESTERS;
begin
  count := 0;
  for a: AgentId do
    if mshr[a].phase != Free then count := count + 1; endif;
  endfor;
  switch scenario
  case ScCore: return count < CORE_ACTIVE;
  case ScTwoLines: return count < TWO_LINE_ACTIVE;
  case ScCrossLines: return count < CROSS_ACTIVE;
  case ScDma: return count < DMA_ACTIVE;
  case ScMaintenance: return count < MAINTENANCE_ACTIVE;
  case ScPowerDown: return count < POWER_ACTIVE;
  else return count < ATOMIC_ACTIVE;
  endswitch;
end;

function NodeOnLine(n: NodeId; l: LineId): boolean;
begin
  if !NodeUsed(n) | !LineUsed(l) then return false; endif;
  if scenario = ScTwoLines | scenario = ScCrossLines then
    if l = 0 then return n < LINE0_END; else return n >= LINE1_START; endif;
  endif;
  return true;
end;

function LineQuiet(n: NodeId; l: LineId): boolean;
begin
  if !NodeOnLine(n, l) | !RoomForRequest() then return false; endif;
  if blockq[n].valid & blockq[n].line = l then return false; endif;
  if noticeq[n].valid & noticeq[n].line = l then return false; endif;
  return true;
end;

ruleset n: NodeId; l: LineId do
  rule "load miss"
    LineUsed(l) & power[n] = PowerOn & cache[n][l].state = LineI & mshr[n].phase = Free
    & LineQuiet(n, l)
  ==>
  begin
    NewRequest(n, l, ReadShared);
  end;

  rule "store hit"
    power[n] = PowerOn & n < STORE_NODES
    & (cache[n][l].state = LineE | cache[n][l].state = LineM)
    & !(mshr[n].phase = Delivering & mshr[n].line = l)
  ==>
  begin
    Store(n, l);
    Normalize();
  end;

  rule "store miss"
    LineUsed(l) & power[n] = PowerOn & n < STORE_NODES
    & (cache[n][l].state = LineS | cache[n][l].state = LineI) & mshr[n].phase = Free
    & LineQuiet(n, l)
  ==>
  begin
    switch cache[n][l].state
    case LineS:
      NewRequest(n, l, Upgrade);
    else
      NewRequest(n, l, ReadUnique);
    endswitch;
  end;

  rule "evict"
    (EVICTIONS | power[n] = PowerDrain) & power[n] != PowerOff & cache[n][l].state != LineI
    & !(mshr[n].phase != Free & mshr[n].line = l) & !blockq[n].valid & !noticeq[n].valid
  ==>
  begin
    switch cache[n][l].state
    case LineM:
      QueueWriteBack(n, l, false);
    case LineE:
      QueueNotice(n, l);
    else
    endswitch;
    Invalidate(n, l);
  end;

  rule "clean"
    scenario = ScMaintenance & LineUsed(l) & power[n] = PowerOn & mshr[n].phase = Free
    & LineQuiet(n, l) & cache[n][l].state != LineS
    & cache[n][l].state != LineE & !(cache[n][l].state = LineM & blockq[n].valid)
  ==>
  begin
    if cache[n][l].state = LineM then
      QueueWriteBack(n, l, true);
      Downgrade(n, l);
    else
      NewRequest(n, l, CleanLine);
    endif;
  end;

  rule "flush"
    scenario = ScMaintenance & LineUsed(l) & power[n] = PowerOn & mshr[n].phase = Free
    & LineQuiet(n, l) & !blockq[n].valid & !noticeq[n].valid
  ==>
  begin
    switch cache[n][l].state
    case LineM:
      QueueWriteBack(n, l, false);
      Invalidate(n, l);
    case LineE:
      QueueNotice(n, l);
      Invalidate(n, l);
    case LineS:
      Invalidate(n, l);
      NewRequest(n, l, FlushLine);
    case LineI:
      NewRequest(n, l, FlushLine);
    endswitch;
  end;
endruleset;

-- The core takes an E or M fill or an Upgrade grant. Rule 5 ends here, not
-- at the install, because the line belongs to the core until it has it.
ruleset n: NodeId do
  rule "core accepts fill or grant"
    mshr[n].phase = Delivering
  ==>
  var l: LineId;
  begin
    l := mshr[n].line;
    assert cache[n][l].state = LineE | cache[n][l].state = LineM
      "line taken before the core accepted its fill or grant";
    if mshr[n].lr then
      SetReservation(n, l);
    elsif mshr[n].grant = GrantM then
      Store(n, l);
    endif;
    FreeMshr(n);
    Normalize();
  end;
endruleset;

-- LR takes ownership first, so the SC needs no ring traffic. An SC to a line
-- without a reservation fails at once, which changes nothing here.
ruleset n: NodeId; l: LineId do
  rule "load reserved"
    scenario = ScAtomics & NodeOnLine(n, l) & power[n] = PowerOn & mshr[n].phase = Free
    & ((cache[n][l].state = LineE | cache[n][l].state = LineM) | LineQuiet(n, l))
  ==>
  begin
    switch cache[n][l].state
    case LineE, LineM:
      SetReservation(n, l);
    case LineS:
      NewRequest(n, l, Upgrade);
      mshr[n].lr := true;
    else
      NewRequest(n, l, ReadUnique);
      mshr[n].lr := true;
    endswitch;
  end;

  rule "store conditional"
    scenario = ScAtomics & NodeOnLine(n, l) & power[n] = PowerOn & resv[n].valid
    & !(mshr[n].phase = Delivering & mshr[n].line = l)
  ==>
  begin
    if resv[n].line = l then
      assert !resv[n].broken "SC succeeded although another agent wrote the line after the LR";
      assert cache[n][l].state = LineE | cache[n][l].state = LineM
        "SC succeeded on a line the node does not own";
      Store(n, l);
    endif;
    undefine resv[n];
    resv[n].valid := false;
    Normalize();
  end;
endruleset;

ruleset n: NodeId do
  rule "failed line returned"
    mshr[n].phase = Returning & !noticeq[n].valid
  ==>
  begin
    QueueNotice(n, mshr[n].line);
    FreeMshr(n);
  end;
endruleset;

-- Home state entry and memory errors

-- A live escalation record pins the entry in the state cache
function EntryPinned(): boolean;
begin
  for l: LineId do
    if escrec[HOME][l].timer > 0 then return true; endif;
  endfor;
  return false;
end;

function EntryUnknown(): boolean;
begin
  for l: LineId do
    if Unknown(l) then return true; endif;
  endfor;
  return false;
end;

-- The entry is written back and every later read of it fails. A good merge
-- writes an unknown line back with memory's own bits, so only the known lines
-- change memory's copy. Lines that no scenario uses stay known, which changes
-- nothing for them.
rule "state entry given up"
  give_ups < GIVE_UPS & Adversary() & !EntryPinned()
==>
begin
  for l: LineId do
    if LineUsed(l) then
      if !Unknown(l) then
        mem_dirty[l] := dirty[l];
        mem_cached[l] := cached[l];
      endif;
      dirty[l] := true;
      cached[l] := true;
    endif;
  endfor;
  give_ups := give_ups + 1;
end;

-- The entry is evicted and read well again. Lines of the entry that the model
-- does not have may have been updated, so any entry with an unknown line may
-- be partly known and merged. A good merge and a dropped entry both give each
-- unknown line memory's bits. A failed merge writes the unknown lines back with
-- both bits set, and the next read finds them unknown again.
ruleset merged: boolean do
  rule "state entry read again"
    EntryUnknown() & !EntryPinned()
  ==>
  begin
    for l: LineId do
      if Unknown(l) then
        if merged then
          dirty[l] := mem_dirty[l];
          cached[l] := mem_cached[l];
          if !Unknown(l) then
            undefine mem_dirty[l];
            undefine mem_cached[l];
          endif;
        else
          mem_dirty[l] := true;
          mem_cached[l] := true;
        endif;
      endif;
    endfor;
  end;
endruleset;

-- An AXI read error on the data of a reply the home has acked
ruleset l: LineId do
  rule "memory read error"
    read_errors < READ_ERRORS & Adversary() & tracker[l].valid & !tracker[l].failed
  ==>
  begin
    tracker[l].failed := true;
    undefine tracker[l].data;
    read_errors := read_errors + 1;
  end;
endruleset;

-- Power-down of one node: drain, write back, wait for the windows, bypass, wake cold

-- Windows counted in commits read closed a few stages early between two passes
-- of a message that the home left on the ring. A window timed in stages is
-- still open there, which the scan of the ring stands in for.
function Drained(n: NodeId): boolean;
begin
  if mshr[n].phase != Free | blockq[n].valid | noticeq[n].valid then return false; endif;
  for l: LineId do
    if cache[n][l].state != LineI | window[n][l] > 0 | latch[n][l].valid then return false; endif;
  endfor;
  for s: SlotId do
    if ring[s].valid then
      if ring[s].source = n then return false; endif;
    endif;
  endfor;
  return true;
end;

ruleset n: NodeId do
  rule "power down"
    scenario = ScPowerDown & n = POWER_NODE & power[n] = PowerOn
  ==>
  begin
    power[n] := PowerDrain;
  end;

  rule "enter bypass"
    power[n] = PowerDrain & Drained(n)
  ==>
  begin
    power[n] := PowerOff;
    for l: LineId do
      escrec[n][l].timer := 0;
      undefine escrec[n][l].source;
    endfor;
  end;

  rule "wake"
    power[n] = PowerOff
  ==>
  begin
    power[n] := PowerOn;
  end;
endruleset;

ruleset l: LineId do
  rule "dma read"
    scenario = ScDma & LineUsed(l) & RoomForRequest() & mshr[BRIDGE].phase = Free
    & !blockq[BRIDGE].valid
  ==>
  begin
    NewRequest(BRIDGE, l, ReadOnce);
  end;

  rule "dma full write"
    scenario = ScDma & LineUsed(l) & RoomForRequest() & mshr[BRIDGE].phase = Free
    & !blockq[BRIDGE].valid
  ==>
  begin
    NewRequest(BRIDGE, l, WriteFull);
  end;

  rule "dma partial write"
    scenario = ScDma & LineUsed(l) & RoomForRequest() & mshr[BRIDGE].phase = Free
    & !blockq[BRIDGE].valid
  ==>
  begin
    NewRequest(BRIDGE, l, WritePartial);
  end;
endruleset;

ruleset sc: Scenario do
startstate "scenario"
begin
  scenario := sc;
  for s: SlotId do
    undefine ring[s];
    ring[s].valid := false;
    ring[s].resp := RespNone;
  endfor;
  rot := 0;
  for n: NodeId do
    undefine resv[n];
    resv[n].valid := false;
    for l: LineId do
      Invalidate(n, l);
    endfor;
    ClearNotice(n);
  endfor;
  for a: AgentId do
    for l: LineId do
      window[a][l] := 0;
      escrec[a][l].timer := 0;
      undefine escrec[a][l].source;
      ClearLatch(a, l);
    endfor;
    FreeMshr(a);
    ClearBlockOut(a);
  endfor;
  for l: LineId do
    dirty[l] := false;
    cached[l] := false;
    undefine mem_dirty[l];
    undefine mem_cached[l];
    mem[l] := 0;
    latest[l] := 0;
    undefine tracker[l];
    tracker[l].valid := false;
  endfor;
  give_ups := 0;
  read_errors := 0;
  grant_valid := false;
  undefine grant_to;
  for n: NodeId do
    power[n] := PowerOn;
  endfor;
  last_grant := REQUESTERS - 1;
end;
endruleset;

function ScenarioSelected(): boolean;
var bit: 0..6;
begin
  switch scenario
  case ScCore: bit := 0;
  case ScTwoLines: bit := 1;
  case ScCrossLines: bit := 2;
  case ScDma: bit := 3;
  case ScMaintenance: bit := 4;
  case ScPowerDown: bit := 5;
  case ScAtomics: bit := 6;
  endswitch;
  return ((SCENARIOS >> bit) & 1) = 1;
end;

assume "scenario selected" ScenarioSelected();

-- Properties

invariant "at most one Exclusive or Read-Write holder and no other valid copy"
  forall l: LineId do
    forall n: NodeId do
      (cache[n][l].state = LineE | cache[n][l].state = LineM) ->
        forall o: NodeId do o = n | cache[o][l].state = LineI endforall
    endforall
  endforall;

invariant "every valid copy holds the latest store"
  forall l: LineId do
    forall n: NodeId do
      cache[n][l].state != LineI -> cache[n][l].data = latest[l]
    endforall
  endforall;

function ReservationOwned(n: NodeId): boolean;
begin
  if resv[n].valid then
    return cache[n][resv[n].line].state = LineE | cache[n][resv[n].line].state = LineM;
  endif;
  return true;
end;

invariant "a reservation lives only on a line its node owns"
  forall n: NodeId do ReservationOwned(n) endforall;

invariant "a reservation window lives only with its reservation"
  forall n: NodeId do resv[n].valid | isundefined(resv[n].window) endforall;

invariant "an owning node has the home's dirty bit set"
  forall l: LineId do
    forall n: NodeId do
      (cache[n][l].state = LineE | cache[n][l].state = LineM) -> dirty[l]
    endforall
  endforall;

invariant "the home serves the latest data whenever it owns the line"
  forall l: LineId do
    (!dirty[l] & window[HOME][l] = 0) -> mem[l] = latest[l]
  endforall;

-- Progress: no request waits for a message that no longer exists
function ReplyOnTheWay(a: AgentId): boolean;
begin
  for s: SlotId do
    if s % 3 = 2 & ring[s].valid then
      if ring[s].kind = DataReply & ring[s].dest = a & !ring[s].requester_taken then
        return true;
      endif;
    endif;
  endfor;
  for b: AgentId do
    if b != HOME then
      if blockq[b].valid then
        if blockq[b].kind = DataReply & blockq[b].dest = a then return true; endif;
      endif;
    endif;
  endfor;
  for l: LineId do
    if tracker[l].valid then
      if tracker[l].dest = a then return true; endif;
    endif;
  endfor;
  return false;
end;

function ProbeOnTheWay(a: AgentId): boolean;
begin
  for s: SlotId do
    if s % 3 < LINES & ring[s].valid then
      if ring[s].source = a & ring[s].msg != EvictNotice then return true; endif;
    endif;
  endfor;
  for l: LineId do
    if latch[a][l].valid then
      if latch[a][l].mine then return true; endif;
    endif;
  endfor;
  return false;
end;

invariant "every awaited fill is on its way"
  forall a: AgentId do
    mshr[a].phase = WaitFill -> ReplyOnTheWay(a)
  endforall;

invariant "every probe in flight is on the ring or its response is due"
  forall a: AgentId do
    mshr[a].phase = InFlight -> ProbeOnTheWay(a)
  endforall;
