-- Salween-HN write stashing

const
  CA_COUNT: 2;
  LINE_COUNT: 2;
  TRACKER_COUNT: 4;
  WRITES_IN_FLIGHT: 2;
  WAY_COUNT: 1;

  -- Rules of the specification, cleared one at a time by the counterexample runs
  OFFER_AFTER_ORDER_ACK: true;
  STASH_HOLDS_WAKE: true;
  INSTALL_CANCELS_ON_BUSY: true;
  FINAL_AFTER_ANSWERS: true;
  TRANSIENT_DECLINES: true;

  -- Run configuration, set by the run script
  ERRORS: true;
  SEND_PLAIN: true;
  SEND_PARTIAL: true;
  SEND_FULL: true;
  SEND_RD_UNIQUE: true;
  SEND_WRITE_BACK: true;
  SEND_EVICT: true;
  SILENT_STORE: true;
  -- Trackers for the CAs, the rest are the IO writer's
  CA_REQUESTS: 2;

type
  Agent: scalarset(CA_COUNT);
  Line: scalarset(LINE_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  ChainCount: 0..TRACKER_COUNT + 1;
  ChainIndex: 0..TRACKER_COUNT;
  AgentCount: 0..CA_COUNT;
  WayCount: 0..LINE_COUNT;
  SlotCount: 0..WRITES_IN_FLIGHT;
  Slot: 0..WRITES_IN_FLIGHT - 1;

  Opcode: enum {
    REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_WRITE_BACK, REQ_EVICT,
    REQ_WR_FULL, REQ_WR_PARTIAL,
    SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_INV, SNP_INV_HOME, SNP_STASH,
    RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA, RSPI_COMP_ACK, DATI_WRITE,
    RSPI_STASH_TAKE, RSPI_STASH_DECLINE,
    RSPO_COMP, RSPO_COMP_STALE, RSPO_DBUF_GRANT,
    DAT_OUT
  };
  Granted: enum {ST_I, ST_S, ST_E, ST_M};
  CacheState: enum {CS_I, CS_S, CS_E, CS_O, CS_M};
  Expect: enum {EXP_NONE, EXP_ACK, EXP_FWD, EXP_ACK_OR_DATA, EXP_DATA};
  Final: enum {FIN_NONE, FIN_COMP_M, FIN_DATA_E};
  Phase: enum {PH_WAIT, PH_LOOKUP, PH_RUN};
  Stash: enum {
    SP_NONE, SP_WAIT, SP_OFFERED, SP_TAKEN, SP_INSTALLED, SP_ACKED,
    SP_CANCELLED, SP_CANCEL_ACKED
  };
  Channel: enum {CH_REQ, CH_SNP, CH_STASH, CH_RSP_IN, CH_STASH_RSP, CH_ACK, CH_RSP_OUT, CH_DAT_OUT};

  Htid: record
    victim: boolean;
    tracker: Tracker;
  end;

  -- Flit between the home and a CA, src undefined when sent by home
  Message: record
    op: Opcode;
    line: Line;
    src: Agent;
    dst: Agent;
    htid: Htid;
    fwd_agent: Agent;
    state: Granted;
    dirty: boolean;
    fresh: boolean;
  end;

  Copy: record
    state: CacheState;
    fresh: boolean;
  end;

  Request: record
    op: Opcode;
    home_done: boolean;
    has_data: boolean;
    data_fresh: boolean;
    has_comp: boolean;
  end;

  Entry: record
    valid: boolean;
    holder: array [Agent] of boolean;
    owner: Agent;
  end;

  -- A CA request, an IO write or the victim
  Transaction: record
    busy: boolean;
    io: boolean;
    agent: Agent;
    line: Line;
    op: Opcode;
    phase: Phase;
    done: boolean;
    owner: Agent;
    expect: array [Agent] of Expect;
    final: Final;
    ack_due: boolean;
    data_due: boolean;
    buffer_fresh: boolean;
    early: boolean;
    copy_fresh: boolean;
    handed: boolean;
    fill_due: boolean;
    merged: boolean;
    base_fresh: boolean;
    order_acked: boolean;
    memory_written: boolean;
    stash: Stash;
    target: Agent;
  end;

  Chain: record
    count: ChainCount;
    item: array [ChainIndex] of Htid;
  end;

  Write: record
    tracker: Tracker;
    order_acked: boolean;
  end;

var
  net: array [Channel] of array [Agent] of array [Line] of Message;
  cache: array [Agent] of array [Line] of Copy;
  evict_buffer: array [Agent] of array [Line] of Copy;
  request: array [Agent] of array [Line] of Request;
  stash_wait: array [Agent] of array [Line] of boolean;
  memory_fresh: array [Line] of boolean;
  entry: array [Line] of Entry;
  tracker: array [Tracker] of Transaction;
  victim: Transaction;
  chain: array [Line] of Chain;
  stream: array [Slot] of Write;
  stream_count: SlotCount;
  woken: Tracker;

-- Network

-- One flit per channel, agent and line is all the protocol can have in flight
procedure Send(c: Channel; a: Agent; m: Message);
begin
  assert isundefined(net[c][a][m.line].op) "second flit in flight on one channel, agent and line";
  net[c][a][m.line] := m;
end;

procedure Consume(c: Channel; a: Agent; l: Line);
begin
  undefine net[c][a][l];
end;

procedure SendHome(c: Channel; op: Opcode; dst: Agent; l: Line; h: Htid; st: Granted; fresh: boolean);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.dst := dst;
  m.line := l;
  m.htid := h;
  if op = DAT_OUT | op = RSPO_COMP then
    m.state := st;
  end;
  if op = DAT_OUT then
    m.fresh := fresh;
  end;
  Send(c, dst, m);
end;

procedure SendSnoop(op: Opcode; dst: Agent; l: Line; h: Htid; fwd: Agent);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.dst := dst;
  m.line := l;
  m.htid := h;
  if op = SNP_FWD_SHARED | op = SNP_FWD_UNIQUE then
    m.fwd_agent := fwd;
  end;
  if op = SNP_STASH then
    Send(CH_STASH, dst, m);
  else
    Send(CH_SNP, dst, m);
  end;
end;

procedure SendFromAgent(c: Channel; op: Opcode; src: Agent; l: Line; h: Htid);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.src := src;
  m.line := l;
  m.htid := h;
  Send(c, src, m);
end;

-- Filter

function Listed(l: Line; a: Agent): boolean;
begin
  if !entry[l].valid then
    return false;
  end;
  if !isundefined(entry[l].owner) then
    if entry[l].owner = a then
      return true;
    end;
  end;
  return entry[l].holder[a];
end;

function IsOwner(l: Line; a: Agent): boolean;
begin
  if !entry[l].valid | isundefined(entry[l].owner) then
    return false;
  end;
  return entry[l].owner = a;
end;

function HasOwner(l: Line): boolean;
begin
  return entry[l].valid & !isundefined(entry[l].owner);
end;

procedure Invalidate(l: Line);
begin
  undefine entry[l];
  entry[l].valid := false;
end;

procedure MakeSoleOwner(l: Line; a: Agent);
begin
  undefine entry[l];
  entry[l].valid := true;
  for b: Agent do
    entry[l].holder[b] := b = a;
  end;
  entry[l].owner := a;
end;

procedure AddHolder(l: Line; a: Agent);
begin
  assert entry[l].valid "holder added to an invalid entry";
  entry[l].holder[a] := true;
end;

procedure RemoveHolder(l: Line; a: Agent);
begin
  if !entry[l].valid then
    return;
  end;
  if IsOwner(l, a) then
    undefine entry[l].owner;
  end;
  entry[l].holder[a] := false;
  if (forall b: Agent do !entry[l].holder[b] end) & isundefined(entry[l].owner) then
    Invalidate(l);
  end;
end;

function WaysUsed(): WayCount;
var count: WayCount;
begin
  count := 0;
  for l: Line do
    if entry[l].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

-- A way is busy while its line has a transaction
function Busy(l: Line): boolean;
begin
  return chain[l].count > 0;
end;

function FreeWay(): boolean;
begin
  return WaysUsed() < WAY_COUNT;
end;

function IdleVictim(l: Line): boolean;
begin
  return exists k: Line do k != l & entry[k].valid & !Busy(k) end;
end;

function AllBusy(l: Line): boolean;
begin
  return !FreeWay() & !IdleVictim(l);
end;

-- Transactions

function VictimHtid(): Htid;
var h: Htid;
begin
  undefine h;
  h.victim := true;
  return h;
end;

function TrackerHtid(t: Tracker): Htid;
var h: Htid;
begin
  undefine h;
  h.victim := false;
  h.tracker := t;
  return h;
end;

function NothingExpected(x: Transaction): boolean;
begin
  return forall a: Agent do x.expect[a] = EXP_NONE end;
end;

procedure ChainPush(l: Line; h: Htid);
begin
  chain[l].item[chain[l].count] := h;
  chain[l].count := chain[l].count + 1;
end;

function IsHead(t: Tracker): boolean;
var h: Htid;
begin
  h := chain[tracker[t].line].item[0];
  if h.victim then
    return false;
  end;
  return h.tracker = t;
end;

function Second(l: Line): Tracker;
var h: Htid;
begin
  h := chain[l].item[1];
  assert !h.victim "victim behind a tracker";
  return h.tracker;
end;

procedure ClearTransaction(var x: Transaction);
begin
  undefine x;
  x.busy := false;
end;

-- Drop the chain head and start the next lookup unless it was woken early
procedure ChainPop(l: Line);
var next: Htid;
begin
  for i := 0 to TRACKER_COUNT - 1 do
    if i + 1 < chain[l].count then
      chain[l].item[i] := chain[l].item[i + 1];
    end;
  end;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].item[chain[l].count];
  if chain[l].count > 0 then
    next := chain[l].item[0];
    assert !next.victim "victim queued behind another transaction";
    if tracker[next.tracker].phase = PH_WAIT then
      tracker[next.tracker].phase := PH_LOOKUP;
      woken := next.tracker;
    end;
  end;
end;

-- End a finished transaction once its predecessor has ended, and then its finished successor
procedure TryEnd(t: Tracker);
var l: Line;
    next: Htid;
begin
  if !(tracker[t].busy & tracker[t].done & IsHead(t)) then
    return;
  end;
  l := tracker[t].line;
  ClearTransaction(tracker[t]);
  ChainPop(l);
  if chain[l].count > 0 then
    next := chain[l].item[0];
    if !next.victim then
      if tracker[next.tracker].done then
        TryEnd(next.tracker);
      end;
    end;
  end;
end;

-- Data that a home grant carries, a copy from the predecessor after an early wake
function HomeData(t: Tracker): boolean;
begin
  if tracker[t].early then
    return tracker[t].copy_fresh;
  end;
  return memory_fresh[tracker[t].line];
end;

-- Send the last grant of a CA request, or finish it
procedure Advance(h: Htid);
var x: Transaction;
    l: Line;
begin
  if h.victim then
    x := victim;
  else
    x := tracker[h.tracker];
  end;
  l := x.line;
  if !NothingExpected(x) | x.io then
    return;
  end;

  -- Grant after every acknowledgment
  switch x.final
  case FIN_COMP_M:
    SendHome(CH_RSP_OUT, RSPO_COMP, x.agent, l, h, ST_M, false);
    tracker[h.tracker].final := FIN_NONE;
  case FIN_DATA_E:
    SendHome(CH_DAT_OUT, DAT_OUT, x.agent, l, h, ST_E, HomeData(h.tracker));
    tracker[h.tracker].final := FIN_NONE;
  else
  end;

  if x.ack_due | x.data_due then
    return;
  end;
  if h.victim then
    ClearTransaction(victim);
    ChainPop(l);
  else
    tracker[h.tracker].done := true;
    TryEnd(h.tracker);
  end;
end;

-- Fail when a request is served while a taken stash still holds its line
procedure CheckNoTakenStash(l: Line; t: Tracker);
begin
  for u: Tracker do
    if u != t & tracker[u].busy then
      if tracker[u].line = l & tracker[u].io then
        if tracker[u].stash = SP_TAKEN | tracker[u].stash = SP_INSTALLED then
          error "request served on the line of a taken stash";
        end;
      end;
    end;
  end;
end;

-- Victim of an idle line, with the data from its owner
procedure StartVictim(l: Line);
begin
  undefine victim;
  victim.busy := true;
  victim.io := false;
  victim.line := l;
  victim.final := FIN_NONE;
  victim.ack_due := false;
  victim.data_due := false;
  if HasOwner(l) then
    victim.owner := entry[l].owner;
  end;
  for a: Agent do
    victim.expect[a] := EXP_NONE;
    if IsOwner(l, a) then
      SendSnoop(SNP_INV_HOME, a, l, VictimHtid(), a);
      victim.expect[a] := EXP_ACK_OR_DATA;
    elsif Listed(l, a) then
      SendSnoop(SNP_INV, a, l, VictimHtid(), a);
      victim.expect[a] := EXP_ACK;
    end;
  end;
  Invalidate(l);
  ChainPush(l, VictimHtid());
end;

-- Take a way for a miss, evicting an idle line when the set is full
procedure TakeWay(l: Line);
begin
  if !FreeWay() then
    for k: Line do
      if k != l & entry[k].valid & !Busy(k) & !victim.busy then
        StartVictim(k);
      end;
    end;
  end;
  assert FreeWay() "miss without a way";
end;

-- A miss waits for a way that is not busy and for the victim entry
function MissCanProceed(l: Line): boolean;
begin
  return FreeWay() | (IdleVictim(l) & !victim.busy);
end;

function LookupCanRun(t: Tracker): boolean;
var l: Line;
begin
  l := tracker[t].line;
  if tracker[t].io | entry[l].valid then
    return true;
  end;
  return !(tracker[t].op = REQ_RD_SHARED | tracker[t].op = REQ_RD_UNIQUE) | MissCanProceed(l);
end;

-- Every old copy is gone and the write's line is the newest from here on
procedure WriteOrdered(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  tracker[t].order_acked := true;
  for i: Slot do
    if i < stream_count then
      if stream[i].tracker = t then
        stream[i].order_acked := true;
      end;
    end;
  end;

  -- Mark what was written before as old
  memory_fresh[l] := false;
  for b: Agent do
    if cache[b][l].state != CS_I
       & !(exists u: Tracker do
             tracker[u].busy & tracker[u].line = l & tracker[u].early & !tracker[u].io
             & tracker[u].agent = b
           end) then
      cache[b][l].fresh := false;
    end;
    if evict_buffer[b][l].state != CS_I then
      evict_buffer[b][l].fresh := false;
    end;
    for c: Channel do
      if c != CH_DAT_OUT & !isundefined(net[c][b][l].fresh) then
        net[c][b][l].fresh := false;
      end;
    end;
  end;
  for u: Tracker do
    if tracker[u].busy & u != t then
      if tracker[u].line = l & !isundefined(tracker[u].buffer_fresh) then
        tracker[u].buffer_fresh := false;
      end;
    end;
  end;
  if tracker[t].merged then
    tracker[t].buffer_fresh := tracker[t].base_fresh;
  end;
end;

-- The line is final once merged and every invalidated CA has answered
function LineFinal(t: Tracker): boolean;
begin
  return tracker[t].merged & (!FINAL_AFTER_ANSWERS | NothingExpected(tracker[t]));
end;

procedure WriteAnswered(t: Tracker);
begin
  if NothingExpected(tracker[t]) & !tracker[t].order_acked then
    WriteOrdered(t);
  end;
end;

procedure LookupWrite(t: Tracker);
var l: Line;
    h: Htid;
begin
  l := tracker[t].line;
  h := TrackerHtid(t);
  for a: Agent do
    if Listed(l, a) then
      if tracker[t].op = REQ_WR_PARTIAL & IsOwner(l, a) then
        SendSnoop(SNP_INV_HOME, a, l, h, a);
        tracker[t].expect[a] := EXP_DATA;
      else
        SendSnoop(SNP_INV, a, l, h, a);
        tracker[t].expect[a] := EXP_ACK;
      end;
    end;
  end;

  -- A full line needs no base, a partial one merges over the owner's line or memory
  if tracker[t].op = REQ_WR_FULL then
    tracker[t].base_fresh := true;
    tracker[t].merged := true;
  elsif !HasOwner(l) then
    if tracker[t].early then
      tracker[t].base_fresh := tracker[t].copy_fresh;
      tracker[t].merged := true;
    else
      tracker[t].base_fresh := memory_fresh[l];
      tracker[t].fill_due := true;
    end;
  end;
  Invalidate(l);
  WriteAnswered(t);
end;

procedure Lookup(t: Tracker);
var l: Line;
    r: Agent;
    h: Htid;
begin
  l := tracker[t].line;
  h := TrackerHtid(t);
  tracker[t].phase := PH_RUN;
  CheckNoTakenStash(l, t);
  if tracker[t].io then
    LookupWrite(t);
    return;
  end;
  r := tracker[t].agent;
  switch tracker[t].op
  case REQ_RD_SHARED:
    if HasOwner(l) then
      assert entry[l].owner != r "shared read from the owner";
      SendSnoop(SNP_FWD_SHARED, entry[l].owner, l, h, r);
      tracker[t].expect[entry[l].owner] := EXP_FWD;
      AddHolder(l, r);
    elsif entry[l].valid then
      SendHome(CH_DAT_OUT, DAT_OUT, r, l, h, ST_S, HomeData(t));
      AddHolder(l, r);
    else
      TakeWay(l);
      SendHome(CH_DAT_OUT, DAT_OUT, r, l, h, ST_E, HomeData(t));
      MakeSoleOwner(l, r);
    end;
    tracker[t].ack_due := true;
  case REQ_RD_UNIQUE:
    for a: Agent do
      if a != r & Listed(l, a) & !IsOwner(l, a) then
        SendSnoop(SNP_INV, a, l, h, r);
        tracker[t].expect[a] := EXP_ACK;
      end;
    end;
    if HasOwner(l) then
      assert entry[l].owner != r "unique request from the owner";
      SendSnoop(SNP_FWD_UNIQUE, entry[l].owner, l, h, r);
      tracker[t].expect[entry[l].owner] := EXP_FWD;
      tracker[t].final := FIN_COMP_M;
    else
      tracker[t].final := FIN_DATA_E;
    end;
    if !entry[l].valid then
      TakeWay(l);
    end;
    MakeSoleOwner(l, r);
    tracker[t].ack_due := true;
  case REQ_WRITE_BACK:
    if IsOwner(l, r) then
      SendHome(CH_RSP_OUT, RSPO_DBUF_GRANT, r, l, h, ST_I, false);
      RemoveHolder(l, r);
      tracker[t].data_due := true;
    else
      SendHome(CH_RSP_OUT, RSPO_COMP_STALE, r, l, h, ST_I, false);
    end;
    request[r][l].home_done := true;
  case REQ_EVICT:
    SendHome(CH_RSP_OUT, RSPO_COMP, r, l, h, ST_I, false);
    RemoveHolder(l, r);
    request[r][l].home_done := true;
  else
    error "unknown request";
  end;
  Advance(h);
end;

-- Run woken lookups at once while they can, because nothing else can touch their line first
procedure RunWoken();
var t: Tracker;
begin
  while !isundefined(woken) do
    t := woken;
    undefine woken;
    if LookupCanRun(t) then
      Lookup(t);
    end;
  end;
end;

function NewTracker(l: Line): Transaction;
var x: Transaction;
begin
  undefine x;
  x.busy := true;
  x.line := l;
  x.done := false;
  x.final := FIN_NONE;
  x.ack_due := false;
  x.data_due := false;
  x.early := false;
  x.handed := false;
  for b: Agent do
    x.expect[b] := EXP_NONE;
  end;
  if chain[l].count = 0 then
    x.phase := PH_LOOKUP;
  else
    x.phase := PH_WAIT;
  end;
  return x;
end;

procedure Admit(x: Transaction);
var placed: boolean;
begin
  placed := false;
  for t: Tracker do
    if !placed & !tracker[t].busy then
      tracker[t] := x;
      ChainPush(x.line, TrackerHtid(t));
      placed := true;
      if x.io then
        stream[stream_count].tracker := t;
        stream[stream_count].order_acked := false;
        stream_count := stream_count + 1;
      end;
      if tracker[t].phase = PH_LOOKUP then
        woken := t;
      end;
    end;
  end;
  assert placed "admitted without a free tracker";
  RunWoken();
end;

-- Caching agents

function Holding(a: Agent; l: Line): CacheState;
begin
  if cache[a][l].state != CS_I then
    return cache[a][l].state;
  end;
  return evict_buffer[a][l].state;
end;

function HoldingFresh(a: Agent; l: Line): boolean;
begin
  if cache[a][l].state != CS_I then
    return cache[a][l].fresh;
  end;
  return evict_buffer[a][l].fresh;
end;

-- A buffer whose eviction home has processed holds no live copy
function LiveHolding(a: Agent; l: Line): CacheState;
begin
  if cache[a][l].state != CS_I then
    return cache[a][l].state;
  end;
  if !isundefined(request[a][l].op) then
    if request[a][l].home_done then
      return CS_I;
    end;
  end;
  return evict_buffer[a][l].state;
end;

procedure SetHolding(a: Agent; l: Line; st: CacheState);
begin
  if cache[a][l].state != CS_I then
    cache[a][l].state := st;
    if st = CS_I then
      undefine cache[a][l].fresh;
    end;
  else
    evict_buffer[a][l].state := st;
    if st = CS_I then
      undefine evict_buffer[a][l].fresh;
    end;
  end;
end;

procedure Install(a: Agent; l: Line; st: CacheState; fresh: boolean);
begin
  cache[a][l].state := st;
  cache[a][l].fresh := fresh;
end;

-- A CA store makes every other copy of the line old
procedure Store(a: Agent; l: Line);
begin
  memory_fresh[l] := false;
  for b: Agent do
    if cache[b][l].state != CS_I then
      cache[b][l].fresh := false;
    end;
    if evict_buffer[b][l].state != CS_I then
      evict_buffer[b][l].fresh := false;
    end;
    if !isundefined(request[b][l].data_fresh) then
      request[b][l].data_fresh := false;
    end;
    for c: Channel do
      if !isundefined(net[c][b][l].fresh) then
        net[c][b][l].fresh := false;
      end;
    end;
  end;
  for t: Tracker do
    if tracker[t].busy then
      if tracker[t].line = l then
        if !isundefined(tracker[t].buffer_fresh) then
          tracker[t].buffer_fresh := false;
        end;
        if !isundefined(tracker[t].copy_fresh) then
          tracker[t].copy_fresh := false;
        end;
      end;
    end;
  end;
  Install(a, l, CS_M, true);
end;

procedure Finish(a: Agent; l: Line; h: Htid);
begin
  if request[a][l].op = REQ_RD_UNIQUE then
    if !cache[a][l].fresh then
      error "unique grant with old data";
    end;
    Store(a, l);
  end;
  SendFromAgent(CH_ACK, RSPI_COMP_ACK, a, l, h);
  undefine request[a][l];
end;

function Idle(a: Agent; l: Line): boolean;
begin
  return isundefined(request[a][l].op);
end;

-- A CA sends a request only when a tracker is free for it, so the model needs no retry
function MayIssue(a: Agent; l: Line): boolean;
var used: 0..TRACKER_COUNT + CA_COUNT * LINE_COUNT;
begin
  for k: Line do
    if !Idle(a, k) then
      return false;
    end;
  end;
  used := 0;
  for t: Tracker do
    if tracker[t].busy & !tracker[t].io then
      used := used + 1;
    end;
  end;
  for b: Agent do
    for k: Line do
      if !isundefined(net[CH_REQ][b][k].op) then
        used := used + 1;
      end;
    end;
  end;
  return used < CA_REQUESTS & !stash_wait[a][l];
end;

procedure Issue(a: Agent; l: Line; op: Opcode);
var m: Message;
begin
  undefine request[a][l];
  request[a][l].op := op;
  request[a][l].home_done := false;
  request[a][l].has_data := false;
  request[a][l].has_comp := false;
  undefine m;
  m.op := op;
  m.src := a;
  m.line := l;
  Send(CH_REQ, a, m);
end;

-- Home write steps

-- The write's line, which is the newest once the write is ordered
function WriteData(t: Tracker): boolean;
begin
  if tracker[t].order_acked then
    return tracker[t].buffer_fresh;
  end;
  return tracker[t].base_fresh;
end;

procedure SendStashBeats(t: Tracker; st: Granted);
begin
  SendHome(CH_DAT_OUT, DAT_OUT, tracker[t].target, tracker[t].line, TrackerHtid(t), st, WriteData(t));
end;

-- The install takes a free way or evicts an idle one, and is cancelled when every way is busy
procedure TryInstall(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  if entry[l].valid then
    error "request served on the line of a taken stash";
  end;
  if AllBusy(l) then
    if INSTALL_CANCELS_ON_BUSY then
      SendStashBeats(t, ST_I);
      tracker[t].stash := SP_CANCELLED;
    end;
  elsif FreeWay() | !victim.busy then
    TakeWay(l);
    MakeSoleOwner(l, tracker[t].target);
    SendStashBeats(t, ST_M);
    tracker[t].stash := SP_INSTALLED;
  end;
end;

function CanOffer(t: Tracker): boolean;
begin
  return tracker[t].stash = SP_WAIT & tracker[t].merged
         & (!OFFER_AFTER_ORDER_ACK | tracker[t].order_acked);
end;

procedure Offer(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  if exists a: Agent do LiveHolding(a, l) != CS_I end then
    error "stash offered while a CA holds the old line";
  end;
  SendSnoop(SNP_STASH, tracker[t].target, l, TrackerHtid(t), tracker[t].target);
  tracker[t].stash := SP_OFFERED;
end;

-- A partial write hands its final line to its successor, never while a stash is pending or taken
function CanWake(t: Tracker): boolean;
begin
  return tracker[t].op = REQ_WR_PARTIAL & !tracker[t].handed
         & IsHead(t) & LineFinal(t) & chain[tracker[t].line].count > 1
         & (!STASH_HOLDS_WAKE
            | tracker[t].stash = SP_NONE | tracker[t].stash = SP_CANCELLED
            | tracker[t].stash = SP_CANCEL_ACKED);
end;

procedure Wake(t: Tracker);
var u: Tracker;
begin
  tracker[t].handed := true;
  u := Second(tracker[t].line);
  tracker[u].early := true;
  tracker[u].copy_fresh := WriteData(t);
  tracker[u].phase := PH_LOOKUP;
  woken := u;
  RunWoken();
end;

-- RSPO_WRITE_COMP in stream order, after the memory write or the target's acknowledgment
function CanComplete(t: Tracker): boolean;
begin
  return !tracker[t].done & stream_count > 0 & stream[0].tracker = t & tracker[t].order_acked
         & ((tracker[t].stash = SP_NONE & tracker[t].memory_written)
            | tracker[t].stash = SP_ACKED
            | (tracker[t].stash = SP_CANCEL_ACKED & tracker[t].memory_written));
end;

procedure Complete(t: Tracker);
begin
  for i: Slot do
    if i + 1 < stream_count then
      stream[i] := stream[i + 1];
    end;
  end;
  stream_count := stream_count - 1;
  undefine stream[stream_count];
  tracker[t].done := true;
  TryEnd(t);
  RunWoken();
end;

-- Take every home step that waits for nothing outside the home
procedure Settle();
var changed: boolean;
begin
  RunWoken();
  changed := true;
  while changed do
    changed := false;
    for t: Tracker do
      if tracker[t].busy & tracker[t].phase = PH_LOOKUP then
        if LookupCanRun(t) then
          Lookup(t);
          RunWoken();
          changed := true;
        end;
      elsif tracker[t].busy & tracker[t].io then
        if tracker[t].stash = SP_TAKEN then
          TryInstall(t);
          changed := changed | tracker[t].stash != SP_TAKEN;
        elsif CanOffer(t) then
          Offer(t);
          changed := true;
        elsif CanWake(t) then
          Wake(t);
          changed := true;
        elsif CanComplete(t) then
          Complete(t);
          changed := true;
        end;
      end;
    end;
  end;
end;

startstate
begin
  undefine net;
  for a: Agent do
    for l: Line do
      undefine cache[a][l];
      cache[a][l].state := CS_I;
      undefine evict_buffer[a][l];
      evict_buffer[a][l].state := CS_I;
      undefine request[a][l];
      stash_wait[a][l] := false;
    end;
  end;
  for l: Line do
    memory_fresh[l] := true;
    undefine entry[l];
    entry[l].valid := false;
    undefine chain[l];
    chain[l].count := 0;
  end;
  for t: Tracker do
    ClearTransaction(tracker[t]);
  end;
  ClearTransaction(victim);
  undefine stream;
  stream_count := 0;
  undefine woken;
end;

-- CA requests and stores

ruleset a: Agent; l: Line do
  rule "CA sends RdShared"
    MayIssue(a, l) & cache[a][l].state = CS_I
  ==>
  begin
    Issue(a, l, REQ_RD_SHARED);
  end;

  rule "CA sends RdUnique"
    SEND_RD_UNIQUE & MayIssue(a, l) & cache[a][l].state = CS_I
  ==>
  begin
    Issue(a, l, REQ_RD_UNIQUE);
  end;

  rule "CA stores"
    SILENT_STORE & Idle(a, l) & cache[a][l].state = CS_E
  ==>
  begin
    Store(a, l);
  end;

  rule "CA sends Evict"
    SEND_EVICT & MayIssue(a, l) & (cache[a][l].state = CS_S | cache[a][l].state = CS_E)
  ==>
  begin
    evict_buffer[a][l] := cache[a][l];
    undefine cache[a][l];
    cache[a][l].state := CS_I;
    Issue(a, l, REQ_EVICT);
  end;

  rule "CA sends WriteBack"
    SEND_WRITE_BACK & MayIssue(a, l) & (cache[a][l].state = CS_M | cache[a][l].state = CS_O)
  ==>
  begin
    evict_buffer[a][l] := cache[a][l];
    undefine cache[a][l];
    cache[a][l].state := CS_I;
    Issue(a, l, REQ_WRITE_BACK);
  end;
end;

-- IO writer, one stream, the next write only after the order acknowledgment

function NewWrite(l: Line; partial: boolean): Transaction;
var x: Transaction;
begin
  x := NewTracker(l);
  x.io := true;
  if partial then
    x.op := REQ_WR_PARTIAL;
  else
    x.op := REQ_WR_FULL;
  end;
  x.fill_due := false;
  x.merged := false;
  x.order_acked := false;
  x.memory_written := false;
  x.stash := SP_NONE;
  return x;
end;

function MayWrite(partial: boolean): boolean;
begin
  return stream_count < WRITES_IN_FLIGHT
         & (forall i: Slot do i >= stream_count | stream[i].order_acked end)
         & (partial -> SEND_PARTIAL) & (!partial -> SEND_FULL);
end;

ruleset l: Line; partial: boolean do
  rule "IO sends write"
    SEND_PLAIN & MayWrite(partial)
  ==>
  begin
    Admit(NewWrite(l, partial));
    Settle();
  end;

  ruleset target: Agent do
    rule "IO sends stashing write"
      MayWrite(partial)
    ==>
    var x: Transaction;
    begin
      x := NewWrite(l, partial);
      x.stash := SP_WAIT;
      x.target := target;
      Admit(x);
      Settle();
    end;
  end;
end;

-- CA takes a flit

procedure AgentTakes(c: Channel; b: Agent; k: Line);
var m: Message;
    a: Agent;
    l: Line;
    held: CacheState;
    reply: Message;
begin
  m := net[c][b][k];
  Consume(c, b, k);
  a := m.dst;
  l := m.line;
  held := Holding(a, l);
  if stash_wait[a][l] & m.op != DAT_OUT then
    error "flit of a line in the stash transient state";
  end;
  switch m.op
  case SNP_INV:
    SetHolding(a, l, CS_I);
    SendFromAgent(CH_RSP_IN, RSPI_SNP_ACK, a, l, m.htid);
  case SNP_INV_HOME:
    if held = CS_M | held = CS_O | held = CS_E then
      undefine reply;
      reply.op := RSPI_SNP_DATA;
      reply.src := a;
      reply.line := l;
      reply.htid := m.htid;
      reply.fresh := HoldingFresh(a, l);

      -- An Evict buffer never holds data newer than memory
      reply.dirty := (held = CS_M | held = CS_O)
                     & !(cache[a][l].state = CS_I & request[a][l].op = REQ_EVICT);
      Send(CH_RSP_IN, a, reply);
    else
      SendFromAgent(CH_RSP_IN, RSPI_SNP_ACK, a, l, m.htid);
    end;
    SetHolding(a, l, CS_I);
  case SNP_FWD_SHARED, SNP_FWD_UNIQUE:
    if !(held = CS_M | held = CS_O | held = CS_E) then
      error "forwarding snoop to a CA that cannot forward";
    end;
    undefine reply;
    reply.op := DAT_OUT;
    reply.src := a;
    reply.dst := m.fwd_agent;
    reply.line := l;
    reply.htid := m.htid;
    reply.fresh := HoldingFresh(a, l);
    if m.op = SNP_FWD_SHARED then
      reply.state := ST_S;
      SetHolding(a, l, CS_O);
    else
      reply.state := ST_M;
      SetHolding(a, l, CS_I);
    end;
    Send(CH_DAT_OUT, m.fwd_agent, reply);
    SendFromAgent(CH_RSP_IN, RSPI_SNP_FWD, a, l, m.htid);
  case RSPO_COMP_STALE:
    if Idle(a, l) | request[a][l].op != REQ_WRITE_BACK then
      error "stale completion without a WriteBack";
    end;
    undefine request[a][l];
  case RSPO_DBUF_GRANT:
    if Idle(a, l) | request[a][l].op != REQ_WRITE_BACK then
      error "data-buffer grant without a WriteBack";
    end;
    if !(evict_buffer[a][l].state = CS_M | evict_buffer[a][l].state = CS_O) then
      error "data-buffer grant while the eviction buffer has lost the line";
    end;
    undefine reply;
    reply.op := DATI_WRITE;
    reply.src := a;
    reply.line := l;
    reply.htid := m.htid;
    reply.fresh := evict_buffer[a][l].fresh;
    Send(CH_ACK, a, reply);
    undefine evict_buffer[a][l];
    evict_buffer[a][l].state := CS_I;
    undefine request[a][l];
  case RSPO_COMP:
    if Idle(a, l) then
      error "completion without a request";
    end;
    switch request[a][l].op
    case REQ_EVICT:
      undefine evict_buffer[a][l];
      evict_buffer[a][l].state := CS_I;
      undefine request[a][l];
    case REQ_RD_UNIQUE:
      if request[a][l].has_comp then
        error "second completion";
      end;
      if request[a][l].has_data then
        Install(a, l, CS_M, request[a][l].data_fresh);
        Finish(a, l, m.htid);
      else
        request[a][l].has_comp := true;
      end;
    else
      error "completion for a shared read or WriteBack";
    end;
  case DAT_OUT:
    if stash_wait[a][l] then
      -- Stash beats, state M after a take, I after a cancel
      stash_wait[a][l] := false;
      if m.state = ST_M then
        if !m.fresh then
          error "stash installs old data";
        end;
        Install(a, l, CS_M, true);
      end;
      switch tracker[m.htid.tracker].stash
      case SP_INSTALLED:
        tracker[m.htid.tracker].stash := SP_ACKED;
      case SP_CANCELLED:
        tracker[m.htid.tracker].stash := SP_CANCEL_ACKED;
      else
        error "stash beats without a take";
      end;
    elsif Idle(a, l) then
      error "data without a request";
    elsif request[a][l].op = REQ_RD_SHARED then
      if m.state = ST_E & !isundefined(m.src) then
        error "forwarded exclusive data for a shared read";
      end;
      if m.state = ST_E then
        Install(a, l, CS_E, m.fresh);
      else
        Install(a, l, CS_S, m.fresh);
      end;
      Finish(a, l, m.htid);
    elsif request[a][l].op = REQ_RD_UNIQUE then
      if isundefined(m.src) then
        Install(a, l, CS_E, m.fresh);
        Finish(a, l, m.htid);
      elsif request[a][l].has_comp then
        Install(a, l, CS_M, m.fresh);
        Finish(a, l, m.htid);
      else
        request[a][l].has_data := true;
        request[a][l].data_fresh := m.fresh;
      end;
    else
      error "data for a WriteBack or Evict";
    end;
  case SNP_STASH:
    error "stash offer taken as a snoop";
  else
    error "unexpected flit at a CA";
  end;
end;

ruleset b: Agent; k: Line do
  rule "CA takes snoop"
    !isundefined(net[CH_SNP][b][k].op)
  ==>
  begin
    AgentTakes(CH_SNP, b, k);
  end;

  rule "CA takes response"
    !isundefined(net[CH_RSP_OUT][b][k].op)
  ==>
  begin
    AgentTakes(CH_RSP_OUT, b, k);
  end;

  rule "CA takes data"
    !isundefined(net[CH_DAT_OUT][b][k].op)
  ==>
  begin
    AgentTakes(CH_DAT_OUT, b, k);
    Settle();
  end;

  -- A CA may decline at any time and must decline with a request, an eviction or a stash of the line outstanding
  rule "target declines stash"
    !isundefined(net[CH_STASH][b][k].op)
  ==>
  var m: Message;
  begin
    if stash_wait[b][k] & !TRANSIENT_DECLINES then
      error "stash offer reaches a CA in the stash transient state";
    end;
    m := net[CH_STASH][b][k];
    Consume(CH_STASH, b, k);
    SendFromAgent(CH_STASH_RSP, RSPI_STASH_DECLINE, b, k, m.htid);
  end;

  rule "target takes stash"
    !isundefined(net[CH_STASH][b][k].op) & Idle(b, k) & Holding(b, k) = CS_I
    & !(stash_wait[b][k] & TRANSIENT_DECLINES)
  ==>
  var m: Message;
  begin
    if stash_wait[b][k] then
      error "stash offer reaches a CA in the stash transient state";
    end;
    m := net[CH_STASH][b][k];
    Consume(CH_STASH, b, k);
    stash_wait[b][k] := true;
    SendFromAgent(CH_STASH_RSP, RSPI_STASH_TAKE, b, k, m.htid);
  end;
end;

-- Home takes a request

ruleset b: Agent; k: Line do
  rule "home takes request"
    !isundefined(net[CH_REQ][b][k].op)
  ==>
  var m: Message;
      x: Transaction;
  begin
    m := net[CH_REQ][b][k];
    Consume(CH_REQ, b, k);
    x := NewTracker(k);
    x.io := false;
    x.agent := b;
    x.op := m.op;
    Admit(x);
    Settle();
  end;
end;

-- Home looks up a request woken while it could not proceed
ruleset t: Tracker do
  rule "home looks up after a replay"
    tracker[t].busy & tracker[t].phase = PH_LOOKUP & LookupCanRun(t)
  ==>
  begin
    Lookup(t);
    Settle();
  end;
end;

-- Home takes a snoop answer

ruleset b: Agent; k: Line do
  rule "home takes snoop answer"
    !isundefined(net[CH_RSP_IN][b][k].op)
  ==>
  var m: Message;
      x: Transaction;
      seen: Expect;
      t: Tracker;
  begin
    m := net[CH_RSP_IN][b][k];
    Consume(CH_RSP_IN, b, k);
    if m.htid.victim then
      x := victim;
    else
      x := tracker[m.htid.tracker];
    end;
    if !x.busy | x.line != m.line then
      error "answer for an idle transaction or another line";
    end;
    seen := x.expect[m.src];
    switch m.op
    case RSPI_SNP_ACK:
      if !(seen = EXP_ACK | seen = EXP_ACK_OR_DATA) then
        error "unexpected snoop acknowledgment";
      end;
    case RSPI_SNP_FWD:
      if seen != EXP_FWD then
        error "unexpected forwarding answer";
      end;
    case RSPI_SNP_DATA:
      if !(seen = EXP_ACK_OR_DATA | seen = EXP_DATA) then
        error "unexpected snoop data";
      end;
    end;

    if m.htid.victim then
      -- Keep dirty victim data from the listed owner
      if m.op = RSPI_SNP_DATA & m.dirty & !isundefined(x.owner) then
        if x.owner = m.src then
          memory_fresh[m.line] := m.fresh;
        end;
      end;
      victim.expect[m.src] := EXP_NONE;
      Advance(m.htid);
    else
      t := m.htid.tracker;
      tracker[t].expect[m.src] := EXP_NONE;
      if x.io then
        -- A partial write merges over the owner's line
        if seen = EXP_DATA then
          tracker[t].base_fresh := m.fresh;
          tracker[t].merged := true;
        end;
        WriteAnswered(t);
      else
        Advance(m.htid);
      end;
    end;
    Settle();
  end;

  rule "home takes CompAck or write data"
    !isundefined(net[CH_ACK][b][k].op)
  ==>
  var m: Message;
      t: Tracker;
  begin
    m := net[CH_ACK][b][k];
    Consume(CH_ACK, b, k);
    t := m.htid.tracker;
    if !tracker[t].busy | tracker[t].line != m.line then
      error "acknowledgment for an idle tracker or another line";
    end;
    if tracker[t].io then
      error "CompAck or write data for a write";
    elsif m.op = RSPI_COMP_ACK then
      if !tracker[t].ack_due | tracker[t].final != FIN_NONE then
        error "unexpected CompAck";
      end;
      tracker[t].ack_due := false;
      Advance(m.htid);
    else
      if !tracker[t].data_due then
        error "unexpected write data";
      end;
      memory_fresh[m.line] := m.fresh;
      tracker[t].data_due := false;
      Advance(m.htid);
    end;
    Settle();
  end;

  rule "home takes stash answer"
    !isundefined(net[CH_STASH_RSP][b][k].op)
  ==>
  var m: Message;
      t: Tracker;
  begin
    m := net[CH_STASH_RSP][b][k];
    Consume(CH_STASH_RSP, b, k);
    t := m.htid.tracker;
    if !tracker[t].busy | !tracker[t].io | tracker[t].line != m.line | tracker[t].target != m.src then
      error "stash answer for another write";
    end;
    switch m.op
    case RSPI_STASH_TAKE, RSPI_STASH_DECLINE:
      if tracker[t].stash != SP_OFFERED then
        error "stash answer without an offer";
      end;
      if m.op = RSPI_STASH_TAKE then
        tracker[t].stash := SP_TAKEN;
      else
        tracker[t].stash := SP_NONE;
      end;
    else
      error "unexpected stash answer";
    end;
    Settle();
  end;

  rule "home takes stash take, install finds a row error"
    ERRORS & !isundefined(net[CH_STASH_RSP][b][k].op)
    & net[CH_STASH_RSP][b][k].op = RSPI_STASH_TAKE
  ==>
  var m: Message;
      t: Tracker;
  begin
    m := net[CH_STASH_RSP][b][k];
    Consume(CH_STASH_RSP, b, k);
    t := m.htid.tracker;
    if !tracker[t].busy | !tracker[t].io | tracker[t].stash != SP_OFFERED then
      error "stash answer without an offer";
    end;
    SendStashBeats(t, ST_I);
    tracker[t].stash := SP_CANCELLED;
    Settle();
  end;
end;

ruleset t: Tracker do
  rule "memory returns the fill of a partial write"
    tracker[t].busy & tracker[t].io & tracker[t].fill_due
  ==>
  begin
    tracker[t].fill_due := false;
    tracker[t].merged := true;
    if tracker[t].order_acked then
      tracker[t].buffer_fresh := tracker[t].base_fresh;
    end;
    Settle();
  end;

  -- Memory writes of a line follow chain order, so only the head writes
  rule "memory write response"
    tracker[t].busy & tracker[t].io & !tracker[t].memory_written & tracker[t].order_acked
    & tracker[t].merged & IsHead(t)
    & (tracker[t].stash = SP_NONE | tracker[t].stash = SP_CANCELLED
       | tracker[t].stash = SP_CANCEL_ACKED)
  ==>
  begin
    memory_fresh[tracker[t].line] := tracker[t].buffer_fresh;
    tracker[t].memory_written := true;
    Settle();
  end;
end;

-- Properties

function SingleWriter(l: Line): boolean;
var unique: AgentCount;
    shared: AgentCount;
    held: CacheState;
begin
  unique := 0;
  shared := 0;
  for a: Agent do
    held := LiveHolding(a, l);
    if held = CS_M | held = CS_E then
      unique := unique + 1;
    elsif held != CS_I then
      shared := shared + 1;
    end;
  end;
  return unique = 0 | (unique = 1 & shared = 0);
end;

function Tracked(l: Line; a: Agent): boolean;
begin
  if victim.busy then
    if victim.line = l & victim.expect[a] != EXP_NONE then
      return true;
    end;
  end;
  return exists t: Tracker do
    tracker[t].busy & tracker[t].line = l & tracker[t].expect[a] != EXP_NONE
  end;
end;

invariant "single writer or multiple readers"
  forall l: Line do SingleWriter(l) end;

invariant "every copy holds the newest write"
  forall l: Line do forall a: Agent do
    (cache[a][l].state != CS_I -> cache[a][l].fresh)
    & ((cache[a][l].state = CS_I & LiveHolding(a, l) != CS_I)
       -> evict_buffer[a][l].fresh)
  end end;

invariant "filter lists every holder"
  forall l: Line do forall a: Agent do
    LiveHolding(a, l) != CS_I -> (Listed(l, a) | Tracked(l, a))
  end end;

invariant "memory holds the newest write when no CA owns the line"
  forall l: Line do
    (chain[l].count = 0 & !(exists a: Agent do
       LiveHolding(a, l) = CS_M | LiveHolding(a, l) = CS_O end))
    -> memory_fresh[l]
  end;

-- Coverage of each stash case, so a run whose cuts hide one fails

cover "stash installed, beats on their way"
  exists t: Tracker do tracker[t].busy & tracker[t].io & tracker[t].stash = SP_INSTALLED end;

cover "stash declined while the target's WriteBack is outstanding"
  !SEND_WRITE_BACK
  | exists t: Tracker do tracker[t].busy & tracker[t].io & tracker[t].stash = SP_OFFERED
      & !Idle(tracker[t].target, tracker[t].line)
      & request[tracker[t].target][tracker[t].line].op = REQ_WRITE_BACK
    end;

cover "install cancelled on a busy way"
  !(WAY_COUNT < LINE_COUNT)
  | exists t: Tracker do tracker[t].busy & tracker[t].io & tracker[t].stash = SP_CANCELLED
      & AllBusy(tracker[t].line)
    end;

cover "install evicts an idle way"
  exists t: Tracker do tracker[t].busy & tracker[t].io & tracker[t].stash = SP_INSTALLED & victim.busy end;

cover "read waits behind a taken stash"
  exists t: Tracker do exists u: Tracker do
    tracker[t].busy & tracker[u].busy & tracker[t].io & !tracker[u].io
    & tracker[t].line = tracker[u].line & tracker[t].stash = SP_INSTALLED
    & tracker[u].op = REQ_RD_SHARED
  end end;

cover "successor woken early after a decline"
  !SEND_PARTIAL
  | exists t: Tracker do exists u: Tracker do
      tracker[t].busy & tracker[u].busy & tracker[t].io & tracker[t].handed
      & tracker[t].line = tracker[u].line & tracker[u].early & tracker[u].phase = PH_RUN
      & !tracker[u].io
    end end;

cover "taken stash waits for an older write of its stream"
  WRITES_IN_FLIGHT = 1
  | stream_count = 2 & tracker[stream[1].tracker].stash = SP_ACKED;

cover "offer reaches a target whose earlier stash beats are on their way"
  WRITES_IN_FLIGHT = 1 | !SEND_PARTIAL
  | exists a: Agent do exists l: Line do
      stash_wait[a][l] & !isundefined(net[CH_STASH][a][l].op)
    end end;
