-- ============================================================================
-- slice_pipe.m : slice tag pipeline, cycle by cycle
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
  -- Requests of set 0 in a run, one fewer with an uncorrectable word
  OPS      : 3;
  EVENTS   : OPS+2;
  UNDEF    : EVENTS+1;
  MEM_ERRS : 1;
  ERRS     : 1;
  RSPQ     : 2;

  -- Correction queue of the slice
  FIXQ     : 8;

  -- Each check runs one plan. Plans 0 to 3 have OPS requests of set 0 and
  -- no op of another set. Plans 4 to 7 have OPS-1 host requests and a burst
  -- of OTHERS ops of other sets, enough to fill the queue and meet its
  -- reservation limit. Even plans below 8 meet a flipped bit and odd ones
  -- an uncorrectable word, and the first request of a run reads in plans
  -- 0, 1, 4 and 5 and writes in plans 2, 3, 6 and 7. Plan 8 has MIXED
  -- requests of set 0 and CROSS requests of other sets through the issue
  -- windows beside the burst, with no data or memory error.
  PLANS    : 9;
  PLAN     : 0;
  OTHERS   : 8;
  MIXED    : 2;
  CROSS    : 1;

  -- Issue window entries per class
  WINDOW   : 2;

  -- Data left in a byte by a merge over an uncorrectable word, which no
  -- write ever takes (writes take 1 to OPS)
  GARBAGE  : EVENTS;

  -- Pipeline stages, counted as ops issued that many cycles back. Compare
  -- acts in stage 3 and the correction push in stage 6, and the set stays
  -- interlocked up to stage 8.
  STAGE_CMP  : 3;
  STAGE_PUSH : 6;
  STAGE_LAST : 8;

  -- A tag write or late data write takes the port slots of the op issued
  -- this many cycles later
  SLOT_AHEAD : 4;

  -- Write-back buffer and way lock rules as settled in the message model
  HIDE_SUPERSEDED : false;
  OWN_LOCK_BLOCKS : false;

  -- Set to true to check that every reachable state can end its run, in a
  -- pass that needs more than the usual time limit
  CHECK_ENDS      : false;

  -- Set to false to issue correction writes last, without the set hold
  ECC_HOLD        : true;

  -- Set to false to push corrections without an entry reserved at issue
  FIX_RESERVE     : true;

  -- Set to true to merge a partial write into a line whose data word is
  -- uncorrectable and clear its poison, as for a good line
  MERGE_OVER_BAD  : false;

type
  ReqId   : 0..REQS-1;
  SetId   : 0..1;
  SlotId  : 0..SLOTS-1;
  LineId  : scalarset(LINES);
  WayId   : 0..WAYS-1;
  MshrId  : 0..MSHRS-1;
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

  -- Port use of an op of another set in plan 8. A partial write takes the
  -- same slots as a full-line write for every op of plan 8.
  Template : enum { T_READ, T_WRITE };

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
    flip   : boolean;
    bad    : boolean;
    found  : boolean;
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
    serve    : boolean;
    fdata    : Data;
    ferr     : boolean;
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

  -- Correction write: corrected data, or poison for the way
  Fix : record
    set    : SetId;
    way    : WayId;
    poison : boolean;
    data   : Data;
    line   : LineId;
  end;

  -- Issue window entry. An entry of set 0 points at its request slot, and an
  -- entry of set 1 carries the port use of its op. A stash entry has waited
  -- once its age reaches STASH_WAIT, and a host entry once it reaches
  -- AGE_LIMIT.
  Entry : record
    valid  : boolean;
    set    : SetId;
    slot   : SlotId;
    tmpl   : Template;
    waited : boolean;
  end;

  -- Op in one pipeline stage. Set 0 holds the lines. Set 1 stands for every
  -- other set, each op of which (K_OTHER) visits a set of its own with no op
  -- in flight and no correction queued, and finds a word to correct. The set
  -- interlock admits one op of set 0 at a time.
  Kind : enum { K_REQ, K_REPLAY, K_FILL, K_FIX, K_OTHER, K_PAST };

  PipeOp : record
    valid  : boolean;
    kind   : Kind;
    set    : SetId;
    req    : ReqId;
    slot   : SlotId;
    mshr   : MshrId;
    push   : boolean;
    fix    : Fix;
    tag_wr : boolean;
    late   : boolean;
    wbb    : boolean;
  end;


var
  -- Pipeline, correction queue and the ops of other sets
  pipe      : array [1..STAGE_LAST] of PipeOp;
  owed      : boolean;
  claim     : boolean;
  host_claim : boolean;

  -- Entry of set 1 held by its own set in the cycle being issued, false
  -- between clock rules
  aside     : boolean;
  fixq      : array [0..FIXQ-1] of Fix;
  fixn      : 0..FIXQ;
  fix_busy  : boolean;
  others    : 0..OTHERS;
  rspq      : 0..RSPQ;
  errs      : 0..ERRS;
  spent     : 0..1;
  turn      : ReqId;

  -- Requesters
  req       : array [ReqId] of array [SlotId] of Request;
  older     : array [ReqId] of SlotId;
  win       : array [ReqId] of array [0..WINDOW-1] of Entry;
  cross     : 0..CROSS;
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

function IsWrite(o : Op) : boolean;
begin
  return o = WR | o = BWR;
end;

function EntryWrites(r : ReqId; i : 0..WINDOW-1) : boolean;
begin
  if win[r][i].set = 0 then
    return IsWrite(req[r][win[r][i].slot].op);
  endif;
  return win[r][i].tmpl != T_READ;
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

-- Bytes of a write that the line cannot take, over the bytes of an older
-- entry of the line in flight
procedure PutMasked(l : LineId; m : Mask; v : Val);
var e : WbbId; pm : Mask; d : Data;
begin
  for b : ByteId do
    pm[b] := m[b];
    d[b] := v;
  end;
  if !HasEntry(l, E_WAIT) & HasEntry(l, E_FLIGHT) then
    e := EntryOf(l, E_FLIGHT);
    for b : ByteId do
      if !m[b] & wbb[e].mask[b] then
        pm[b] := true;
        d[b] := wbb[e].data[b];
      endif;
    end;
  endif;
  WbbWrite(l, pm, d);
end;

procedure Evict(w : WayId);
var full : Mask;
begin
  if way[w].valid & way[w].dirty then
    assert !way[w].poison "dirty poisoned line";
    if way[w].bad then
      -- The victim read finds the word, and the dirty bytes are lost
      Perform(way[w].line, UNDEF);
    else
      for b : ByteId do full[b] := true; end;
      WbbWrite(way[w].line, full, way[w].data);
    endif;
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
  assert rspq < RSPQ "response queue overflow";
  assert !(req[r][1-s].valid & older[r] = 1-s & req[r][1-s].line = q.line)
    "request answered ahead of an older request of its line";
  rspq := rspq + 1;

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
  older[r] := 0;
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

-- Correction of the op at the compare stage, pushed at its last stage
procedure Schedule(w : WayId; poison : boolean; d : Data);
begin
  pipe[STAGE_CMP].push := true;
  pipe[STAGE_CMP].fix.set := 0;
  pipe[STAGE_CMP].fix.way := w;
  pipe[STAGE_CMP].fix.poison := poison;
  pipe[STAGE_CMP].fix.data := d;
  pipe[STAGE_CMP].fix.line := way[w].line;
end;

-- A read finds the uncorrectable word: dirty bytes are lost, and the line
-- is poisoned by a correction write
procedure Spoil(w : WayId);
begin
  if way[w].dirty then
    Perform(way[w].line, UNDEF);
  endif;
  way[w].dirty := false;
  way[w].found := true;
  poisoned[way[w].line] := true;
  Schedule(w, true, way[w].data);
end;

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
      if way[w].bad & !Full(q.mask) & !MERGE_OVER_BAD then
        return WbbRoom(q.line) ? P_HIT_WRITE : P_STALL;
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
      -- Every way of the partition locked: the line goes to the buffer
      if !exists u : WayId do VictimOk(r, u, own) end then
        return WbbRoom(q.line) ? P_BYP_WRITE : P_STALL;
      endif;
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
  way[w].flip := false;
  way[w].bad := false;
  way[w].found := false;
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
  mshr[m].serve := false;
  undefine mshr[m].fdata;
  undefine mshr[m].ferr;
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
    if way[w].bad & !way[w].poison then
      Spoil(w);
    endif;
    Answer(r, s, way[w].data, way[w].poison | way[w].bad);
    if way[w].flip & !way[w].bad then
      -- Corrected data was returned, so the line is rewritten in place
      Schedule(w, false, way[w].data);
    endif;

  case P_HIT_CONS:
    w := HitWay(q.line);
    d := way[w].data;
    if way[w].bad then
      poisoned[q.line] := true;
    endif;
    Answer(r, s, d, way[w].poison | way[w].bad);
    undefine way[w];
    way[w].valid := false;

  case P_HIT_WRITE:
    w := HitWay(q.line);
    if way[w].bad & !Full(q.mask) & !MERGE_OVER_BAD then
      -- No merge: the line is poisoned, and the write's bytes go to memory
      if way[w].dirty then
        Perform(q.line, UNDEF);
      endif;
      way[w].dirty := false;
      way[w].found := true;
      Schedule(w, true, way[w].data);
      PutMasked(q.line, q.mask, q.value);
      AnswerWrite(r, s);
      poisoned[q.line] := true;
    else
      for b : ByteId do
        if q.mask[b] then
          way[w].data[b] := q.value;
        elsif way[w].bad then
          way[w].data[b] := GARBAGE;
        endif;
      end;
      way[w].dirty := true;
      way[w].poison := false;
      way[w].flip := false;
      way[w].bad := false;
      way[w].found := false;
      AnswerWrite(r, s);
    endif;

  case P_HIT_DROP:
    w := HitWay(q.line);
    undefine way[w];
    way[w].valid := false;
    PutMasked(q.line, q.mask, q.value);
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
  others := 0;
  for r : ReqId do
    for s : SlotId do
      undefine req[r][s];
      req[r][s].valid := false;
    end;
    older[r] := 0;
    for i : 0..WINDOW-1 do
      undefine win[r][i];
      win[r][i].valid := false;
    end;
  end;
  cross := 0;
  owed := false;
  claim := false;
  host_claim := false;
  aside := false;
  issued := 0;
  writes := 0;
  mem_errs := 0;
  for st : 1..STAGE_LAST do
    undefine pipe[st];
    pipe[st].valid := false;
  end;
  undefine fixq;
  fixn := 0;
  fix_busy := false;
  rspq := 0;
  errs := 0;
  spent := 0;
  turn := 0;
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

-- Plans
function DataPlan() : boolean;
begin
  return PLAN < 4;
end;

function QueuePlan() : boolean;
begin
  return PLAN >= 4 & PLAN < 8;
end;

function WindowPlan() : boolean;
begin
  return PLAN = 8;
end;

function FlipPlan() : boolean;
begin
  return !WindowPlan() & PLAN % 2 = 0;
end;

function WordPlan() : boolean;
begin
  return !WindowPlan() & PLAN % 2 = 1;
end;

function FirstWrites() : boolean;
begin
  return PLAN % 4 >= 2;
end;

function RequestRoom() : boolean;
begin
  if DataPlan() then
    return issued + spent < OPS;
  elsif QueuePlan() then
    return issued < OPS-1;
  endif;
  return issued < MIXED;
end;

function ErrorRoom() : boolean;
begin
  return WordPlan() & (QueuePlan() | issued < OPS);
end;

function RequestsDone() : boolean;
begin
  if DataPlan() then
    return issued + spent = OPS;
  elsif QueuePlan() then
    return issued = OPS-1;
  endif;
  return issued = MIXED & cross = CROSS;
end;

function RunOthers() : 0..OTHERS;
begin
  return DataPlan() ? 0 : OTHERS;
end;

-- ============================================================================
-- Requesters: 0 is the host class, 1 the stash class (full-line writes)
-- ============================================================================

-- Plans 4 to 7 keep the host reads and writes that meet a data error
function AskOk(r : ReqId; a : Ask) : boolean;
var writes : boolean;
begin
  writes := a = A_WR_LINE | a = A_WR_BYTE | a = A_BWR_LINE | a = A_BWR_BYTE;
  if issued = 0 & !WindowPlan() & writes != FirstWrites() then
    return false;
  endif;
  if QueuePlan() then
    return r = 0 & (a = A_RD | a = A_WR_LINE | a = A_WR_BYTE);
  endif;
  if WindowPlan() then
    return r = 0 ? a = A_RD : a = A_WR_LINE;
  endif;
  return r = 0 ? (a != A_BWR_LINE & a != A_BWR_BYTE) : a = A_WR_LINE;
end;

-- Window entries are kept oldest first from place 0
function WindowRoom(r : ReqId) : boolean;
begin
  return !win[r][WINDOW-1].valid;
end;

function FirstFree(r : ReqId) : 0..WINDOW-1;
begin
  for i : 0..WINDOW-1 do
    if !win[r][i].valid then
      return i;
    endif;
  end;
  error "window full";
end;

procedure EnterRequest(r : ReqId; s : SlotId);
var i : 0..WINDOW-1;
begin
  i := FirstFree(r);
  win[r][i].valid := true;
  win[r][i].set := 0;
  win[r][i].slot := s;
  win[r][i].waited := false;
end;

procedure EnterOther(r : ReqId; k : Template);
var i : 0..WINDOW-1;
begin
  i := FirstFree(r);
  win[r][i].valid := true;
  win[r][i].set := 1;
  win[r][i].tmpl := k;
  win[r][i].waited := false;
end;

procedure Leave(r : ReqId; i : 0..WINDOW-1);
begin
  for j : 0..WINDOW-2 do
    if j >= i then
      win[r][j] := win[r][j+1];
    endif;
  end;
  undefine win[r][WINDOW-1];
  win[r][WINDOW-1].valid := false;
end;

ruleset r : ReqId; a : Ask; l : LineId do
  rule "arrive"
    RequestRoom() & (!req[r][0].valid | !req[r][1].valid) & AskOk(r, a) &
    WindowRoom(r)
  ==>
  var s : SlotId; o : Op;
  begin
    s := req[r][0].valid ? 1 : 0;
    older[r] := req[r][1-s].valid ? 1-s : s;
    EnterRequest(r, s);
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

-- Requests of other sets, each to a set of its own, in plan 8
ruleset r : ReqId; k : Template do
  rule "arrive, other set"
    WindowPlan() & cross < CROSS & WindowRoom(r) & (r = 0 | k = T_WRITE)
  ==>
  begin
    EnterOther(r, k);
    cross := cross + 1;
  end;
end;

-- ============================================================================
-- Memory, write-back buffer, responses and bit flips
-- ============================================================================

ruleset m : MshrId; e : boolean do
  rule "memory read"
    rd[m].state = R_REQ & (!e | (mem_errs < MEM_ERRS & DataPlan()))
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

rule "response taken"
  rspq > 0
==>
begin
  rspq := rspq - 1;
end;

-- Issue ignores data errors, so an error that strikes between issue and
-- compare acts as one that struck before the issue
function QuietStages() : boolean;
begin
  return !pipe[1].valid & !pipe[2].valid;
end;

ruleset w : WayId do
  rule "data bit flip"
    way[w].valid & !way[w].flip & errs < ERRS & FlipPlan() & QuietStages()
  ==>
  begin
    way[w].flip := true;
    errs := errs + 1;
  end;

  rule "data word lost"
    way[w].valid & !way[w].bad & !way[w].poison & errs < ERRS &
    ErrorRoom() & QuietStages()
  ==>
  begin
    way[w].bad := true;
    errs := errs + 1;
    spent := 1;
  end;
end;

-- Fill can install with victim v, or needs no victim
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

-- ============================================================================
-- Issue stage: reservations and port slots
-- ============================================================================

-- Issue runs after the pipeline has advanced, so pipe[k+1] holds the op
-- issued k cycles earlier

function FreeWbbs() : 0..WBBS;
var n : 0..WBBS;
begin
  n := 0;
  for e : WbbId do
    if wbb[e].state = E_FREE then n := n + 1; endif;
  end;
  return n;
end;

-- Entries taken at compare, so only the ops before it hold a reservation
function WbbOk() : boolean;
var n : 0..STAGE_CMP;
begin
  n := 0;
  for st : 2..STAGE_CMP do
    if pipe[st].valid & pipe[st].wbb then n := n + 1; endif;
  end;
  return FreeWbbs() > n;
end;

-- Entries that the ops up to compare reserve, counted before a clock.
-- While more are free, the issue of that clock still finds one.
function Reserving() : 0..STAGE_CMP;
var n : 0..STAGE_CMP;
begin
  n := 0;
  for st : 1..STAGE_CMP do
    if pipe[st].valid & pipe[st].wbb then n := n + 1; endif;
  end;
  return n;
end;

function FreeMshrs() : 0..MSHRS;
var n : 0..MSHRS;
begin
  n := 0;
  for m : MshrId do
    if mshr[m].state = M_FREE then n := n + 1; endif;
  end;
  return n;
end;

-- A full-line write never arms an MSHR
function NeedsMshr(q : Request) : boolean;
begin
  return q.op = RD | q.op = BRD | q.op = CONS | (q.op = WR & !Full(q.mask));
end;

function Installs(m : MshrId) : boolean;
begin
  return req[mshr[m].req][mshr[m].slot].op = WR |
         req[mshr[m].req][mshr[m].slot].op = RD;
end;

function FillInstalls(m : MshrId) : boolean;
begin
  return mshr[m].state = M_WAIT & Installs(m);
end;

-- Slots of the issue cycle that many cycles on, taken by the tag and late
-- data writes of ops already issued
function TagTaken(ahead : 0..SLOT_AHEAD-1) : boolean;
begin
  return pipe[SLOT_AHEAD+1-ahead].valid & pipe[SLOT_AHEAD+1-ahead].tag_wr;
end;

function DataTaken(ahead : 0..SLOT_AHEAD-1) : boolean;
begin
  return pipe[SLOT_AHEAD+1-ahead].valid & pipe[SLOT_AHEAD+1-ahead].late;
end;

function LookupSlots(ahead : 0..SLOT_AHEAD-1) : boolean;
begin
  return !TagTaken(ahead) & !DataTaken(ahead);
end;

-- ============================================================================
-- Set interlock and the correction queue
-- ============================================================================

-- Only set 0 can be busy, because every op of set 1 visits a set of its own
function SetBusy(t : SetId) : boolean;
begin
  return t = 0 &
         exists st : 2..STAGE_LAST do pipe[st].valid & pipe[st].set = 0 end;
end;

-- Sets with a correction queued are held until it issues
function Held(t : SetId) : boolean;
begin
  return ECC_HOLD & exists i : 0..FIXQ-1 do i < fixn & fixq[i].set = t end;
end;

function SetFree(t : SetId) : boolean;
begin
  return !SetBusy(t) & !Held(t);
end;

-- Queue entries reserved by the ops of the last seven cycles. The queue of
-- the model shows a push at once, so the op that pushed in this cycle is
-- not counted twice.
function Reserved() : 0..STAGE_LAST;
var n : 0..STAGE_LAST;
begin
  n := 0;
  for st : 2..STAGE_LAST do
    if pipe[st].valid & pipe[st].kind != K_FIX &
       !(st = STAGE_PUSH+1 & pipe[st].push) then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Ops between issue and their push, seen between clock cycles
function Unpushed() : 0..STAGE_PUSH;
var n : 0..STAGE_PUSH;
begin
  n := 0;
  for st : 1..STAGE_PUSH do
    if pipe[st].valid & pipe[st].kind != K_FIX then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- Every op but a correction reserves a queue entry at issue and keeps it
-- until its push
function FixRoom() : boolean;
begin
  return !FIX_RESERVE | FIXQ - fixn > Reserved();
end;

-- Corrections write the data array in stage 4
function FixReady() : boolean;
begin
  return fixn > 0 & !fix_busy & !SetBusy(fixq[0].set) & !DataTaken(0);
end;

function OtherReady() : boolean;
begin
  return others < RunOthers() & FixRoom();
end;

-- ============================================================================
-- Issue stage: window entries
-- ============================================================================

-- Eligibility of an entry, with or without its port slots and queue entry.
-- An entry of another set is held by its own set's interlock in the cycles
-- the clock rule chooses.
function EntryReady(r : ReqId; i : 0..WINDOW-1; slots : boolean;
                    room : boolean) : boolean;
var q : Request;
begin
  if !win[r][i].valid | (room & !FixRoom()) | (slots & !LookupSlots(0)) then
    return false;
  endif;
  if win[r][i].set = 1 then
    return !aside;
  endif;
  if exists j : 0..WINDOW-1 do
       j < i & win[r][j].valid & win[r][j].set = 0 end then
    return false;
  endif;
  q := req[r][win[r][i].slot];
  return SetFree(0) & rspq < RSPQ & FreePend() &
         (!IsWrite(q.op) | WbbOk()) & (!NeedsMshr(q) | FreeMshrs() >= 1);
end;

-- The claims stop writes only, so a read can pass a stopped write of
-- another set
function Stopped(r : ReqId; i : 0..WINDOW-1) : boolean;
begin
  return EntryWrites(r, i) & (claim | (r = 1 & host_claim));
end;

-- Oldest entry that can issue, WINDOW for none
function Candidate(r : ReqId) : 0..WINDOW;
begin
  for i : 0..WINDOW-1 do
    if EntryReady(r, i, true, true) & !Stopped(r, i) then
      return i;
    endif;
  end;
  return WINDOW;
end;

-- ============================================================================
-- Ages
-- ============================================================================

-- Ages are not counted. The oldest stash entry that has not yet waited may
-- reach STASH_WAIT at any time, which covers every arrival time.
--
-- Only the host claim reads the age of a host entry, so only host writes
-- reach AGE_LIMIT, in any order and only in plans with stash writes. A host
-- write ages only while the claim is set or the ops up to compare hold as
-- many entries as are free. In any other state the issue of the next clock
-- finds an entry for a write and leaves the claim clear whatever the age,
-- because entries are freed but never taken between clocks.
ruleset i : 0..WINDOW-1 do
  rule "stash entry waited"
    WindowPlan() & win[1][i].valid & !win[1][i].waited &
    (i = 0 | win[1][i-1].waited)
  ==>
  begin
    win[1][i].waited := true;
  end;

  rule "host write aged"
    !QueuePlan() & win[0][i].valid & !win[0][i].waited & EntryWrites(0, i) &
    (host_claim | FreeWbbs() <= Reserving())
  ==>
  begin
    win[0][i].waited := true;
  end;
end;

-- ============================================================================
-- Issue stage: fills and replays
-- ============================================================================

-- The slice registers the blocked bit of an MSHR from the ops issued in
-- the last six cycles and the queued corrections. Taken at the start of
-- the clock, before the pipeline advances, the ops issued two to seven
-- cycles back and the corrections queued now give the same bit, because a
-- correction pushed or taken in the last cycle leaves an op of set 0 in
-- those stages.
function Blocked() : boolean;
begin
  return (exists st : 2..STAGE_LAST-1 do
            pipe[st].valid & pipe[st].set = 0 end) | Held(0);
end;

-- The MSHR whose fill is on offer, MSHRS for none. The blocked bit misses
-- the op issued in the last cycle, so an offer can be turned away once for
-- its set.
function FillOffer(blocked : boolean) : 0..MSHRS;
begin
  if !blocked then
    for m : MshrId do
      if rd[m].state = R_RESP then
        return m;
      endif;
    end;
  endif;
  return MSHRS;
end;

function ReplayOffer(blocked : boolean) : 0..MSHRS;
begin
  if !blocked then
    for m : MshrId do
      if mshr[m].state = M_REPLAY then
        return m;
      endif;
    end;
  endif;
  return MSHRS;
end;

function ReplayWrites(m : MshrId) : boolean;
var p : PendId;
begin
  p := HeadPend(m);
  return IsWrite(req[pend[p].req][pend[p].slot].op);
end;

function FillReady(m : MshrId) : boolean;
begin
  if !SetFree(0) | !FixRoom() | TagTaken(0) |
     (FillInstalls(m) & DataTaken(0)) then
    return false;
  endif;
  if mshr[m].state != M_WAIT then
    -- Unexpected fill: let it issue so that the compare stage reports it
    return true;
  endif;
  if rspq = RSPQ | (Installs(m) & !WbbOk()) then
    return false;
  endif;
  if Installs(m) then
    return exists v : WayId do
      VictimOk(mshr[m].req, v, OwnerOf(m)) end;
  endif;
  return true;
end;

function ReplayReady(m : MshrId) : boolean;
begin
  return SetFree(0) & FixRoom() & LookupSlots(0) & rspq < RSPQ &
         (!ReplayWrites(m) | WbbOk());
end;

-- Claimants of a write-back entry: a fill or replay on offer that needs
-- one, and a host write that has waited
function FillClaims(f : 0..MSHRS; p : 0..MSHRS) : boolean;
begin
  return (f < MSHRS & FillInstalls(f)) | (p < MSHRS & ReplayWrites(p));
end;

function HostClaims() : boolean;
begin
  return exists i : 0..WINDOW-1 do
           win[0][i].valid & win[0][i].waited & EntryWrites(0, i) end;
end;

-- ============================================================================
-- Issue stage: priority
-- ============================================================================

procedure Start(k : Kind; t : SetId);
begin
  undefine pipe[1];
  pipe[1].valid := true;
  pipe[1].kind := k;
  pipe[1].set := t;
  pipe[1].push := false;
  pipe[1].tag_wr := false;
  pipe[1].late := false;
  pipe[1].wbb := false;
end;

procedure StartEntry(r : ReqId; i : 0..WINDOW-1);
var s : SlotId; q : Request;
begin
  cover "entry of set 0 passes an older entry of another set"
    !WindowPlan() | (i > 0 & win[r][i].set = 0);
  cover "entry of another set passes an older entry of set 0"
    !WindowPlan() | (i > 0 & win[r][i].set = 1 & win[r][0].set = 0);
  if win[r][i].set = 0 then
    s := win[r][i].slot;
    q := req[r][s];
    Start(K_REQ, 0);
    pipe[1].req := r;
    pipe[1].slot := s;
    pipe[1].tag_wr := q.op = WR & Full(q.mask);
    pipe[1].late := IsWrite(q.op);
    pipe[1].wbb := IsWrite(q.op);
    req[r][s].taken := true;
  else
    Start(K_OTHER, 1);
    pipe[1].tag_wr := win[r][i].tmpl = T_WRITE;
    pipe[1].late := win[r][i].tmpl != T_READ;
  endif;
  Leave(r, i);
end;

procedure StartFill(m : MshrId);
begin
  Start(K_FILL, 0);
  pipe[1].mshr := m;
  if FillInstalls(m) then
    pipe[1].tag_wr := true;
    pipe[1].late := true;
    pipe[1].wbb := true;
  endif;
end;

procedure StartReplay(m : MshrId);
var p : PendId; q : Request;
begin
  p := HeadPend(m);
  q := req[pend[p].req][pend[p].slot];
  Start(K_REPLAY, 0);
  pipe[1].mshr := m;
  pipe[1].tag_wr := q.op = WR & Full(q.mask);
  pipe[1].late := IsWrite(q.op);
  pipe[1].wbb := IsWrite(q.op);
end;

procedure StartFix();
begin
  Start(K_FIX, fixq[0].set);
  fix_busy := true;
end;

-- Priority: correction write, waited stash entry while nothing is owed,
-- fill, replay, waited stash entry, the two classes in turn. Requests wait
-- while a fill or replay is on offer, except a waited stash entry that
-- nothing is owed to. An op of the burst may take the slot of any op of
-- set 0, as the op of any class and priority that it stands for.
procedure IssueOne(other : boolean; defer : boolean; blocked : boolean);
var offer : boolean; done : boolean; waited : boolean; room : boolean;
    fill_wait : boolean; host_wait : boolean;
    fill_paid : boolean; host_paid : boolean; first : boolean;
    f : 0..MSHRS; p : 0..MSHRS; host : 0..WINDOW; stash : 0..WINDOW;
begin
  f := FillOffer(blocked);
  p := ReplayOffer(blocked);
  offer := f < MSHRS | p < MSHRS;
  host := Candidate(0);
  stash := Candidate(1);
  waited := stash < WINDOW & win[1][stash].waited;
  room := WbbOk();
  fill_wait := FillClaims(f, p);
  host_wait := HostClaims();
  fill_paid := false;
  host_paid := false;
  first := (FixReady() & ECC_HOLD & !defer) | (other & OtherReady());
  done := true;

  -- Cover points of some plans only are met at once in the others
  cover "request refused for want of a queue entry"
    DataPlan() | (!FixRoom() & exists r : ReqId do exists i : 0..WINDOW-1 do
      win[r][i].valid & win[r][i].set = 0 & EntryReady(r, i, true, false)
    end end);
  cover "waited stash entry waits for its port slots"
    !WindowPlan() | exists i : 0..WINDOW-1 do
      win[1][i].valid & win[1][i].waited & EntryReady(1, i, false, true) &
      !LookupSlots(0) end;
  cover "write-back claim raised" !DataPlan() | claim;
  cover "host write claim raised" !DataPlan() | host_claim;
  cover "fill on offer turned away for its set"
    f < MSHRS & SetBusy(0);
  cover "waited stash entry passes a fill or replay on offer"
    !WindowPlan() | (!first & waited & !owed & offer);
  cover "owed fill ahead of a waited stash entry"
    !WindowPlan() | (!first & waited & owed & f < MSHRS & FillReady(f));

  if FixReady() & ECC_HOLD & !defer then
    StartFix();
  elsif other & OtherReady() then
    Start(K_OTHER, 1);
    pipe[1].push := true;
    others := others + 1;
  elsif waited & !owed then
    owed := offer;
    StartEntry(1, stash);
  elsif f < MSHRS & FillReady(f) then
    fill_paid := FillInstalls(f);
    StartFill(f);
    owed := false;
  elsif p < MSHRS & ReplayReady(p) then
    fill_paid := ReplayWrites(p);
    StartReplay(p);
    owed := false;
  elsif offer then
    done := false;
  elsif waited then
    StartEntry(1, stash);
  elsif host < WINDOW & (turn = 0 | stash = WINDOW) then
    host_paid := EntryWrites(0, host);
    StartEntry(0, host);
    turn := 1;
  elsif stash < WINDOW then
    StartEntry(1, stash);
    turn := 0;
  else
    done := false;
  endif;

  if !done & FixReady() & !defer then
    StartFix();
  endif;

  -- Write-back claims, held until their claimant issues with an entry
  claim := fill_wait & (!room | (claim & !fill_paid));
  host_claim := host_wait & (!room | (host_claim & !host_paid));
end;

-- ============================================================================
-- Compare stage
-- ============================================================================

function ReplayServed(m : MshrId) : boolean;
var p : PendId;
begin
  p := HeadPend(m);
  return mshr[m].serve &
         (req[pend[p].req][pend[p].slot].op = RD |
          req[pend[p].req][pend[p].slot].op = BRD);
end;

-- The victim v is usable, or no victim would be, which the stage reports
function CompareOk(v : WayId) : boolean;
var p : PendId; o : PipeOp;
begin
  o := pipe[STAGE_CMP];
  if !o.valid then
    return true;
  endif;
  switch o.kind
  case K_REQ:
    return Decide(o.req, o.slot, NoOwner(), v) != P_STALL |
           forall u : WayId do
             Decide(o.req, o.slot, NoOwner(), u) = P_STALL end;
  case K_REPLAY:
    if ReplayServed(o.mshr) then
      return true;
    endif;
    p := HeadPend(o.mshr);
    return Decide(pend[p].req, pend[p].slot, OwnerOf(o.mshr), v) != P_STALL |
           forall u : WayId do
             Decide(pend[p].req, pend[p].slot, OwnerOf(o.mshr), u) = P_STALL
           end;
  case K_FILL:
    return FillOk(o.mshr, v) |
           forall u : WayId do !FillOk(o.mshr, u) end;
  else
    return true;
  endswitch;
end;

procedure DoFill(m : MshrId; v : WayId);
var r : ReqId; s : SlotId; l : LineId; q : Request; fill : Data;
    err : boolean; d : Data;
begin
  assert mshr[m].state = M_WAIT & mshr[m].line = rd[m].line
    "fill to an MSHR that is not waiting";
  assert FillOk(m, v) "fill found no victim after issue";
  r := mshr[m].req;
  s := mshr[m].slot;
  q := req[r][s];
  l := mshr[m].line;
  err := rd[m].err;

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
    -- No install: the MSHR keeps the data for the parked reads, which
    -- are answered one per replay up to the first write or consume
    Answer(r, s, fill, err);
    mshr[m].serve := true;
    mshr[m].fdata := fill;
    mshr[m].ferr := err;

  else
    error "fill for a request that never misses";
  endswitch;

  Release(m);
end;

procedure DoReplay(m : MshrId; v : WayId);
var p : PendId; r : ReqId; s : SlotId; served : boolean;
begin
  p := HeadPend(m);
  r := pend[p].req;
  s := pend[p].slot;
  served := ReplayServed(m);
  Unpark(p);
  if served then
    Answer(r, s, mshr[m].fdata, mshr[m].ferr);
  else
    mshr[m].serve := false;
    assert Decide(r, s, OwnerOf(m), v) != P_STALL "replay stalled after issue";
    Lookup(r, s, OwnerOf(m), v);
  endif;
  if mshr[m].state = M_REPLAY & !HasPend(m) then
    undefine mshr[m];
    mshr[m].state := M_FREE;
  endif;
end;

procedure Compare(v : WayId);
var o : PipeOp; f : Fix;
begin
  o := pipe[STAGE_CMP];
  switch o.kind
  case K_REQ:
    assert Decide(o.req, o.slot, NoOwner(), v) != P_STALL
      "request stalled after issue";
    Lookup(o.req, o.slot, NoOwner(), v);
  case K_REPLAY:
    DoReplay(o.mshr, v);
  case K_FILL:
    DoFill(o.mshr, v);
  case K_FIX:
    f := fixq[0];
    if f.set = 0 then
      assert way[f.way].valid & way[f.way].line = f.line
        "correction lost, its way holds another line";
      if f.poison then
        assert way[f.way].bad & !way[f.way].poison
          "poison correction without an uncorrectable word";
        way[f.way].poison := true;
        way[f.way].dirty := false;
      else
        assert way[f.way].flip & !way[f.way].bad
          "data correction without a flipped bit";
        way[f.way].data := f.data;
        way[f.way].flip := false;
      endif;
    endif;
    for i : 0..FIXQ-1 do
      if i < FIXQ-1 then
        fixq[i] := fixq[i+1];
      endif;
    end;
    undefine fixq[FIXQ-1];
    fixn := fixn - 1;
    fix_busy := false;
  case K_OTHER:
  endswitch;
end;

-- The op at the push stage pushes its correction. An op of the burst has
-- one, and a window entry of another set has none.
procedure Push();
var o : PipeOp;
begin
  o := pipe[STAGE_PUSH];
  if o.kind != K_FIX & o.push then
    assert fixn < FIXQ "correction dropped, queue full";
    if o.set = 1 then
      undefine fixq[fixn];
      fixq[fixn].set := 1;
    else
      assert !exists i : 0..FIXQ-1 do
                i < fixn & fixq[i].set = 0 & fixq[i].way = o.fix.way end
        "second correction of a way queued";
      fixq[fixn] := o.fix;
    endif;
    fixn := fixn + 1;
  endif;
end;

-- ============================================================================
-- Clock: advance the pipeline, then issue into the empty stage
-- ============================================================================

-- Fields that no later stage reads are dropped, so that runs which differ
-- only in them meet again. An op past compare keeps its set, port writes up
-- to their slot, its correction up to its push and its queue reservation.
procedure Settle();
begin
  for st : STAGE_CMP+1..STAGE_LAST do
    if pipe[st].valid then
      if pipe[st].kind != K_FIX then
        pipe[st].kind := K_PAST;
      endif;
      undefine pipe[st].req;
      undefine pipe[st].slot;
      undefine pipe[st].mshr;
      undefine pipe[st].wbb;
      if st > SLOT_AHEAD+1 then
        undefine pipe[st].tag_wr;
        undefine pipe[st].late;
      endif;
      if st > STAGE_PUSH then
        undefine pipe[st].fix;
      endif;
      if st > STAGE_PUSH+1 then
        undefine pipe[st].push;
      endif;
    endif;
  end;
end;

-- The ops of other sets come as one burst that starts in any cycle, and
-- take every issue slot that a correction leaves until the burst ends. In
-- plans 4 to 7 the head correction may also wait, as it does in the slice
-- while its data port slot is taken, so that the queue can fill.
ruleset v : WayId; other : boolean; defer : boolean; busy : boolean do
  rule "clock"
    CompareOk(v) & (v = 0 | pipe[STAGE_CMP].valid) &
    (!busy | exists r : ReqId do exists i : 0..WINDOW-1 do
               win[r][i].valid & win[r][i].set = 1 end end) &
    (other ? others < RunOthers() : others = 0 | others = RunOthers()) &
    (!defer | (QueuePlan() & (fixn > 0 | pipe[STAGE_PUSH].valid)))
  ==>
  var st : 0..STAGE_LAST; blocked : boolean;
  begin
    blocked := Blocked();
    if pipe[STAGE_PUSH].valid then
      Push();
    endif;
    if pipe[STAGE_CMP].valid then
      Compare(v);
    endif;
    st := STAGE_LAST;
    while st > 1 do
      pipe[st] := pipe[st-1];
      st := st - 1;
    end;
    undefine pipe[1];
    pipe[1].valid := false;
    Settle();
    aside := busy;
    IssueOne(other, defer, blocked);
    aside := false;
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
         (forall e : WbbId do wbb[e].state = E_FREE & wr[e].state = W_NONE end) &
         (forall st : 1..STAGE_LAST do !pipe[st].valid end) &
         (forall r : ReqId do !win[r][0].valid end) &
         fixn = 0 & rspq = 0;
end;

rule "finish"
  RequestsDone() & others = RunOthers() & Idle()
==>
var g : Mark; have : Val;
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
    (req[r][s].valid & req[r][s].taken &
     !(exists st : 1..STAGE_CMP do
         pipe[st].valid & pipe[st].kind = K_REQ & pipe[st].req = r &
         pipe[st].slot = s end)) ->
      ((exists m : MshrId do mshr[m].state = M_WAIT & mshr[m].req = r &
                             mshr[m].slot = s end) !=
       (exists p : PendId do pend[p].valid & pend[p].req = r &
                             pend[p].slot = s end))
  end end;

invariant "reservations within the queue"
  FIX_RESERVE -> fixn + Unpushed() <= FIXQ;

invariant "window entries packed from the oldest"
  forall r : ReqId do forall i : 1..WINDOW-1 do
    win[r][i].valid -> win[r][i-1].valid
  end end;

invariant "every request waits in its window until it issues"
  forall r : ReqId do forall s : SlotId do
    (req[r][s].valid & !req[r][s].taken) =
      (exists i : 0..WINDOW-1 do
         win[r][i].valid & win[r][i].set = 0 & win[r][i].slot = s end)
  end end;

invariant "one op of set 0 before compare"
  forall st : 1..STAGE_CMP do forall u : 1..STAGE_CMP do
    (st != u & pipe[st].valid & pipe[u].valid) ->
      (pipe[st].set != 0 | pipe[u].set != 0)
  end end;

invariant "found uncorrectable word poisoned"
  forall w : WayId do
    (way[w].valid & way[w].found) ->
      (way[w].poison |
       (exists i : 0..FIXQ-1 do
          i < fixn & fixq[i].set = 0 & fixq[i].way = w & fixq[i].poison end) |
       (exists st : STAGE_CMP+1..STAGE_PUSH do
          pipe[st].valid & pipe[st].set = 0 & pipe[st].kind != K_FIX &
          pipe[st].push &
          pipe[st].fix.poison & pipe[st].fix.way = w end))
  end;

liveness "every run can end"
  !CHECK_ENDS | (RequestsDone() & others = RunOthers() & Idle());

-- ============================================================================
-- Reached states
-- ============================================================================

-- Cover points of some plans only are met at once in the others

cover "queue full"
  !QueuePlan() | (fixn = FIXQ);

cover "poison correction behind other sets"
  !(QueuePlan() & WordPlan()) | exists i : 1..FIXQ-1 do
    i < fixn & fixq[i].set = 0 & fixq[i].poison & fixq[0].set = 1 end;

cover "data correction behind other sets"
  !(QueuePlan() & FlipPlan()) | exists i : 1..FIXQ-1 do
    i < fixn & fixq[i].set = 0 & !fixq[i].poison & fixq[0].set = 1 end;
