-- Coherence message model: two caching agents, two lines, one home, one I/O agent, one-entry filter

const
  NUM_AGENTS : 2;
  NUM_LINES  : 2;
  NUM_TRK    : 2;
  LINK_DEPTH : 1;
  IO_NODE    : NUM_AGENTS;

  -- Rules under check. The model target also runs copies with one of them
  -- flipped and expects the matching failure.
  PARK_AFTER_OWN_SNOOP : true;
  COMPLETE_AT_TX       : true;
  LINK_ON_RELEASE      : true;
  LOOKUP_WAITS_OWN_RSP : true;
  KEEP_MASK            : true;
  GEN_TAGS             : false;
  TAG_CHECK            : true;
  TIMEOUTS             : false;
  -- expire on an answer to a copy that left, rather than on a stalled copy
  LATE_ANSWERS         : false;
  -- which entries may expire: BI entries, or REQ and SNP entries
  EXPIRE_BI            : true;
  EXPIRE_REQ           : true;
  -- one REQ entry whose home has not snooped may expire, and the home
  -- answers that read later
  SILENT_HOME          : false;
  -- a snoop joins a REQ entry only when it carries that read's txn_id
  SNOOP_TXN_MATCH      : true;
  -- the egress starts no data message from the fabric to an agent while
  -- the switch's DATA_ERR to that agent waits, so a silent home's late
  -- completion leaves after it
  SWITCH_ERR_FIRST     : true;

  -- Which agent uses which line. The whole product does not finish in five
  -- minutes, so the model target runs four cuts of this file: caching agents
  -- only (as below), I/O writes, I/O reads, and timeouts with one snoop
  -- credit stall.
  IO_LINES     : 0;
  AGENT0_LINES : 1;
  AGENT1_FIRST : 0;
  OWN_LINES    : 1;
  IO_READS     : true;
  IO_WRITES    : true;

type
  Agent : 0..NUM_AGENTS-1;
  Src   : 0..NUM_AGENTS;
  Line  : 0..NUM_LINES-1;
  Val   : 0..1;
  Gen   : 0..1;
  Trk   : 0..NUM_TRK-1;
  TrkOpt: 0..NUM_TRK;
  Depth : 0..LINK_DEPTH;
  Mask  : array [Agent] of boolean;

  CState : enum { CI, CS, CE, CM, CIS_D, CIM_D, CSM_D, CSI_A, CMI_A };

  Op : enum { RD_SHARED, RD_OWN, RD_CUR, CLEAN_EVICT, WR_POSTED,
              SNP_SHARED, SNP_INV, SNP_CUR, BI_SNP,
              RSP_I, RSP_S, RSP_I_DATA, RSP_S_DATA,
              CMP, CMP_DATA, DATA_ERR };

  -- switch to caching agent, one link, all classes in arrival order
  LinkMsg : record
    op     : Op;
    line   : Line;
    val    : Val;
    shared : boolean;
    trk    : Trk;
    gen    : Gen;
    htag   : Gen;
    txn    : Gen;
  end;

  ReqPhase : enum { RQ_LOOKUP, RQ_QUEUED, RQ_HOME };

  Req : record
    valid : boolean;
    op    : Op;
    phase : ReqPhase;
    val   : Val;
    txn   : Gen;
  end;

  HomeSnoop : record
    valid : boolean;
    op    : Op;
    req   : Src;
    htag  : Gen;
    txn   : Gen;
  end;

  HomeRsp : record
    valid : boolean;
    op    : Op;
    val   : Val;
    htag  : Gen;
  end;

  MaskMsg : record
    valid : boolean;
    mask  : Mask;
    htag  : Gen;
  end;

  DataMsg : record
    valid : boolean;
    val   : Val;
  end;

  Completion : record
    valid  : boolean;
    op     : Op;
    val    : Val;
    shared : boolean;
    held   : boolean;
    txn    : Gen;
  end;

  Txn : record
    busy   : boolean;
    src    : Src;
    op     : Op;
    val    : Val;
    need   : Mask;
    shared : boolean;
    err    : boolean;
    rtxn   : Gen;
  end;

  TrkKind : enum { T_REQ, T_SNP, T_BI };

  Entry : record
    valid     : boolean;
    kind      : TrkKind;
    line      : Line;
    req       : Src;
    waiting   : Mask;
    pend      : Mask;
    keep      : Mask;
    completed : boolean;
    seen      : boolean;
    sop       : Op;
    shtag     : Gen;
    txn       : Gen;
  end;

  -- a snoop answer held at the ingress until its slice has counted it
  CountOp : record
    valid : boolean;
    gen   : Gen;
    inval : boolean;
    line  : Line;
    op    : Op;
    val   : Val;
    htag  : Gen;
  end;

  Deferred : record
    valid : boolean;
    bi    : boolean;
    trk   : Trk;
    gen   : Gen;
    htag  : Gen;
  end;

  Way : record
    valid   : boolean;
    tag     : Line;
    sharers : Mask;
  end;

var
  -- caching agents
  st     : array [Agent] of array [Line] of CState;
  data   : array [Agent] of array [Line] of Val;
  defer  : array [Agent] of array [Line] of Deferred;
  dbi    : array [Agent] of array [Line] of Deferred;
  defer2 : array [Agent] of array [Line] of Deferred;
  link   : array [Agent] of array [0..LINK_DEPTH-1] of LinkMsg;
  lnum   : array [Agent] of Depth;
  -- txn_id of the agent's reads of a line, never reused after an error
  atxn   : array [Agent] of array [Line] of Gen;

  -- I/O agent
  io_wait : array [Line] of boolean;
  io_cmp  : array [Line] of Completion;

  -- requests from every source, at most one per line
  req    : array [Src] of array [Line] of Req;
  voq    : array [Agent] of array [0..1] of Line;
  vnum   : array [Agent] of 0..2;

  -- home
  mem    : array [Line] of Val;
  act    : array [Line] of Txn;
  htag   : array [Line] of Gen;
  h_snp  : array [Line] of HomeSnoop;
  h_rsp  : array [Agent] of array [Line] of HomeRsp;
  h_flt  : array [Line] of MaskMsg;
  h_err  : array [Line] of MaskMsg;
  h_wb   : array [Agent] of array [Line] of DataMsg;

  -- switch
  sw_cmp    : array [Agent] of array [Line] of Completion;
  way       : Way;
  broadcast : boolean;
  trk       : array [Trk] of Entry;
  trk_gen   : array [Trk] of Gen;
  cnt       : array [Agent] of array [Trk] of array [Gen] of CountOp;
  cpl       : array [Agent] of array [Line] of array [Gen] of boolean;
  sw_gen    : array [Agent] of array [Line] of Completion;
  bir       : array [Agent] of array [Trk] of array [Gen] of boolean;
  blocked   : boolean;
  blocked_once : boolean;
  expired_once : boolean;

  -- ghosts
  lastw  : array [Line] of Val;
  stale  : array [Agent] of array [Line] of boolean;
  lost   : array [Line] of boolean;


------------------------------------------------------------------------
-- helpers

function Holds(s : CState) : boolean;
begin
  return s = CS | s = CE | s = CM | s = CSM_D;
end;

function Stable(s : CState) : boolean;
begin
  return s = CI | s = CS | s = CE | s = CM;
end;

function NoneSet(m : Mask) : boolean;
begin
  for a : Agent do
    if m[a] then return false; endif;
  endfor;
  return true;
end;

function Tracked(a : Agent; l : Line) : boolean;
begin
  return way.valid & way.tag = l & way.sharers[a];
end;

function Active(a : Agent; l : Line) : boolean;
begin
  return (a = 0 & l < AGENT0_LINES) | (a != 0 & l >= AGENT1_FIRST);
end;

function CanBlock(a : Agent) : boolean;
begin
  return a = NUM_AGENTS - 1;
end;

function LinkRoom(a : Agent) : boolean;
begin
  return lnum[a] < LINK_DEPTH;
end;

procedure Push(a : Agent; m : LinkMsg);
begin
  assert lnum[a] < LINK_DEPTH "link overflow";
  link[a][lnum[a]] := m;
  lnum[a] := lnum[a] + 1;
end;

procedure Pop(a : Agent);
begin
  for i : 0..LINK_DEPTH-1 do
    if i + 1 < lnum[a] then
      link[a][i] := link[a][i + 1];
    endif;
  endfor;
  lnum[a] := lnum[a] - 1;
  undefine link[a][lnum[a]];
end;

procedure SetState(a : Agent; l : Line; s : CState);
begin
  st[a][l] := s;
  if !Holds(s) then
    undefine data[a][l];
  endif;
  if s = CI then
    stale[a][l] := false;
  endif;
end;

procedure ClearReq(s : Src; l : Line);
begin
  undefine req[s][l];
  req[s][l].valid := false;
end;

------------------------------------------------------------------------
-- agent side sends

procedure SendRsp(a : Agent; l : Line; op : Op; v : Val; e : Trk; g : Gen; t : Gen);
begin
  assert !cnt[a][e][g].valid "count slot busy";
  cnt[a][e][g].valid := true;
  cnt[a][e][g].gen := g;
  cnt[a][e][g].inval := (op = RSP_I | op = RSP_I_DATA);
  cnt[a][e][g].line := l;
  cnt[a][e][g].op := op;
  if op = RSP_I_DATA | op = RSP_S_DATA then
    cnt[a][e][g].val := v;
  endif;
  cnt[a][e][g].htag := t;
end;

procedure SendBiRsp(a : Agent; e : Trk; g : Gen);
begin
  assert !bir[a][e][g] "BI response slot busy";
  bir[a][e][g] := true;
end;

procedure SendWriteBack(a : Agent; l : Line);
begin
  assert !h_wb[a][l].valid "writeback slot busy";
  h_wb[a][l].valid := true;
  h_wb[a][l].val := data[a][l];
end;

procedure SendRequest(a : Agent; l : Line; op : Op);
begin
  assert !req[a][l].valid "request slot busy";
  req[a][l].valid := true;
  req[a][l].op := op;
  req[a][l].txn := atxn[a][l];
  if op = CLEAN_EVICT & LINK_ON_RELEASE then
    req[a][l].phase := RQ_HOME;
  elsif op = CLEAN_EVICT then
    req[a][l].phase := RQ_QUEUED;
  else
    req[a][l].phase := RQ_LOOKUP;
  endif;
  if !LINK_ON_RELEASE then
    voq[a][vnum[a]] := l;
    vnum[a] := vnum[a] + 1;
  endif;
end;

------------------------------------------------------------------------
-- caching agent: one arrival from the link

procedure AgentSnoop(a : Agent; m : LinkMsg);
var l : Line; s : CState;
begin
  l := m.line;
  s := st[a][l];
  if s = CMI_A then
    -- answer once the writeback completion is back, so the home sees the
    -- written data before the response. A second snoop can only come after
    -- the first one's entry expired.
    if defer[a][l].valid then
      assert TIMEOUTS & !defer2[a][l].valid "second snoop while writing back";
      defer2[a][l].valid := true;
      defer2[a][l].bi := false;
      defer2[a][l].trk := m.trk;
      defer2[a][l].gen := m.gen;
      defer2[a][l].htag := m.htag;
      return;
    endif;
    defer[a][l].valid := true;
    defer[a][l].bi := false;
    defer[a][l].trk := m.trk;
    defer[a][l].gen := m.gen;
    defer[a][l].htag := m.htag;
    return;
  endif;

  switch m.op
  case SNP_INV:
    switch s
    case CI, CIS_D, CIM_D, CSI_A:
      SendRsp(a, l, RSP_I, 0, m.trk, m.gen, m.htag);
    case CS, CE:
      SetState(a, l, CI);
      SendRsp(a, l, RSP_I, 0, m.trk, m.gen, m.htag);
    case CM:
      SendRsp(a, l, RSP_I_DATA, data[a][l], m.trk, m.gen, m.htag);
      SetState(a, l, CI);
    case CSM_D:
      SetState(a, l, CIM_D);
      SendRsp(a, l, RSP_I, 0, m.trk, m.gen, m.htag);
    else
      error "SnpInv in unexpected state";
    endswitch;
  case SNP_SHARED, SNP_CUR:
    switch s
    case CI, CIS_D, CIM_D, CSI_A:
      SendRsp(a, l, RSP_I, 0, m.trk, m.gen, m.htag);
    case CS, CSM_D:
      SendRsp(a, l, RSP_S, 0, m.trk, m.gen, m.htag);
    case CE:
      SetState(a, l, CS);
      SendRsp(a, l, RSP_S, 0, m.trk, m.gen, m.htag);
    case CM:
      SendRsp(a, l, RSP_S_DATA, data[a][l], m.trk, m.gen, m.htag);
      SetState(a, l, CS);
    else
      error "SnpShared or SnpCur in unexpected state";
    endswitch;
  else
    error "unexpected snoop opcode";
  endswitch;
end;

procedure AgentBiSnoop(a : Agent; m : LinkMsg);
var l : Line; s : CState;
begin
  l := m.line;
  s := st[a][l];
  switch s
  case CI, CIS_D, CIM_D, CSI_A:
    SendBiRsp(a, m.trk, m.gen);
  case CS, CE:
    SetState(a, l, CI);
    SendBiRsp(a, m.trk, m.gen);
  case CSM_D:
    SetState(a, l, CIM_D);
    SendBiRsp(a, m.trk, m.gen);
  case CM, CMI_A:
    -- dirty victim: write back first, answer on the completion
    if s = CM then
      SendWriteBack(a, l);
      SetState(a, l, CMI_A);
    endif;
    -- a home snoop may also come while the BI answer waits, once an
    -- expired BI entry has let the line go
    assert !dbi[a][l].valid "second BI snoop while writing back";
    dbi[a][l].valid := true;
    dbi[a][l].bi := true;
    dbi[a][l].trk := m.trk;
    dbi[a][l].gen := m.gen;
    undefine dbi[a][l].htag;
  else
    error "BISnp in unexpected state";
  endswitch;
end;

procedure AgentReceive(a : Agent);
var m : LinkMsg; l : Line; s : CState;
begin
  m := link[a][0];
  Pop(a);
  l := m.line;
  s := st[a][l];
  -- a completion whose txn_id names no read in flight is dropped
  if (m.op = CMP_DATA | m.op = DATA_ERR) &
     !((s = CIS_D | s = CIM_D | s = CSM_D) & m.txn = atxn[a][l]) then
    assert SILENT_HOME "completion for no read in flight";
    return;
  endif;
  switch m.op
  case CMP_DATA:
    switch s
    case CIS_D:
      if m.shared then SetState(a, l, CS); else SetState(a, l, CE); endif;
      data[a][l] := m.val;
    case CIM_D, CSM_D:
      SetState(a, l, CE);
      data[a][l] := m.val;
    else
      error "CmpData in unexpected state";
    endswitch;
  case DATA_ERR:
    switch s
    case CIS_D, CIM_D:
      SetState(a, l, CI);
    case CSM_D:
      SetState(a, l, CS);
    else
      error "error completion in unexpected state";
    endswitch;
    atxn[a][l] := 1 - atxn[a][l];
  case CMP:
    if s != CSI_A & s != CMI_A then
      error "Cmp in unexpected state";
    endif;
    SetState(a, l, CI);
    if dbi[a][l].valid then
      SendBiRsp(a, dbi[a][l].trk, dbi[a][l].gen);
      undefine dbi[a][l];
      dbi[a][l].valid := false;
    endif;
    if defer[a][l].valid then
      SendRsp(a, l, RSP_I, 0, defer[a][l].trk, defer[a][l].gen, defer[a][l].htag);
      undefine defer[a][l];
      defer[a][l].valid := false;
    endif;
    if defer2[a][l].valid then
      SendRsp(a, l, RSP_I, 0, defer2[a][l].trk, defer2[a][l].gen, defer2[a][l].htag);
      undefine defer2[a][l];
      defer2[a][l].valid := false;
    endif;
  case SNP_SHARED, SNP_INV, SNP_CUR:
    AgentSnoop(a, m);
  case BI_SNP:
    AgentBiSnoop(a, m);
  else
    error "unexpected opcode at caching agent";
  endswitch;
end;

------------------------------------------------------------------------
-- slice: tracker

-- An answer tagged (e, g) is still to come: a copy on a link, a deferred
-- answer, a held Count or a BI response.
function TagInFlight(e : Trk; g : Gen) : boolean;
begin
  for a : Agent do
    for i : 0..LINK_DEPTH-1 do
      if i < lnum[a] then
        if (link[a][i].op = SNP_SHARED | link[a][i].op = SNP_INV |
            link[a][i].op = SNP_CUR | link[a][i].op = BI_SNP) &
           link[a][i].trk = e & link[a][i].gen = g then
          return true;
        endif;
      endif;
    endfor;
    for l : Line do
      if defer[a][l].valid & defer[a][l].trk = e & defer[a][l].gen = g then
        return true;
      endif;
      if dbi[a][l].valid & dbi[a][l].trk = e & dbi[a][l].gen = g then
        return true;
      endif;
      if defer2[a][l].valid & defer2[a][l].trk = e & defer2[a][l].gen = g then
        return true;
      endif;
    endfor;
    if cnt[a][e][g].valid then return true; endif;
    if bir[a][e][g] then return true; endif;
  endfor;
  return false;
end;

-- The tag of the hardware wraps only after 2^24 uses of an entry, far beyond
-- any answer's lateness. The one-bit generation of the model stands for it
-- by never reopening an entry while an answer with its next tag is out.
function FreeTrk() : TrkOpt;
begin
  for e : Trk do
    if !trk[e].valid & !(TIMEOUTS & TagInFlight(e, trk_gen[e])) then return e; endif;
  endfor;
  return NUM_TRK;
end;

function ReqEntry(l : Line; s : Src) : TrkOpt;
begin
  for e : Trk do
    if trk[e].valid & trk[e].kind = T_REQ & trk[e].line = l & trk[e].req = s then
      return e;
    endif;
  endfor;
  return NUM_TRK;
end;

-- The REQ entry that a home snoop for read t of s joins
function JoinEntry(l : Line; s : Src; t : Gen) : TrkOpt;
var e : TrkOpt;
begin
  e := ReqEntry(l, s);
  if e != NUM_TRK & SNOOP_TXN_MATCH then
    if trk[e].txn != t then return NUM_TRK; endif;
  endif;
  return e;
end;

function HasKind(l : Line; k : TrkKind) : boolean;
begin
  for e : Trk do
    if trk[e].valid & trk[e].kind = k & trk[e].line = l then return true; endif;
  endfor;
  return false;
end;

function Locked(l : Line) : boolean;
begin
  for e : Trk do
    if trk[e].valid & trk[e].line = l then return true; endif;
  endfor;
  return false;
end;


function AwaitsFrom(a : Agent; l : Line) : boolean;
begin
  for e : Trk do
    if trk[e].valid & trk[e].line = l & trk[e].waiting[a] then return true; endif;
  endfor;
  return false;
end;

procedure Open(e : Trk; k : TrkKind; l : Line; s : Src);
begin
  undefine trk[e];
  trk[e].valid := true;
  trk[e].kind := k;
  trk[e].line := l;
  trk[e].req := s;
  trk[e].completed := false;
  trk[e].seen := false;
  for a : Agent do
    trk[e].waiting[a] := false;
    trk[e].pend[a] := false;
    trk[e].keep[a] := false;
  endfor;
end;

procedure TryClose(e : Trk);
begin
  if !NoneSet(trk[e].waiting) | !NoneSet(trk[e].pend) then return; endif;
  if trk[e].kind = T_REQ & !trk[e].completed then return; endif;
  if trk[e].kind = T_BI then
    assert way.valid & way.tag = trk[e].line "BI entry without its way";
    undefine way;
    way.valid := false;
  endif;
  undefine trk[e];
  trk[e].valid := false;
  -- Until an entry has expired no answer outlives its entry, so the
  -- generation is held constant until then to keep the state space small.
  if GEN_TAGS & expired_once then
    trk_gen[e] := 1 - trk_gen[e];
  endif;
end;

------------------------------------------------------------------------
-- slice: operations

function LookupReady(a : Agent; l : Line) : boolean;
begin
  if HasKind(l, T_REQ) | HasKind(l, T_BI) then return false; endif;
  if LOOKUP_WAITS_OWN_RSP & AwaitsFrom(a, l) then return false; endif;
  if FreeTrk() = NUM_TRK then return false; endif;
  if !way.valid | way.tag = l then return true; endif;
  return !Locked(way.tag);
end;

procedure Release(a : Agent; l : Line);
begin
  if LINK_ON_RELEASE then
    req[a][l].phase := RQ_HOME;
  else
    req[a][l].phase := RQ_QUEUED;
  endif;
end;

procedure Lookup(a : Agent; l : Line);
var e : TrkOpt; v : Line;
begin
  e := FreeTrk();
  if way.valid & way.tag != l & !NoneSet(way.sharers) then
    -- capacity eviction, the Lookup stays parked until the BI closes
    v := way.tag;
    Open(e, T_BI, v, a);
    for b : Agent do
      trk[e].waiting[b] := way.sharers[b];
      trk[e].pend[b] := way.sharers[b];
    endfor;
    return;
  endif;

  if !way.valid | way.tag != l then
    undefine way;
    way.valid := true;
    way.tag := l;
    for b : Agent do way.sharers[b] := false; endfor;
  endif;
  way.sharers[a] := true;
  Open(e, T_REQ, l, a);
  trk[e].txn := req[a][l].txn;
  Release(a, l);
end;

function SnoopReady(l : Line) : boolean;
var any : boolean;
begin
  if HasKind(l, T_BI) then return false; endif;
  if PARK_AFTER_OWN_SNOOP then
    for e : Trk do
      if trk[e].valid & trk[e].kind = T_REQ & trk[e].line = l &
         trk[e].seen & !trk[e].completed then
        return false;
      endif;
    endfor;
  endif;
  return true;
end;

function McastSet(l : Line; r : Src) : Mask;
var m : Mask;
begin
  for a : Agent do
    if broadcast then
      m[a] := (a != r);
    else
      m[a] := Tracked(a, l) & a != r;
    endif;
  endfor;
  return m;
end;

procedure Snoop(l : Line);
var m : Mask; e : TrkOpt; f : Mask; r : Src;
begin
  r := h_snp[l].req;
  m := McastSet(l, r);
  e := NUM_TRK;
  if r != IO_NODE then
    e := JoinEntry(l, r, h_snp[l].txn);
  endif;

  if e != NUM_TRK then
    assert !trk[e].seen "second home snoop for one read";
    trk[e].seen := true;
  elsif !NoneSet(m) then
    e := FreeTrk();
    Open(e, T_SNP, l, r);
  endif;

  if e != NUM_TRK then
    trk[e].waiting := m;
    trk[e].pend := m;
    -- a target with its own read released on the line may answer RspI and
    -- still install the data, so its Count must leave the bit alone
    for a : Agent do
      trk[e].keep[a] := m[a] & (KEEP_MASK ? ReqEntry(l, a) != NUM_TRK : false);
    endfor;
    trk[e].sop := h_snp[l].op;
    trk[e].shtag := h_snp[l].htag;
  endif;

  for a : Agent do f[a] := !m[a]; endfor;
  if !NoneSet(f) then
    assert !h_flt[l].valid "filtered response slot busy";
    h_flt[l].valid := true;
    h_flt[l].mask := f;
    h_flt[l].htag := h_snp[l].htag;
  endif;

  undefine h_snp[l];
  h_snp[l].valid := false;
end;

function SnoopNeedsEntry(l : Line) : boolean;
var r : Src;
begin
  r := h_snp[l].req;
  if r != IO_NODE then
    if JoinEntry(l, r, h_snp[l].txn) != NUM_TRK then return false; endif;
  endif;
  return !NoneSet(McastSet(l, r));
end;

procedure Count(a : Agent; e : Trk; g : Gen);
var l : Line;
begin
  l := cnt[a][e][g].line;
  if !(trk[e].valid & (trk_gen[e] = cnt[a][e][g].gen | !TAG_CHECK) & trk[e].kind != T_BI &
       trk[e].waiting[a]) then
    -- late: its entry expired, so the home was already answered by RspErr
    assert TIMEOUTS "count without a waiting entry";
    undefine cnt[a][e][g];
    cnt[a][e][g].valid := false;
    return;
  endif;

  -- counted, so the ingress forwards the held answer to the home
  assert !h_rsp[a][l].valid "response slot busy";
  h_rsp[a][l].valid := true;
  h_rsp[a][l].op := cnt[a][e][g].op;
  if cnt[a][e][g].op = RSP_I_DATA | cnt[a][e][g].op = RSP_S_DATA then
    h_rsp[a][l].val := cnt[a][e][g].val;
  endif;
  h_rsp[a][l].htag := cnt[a][e][g].htag;

  trk[e].waiting[a] := false;
  if cnt[a][e][g].inval & !trk[e].keep[a] & ReqEntry(l, a) = NUM_TRK &
     way.valid & way.tag = l then
    way.sharers[a] := false;
  endif;
  undefine cnt[a][e][g];
  cnt[a][e][g].valid := false;
  TryClose(e);
end;

procedure BiRsp(a : Agent; e : Trk; g : Gen);
begin
  if trk[e].valid & (trk_gen[e] = g | !TAG_CHECK) & trk[e].kind = T_BI & trk[e].waiting[a] then
    trk[e].waiting[a] := false;
    TryClose(e);
  else
    -- late: its BI timed out and the entry was closed
    assert TIMEOUTS "BI response without a waiting entry";
  endif;
  bir[a][e][g] := false;
end;

------------------------------------------------------------------------
-- home

function SnoopFor(op : Op) : Op;
begin
  switch op
  case RD_SHARED: return SNP_SHARED;
  case RD_CUR:    return SNP_CUR;
  else            return SNP_INV;
  endswitch;
end;

-- A read's completion waits while the requester's completion slot still
-- holds the previous one, which only a silent home's late answer can leave
function HomeOutRoom(l : Line) : boolean;
begin
  if act[l].op = RD_SHARED | act[l].op = RD_OWN then
    return !sw_cmp[act[l].src][l].valid;
  endif;
  return true;
end;

procedure HomeComplete(l : Line);
var s : Src; a : Agent;
begin
  s := act[l].src;
  switch act[l].op
  case RD_SHARED, RD_OWN:
    a := s;
    assert !sw_cmp[a][l].valid "completion slot busy";
    sw_cmp[a][l].valid := true;
    sw_cmp[a][l].held := false;
    sw_cmp[a][l].txn := act[l].rtxn;
    if act[l].err then
      sw_cmp[a][l].op := DATA_ERR;
    else
      assert mem[l] = lastw[l] | lost[l] "home returns stale data";
      sw_cmp[a][l].op := CMP_DATA;
      sw_cmp[a][l].val := mem[l];
      sw_cmp[a][l].shared := act[l].op = RD_SHARED & act[l].shared;
    endif;
    if !COMPLETE_AT_TX then
      -- the plan before DR-3: Complete as the completion passes the switch
      assert !cpl[a][l][act[l].rtxn] "second Complete";
      cpl[a][l][act[l].rtxn] := true;
    endif;
  case RD_CUR:
    io_cmp[l].valid := true;
    io_cmp[l].held := false;
    if act[l].err then
      io_cmp[l].op := DATA_ERR;
    else
      assert mem[l] = lastw[l] | lost[l] "home returns stale data";
      io_cmp[l].op := CMP_DATA;
      io_cmp[l].val := mem[l];
    endif;
  case WR_POSTED:
    -- a write that lost a snoop response is dropped, since an agent may
    -- still own the line
    if !act[l].err then
      mem[l] := act[l].val;
      lastw[l] := act[l].val;
    endif;
  else
    error "home completes unknown transaction";
  endswitch;
  undefine act[l];
  act[l].busy := false;
  if GEN_TAGS then
    htag[l] := 1 - htag[l];
  endif;
end;

------------------------------------------------------------------------
-- start state

startstate
begin
  for a : Agent do
    for l : Line do
      st[a][l] := CI;
      undefine data[a][l];
      undefine defer[a][l];
      defer[a][l].valid := false;
      undefine dbi[a][l];
      dbi[a][l].valid := false;
      undefine defer2[a][l];
      defer2[a][l].valid := false;
      undefine h_rsp[a][l];
      h_rsp[a][l].valid := false;
      undefine h_wb[a][l];
      h_wb[a][l].valid := false;
      undefine sw_cmp[a][l];
      sw_cmp[a][l].valid := false;
      undefine sw_gen[a][l];
      sw_gen[a][l].valid := false;
      cpl[a][l][0] := false;
      cpl[a][l][1] := false;
      atxn[a][l] := 0;
      stale[a][l] := false;
    endfor;
    undefine link[a];
    lnum[a] := 0;
    undefine voq[a];
    vnum[a] := 0;
    for e : Trk do
      for g : Gen do
        undefine cnt[a][e][g];
        cnt[a][e][g].valid := false;
      endfor;
      bir[a][e][0] := false;
      bir[a][e][1] := false;
    endfor;
  endfor;

  for s : Src do
    for l : Line do
      undefine req[s][l];
      req[s][l].valid := false;
    endfor;
  endfor;

  for l : Line do
    io_wait[l] := false;
    undefine io_cmp[l];
    io_cmp[l].valid := false;
    mem[l] := 0;
    lastw[l] := 0;
    lost[l] := false;
    undefine act[l];
    act[l].busy := false;
    htag[l] := 0;
    undefine h_snp[l];
    h_snp[l].valid := false;
    undefine h_flt[l];
    h_flt[l].valid := false;
    undefine h_err[l];
    h_err[l].valid := false;
  endfor;

  -- reset state of the filter is empty and in broadcast mode
  undefine way;
  way.valid := false;
  broadcast := true;
  for e : Trk do
    undefine trk[e];
    trk[e].valid := false;
    trk_gen[e] := 0;
  endfor;
  blocked := false;
  blocked_once := false;
  expired_once := false;
end;

------------------------------------------------------------------------
-- caching agent rules

ruleset a : Agent; l : Line do

  rule "agent RdShared"
    Active(a, l) & st[a][l] = CI & !req[a][l].valid
  ==>
  begin
    SetState(a, l, CIS_D);
    SendRequest(a, l, RD_SHARED);
  end;

  rule "agent RdOwn"
    Active(a, l) & l < OWN_LINES & (st[a][l] = CI | st[a][l] = CS) & !req[a][l].valid
  ==>
  begin
    if st[a][l] = CI then SetState(a, l, CIM_D); else SetState(a, l, CSM_D); endif;
    SendRequest(a, l, RD_OWN);
  end;

  rule "agent CleanEvict"
    Active(a, l) & (st[a][l] = CS | st[a][l] = CE) & !req[a][l].valid
  ==>
  begin
    SetState(a, l, CSI_A);
    SendRequest(a, l, CLEAN_EVICT);
  end;

  rule "agent WriteBack"
    st[a][l] = CM & !h_wb[a][l].valid
  ==>
  begin
    SendWriteBack(a, l);
    SetState(a, l, CMI_A);
  end;

  rule "agent store"
    st[a][l] = CE | st[a][l] = CM
  ==>
  begin
    st[a][l] := CM;
    data[a][l] := 1 - data[a][l];
    lastw[l] := data[a][l];
  end;

endruleset;

ruleset a : Agent do
  rule "agent takes link arrival"
    lnum[a] > 0
  ==>
  begin
    AgentReceive(a);
  end;
endruleset;

------------------------------------------------------------------------
-- I/O agent rules

ruleset l : Line do
  rule "io RdCur"
    IO_READS & l < IO_LINES & !io_wait[l] & !req[IO_NODE][l].valid
  ==>
  begin
    io_wait[l] := true;
    req[IO_NODE][l].valid := true;
    req[IO_NODE][l].op := RD_CUR;
    req[IO_NODE][l].phase := RQ_HOME;
    req[IO_NODE][l].txn := 0;
  end;

  rule "io takes completion"
    io_cmp[l].valid
  ==>
  begin
    assert io_wait[l] "io completion without a read";
    io_wait[l] := false;
    undefine io_cmp[l];
    io_cmp[l].valid := false;
  end;
endruleset;

ruleset l : Line do
  -- every posted write brings a new value, so a lost one shows up
  rule "io WrPosted"
    IO_WRITES & l < IO_LINES & !io_wait[l] & !req[IO_NODE][l].valid
  ==>
  begin
    req[IO_NODE][l].valid := true;
    req[IO_NODE][l].op := WR_POSTED;
    req[IO_NODE][l].phase := RQ_HOME;
    req[IO_NODE][l].txn := 0;
    req[IO_NODE][l].val := 1 - lastw[l];
  end;
endruleset;

------------------------------------------------------------------------
-- home rules

ruleset s : Src; l : Line do
  -- an eviction's CMP waits while a silent home's late completion still
  -- holds the requester's completion slot
  rule "home takes request"
    req[s][l].valid & req[s][l].phase = RQ_HOME &
    (req[s][l].op = CLEAN_EVICT ? !sw_cmp[s][l].valid : !act[l].busy)
  ==>
  begin
    if req[s][l].op = CLEAN_EVICT then
      assert !sw_cmp[s][l].valid "completion slot busy";
      sw_cmp[s][l].valid := true;
      sw_cmp[s][l].op := CMP;
      sw_cmp[s][l].held := true;
    else
      act[l].busy := true;
      act[l].src := s;
      act[l].op := req[s][l].op;
      if req[s][l].op = WR_POSTED then
        act[l].val := req[s][l].val;
      endif;
      for a : Agent do act[l].need[a] := true; endfor;
      act[l].shared := false;
      act[l].err := false;
      act[l].rtxn := req[s][l].txn;
      assert !h_snp[l].valid "home snoop slot busy";
      h_snp[l].valid := true;
      h_snp[l].op := SnoopFor(req[s][l].op);
      h_snp[l].req := s;
      h_snp[l].htag := htag[l];
      h_snp[l].txn := req[s][l].txn;
    endif;
    ClearReq(s, l);
  end;
endruleset;

ruleset a : Agent; l : Line do
  rule "home takes WriteBack"
    h_wb[a][l].valid & !sw_cmp[a][l].valid
  ==>
  begin
    mem[l] := h_wb[a][l].val;
    assert !sw_cmp[a][l].valid "completion slot busy";
    sw_cmp[a][l].valid := true;
    sw_cmp[a][l].op := CMP;
    sw_cmp[a][l].held := true;
    undefine h_wb[a][l];
    h_wb[a][l].valid := false;
  end;

  rule "home takes snoop response"
    h_rsp[a][l].valid
  ==>
  begin
    if !act[l].busy | act[l].need[a] = false | h_rsp[a][l].htag != htag[l] then
      error "snoop response the home does not expect";
    endif;
    act[l].need[a] := false;
    if h_rsp[a][l].op = RSP_I_DATA | h_rsp[a][l].op = RSP_S_DATA then
      mem[l] := h_rsp[a][l].val;
    endif;
    if h_rsp[a][l].op = RSP_S | h_rsp[a][l].op = RSP_S_DATA then
      act[l].shared := true;
    endif;
    undefine h_rsp[a][l];
    h_rsp[a][l].valid := false;
  end;
endruleset;

ruleset l : Line do
  rule "home takes RspFlt"
    h_flt[l].valid
  ==>
  begin
    if !act[l].busy | h_flt[l].htag != htag[l] then
      error "RspFlt the home does not expect";
    endif;
    for a : Agent do
      if h_flt[l].mask[a] then
        assert act[l].need[a] "RspFlt covers an agent already heard";
        act[l].need[a] := false;
      endif;
    endfor;
    undefine h_flt[l];
    h_flt[l].valid := false;
  end;

  rule "home takes RspErr"
    h_err[l].valid
  ==>
  begin
    if !act[l].busy | h_err[l].htag != htag[l] then
      error "RspErr the home does not expect";
    endif;
    for a : Agent do
      if h_err[l].mask[a] then
        assert act[l].need[a] "RspErr covers an agent already heard";
        act[l].need[a] := false;
      endif;
    endfor;
    act[l].err := true;
    undefine h_err[l];
    h_err[l].valid := false;
  end;

  rule "home completes"
    act[l].busy & NoneSet(act[l].need) & HomeOutRoom(l)
  ==>
  begin
    HomeComplete(l);
  end;
endruleset;

------------------------------------------------------------------------
-- switch rules

ruleset a : Agent; l : Line do
  rule "slice Lookup"
    req[a][l].valid & req[a][l].phase = RQ_LOOKUP & LookupReady(a, l)
  ==>
  begin
    Lookup(a, l);
  end;

  rule "slice Complete"
    exists t : Gen do cpl[a][l][t] endexists
  ==>
  var e : TrkOpt; t : Gen;
  begin
    if cpl[a][l][0] then t := 0; else t := 1; endif;
    cpl[a][l][t] := false;
    e := ReqEntry(l, a);
    if e != NUM_TRK then
      if trk[e].txn != t then e := NUM_TRK; endif;
    endif;
    if e = NUM_TRK then
      -- the read ended at its timeout, and the Complete names no open read
      assert SILENT_HOME "Complete without a REQ entry";
    else
      trk[e].completed := true;
      TryClose(e);
    endif;
  end;

  rule "slice Evict done"
    sw_cmp[a][l].valid & sw_cmp[a][l].held
  ==>
  begin
    if way.valid & way.tag = l then
      way.sharers[a] := false;
    endif;
    sw_cmp[a][l].held := false;
  end;

  -- The egress holds tx while its Complete of the same read still waits,
  -- and holds a data message while the switch's DATA_ERR to the agent
  -- waits. Without that hold, a silent home's late data is installed after
  -- its line's way was replaced.
  rule "egress sends completion"
    sw_cmp[a][l].valid & !sw_cmp[a][l].held & LinkRoom(a) &
    (!SWITCH_ERR_FIRST | sw_cmp[a][l].op = CMP |
     forall k : Line do !sw_gen[a][k].valid endforall) &
    !(COMPLETE_AT_TX & (sw_cmp[a][l].op = CMP_DATA | sw_cmp[a][l].op = DATA_ERR) &
      cpl[a][l][sw_cmp[a][l].txn])
  ==>
  var m : LinkMsg;
  begin
    undefine m;
    m.op := sw_cmp[a][l].op;
    m.line := l;
    if m.op = CMP_DATA then
      m.val := sw_cmp[a][l].val;
      m.shared := sw_cmp[a][l].shared;
    endif;
    if m.op = CMP_DATA | m.op = DATA_ERR then
      m.txn := sw_cmp[a][l].txn;
    endif;
    Push(a, m);
    if COMPLETE_AT_TX & (m.op = CMP_DATA | m.op = DATA_ERR) then
      assert !cpl[a][l][m.txn] "second Complete";
      cpl[a][l][m.txn] := true;
    endif;
    undefine sw_cmp[a][l];
    sw_cmp[a][l].valid := false;
  end;

  rule "egress sends switch DATA_ERR"
    sw_gen[a][l].valid & LinkRoom(a) & !cpl[a][l][sw_gen[a][l].txn]
  ==>
  var m : LinkMsg;
  begin
    undefine m;
    m.op := DATA_ERR;
    m.line := l;
    m.txn := sw_gen[a][l].txn;
    Push(a, m);
    assert !cpl[a][l][m.txn] "second Complete";
    cpl[a][l][m.txn] := true;
    undefine sw_gen[a][l];
    sw_gen[a][l].valid := false;
  end;
endruleset;

ruleset a : Agent do
  rule "ingress moves VOQ head"
    !LINK_ON_RELEASE & vnum[a] > 0 &
    req[a][voq[a][0]].phase = RQ_QUEUED
  ==>
  begin
    req[a][voq[a][0]].phase := RQ_HOME;
    if vnum[a] = 2 then
      voq[a][0] := voq[a][1];
    endif;
    vnum[a] := vnum[a] - 1;
    undefine voq[a][vnum[a]];
  end;
endruleset;

ruleset l : Line do
  rule "slice Snoop"
    h_snp[l].valid & SnoopReady(l) &
    (!SnoopNeedsEntry(l) | FreeTrk() != NUM_TRK)
  ==>
  begin
    Snoop(l);
  end;
endruleset;

ruleset a : Agent; e : Trk; g : Gen do
  rule "slice Count"
    cnt[a][e][g].valid
  ==>
  begin
    Count(a, e, g);
  end;

endruleset;

ruleset a : Agent; e : Trk; g : Gen do
  rule "slice BI response"
    bir[a][e][g]
  ==>
  begin
    BiRsp(a, e, g);
  end;
endruleset;

ruleset a : Agent; e : Trk do

  rule "multicast sends copy"
    trk[e].valid & trk[e].pend[a] & LinkRoom(a) & !(blocked & CanBlock(a))
  ==>
  var m : LinkMsg;
  begin
    undefine m;
    m.line := trk[e].line;
    m.trk := e;
    m.gen := trk_gen[e];
    if trk[e].kind = T_BI then
      m.op := BI_SNP;
    else
      m.op := trk[e].sop;
      m.htag := trk[e].shtag;
    endif;
    Push(a, m);
    trk[e].pend[a] := false;
  end;

  -- One expiry per run keeps the cut small. The entry waits on a copy
  -- stuck behind the stalled port, or on an answer to a copy that left.
  rule "tracker timeout"
    TIMEOUTS & !expired_once & CanBlock(a) & trk[e].valid & trk[e].waiting[a] &
    (trk[e].kind = T_BI ? EXPIRE_BI : EXPIRE_REQ) &
    (LATE_ANSWERS ? !trk[e].pend[a] : blocked & trk[e].pend[a])
  ==>
  var l : Line; m : Mask;
  begin
    expired_once := true;
    l := trk[e].line;
    m := trk[e].waiting;
    if trk[e].kind = T_BI then
      -- a sharer may keep the victim, so stop trusting the filter
      broadcast := true;
      for b : Agent do
        if trk[e].waiting[b] & st[b][l] != CI then
          stale[b][l] := true;
        endif;
      endfor;
    else
      assert !h_err[l].valid "error response slot busy";
      h_err[l].valid := true;
      h_err[l].mask := m;
      h_err[l].htag := trk[e].shtag;
    endif;
    -- every missing answer is given up and every unsent copy cancelled. An
    -- answer to a copy that left may carry the line's only dirty data.
    for b : Agent do
      if trk[e].waiting[b] & !trk[e].pend[b] & trk[e].kind != T_BI then
        lost[l] := true;
      endif;
    endfor;
    for b : Agent do
      trk[e].waiting[b] := false;
      trk[e].pend[b] := false;
    endfor;
    TryClose(e);
  end;
endruleset;

-- A REQ entry whose home has not snooped expires once per run, and the
-- requester gets DATA_ERR from the switch. The home keeps the read and may
-- snoop and complete it at any later time.
ruleset e : Trk do
  rule "tracker timeout of a read whose home is silent"
    SILENT_HOME & !expired_once & trk[e].valid & trk[e].kind = T_REQ & !trk[e].seen
  ==>
  var l : Line; r : Agent;
  begin
    expired_once := true;
    l := trk[e].line;
    r := trk[e].req;
    assert !sw_gen[r][l].valid "switch completion slot busy";
    sw_gen[r][l].valid := true;
    sw_gen[r][l].op := DATA_ERR;
    sw_gen[r][l].txn := trk[e].txn;
    trk[e].completed := true;
    TryClose(e);
  end;
endruleset;

-- one credit stall per run keeps the timeout cut small
rule "port withholds snoop credit"
  TIMEOUTS & !LATE_ANSWERS & !blocked & !blocked_once
==>
begin
  blocked := true;
  blocked_once := true;
end;

rule "port returns snoop credit"
  blocked
==>
begin
  blocked := false;
end;

rule "software ends broadcast mode"
  broadcast &
  forall a : Agent do forall l : Line do !stale[a][l] endforall endforall
==>
begin
  broadcast := false;
end;

------------------------------------------------------------------------
-- properties

invariant "single writer"
  forall l : Line do forall a : Agent do forall b : Agent do
    (a != b & (st[a][l] = CE | st[a][l] = CM)) -> !Holds(st[b][l])
  endforall endforall endforall;

-- a dropped late answer with data loses the line's data, which the home
-- reports as an error
invariant "agents hold the last written value"
  forall l : Line do forall a : Agent do
    Holds(st[a][l]) & !lost[l] -> data[a][l] = lastw[l]
  endforall endforall;

invariant "every held line has its sharer bit"
  broadcast |
  forall l : Line do forall a : Agent do
    Holds(st[a][l]) -> Tracked(a, l)
  endforall endforall;

liveness "every transaction drains"
  forall a : Agent do
    lnum[a] = 0 &
    forall l : Line do
      Stable(st[a][l]) & !req[a][l].valid & !sw_cmp[a][l].valid &
      !h_rsp[a][l].valid & !h_wb[a][l].valid & !cpl[a][l][0] & !cpl[a][l][1] &
      !sw_gen[a][l].valid
    endforall &
    forall e : Trk do
      !cnt[a][e][0].valid & !cnt[a][e][1].valid & !bir[a][e][0] & !bir[a][e][1]
    endforall
  endforall &
  forall l : Line do
    !act[l].busy & !req[IO_NODE][l].valid & !io_cmp[l].valid &
    !h_snp[l].valid & !h_flt[l].valid & !h_err[l].valid
  endforall &
  forall e : Trk do !trk[e].valid endforall;

-- corner cases of the requirements
cover "capacity eviction picks the line its own sharer is requesting"
  IO_LINES > 0 | TIMEOUTS | exists e : Trk do
    trk[e].valid & trk[e].kind = T_BI &
    exists a : Agent do
      trk[e].waiting[a] & req[a][trk[e].line].valid & req[a][trk[e].line].phase = RQ_LOOKUP
    endexists
  endexists;

cover "request channel full while a back-invalidate progresses"
  IO_LINES > 0 | TIMEOUTS | SILENT_HOME | exists a : Agent do
    (forall l : Line do req[a][l].valid & req[a][l].phase = RQ_LOOKUP endforall) &
    exists e : Trk do bir[a][e][0] | bir[a][e][1] endexists
  endexists;

cover "multicast copy waits on a port with no credit while its other copy is answered"
  !TIMEOUTS | LATE_ANSWERS | exists e : Trk do
    trk[e].valid & blocked & trk[e].pend[NUM_AGENTS - 1] &
    !trk[e].pend[0] & !trk[e].waiting[0] & trk[e].kind != T_BI
  endexists;

cover "snoop parked behind a read whose own snoop was processed"
  IO_LINES = 0 | exists l : Line do
    h_snp[l].valid &
    exists e : Trk do
      trk[e].valid & trk[e].kind = T_REQ & trk[e].line = l & trk[e].seen & !trk[e].completed
    endexists
  endexists;

cover "snoop reaches a reader before its data and is ordered ahead of it"
  IO_LINES = 0 | exists a : Agent do exists l : Line do
    st[a][l] = CIS_D & lnum[a] > 0 & link[a][0].line = l &
    (link[a][0].op = SNP_INV | link[a][0].op = SNP_CUR)
  endexists endexists;

cover "tracker timeout answers the home with RspErr"
  !TIMEOUTS | !EXPIRE_REQ | exists l : Line do h_err[l].valid endexists;

cover "BI timeout puts the filter in broadcast mode with a stale line held"
  !TIMEOUTS | !EXPIRE_BI | exists a : Agent do exists l : Line do stale[a][l] & Holds(st[a][l]) endexists endexists;

cover "late snoop answer held while its entry is closed or reopened"
  !(TIMEOUTS & LATE_ANSWERS & EXPIRE_REQ) | exists a : Agent do exists e : Trk do exists g : Gen do
    cnt[a][e][g].valid & !(trk[e].valid & trk_gen[e] = g)
  endexists endexists endexists;

cover "late BI response in flight while its entry is closed or reopened"
  !(TIMEOUTS & LATE_ANSWERS & EXPIRE_BI) | exists a : Agent do exists e : Trk do exists g : Gen do
    bir[a][e][g] & !(trk[e].valid & trk_gen[e] = g)
  endexists endexists endexists;

cover "expired entry reopened while a late answer is still out"
  !(TIMEOUTS & LATE_ANSWERS & EXPIRE_REQ) | exists e : Trk do exists a : Agent do
    trk[e].valid & cnt[a][e][1 - trk_gen[e]].valid
  endexists endexists;

cover "Lookup waits for the requester's own snoop response"
  IO_LINES = 0 | exists a : Agent do exists l : Line do
    req[a][l].valid & req[a][l].phase = RQ_LOOKUP & AwaitsFrom(a, l) &
    !HasKind(l, T_REQ) & !HasKind(l, T_BI)
  endexists endexists;

cover "late snoop of a silent home's read while the requester's next read is open"
  !SILENT_HOME | exists l : Line do
    h_snp[l].valid & h_snp[l].req != IO_NODE &
    exists e : Trk do
      trk[e].valid & trk[e].kind = T_REQ & trk[e].line = l & trk[e].req = h_snp[l].req &
      trk[e].txn != h_snp[l].txn
    endexists
  endexists;
