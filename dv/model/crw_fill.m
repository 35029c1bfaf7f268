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
-- The full product of agents, bit errors and bound counters does not finish
-- in the time limit, so the model is cut down as follows. Every start state
-- picks one of two setups. ERRORS has bit errors, scrub reads and
-- initializations, with hart 0 and the DMA port. CONTENTION has hart 0, hart
-- 1 and the DMA port, and times one request at a time against its bound.
-- Hart 0 has one fill-ahead candidate, not two. Only hart 0 reaches row 1;
-- loads, hart 1, the DMA port, bit errors and scrub reads use row 0.
--
-- Left out as well: the other bank of each 64-bit word (a hart-0 entry may
-- have its word elsewhere, and its other half is granted in any cycle), byte
-- values (a partial word is one byte lane, and a merge may widen it), merges
-- that add bytes at this bank to a head that had none there, fill-ahead of
-- hart 1, loads of hart 1, LR, SC and guards, injection, reset, the scrub
-- interval and row order, and more than two rows, which makes an
-- initialization two cycles long.

const
  ROWS      : 2;
  DEPTH     : 1;
  HART_LOST : 5;
  DMA_LOST  : 2;

type
  Row    : 0..ROWS - 1;
  Setup  : enum { ERRORS, CONTENTION };
  Lane   : 0..2;
  Other  : 1..2;
  Slot   : 0..DEPTH;
  Cell   : enum { CLEAN, CORRECTABLE, UNCORRECTABLE, POISONED };
  Kind   : enum { STORE, AMO, READ };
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
    valid  : boolean;
    kind   : Kind;
    here   : boolean;
    row    : Row;
    whole  : boolean;
    phase  : Phase;
    sealed : boolean;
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

  -- bank
  cell       : array [Row] of Cell;
  current    : array [Row] of boolean;
  fill       : array [Lane] of FillReg;
  expect     : array [Lane] of Expect;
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

-- an AMO always takes a fill and is kept with whole = false
function NeedsFill(e : Entry) : boolean;
begin
  if !e.valid then return false; endif;
  if !e.here then return false; endif;
  return !e.whole;
end;

-- an AMO at the head is offered only once no load of the hart holds the slot
function HeadOffered() : boolean;
begin
  if !stb[0].valid then return false; endif;
  return stb[0].kind = STORE | !load.valid;
end;

function HeadRequests() : boolean;
begin
  if !HeadOffered() then return false; endif;
  if !stb[0].here then return false; endif;
  return stb[0].phase != FILLED;
end;

-- the candidate that requests a FILL: the register of the lane belongs to
-- the earliest entry with an unwritten word here that needs a fill
function AheadSlot() : -1..DEPTH;
var claimed : boolean;
begin
  if !HeadOffered() | load.valid | HeadRequests() | InitRuns() then
    return -1;
  endif;
  claimed := NeedsFill(stb[0]);
  for i : 1..DEPTH do
    if !stb[i].valid then return -1; endif;
    if stb[i].kind != STORE | stb[i - 1].sealed then return -1; endif;
    if NeedsFill(stb[i]) then
      if !claimed & stb[i].phase = UNFILLED then return i; endif;
      claimed := true;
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

function Youngest() : -1..DEPTH;
var y : -1..DEPTH;
begin
  y := -1;
  for s : Slot do
    if stb[s].valid then y := s; endif;
  endfor;
  return y;
end;

-- the youngest entry, when a new store may merge into it
function MergeTarget() : -1..DEPTH;
var y : -1..DEPTH;
begin
  y := Youngest();
  if y = -1 then return -1; endif;
  if stb[y].kind != STORE | stb[y].sealed then return -1; endif;
  if y = 0 & !stb[0].here then return -1; endif;
  return y;
end;

-- widens: the merged bytes and the entry's bytes cover the whole word
function MergeFits(widens : boolean; r : Row) : boolean;
var y : Slot;
begin
  y := MergeTarget();
  if !stb[y].here then return true; endif;
  if r != stb[y].row then return false; endif;
  return widens | !stb[y].whole;
end;

-- the other halves of the head can be granted while it has none here or
-- while its half here is requested
function LeaveAllowed() : boolean;
begin
  if !stb[0].valid then return false; endif;
  if !stb[0].here then return true; endif;
  return stb[0].kind = STORE & HeadRequests();
end;

function OwnsFill(l : Lane) : boolean;
begin
  if l != 0 then
    if !lane[l].valid then return false; endif;
    return lane[l].phase != UNFILLED & lane[l].row = fill[l].row;
  endif;
  for s : Slot do
    if stb[s].valid then
      if stb[s].here then
        if stb[s].phase != UNFILLED & stb[s].row = fill[0].row then return true; endif;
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
  return !InitRuns() & !wb.valid & Granted(full) = -1;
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
  for l : Lane do
    fill[l].hold := EMPTY;
    expect[l].valid := false;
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
-- Bank cycle
-- ============================================================================

procedure StartFill(l : Lane; r : Row);
begin
  if fill[l].hold != EMPTY then error "fill register taken while in use"; endif;
  fill[l].hold := PENDING;
  fill[l].row := r;
  fill[l].ue := Unreadable(r);
  fill[l].current := current[r];
  expect[l].valid := true;
  expect[l].row := r;
  expect[l].ue := Unreadable(r);
end;

-- the write of a MERGE, AMO or WRITE grant
procedure WriteGrant(l : Lane; op : BankOp; r : Row; whole : boolean;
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

  if fill[l].hold != LOADED then error "write grant without its fill"; endif;
  if fill[l].row != r then error "write grant on the fill of another row"; endif;
  expected := expect[l].ue;

  if op = O_MERGE then
    poison := fill[l].ue & !whole;
    if poison != (expected & !whole) then
      error "partial write over an uncorrectable word not poisoned, or poisoned otherwise";
    endif;
    wrote := true;
    value := whole | poison | fill[l].current;
  else
    if fill[l].ue != expected then
      error "AMO decided on the wrong error state of its word";
    endif;
    wrote := !fill[l].ue;
    poison := false;
    value := fill[l].current;
  endif;

  undefine fill[l];
  fill[l].hold := EMPTY;
  undefine expect[l];
  expect[l].valid := false;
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

procedure PopHead();
begin
  for s : 0..DEPTH - 1 do stb[s] := stb[s + 1]; endfor;
  undefine stb[DEPTH];
  stb[DEPTH].valid := false;
end;

procedure Cycle(full : boolean; leave : boolean; scrub : 0..ROWS; pick : Watch);
var paused    : boolean;
var choice    : Choice;
var ahead     : -1..DEPTH;
var agent     : -1..2;
var headReq   : boolean;
var loadReq   : boolean;
var laneReq   : array [Other] of boolean;
var headOp    : BankOp;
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
var fillLane  : -1..2;
var fillRow   : Row;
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
  if headReq then
    headOp := OpOf(stb[0].kind, stb[0].whole, stb[0].phase);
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
  fillLane := -1;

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
        fillLane := 0;
        fillRow := stb[0].row;
        stb[0].phase := FILLED;
      else
        wrRow := stb[0].row;
        WriteGrant(0, headOp, wrRow, stb[0].whole, wrote, poison, value);
        renewed := wrote;
        headDone := true;
      endif;
    else
      if ahead < 1 then error "fill-ahead without a candidate"; endif;
      fillLane := 0;
      fillRow := stb[ahead].row;
      stb[ahead].phase := FILLED;
    endif;

  elsif agent > 0 then
    laneWon[agent] := true;
    if laneOp[agent] = O_READ then
      read := true;
      rdRow := lane[agent].row;
      undefine lane[agent];
      lane[agent].valid := false;
    elsif laneOp[agent] = O_FILL then
      fillLane := agent;
      fillRow := lane[agent].row;
      lane[agent].phase := FILLED;
    else
      wrRow := lane[agent].row;
      WriteGrant(agent, laneOp[agent], wrRow, lane[agent].whole, wrote, poison, value);
      renewed := wrote;
      undefine lane[agent];
      lane[agent].valid := false;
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

  if fillLane != -1 then
    read := true;
    rdRow := fillRow;
  endif;

  -- a write gives its word a new value, and every copy left behind is stale
  if wrote then
    if renewed then
      for l : Lane do
        if fill[l].hold != EMPTY then
          if fill[l].row = wrRow then fill[l].current := false; endif;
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
    for l : Lane do
      if fill[l].hold != EMPTY then
        if fill[l].row = wrRow then
          fill[l].current := value;
          fill[l].ue := poison;
        endif;
      endif;
      if expect[l].valid then
        if expect[l].row = wrRow then
          expect[l].ue := poison;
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
  for l : Lane do
    if fill[l].hold = PENDING then fill[l].hold := LOADED; endif;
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
  if fillLane != -1 then StartFill(fillLane, fillRow); endif;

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
    endif;
  elsif leave & stb[0].valid then
    if !stb[0].here then PopHead(); endif;
  endif;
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

-- a committed store or AMO of hart 0, with or without a word at this bank
ruleset kind : Kind; here : boolean; r : Row; whole : boolean do
  rule "hart 0 commits"
    kind != READ & !stb[DEPTH].valid
    & (kind = AMO -> !whole)
    & (!here -> (r = 0 & !whole))
  ==>
  var s : Slot;
  begin
    s := Youngest() + 1;
    stb[s].valid := true;
    stb[s].kind := kind;
    stb[s].here := here;
    stb[s].sealed := false;
    if here then
      stb[s].row := r;
      stb[s].whole := whole;
      stb[s].phase := UNFILLED;
    endif;
  end;
end;

-- a store merged at its commit into the youngest entry, whose next slot is
-- then a merged slot that ends the run of candidates
ruleset bytes : boolean; widens : boolean; r : Row do
  rule "hart 0 commits a store that merges"
    MergeTarget() != -1
    & (!bytes -> (!widens & r = 0))
    & (bytes -> MergeFits(widens, r))
  ==>
  var y : Slot;
  begin
    y := MergeTarget();
    stb[y].sealed := true;
    if bytes then
      if stb[y].here then
        stb[y].whole := widens;
      else
        stb[y].here := true;
        stb[y].row := r;
        stb[y].whole := widens;
        stb[y].phase := UNFILLED;
      endif;
    endif;
  end;
end;

-- a load of hart 0; none is accepted while an AMO head takes the slot
ruleset r : Row do
  rule "hart 0 load"
    r = 0 & !load.valid & !(stb[0].valid & stb[0].kind = AMO)
  ==>
  begin
    load.valid := true;
    load.row := r;
  end;
end;

ruleset o : Other; kind : Kind; r : Row; whole : boolean do
  rule "hart 1 or DMA access"
    !lane[o].valid & r = 0
    & (o = 1 -> (setup = CONTENTION & kind != READ))
    & (o = 2 -> kind != AMO)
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
  forall l : Lane do
    fill[l].hold = LOADED -> (fill[l].ue | fill[l].current)
  endforall;

invariant "fill register flags an uncorrectable word as its write grant must"
  forall l : Lane do
    fill[l].hold = LOADED
      -> (expect[l].valid & expect[l].row = fill[l].row & fill[l].ue = expect[l].ue)
  endforall;

invariant "write-back register holds the value of its word"
  wb.valid -> wb.current;

invariant "fill register belongs to the access that has its fill"
  forall l : Lane do
    fill[l].hold != EMPTY -> OwnsFill(l)
  endforall;
