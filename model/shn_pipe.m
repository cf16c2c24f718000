-- Salween-HN home pipeline

const
  LINE_COUNT: 3;
  SET_COUNT: 2;
  WAY_COUNT: 1;
  TRACKER_COUNT: 3;
  VERSION_COUNT: 2;

  -- Pipeline rules under test, set by the run script
  VICTIM_LINE_REPLAY: true;
  SEARCH_AT_HP2: true;
  KEEP_WRITTEN_ROW: true;

type
  LineId: 0..LINE_COUNT - 1;
  SetId: 0..SET_COUNT - 1;
  WayId: 0..WAY_COUNT - 1;
  TrackerId: 0..TRACKER_COUNT - 1;
  Version: 0..VERSION_COUNT - 1;
  Stage: 1..4;

  Way: record
    valid: boolean;
    line: LineId;
    version: Version;
    vector: boolean;
  end;

  Row: array [WayId] of Way;

  -- One lookup in a pipeline stage
  Lookup: record
    valid: boolean;
    tracker: TrackerId;
    line: LineId;
    row: Row;
    hit: boolean;
    way: WayId;
    pool_data: Version;
  end;

  TrackerPhase: enum {TRK_FREE, TRK_PIPE, TRK_ACTIVE, TRK_REPLAY};

  TrackerEntry: record
    phase: TrackerPhase;
    line: LineId;
    set: SetId;
    way: WayId;
  end;

  -- Write register and the copy of the row written in the last clock
  Bank: record
    pending_valid: boolean;
    pending_row: Row;
    written_valid: boolean;
    written_row: Row;
  end;

var
  stage: array [Stage] of Lookup;
  ram: array [SetId] of Row;
  bank: array [SetId] of Bank;
  truth: array [SetId] of Row;
  tracker: array [TrackerId] of TrackerEntry;
  victim_busy: boolean;
  victim_line: LineId;
  pool_ram: Version;
  pool_truth: Version;
  pool_free: boolean;
  pool_written: boolean;
  pool_written_data: Version;

-- Lines 0 and 1 share set 0, line 2 is alone in set 1, and each set is its own bank
function SetOf(l: LineId): SetId;
begin
  if l = LINE_COUNT - 1 then
    return 1;
  end;
  return 0;
end;

procedure ClearLookup(var x: Lookup);
begin
  undefine x;
  x.valid := false;
end;

procedure ClearWay(var w: Way);
begin
  undefine w;
  w.valid := false;
end;

function LineBusy(l: LineId): boolean;
begin
  return (exists t: TrackerId do
            tracker[t].phase != TRK_FREE & tracker[t].line = l
          end)
         | (victim_busy & victim_line = l);
end;

function FreeTracker(): boolean;
begin
  return exists t: TrackerId do tracker[t].phase = TRK_FREE end;
end;

function ReplayReady(t: TrackerId): boolean;
begin
  return tracker[t].phase = TRK_REPLAY & !victim_busy;
end;

-- Cycle step: an accepted input is registered into HP1, stage[i] holds the lookup in HPi

procedure Replay(t: TrackerId; l: LineId);
begin
  tracker[t].phase := TRK_REPLAY;
  tracker[t].line := l;
  undefine tracker[t].set;
  undefine tracker[t].way;
end;

procedure Cycle(enter: boolean; t_in: TrackerId; l_in: LineId;
                victim_way_pick: WayId; take_vector_pick: boolean);
var hp4: Lookup;
    hp3: Lookup;
    entering: boolean;
    s4: SetId;
    s3: SetId;
    s2: SetId;
    update_valid: boolean;
    update_row: Row;
    update_set: SetId;
    view: Row;
    busy: array [WayId] of boolean;
    candidate: boolean;
    created_victim: boolean;
    new_victim_line: LineId;
    w: WayId;
    pool_in: Version;
    pool_read: Version;
    hp1_reads: boolean;
    hp1_row: Row;
begin
  update_valid := false;
  created_victim := false;
  entering := enter;

  -- HP1 reads its bank even when its lookup is marked for replay below
  -- A read in the clock of a write to the same row returns the old word.
  hp1_reads := stage[1].valid;
  undefine hp1_row;
  if hp1_reads then
    hp1_row := ram[SetOf(stage[1].line)];
  end;
  undefine update_row;
  undefine update_set;
  undefine new_victim_line;
  pool_read := pool_ram;

  -- HP4: decide, write the row and the pool, record the way
  hp4 := stage[4];
  if hp4.valid then
    s4 := SetOf(hp4.line);
    if hp4.row != truth[s4] then
      error "HP4 decides from a stale row";
    end;
    update_row := hp4.row;
    w := hp4.way;
    if !hp4.hit & update_row[w].valid & victim_busy then
      -- Replay: no victim entry
      Replay(hp4.tracker, hp4.line);
      ClearLookup(hp4);
    elsif hp4.hit then
      update_row[w].version := (update_row[w].version + 1) % VERSION_COUNT;

      -- Pool data from the read at HP3, or the write one cycle ago
      if update_row[w].vector then
        if pool_written then
          pool_in := pool_written_data;
        else
          pool_in := hp4.pool_data;
        end;
        if pool_in != pool_truth then
          error "HP4 uses a stale pool vector";
        end;
        pool_truth := (pool_in + 1) % VERSION_COUNT;
      end;
    else
      -- Move a valid way to the victim entry
      if update_row[w].valid then
        created_victim := true;
        new_victim_line := update_row[w].line;
        if update_row[w].vector then
          pool_free := true;
        end;
      end;
      update_row[w].valid := true;
      update_row[w].line := hp4.line;
      update_row[w].version := 0;
      update_row[w].vector := take_vector_pick & pool_free;
      if update_row[w].vector then
        pool_free := false;
        pool_truth := 0;
      end;
    end;
    if hp4.valid then
      truth[s4] := update_row;
      update_valid := true;
      update_set := s4;
      tracker[hp4.tracker].phase := TRK_ACTIVE;
      tracker[hp4.tracker].set := s4;
      tracker[hp4.tracker].way := w;
    end;
  end;

  -- Pool write port, seen by the next HP4 through the bypass
  pool_written := false;
  undefine pool_written_data;
  if update_valid then
    if update_row[hp4.way].vector then
      pool_ram := pool_truth;
      pool_written := true;
      pool_written_data := pool_truth;
    end;
  end;

  -- HP3: same-set bypass, tag compare, busy-way mask, victim way, pool read
  hp3 := stage[3];
  if hp3.valid then
    s3 := SetOf(hp3.line);
    view := hp3.row;

    -- The RTL chooses from the row as read and takes HP4's update as way masks
    if SEARCH_AT_HP2 & update_valid then
      if update_set = s3 & hp3.row != hp4.row then
        error "HP3 and HP4 hold different rows of one set";
      end;
    end;
    if !SEARCH_AT_HP2 then
      if KEEP_WRITTEN_ROW & bank[s3].written_valid then
        view := bank[s3].written_row;
      end;
      if bank[s3].pending_valid then
        view := bank[s3].pending_row;
      end;
    end;
    if update_valid then
      if update_set = s3 then
        view := update_row;
      end;
    end;
    hp3.row := view;
    hp3.hit := false;
    for v: WayId do
      if view[v].valid then
        if view[v].line = hp3.line then
          hp3.hit := true;
          hp3.way := v;
        end;
      end;
    end;
    if hp3.hit & update_valid then
      if update_set = s3 & update_row[hp3.way] != hp4.row[hp3.way] then
        error "HP4 changes the way that HP3 hits";
      end;
    end;

    -- Busy ways: tracker records, older stage, HP1 and HP2 tags
    for v: WayId do
      busy[v] := false;
      for t: TrackerId do
        if tracker[t].phase = TRK_ACTIVE then
          if tracker[t].set = s3 & tracker[t].way = v then
            busy[v] := true;
          end;
        end;
      end;
      if update_valid then
        if update_set = s3 & hp4.way = v then
          busy[v] := true;
        end;
      end;
      if view[v].valid then
        if stage[2].valid then
          if stage[2].line = view[v].line then
            busy[v] := true;
          end;
        end;
        if stage[1].valid then
          if stage[1].line = view[v].line then
            busy[v] := true;
          end;
        end;
      end;
    end;

    if hp3.hit then
      hp3.pool_data := pool_read;
    else
      -- Invalid way first, else the PLRU pick if idle, else another idle way
      candidate := false;
      for v: WayId do
        if !candidate & !view[v].valid then
          hp3.way := v;
          candidate := true;
        end;
      end;
      if !candidate & !busy[victim_way_pick] then
        hp3.way := victim_way_pick;
        candidate := true;
      end;
      for v: WayId do
        if !candidate & !busy[v] then
          hp3.way := v;
          candidate := true;
        end;
      end;
      if !candidate then
        -- Replay: every way busy
        Replay(hp3.tracker, hp3.line);
        ClearLookup(hp3);
      end;
    end;
  end;

  -- Victim creation: lookups of its line in HP1 to HP3, and one accepted now, replay behind it
  if created_victim then
    victim_busy := true;
    victim_line := new_victim_line;
    if VICTIM_LINE_REPLAY then
      if hp3.valid then
        if hp3.line = new_victim_line then
          Replay(hp3.tracker, hp3.line);
          ClearLookup(hp3);
        end;
      end;
      if stage[2].valid then
        if stage[2].line = new_victim_line then
          Replay(stage[2].tracker, stage[2].line);
          ClearLookup(stage[2]);
        end;
      end;
      if stage[1].valid then
        if stage[1].line = new_victim_line then
          Replay(stage[1].tracker, stage[1].line);
          ClearLookup(stage[1]);
        end;
      end;
      if entering & l_in = new_victim_line then
        Replay(t_in, l_in);
        entering := false;
      end;
    end;

    -- No transaction may be in progress on the victim's line
    for t: TrackerId do
      if tracker[t].phase = TRK_ACTIVE & tracker[t].line = new_victim_line then
        error "victim of a line with an active tracker";
      end;
    end;
    if (hp3.valid & hp3.line = new_victim_line)
       | (stage[2].valid & stage[2].line = new_victim_line)
       | (stage[1].valid & stage[1].line = new_victim_line)
       | (entering & l_in = new_victim_line) then
      error "victim of a line with a lookup in HP1 to HP3";
    end;
  end;

  -- HP2: take the HP4 row of this clock, else the write register, else the row written in the
  -- last clock, else the RAM read
  if SEARCH_AT_HP2 & stage[2].valid then
    s2 := SetOf(stage[2].line);
    if KEEP_WRITTEN_ROW & bank[s2].written_valid then
      stage[2].row := bank[s2].written_row;
    end;
    if bank[s2].pending_valid then
      stage[2].row := bank[s2].pending_row;
    end;
    if update_valid then
      if update_set = s2 then
        stage[2].row := update_row;
      end;
    end;
  end;

  -- Write each bank's pending row whatever its read port does, and keep a copy
  for s: SetId do
    undefine bank[s].written_row;
    bank[s].written_valid := bank[s].pending_valid;
    if bank[s].pending_valid then
      ram[s] := bank[s].pending_row;
      bank[s].written_row := bank[s].pending_row;
    end;
    bank[s].pending_valid := false;
    undefine bank[s].pending_row;
  end;

  -- Register the HP4 row for the write port
  if update_valid then
    bank[update_set].pending_valid := true;
    bank[update_set].pending_row := update_row;
  end;

  -- Advance the stages with HP1's read
  stage[4] := hp3;
  stage[3] := stage[2];
  stage[2] := stage[1];
  if stage[2].valid then
    stage[2].row := hp1_row;
  end;
  ClearLookup(stage[1]);
  if entering then
    stage[1].valid := true;
    stage[1].tracker := t_in;
    stage[1].line := l_in;
    tracker[t_in].phase := TRK_PIPE;
    tracker[t_in].line := l_in;
    undefine tracker[t_in].set;
    undefine tracker[t_in].way;
  end;
end;

startstate
begin
  for i: Stage do
    ClearLookup(stage[i]);
  end;
  for s: SetId do
    for v: WayId do
      ClearWay(ram[s][v]);
    end;
    truth[s] := ram[s];
    undefine bank[s];
    bank[s].pending_valid := false;
    bank[s].written_valid := false;
  end;
  for t: TrackerId do
    undefine tracker[t];
    tracker[t].phase := TRK_FREE;
  end;
  victim_busy := false;
  undefine victim_line;
  pool_ram := 0;
  pool_truth := 0;
  pool_free := true;
  pool_written := false;
  undefine pool_written_data;
end;

-- One clock, with a new lookup, a replayed one, or none

ruleset v: WayId; p: boolean do
  rule "cycle without input"
    true
  ==>
  begin
    Cycle(false, 0, 0, v, p);
  end;

  ruleset t: TrackerId; l: LineId do
    rule "cycle with a new lookup"
      tracker[t].phase = TRK_FREE & !LineBusy(l)
      & (forall u: TrackerId do u < t -> tracker[u].phase != TRK_FREE end)
    ==>
    begin
      Cycle(true, t, l, v, p);
    end;
  end;

  ruleset t: TrackerId do
    rule "cycle with a replayed lookup"
      ReplayReady(t)
    ==>
    begin
      Cycle(true, t, tracker[t].line, v, p);
    end;
  end;
end;

-- Transactions and victims end between cycles

ruleset t: TrackerId do
  rule "tracker ends"
    tracker[t].phase = TRK_ACTIVE
  ==>
  begin
    undefine tracker[t];
    tracker[t].phase := TRK_FREE;
  end;
end;

rule "victim entry ends"
  victim_busy
==>
begin
  victim_busy := false;
  undefine victim_line;
end;

-- Properties

-- Rows are written whole, so the write register or else the RAM must match
invariant "RAM and write registers hold every filter update"
  forall s: SetId do
    (bank[s].pending_valid -> bank[s].pending_row = truth[s])
    & (!bank[s].pending_valid -> ram[s] = truth[s])
  end;

invariant "pool RAM holds every vector update"
  pool_free | pool_ram = pool_truth;

-- Coverage of the bank write port, so a run that never reaches it fails

cover "HP1 reads a bank in the clock of its row write"
  exists s: SetId do
    bank[s].written_valid & stage[2].valid & SetOf(stage[2].line) = s
  end;

cover "a bank writes rows in consecutive clocks"
  WAY_COUNT = 1
  | exists s: SetId do bank[s].written_valid & bank[s].pending_valid end;
