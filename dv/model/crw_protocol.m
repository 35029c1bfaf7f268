-- ============================================================================
-- crw_protocol.m : store buffer, LR/SC and aq/rl protocol model
-- ============================================================================

-- Two harts and DMA share one 64-bit granule. Word 0 sits in the even bank
-- and word 1 in the odd bank, so a 64-bit drain has two halves and LRs of
-- both harts to the granule can be granted in one cycle.

const
  STB_DEPTH : 2;
  DMA_DATA  : 3;

type
  Hart    : 0..1;
  Agent   : 0..2;
  Word    : 0..1;
  Value   : 0..3;
  Pc      : 0..6;
  Slot    : 0..1;
  LdIdx   : 0..1;
  Reg     : 0..1;
  Count   : 0..2;
  Choice  : 0..3;
  Epoch   : 0..1;
  Fails   : 0..3;
  Loops   : 0..2;

  Test    : enum { T_MP, T_SB, T_CORR, T_2P2W, T_MPAMO,
                   T_LRSC_SAME, T_LRSC_SPLIT, T_LRSC_LOOP, T_LRSC_LOOP_DMA,
                   T_LOCK, T_FENCE_DMA, T_SC_LOAD };

  OpKind  : enum { OP_LW, OP_SW, OP_FENCE, OP_LR, OP_SC, OP_AMOSWAP,
                   OP_AMOOR, OP_BNEZ, OP_JUMP, OP_SIGNAL, OP_DONE };

  Op : record
    kind      : OpKind;
    addr      : Word;
    rd        : Reg;
    rs        : Reg;
    imm       : Value;
    fromReg   : boolean;
    target    : Pc;
    aq        : boolean;
    rl        : boolean;
    predR     : boolean;
    predW     : boolean;
    succR     : boolean;
  end;

  HartOpState : enum { H_IDLE, H_ISSUED, H_ANSWERED };

  StbState : enum { S_SPEC, S_CMT, S_MERGED };
  StbKind  : enum { K_ST, K_LR, K_SC, K_AMOSWAP, K_AMOOR };

  StbEntry : record
    valid   : boolean;
    state   : StbState;
    kind    : StbKind;
    tag     : Pc;
    mask    : array [Word] of boolean;
    data    : array [Word] of Value;
    dv      : boolean;
    done    : array [Word] of boolean;
    yielded : array [Word] of boolean;
  end;

  LdEntry : record
    valid   : boolean;
    tag     : Pc;
    addr    : Word;
    older   : array [Slot] of boolean;
    waitBar : boolean;
  end;

  Barrier : record
    stb : array [Slot] of boolean;
    ld  : array [LdIdx] of boolean;
  end;

  ReqMsg  : record valid : boolean; pc : Pc; end;
  DataMsg : record valid : boolean; tag : Pc; value : Value; end;
  CmtMsg  : record valid : boolean; tag : Pc; end;
  RspMsg  : record valid : boolean; value : Value; end;
  LdGnt   : record valid : boolean; value : Value; end;
  StGnt   : record
    valid : boolean;
    half  : array [Word] of boolean;
    value : Value;
  end;

  Held : record was : boolean; epoch : Epoch; end;

  Offer : enum { F_NONE, F_LOAD, F_DRAIN, F_ATOMIC, F_DMA };

var
  test      : Test;

  -- hart programs
  pc        : array [Hart] of Pc;
  regs      : array [Hart] of array [Reg] of Value;
  opState   : array [Hart] of array [Pc] of HartOpState;
  dataSent  : array [Hart] of array [Pc] of boolean;
  committed : array [Hart] of array [Pc] of boolean;

  -- LSU per hart
  stb       : array [Hart] of array [Slot] of StbEntry;
  stbHead   : array [Hart] of Slot;
  stbCount  : array [Hart] of Count;
  ldq       : array [Hart] of array [LdIdx] of LdEntry;
  barrier   : array [Hart] of Barrier;
  retained  : array [Hart] of LdIdx;

  -- messages
  req       : array [Hart] of ReqMsg;
  sd        : array [Hart] of DataMsg;
  cm        : array [Hart] of CmtMsg;
  rsp       : array [Hart] of array [Pc] of RspMsg;
  ldg       : array [Hart] of array [LdIdx] of LdGnt;
  stg       : array [Hart] of StGnt;

  -- banks, reservations, guard and claim
  mem       : array [Word] of Value;
  resv      : array [Hart] of boolean;
  guardOn   : array [Hart] of boolean;
  guardEpoch: Epoch;
  turn      : Hart;
  held      : array [Agent] of Held;
  lostTie   : array [Hart] of boolean;
  claim     : array [Hart] of boolean;

  -- progress bound of the LR/SC loops
  scFails   : array [Hart] of Fails;
  scCounted : array [Hart] of boolean;
  claimLoops: array [Hart] of Loops;

  -- DMA
  dmaLeft    : 0..1;
  dmaPending : boolean;
  dmaRead    : boolean;
  dmaValue   : Value;
  signal     : boolean;


-- ============================================================================
-- Programs
-- ============================================================================

function MkOp(k : OpKind; a : Word; rd : Reg; imm : Value) : Op;
var o : Op;
begin
  undefine o;
  o.kind    := k;
  o.addr    := a;
  o.rd      := rd;
  o.rs      := 0;
  o.imm     := imm;
  o.fromReg := false;
  o.target  := 0;
  o.aq      := false;
  o.rl      := false;
  o.predR   := false;
  o.predW   := false;
  o.succR   := false;
  return o;
end;

function MkFence(pr : boolean; pw : boolean; sr : boolean) : Op;
var o : Op;
begin
  o := MkOp(OP_FENCE, 0, 0, 0);
  o.predR := pr;
  o.predW := pw;
  o.succR := sr;
  return o;
end;

function MkBnez(rs : Reg; target : Pc) : Op;
var o : Op;
begin
  o := MkOp(OP_BNEZ, 0, 0, 0);
  o.rs := rs;
  o.target := target;
  return o;
end;

function MkJump(target : Pc) : Op;
var o : Op;
begin
  o := MkOp(OP_JUMP, 0, 0, 0);
  o.target := target;
  return o;
end;

function MkSc(a : Word; rd : Reg; rs : Reg) : Op;
var o : Op;
begin
  o := MkOp(OP_SC, a, rd, 0);
  o.rs := rs;
  o.fromReg := true;
  return o;
end;

function Prog(t : Test; h : Hart; p : Pc) : Op;
var o : Op;
begin
  o := MkOp(OP_DONE, 0, 0, 0);
  switch t

  -- message passing, fence w,w and fence r,r
  case T_MP:
    if h = 0 then
      if     p = 0 then o := MkOp(OP_SW, 0, 0, 1);
      elsif  p = 1 then o := MkFence(false, true, false);
      elsif  p = 2 then o := MkOp(OP_SW, 1, 0, 1);
      endif;
    else
      if     p = 0 then o := MkOp(OP_LW, 1, 0, 0);
      elsif  p = 1 then o := MkFence(true, false, true);
      elsif  p = 2 then o := MkOp(OP_LW, 0, 1, 0);
      endif;
    endif;

  -- store buffering, fence rw,rw
  case T_SB:
    if     p = 0 then o := MkOp(OP_SW, h, 0, 1);
    elsif  p = 1 then o := MkFence(true, true, true);
    elsif  p = 2 then o := MkOp(OP_LW, 1 - h, 0, 0);
    endif;

  -- read-read coherence, with a forwarded own load on hart 0
  case T_CORR:
    if h = 0 then
      if     p = 0 then o := MkOp(OP_SW, 0, 0, 1);
      elsif  p = 1 then o := MkOp(OP_LW, 0, 0, 0);
      elsif  p = 2 then o := MkOp(OP_SW, 0, 0, 2);
      endif;
    else
      if     p = 0 then o := MkOp(OP_LW, 0, 0, 0);
      elsif  p = 1 then o := MkOp(OP_LW, 0, 1, 0);
      endif;
    endif;

  -- 2+2W with fence w,w
  case T_2P2W:
    if     p = 0 then o := MkOp(OP_SW, h, 0, 1);
    elsif  p = 1 then o := MkFence(false, true, false);
    elsif  p = 2 then o := MkOp(OP_SW, 1 - h, 0, 2);
    endif;

  -- message passing through amoswap.rl and amoor.aq
  case T_MPAMO:
    if h = 0 then
      if     p = 0 then o := MkOp(OP_SW, 0, 0, 1);
      elsif  p = 1 then o := MkOp(OP_AMOSWAP, 1, 1, 1); o.rl := true;
      endif;
    else
      if     p = 0 then o := MkOp(OP_AMOOR, 1, 0, 0); o.aq := true;
      elsif  p = 1 then o := MkOp(OP_LW, 0, 1, 0);
      endif;
    endif;

  -- LR/SC increment loops on one word, DMA writes the other word
  case T_LRSC_SAME:
    if     p = 0 then o := MkOp(OP_LR, 0, 0, 0);
    elsif  p = 1 then o := MkSc(0, 1, 0);
    elsif  p = 2 then o := MkBnez(1, 0);
    endif;

  -- two LR/SC increments per hart, each hart on its own word
  case T_LRSC_SPLIT:
    if     p = 0 then o := MkOp(OP_LR, h, 0, 0);
    elsif  p = 1 then o := MkSc(h, 1, 0);
    elsif  p = 2 then o := MkBnez(1, 0);
    elsif  p = 3 then o := MkOp(OP_LR, h, 0, 0);
    elsif  p = 4 then o := MkSc(h, 1, 0);
    elsif  p = 5 then o := MkBnez(1, 3);
    endif;

  -- endless LR/SC loops on one word, in the second pair with DMA writes to
  -- the other word. The SC stores a constant, which keeps the states down,
  -- because only the reservations decide its outcome.
  case T_LRSC_LOOP, T_LRSC_LOOP_DMA:
    if     p = 0 then o := MkOp(OP_LR, 0, 0, 0);
    elsif  p = 1 then o := MkOp(OP_SC, 0, 1, 1);
    elsif  p = 2 then o := MkBnez(1, 0);
    elsif  p = 3 then o := MkJump(0);
    endif;

  -- lock poll with lr.w/bnez against a releasing store
  case T_LOCK:
    if h = 0 then
      if     p = 0 then o := MkOp(OP_LR, 0, 0, 0);
      elsif  p = 1 then o := MkBnez(0, 0);
      endif;
    else
      if     p = 0 then o := MkOp(OP_SW, 0, 0, 0);
      endif;
    endif;

  -- fence w,w then a doorbell outside the TCM starts a DMA read
  case T_FENCE_DMA:
    if h = 0 then
      if     p = 0 then o := MkOp(OP_SW, 0, 0, 1);
      elsif  p = 1 then o := MkFence(false, true, false);
      elsif  p = 2 then o := MkOp(OP_SIGNAL, 0, 0, 0);
      endif;
    endif;

  -- a load behind a failing SC to its word must not see the SC data
  case T_SC_LOAD:
    if h = 0 then
      if     p = 0 then o := MkSc(0, 1, 0);
      elsif  p = 1 then o := MkOp(OP_LW, 0, 0, 0);
      endif;
    endif;

  endswitch;
  return o;
end;

function KindAt(h : Hart; p : Pc) : OpKind;
var o : Op;
begin
  o := Prog(test, h, p);
  return o.kind;
end;

function RsAt(h : Hart; p : Pc) : Reg;
var o : Op;
begin
  o := Prog(test, h, p);
  return o.rs;
end;

function FromRegAt(h : Hart; p : Pc) : boolean;
var o : Op;
begin
  o := Prog(test, h, p);
  return o.fromReg;
end;

function OrValue(x : Value; y : Value) : Value;
var r : Value;
begin
  r := 0;
  if x % 2 = 1 | y % 2 = 1 then r := r + 1; endif;
  if x >= 2 | y >= 2 then r := r + 2; endif;
  return r;
end;

function IsMem(k : OpKind) : boolean;
begin
  return k != OP_BNEZ & k != OP_JUMP & k != OP_SIGNAL & k != OP_DONE;
end;

function Endless(t : Test) : boolean;
begin
  return t = T_LRSC_LOOP | t = T_LRSC_LOOP_DMA;
end;

function IsStoreLike(k : OpKind) : boolean;
begin
  return k = OP_SW | k = OP_LR | k = OP_SC | k = OP_AMOSWAP | k = OP_AMOOR;
end;

function NeedsData(k : OpKind) : boolean;
begin
  return k = OP_SW | k = OP_SC | k = OP_AMOSWAP | k = OP_AMOOR;
end;

function WritesReg(k : OpKind) : boolean;
begin
  return k = OP_LW | k = OP_LR | k = OP_SC | k = OP_AMOSWAP | k = OP_AMOOR;
end;


-- ============================================================================
-- Store buffer helpers
-- ============================================================================

function StbAge(h : Hart; s : Slot) : Slot;
begin
  return (s + STB_DEPTH - stbHead[h]) % STB_DEPTH;
end;

function StbTail(h : Hart) : Slot;
begin
  return (stbHead[h] + stbCount[h]) % STB_DEPTH;
end;

function HeadIsAtomic(h : Hart) : boolean;
var e : StbEntry;
begin
  if stbCount[h] = 0 then return false; endif;
  e := stb[h][stbHead[h]];
  return e.state = S_CMT & e.dv & e.kind != K_ST;
end;

function HeadIsDrain(h : Hart) : boolean;
var e : StbEntry;
begin
  if stbCount[h] = 0 then return false; endif;
  e := stb[h][stbHead[h]];
  return e.state = S_CMT & e.dv & e.kind = K_ST;
end;

-- a write of this agent is waiting at its bank
function WriteWaiting(a : Agent) : boolean;
var e : StbEntry;
begin
  if a = 2 then return dmaPending & !dmaRead; endif;
  if HeadIsDrain(a) then return true; endif;
  if HeadIsAtomic(a) then
    e := stb[a][stbHead[a]];
    return e.kind != K_LR;
  endif;
  return false;
end;

function WriteHeld(a : Agent) : boolean;
begin
  return exists g : Hart do guardOn[g] & g != a endexists;
end;

procedure FreeSlot(h : Hart; s : Slot);
begin
  undefine stb[h][s];
  stb[h][s].valid := false;
  barrier[h].stb[s] := false;
  for i : LdIdx do
    if ldq[h][i].valid then ldq[h][i].older[s] := false; endif;
  endfor;
end;

procedure PopHead(h : Hart);
begin
  FreeSlot(h, stbHead[h]);
  stbHead[h] := (stbHead[h] + 1) % STB_DEPTH;
  stbCount[h] := stbCount[h] - 1;

  -- a merged slot is freed when the head passes it
  if stbCount[h] > 0 then
    if stb[h][stbHead[h]].state = S_MERGED then
      FreeSlot(h, stbHead[h]);
      stbHead[h] := (stbHead[h] + 1) % STB_DEPTH;
      stbCount[h] := stbCount[h] - 1;
    endif;
  endif;
end;


-- ============================================================================
-- Load queue helpers
-- ============================================================================

function BarrierActive(h : Hart) : boolean;
begin
  return exists s : Slot do barrier[h].stb[s] endexists
       | exists i : LdIdx do barrier[h].ld[i] endexists;
end;

-- youngest older entry that still covers the word, or -1
function ForwardSlot(h : Hart; i : LdIdx) : -1..1;
var best : -1..1;
var e : StbEntry;
begin
  best := -1;
  for s : Slot do
    if ldq[h][i].older[s] then
      e := stb[h][s];
      if e.state != S_MERGED & e.mask[ldq[h][i].addr]
         & !e.done[ldq[h][i].addr] then
        if best = -1 then
          best := s;
        elsif StbAge(h, s) > StbAge(h, best) then
          best := s;
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

function LoadReady(h : Hart; i : LdIdx) : boolean;
var fs : -1..1;
var e : StbEntry;
begin
  if !ldq[h][i].valid then return false; endif;
  if ldq[h][i].waitBar then return false; endif;

  -- same-word loads in order
  for j : LdIdx do
    if j != i & ldq[h][j].valid then
      if ldq[h][j].addr = ldq[h][i].addr & ldq[h][j].tag < ldq[h][i].tag then
        return false;
      endif;
    endif;
  endfor;

  -- missing data or unperformed atomic in an older entry
  fs := ForwardSlot(h, i);
  if fs != -1 then
    e := stb[h][fs];
    if !e.dv | e.kind != K_ST then return false; endif;
  endif;
  return true;
end;

-- IS slot holder: retained load, then committed atomic, then oldest ready load
function SlotLoad(h : Hart) : -1..1;
var best : -1..1;
begin
  if !isundefined(retained[h]) then return retained[h]; endif;
  if HeadIsAtomic(h) & !(WriteWaiting(h) & WriteHeld(h)) then return -1; endif;
  best := -1;
  for i : LdIdx do
    if LoadReady(h, i) then
      if best = -1 then
        best := i;
      elsif ldq[h][i].tag < ldq[h][best].tag then
        best := i;
      endif;
    endif;
  endfor;
  return best;
end;

function SlotAtomic(h : Hart) : boolean;
begin
  return isundefined(retained[h]) & HeadIsAtomic(h)
       & !(WriteWaiting(h) & WriteHeld(h));
end;

function OfferAt(a : Agent; b : Word) : Offer;
var sl : -1..1;
var drain : boolean;
var e : StbEntry;
begin
  if a = 2 then
    if dmaRead then
      if dmaPending & b = 0 then return F_DMA; endif;
    else
      if dmaPending & !WriteHeld(2) & b = 1 then return F_DMA; endif;
    endif;
    return F_NONE;
  endif;

  sl := SlotLoad(a);
  drain := false;
  if HeadIsDrain(a) & !WriteHeld(a) then
    e := stb[a][stbHead[a]];
    drain := e.mask[b] & !e.done[b];
  endif;

  if sl != -1 then
    if ldq[a][sl].addr = b then
      if drain & (stbCount[a] = STB_DEPTH | stb[a][stbHead[a]].yielded[b]) then
        return F_DRAIN;
      endif;
      return F_LOAD;
    endif;
  endif;
  if drain then return F_DRAIN; endif;
  if SlotAtomic(a) then
    e := stb[a][stbHead[a]];

    -- In the endless loops an SC held by this hart's guard goes before this
    -- hart's next LR. The SC is offered again from the cycle after the guard
    -- ends, when this hart ranks last at the bank, so at most one DMA beat is
    -- granted ahead of it. The next LR is committed after the response of
    -- this hart's SC and is first offered in the third cycle after the guard
    -- ends.
    if e.kind = K_LR & Endless(test) & held[1 - a].was then return F_NONE; endif;

    if (e.mask[b]) then return F_ATOMIC; endif;
  endif;
  return F_NONE;
end;

function AnyWork() : boolean;
begin
  return exists a : Agent do
           exists b : Word do OfferAt(a, b) != F_NONE endexists
           | (WriteWaiting(a) & WriteHeld(a))
         endexists;
end;

function LoadValue(h : Hart; i : LdIdx) : Value;
var fs : -1..1;
begin
  fs := ForwardSlot(h, i);
  if fs != -1 then return stb[h][fs].data[ldq[h][i].addr]; endif;
  return mem[ldq[h][i].addr];
end;

function HartFinished(h : Hart) : boolean;
var o : Op;
begin
  o := Prog(test, h, pc[h]);
  if o.kind != OP_DONE then return false; endif;
  for p : Pc do
    if p < pc[h] then
      o := Prog(test, h, p);
      if IsMem(o.kind) then
        if opState[h][p] != H_ANSWERED then return false; endif;
        if IsStoreLike(o.kind) & !committed[h][p] then return false; endif;
      endif;
    endif;
  endfor;
  return stbCount[h] = 0;
end;

function AllFinished() : boolean;
begin
  return HartFinished(0) & HartFinished(1) & !dmaPending & dmaLeft = 0;
end;


-- ============================================================================
-- Start states
-- ============================================================================

procedure Reset(t : Test);
begin
  undefine pc; undefine regs; undefine opState; undefine dataSent;
  undefine committed; undefine stb; undefine ldq; undefine barrier;
  undefine retained; undefine req; undefine sd; undefine cm; undefine rsp;
  undefine ldg; undefine stg; undefine held; undefine guardEpoch;
  undefine scFails; undefine scCounted; undefine claimLoops;

  test := t;
  for h : Hart do
    pc[h] := 0;
    regs[h][0] := 0;
    regs[h][1] := 0;
    for p : Pc do
      opState[h][p] := H_IDLE;
      rsp[h][p].valid := false;
    endfor;
    for s : Slot do stb[h][s].valid := false; barrier[h].stb[s] := false; endfor;
    for i : LdIdx do
      ldq[h][i].valid := false;
      barrier[h].ld[i] := false;
      ldg[h][i].valid := false;
    endfor;
    stbHead[h] := 0;
    stbCount[h] := 0;
    req[h].valid := false;
    sd[h].valid := false;
    cm[h].valid := false;
    stg[h].valid := false;
    resv[h] := false;
    lostTie[h] := false;
    guardOn[h] := false;
    claim[h] := false;
    if Endless(t) then
      scFails[h] := 0;
      claimLoops[h] := 0;
    endif;
  endfor;
  for a : Agent do held[a].was := false; endfor;
  for w : Word do mem[w] := 0; endfor;
  guardEpoch := 0;
  turn := 0;
  dmaPending := false;
  dmaLeft := 0;
  dmaRead := (t = T_FENCE_DMA);
  signal := false;

  if t = T_LOCK then mem[0] := 1; endif;
  if t = T_LRSC_SAME | t = T_LOCK | t = T_FENCE_DMA then dmaLeft := 1; endif;
end;

ruleset t : Test do
  startstate "reset"
  begin
    Reset(t);
  end;
end;


-- ============================================================================
-- Hart model
-- ============================================================================

function OlderDone(h : Hart; p : Pc) : boolean;
var o : Op;
begin
  for q : Pc do
    if q < p then
      o := Prog(test, h, q);
      if IsMem(o.kind) then
        if opState[h][q] != H_ANSWERED then return false; endif;
        if IsStoreLike(o.kind) & !committed[h][q] then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

-- every older op that writes this register has answered
function RegReady(h : Hart; p : Pc; r : Reg) : boolean;
var o : Op;
begin
  for q : Pc do
    if q < p then
      o := Prog(test, h, q);
      if WritesReg(o.kind) & o.rd = r & opState[h][q] != H_ANSWERED then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

ruleset h : Hart do

  rule "hart issues"
    IsMem(KindAt(h, pc[h])) & !req[h].valid
  ==>
  begin
    req[h].valid := true;
    req[h].pc := pc[h];
    opState[h][pc[h]] := H_ISSUED;
    dataSent[h][pc[h]] := false;
    committed[h][pc[h]] := false;
    pc[h] := pc[h] + 1;
  end;

  rule "hart rings doorbell"
    KindAt(h, pc[h]) = OP_SIGNAL & OlderDone(h, pc[h])
  ==>
  begin
    signal := true;
    pc[h] := pc[h] + 1;
  end;

  rule "hart branches"
    (KindAt(h, pc[h]) = OP_BNEZ | KindAt(h, pc[h]) = OP_JUMP)
    & RegReady(h, pc[h], RsAt(h, pc[h]))
    & OlderDone(h, pc[h])
  ==>
  var o : Op;
  begin
    o := Prog(test, h, pc[h]);
    if o.kind = OP_JUMP | regs[h][o.rs] != 0 then
      for p : Pc do
        if p >= o.target & p < pc[h] then
          opState[h][p] := H_IDLE;
          undefine dataSent[h][p];
          undefine committed[h][p];
        endif;
      endfor;
      pc[h] := o.target;
    else
      pc[h] := pc[h] + 1;
    endif;
  end;

  ruleset p : Pc do

    rule "hart sends store data"
      opState[h][p] != H_IDLE & NeedsData(KindAt(h, p))
      & !dataSent[h][p] & !sd[h].valid
      & !(req[h].valid & req[h].pc = p)
      & (!FromRegAt(h, p) | RegReady(h, p, RsAt(h, p)))
    ==>
    var o : Op;
    begin
      o := Prog(test, h, p);
      sd[h].valid := true;
      sd[h].tag := p;
      if o.fromReg then
        sd[h].value := (regs[h][o.rs] + 1) % 4;
      else
        sd[h].value := o.imm;
      endif;
      dataSent[h][p] := true;
    end;

    -- plain stores after their response, atomics before it, all in order
    rule "hart commits"
      opState[h][p] != H_IDLE & IsStoreLike(KindAt(h, p))
      & !committed[h][p] & !cm[h].valid
      & !(req[h].valid & req[h].pc = p)
      & OlderDone(h, p)
      & (KindAt(h, p) = OP_LR | dataSent[h][p])
      & !(sd[h].valid & sd[h].tag = p)
      & (KindAt(h, p) != OP_SW | opState[h][p] = H_ANSWERED)
    ==>
    begin
      cm[h].valid := true;
      cm[h].tag := p;
      committed[h][p] := true;
    end;

    rule "hart receives response"
      rsp[h][p].valid
    ==>
    var o : Op;
    begin
      if opState[h][p] != H_ISSUED then
        error "response for a tag that is not in flight";
      endif;
      o := Prog(test, h, p);
      if WritesReg(o.kind) then regs[h][o.rd] := rsp[h][p].value; endif;
      opState[h][p] := H_ANSWERED;
      undefine rsp[h][p];
      rsp[h][p].valid := false;
    end;

  end;
end;


-- ============================================================================
-- LSU: request, store data and commit
-- ============================================================================

procedure Respond(h : Hart; p : Pc; v : Value);
begin
  if rsp[h][p].valid then error "second response for one tag"; endif;
  rsp[h][p].valid := true;
  rsp[h][p].value := v;
end;

ruleset h : Hart do

  rule "lsu accepts request"
    req[h].valid
  ==>
  var o : Op;
  var p : Pc;
  var s : Slot;
  var free : -1..1;
  var accept : boolean;
  begin
    p := req[h].pc;
    o := Prog(test, h, p);
    accept := false;

    switch o.kind

    case OP_LW:
      free := -1;
      for i : LdIdx do
        if !ldq[h][i].valid then free := i; endif;
      endfor;
      if free != -1 then
        undefine ldq[h][free];
        ldq[h][free].valid := true;
        ldq[h][free].tag := p;
        ldq[h][free].addr := o.addr;
        for t : Slot do ldq[h][free].older[t] := stb[h][t].valid; endfor;
        ldq[h][free].waitBar := BarrierActive(h);
        accept := true;
      endif;

    case OP_FENCE:
      -- a fence ordering older writes waits for an empty store buffer
      if (!o.predW | stbCount[h] = 0) & !(o.succR & BarrierActive(h)) then
        if o.succR then
          for t : Slot do barrier[h].stb[t] := stb[h][t].valid; endfor;
          for i : LdIdx do
            barrier[h].ld[i] := o.predR & ldq[h][i].valid;
          endfor;
        endif;
        Respond(h, p, 0);
        accept := true;
      endif;

    else
      if stbCount[h] < STB_DEPTH & !(o.aq & BarrierActive(h)) then
        s := StbTail(h);
        undefine stb[h][s];
        stb[h][s].valid := true;
        stb[h][s].state := S_SPEC;
        stb[h][s].tag := p;
        for w : Word do
          stb[h][s].mask[w] := (w = o.addr);
          stb[h][s].done[w] := (w != o.addr);
          stb[h][s].yielded[w] := false;
        endfor;
        stb[h][s].dv := (o.kind = OP_LR);
        switch o.kind
          case OP_SW:      stb[h][s].kind := K_ST;
          case OP_LR:      stb[h][s].kind := K_LR;
          case OP_SC:      stb[h][s].kind := K_SC;
          case OP_AMOSWAP: stb[h][s].kind := K_AMOSWAP;
          case OP_AMOOR:   stb[h][s].kind := K_AMOOR;
        endswitch;
        stbCount[h] := stbCount[h] + 1;

        -- aq barrier covers the atomic itself
        if o.aq then
          for t : Slot do barrier[h].stb[t] := stb[h][t].valid; endfor;
        endif;

        if o.kind = OP_SW then Respond(h, p, 0); endif;
        accept := true;
      endif;

    endswitch;

    if accept then
      undefine req[h];
      req[h].valid := false;
    endif;
  end;

  rule "lsu receives store data"
    sd[h].valid
  ==>
  var found : boolean;
  begin
    found := false;
    for s : Slot do
      if stb[h][s].valid then
        if stb[h][s].state = S_SPEC & stb[h][s].tag = sd[h].tag
           & !stb[h][s].dv & stb[h][s].kind != K_LR then
          for w : Word do
            if stb[h][s].mask[w] then stb[h][s].data[w] := sd[h].value; endif;
          endfor;
          stb[h][s].dv := true;
          found := true;
        endif;
      endif;
    endfor;
    if !found then error "store data for no waiting entry"; endif;
    undefine sd[h];
    sd[h].valid := false;
  end;

  rule "lsu receives commit"
    cm[h].valid
  ==>
  var s : Slot;
  var prev : Slot;
  var e : StbEntry;
  var oldest : -1..1;
  begin
    -- commit must name the oldest speculative entry
    oldest := -1;
    for t : Slot do
      if stb[h][t].valid then
        if stb[h][t].state = S_SPEC then
          if oldest = -1 then
            oldest := t;
          elsif StbAge(h, t) < StbAge(h, oldest) then
            oldest := t;
          endif;
        endif;
      endif;
    endfor;
    if oldest = -1 then error "commit with no speculative entry"; endif;
    s := oldest;
    if stb[h][s].tag != cm[h].tag then error "commit out of order"; endif;
    if !stb[h][s].dv then error "commit before store data"; endif;
    stb[h][s].state := S_CMT;

    -- merge into the youngest committed entry if no half of it is granted
    if stb[h][s].kind = K_ST & StbAge(h, s) > 0 then
      prev := (s + STB_DEPTH - 1) % STB_DEPTH;
      e := stb[h][prev];
      if e.state = S_CMT & e.kind = K_ST
         & !exists w : Word do e.mask[w] & e.done[w] endexists
         & !(prev = stbHead[h] & stg[h].valid) then
        for w : Word do
          if stb[h][s].mask[w] then
            stb[h][prev].mask[w] := true;
            stb[h][prev].done[w] := false;
            stb[h][prev].data[w] := stb[h][s].data[w];
          endif;
        endfor;
        undefine stb[h][s].data;
        undefine stb[h][s].yielded;
        stb[h][s].state := S_MERGED;
        for w : Word do
          stb[h][s].mask[w] := false;
          stb[h][s].done[w] := true;
        endfor;
      endif;
    endif;

    undefine cm[h];
    cm[h].valid := false;
  end;

end;


-- ============================================================================
-- LSU: grants from the banks
-- ============================================================================

ruleset h : Hart do

  ruleset i : LdIdx do
    rule "lsu receives load data"
      ldg[h][i].valid
    ==>
    begin
      if !ldq[h][i].valid then error "load data for an empty entry"; endif;
      Respond(h, ldq[h][i].tag, ldg[h][i].value);
      barrier[h].ld[i] := false;
      undefine ldq[h][i];
      ldq[h][i].valid := false;
      undefine ldg[h][i];
      ldg[h][i].valid := false;
      if !BarrierActive(h) then
        for j : LdIdx do
          if ldq[h][j].valid then ldq[h][j].waitBar := false; endif;
        endfor;
      endif;
    end;
  end;

  rule "lsu receives store-lane grant"
    stg[h].valid
  ==>
  var e : StbEntry;
  begin
    if stbCount[h] = 0 then error "store grant with empty buffer"; endif;
    e := stb[h][stbHead[h]];
    if e.state != S_CMT then error "store grant to uncommitted head"; endif;

    if e.kind = K_ST then
      for w : Word do
        if stg[h].half[w] then
          if !e.mask[w] | e.done[w] then error "grant of a half not presented"; endif;
          stb[h][stbHead[h]].done[w] := true;
        endif;
      endfor;
      if forall w : Word do stb[h][stbHead[h]].done[w] endforall then
        PopHead(h);
      endif;
    else
      Respond(h, e.tag, stg[h].value);
      PopHead(h);
    endif;

    if !BarrierActive(h) then
      for j : LdIdx do
        if ldq[h][j].valid then ldq[h][j].waitBar := false; endif;
      endfor;
    endif;

    undefine stg[h];
    stg[h].valid := false;
  end;

end;


-- ============================================================================
-- Crossbar, banks, reservations and guard
-- ============================================================================

function GrantsPending() : boolean;
begin
  return exists h : Hart do
           stg[h].valid | exists i : LdIdx do ldg[h][i].valid endexists
         endexists;
end;

procedure EndGuardOf(h : Hart);
begin
  guardOn[h] := false;
end;

procedure ArmGuard(h : Hart);
begin
  guardOn[h] := true;
  guardEpoch := 1 - guardEpoch;
end;

-- per bank: 0 and 1 are the harts, 2 is DMA, 3 is no grant
ruleset c0 : Choice; c1 : Choice do
  rule "bank cycle"
    !GrantsPending() & AnyWork()
    & (c0 = 3 -> forall a : Agent do OfferAt(a, 0) = F_NONE endforall)
    & (c0 < 3 -> OfferAt(c0, 0) != F_NONE)
    & (c1 = 3 -> forall a : Agent do OfferAt(a, 1) = F_NONE endforall)
    & (c1 < 3 -> OfferAt(c1, 1) != F_NONE)
  ==>
  var offer   : array [Agent] of array [Word] of Offer;
  var pick    : array [Word] of Choice;
  var slotLd  : array [Hart] of -1..1;
  var resvIn  : array [Hart] of boolean;
  var claimIn : array [Hart] of boolean;
  var resvOff : array [Hart] of boolean;
  var lrGnt   : array [Hart] of boolean;
  var eligible: array [Hart] of boolean;
  var e       : StbEntry;
  var v       : Value;
  var ok      : boolean;
  var a       : Agent;
  var i       : LdIdx;
  begin
    pick[0] := c0;
    pick[1] := c1;
    for x : Agent do
      for b : Word do offer[x][b] := OfferAt(x, b); endfor;
    endfor;
    for h : Hart do
      slotLd[h] := SlotLoad(h);
      resvIn[h] := resv[h];
      claimIn[h] := claim[h];
      resvOff[h] := false;
      lrGnt[h] := false;
    endfor;

    -- writes waiting behind the guard
    for x : Agent do
      if WriteWaiting(x) & WriteHeld(x) then
        if held[x].was & held[x].epoch != guardEpoch then
          error "write held by a second guard";
        endif;
        held[x].was := true;
        held[x].epoch := guardEpoch;
      endif;
    endfor;

    -- a drain half goes first once its own load has been granted ahead of it
    for h : Hart do
      for b : Word do
        if offer[h][b] = F_LOAD & pick[b] = h & HeadIsDrain(h) & !WriteHeld(h) then
          if stb[h][stbHead[h]].mask[b] & !stb[h][stbHead[h]].done[b] then
            stb[h][stbHead[h]].yielded[b] := true;
          endif;
        endif;
      endfor;
    endfor;

    -- grants
    for b : Word do
      if pick[b] < 3 then
        a := pick[b];
        switch offer[a][b]

        case F_LOAD:
          i := slotLd[a];
          ldg[a][i].valid := true;
          ldg[a][i].value := LoadValue(a, i);
          undefine retained[a];

        case F_DRAIN:
          e := stb[a][stbHead[a]];
          mem[b] := e.data[b];
          stg[a].valid := true;
          stg[a].half[b] := true;
          if isundefined(stg[a].half[1 - b]) then stg[a].half[1 - b] := false; endif;
          stg[a].value := 0;
          resvOff[1 - a] := true;
          EndGuardOf(a);
          claim[a] := false;

        case F_ATOMIC:
          e := stb[a][stbHead[a]];
          stg[a].valid := true;
          for w : Word do stg[a].half[w] := false; endfor;
          switch e.kind
          case K_LR:
            stg[a].value := mem[b];
            lrGnt[a] := true;
            EndGuardOf(a);
            claim[a] := false;
            if Endless(test) then scCounted[a] := !claimIn[1 - a]; endif;
          case K_SC:
            ok := resvIn[a];
            if guardOn[a] & !ok then
              error "SC fails under its own guard";
            endif;
            if ok then
              mem[b] := e.data[b];
              resvOff[1 - a] := true;
              stg[a].value := 0;
            else
              stg[a].value := 1;
            endif;
            resvOff[a] := true;
            EndGuardOf(a);

            -- A failure after an LR that performed under the other hart's
            -- claim neither counts nor clears the count.
            if Endless(test) then
              if ok then
                scFails[a] := 0;
              elsif scCounted[a] & scFails[a] < 3 then
                scFails[a] := scFails[a] + 1;
              endif;
              undefine scCounted[a];
            endif;
          case K_AMOSWAP:
            stg[a].value := mem[b];
            mem[b] := e.data[b];
            resvOff[1 - a] := true;
            EndGuardOf(a);
            claim[a] := false;
          case K_AMOOR:
            v := mem[b];
            stg[a].value := v;
            mem[b] := OrValue(v, e.data[b]);
            resvOff[1 - a] := true;
            EndGuardOf(a);
            claim[a] := false;
          endswitch;

        case F_DMA:
          if dmaRead then
            dmaValue := mem[b];
          else
            mem[b] := DMA_DATA;
            resvOff[0] := true;
            resvOff[1] := true;
          endif;
          dmaPending := false;
        endswitch;

      endif;
    endfor;

    -- same-cycle writes to the granule are ordered before an LR
    for h : Hart do
      if resvOff[h] then resv[h] := false; endif;
      if lrGnt[h] then resv[h] := true; endif;
    endfor;

    -- a write stops waiting once its lane is done
    if pick[1] = 2 then
      held[2].was := false;
      undefine held[2].epoch;
    endif;
    for h : Hart do
      if stg[h].valid & held[h].was then
        e := stb[h][stbHead[h]];
        if e.kind != K_ST
           | forall w : Word do e.done[w] | stg[h].half[w] endforall then
          held[h].was := false;
          undefine held[h].epoch;
        endif;
      endif;
    endfor;

    -- an IS-slot load that lost keeps the slot
    for h : Hart do
      if slotLd[h] != -1 then
        if !ldg[h][slotLd[h]].valid then retained[h] := slotLd[h]; endif;
      endif;
    endfor;

    -- guard arming
    for h : Hart do
      eligible[h] := lrGnt[h]
                   & !exists g : Hart do guardOn[g] endexists
                   & !exists x : Agent do held[x].was endexists
                   & !claimIn[1 - h];
    endfor;
    if eligible[0] & eligible[1] then
      ArmGuard(turn);
      turn := 1 - turn;
      for h : Hart do
        if !guardOn[h] then
          if lostTie[h] then error "hart lost two arming ties in a row"; endif;
          lostTie[h] := true;
        else
          lostTie[h] := false;
        endif;
      endfor;
    else
      for h : Hart do
        if eligible[h] then ArmGuard(h); endif;
      endfor;
    endif;

    -- claim for an LR that armed no guard
    if lrGnt[0] & lrGnt[1] & !guardOn[0] & !guardOn[1]
       & !claimIn[0] & !claimIn[1] then
      claim[turn] := true;
    else
      for h : Hart do
        if lrGnt[h] & !guardOn[h] & !claimIn[1 - h] then claim[h] := true; endif;
      endfor;
    endif;

    -- LRs that renewed their own claim
    if Endless(test) then
      for h : Hart do
        if !claim[h] then
          claimLoops[h] := 0;
        elsif lrGnt[h] & claimIn[h] & claimLoops[h] < 2 then
          claimLoops[h] := claimLoops[h] + 1;
        endif;
      endfor;
    endif;
  end;
end;

-- The guard times out only when its hart has left the LR/SC sequence. In the
-- finite programs it may also time out while the SC waits in its request, so
-- they see an SC that comes after its guard has run out.
ruleset h : Hart do
  rule "guard expires"
    guardOn[h]
    & KindAt(h, pc[h]) != OP_SC
    & !(Endless(test) & req[h].valid & KindAt(h, req[h].pc) = OP_SC)
    & !exists s : Slot do stb[h][s].valid & stb[h][s].kind = K_SC endexists
  ==>
  begin
    EndGuardOf(h);
  end;
end;

-- A claim runs out only once its hart's program has ended, because every loop
-- here is taken to stay within the 128 cycles of the claim.
ruleset h : Hart do
  rule "claim expires"
    claim[h] & KindAt(h, pc[h]) = OP_DONE
  ==>
  begin
    claim[h] := false;
    if Endless(test) then claimLoops[h] := 0; endif;
  end;
end;

rule "dma starts"
  (dmaLeft > 0 | test = T_LRSC_LOOP_DMA) & !dmaPending & (!dmaRead | signal)
==>
begin
  if dmaLeft > 0 then dmaLeft := dmaLeft - 1; endif;
  dmaPending := true;
end;


-- ============================================================================
-- Properties
-- ============================================================================

invariant "MP with fences"
  test = T_MP & AllFinished() -> !(regs[1][0] = 1 & regs[1][1] = 0);

invariant "SB with fences"
  test = T_SB & AllFinished() -> !(regs[0][0] = 0 & regs[1][0] = 0);

invariant "CoRR"
  test = T_CORR & AllFinished() -> regs[1][0] <= regs[1][1];

invariant "no store lost"
  test = T_CORR & AllFinished() -> mem[0] = 2;

invariant "fence w,w orders older stores before the doorbell"
  test = T_FENCE_DMA & AllFinished() -> dmaValue = 1;

invariant "own store forwarded"
  test = T_CORR & AllFinished() -> regs[0][0] = 1;

invariant "2+2W with fences"
  test = T_2P2W & AllFinished() -> !(mem[0] = 1 & mem[1] = 1);

invariant "MP through aq and rl"
  test = T_MPAMO & AllFinished() -> !(regs[1][0] = 1 & regs[1][1] = 0);

invariant "LR/SC increments on one word are atomic"
  test = T_LRSC_SAME & AllFinished() -> mem[0] = 2;

invariant "LR/SC increments on two words are atomic"
  test = T_LRSC_SPLIT & AllFinished() -> mem[0] = 2 & mem[1] = 2;

invariant "load behind a failed SC"
  test = T_SC_LOAD & AllFinished() -> regs[0][0] = 0 & regs[0][1] = 1 & mem[0] = 0;

invariant "lock released"
  test = T_LOCK & AllFinished() -> mem[0] = 0 & regs[0][0] = 0;

invariant "at most one guard per granule"
  !(guardOn[0] & guardOn[1]);

invariant "no hart fails three SCs in a row outside the other hart's claim"
  Endless(test) -> forall h : Hart do scFails[h] <= 2 endforall;

invariant "a claim lasts at most two LRs of its hart"
  Endless(test) -> forall h : Hart do claimLoops[h] <= 1 endforall;

liveness "every program finishes"
  AllFinished() | Endless(test);

liveness "hart 0 completes a loop"
  Endless(test) -> pc[0] = 2 & opState[0][1] = H_ANSWERED & regs[0][1] = 0;

liveness "hart 1 completes a loop"
  Endless(test) -> pc[1] = 2 & opState[1][1] = H_ANSWERED & regs[1][1] = 0;
