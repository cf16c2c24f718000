-- Salween-HN message protocol

const
  AGENT_COUNT: 3;
  LINE_COUNT: 2;
  TRACKER_COUNT: 2;
  CHAIN_DEPTH: 3;
  REQUESTS_PER_AGENT: 1;
  REQUESTS_IN_FLIGHT: 3;
  REQUESTS_ON_ONE_LINE: false;
  LINES_PER_AGENT: 2;
  RETRY_LIMIT: 1;
  POOL_VECTORS: 1;

  -- Upgrade handled as a read unique takes its data from home
  UPGRADE_DATA_FROM_HOME: true;

  -- An Evict buffer answers SNP_INV_HOME with dirty clear
  EVICT_BUFFER_CLEAN: true;

  -- Run configuration, set by the run script
  ERRORS: false;
  VICTIMS: false;
  SEND_RD_UNIQUE: true;
  SEND_UPGRADE: true;
  SEND_WRITE_BACK: true;
  SILENT_STORE: true;

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  ChainCount: 0..CHAIN_DEPTH;
  ChainIndex: 0..CHAIN_DEPTH - 1;
  TrackerCount: 0..TRACKER_COUNT;
  RetryCount: 0..RETRY_LIMIT;
  AgentCount: 0..AGENT_COUNT;

  Opcode: enum {
    REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT,
    SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_INV, SNP_INV_HOME,
    RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA, RSPI_COMP_ACK,
    DATI_WRITE,
    RSPO_COMP, RSPO_COMP_STALE, RSPO_DBUF_GRANT, RSPO_RETRY, RSPO_CREDIT_GRANT,
    DAT_OUT
  };
  Granted: enum {ST_I, ST_S, ST_E, ST_M};
  CacheState: enum {CS_I, CS_S, CS_E, CS_O, CS_M};
  Mode: enum {MODE_PTR, MODE_MAP, MODE_BCAST};
  Expect: enum {EXP_NONE, EXP_ACK, EXP_FWD, EXP_ACK_OR_DATA};
  Final: enum {FIN_NONE, FIN_COMP_E, FIN_COMP_M, FIN_DATA_E, FIN_DATA_M};
  Phase: enum {PH_WAIT, PH_LOOKUP, PH_RUN};
  Channel: enum {CH_REQ, CH_SNP, CH_RSP_IN, CH_ACK, CH_RSP_OUT, CH_DAT_OUT};

  Htid: record
    victim: boolean;
    tracker: Tracker;
  end;

  -- Flit on any channel, src undefined when sent by home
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
    allow_retry: boolean;
  end;

  Copy: record
    state: CacheState;
    fresh: boolean;
  end;

  Request: record
    op: Opcode;
    retried: boolean;
    home_done: boolean;
    has_data: boolean;
    data_fresh: boolean;
    has_comp: boolean;
  end;

  Entry: record
    valid: boolean;
    mode: Mode;
    holder: array [Agent] of boolean;
    owner: Agent;
  end;

  Transaction: record
    busy: boolean;
    agent: Agent;
    line: Line;
    op: Opcode;
    phase: Phase;
    swept: boolean;
    sweep: boolean;
    owner: Agent;
    expect: array [Agent] of Expect;
    final: Final;
    ack_due: boolean;
    data_due: boolean;
    buffer_fresh: boolean;
  end;

  Chain: record
    count: ChainCount;
    item: array [ChainIndex] of Htid;
  end;

var
  net: array [Channel] of array [Agent] of array [Line] of Message;
  grants_in_flight: array [Agent] of RetryCount;
  grants_banked: array [Agent] of RetryCount;
  cache: array [Agent] of array [Line] of Copy;
  evict_buffer: array [Agent] of array [Line] of Copy;
  request: array [Agent] of array [Line] of Request;
  memory_fresh: array [Line] of boolean;
  woken: Tracker;
  entry: array [Line] of Entry;
  pool_line: Line;
  poisoned: boolean;
  tracker: array [Tracker] of Transaction;
  victim: Transaction;
  chain: array [Line] of Chain;
  retry_pending: array [Agent] of RetryCount;
  retry_fifo: array [0..AGENT_COUNT - 1] of Agent;
  retry_fifo_count: AgentCount;
  reserved: array [Agent] of RetryCount;

-- Network

-- One flit per channel, agent and line is all the protocol can have in flight
procedure Send(m: Message);
var c: Channel;
    a: Agent;
begin
  switch m.op
  case REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT:
    c := CH_REQ;
    a := m.src;
  case SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_INV, SNP_INV_HOME:
    c := CH_SNP;
    a := m.dst;
  case RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA:
    c := CH_RSP_IN;
    a := m.src;
  case RSPI_COMP_ACK, DATI_WRITE:
    c := CH_ACK;
    a := m.src;
  case RSPO_COMP, RSPO_COMP_STALE, RSPO_DBUF_GRANT, RSPO_RETRY:
    c := CH_RSP_OUT;
    a := m.dst;
  case DAT_OUT:
    c := CH_DAT_OUT;
    a := m.dst;
  else
    error "flit without a channel";
  end;
  assert isundefined(net[c][a][m.line].op) "second flit in flight on one channel, agent and line";
  net[c][a][m.line] := m;
end;

procedure Consume(c: Channel; a: Agent; l: Line);
begin
  undefine net[c][a][l];
end;

procedure SendHome(op: Opcode; dst: Agent; l: Line; h: Htid);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.dst := dst;
  m.line := l;
  m.htid := h;
  Send(m);
end;

procedure SendComp(op: Opcode; dst: Agent; l: Line; h: Htid; st: Granted);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.dst := dst;
  m.line := l;
  m.htid := h;
  m.state := st;
  Send(m);
end;

procedure SendRetry(op: Opcode; dst: Agent; l: Line);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.dst := dst;
  m.line := l;
  Send(m);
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
  Send(m);
end;

procedure SendDataOut(dst: Agent; l: Line; h: Htid; st: Granted; fresh: boolean);
var m: Message;
begin
  undefine m;
  m.op := DAT_OUT;
  m.dst := dst;
  m.line := l;
  m.htid := h;
  m.state := st;
  m.fresh := fresh;
  Send(m);
end;

procedure SendResponse(op: Opcode; src: Agent; l: Line; h: Htid);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.src := src;
  m.line := l;
  m.htid := h;
  Send(m);
end;

procedure SendRequest(op: Opcode; src: Agent; l: Line; retry_ok: boolean);
var m: Message;
begin
  undefine m;
  m.op := op;
  m.src := src;
  m.line := l;
  m.allow_retry := retry_ok;
  Send(m);
end;

-- Filter helpers

-- Pointer and full-map modes keep their holders as a set, because the pointer order changes nothing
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
  return entry[l].mode != MODE_BCAST & entry[l].holder[a];
end;

function MayHold(l: Line; a: Agent): boolean;
begin
  return entry[l].valid & (entry[l].mode = MODE_BCAST | Listed(l, a));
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

function HolderCount(l: Line): AgentCount;
var count: AgentCount;
begin
  count := 0;
  for a: Agent do
    if entry[l].holder[a] then
      count := count + 1;
    end;
  end;
  return count;
end;

procedure ReleaseVector(l: Line);
begin
  if entry[l].valid & entry[l].mode = MODE_MAP then
    undefine pool_line;
  end;
end;

procedure Invalidate(l: Line);
begin
  ReleaseVector(l);
  undefine entry[l];
  entry[l].valid := false;
end;

procedure MakeSoleOwner(l: Line; a: Agent);
begin
  ReleaseVector(l);
  undefine entry[l];
  entry[l].valid := true;
  entry[l].mode := MODE_PTR;
  for b: Agent do
    entry[l].holder[b] := b = a;
  end;
  entry[l].owner := a;
end;

procedure AddHolder(l: Line; a: Agent);
begin
  assert entry[l].valid "holder added to an invalid entry";
  switch entry[l].mode
  case MODE_PTR:
    -- Take the vector at a third holder, or broadcast when the pool is empty
    if entry[l].holder[a] | HolderCount(l) < 2 then
      entry[l].holder[a] := true;
    elsif POOL_VECTORS > 0 & isundefined(pool_line) then
      pool_line := l;
      entry[l].holder[a] := true;
      entry[l].mode := MODE_MAP;
    else
      entry[l].mode := MODE_BCAST;
      undefine entry[l].holder;
    end;
  case MODE_MAP:
    entry[l].holder[a] := true;
  else
  end;
end;

procedure RemoveHolder(l: Line; a: Agent);
begin
  if !entry[l].valid then
    return;
  end;
  if IsOwner(l, a) then
    undefine entry[l].owner;
  end;
  switch entry[l].mode
  case MODE_PTR:
    entry[l].holder[a] := false;
    if HolderCount(l) = 0 & isundefined(entry[l].owner) then
      Invalidate(l);
    end;
  case MODE_MAP:
    entry[l].holder[a] := false;

    -- Fold back into pointers at two holders
    if HolderCount(l) <= 2 then
      ReleaseVector(l);
      entry[l].mode := MODE_PTR;
    end;
  else
  end;
end;

-- Home transactions

function Victim(): Htid;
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

function HeldBy(a: Agent): TrackerCount;
var count: TrackerCount;
begin
  count := 0;
  for t: Tracker do
    if tracker[t].busy then
      if tracker[t].agent = a then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function FreeCount(): TrackerCount;
var count: 0..TRACKER_COUNT * 2;
begin
  count := 0;
  for t: Tracker do
    if !tracker[t].busy then
      count := count + 1;
    end;
  end;
  for a: Agent do
    count := count - reserved[a];
  end;
  return count;
end;

function OwedToOthers(x: Agent): AgentCount;
var count: AgentCount;
begin
  count := 0;
  for a: Agent do
    if a != x & HeldBy(a) + reserved[a] = 0 then
      count := count + 1;
    end;
  end;
  return count;
end;

-- The per-agent reserve needs a tracker per agent, so the small model leaves it out
function CanTake(a: Agent): boolean;
begin
  if TRACKER_COUNT > AGENT_COUNT then
    return FreeCount() >= 1 + OwedToOthers(a);
  end;
  return FreeCount() >= 1;
end;

procedure ChainPush(l: Line; h: Htid);
begin
  chain[l].item[chain[l].count] := h;
  chain[l].count := chain[l].count + 1;
end;

procedure ChainPushFront(l: Line; h: Htid);
begin
  for i := CHAIN_DEPTH - 1 to 1 by -1 do
    if i <= chain[l].count then
      chain[l].item[i] := chain[l].item[i - 1];
    end;
  end;
  chain[l].item[0] := h;
  chain[l].count := chain[l].count + 1;
end;

-- Drop the chain head and start the next lookup
procedure ChainPop(l: Line);
var next: Htid;
begin
  for i := 0 to CHAIN_DEPTH - 2 do
    if i + 1 < chain[l].count then
      chain[l].item[i] := chain[l].item[i + 1];
    end;
  end;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].item[chain[l].count];
  if chain[l].count > 0 then
    next := chain[l].item[0];
    assert !next.victim "victim queued behind another transaction";
    tracker[next.tracker].phase := PH_LOOKUP;
    woken := next.tracker;
  end;
end;

procedure ClearTransaction(var x: Transaction);
begin
  undefine x;
  x.busy := false;
end;

-- Send the last grant, or end the transaction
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
  if !NothingExpected(x) then
    return;
  end;

  -- Grant after every acknowledgment
  switch x.final
  case FIN_COMP_E:
    SendComp(RSPO_COMP, x.agent, l, h, ST_E);
    tracker[h.tracker].final := FIN_NONE;
  case FIN_COMP_M:
    SendComp(RSPO_COMP, x.agent, l, h, ST_M);
    tracker[h.tracker].final := FIN_NONE;
  case FIN_DATA_E:
    SendDataOut(x.agent, l, h, ST_E, memory_fresh[l]);
    tracker[h.tracker].final := FIN_NONE;
  case FIN_DATA_M:
    SendDataOut(x.agent, l, h, ST_M, x.buffer_fresh);
    tracker[h.tracker].final := FIN_NONE;
  else
  end;

  if x.ack_due | x.data_due then
    return;
  end;

  -- Free the entry
  if h.victim then
    ClearTransaction(victim);
  else
    ClearTransaction(tracker[h.tracker]);
  end;
  ChainPop(l);
end;

-- Snoop every other agent that may hold the line
procedure SnoopOthers(t: Tracker; l: Line; r: Agent; skip_owner: boolean);
begin
  for a: Agent do
    if a != r & MayHold(l, a) & !(skip_owner & IsOwner(l, a)) then
      SendSnoop(SNP_INV, a, l, TrackerHtid(t), r);
      tracker[t].expect[a] := EXP_ACK;
    end;
  end;
end;

procedure LookupUnique(t: Tracker; l: Line; r: Agent; from_upgrade: boolean);
var owner: Agent;
begin
  SnoopOthers(t, l, r, true);
  if HasOwner(l) then
    owner := entry[l].owner;
    assert owner != r "unique request from the owner";

    -- Owner data comes home so the upgrade sees one data flit
    if from_upgrade & UPGRADE_DATA_FROM_HOME then
      SendSnoop(SNP_INV_HOME, owner, l, TrackerHtid(t), r);
      tracker[t].expect[owner] := EXP_ACK_OR_DATA;
      tracker[t].final := FIN_DATA_M;
    else
      SendSnoop(SNP_FWD_UNIQUE, owner, l, TrackerHtid(t), r);
      tracker[t].expect[owner] := EXP_FWD;
      tracker[t].final := FIN_COMP_M;
    end;
  else
    tracker[t].final := FIN_DATA_E;
  end;
  MakeSoleOwner(l, r);
  tracker[t].ack_due := true;
end;

procedure Lookup(t: Tracker);
var l: Line;
    r: Agent;
    h: Htid;
begin
  l := tracker[t].line;
  r := tracker[t].agent;
  h := TrackerHtid(t);
  tracker[t].phase := PH_RUN;
  switch tracker[t].op
  case REQ_RD_SHARED:
    if HasOwner(l) then
      assert entry[l].owner != r "shared read from the owner";
      SendSnoop(SNP_FWD_SHARED, entry[l].owner, l, h, r);
      tracker[t].expect[entry[l].owner] := EXP_FWD;
      AddHolder(l, r);
    elsif entry[l].valid then
      SendDataOut(r, l, h, ST_S, memory_fresh[l]);
      AddHolder(l, r);
    else
      SendDataOut(r, l, h, ST_E, memory_fresh[l]);
      MakeSoleOwner(l, r);
    end;
    tracker[t].ack_due := true;
  case REQ_RD_UNIQUE:
    LookupUnique(t, l, r, false);
  case REQ_UPGRADE:
    if Listed(l, r) then
      if HasOwner(l) then
        tracker[t].final := FIN_COMP_M;
      else
        tracker[t].final := FIN_COMP_E;
      end;
      SnoopOthers(t, l, r, false);
      MakeSoleOwner(l, r);
      tracker[t].ack_due := true;
    else
      LookupUnique(t, l, r, true);
    end;
  case REQ_WRITE_BACK:
    if IsOwner(l, r) then
      SendHome(RSPO_DBUF_GRANT, r, l, h);
      RemoveHolder(l, r);
      tracker[t].data_due := true;
    else
      SendHome(RSPO_COMP_STALE, r, l, h);
    end;
    request[r][l].home_done := true;
  case REQ_EVICT:
    SendComp(RSPO_COMP, r, l, h, ST_I);
    RemoveHolder(l, r);
    request[r][l].home_done := true;
  else
    error "unknown request";
  end;
  Advance(h);
end;

-- Victim entry for an idle line, or a sweep ahead of a lookup
procedure StartVictim(l: Line; broadcast: boolean; sweep: boolean);
begin
  undefine victim;
  victim.busy := true;
  victim.line := l;
  victim.sweep := sweep;
  victim.final := FIN_NONE;
  victim.ack_due := false;
  victim.data_due := false;
  if HasOwner(l) then
    victim.owner := entry[l].owner;
  end;
  for a: Agent do
    victim.expect[a] := EXP_NONE;
    if broadcast | IsOwner(l, a) then
      SendSnoop(SNP_INV_HOME, a, l, Victim(), a);
      victim.expect[a] := EXP_ACK_OR_DATA;
    elsif MayHold(l, a) then
      SendSnoop(SNP_INV, a, l, Victim(), a);
      victim.expect[a] := EXP_ACK;
    end;
  end;
  Invalidate(l);
end;

function SweepBlocked(t: Tracker): boolean;
begin
  return poisoned & !entry[tracker[t].line].valid & !tracker[t].swept & victim.busy;
end;

-- Look up, or sweep the line first when its way may be the poisoned one
procedure Step(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  if poisoned & !entry[l].valid & !tracker[t].swept then
    StartVictim(l, true, true);
    ChainPushFront(l, Victim());
    tracker[t].phase := PH_WAIT;
    tracker[t].swept := true;
  else
    Lookup(t);
  end;
end;

-- Run woken lookups at once, because nothing else can touch their line first
procedure RunWoken();
var t: Tracker;
begin
  while !isundefined(woken) do
    t := woken;
    undefine woken;
    if !SweepBlocked(t) then
      Step(t);
    end;
  end;
end;

function NewTracker(a: Agent; l: Line; op: Opcode): Transaction;
var x: Transaction;
begin
  undefine x;
  x.busy := true;
  x.agent := a;
  x.line := l;
  x.op := op;
  x.swept := false;
  x.final := FIN_NONE;
  x.ack_due := false;
  x.data_due := false;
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

procedure QueueRetry(a: Agent);
begin
  if retry_pending[a] = 0 then
    retry_fifo[retry_fifo_count] := a;
    retry_fifo_count := retry_fifo_count + 1;
  end;
  retry_pending[a] := retry_pending[a] + 1;
end;

-- Agent side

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

function IsRead(op: Opcode): boolean;
begin
  return op = REQ_RD_SHARED | op = REQ_RD_UNIQUE | op = REQ_UPGRADE;
end;

function IsUnique(op: Opcode): boolean;
begin
  return op = REQ_RD_UNIQUE | op = REQ_UPGRADE;
end;

-- Data is a flag that says whether it equals the latest write, so a store makes every other copy stale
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
      if tracker[t].line = l & !isundefined(tracker[t].buffer_fresh) then
        tracker[t].buffer_fresh := false;
      end;
    end;
  end;
  Install(a, l, CS_M, true);
end;

-- Store at once on a unique grant, which keeps unwritten M copies out of the state space
procedure Finish(a: Agent; l: Line; h: Htid);
begin
  if IsUnique(request[a][l].op) then
    if !cache[a][l].fresh then
      error "unique grant with stale data";
    end;
    Store(a, l);
  end;
  SendResponse(RSPI_COMP_ACK, a, l, h);
  undefine request[a][l];
end;

procedure ClearRequest(a: Agent; l: Line);
begin
  undefine request[a][l];
end;

procedure Issue(a: Agent; l: Line; op: Opcode);
begin
  undefine request[a][l];
  request[a][l].op := op;
  request[a][l].retried := false;
  request[a][l].home_done := false;
  request[a][l].has_data := false;
  request[a][l].has_comp := false;
  SendRequest(op, a, l, true);
end;

function Idle(a: Agent; l: Line): boolean;
begin
  return isundefined(request[a][l].op);
end;

function MayIssue(a: Agent; l: Line): boolean;
var own: 0..LINE_COUNT;
    total: 0..AGENT_COUNT * LINE_COUNT;
    other_line: boolean;
begin
  own := 0;
  total := 0;
  other_line := false;
  for b: Agent do
    for k: Line do
      if !Idle(b, k) then
        total := total + 1;
        if b = a then
          own := own + 1;
        end;
        if k != l then
          other_line := true;
        end;
      end;
    end;
  end;
  return own < REQUESTS_PER_AGENT & total < REQUESTS_IN_FLIGHT
         & (REQUESTS_ON_ONE_LINE -> !other_line);
end;

-- A read may bring in a line only while the agent holds fewer than its limit
function MayFill(a: Agent; l: Line): boolean;
var held: 0..LINE_COUNT;
begin
  held := 0;
  for k: Line do
    if k != l & (cache[a][k].state != CS_I | evict_buffer[a][k].state != CS_I) then
      held := held + 1;
    end;
  end;
  return held < LINES_PER_AGENT;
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
    end;
    retry_pending[a] := 0;
    grants_in_flight[a] := 0;
    grants_banked[a] := 0;
    reserved[a] := 0;
  end;
  for l: Line do
    memory_fresh[l] := true;
    undefine entry[l];
    entry[l].valid := false;
    undefine chain[l];
    chain[l].count := 0;
  end;
  undefine pool_line;
  undefine woken;
  poisoned := false;
  for t: Tracker do
    ClearTransaction(tracker[t]);
  end;
  ClearTransaction(victim);
  undefine retry_fifo;
  retry_fifo_count := 0;
end;

-- Agent requests and stores

ruleset a: Agent; l: Line do
  rule "agent sends RdShared"
    MayIssue(a, l) & MayFill(a, l) & Idle(a, l) & cache[a][l].state = CS_I
  ==>
  begin
    Issue(a, l, REQ_RD_SHARED);
  end;

  rule "agent sends RdUnique"
    SEND_RD_UNIQUE & MayIssue(a, l) & MayFill(a, l) & Idle(a, l) & cache[a][l].state = CS_I
  ==>
  begin
    Issue(a, l, REQ_RD_UNIQUE);
  end;

  rule "agent sends Upgrade"
    SEND_UPGRADE & MayIssue(a, l) & Idle(a, l) & (cache[a][l].state = CS_S | cache[a][l].state = CS_O)
  ==>
  begin
    Issue(a, l, REQ_UPGRADE);
  end;

  -- A store in M changes nothing once every other copy is stale
  rule "agent stores"
    SILENT_STORE & Idle(a, l) & cache[a][l].state = CS_E
  ==>
  begin
    Store(a, l);
  end;

  rule "agent sends Evict"
    MayIssue(a, l) & Idle(a, l) & (cache[a][l].state = CS_S | cache[a][l].state = CS_E)
  ==>
  begin
    evict_buffer[a][l] := cache[a][l];
    undefine cache[a][l];
    cache[a][l].state := CS_I;
    Issue(a, l, REQ_EVICT);
  end;

  rule "agent sends WriteBack"
    SEND_WRITE_BACK & MayIssue(a, l) & Idle(a, l) & (cache[a][l].state = CS_M | cache[a][l].state = CS_O)
  ==>
  begin
    evict_buffer[a][l] := cache[a][l];
    undefine cache[a][l];
    cache[a][l].state := CS_I;
    Issue(a, l, REQ_WRITE_BACK);
  end;
end;

-- Agent takes a flit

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
  switch m.op
  case SNP_INV:
    SetHolding(a, l, CS_I);
    SendResponse(RSPI_SNP_ACK, a, l, m.htid);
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
                     & !(EVICT_BUFFER_CLEAN & cache[a][l].state = CS_I & request[a][l].op = REQ_EVICT);
      Send(reply);
    else
      SendResponse(RSPI_SNP_ACK, a, l, m.htid);
    end;
    SetHolding(a, l, CS_I);
  case SNP_FWD_SHARED:
    if !(held = CS_M | held = CS_O | held = CS_E) then
      error "forwarding snoop to an agent that cannot forward";
    end;
    undefine reply;
    reply.op := DAT_OUT;
    reply.src := a;
    reply.dst := m.fwd_agent;
    reply.line := l;
    reply.htid := m.htid;
    reply.state := ST_S;
    reply.fresh := HoldingFresh(a, l);
    Send(reply);
    SetHolding(a, l, CS_O);
    SendResponse(RSPI_SNP_FWD, a, l, m.htid);
  case SNP_FWD_UNIQUE:
    if !(held = CS_M | held = CS_O | held = CS_E) then
      error "forwarding snoop to an agent that cannot forward";
    end;
    undefine reply;
    reply.op := DAT_OUT;
    reply.src := a;
    reply.dst := m.fwd_agent;
    reply.line := l;
    reply.htid := m.htid;
    reply.state := ST_M;
    reply.fresh := HoldingFresh(a, l);
    Send(reply);
    SetHolding(a, l, CS_I);
    SendResponse(RSPI_SNP_FWD, a, l, m.htid);
  case RSPO_RETRY:
    if Idle(a, l) then
      error "retry without a request";
    end;
    if request[a][l].retried then
      error "second retry of one request";
    end;

    -- Resend at once on a banked grant
    if grants_banked[a] > 0 then
      grants_banked[a] := grants_banked[a] - 1;
      SendRequest(request[a][l].op, a, l, false);
    else
      request[a][l].retried := true;
    end;
  case RSPO_COMP_STALE:
    if Idle(a, l) then
      error "stale completion without a request";
    end;
    if request[a][l].op != REQ_WRITE_BACK then
      error "stale completion for a request other than WriteBack";
    end;
    if evict_buffer[a][l].state != CS_I then
      error "stale completion while the eviction buffer holds the line";
    end;
    ClearRequest(a, l);
  case RSPO_DBUF_GRANT:
    if Idle(a, l) then
      error "data-buffer grant without a request";
    end;
    if request[a][l].op != REQ_WRITE_BACK then
      error "data-buffer grant for a request other than WriteBack";
    end;
    if !(evict_buffer[a][l].state = CS_M | evict_buffer[a][l].state = CS_O) then
      error "data-buffer grant while the eviction buffer has lost the line";
    end;
    undefine reply;
    reply.op := DATI_WRITE;
    reply.src := a;
    reply.line := l;
    reply.htid := m.htid;
    reply.dirty := true;
    reply.fresh := evict_buffer[a][l].fresh;
    Send(reply);
    undefine evict_buffer[a][l];
    evict_buffer[a][l].state := CS_I;
    ClearRequest(a, l);
  case RSPO_COMP:
    if Idle(a, l) then
      error "completion without a request";
    end;
    switch request[a][l].op
    case REQ_EVICT:
      undefine evict_buffer[a][l];
      evict_buffer[a][l].state := CS_I;
      ClearRequest(a, l);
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
    case REQ_UPGRADE:
      if request[a][l].has_comp then
        error "second completion";
      end;
      if request[a][l].has_data then
        Install(a, l, CS_M, request[a][l].data_fresh);
        Finish(a, l, m.htid);
      elsif UPGRADE_DATA_FROM_HOME then
        -- Completion without data needs the copy still held
        if !(cache[a][l].state = CS_S | cache[a][l].state = CS_O) then
          error "upgrade completed without data after its copy was lost";
        end;
        if m.state = ST_M then
          cache[a][l].state := CS_M;
        else
          cache[a][l].state := CS_E;
        end;
        Finish(a, l, m.htid);
      elsif cache[a][l].state = CS_S | cache[a][l].state = CS_O then
        if m.state = ST_M then
          cache[a][l].state := CS_M;
        else
          cache[a][l].state := CS_E;
        end;
        Finish(a, l, m.htid);
      else
        request[a][l].has_comp := true;
      end;
    else
      error "completion for a shared read";
    end;
  case DAT_OUT:
    if Idle(a, l) then
      error "data without a request";
    end;
    if !IsRead(request[a][l].op) then
      error "data for a WriteBack or Evict";
    end;
    if request[a][l].has_data then
      error "second data flit";
    end;
    if request[a][l].op = REQ_RD_SHARED then
      switch m.state
      case ST_S:
        Install(a, l, CS_S, m.fresh);
      case ST_E:
        if !isundefined(m.src) then
          error "forwarded exclusive data for a shared read";
        end;
        Install(a, l, CS_E, m.fresh);
      else
        error "shared read granted a unique state";
      end;
      Finish(a, l, m.htid);
    elsif isundefined(m.src) then
      -- Data from home ends a unique request
      if !(m.state = ST_E | m.state = ST_M) then
        error "unique request granted a shared state";
      end;
      if request[a][l].has_comp then
        error "home data after a completion";
      end;
      if m.state = ST_M then
        Install(a, l, CS_M, m.fresh);
      else
        Install(a, l, CS_E, m.fresh);
      end;
      Finish(a, l, m.htid);
    else
      if m.state != ST_M then
        error "forwarded unique data not in M";
      end;
      if request[a][l].has_comp then
        Install(a, l, CS_M, m.fresh);
        Finish(a, l, m.htid);
      else
        request[a][l].has_data := true;
        request[a][l].data_fresh := m.fresh;
      end;
    end;
  else
    error "unexpected flit at an agent";
  end;
end;

ruleset b: Agent; k: Line do
  rule "agent takes snoop"
    !isundefined(net[CH_SNP][b][k].op)
  ==>
  begin
    AgentTakes(CH_SNP, b, k);
  end;

  rule "agent takes response"
    !isundefined(net[CH_RSP_OUT][b][k].op)
  ==>
  begin
    AgentTakes(CH_RSP_OUT, b, k);
  end;

  rule "agent takes data"
    !isundefined(net[CH_DAT_OUT][b][k].op)
  ==>
  begin
    AgentTakes(CH_DAT_OUT, b, k);
  end;
end;

-- Agent resends one retried request on a credit grant

ruleset a: Agent; l: Line do
  rule "agent takes credit grant"
    grants_in_flight[a] > 0 & !Idle(a, l) & request[a][l].retried
  ==>
  begin
    grants_in_flight[a] := grants_in_flight[a] - 1;
    request[a][l].retried := false;
    SendRequest(request[a][l].op, a, l, false);
  end;
end;

-- Keep a grant that overtook its retry
ruleset a: Agent do
  rule "agent banks credit grant"
    grants_in_flight[a] > 0
    & forall l: Line do Idle(a, l) | !request[a][l].retried end
  ==>
  begin
    grants_in_flight[a] := grants_in_flight[a] - 1;
    grants_banked[a] := grants_banked[a] + 1;
  end;
end;

-- Home takes a request

ruleset b: Agent; k: Line do
  rule "home takes request"
    !isundefined(net[CH_REQ][b][k].op)
  ==>
  var m: Message;
      admitted: boolean;
      placed: boolean;
  begin
    m := net[CH_REQ][b][k];
    Consume(CH_REQ, b, k);
    admitted := false;
    if m.allow_retry then
      if CanTake(m.src) then
        admitted := true;
      else
        SendRetry(RSPO_RETRY, m.src, m.line);
        QueueRetry(m.src);
      end;
    else
      if reserved[m.src] = 0 then
        error "request without retry and without a grant";
      end;
      reserved[m.src] := reserved[m.src] - 1;
      admitted := true;
    end;

    -- Admit into the first free tracker and chain on the line
    if admitted then
      placed := false;
      for t: Tracker do
        if !placed & !tracker[t].busy then
          tracker[t] := NewTracker(m.src, m.line, m.op);
          ChainPush(m.line, TrackerHtid(t));
          placed := true;
          if tracker[t].phase = PH_LOOKUP then
            woken := t;
          end;
        end;
      end;
      assert placed "admitted without a free tracker";
      RunWoken();
    end;
  end;
end;

-- Home grants a credit to the oldest retried agent

rule "home sends credit grant"
  retry_fifo_count > 0 & CanTake(retry_fifo[0])
==>
var a: Agent;
begin
  a := retry_fifo[0];
  for i := 0 to AGENT_COUNT - 2 do
    if i + 1 < retry_fifo_count then
      retry_fifo[i] := retry_fifo[i + 1];
    end;
  end;
  undefine retry_fifo[retry_fifo_count - 1];
  retry_fifo_count := retry_fifo_count - 1;
  reserved[a] := reserved[a] + 1;
  retry_pending[a] := retry_pending[a] - 1;
  if retry_pending[a] > 0 then
    retry_fifo[retry_fifo_count] := a;
    retry_fifo_count := retry_fifo_count + 1;
  end;
  grants_in_flight[a] := grants_in_flight[a] + 1;
end;

-- Home lookup, with the poisoned-way sweep ahead of a miss

ruleset t: Tracker do
  rule "home looks up after a replay"
    tracker[t].busy & tracker[t].phase = PH_LOOKUP & !SweepBlocked(t)
  ==>
  begin
    Step(t);
    RunWoken();
  end;
end;

-- Home takes a response or data

ruleset b: Agent; k: Line do
  rule "home takes response"
    !isundefined(net[CH_RSP_IN][b][k].op)
  ==>
  var m: Message;
      x: Transaction;
      seen: Expect;
  begin
    m := net[CH_RSP_IN][b][k];
    Consume(CH_RSP_IN, b, k);
    if m.htid.victim then
      x := victim;
    else
      x := tracker[m.htid.tracker];
    end;
    if !x.busy then
      error "response for an idle transaction";
    end;
    if x.line != m.line then
      error "response for another line";
    end;
    seen := x.expect[m.src];
    switch m.op
    case RSPI_SNP_ACK:
      if !(seen = EXP_ACK | seen = EXP_ACK_OR_DATA) then
        error "unexpected snoop acknowledgment";
      end;
    case RSPI_SNP_FWD:
      if seen != EXP_FWD then
        error "unexpected forwarding response";
      end;
    case RSPI_SNP_DATA:
      if seen != EXP_ACK_OR_DATA then
        error "unexpected snoop data";
      end;
    end;

    -- Keep dirty victim data from the listed owner, or from anyone in a sweep
    if m.op = RSPI_SNP_DATA then
      if m.htid.victim then
        if m.dirty & (x.sweep | (!isundefined(x.owner) & x.owner = m.src)) then
          memory_fresh[m.line] := m.fresh;
        end;
      else
        tracker[m.htid.tracker].buffer_fresh := m.fresh;
      end;
    end;
    if m.htid.victim then
      victim.expect[m.src] := EXP_NONE;
    else
      tracker[m.htid.tracker].expect[m.src] := EXP_NONE;
    end;
    Advance(m.htid);
    RunWoken();
  end;

  rule "home takes CompAck or write data"
    !isundefined(net[CH_ACK][b][k].op)
  ==>
  var m: Message;
      t: Tracker;
  begin
    m := net[CH_ACK][b][k];
    Consume(CH_ACK, b, k);
    if m.htid.victim then
      error "acknowledgment for a victim";
    end;
    t := m.htid.tracker;
    if !tracker[t].busy then
      error "acknowledgment for an idle tracker";
    end;
    if tracker[t].agent != m.src | tracker[t].line != m.line then
      error "acknowledgment from another agent or line";
    end;
    if m.op = RSPI_COMP_ACK then
      if !tracker[t].ack_due | tracker[t].final != FIN_NONE then
        error "unexpected CompAck";
      end;
      tracker[t].ack_due := false;
    else
      if !tracker[t].data_due then
        error "unexpected write data";
      end;
      memory_fresh[m.line] := m.fresh;
      tracker[t].data_due := false;
    end;
    Advance(m.htid);
    RunWoken();
  end;
end;

-- Filter capacity victim, state-word double-bit error and tag loss

ruleset l: Line do
  rule "home evicts an idle entry"
    VICTIMS & entry[l].valid & chain[l].count = 0 & !victim.busy
  ==>
  begin
    StartVictim(l, entry[l].mode = MODE_BCAST, false);
    ChainPush(l, Victim());
  end;

  rule "state word double-bit error"
    ERRORS & entry[l].valid & chain[l].count = 0 & !victim.busy
    & entry[l].mode != MODE_BCAST
  ==>
  begin
    StartVictim(l, true, false);
    ChainPush(l, Victim());
  end;

  rule "tag words lost, way poisoned"
    ERRORS & entry[l].valid & chain[l].count = 0
  ==>
  begin
    Invalidate(l);
    poisoned := true;
  end;
end;

rule "software clears the poisoned way"
  poisoned & !victim.busy
  & forall l: Line do
      chain[l].count = 0
      & (entry[l].valid | forall a: Agent do Holding(a, l) = CS_I end)
    end
==>
begin
  poisoned := false;
end;

-- Properties

function OwnershipHolds(l: Line): boolean;
var unique: AgentCount;
    shared: AgentCount;
    owned: AgentCount;
    held: CacheState;
begin
  unique := 0;
  shared := 0;
  owned := 0;
  for a: Agent do
    held := LiveHolding(a, l);
    if held = CS_M | held = CS_E then
      unique := unique + 1;
    elsif held != CS_I then
      shared := shared + 1;
    end;
    if held = CS_O then
      owned := owned + 1;
    end;
  end;
  return (unique = 0 | (unique = 1 & shared = 0)) & owned <= 1;
end;

function Tracked(l: Line; a: Agent): boolean;
begin
  if victim.busy then
    if victim.line = l & victim.expect[a] != EXP_NONE then
      return true;
    end;
  end;
  for t: Tracker do
    if tracker[t].busy then
      if tracker[t].line = l & tracker[t].expect[a] != EXP_NONE then
        return true;
      end;
    end;
  end;
  return false;
end;

invariant "single writer or multiple readers, and at most one O holder"
  forall l: Line do OwnershipHolds(l) end;

invariant "every copy holds the latest value"
  forall l: Line do forall a: Agent do
    (cache[a][l].state != CS_I -> cache[a][l].fresh)
    & ((cache[a][l].state = CS_I & LiveHolding(a, l) != CS_I)
       -> evict_buffer[a][l].fresh)
  end end;

invariant "filter lists every holder"
  forall l: Line do forall a: Agent do
    LiveHolding(a, l) != CS_I
    -> (MayHold(l, a) | (poisoned & !entry[l].valid) | Tracked(l, a))
  end end;

-- Coverage of each feature group, so a run that never reaches its feature fails

cover "credit grant arrives before its retry"
  !(REQUESTS_IN_FLIGHT > TRACKER_COUNT)
  | exists a: Agent do grants_banked[a] > 0 end;

cover "two agents wait for a credit grant"
  !(REQUESTS_IN_FLIGHT > TRACKER_COUNT + 1)
  | retry_fifo_count >= 2;

cover "write-back loses its line to a snoop before lookup"
  REQUESTS_IN_FLIGHT = 1 & !VICTIMS & !ERRORS
  | exists a: Agent do exists l: Line do
      !Idle(a, l) & request[a][l].op = REQ_WRITE_BACK & !request[a][l].home_done
      & evict_buffer[a][l].state = CS_I
    end end;

cover "evict loses its line to a snoop before lookup"
  REQUESTS_IN_FLIGHT = 1 & !VICTIMS & !ERRORS
  | exists a: Agent do exists l: Line do
      !Idle(a, l) & request[a][l].op = REQ_EVICT & !request[a][l].home_done
      & evict_buffer[a][l].state = CS_I
    end end;

cover "upgrade loses its copy in flight"
  REQUESTS_IN_FLIGHT = 1 & !VICTIMS & !ERRORS | !SEND_UPGRADE
  | exists a: Agent do exists l: Line do
      !Idle(a, l) & request[a][l].op = REQ_UPGRADE & cache[a][l].state = CS_I
    end end;

cover "forwarded unique data arrives before the home completion"
  exists a: Agent do exists l: Line do
    !Idle(a, l) & IsUnique(request[a][l].op) & request[a][l].has_data
  end end;

cover "one line holds the vector while the other turns broadcast"
  LINE_COUNT = 1 | POOL_VECTORS = 0 | LINES_PER_AGENT = 1
  | exists l: Line do entry[l].valid & entry[l].mode = MODE_BCAST & !isundefined(pool_line) end;

cover "upgrade in flight on a broadcast entry"
  (LINE_COUNT = 1 & POOL_VECTORS > 0) | LINES_PER_AGENT = 1 | !SEND_UPGRADE
  | exists a: Agent do exists l: Line do
      !Idle(a, l) & request[a][l].op = REQ_UPGRADE
      & entry[l].valid & entry[l].mode = MODE_BCAST
    end end;

cover "request waits behind a back-invalidation"
  !VICTIMS
  | victim.busy & !victim.sweep & chain[victim.line].count > 1;

cover "request waits behind a poisoned-way sweep"
  !ERRORS
  | victim.busy & victim.sweep & chain[victim.line].count > 1;

cover "trackers active on both lines"
  LINE_COUNT = 1 | TRACKER_COUNT = 1 | REQUESTS_ON_ONE_LINE
  | exists t: Tracker do exists u: Tracker do
      tracker[t].busy & tracker[u].busy & tracker[t].line != tracker[u].line
    end end;
