-- ============================================================================
-- crw_pipeline.m : one hart's IS/BK/WB pipeline over its store buffer
-- ============================================================================

-- One cycle is three steps: the hart's inputs, the two bank grants, then the
-- clock edge. Word 0 is the even half of one 64-bit word and word 1 the odd
-- half, each with two byte lanes. A lane value is the number of the own store
-- that wrote it, counted per lane from the last own drain (0), so a drain
-- shifts every number of its lane down and -1 marks a stale value. A write by
-- another agent follows the last own drain and keeps its number 0, so it needs
-- no state of its own.

const
  TAGS      : 8;
  WINDOW    : 4;

type
  Word    : 0..1;
  Lane    : 0..3;
  Slot    : 0..1;
  LdIdx   : 0..1;
  Count   : 0..2;
  Tag     : 0..7;
  Id      : -1..3;
  MaskSel : 1..3;
  Request : 0..19;

  ReqKind : enum { R_NONE, R_LOAD, R_STORE };
  Grant   : enum { G_HART, G_OTHER };
  Offer   : enum { F_NONE, F_LOAD, F_DRAIN };

  StbEntry : record
    valid    : boolean;
    merged   : boolean;
    dead     : boolean;
    cmt      : boolean;
    answered : boolean;
    tag      : Tag;
    mask     : array [Lane] of boolean;
    id       : array [Lane] of Id;
    dv       : boolean;
    done     : array [Word] of boolean;
    yielded  : array [Word] of boolean;
  end;

  LdState : enum { L_WAIT, L_READY, L_PIPE };

  LdEntry : record
    valid  : boolean;
    state  : LdState;
    tag    : Tag;
    word   : Word;
    mask   : array [Lane] of boolean;
    older  : array [Slot] of boolean;
    expect : array [Lane] of Id;
  end;

  StageKind : enum { K_LOAD, K_STORE };

  Stage : record
    valid  : boolean;
    kind   : StageKind;
    tag    : Tag;
    ld     : LdIdx;
    slot   : Slot;
    fault  : boolean;
    bank   : array [Lane] of Id;
    result : array [Lane] of Id;
  end;

var
  -- hart inputs of the current cycle
  reqKind    : ReqKind;
  reqWord    : Word;
  reqMask    : MaskSel;
  reqFault   : boolean;
  reqData    : boolean;
  dataSlot   : -1..1;
  doCommit   : boolean;
  squashOn   : boolean;
  squashFrom : Tag;
  grant      : array [Word] of Grant;

  -- hart state
  nextTag    : Tag;
  mustSquash : boolean;
  faultTag   : Tag;

  -- pipeline
  retained   : -1..1;
  bk         : Stage;
  wb         : Stage;
  ldq        : array [LdIdx] of LdEntry;
  stb        : array [Slot] of StbEntry;
  stbHead    : Slot;
  stbCount   : Count;

  -- reference: number of the youngest live own store per lane
  young      : array [Lane] of Id;


-- ============================================================================
-- Helpers
-- ============================================================================

function LaneWord(l : Lane) : Word;
begin
  return l / 2;
end;

function InMask(sel : MaskSel; w : Word; l : Lane) : boolean;
begin
  if LaneWord(l) != w then return false; endif;
  if l % 2 = 0 then return sel != 2; endif;
  return sel != 1;
end;

-- a is at or after b
function AtOrAfter(a : Tag; b : Tag) : boolean;
begin
  return (a + TAGS - b) % TAGS < WINDOW;
end;

function Age(s : Slot) : Slot;
begin
  return (s + 2 - stbHead) % 2;
end;

function Tail() : Slot;
begin
  return (stbHead + stbCount) % 2;
end;

-- youngest entry older than the load still covering the lane, or -1
function YoungestFor(l : Lane; i : LdIdx) : -1..1;
var best : -1..1;
begin
  best := -1;
  for s : Slot do
    if stb[s].valid then
      if !stb[s].merged & !stb[s].dead & stb[s].mask[l]
         & ldq[i].older[s] then
        if !stb[s].done[LaneWord(l)] then
          if best = -1 then
            best := s;
          elsif Age(s) > Age(best) then
            best := s;
          endif;
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

function InFlight(t : Tag) : boolean;
begin
  return (exists s : Slot do stb[s].valid & !stb[s].cmt & stb[s].tag = t endexists)
       | (exists i : LdIdx do ldq[i].valid & ldq[i].tag = t endexists)
       | (bk.valid & bk.tag = t) | (wb.valid & wb.tag = t);
end;

-- request table: 0 none, 1..3 loads, 4..19 stores with fault and data bits
function ReqKindOf(r : Request) : ReqKind;
begin
  if r = 0 then return R_NONE; endif;
  if r <= 3 then return R_LOAD; endif;
  return R_STORE;
end;

-- byte 1, byte 0 and the whole of word 0, then the whole of word 1; loads
-- leave out byte 0, which behaves as byte 1
function ReqShape(r : Request) : 0..3;
begin
  if r = 1 then return 0; endif;
  if r <= 3 then return r; endif;
  return (r - 4) / 4;
end;

function ReqWordOf(r : Request) : Word;
begin
  if r = 0 then return 0; endif;
  if ReqShape(r) = 3 then return 1; endif;
  return 0;
end;

function ReqMaskOf(r : Request) : MaskSel;
begin
  if ReqShape(r) = 0 then return 2; endif;
  if ReqShape(r) = 1 then return 1; endif;
  return 3;
end;

function OldestReady() : -1..1;
var best : -1..1;
begin
  best := -1;
  for i : LdIdx do
    if ldq[i].valid then
      if ldq[i].state = L_READY then
        if best = -1 then
          best := i;
        elsif AtOrAfter(ldq[best].tag, ldq[i].tag) then
          best := i;
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

-- IS slot: a load that lost, then the oldest woken load, then the request
function SlotLoad() : -1..1;
begin
  if retained != -1 then return retained; endif;
  return OldestReady();
end;

function LoadReadyPort() : boolean;
begin
  return SlotLoad() = -1 & exists i : LdIdx do !ldq[i].valid endexists;
end;

function StoreReadyPort() : boolean;
begin
  return SlotLoad() = -1 & stbCount < 2;
end;

function HeadDrain() : boolean;
begin
  if stbCount = 0 then return false; endif;
  return stb[stbHead].cmt & !stb[stbHead].merged;
end;

function DrainAt(w : Word) : boolean;
begin
  return HeadDrain() & !stb[stbHead].done[w];
end;

function FreeLdq() : -1..1;
var f : -1..1;
begin
  f := -1;
  for i : LdIdx do
    if !ldq[i].valid then f := i; endif;
  endfor;
  return f;
end;

function OfferFor(w : Word; rk : ReqKind; rw : Word) : Offer;
var lw : -1..1;
begin
  lw := SlotLoad();
  if lw != -1 then
    lw := ldq[lw].word;
  elsif rk = R_LOAD then
    lw := rw;
  endif;
  if lw = w then
    if DrainAt(w) & (stbCount = 2 | stb[stbHead].yielded[w]) then
      return F_DRAIN;
    endif;
    return F_LOAD;
  endif;
  if DrainAt(w) then return F_DRAIN; endif;
  return F_NONE;
end;

-- a load waits on an older entry without data or an older overlapping load
function LoadHazard(i : LdIdx) : boolean;
var s : -1..1;
begin
  for l : Lane do
    if ldq[i].mask[l] then
      s := YoungestFor(l, i);
      if s != -1 then
        if !stb[s].dv then return true; endif;
      endif;
    endif;
  endfor;
  for j : LdIdx do
    if j != i & ldq[j].valid then
      if ldq[j].word = ldq[i].word & ldq[j].state != L_PIPE
         & AtOrAfter(ldq[i].tag, ldq[j].tag) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function OldestUncommitted() : -1..1;
var best : -1..1;
begin
  best := -1;
  for s : Slot do
    if stb[s].valid then
      if !stb[s].cmt & !stb[s].merged then
        if best = -1 then
          best := s;
        elsif Age(s) < Age(best) then
          best := s;
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

-- the hart commits the oldest store once it and every older op answered
function CanCommit() : boolean;
var s : -1..1;
begin
  s := OldestUncommitted();
  if s = -1 then return false; endif;
  if !stb[s].answered | !stb[s].dv | stb[s].dead then return false; endif;
  if bk.valid & bk.tag != stb[s].tag & AtOrAfter(stb[s].tag, bk.tag) then
    return false;
  endif;
  if wb.valid & wb.tag != stb[s].tag & AtOrAfter(stb[s].tag, wb.tag) then
    return false;
  endif;
  return !exists i : LdIdx do
            ldq[i].valid & AtOrAfter(stb[s].tag, ldq[i].tag)
          endexists;
end;

function Idle() : boolean;
begin
  return stbCount = 0 & !bk.valid & !wb.valid
       & forall i : LdIdx do !ldq[i].valid endforall;
end;


-- ============================================================================
-- Reset
-- ============================================================================

startstate "reset"
begin
  undefine bk; undefine wb; undefine ldq; undefine stb; undefine grant;
  undefine reqWord; undefine reqMask; undefine reqFault; undefine reqData;
  undefine squashFrom; undefine faultTag;
  reqKind := R_NONE;
  dataSlot := -1;
  doCommit := false;
  squashOn := false;
  nextTag := 0;
  mustSquash := false;
  retained := -1;
  bk.valid := false;
  wb.valid := false;
  for i : LdIdx do ldq[i].valid := false; endfor;
  for s : Slot do stb[s].valid := false; endfor;
  stbHead := 0;
  stbCount := 0;
  for l : Lane do young[l] := 0; endfor;
end;


-- ============================================================================
-- Clock edge
-- ============================================================================

procedure FreeSlot(s : Slot);
begin
  undefine stb[s];
  stb[s].valid := false;
  for i : LdIdx do
    if ldq[i].valid then ldq[i].older[s] := false; endif;
  endfor;
end;

procedure PopHead();
begin
  FreeSlot(stbHead);
  stbHead := (stbHead + 1) % 2;
  stbCount := stbCount - 1;
  if stbCount > 0 then
    if stb[stbHead].merged then
      FreeSlot(stbHead);
      stbHead := (stbHead + 1) % 2;
      stbCount := stbCount - 1;
    endif;
  endif;
end;

function Lower(v : Id; d : Id) : Id;
begin
  if v - d < -1 then return -1; endif;
  return v - d;
end;

procedure Shift(l : Lane; d : Id; var nbk : Stage; var nwb : Stage);
begin
  young[l] := Lower(young[l], d);
  for s : Slot do
    if stb[s].valid then
      if stb[s].mask[l] then stb[s].id[l] := Lower(stb[s].id[l], d); endif;
    endif;
  endfor;
  for i : LdIdx do
    if ldq[i].valid then
      if ldq[i].mask[l] then ldq[i].expect[l] := Lower(ldq[i].expect[l], d); endif;
    endif;
  endfor;
  if nbk.valid & nbk.kind = K_LOAD & LaneWord(l) = ldq[nbk.ld].word then
    if ldq[nbk.ld].mask[l] then nbk.bank[l] := Lower(nbk.bank[l], d); endif;
  endif;
  if nwb.valid & nwb.kind = K_LOAD then
    if ldq[nwb.ld].mask[l] then nwb.result[l] := Lower(nwb.result[l], d); endif;
  endif;
end;

-- reference after a squash or a fault: youngest live store, else the bank
procedure Rebuild();
var best : Id;
begin
  for l : Lane do
    best := 0;
    for s : Slot do
      if stb[s].valid then
        if !stb[s].dead & stb[s].mask[l] then
          if stb[s].id[l] > best then best := stb[s].id[l]; endif;
        endif;
      endif;
    endfor;
    young[l] := best;
  endfor;
end;

-- tags count back from the next tag and the head sits in slot 0
procedure Normalize();
var e : StbEntry;
var b : boolean;
begin
  for s : Slot do
    if stb[s].valid then stb[s].tag := (stb[s].tag + TAGS - nextTag) % TAGS; endif;
  endfor;
  for i : LdIdx do
    if ldq[i].valid then ldq[i].tag := (ldq[i].tag + TAGS - nextTag) % TAGS; endif;
  endfor;
  if bk.valid then bk.tag := (bk.tag + TAGS - nextTag) % TAGS; endif;
  if wb.valid then wb.tag := (wb.tag + TAGS - nextTag) % TAGS; endif;
  if mustSquash then faultTag := (faultTag + TAGS - nextTag) % TAGS; endif;
  nextTag := 0;

  if stbHead = 1 then
    e := stb[0];
    stb[0] := stb[1];
    stb[1] := e;
    for i : LdIdx do
      if ldq[i].valid then
        b := ldq[i].older[0];
        ldq[i].older[0] := ldq[i].older[1];
        ldq[i].older[1] := b;
      endif;
    endfor;
    if bk.valid & bk.kind = K_STORE then bk.slot := 1 - bk.slot; endif;
    if wb.valid & wb.kind = K_STORE then wb.slot := 1 - wb.slot; endif;
    stbHead := 0;
  endif;
end;

procedure ClearInputs();
begin
  reqKind := R_NONE;
  undefine reqWord; undefine reqMask; undefine reqFault; undefine reqData;
  dataSlot := -1;
  doCommit := false;
  squashOn := false;
  undefine squashFrom;
  undefine grant;
end;

procedure Edge();
var offer    : array [Word] of Offer;
var sl       : -1..1;
var isLd     : -1..1;
var nbk      : Stage;
var nwb      : Stage;
var drained  : array [Word] of boolean;
var s        : -1..1;
var p        : Slot;
var fwd      : -1..1;
var newSlot  : -1..1;
var ok       : boolean;
var gotHalf  : boolean;
var granted  : boolean;
var newId    : array [Lane] of Id;
var drainId  : array [Lane] of Id;
var wrote    : array [Lane] of boolean;
var dataNow  : array [Slot] of boolean;
begin
  for w : Word do offer[w] := OfferFor(w, reqKind, reqWord); endfor;
  sl := SlotLoad();
  undefine nbk;
  undefine nwb;
  nbk.valid := false;
  nwb.valid := false;
  newSlot := -1;
  for w : Word do drained[w] := false; endfor;
  for l : Lane do wrote[l] := false; endfor;
  for u : Slot do dataNow[u] := false; endfor;

  -- WB: response and reference check
  if wb.valid then
    if wb.kind = K_LOAD then
      ok := squashOn & AtOrAfter(wb.tag, squashFrom);
      for u : Slot do
        if stb[u].valid then
          if stb[u].dead & AtOrAfter(wb.tag, stb[u].tag) then ok := true; endif;
        endif;
      endfor;
      if !ok then
        for l : Lane do
          if ldq[wb.ld].mask[l] then
            if wb.result[l] != ldq[wb.ld].expect[l] then
              error "load returned a value older than allowed";
            endif;
          endif;
        endfor;
      endif;
      undefine ldq[wb.ld];
      ldq[wb.ld].valid := false;
    else
      stb[wb.slot].answered := true;
      if wb.fault & !mustSquash then
        mustSquash := true;
        faultTag := wb.tag;
      endif;
    endif;
  endif;

  -- BK: forwarding lookup against the view at the start of this cycle
  if bk.valid then
    if bk.kind = K_LOAD then
      if LoadHazard(bk.ld) then
        ldq[bk.ld].state := L_WAIT;
      else
        nwb := bk;
        for l : Lane do
          if ldq[bk.ld].mask[l] then
            fwd := YoungestFor(l, bk.ld);
            if fwd = -1 then
              nwb.result[l] := bk.bank[l];
            elsif stb[fwd].dv then
              nwb.result[l] := stb[fwd].id[l];
            else
              nwb.result[l] := -1;
            endif;
          endif;
        endfor;
      endif;
    else
      nwb := bk;
      if bk.fault then
        stb[bk.slot].dead := true;
        Rebuild();
      endif;
    endif;
  endif;

  -- IS: the slot's load or the new request
  isLd := -1;
  if sl != -1 then
    isLd := sl;
  elsif reqKind = R_LOAD then
    isLd := FreeLdq();
    undefine ldq[isLd];
    ldq[isLd].valid := true;
    ldq[isLd].tag := nextTag;
    ldq[isLd].word := reqWord;
    for l : Lane do ldq[isLd].mask[l] := InMask(reqMask, reqWord, l); endfor;
    for u : Slot do ldq[isLd].older[u] := stb[u].valid; endfor;
    for l : Lane do
      if ldq[isLd].mask[l] then
        ldq[isLd].expect[l] := young[l];
      endif;
    endfor;
    nextTag := (nextTag + 1) % TAGS;
  elsif reqKind = R_STORE then
    newSlot := Tail();
    for l : Lane do newId[l] := young[l] + 1; endfor;
    undefine stb[newSlot];
    stb[newSlot].valid := true;
    stb[newSlot].merged := false;
    stb[newSlot].dead := false;
    stb[newSlot].cmt := false;
    stb[newSlot].answered := false;
    stb[newSlot].tag := nextTag;
    stb[newSlot].dv := false;
    for l : Lane do
      stb[newSlot].mask[l] := InMask(reqMask, reqWord, l);
      if stb[newSlot].mask[l] then stb[newSlot].id[l] := newId[l]; endif;
    endfor;
    for w : Word do
      stb[newSlot].done[w] := (w != reqWord);
      stb[newSlot].yielded[w] := false;
    endfor;
    stbCount := stbCount + 1;
    for l : Lane do
      if stb[newSlot].mask[l] then young[l] := newId[l]; endif;
    endfor;
    dataNow[newSlot] := reqData;
    nbk.valid := true;
    nbk.kind := K_STORE;
    nbk.tag := nextTag;
    nbk.slot := newSlot;
    nbk.fault := reqFault;
    nextTag := (nextTag + 1) % TAGS;
  endif;

  -- a drain half goes first once its own load has been granted ahead of it
  for w : Word do
    if offer[w] = F_LOAD & grant[w] = G_HART & DrainAt(w) then
      stb[stbHead].yielded[w] := true;
    endif;
  endfor;

  -- banks: a granted load reads the word, a granted half writes it
  retained := -1;
  if isLd != -1 then
    granted := false;
    for w : Word do
      if offer[w] = F_LOAD & grant[w] = G_HART then
        granted := true;
        nbk.valid := true;
        nbk.kind := K_LOAD;
        nbk.tag := ldq[isLd].tag;
        nbk.ld := isLd;
        nbk.fault := false;
        for l : Lane do
          if LaneWord(l) = w then nbk.bank[l] := 0; endif;
        endfor;
      endif;
    endfor;
    if granted then
      ldq[isLd].state := L_PIPE;
    else
      retained := isLd;
      ldq[isLd].state := L_READY;
    endif;
  endif;

  for w : Word do
    if offer[w] = F_DRAIN & grant[w] = G_HART then
      if stb[stbHead].dead then error "dead entry drained"; endif;
      drained[w] := true;
      for l : Lane do
        if LaneWord(l) = w & stb[stbHead].mask[l] then
          wrote[l] := true;
          drainId[l] := stb[stbHead].id[l];
        endif;
      endfor;
    endif;
  endfor;

  -- store data
  if dataSlot != -1 then dataNow[dataSlot] := true; endif;
  for u : Slot do
    if dataNow[u] then stb[u].dv := true; endif;
  endfor;

  -- commit, with merge into the youngest committed entry
  if doCommit then
    s := OldestUncommitted();
    stb[s].cmt := true;
    if Age(s) > 0 then
      p := (s + 1) % 2;
      gotHalf := stb[p].done[0] & stb[p].mask[0] | stb[p].done[0] & stb[p].mask[1]
               | stb[p].done[1] & stb[p].mask[2] | stb[p].done[1] & stb[p].mask[3]
               | drained[0] | drained[1];
      if stb[p].cmt & !stb[p].merged & !gotHalf then
        for l : Lane do
          if stb[s].mask[l] then
            stb[p].mask[l] := true;
            stb[p].id[l] := stb[s].id[l];
            stb[p].done[LaneWord(l)] := false;
          endif;
        endfor;
        stb[s].merged := true;
        undefine stb[s].id;
        undefine stb[s].yielded;
        for l : Lane do stb[s].mask[l] := false; endfor;
        for w : Word do stb[s].done[w] := true; endfor;
      endif;
    endif;
  endif;

  -- renumber every lane a granted half wrote
  for l : Lane do
    if wrote[l] then Shift(l, drainId[l], nbk, nwb); endif;
  endfor;

  -- granted halves leave the view at the end of the grant cycle
  for w : Word do
    if drained[w] then stb[stbHead].done[w] := true; endif;
  endfor;
  if HeadDrain() then
    if stb[stbHead].done[0] & stb[stbHead].done[1] then PopHead(); endif;
  endif;

  -- squash at the end of the cycle, never removing a committed entry
  if squashOn then
    for u : Slot do
      if stb[u].valid then
        if !stb[u].cmt & AtOrAfter(stb[u].tag, squashFrom) then
          FreeSlot(u);
          stbCount := stbCount - 1;
        endif;
      endif;
    endfor;
    for i : LdIdx do
      if ldq[i].valid then
        if AtOrAfter(ldq[i].tag, squashFrom) then
          undefine ldq[i];
          ldq[i].valid := false;
        endif;
      endif;
    endfor;
    if nbk.valid then
      if AtOrAfter(nbk.tag, squashFrom) then undefine nbk; nbk.valid := false; endif;
    endif;
    if nwb.valid then
      if AtOrAfter(nwb.tag, squashFrom) then undefine nwb; nwb.valid := false; endif;
    endif;
    if retained != -1 then
      if !ldq[retained].valid then retained := -1; endif;
    endif;
    nextTag := squashFrom;
    Rebuild();
    if mustSquash & squashFrom = faultTag then
      mustSquash := false;
      undefine faultTag;
    endif;
  endif;

  -- wake loads whose hazard is gone
  for i : LdIdx do
    if ldq[i].valid then
      if ldq[i].state = L_WAIT then
        if !LoadHazard(i) then ldq[i].state := L_READY; endif;
      endif;
    endif;
  endfor;

  bk := nbk;
  wb := nwb;
  ClearInputs();
  Normalize();
end;


-- ============================================================================
-- Cycle
-- ============================================================================

-- request, store data, commit, squash and the grant of each bank; tags are
-- normalized, so the squash names an op by its distance back from the next tag
ruleset rq : Request; ds : -1..1; dc : boolean; sq : 0..3;
        g0 : Grant; g1 : Grant do
  rule "cycle"
    (ds != -1 -> (stb[ds].valid & !stb[ds].dv & !stb[ds].merged))
    & (sq != 0 -> (InFlight(TAGS - sq) & (mustSquash -> TAGS - sq = faultTag)))
    & (dc -> CanCommit())
    & (g0 = G_HART -> OfferFor(0, ReqKindOf(rq), ReqWordOf(rq)) != F_NONE)
    & (g1 = G_HART -> OfferFor(1, ReqKindOf(rq), ReqWordOf(rq)) != F_NONE)
    & (rq != 0 -> (!mustSquash & !InFlight(TAGS - WINDOW + 1)))
    & (ReqKindOf(rq) = R_LOAD -> LoadReadyPort())
    & (ReqKindOf(rq) = R_STORE -> StoreReadyPort())
  ==>
  begin
    reqKind := ReqKindOf(rq);
    if rq != 0 then
      reqWord := ReqWordOf(rq);
      reqMask := ReqMaskOf(rq);
      reqFault := (rq >= 4 & (rq - 4) % 4 >= 2);
      reqData := (rq >= 4 & (rq - 4) % 2 = 1);
    endif;
    dataSlot := ds;
    doCommit := dc;
    squashOn := (sq != 0);
    if sq != 0 then squashFrom := TAGS - sq; endif;
    grant[0] := g0;
    grant[1] := g1;
    Edge();
  end;
end;


-- ============================================================================
-- Properties
-- ============================================================================

invariant "store buffer pointers agree"
  stbCount = (exists s : Slot do stb[s].valid endexists
              ? (forall s : Slot do stb[s].valid endforall ? 2 : 1) : 0);

invariant "squash leaves the buffer contiguous"
  stbCount = 1 -> stb[stbHead].valid;

liveness "pipeline drains"
  Idle();
