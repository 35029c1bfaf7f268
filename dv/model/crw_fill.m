-- ============================================================================
-- crw_fill.m : one bank's fill, write-back and scrub cycles
-- ============================================================================

-- One rule is one bank cycle, and the other rules are inputs that arrive
-- between cycles. Data is abstracted to freshness: every write of an agent
-- or an initialization gives its word a new value, and each copy of a word
-- (the stored word, a fill register, the write-back register and its loading
-- stage) carries one bit that says whether it still equals the value of the
-- last write. A copy that a write does not update is marked stale, so a
-- merge, an AMO, a write-back or a read that uses it shows as a stale word.
--
-- Hart 0 has a store buffer of three entries, the head and two entries
-- behind it, and two fill registers at the bank. An entry is a fill-ahead
-- candidate from its check on, committed or not, and the second entry may
-- be written with the head's last half when the bank is otherwise idle.
--
-- The full product of agents, bit errors, speculation and bound counters
-- does not finish in the time limit, so the model is cut down as follows.
-- Every start state picks one of three setups. ERRORS has bit errors, scrub
-- reads and initializations, with hart 0 and the DMA port, and at most two
-- entries. CONTENTION has hart 0 on row 0, hart 1 and the DMA port, and
-- times one request at a time against its bound. SPECULATION has hart 0 with
-- checks, commits, merges and squashes, and DMA writes, with no loads. In
-- the first two an entry is checked and committed at allocation. Only hart 0
-- reaches row 1, and loads, hart 1, the DMA port, bit errors and scrub reads
-- use row 0.
--
-- Left out as well: the other bank of each 64-bit word (a hart-0 entry may
-- have its word elsewhere, and its other half is granted in any cycle), byte
-- values (a partial word is one byte lane, and a merge may widen it), merges
-- that add bytes at this bank to a head that had none there, a third and a
-- fourth candidate, merged slots (a merged store leaves the buffer at its commit),
-- fill-ahead and the second register of hart 1, loads of hart 1, LR, SC and
-- guards, injection, reset, the scrub interval and row order, and more than
-- two rows, which makes an initialization two cycles long.

const
  ROWS      : 2;
  DEPTH     : 2;
  HART_LOST : 5;
  DMA_LOST  : 2;

type
  Row    : 0..ROWS - 1;
  Setup  : enum { ERRORS, CONTENTION, SPECULATION };
  Lane   : 0..2;
  Other  : 1..2;
  Reg    : 0..3;
  Own    : 0..1;
  Slot   : 0..DEPTH;
  Cell   : enum { CLEAN, CORRECTABLE, UNCORRECTABLE, POISONED };
  Kind   : enum { STORE, AMO, READ };
  Check  : enum { UNCHECKED, PASSED, FAILED };
  Phase  : enum { UNFILLED, FILLED, RIPE };
  Hold   : enum { EMPTY, PENDING, LOADED };
  Choice : enum { C_NONE, C_LOAD, C_HEAD, C_AHEAD };
  BankOp : enum { O_READ, O_FILL, O_WRITE, O_MERGE, O_AMO };

  FillReg : record
    hold    : Hold;
    row     : Row;
    ue      : boolean;
    current : boolean;
  end;

  WordCopy : record
    valid   : boolean;
    row     : Row;
    current : boolean;
  end;

  -- the word is uncorrectable for the write grant: found so by the fill
  -- read, or left so by the last write granted since the fill grant
  Expect : record
    valid : boolean;
    row   : Row;
    ue    : boolean;
  end;

  Entry : record
    valid     : boolean;
    kind      : Kind;
    check     : Check;
    committed : boolean;
    here      : boolean;
    row       : Row;
    whole     : boolean;
    phase     : Phase;
    reg       : Own;
    merged    : boolean;
  end;

  Access : record
    valid : boolean;
    kind  : Kind;
    row   : Row;
    whole : boolean;
    phase : Phase;
  end;

  -- the lanes, then the load of hart 0
  Watch  : -1..3;

  LoadReq : record
    valid : boolean;
    row   : Row;
  end;

var
  setup      : Setup;

  -- bank: registers 0 and 1 of hart 0, 2 of hart 1, 3 of the DMA port
  cell       : array [Row] of Cell;
  current    : array [Row] of boolean;
  fill       : array [Reg] of FillReg;
  expect     : array [Reg] of Expect;
  wb         : WordCopy;
  wbNext     : WordCopy;
  initRow    : 0..ROWS;

  -- crossbar
  rr         : Lane;
  gaveWay    : boolean;
  ownTurn    : boolean;

  -- agents
  stb        : array [Slot] of Entry;
  load       : LoadReq;
  lane       : array [Other] of Access;

  -- one request, picked at will, and the cycles it has lost
  watch      : Watch;
  lost       : 0..HART_LOST;


-- ============================================================================
-- Requests
-- ============================================================================

function Unreadable(r : Row) : boolean;
begin
  return cell[r] = UNCORRECTABLE | cell[r] = POISONED;
end;

function InitRuns() : boolean;
begin
  return initRow != ROWS;
end;

function LaneReg(o : Other) : Reg;
begin
  return o + 1;
end;

-- an AMO at the head is offered only once no load of the hart holds the slot
function HeadOffered() : boolean;
begin
  if !stb[0].valid then return false; endif;
  if !stb[0].committed then return false; endif;
  return stb[0].kind = STORE | !load.valid;
end;

function HeadRequests() : boolean;
begin
  if !HeadOffered() then return false; endif;
  if !stb[0].here then return false; endif;
  return stb[0].phase != FILLED;
end;

-- A store behind the head is a candidate once its check has passed. An
-- unchecked or failed entry ends the run, and an atomic is passed over.
function Candidate(s : Slot) : boolean;
begin
  if s = 0 then return false; endif;
  for k : Slot do
    if k >= 1 & k <= s then
      if !stb[k].valid then return false; endif;
      if stb[k].check != PASSED then return false; endif;
    endif;
  endfor;
  return stb[s].kind = STORE;
end;

-- an AMO always takes a fill and is kept with whole = false
function Claims(s : Slot) : boolean;
begin
  if !stb[s].valid then return false; endif;
  if !stb[s].here then return false; endif;
  if stb[s].phase != UNFILLED then return true; endif;
  if stb[s].whole then return false; endif;
  if s = 0 then return HeadOffered(); endif;
  return Candidate(s);
end;

-- the registers belong to the two oldest entries that need or hold one
function Owner(s : Slot) : boolean;
var count : 0..DEPTH + 1;
begin
  if !Claims(s) then return false; endif;
  count := 0;
  for k : Slot do
    if k < s then
      if Claims(k) then count := count + 1; endif;
    endif;
  endfor;
  return count < 2;
end;

-- the candidate that requests a FILL: the oldest owner without its fill
function AheadSlot() : -1..DEPTH;
begin
  if !HeadOffered() | load.valid | HeadRequests() | InitRuns() then
    return -1;
  endif;
  for s : Slot do
    if Candidate(s) then
      if Owner(s) & stb[s].phase = UNFILLED then return s; endif;
    endif;
  endfor;
  return -1;
end;

function HartChoice(full : boolean) : Choice;
begin
  if HeadRequests() then
    if !load.valid then return C_HEAD; endif;
    if (full | gaveWay) & !ownTurn then return C_HEAD; endif;
    return C_LOAD;
  endif;
  if load.valid then return C_LOAD; endif;
  if AheadSlot() != -1 then return C_AHEAD; endif;
  return C_NONE;
end;

function LaneRequests(o : Other) : boolean;
begin
  if !lane[o].valid then return false; endif;
  return lane[o].phase != FILLED;
end;

function Requests(a : Lane; full : boolean) : boolean;
begin
  if InitRuns() then return false; endif;
  if a = 0 then return HartChoice(full) != C_NONE; endif;
  return LaneRequests(a);
end;

function Granted(full : boolean) : -1..2;
var a : Lane;
begin
  a := rr;
  for k : Lane do
    if Requests(a, full) then return a; endif;
    a := (a + 1) % 3;
  endfor;
  return -1;
end;

function OpOf(kind : Kind; whole : boolean; phase : Phase) : BankOp;
begin
  if kind = READ then return O_READ; endif;
  if phase = RIPE then
    if kind = AMO then return O_AMO; endif;
    return O_MERGE;
  endif;
  if !whole then return O_FILL; endif;
  return O_WRITE;
end;

-- The second entry follows a plain store head that no store merged into,
-- and is a committed plain store itself. Its half here is offered only while
-- the head has none left here, and only at an otherwise idle bank.
function SecondOffered() : boolean;
begin
  if !HeadOffered() then return false; endif;
  if stb[0].kind != STORE | stb[0].merged | stb[0].here then return false; endif;
  if !stb[1].valid then return false; endif;
  if stb[1].kind != STORE | !stb[1].committed | stb[1].check != PASSED then
    return false;
  endif;
  if !stb[1].here then return false; endif;
  return stb[1].phase = RIPE | (stb[1].whole & stb[1].phase = UNFILLED);
end;

function Youngest() : -1..DEPTH;
var y : -1..DEPTH;
begin
  y := -1;
  for s : Slot do
    if stb[s].valid then y := s; endif;
  endfor;
  return y;
end;

function FirstUncommitted() : -1..DEPTH;
begin
  for s : Slot do
    if stb[s].valid then
      if !stb[s].committed then return s; endif;
    endif;
  endfor;
  return -1;
end;

-- the youngest committed entry, when the next store may merge into it
function MergeTarget() : -1..DEPTH;
var c : -1..DEPTH;
begin
  c := FirstUncommitted();
  if c < 1 then return -1; endif;
  if stb[c].kind != STORE | stb[c].check != PASSED then return -1; endif;
  if stb[c - 1].kind != STORE then return -1; endif;
  if c - 1 = 0 & !stb[0].here then return -1; endif;
  return c - 1;
end;

-- widens: the merged bytes and the entry's bytes cover the whole word
function MergeFits(widens : boolean) : boolean;
var y : Slot;
var m : Slot;
begin
  y := MergeTarget();
  m := y + 1;
  if !stb[m].here then return !widens; endif;
  if !stb[y].here then return widens = stb[m].whole; endif;
  if stb[m].row != stb[y].row then return false; endif;
  if stb[y].whole | stb[m].whole then return widens; endif;
  return true;
end;

-- the other halves of the head can be granted while it has none here or
-- while its half here is requested
function LeaveAllowed() : boolean;
begin
  if !HeadOffered() then return false; endif;
  if !stb[0].here then return true; endif;
  return stb[0].kind = STORE & HeadRequests();
end;

function Holders(r : Own) : 0..DEPTH + 1;
var count : 0..DEPTH + 1;
begin
  count := 0;
  for s : Slot do
    if stb[s].valid then
      if stb[s].here then
        if stb[s].phase != UNFILLED & stb[s].reg = r then count := count + 1; endif;
      endif;
    endif;
  endfor;
  return count;
end;

function OwnsFill(r : Reg) : boolean;
begin
  if r >= 2 then
    if !lane[r - 1].valid then return false; endif;
    return lane[r - 1].phase != UNFILLED & lane[r - 1].row = fill[r].row;
  endif;
  for s : Slot do
    if stb[s].valid then
      if stb[s].here then
        if stb[s].phase != UNFILLED & stb[s].reg = r & stb[s].row = fill[r].row then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function Loses(w : 0..3; full : boolean) : boolean;
var choice : Choice;
var agent  : -1..2;
begin
  if InitRuns() then return false; endif;
  choice := HartChoice(full);
  agent := Granted(full);
  if w = 0 then return HeadRequests() & !(agent = 0 & choice = C_HEAD); endif;
  if w = 3 then return load.valid & !(agent = 0 & choice = C_LOAD); endif;
  return LaneRequests(w) & agent != w;
end;

function ScrubAllowed(full : boolean) : boolean;
begin
  return !InitRuns() & !wb.valid & Granted(full) = -1 & !SecondOffered();
end;


-- ============================================================================
-- Reset
-- ============================================================================

ruleset chosen : Setup do
startstate "reset"
begin
  setup := chosen;
  for r : Row do
    cell[r] := CLEAN;
    current[r] := true;
  endfor;
  undefine fill;
  undefine expect;
  for g : Reg do
    fill[g].hold := EMPTY;
    expect[g].valid := false;
  endfor;
  undefine wb;
  undefine wbNext;
  wb.valid := false;
  wbNext.valid := false;
  initRow := ROWS;
  rr := 0;
  gaveWay := false;
  ownTurn := false;
  undefine stb;
  for s : Slot do stb[s].valid := false; endfor;
  undefine load;
  load.valid := false;
  undefine lane;
  for o : Other do lane[o].valid := false; endfor;
  watch := -1;
  lost := 0;
end;
end;


-- ============================================================================
-- Fill registers of hart 0
-- ============================================================================

procedure FreeReg(g : Reg);
begin
  undefine fill[g];
  fill[g].hold := EMPTY;
  undefine expect[g];
  expect[g].valid := false;
end;

-- an entry drops its fill and the register it holds
procedure Release(s : Slot);
begin
  if stb[s].phase != UNFILLED then FreeReg(stb[s].reg); endif;
  stb[s].phase := UNFILLED;
  undefine stb[s].reg;
end;

-- A holder that is no longer one of the two oldest claims gives its
-- register and its phase up.
procedure Rebalance();
begin
  for s : Slot do
    if stb[s].valid then
      if stb[s].here then
        if stb[s].phase != UNFILLED & !Owner(s) then Release(s); endif;
      endif;
    endif;
  endfor;
end;

procedure ClearEntry(s : Slot);
begin
  undefine stb[s];
  stb[s].valid := false;
end;

procedure PopHead();
begin
  for s : 0..DEPTH - 1 do stb[s] := stb[s + 1]; endfor;
  ClearEntry(DEPTH);
end;

procedure Remove(m : Slot);
begin
  for s : Slot do
    if s >= m & s < DEPTH then stb[s] := stb[s + 1]; endif;
  endfor;
  ClearEntry(DEPTH);
end;

-- the register of an entry's fill, or any for a write that needs none
function RegOf(s : Slot) : Own;
begin
  if stb[s].phase = UNFILLED then return 0; endif;
  return stb[s].reg;
end;

function FreeOwn() : -1..1;
begin
  for r : Own do
    if fill[r].hold = EMPTY & Holders(r) = 0 then return r; endif;
  endfor;
  return -1;
end;


-- ============================================================================
-- Bank cycle
-- ============================================================================

procedure StartFill(g : Reg; r : Row);
begin
  if fill[g].hold != EMPTY then error "fill register taken while in use"; endif;
  fill[g].hold := PENDING;
  fill[g].row := r;
  fill[g].ue := Unreadable(r);
  fill[g].current := current[r];
  expect[g].valid := true;
  expect[g].row := r;
  expect[g].ue := Unreadable(r);
end;

-- Hart 0 writes a word only after every older store to it, and a store
-- behind the head only with the head's last half (leave).
procedure CheckOrder(s : Slot; r : Row; leave : boolean);
begin
  for k : Slot do
    if k < s then
      if stb[k].valid then
        if stb[k].here & stb[k].row = r then
          error "store of hart 0 written ahead of an older store to its word";
        endif;
        if stb[k].here | !leave then
          error "store of hart 0 written before an older store has left";
        endif;
      endif;
    endif;
  endfor;
end;

-- the write of a MERGE, AMO or WRITE grant
procedure WriteGrant(g : Reg; op : BankOp; r : Row; whole : boolean;
                     var wrote : boolean; var poison : boolean;
                     var value : boolean);
var expected : boolean;
begin
  if op = O_WRITE then
    wrote := true;
    poison := false;
    value := true;
    return;
  endif;

  if fill[g].hold != LOADED then error "write grant without its fill"; endif;
  if fill[g].row != r then error "write grant on the fill of another row"; endif;
  expected := expect[g].ue;

  if op = O_MERGE then
    poison := fill[g].ue & !whole;
    if poison != (expected & !whole) then
      error "partial write over an uncorrectable word not poisoned, or poisoned otherwise";
    endif;
    wrote := true;
    value := whole | poison | fill[g].current;
  else
    if fill[g].ue != expected then
      error "AMO decided on the wrong error state of its word";
    endif;
    wrote := !fill[g].ue;
    poison := false;
    value := fill[g].current;
  endif;

  FreeReg(g);
end;

procedure Tally(waiting : boolean; won : boolean; bound : 0..HART_LOST);
begin
  if waiting & !won then
    if lost >= bound then error "request not granted within its bound"; endif;
    lost := lost + 1;
  else
    watch := -1;
    lost := 0;
  endif;
end;

procedure Cycle(full : boolean; leave : boolean; scrub : 0..ROWS; pick : Watch);
var paused    : boolean;
var choice    : Choice;
var ahead     : -1..DEPTH;
var agent     : -1..2;
var second    : boolean;
var headReq   : boolean;
var loadReq   : boolean;
var laneReq   : array [Other] of boolean;
var headOp    : BankOp;
var secondOp  : BankOp;
var laneOp    : array [Other] of BankOp;
var headWon   : boolean;
var loadWon   : boolean;
var laneWon   : array [Other] of boolean;
var wbHeld    : boolean;
var wrote     : boolean;
var wrRow     : Row;
var poison    : boolean;
var value     : boolean;
var renewed   : boolean;
var read      : boolean;
var rdRow     : Row;
var fillReg   : -1..3;
var fillRow   : Row;
var free      : -1..1;
var headDone  : boolean;
begin
  -- requests at the start of the cycle
  paused := InitRuns();
  choice := HartChoice(full);
  ahead := AheadSlot();
  headReq := HeadRequests();
  loadReq := load.valid;
  for o : Other do laneReq[o] := LaneRequests(o); endfor;
  if paused then agent := -1; else agent := Granted(full); endif;
  second := !paused & agent = -1 & SecondOffered();
  if headReq then
    headOp := OpOf(stb[0].kind, stb[0].whole, stb[0].phase);
  endif;
  if second then
    secondOp := OpOf(stb[1].kind, stb[1].whole, stb[1].phase);
  endif;
  for o : Other do
    if laneReq[o] then
      laneOp[o] := OpOf(lane[o].kind, lane[o].whole, lane[o].phase);
    endif;
  endfor;
  wbHeld := wb.valid;

  -- a fill granted last cycle is ready for its write grant from the next
  for s : Slot do
    if stb[s].valid then
      if stb[s].here then
        if stb[s].phase = FILLED then stb[s].phase := RIPE; endif;
      endif;
    endif;
  endfor;
  for o : Other do
    if lane[o].valid then
      if lane[o].phase = FILLED then lane[o].phase := RIPE; endif;
    endif;
  endfor;

  headWon := false;
  loadWon := false;
  for o : Other do laneWon[o] := false; endfor;
  headDone := false;
  wrote := false;
  renewed := false;
  read := false;
  fillReg := -1;

  -- one use of the macro: initialization, agent, write-back, scrub read
  if paused then
    wrote := true;
    wrRow := initRow;
    poison := false;
    value := true;
    renewed := true;
    initRow := initRow + 1;

  elsif agent = 0 then
    if choice = C_LOAD then
      loadWon := true;
      read := true;
      rdRow := load.row;
      undefine load;
      load.valid := false;
    elsif choice = C_HEAD then
      headWon := true;
      if headOp = O_FILL then
        free := FreeOwn();
        if free = -1 then error "no fill register free for the head"; endif;
        fillReg := free;
        fillRow := stb[0].row;
        stb[0].phase := FILLED;
        stb[0].reg := free;
      else
        wrRow := stb[0].row;
        CheckOrder(0, wrRow, leave);
        WriteGrant(RegOf(0), headOp, wrRow, stb[0].whole, wrote, poison, value);
        renewed := wrote;
        headDone := true;
      endif;
    else
      if ahead < 1 then error "fill-ahead without a candidate"; endif;
      if stb[ahead].check != PASSED then error "fill made for an unchecked or failed store"; endif;
      free := FreeOwn();
      if free = -1 then error "no fill register free for a candidate"; endif;
      fillReg := free;
      fillRow := stb[ahead].row;
      stb[ahead].phase := FILLED;
      stb[ahead].reg := free;
    endif;

  elsif agent > 0 then
    laneWon[agent] := true;
    if laneOp[agent] = O_READ then
      read := true;
      rdRow := lane[agent].row;
      undefine lane[agent];
      lane[agent].valid := false;
    elsif laneOp[agent] = O_FILL then
      fillReg := LaneReg(agent);
      fillRow := lane[agent].row;
      lane[agent].phase := FILLED;
    else
      wrRow := lane[agent].row;
      WriteGrant(LaneReg(agent), laneOp[agent], wrRow, lane[agent].whole, wrote, poison, value);
      renewed := wrote;
      undefine lane[agent];
      lane[agent].valid := false;
    endif;

  -- The second entry writes only with the head's last half, at its own
  -- bank in this cycle. Offered without it, the cycle stays idle.
  elsif second then
    if leave then
      wrRow := stb[1].row;
      CheckOrder(1, wrRow, leave);
      WriteGrant(RegOf(1), secondOp, wrRow, stb[1].whole, wrote, poison, value);
      renewed := wrote;
      stb[1].here := false;
      undefine stb[1].row;
      undefine stb[1].whole;
      undefine stb[1].phase;
      undefine stb[1].reg;
    endif;

  elsif wb.valid then
    if !wb.current then error "write-back of a stale value"; endif;
    wrote := true;
    wrRow := wb.row;
    poison := false;
    value := wb.current;
    undefine wb;
    wb.valid := false;

  elsif scrub != ROWS then
    read := true;
    rdRow := scrub;
  endif;

  if fillReg != -1 then
    read := true;
    rdRow := fillRow;
  endif;

  -- a write gives its word a new value, and every copy left behind is stale
  if wrote then
    if renewed then
      for g : Reg do
        if fill[g].hold != EMPTY then
          if fill[g].row = wrRow then fill[g].current := false; endif;
        endif;
      endfor;
      if wb.valid then
        if wb.row = wrRow then wb.current := false; endif;
      endif;
      if wbNext.valid then
        if wbNext.row = wrRow then wbNext.current := false; endif;
      endif;
    endif;

    if poison then cell[wrRow] := POISONED; else cell[wrRow] := CLEAN; endif;
    current[wrRow] := value;

    -- fill registers of the row take the word, also one loading this cycle
    for g : Reg do
      if fill[g].hold != EMPTY then
        if fill[g].row = wrRow then
          fill[g].current := value;
          fill[g].ue := poison;
        endif;
      endif;
      if expect[g].valid then
        if expect[g].row = wrRow then
          expect[g].ue := poison;
        endif;
      endif;
    endfor;

    -- the write-back register and its loading stage are emptied
    if wb.valid then
      if wb.row = wrRow then undefine wb; wb.valid := false; endif;
    endif;
    if wbNext.valid then
      if wbNext.row = wrRow then undefine wbNext; wbNext.valid := false; endif;
    endif;
  endif;

  -- reads of the previous cycle load at the end of this one
  for g : Reg do
    if fill[g].hold = PENDING then fill[g].hold := LOADED; endif;
  endfor;
  if wbNext.valid then
    if !wbHeld then wb := wbNext; endif;
    undefine wbNext;
    wbNext.valid := false;
  endif;

  -- the read of this cycle
  if read then
    if !Unreadable(rdRow) & !current[rdRow] then
      error "read returns a value older than the last write";
    endif;
    if cell[rdRow] = CORRECTABLE then
      wbNext.valid := true;
      wbNext.row := rdRow;
      wbNext.current := current[rdRow];
    endif;
  endif;
  if fillReg != -1 then StartFill(fillReg, fillRow); endif;

  -- arbitration state
  if agent != -1 then rr := (agent + 1) % 3; endif;
  gaveWay := (gaveWay | (loadWon & headReq)) & !headWon;
  ownTurn := loadReq & !loadWon & (ownTurn | headWon);

  -- the bounds hold for a request that no initialization holds up
  if paused then
    watch := -1;
    lost := 0;
  elsif pick != -1 then
    watch := pick;
    lost := 1;
  elsif watch = 0 then
    Tally(headReq, headWon, HART_LOST);
  elsif watch = 1 then
    Tally(laneReq[1], laneWon[1], HART_LOST);
  elsif watch = 2 then
    Tally(laneReq[2], laneWon[2], DMA_LOST);
  elsif watch = 3 then
    Tally(loadReq, loadWon, HART_LOST);
  endif;

  -- the head leaves once every half of it is granted
  if headDone then
    if stb[0].kind = AMO | leave then
      PopHead();
    else
      stb[0].here := false;
      undefine stb[0].row;
      undefine stb[0].whole;
      undefine stb[0].phase;
      undefine stb[0].reg;
    endif;
  elsif leave & stb[0].valid then
    if !stb[0].here then PopHead(); endif;
  endif;
  Rebalance();
end;


-- ============================================================================
-- Cycle
-- ============================================================================

-- full: the store buffer of hart 0 is full; leave: the last other half of
-- the head of hart 0 is granted at its own bank; scrub: row read when idle;
-- pick: a request that loses in this cycle is timed from here to its grant
ruleset full : boolean; leave : boolean; scrub : 0..ROWS; pick : Watch do
  rule "cycle"
    (full -> (load.valid & HeadRequests()))
    & (leave -> LeaveAllowed())
    & (scrub != ROWS -> (setup = ERRORS & scrub = 0 & ScrubAllowed(full)))
    & (pick != -1 -> (setup = CONTENTION & watch = -1 & Loses(pick, full)))
  ==>
  begin
    Cycle(full, leave, scrub, pick);
  end;
end;


-- ============================================================================
-- Inputs
-- ============================================================================

-- A store or AMO of hart 0 enters the buffer, with or without a word at
-- this bank. Only SPECULATION lets it wait for its check and commit.
ruleset kind : Kind; here : boolean; r : Row; whole : boolean do
  rule "hart 0 allocates"
    kind != READ & !stb[DEPTH].valid
    & (kind = AMO -> !whole)
    & (!here -> (r = 0 & !whole))
    & (setup = CONTENTION -> r = 0)
    & (setup = ERRORS -> !stb[DEPTH - 1].valid)
  ==>
  var s : Slot;
  begin
    s := Youngest() + 1;
    stb[s].valid := true;
    stb[s].kind := kind;
    if setup = SPECULATION then
      stb[s].check := UNCHECKED;
      stb[s].committed := false;
    else
      stb[s].check := PASSED;
      stb[s].committed := true;
    endif;
    stb[s].here := here;
    stb[s].merged := false;
    if here then
      stb[s].row := r;
      stb[s].whole := whole;
      stb[s].phase := UNFILLED;
    endif;
  end;
end;

function FirstUnchecked() : -1..DEPTH;
begin
  for s : Slot do
    if stb[s].valid then
      if stb[s].check = UNCHECKED then return s; endif;
    endif;
  endfor;
  return -1;
end;

-- the BK-stage checks of the oldest unchecked entry
ruleset passed : boolean do
  rule "hart 0 check"
    FirstUnchecked() != -1
  ==>
  var c : Slot;
  begin
    c := FirstUnchecked();
    if passed then stb[c].check := PASSED; else stb[c].check := FAILED; endif;
    Rebalance();
  end;
end;

rule "hart 0 commits"
  FirstUncommitted() != -1
  & (FirstUncommitted() != -1 -> stb[FirstUncommitted()].check = PASSED)
==>
begin
  stb[FirstUncommitted()].committed := true;
end;

-- A store merged at its commit into the youngest committed entry, which
-- covers the same word. A fill of the merged store goes to that entry when
-- it has none, and is freed otherwise.
ruleset widens : boolean do
  rule "hart 0 commits a store that merges"
    MergeTarget() != -1
    & MergeFits(widens)
  ==>
  var y : Slot;
  var m : Slot;
  begin
    y := MergeTarget();
    m := y + 1;
    if stb[m].here then
      if !stb[y].here then
        stb[y].here := true;
        stb[y].row := stb[m].row;
        stb[y].phase := stb[m].phase;
        if stb[m].phase != UNFILLED then stb[y].reg := stb[m].reg; endif;
      elsif stb[y].phase = UNFILLED & stb[m].phase != UNFILLED then
        stb[y].phase := stb[m].phase;
        stb[y].reg := stb[m].reg;
      else
        Release(m);
      endif;
      stb[y].whole := widens;
    endif;
    stb[y].merged := true;
    Remove(m);
    Rebalance();
  end;
end;

-- squash of the uncommitted young end, from entry s on
ruleset s : Slot do
  rule "hart 0 squash"
    stb[s].valid & !stb[s].committed
  ==>
  begin
    for k : Slot do
      if k >= s then
        if stb[k].valid then
          if stb[k].here then Release(k); endif;
          ClearEntry(k);
        endif;
      endif;
    endfor;
    Rebalance();
  end;
end;

-- a load of hart 0; none is accepted while an AMO head takes the slot
ruleset r : Row do
  rule "hart 0 load"
    setup != SPECULATION & r = 0 & !load.valid & !(stb[0].valid & stb[0].kind = AMO)
  ==>
  begin
    load.valid := true;
    load.row := r;
    Rebalance();
  end;
end;

ruleset o : Other; kind : Kind; r : Row; whole : boolean do
  rule "hart 1 or DMA access"
    !lane[o].valid & r = 0
    & (o = 1 -> (setup = CONTENTION & kind != READ))
    & (o = 2 -> kind != AMO)
    & ((o = 2 & setup = SPECULATION) -> kind = STORE)
    & (kind = AMO -> !whole)
    & (kind = READ -> whole)
  ==>
  begin
    lane[o].valid := true;
    lane[o].kind := kind;
    lane[o].row := r;
    lane[o].whole := whole;
    lane[o].phase := UNFILLED;
  end;
end;

rule "initialization starts"
  setup = ERRORS & !InitRuns()
==>
begin
  initRow := 0;
end;

ruleset r : Row do
  rule "bit error"
    setup = ERRORS & r = 0 & (cell[r] = CLEAN | cell[r] = CORRECTABLE)
  ==>
  begin
    if cell[r] = CLEAN then
      cell[r] := CORRECTABLE;
    else
      cell[r] := UNCORRECTABLE;
    endif;
  end;
end;


-- ============================================================================
-- Properties
-- ============================================================================

invariant "stored word holds the value of its last write"
  forall r : Row do Unreadable(r) | current[r] endforall;

invariant "fill register holds the value of its word"
  forall g : Reg do
    fill[g].hold = LOADED -> (fill[g].ue | fill[g].current)
  endforall;

invariant "fill register flags an uncorrectable word as its write grant must"
  forall g : Reg do
    fill[g].hold = LOADED
      -> (expect[g].valid & expect[g].row = fill[g].row & fill[g].ue = expect[g].ue)
  endforall;

invariant "write-back register holds the value of its word"
  wb.valid -> wb.current;

invariant "fill register belongs to the access that has its fill"
  forall g : Reg do
    fill[g].hold != EMPTY -> OwnsFill(g)
  endforall;

invariant "no fill register of hart 0 held by two entries"
  forall r : Own do Holders(r) <= 1 endforall;

invariant "every entry holding a fill of hart 0 is one of the two oldest claims"
  forall s : Slot do
    (stb[s].valid & stb[s].here & stb[s].phase != UNFILLED) -> Owner(s)
  endforall;

invariant "no fill held by an entry whose check has not passed"
  forall s : Slot do
    (stb[s].valid & stb[s].here & stb[s].phase != UNFILLED) -> stb[s].check = PASSED
  endforall;
