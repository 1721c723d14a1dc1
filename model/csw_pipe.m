-- Snoop filter slice pipeline model, cycle by cycle: arbitrate, read, check, decide, write

const
  NUM_AGENTS : 2;
  NUM_LINES  : 3;
  NUM_SETS   : 2;
  NUM_TRK    : 2;
  NUM_PEND   : 2;
  -- rows of the write buffer, and the cycles the oldest may wait for the
  -- port before a read is held
  WBUF_ROWS  : 4;
  BUF_WAIT   : 4;

  -- Rules under check. The model target also runs copies with one of them
  -- flipped and expects the matching failure.
  SAME_SET_WAIT    : true;
  TRACKER_AT_DECIDE : true;
  PEND_RESERVE     : true;

type
  Agent : 0..NUM_AGENTS-1;
  Line  : 0..NUM_LINES-1;
  Set   : 0..NUM_SETS-1;
  Trk   : 0..NUM_TRK-1;
  TrkOpt: 0..NUM_TRK;
  Mask  : array [Agent] of boolean;
  Stage : 2..5;
  Slot  : 0..WBUF_ROWS-1;

  Row : record
    valid   : boolean;
    tag     : Line;
    sharers : Mask;
  end;

  TrkKind : enum { T_REQ, T_BI };

  Entry : record
    valid     : boolean;
    kind      : TrkKind;
    line      : Line;
    req       : Agent;
    waiting   : Mask;
    pend      : Mask;
    completed : boolean;
  end;

  Tracker : array [Trk] of Entry;

  OpKind : enum { OP_LOOKUP, OP_SNOOP, OP_COUNT, OP_COMPLETE, OP_EVICT, OP_BIRSP };

  PipeOp : record
    valid : boolean;
    kind  : OpKind;
    agent : Agent;
    line  : Line;
    trk   : Trk;
    retry : boolean;
    row   : Row;      -- read in stage 2
    view  : Tracker;  -- tracker as searched in stage 2
    write : boolean;  -- row changed, written in stage 5
    newrow: Row;
  end;

  -- one caching agent's use of one line, as the slice sees it
  Client : enum { C_IDLE, C_LOOKUP, C_PARKED, C_WOKEN, C_PIPE, C_RELEASED,
                  C_SNOOP, C_SNOOPED, C_COMPLETE, C_HOLD, C_EVICT };

var
  ram    : array [Set] of Row;
  shadow : array [Set] of Row;
  trk    : Tracker;
  s1     : PipeOp;
  pipe   : array [Stage] of PipeOp;
  -- row writes that met a read, waiting for the port, the oldest in slot 0
  wbuf   : array [Slot] of PipeOp;
  wbuf_wait : array [Slot] of 0..BUF_WAIT;
  parked : 0..NUM_PEND;
  reserved : 0..NUM_PEND;
  client : array [Agent] of array [Line] of Client;
  count_q : array [Agent] of array [Trk] of boolean;
  birsp_q : array [Agent] of array [Trk] of boolean;

-- lines 0 and 1 share set 0, line 2 has set 1
function SetOf(l : Line) : Set;
begin
  if l = NUM_LINES - 1 then return 1; endif;
  return 0;
end;

-- both sets sit in one sub-bank, so every read can meet a write
function SubBank(s : Set) : 0..0;
begin
  return 0;
end;

-- agent 0 reads lines 0 and 2 (two sets), agent 1 reads line 1 (the set of line 0)
function Uses(a : Agent; l : Line) : boolean;
begin
  return (a = 0 & l != 1) | (a = 1 & l = 1);
end;

function NoneSet(m : Mask) : boolean;
begin
  for a : Agent do
    if m[a] then return false; endif;
  endfor;
  return true;
end;

function FreeIn(t : Tracker) : TrkOpt;
begin
  for e : Trk do
    if !t[e].valid then return e; endif;
  endfor;
  return NUM_TRK;
end;

function BlockedIn(t : Tracker; l : Line) : boolean;
begin
  for e : Trk do
    if t[e].valid & t[e].line = l then return true; endif;
  endfor;
  return false;
end;

function ReqIn(t : Tracker; l : Line; a : Agent) : TrkOpt;
begin
  for e : Trk do
    if t[e].valid & t[e].kind = T_REQ & t[e].line = l & t[e].req = a then return e; endif;
  endfor;
  return NUM_TRK;
end;

------------------------------------------------------------------------
-- atomic operation on a row, the message model's semantics

procedure Wake();
begin
  for a : Agent do
    for l : Line do
      if client[a][l] = C_PARKED then
        client[a][l] := C_WOKEN;
      endif;
    endfor;
  endfor;
end;

procedure TryClose(e : Trk; var r : Row; var w : boolean);
begin
  if !NoneSet(trk[e].waiting) | !NoneSet(trk[e].pend) then return; endif;
  if trk[e].kind = T_REQ & !trk[e].completed then return; endif;
  if trk[e].kind = T_BI then
    assert r.valid & r.tag = trk[e].line "BI entry without its way";
    undefine r;
    r.valid := false;
    w := true;
  endif;
  undefine trk[e];
  trk[e].valid := false;
  Wake();
end;

procedure Park(a : Agent; l : Line; retry : boolean);
begin
  if !retry then
    assert parked < NUM_PEND "pending table overflow";
    parked := parked + 1;
  endif;
  client[a][l] := C_PARKED;
end;

-- decide stage: row from stage 2, tracker searched now or in stage 2
procedure Decide(var op : PipeOp);
var t : Tracker; e : TrkOpt; r : Row; a : Agent; l : Line; w : boolean;
begin
  if TRACKER_AT_DECIDE then t := trk; else t := op.view; endif;
  r := op.row;
  a := op.agent;
  l := op.line;
  w := false;

  switch op.kind
  case OP_LOOKUP:
    e := FreeIn(t);
    if BlockedIn(t, l) then
      Park(a, l, op.retry);
    elsif e = NUM_TRK then
      Park(a, l, op.retry);
    elsif r.valid & r.tag != l & BlockedIn(t, r.tag) then
      Park(a, l, op.retry);
    elsif r.valid & r.tag != l & !NoneSet(r.sharers) then
      assert !trk[e].valid "tracker entry allocated twice";
      undefine trk[e];
      trk[e].valid := true;
      trk[e].kind := T_BI;
      trk[e].line := r.tag;
      trk[e].req := a;
      trk[e].completed := false;
      trk[e].waiting := r.sharers;
      trk[e].pend := r.sharers;
      Park(a, l, op.retry);
    else
      if !r.valid | r.tag != l then
        undefine r;
        r.valid := true;
        r.tag := l;
        for b : Agent do r.sharers[b] := false; endfor;
      endif;
      r.sharers[a] := true;
      w := true;
      assert !trk[e].valid "tracker entry allocated twice";
      undefine trk[e];
      trk[e].valid := true;
      trk[e].kind := T_REQ;
      trk[e].line := l;
      trk[e].req := a;
      trk[e].completed := false;
      for b : Agent do
        trk[e].waiting[b] := false;
        trk[e].pend[b] := false;
      endfor;
      client[a][l] := C_RELEASED;
      if op.retry then
        parked := parked - 1;
      endif;
    endif;
    if PEND_RESERVE & !op.retry then
      reserved := reserved - 1;
    endif;

  case OP_SNOOP:
    e := ReqIn(trk, l, a);
    assert e != NUM_TRK "home snoop without its read";
    for b : Agent do
      trk[e].waiting[b] := r.valid & r.tag = l & r.sharers[b] & b != a;
      trk[e].pend[b] := trk[e].waiting[b];
    endfor;
    client[a][l] := C_SNOOPED;

  case OP_COUNT:
    e := op.trk;
    assert trk[e].valid & trk[e].waiting[a] "count without a waiting entry";
    trk[e].waiting[a] := false;
    if ReqIn(trk, l, a) = NUM_TRK & r.valid & r.tag = l & r.sharers[a] then
      r.sharers[a] := false;
      w := true;
    endif;
    TryClose(e, r, w);

  case OP_COMPLETE:
    e := ReqIn(trk, l, a);
    assert e != NUM_TRK "Complete without a REQ entry";
    trk[e].completed := true;
    TryClose(e, r, w);
    client[a][l] := C_HOLD;

  case OP_EVICT:
    if r.valid & r.tag = l & r.sharers[a] then
      r.sharers[a] := false;
      w := true;
    endif;
    client[a][l] := C_IDLE;

  case OP_BIRSP:
    e := op.trk;
    assert trk[e].valid & trk[e].kind = T_BI & trk[e].waiting[a] "BI response without a waiting entry";
    trk[e].waiting[a] := false;
    TryClose(e, r, w);
  endswitch;

  -- the row the atomic model sees at this point must be the row read
  assert op.row = shadow[SetOf(l)] "row changed between read and decide";
  if w then
    shadow[SetOf(l)] := r;
  endif;
  op.write := w;
  op.newrow := r;
end;

------------------------------------------------------------------------
-- one clock cycle

function SetBusy(s : Set) : boolean;
begin
  for i : Stage do
    if pipe[i].valid & SetOf(pipe[i].line) = s then return true; endif;
  endfor;
  for k : Slot do
    if wbuf[k].valid & SetOf(wbuf[k].line) = s then return true; endif;
  endfor;
  return false;
end;

-- a Complete changes only its tracker entry and leaves the port free
function ReadsRow(op : PipeOp) : boolean;
begin
  return op.valid & op.kind != OP_COMPLETE;
end;

function CanEnterRead() : boolean;
var s : Set;
begin
  if !s1.valid then return false; endif;
  s := SetOf(s1.line);
  if SAME_SET_WAIT & SetBusy(s) then return false; endif;
  if !ReadsRow(s1) then return true; endif;
  -- one-port sub-bank: the read has the port, and a write that meets it
  -- waits in the buffer. The read waits only while every row is full and
  -- another write comes, or the oldest row has waited BUF_WAIT cycles.
  if wbuf[0].valid & SubBank(SetOf(wbuf[0].line)) = SubBank(s) &
     ((wbuf[WBUF_ROWS-1].valid & pipe[5].valid & pipe[5].write &
       SubBank(SetOf(pipe[5].line)) = SubBank(s)) |
      wbuf_wait[0] = BUF_WAIT) then
    return false;
  endif;
  return true;
end;

procedure Cycle();
var enter : boolean;
var port_read : boolean;
var buffered : boolean;
var free : 0..WBUF_ROWS;
begin
  enter := CanEnterRead();
  port_read := enter & ReadsRow(s1);
  buffered := wbuf[0].valid;

  -- write: the oldest buffered row when the port is free, then stage 5's
  -- row, which is buffered if the port is taken or a row waits
  if buffered & !port_read then
    assert ram[SetOf(wbuf[0].line)] = wbuf[0].row "row written over a newer row";
    ram[SetOf(wbuf[0].line)] := wbuf[0].newrow;
    for k : Slot do
      if k < WBUF_ROWS - 1 then
        wbuf[k] := wbuf[k + 1];
        wbuf_wait[k] := wbuf_wait[k + 1];
      endif;
    endfor;
    undefine wbuf[WBUF_ROWS - 1];
    wbuf[WBUF_ROWS - 1].valid := false;
    wbuf_wait[WBUF_ROWS - 1] := 0;
  endif;
  for k : Slot do
    if wbuf[k].valid then
      assert wbuf_wait[k] < BUF_WAIT "buffered row waited too long";
      wbuf_wait[k] := wbuf_wait[k] + 1;
    endif;
  endfor;
  if pipe[5].valid & pipe[5].write then
    if port_read | buffered then
      free := WBUF_ROWS;
      for k : Slot do
        if !wbuf[k].valid & free = WBUF_ROWS then free := k; endif;
      endfor;
      assert free != WBUF_ROWS "write buffer overrun";
      wbuf[free] := pipe[5];
      wbuf_wait[free] := 0;
    else
      assert ram[SetOf(pipe[5].line)] = pipe[5].row "row written over a newer row";
      ram[SetOf(pipe[5].line)] := pipe[5].newrow;
    endif;
  endif;

  -- decide, then shift
  undefine pipe[5];
  pipe[5].valid := false;
  if pipe[4].valid then
    Decide(pipe[4]);
    pipe[5] := pipe[4];
  endif;
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  undefine pipe[2];
  pipe[2].valid := false;

  -- read
  if enter then
    pipe[2] := s1;
    pipe[2].row := ram[SetOf(s1.line)];
    pipe[2].view := trk;
    undefine s1;
    s1.valid := false;
  endif;
end;

------------------------------------------------------------------------

startstate
begin
  for s : Set do
    undefine ram[s];
    ram[s].valid := false;
    undefine shadow[s];
    shadow[s].valid := false;
  endfor;
  for e : Trk do
    undefine trk[e];
    trk[e].valid := false;
  endfor;
  undefine s1;
  s1.valid := false;
  for i : Stage do
    undefine pipe[i];
    pipe[i].valid := false;
  endfor;
  for k : Slot do
    undefine wbuf[k];
    wbuf[k].valid := false;
    wbuf_wait[k] := 0;
  endfor;
  parked := 0;
  reserved := 0;
  for a : Agent do
    for l : Line do client[a][l] := C_IDLE; endfor;
    for e : Trk do
      count_q[a][e] := false;
      birsp_q[a][e] := false;
    endfor;
  endfor;
end;

-- a cycle in which arbitration picks nothing new
rule "cycle, no new operation"
  true
==>
begin
  Cycle();
end;

-- arbitrate: operations that never wait first, then snoops, then lookups
function Urgent() : boolean;
begin
  for a : Agent do
    for l : Line do
      if client[a][l] = C_COMPLETE | client[a][l] = C_EVICT then return true; endif;
    endfor;
    for e : Trk do
      if count_q[a][e] | birsp_q[a][e] then return true; endif;
    endfor;
  endfor;
  return false;
end;

function SnoopWaiting() : boolean;
begin
  for a : Agent do
    for l : Line do
      if client[a][l] = C_SNOOP then return true; endif;
    endfor;
  endfor;
  return false;
end;

procedure Pick(k : OpKind; a : Agent; l : Line; e : Trk);
begin
  Cycle();
  assert !s1.valid "arbitrate stage busy";
  undefine s1;
  s1.valid := true;
  s1.kind := k;
  s1.agent := a;
  s1.line := l;
  s1.trk := e;
  s1.retry := false;
  s1.write := false;
end;

ruleset a : Agent; l : Line do
  rule "cycle, pick Lookup"
    !s1.valid & !Urgent() & !SnoopWaiting() &
    (client[a][l] = C_WOKEN |
     (client[a][l] = C_LOOKUP & (!PEND_RESERVE | parked + reserved < NUM_PEND)))
  ==>
  begin
    if PEND_RESERVE & client[a][l] = C_LOOKUP then
      reserved := reserved + 1;
    endif;
    Pick(OP_LOOKUP, a, l, 0);
    s1.retry := client[a][l] = C_WOKEN;
    client[a][l] := C_PIPE;
  end;

  rule "cycle, pick Snoop"
    !s1.valid & !Urgent() & client[a][l] = C_SNOOP
  ==>
  begin
    client[a][l] := C_PIPE;
    Pick(OP_SNOOP, a, l, 0);
  end;

  rule "cycle, pick Complete"
    !s1.valid & client[a][l] = C_COMPLETE
  ==>
  begin
    client[a][l] := C_PIPE;
    Pick(OP_COMPLETE, a, l, 0);
  end;

  rule "cycle, pick Evict done"
    !s1.valid & client[a][l] = C_EVICT
  ==>
  begin
    client[a][l] := C_PIPE;
    Pick(OP_EVICT, a, l, 0);
  end;

  -- agent and home side of one line
  rule "agent sends read"
    Uses(a, l) & client[a][l] = C_IDLE
  ==>
  begin
    client[a][l] := C_LOOKUP;
  end;

  rule "home snoops the released read"
    client[a][l] = C_RELEASED
  ==>
  begin
    client[a][l] := C_SNOOP;
  end;

  rule "completion leaves on tx"
    client[a][l] = C_SNOOPED & ReqIn(trk, l, a) != NUM_TRK &
    NoneSet(trk[ReqIn(trk, l, a)].pend)
  ==>
  begin
    client[a][l] := C_COMPLETE;
  end;

  rule "agent evicts"
    client[a][l] = C_HOLD
  ==>
  begin
    client[a][l] := C_EVICT;
  end;
endruleset;

ruleset a : Agent; e : Trk do
  rule "cycle, pick Count"
    !s1.valid & count_q[a][e]
  ==>
  begin
    count_q[a][e] := false;
    Pick(OP_COUNT, a, trk[e].line, e);
  end;

  rule "cycle, pick BI response"
    !s1.valid & birsp_q[a][e]
  ==>
  begin
    birsp_q[a][e] := false;
    Pick(OP_BIRSP, a, trk[e].line, e);
  end;

  -- multicast engine, one copy, answered at once by the agent
  rule "copy sent and answered"
    trk[e].valid & trk[e].pend[a]
  ==>
  begin
    trk[e].pend[a] := false;
    -- every snoop here invalidates, so an agent holding the line drops it
    if client[a][trk[e].line] = C_HOLD then
      client[a][trk[e].line] := C_IDLE;
    endif;
    if trk[e].kind = T_BI then
      assert !birsp_q[a][e] "BI response slot busy";
      birsp_q[a][e] := true;
    else
      assert !count_q[a][e] "count slot busy";
      count_q[a][e] := true;
    endif;
  end;
endruleset;

------------------------------------------------------------------------

invariant "filter matches the atomic model when the pipeline is empty"
  (s1.valid | wbuf[0].valid | exists i : Stage do pipe[i].valid endexists) |
  forall s : Set do ram[s] = shadow[s] endforall;

invariant "a held line has its sharer bit"
  forall a : Agent do forall l : Line do
    (client[a][l] = C_HOLD | client[a][l] = C_SNOOPED | client[a][l] = C_COMPLETE) ->
    (shadow[SetOf(l)].valid & shadow[SetOf(l)].tag = l & shadow[SetOf(l)].sharers[a])
  endforall endforall;

liveness "the pipeline drains"
  !s1.valid & !wbuf[0].valid & (forall i : Stage do !pipe[i].valid endforall) &
  forall a : Agent do forall l : Line do
    client[a][l] = C_IDLE
  endforall endforall;

cover "a write waits in the buffer"
  wbuf[0].valid & pipe[2].valid;

cover "same-set operation waits in arbitrate"
  s1.valid & exists i : Stage do pipe[i].valid & SetOf(pipe[i].line) = SetOf(s1.line) endexists;

cover "capacity eviction in flight"
  exists e : Trk do trk[e].valid & trk[e].kind = T_BI endexists;

cover "pending table full"
  parked = NUM_PEND;
