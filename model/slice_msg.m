-- ============================================================================
-- slice_msg.m : slice miss handling as messages
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  REQS     : 2;
  SLOTS    : 2;
  LINES    : 2;
  WAYS     : 2;
  MSHRS    : 2;
  PENDS    : 2;
  WBBS     : 2;
  BYTES    : 2;
  OPS      : 3;
  EVENTS   : OPS+1;
  UNDEF    : EVENTS+1;
  MEM_ERRS : 1;

  -- Set to true to hide every superseded write-back entry from lookups
  HIDE_SUPERSEDED : false;

  -- Set to true to let a way lock block the replays of its own MSHR
  OWN_LOCK_BLOCKS : false;

  -- Set to true to check that every reachable state can end its run, in a
  -- pass that needs more than the usual time limit
  CHECK_ENDS      : false;

type
  ReqId   : 0..REQS-1;
  SlotId  : 0..SLOTS-1;
  LineId  : scalarset(LINES);
  WayId   : 0..WAYS-1;
  MshrId  : scalarset(MSHRS);
  PendId  : 0..PENDS-1;
  WbbId   : scalarset(WBBS);
  ByteId  : 0..BYTES-1;
  Val     : 0..EVENTS;
  Count   : 0..EVENTS;
  Mark    : 0..UNDEF;

  Mask    : array [ByteId] of boolean;

  -- The MSHR a replay belongs to (none for a new request)
  Owner   : record
    replay : boolean;
    mshr   : MshrId;
  end;
  Data    : array [ByteId] of Val;

  Op      : enum { RD, WR, CONS, BRD, BWR };

  -- Request kinds a requester can issue (byte writes: byte 0, bypass byte 1)
  Ask     : enum { A_RD, A_CONS, A_BRD, A_WR_LINE, A_WR_BYTE, A_BWR_LINE,
                   A_BWR_BYTE };

  -- Outcome of one lookup
  Plan    : enum { P_STALL, P_PARK, P_HIT_READ, P_HIT_CONS, P_HIT_WRITE,
                   P_HIT_DROP, P_BUF_READ, P_BUF_INSTALL, P_MISS, P_INSTALL,
                   P_BYP_WRITE };

  Request : record
    valid : boolean;
    taken : boolean;
    op    : Op;
    line  : LineId;
    mask  : Mask;
    value : Val;
    first : Count;
    errok : boolean;
  end;

  Way : record
    valid  : boolean;
    line   : LineId;
    dirty  : boolean;
    poison : boolean;
    data   : Data;
  end;

  MshrState : enum { M_FREE, M_WAIT, M_REPLAY };

  Mshr : record
    state    : MshrState;
    line     : LineId;
    req      : ReqId;
    slot     : SlotId;
    ovl_mask : Mask;
    ovl_data : Data;
    locked   : boolean;
    way      : WayId;
  end;

  Pend : record
    valid : boolean;
    mshr  : MshrId;
    req   : ReqId;
    slot  : SlotId;
  end;

  WbbState : enum { E_FREE, E_WAIT, E_FLIGHT };

  Wbb : record
    state : WbbState;
    line  : LineId;
    mask  : Mask;
    data  : Data;
  end;

  -- Memory read channel, one per MSHR (the MSHR number is the read ID)
  RdState : enum { R_NONE, R_REQ, R_RESP };

  MemRd : record
    state : RdState;
    line  : LineId;
    data  : Data;
    err   : boolean;
  end;

  -- Memory write channel, one per write-back entry (the entry is the ID)
  WrState : enum { W_NONE, W_REQ, W_RESP };

  MemWr : record
    state : WrState;
    line  : LineId;
    mask  : Mask;
    data  : Data;
  end;

var
  -- Requesters
  req       : array [ReqId] of array [SlotId] of Request;
  older     : array [ReqId] of SlotId;
  issued    : Count;
  writes    : Count;
  mem_errs  : 0..MEM_ERRS;

  -- Slice
  way       : array [WayId] of Way;
  mshr      : array [MshrId] of Mshr;
  pend      : array [PendId] of Pend;
  wbb       : array [WbbId] of Wbb;

  -- Memory and its channels
  mem       : array [LineId] of Data;
  rd        : array [MshrId] of MemRd;
  wr        : array [WbbId] of MemWr;

  -- Reference: per line, the writes and consumes in the order performed
  performed : array [LineId] of Count;
  history   : array [LineId] of array [1..EVENTS] of Mark;
  wmask     : array [1..EVENTS] of Mask;
  poisoned  : array [LineId] of boolean;

-- ============================================================================
-- Reference model
-- ============================================================================

-- Value of one byte after the first k performed events of a line
-- (UNDEF after a consume)
function Golden(l : LineId; k : Count; b : ByteId) : Mark;
var i : Count;
begin
  i := k;
  while i > 0 do
    if history[l][i] = UNDEF then
      return UNDEF;
    endif;
    if wmask[history[l][i]][b] then
      return history[l][i];
    endif;
    i := i - 1;
  end;
  return 0;
end;

function Matches(l : LineId; k : Count; d : Data) : boolean;
var g : Mark;
begin
  for b : ByteId do
    g := Golden(l, k, b);
    if g != UNDEF & g != d[b] then
      return false;
    endif;
  end;
  return true;
end;

procedure Perform(l : LineId; mark : Mark);
begin
  assert performed[l] < EVENTS "more events than requests";
  performed[l] := performed[l] + 1;
  history[l][performed[l]] := mark;
  poisoned[l] := false;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function Full(m : Mask) : boolean;
begin
  return forall b : ByteId do m[b] end;
end;

-- Ways a requester may allocate in: requester 1 has a one-way partition
function InPart(r : ReqId; w : WayId) : boolean;
begin
  return r = 0 | w = 0;
end;

function HitWay(l : LineId) : WayId;
begin
  for w : WayId do
    if way[w].valid & way[w].line = l then
      return w;
    endif;
  end;
  error "no hit way";
end;

function IsHit(l : LineId) : boolean;
begin
  return exists w : WayId do way[w].valid & way[w].line = l end;
end;

function LiveMshr(l : LineId) : boolean;
begin
  return exists m : MshrId do mshr[m].state != M_FREE & mshr[m].line = l end;
end;

function MshrOf(l : LineId) : MshrId;
begin
  for m : MshrId do
    if mshr[m].state != M_FREE & mshr[m].line = l then
      return m;
    endif;
  end;
  error "no MSHR of line";
end;

function FreeMshr() : boolean;
begin
  return exists m : MshrId do mshr[m].state = M_FREE end;
end;

function FreePend() : boolean;
begin
  return exists p : PendId do !pend[p].valid end;
end;

-- Entry of line l in the given state, if any
function HasEntry(l : LineId; s : WbbState) : boolean;
begin
  return exists e : WbbId do wbb[e].state = s & wbb[e].line = l end;
end;

function EntryOf(l : LineId; s : WbbState) : WbbId;
begin
  for e : WbbId do
    if wbb[e].state = s & wbb[e].line = l then
      return e;
    endif;
  end;
  error "no entry";
end;

-- A write of line l can enter the buffer (merge or a free entry)
function WbbRoom(l : LineId) : boolean;
begin
  return HasEntry(l, E_WAIT) | exists e : WbbId do wbb[e].state = E_FREE end;
end;

-- The in-flight entry of l is hidden when a newer waiting entry supersedes it
function Visible(e : WbbId) : boolean;
var l : LineId;
begin
  if wbb[e].state != E_FLIGHT then
    return wbb[e].state = E_WAIT;
  endif;
  l := wbb[e].line;
  if !HasEntry(l, E_WAIT) then
    return true;
  endif;
  if HIDE_SUPERSEDED then
    return false;
  endif;
  return !Full(wbb[EntryOf(l, E_WAIT)].mask);
end;

function IsOwn(m : MshrId; own : Owner) : boolean;
begin
  return own.replay & own.mshr = m;
end;

function OwnerOf(m : MshrId) : Owner;
var own : Owner;
begin
  own.replay := true;
  own.mshr := m;
  return own;
end;

function NoOwner() : Owner;
var own : Owner;
begin
  undefine own;
  own.replay := false;
  return own;
end;

-- Way w is locked by an MSHR other than the owner
function LockedFor(w : WayId; own : Owner) : boolean;
begin
  return exists m : MshrId do
    mshr[m].state != M_FREE & mshr[m].locked & mshr[m].way = w &
    (OWN_LOCK_BLOCKS | !IsOwn(m, own))
  end;
end;

-- Legal victim: in the partition, not locked, an invalid way first
function VictimOk(r : ReqId; w : WayId; own : Owner) : boolean;
var l : LineId;
begin
  if !InPart(r, w) | LockedFor(w, own) then
    return false;
  endif;
  if way[w].valid & exists v : WayId do
       InPart(r, v) & !way[v].valid & !LockedFor(v, own) end then
    return false;
  endif;
  if way[w].valid & way[w].dirty & !way[w].poison then
    return WbbRoom(way[w].line);
  endif;
  return true;
end;

-- ============================================================================
-- Write-back buffer actions
-- ============================================================================

procedure WbbWrite(l : LineId; m : Mask; d : Data);
var e : WbbId;
begin
  if HasEntry(l, E_WAIT) then
    e := EntryOf(l, E_WAIT);
  else
    for f : WbbId do
      if wbb[f].state = E_FREE then
        e := f;
      endif;
    end;
    wbb[e].state := E_WAIT;
    wbb[e].line := l;
    for b : ByteId do
      wbb[e].mask[b] := false;
      wbb[e].data[b] := 0;
    end;
  endif;
  for b : ByteId do
    if m[b] then
      wbb[e].mask[b] := true;
      wbb[e].data[b] := d[b];
    endif;
  end;
end;

procedure Evict(w : WayId);
var full : Mask;
begin
  if way[w].valid & way[w].dirty then
    assert !way[w].poison "dirty poisoned line";
    for b : ByteId do full[b] := true; end;
    WbbWrite(way[w].line, full, way[w].data);
  endif;
  undefine way[w];
  way[w].valid := false;
end;

-- Visible buffer bytes of line l, oldest entry first
procedure Overlay(l : LineId; var m : Mask; var d : Data);
begin
  for b : ByteId do m[b] := false; d[b] := 0; end;
  for pass : 0..1 do
    for e : WbbId do
      if wbb[e].state != E_FREE & wbb[e].line = l & Visible(e) &
         ((pass = 0 & wbb[e].state = E_FLIGHT) |
          (pass = 1 & wbb[e].state = E_WAIT)) then
        for b : ByteId do
          if wbb[e].mask[b] then
            m[b] := true;
            d[b] := wbb[e].data[b];
          endif;
        end;
      endif;
    end;
  end;
end;

function OverlayMask(l : LineId) : Mask;
var m : Mask; d : Data;
begin
  Overlay(l, m, d);
  return m;
end;

-- ============================================================================
-- Answers
-- ============================================================================

procedure Answer(r : ReqId; s : SlotId; d : Data; err : boolean);
var q : Request;
begin
  q := req[r][s];
  assert q.valid & q.taken "answer to no request";

  switch q.op
  case RD, BRD, CONS:
    if err then
      assert q.errok | poisoned[q.line] "error answer without a failed fill";
    else
      assert exists k : Count do
               k >= q.first & k <= performed[q.line] & Matches(q.line, k, d)
             end "read returned a value that was never the latest";
    endif;
    if q.op = CONS then
      Perform(q.line, UNDEF);
    endif;
  case WR, BWR:
    assert !err "error answer to a write";
    Perform(q.line, q.value);
  endswitch;

  undefine req[r][s];
  req[r][s].valid := false;
end;

procedure AnswerWrite(r : ReqId; s : SlotId);
var d : Data;
begin
  for b : ByteId do d[b] := 0; end;
  Answer(r, s, d, false);
end;

-- ============================================================================
-- Lookup: new requests and replays
-- ============================================================================

function Decide(r : ReqId; s : SlotId; own : Owner; v : WayId) : Plan;
var q : Request; w : WayId;
begin
  q := req[r][s];

  if LiveMshr(q.line) & !IsOwn(MshrOf(q.line), own) then
    return FreePend() ? P_PARK : P_STALL;
  endif;

  if IsHit(q.line) then
    w := HitWay(q.line);
    switch q.op
    case RD, BRD:
      return P_HIT_READ;
    case CONS:
      return P_HIT_CONS;
    else
      if way[w].poison & !Full(q.mask) then
        return WbbRoom(q.line) ? P_HIT_DROP : P_STALL;
      endif;
      return P_HIT_WRITE;
    endswitch;
  endif;

  switch q.op
  case RD, BRD, CONS:
    if Full(OverlayMask(q.line)) then
      return P_BUF_READ;
    endif;
  case WR:
    if Full(q.mask) then
      return VictimOk(r, v, own) ? P_INSTALL : P_STALL;
    endif;
    if Full(OverlayMask(q.line)) then
      return VictimOk(r, v, own) ? P_BUF_INSTALL : P_STALL;
    endif;
  case BWR:
    return WbbRoom(q.line) ? P_BYP_WRITE : P_STALL;
  endswitch;

  return (own.replay | FreeMshr()) ? P_MISS : P_STALL;
end;

procedure Install(w : WayId; l : LineId; d : Data; poison : boolean;
                  dirty : boolean);
begin
  Evict(w);
  way[w].valid := true;
  way[w].line := l;
  way[w].data := d;
  way[w].poison := poison;
  way[w].dirty := dirty;
end;

procedure Arm(m : MshrId; r : ReqId; s : SlotId);
var l : LineId;
begin
  l := req[r][s].line;
  assert rd[m].state = R_NONE "memory read already in flight";
  mshr[m].state := M_WAIT;
  mshr[m].line := l;
  mshr[m].req := r;
  mshr[m].slot := s;
  mshr[m].locked := false;
  undefine mshr[m].way;
  Overlay(l, mshr[m].ovl_mask, mshr[m].ovl_data);
  rd[m].state := R_REQ;
  rd[m].line := l;
end;

procedure Lookup(r : ReqId; s : SlotId; own : Owner; v : WayId);
var q : Request; w : WayId; d : Data; m : Mask; p : PendId; n : MshrId;
begin
  q := req[r][s];
  switch Decide(r, s, own, v)
  case P_STALL:
    error "lookup issued while stalled";

  case P_PARK:
    p := 0;
    while pend[p].valid do p := p + 1; end;
    pend[p].valid := true;
    pend[p].mshr := MshrOf(q.line);
    pend[p].req := r;
    pend[p].slot := s;

  case P_HIT_READ:
    w := HitWay(q.line);
    Answer(r, s, way[w].data, way[w].poison);

  case P_HIT_CONS:
    w := HitWay(q.line);
    d := way[w].data;
    Answer(r, s, d, way[w].poison);
    undefine way[w];
    way[w].valid := false;

  case P_HIT_WRITE:
    w := HitWay(q.line);
    for b : ByteId do
      if q.mask[b] then way[w].data[b] := q.value; endif;
    end;
    way[w].dirty := true;
    way[w].poison := false;
    AnswerWrite(r, s);

  case P_HIT_DROP:
    w := HitWay(q.line);
    undefine way[w];
    way[w].valid := false;
    for b : ByteId do d[b] := q.value; end;
    WbbWrite(q.line, q.mask, d);
    AnswerWrite(r, s);

  case P_BUF_READ:
    Overlay(q.line, m, d);
    Answer(r, s, d, false);

  case P_INSTALL, P_BUF_INSTALL:
    Overlay(q.line, m, d);
    for b : ByteId do
      if q.mask[b] then d[b] := q.value; endif;
    end;
    Install(v, q.line, d, false, true);
    AnswerWrite(r, s);

  case P_BYP_WRITE:
    for b : ByteId do d[b] := q.value; end;
    WbbWrite(q.line, q.mask, d);
    AnswerWrite(r, s);

  case P_MISS:
    if !own.replay then
      for f : MshrId do
        if mshr[f].state = M_FREE then
          n := f;
        endif;
      end;
      Arm(n, r, s);
    else
      Arm(own.mshr, r, s);
    endif;
  endswitch;
end;

-- ============================================================================
-- Pending list
-- ============================================================================

function HasPend(m : MshrId) : boolean;
begin
  return exists p : PendId do pend[p].valid & pend[p].mshr = m end;
end;

function HeadPend(m : MshrId) : PendId;
begin
  for p : PendId do
    if pend[p].valid & pend[p].mshr = m then
      return p;
    endif;
  end;
  error "empty pending list";
end;

-- Remove entry p, keeping the others in arrival order
procedure Unpark(p : PendId);
begin
  for i : PendId do
    if i >= p & i < PENDS-1 then
      pend[i] := pend[i+1];
    endif;
  end;
  undefine pend[PENDS-1];
  pend[PENDS-1].valid := false;
end;

procedure Release(m : MshrId);
begin
  if HasPend(m) then
    mshr[m].state := M_REPLAY;
  else
    undefine mshr[m];
    mshr[m].state := M_FREE;
  endif;
end;

-- ============================================================================
-- Start state
-- ============================================================================

procedure Reset();
begin
  for r : ReqId do
    for s : SlotId do
      undefine req[r][s];
      req[r][s].valid := false;
    end;
    older[r] := 0;
  end;
  issued := 0;
  writes := 0;
  mem_errs := 0;
  for w : WayId do
    undefine way[w];
    way[w].valid := false;
  end;
  for m : MshrId do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    undefine rd[m];
    rd[m].state := R_NONE;
  end;
  for p : PendId do
    undefine pend[p];
    pend[p].valid := false;
  end;
  for e : WbbId do
    undefine wbb[e];
    wbb[e].state := E_FREE;
    undefine wr[e];
    wr[e].state := W_NONE;
  end;
  for l : LineId do
    for b : ByteId do mem[l][b] := 0; end;
    performed[l] := 0;
    undefine history[l];
    poisoned[l] := false;
  end;
  undefine wmask;
end;

startstate "empty"
  Reset();
end;

-- One dirty line already written, so that short runs reach evictions
ruleset l : LineId; w : WayId do
  startstate "one dirty line"
    Reset();
    writes := 1;
    wmask[1][0] := true;
    wmask[1][1] := true;
    performed[l] := 1;
    history[l][1] := 1;
    way[w].valid := true;
    way[w].line := l;
    way[w].dirty := true;
    way[w].poison := false;
    way[w].data[0] := 1;
    way[w].data[1] := 1;
  end;
end;

-- ============================================================================
-- Requesters
-- ============================================================================

ruleset r : ReqId; a : Ask; l : LineId do
  rule "issue"
    issued < OPS & (!req[r][0].valid | !req[r][1].valid)
  ==>
  var s : SlotId; o : Op;
  begin
    s := req[r][0].valid ? 1 : 0;
    older[r] := req[r][1-s].valid ? 1-s : s;
    switch a
    case A_RD:                 o := RD;
    case A_CONS:               o := CONS;
    case A_BRD:                o := BRD;
    case A_WR_LINE, A_WR_BYTE: o := WR;
    else                       o := BWR;
    endswitch;
    issued := issued + 1;
    req[r][s].valid := true;
    req[r][s].taken := false;
    req[r][s].op := o;
    req[r][s].line := l;
    req[r][s].first := performed[l];
    req[r][s].errok := false;
    for b : ByteId do
      req[r][s].mask[b] := a = A_WR_LINE | a = A_BWR_LINE |
                           (a = A_WR_BYTE & b = 0) | (a = A_BWR_BYTE & b = 1);
    end;
    if o = WR | o = BWR then
      writes := writes + 1;
      req[r][s].value := writes;
      wmask[writes] := req[r][s].mask;
    else
      req[r][s].value := 0;
    endif;
  end;
end;

-- Head of a requester's path: its oldest request not yet taken
function IsHead(r : ReqId; s : SlotId) : boolean;
begin
  return req[r][s].valid & !req[r][s].taken &
         !(req[r][1-s].valid & !req[r][1-s].taken & older[r] = 1-s);
end;

ruleset r : ReqId; s : SlotId; v : WayId do
  rule "lookup"
    IsHead(r, s) & Decide(r, s, NoOwner(), v) != P_STALL
  ==>
  begin
    req[r][s].taken := true;
    Lookup(r, s, NoOwner(), v);
  end;
end;

-- ============================================================================
-- Memory
-- ============================================================================

ruleset m : MshrId; e : boolean do
  rule "memory read"
    rd[m].state = R_REQ & (!e | mem_errs < MEM_ERRS)
  ==>
  begin
    rd[m].state := R_RESP;
    rd[m].data := mem[rd[m].line];
    rd[m].err := e;
    if e then
      mem_errs := mem_errs + 1;
    endif;
  end;
end;

ruleset e : WbbId do
  rule "memory write"
    wr[e].state = W_REQ
  ==>
  begin
    for b : ByteId do
      if wr[e].mask[b] then
        mem[wr[e].line][b] := wr[e].data[b];
      endif;
    end;
    wr[e].state := W_RESP;
  end;
end;

-- ============================================================================
-- Slice: write-back buffer
-- ============================================================================

ruleset e : WbbId do
  rule "write-back send"
    wbb[e].state = E_WAIT & !HasEntry(wbb[e].line, E_FLIGHT)
  ==>
  begin
    assert wr[e].state = W_NONE "write ID in use";
    wbb[e].state := E_FLIGHT;
    wr[e].state := W_REQ;
    wr[e].line := wbb[e].line;
    wr[e].mask := wbb[e].mask;
    wr[e].data := wbb[e].data;
  end;

  rule "write-back response"
    wr[e].state = W_RESP
  ==>
  begin
    assert wbb[e].state = E_FLIGHT & wbb[e].line = wr[e].line
      "B response to an entry not in flight";
    undefine wbb[e];
    wbb[e].state := E_FREE;
    undefine wr[e];
    wr[e].state := W_NONE;
  end;
end;

-- ============================================================================
-- Slice: fills
-- ============================================================================

function FillOk(m : MshrId; v : WayId) : boolean;
var r : ReqId; s : SlotId;
begin
  if mshr[m].state != M_WAIT then
    return true;
  endif;
  r := mshr[m].req;
  s := mshr[m].slot;
  switch req[r][s].op
  case RD:
    return VictimOk(r, v, OwnerOf(m));
  case WR:
    return rd[m].err ? WbbRoom(mshr[m].line) : VictimOk(r, v, OwnerOf(m));
  else
    return true;
  endswitch;
end;

ruleset m : MshrId; v : WayId do
  rule "fill"
    rd[m].state = R_RESP & FillOk(m, v)
  ==>
  var r : ReqId; s : SlotId; l : LineId; q : Request; fill : Data;
      err : boolean; d : Data; p : PendId; more : boolean;
  begin
    assert mshr[m].state = M_WAIT & mshr[m].line = rd[m].line
      "fill to an MSHR that is not waiting";
    r := mshr[m].req;
    s := mshr[m].slot;
    q := req[r][s];
    l := mshr[m].line;
    err := rd[m].err;

    -- Memory data under the buffer bytes captured at lookup
    for b : ByteId do
      fill[b] := mshr[m].ovl_mask[b] ? mshr[m].ovl_data[b] : rd[m].data[b];
    end;
    undefine rd[m];
    rd[m].state := R_NONE;

    if err then
      poisoned[l] := true;
      for i : ReqId do
        for j : SlotId do
          if req[i][j].valid & req[i][j].line = l then
            req[i][j].errok := true;
          endif;
        end;
      end;
    endif;

    switch q.op
    case RD:
      Install(v, l, fill, err, false);
      mshr[m].locked := true;
      mshr[m].way := v;
      Answer(r, s, fill, err);

    case WR:
      if err then
        for b : ByteId do d[b] := q.value; end;
        WbbWrite(l, q.mask, d);
      else
        for b : ByteId do
          if q.mask[b] then fill[b] := q.value; endif;
        end;
        Install(v, l, fill, false, true);
        mshr[m].locked := true;
        mshr[m].way := v;
      endif;
      AnswerWrite(r, s);

    case BRD, CONS:
      -- No install: parked reads take the fill data up to the first
      -- parked write or consume
      Answer(r, s, fill, err);
      more := true;
      while more & HasPend(m) do
        p := HeadPend(m);
        if req[pend[p].req][pend[p].slot].op = RD |
           req[pend[p].req][pend[p].slot].op = BRD then
          Answer(pend[p].req, pend[p].slot, fill, err);
          Unpark(p);
        else
          more := false;
        endif;
      end;

    else
      error "fill for a request that never misses";
    endswitch;

    Release(m);
  end;
end;

-- ============================================================================
-- Slice: replays
-- ============================================================================

ruleset m : MshrId; v : WayId do
  rule "replay"
    mshr[m].state = M_REPLAY &
    Decide(pend[HeadPend(m)].req, pend[HeadPend(m)].slot, OwnerOf(m), v) != P_STALL
  ==>
  var p : PendId; r : ReqId; s : SlotId;
  begin
    p := HeadPend(m);
    r := pend[p].req;
    s := pend[p].slot;
    Unpark(p);
    Lookup(r, s, OwnerOf(m), v);
    if mshr[m].state = M_REPLAY & !HasPend(m) then
      undefine mshr[m];
      mshr[m].state := M_FREE;
    endif;
  end;
end;

-- ============================================================================
-- End of a run
-- ============================================================================

function Idle() : boolean;
begin
  return (forall r : ReqId do forall s : SlotId do !req[r][s].valid end end) &
         (forall m : MshrId do mshr[m].state = M_FREE & rd[m].state = R_NONE end) &
         (forall p : PendId do !pend[p].valid end) &
         (forall e : WbbId do wbb[e].state = E_FREE & wr[e].state = W_NONE end);
end;

-- Every request issued and answered, everything drained: compare the
-- contents with the reference, then start again
rule "finish"
  issued = OPS & Idle()
==>
var g : Mark; w : WayId; have : Val;
begin
  for l : LineId do
    for b : ByteId do
      g := Golden(l, performed[l], b);
      if IsHit(l) & !way[HitWay(l)].poison then
        have := way[HitWay(l)].data[b];
      else
        have := mem[l][b];
      endif;
      assert g = UNDEF | g = have "final contents differ from the reference";
    end;
  end;
  Reset();
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one MSHR per line"
  forall m : MshrId do forall n : MshrId do
    (m != n & mshr[m].state != M_FREE & mshr[n].state != M_FREE)
      -> mshr[m].line != mshr[n].line
  end end;

invariant "one way per line"
  forall v : WayId do forall w : WayId do
    (v != w & way[v].valid & way[w].valid) -> way[v].line != way[w].line
  end end;

invariant "poisoned lines are clean"
  forall w : WayId do (way[w].valid & way[w].poison) -> !way[w].dirty end;

invariant "at most one entry in flight and one waiting per line"
  forall e : WbbId do forall f : WbbId do
    (e != f & wbb[e].state != E_FREE & wbb[f].state != E_FREE &
     wbb[e].line = wbb[f].line) -> wbb[e].state != wbb[f].state
  end end;

invariant "pending entries belong to live MSHRs"
  forall p : PendId do
    pend[p].valid -> (mshr[pend[p].mshr].state != M_FREE &
                      mshr[pend[p].mshr].line =
                        req[pend[p].req][pend[p].slot].line)
  end;

invariant "replaying MSHRs have a pending list"
  forall m : MshrId do mshr[m].state = M_REPLAY -> HasPend(m) end;

invariant "every request held exactly once"
  forall r : ReqId do forall s : SlotId do
    (req[r][s].valid & req[r][s].taken) ->
      ((exists m : MshrId do mshr[m].state = M_WAIT & mshr[m].req = r &
                             mshr[m].slot = s end) !=
       (exists p : PendId do pend[p].valid & pend[p].req = r &
                             pend[p].slot = s end))
  end end;

invariant "no request parked twice"
  forall p : PendId do forall q : PendId do
    (p != q & pend[p].valid & pend[q].valid) ->
      !(pend[p].req = pend[q].req & pend[p].slot = pend[q].slot)
  end end;

liveness "every run can end"
  !CHECK_ENDS | (issued = OPS & Idle());
