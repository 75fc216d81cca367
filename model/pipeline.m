-- Duncannon-HN snoop-filter pipeline, cycle by cycle

const
  LINES      : 5;      -- even lines in set 0, odd lines in set 1
  SET0_LINES : 3;      -- lines requested in each set
  SET1_LINES : 1;
  SETS       : 2;      -- both sets sit in one bank
  WAYS       : 2;
  REGS       : 2;
  MAX_COUNT  : 2;      -- a register at this count is never chosen
  ENTRIES    : 3;      -- POC entries
  BI_ENTRIES : 1;
  TABLE      : 1;      -- CompAck table slots
  HANDOFF    : true;   -- decided reads hand their CompAck to the table
  STAGES     : 6;      -- F1 to F6
  BOUND      : 16;     -- cycles an awake request may go without a decision
  ERRORS     : 0;      -- correctable errors injected in one run
  ATOMICS    : true;
  EVICTS     : true;

  FIX_CORRECT : true;  -- F6 writes the corrected word back before the replay
  FIX_SATURATION : true;  -- F5 replays when the chosen register has saturated
  FIX_TABLE_WAKE : true;  -- a CompAck from the table wakes the set's blocked entries

type
  Line   : 0..LINES-1;
  Set    : 0..SETS-1;
  Way    : 0..WAYS-1;
  Reg    : 0..REGS-1;
  Count  : 0..MAX_COUNT;
  Index  : 0..ENTRIES-1;
  Bi     : 0..BI_ENTRIES-1;
  TableSlot : 0..TABLE-1;
  Stage  : 1..STAGES;
  Depth  : 0..ENTRIES;
  Bits   : 0..7;           -- a line number, base or mask of three bits

  Kind   : enum { Read, Evict, Atomic };

  Status : enum {
    Sleep,     -- behind another entry or a BI entry of its line
    Ready,     -- awake, waiting for F0
    Issued,    -- in F1 to F6
    Blocked,   -- set full with no victim, replays after a completion
    Waiting    -- decided, waiting for snoops, CompAck or memory
  };

  Region : enum { NotLooked, RegionHit, RegionMiss };

  -- corner cases seen in the last cycle, for the cover points
  Event : enum {
    NoEvent, ZeroWithIncrement, ZeroWithWidening, SaturatedReplay, BiSleep, Corrected
  };

  WideEntry : record
    valid   : boolean;
    line    : Line;
    reg     : Reg;
    flipped : boolean;   -- correctable error
  end;

  NarrowWord : record
    valid   : array [Way] of boolean;
    partial : array [Way] of 0..1;
    flipped : boolean;
  end;

  RegionReg : record
    valid : boolean;
    base  : Bits;
    mask  : Bits;
    count : Count;
  end;

  PocEntry : record
    valid    : boolean;
    kind     : Kind;
    line     : Line;
    status   : Status;
    position : Depth;     -- place in its line's chain, 0 at the head
    region   : Region;
    way      : Way;       -- recorded by the lookup
    recorded : boolean;
  end;

  -- a read whose entry has freed and whose CompAck is awaited
  AckSlot : record
    valid : boolean;
    line  : Line;
    way   : Way;
  end;

  BiEntry : record
    valid : boolean;
    line  : Line;
    reg   : Reg;
    done  : boolean;      -- snoops and the memory B are in
  end;

  -- what an operation carries from stage to stage
  Op : record
    valid     : boolean;
    entry     : Index;
    line      : Line;
    region    : Region;
    narrowHit : array [Way] of boolean;
    freeWay   : boolean;
    setFull   : boolean;
    hit       : boolean;
    hitWay    : Way;
    corrected : boolean;   -- a syndrome was seen, no decision is made
    choice    : Reg;       -- register chosen in F4
    victim    : boolean;   -- F5 has taken its extra cycle for the victim
    writeWay  : Way;
    writes    : boolean;
    newEntry  : WideEntry;
  end;

  -- one queued write per set at most, because the write keeps its set locked
  Write : record
    valid     : boolean;
    way       : Way;
    entry     : WideEntry;
    fixWide   : boolean;
    fixNarrow : boolean;
  end;

var
  wide     : array [Set] of array [Way] of WideEntry;
  narrow   : array [Set] of NarrowWord;
  regs     : array [Reg] of RegionReg;
  poc      : array [Index] of PocEntry;
  bi       : array [Bi] of BiEntry;
  table    : array [TableSlot] of AckSlot;
  pipe     : array [Stage] of Op;
  queue    : array [Set] of Write;
  held     : array [Line] of boolean;      -- an agent may hold the line
  errorsLeft : 0..ERRORS;
  drain    : boolean;
  event    : Event;
  stalled  : 0..BOUND;     -- cycles with awake work and no decision

-- Address helpers

function SetOf(l : Line) : Set;
begin
  return l % SETS;
end;

function PartialTag(l : Line) : 0..1;
begin
  return (l / SETS) % 2;
end;

-- bits of l that differ from the base where the mask is set
function Differ(l : Bits; base : Bits; mask : Bits) : Bits;
var d : Bits;
var bit : 1..8;
begin
  d := 0;
  bit := 1;
  for k : 0..2 do
    if (l / bit) % 2 != (base / bit) % 2 & (mask / bit) % 2 = 1 then
      d := d + bit;
    endif;
    if k < 2 then
      bit := bit * 2;
    endif;
  endfor;
  return d;
end;

function Covers(r : Reg; l : Line) : boolean;
begin
  return regs[r].valid & Differ(l, regs[r].base, regs[r].mask) = 0;
end;

-- mask bits that widening r to cover l clears
function WidenCost(r : Reg; l : Line) : 0..3;
var d : Bits;
begin
  d := Differ(l, regs[r].base, regs[r].mask);
  return d % 2 + (d / 2) % 2 + (d / 4) % 2;
end;

function BiOnLine(l : Line) : boolean;
begin
  return exists b : Bi do bi[b].valid & bi[b].line = l endexists;
end;

function InTable(l : Line) : boolean;
begin
  return exists t : TableSlot do table[t].valid & table[t].line = l endexists;
end;

function RegionLookup(l : Line) : Region;
begin
  if BiOnLine(l) | exists r : Reg do Covers(r, l) endexists then
    return RegionHit;
  endif;
  return RegionMiss;
end;

function SetLocked(s : Set) : boolean;
begin
  return (exists k : Stage do
            pipe[k].valid & SetOf(pipe[k].line) = s
          endexists)
       | queue[s].valid;
end;

function Allocates(k : Kind) : boolean;
begin
  return k = Read;
end;

-- the narrow word that the wide entries of a set imply
function NarrowMatches(s : Set) : boolean;
begin
  return forall w : Way do
    narrow[s].valid[w] = wide[s][w].valid
    & (wide[s][w].valid -> narrow[s].partial[w] = PartialTag(wide[s][w].line))
  endforall;
end;

-- Chains

procedure WakeHead(l : Line);
begin
  for i : Index do
    if poc[i].valid & poc[i].line = l & poc[i].position = 0 & poc[i].status = Sleep then
      poc[i].status := Ready;
      poc[i].region := NotLooked;
    endif;
  endfor;
end;

procedure WakeBlocked(s : Set);
begin
  for j : Index do
    if poc[j].valid & poc[j].status = Blocked & SetOf(poc[j].line) = s then
      poc[j].status := Ready;
      poc[j].region := NotLooked;
    endif;
  endfor;
end;

-- the table slot takes the entry's place at the head of its chain
procedure HandOff(i : Index);
var placed : boolean;
begin
  placed := false;
  for t : TableSlot do
    if !placed & !table[t].valid then
      placed := true;
      table[t].valid := true;
      table[t].line := poc[i].line;
      table[t].way := poc[i].way;
    endif;
  endfor;
  undefine poc[i];
  poc[i].valid := false;
end;

procedure CompAck(t : TableSlot);
var l : Line;
begin
  l := table[t].line;
  undefine table[t];
  table[t].valid := false;
  for j : Index do
    if poc[j].valid & poc[j].line = l then
      poc[j].position := poc[j].position - 1;
    endif;
  endfor;
  if !BiOnLine(l) then
    WakeHead(l);
  endif;
  if FIX_TABLE_WAKE then
    WakeBlocked(SetOf(l));
  endif;
end;

procedure Complete(i : Index);
var l : Line;
begin
  l := poc[i].line;
  undefine poc[i];
  poc[i].valid := false;
  for j : Index do
    if poc[j].valid & poc[j].line = l then
      poc[j].position := poc[j].position - 1;
    endif;
  endfor;
  if !BiOnLine(l) then
    WakeHead(l);
  endif;

  -- a same-set entry blocked on a full set may now find a victim
  WakeBlocked(SetOf(l));
end;

-- Region commit port

var incReg : Reg;
var incValid : boolean;
var incLine : Line;
var decA : Reg;
var decAValid : boolean;
var decB : Reg;
var decBValid : boolean;

procedure Commit();
var n : 0..MAX_COUNT + 1;
var widened : boolean;
begin
  for r : Reg do
    if incValid & incReg = r | decAValid & decA = r | decBValid & decB = r then
      widened := false;
      if incValid & incReg = r & regs[r].valid then
        widened := Differ(incLine, regs[r].base, regs[r].mask) != 0;
      endif;
      if incValid & incReg = r & !regs[r].valid then
        regs[r].valid := true;
        regs[r].base := incLine;
        regs[r].mask := 7;
        regs[r].count := 0;
      elsif incValid & incReg = r then
        regs[r].mask := regs[r].mask - Differ(incLine, regs[r].base, regs[r].mask);
      endif;
      assert regs[r].valid "count change on a free register";
      n := regs[r].count;
      if decAValid & decA = r then
        assert n > 0 "region count underflow";
        n := n - 1;
      endif;
      if decBValid & decB = r then
        assert n > 0 "region count underflow";
        n := n - 1;
      endif;
      if incValid & incReg = r then
        n := n + 1;
      endif;
      assert n <= MAX_COUNT "region count overflow";
      if n = 1 & incValid & incReg = r & (decAValid & decA = r | decBValid & decB = r) then
        if widened then
          event := ZeroWithWidening;
        else
          event := ZeroWithIncrement;
        endif;
      endif;
      regs[r].count := n;
      if n = 0 & !(incValid & incReg = r) then
        undefine regs[r];
        regs[r].valid := false;
      endif;
    endif;
  endfor;
end;

-- F4 choice: lowest covering unsaturated register, else a free one, else the
-- cheapest widening, lowest index on a tie
function ChooseRegister(l : Line) : Reg;
var best : Reg;
var found : boolean;
begin
  found := false;
  for r : Reg do
    if !found & Covers(r, l) & regs[r].count < MAX_COUNT then
      best := r;
      found := true;
    endif;
  endfor;
  for r : Reg do
    if !found & !regs[r].valid then
      best := r;
      found := true;
    endif;
  endfor;
  if found then
    return best;
  endif;
  for r : Reg do
    if regs[r].valid & regs[r].count < MAX_COUNT then
      if !found then
        best := r;
        found := true;
      elsif WidenCost(r, l) < WidenCost(best, l) then
        best := r;
      endif;
    endif;
  endfor;
  if !found then
    undefine best;
  endif;
  return best;
end;

-- Stages

procedure StageF1(var op : Op);
begin
  alias e : poc[op.entry] do
    if e.region = NotLooked then
      e.region := RegionLookup(e.line);
    endif;
    op.region := e.region;
  endalias;
end;

procedure StageF2(var op : Op);
var s : Set;
begin
  s := SetOf(poc[op.entry].line);
  if op.region = RegionMiss & !Allocates(poc[op.entry].kind) then
    return;
  endif;
  if narrow[s].flipped then
    op.corrected := true;
    return;
  endif;
  op.freeWay := exists w : Way do !narrow[s].valid[w] endexists;
  op.setFull := !op.freeWay;
  for w : Way do
    op.narrowHit[w] := op.region = RegionHit & narrow[s].valid[w]
                       & narrow[s].partial[w] = PartialTag(poc[op.entry].line);
  endfor;
end;

procedure StageF4(var op : Op);
var s : Set;
var l : Line;
begin
  l := poc[op.entry].line;
  s := SetOf(l);
  if !op.corrected & op.region = RegionHit then
    -- F3 read the ways whose partial tag matched, F4 compares them
    op.hit := false;
    for w : Way do
      if op.narrowHit[w] then
        if wide[s][w].flipped then
          op.corrected := true;
        elsif wide[s][w].valid & wide[s][w].line = l then
          op.hit := true;
          op.hitWay := w;
        endif;
      endif;
    endfor;
  endif;
  if !op.corrected & Allocates(poc[op.entry].kind) & op.setFull then
    for w : Way do
      if wide[s][w].flipped then
        op.corrected := true;
      endif;
    endfor;
  endif;
  if !op.corrected & Allocates(poc[op.entry].kind) & !op.hit then
    op.choice := ChooseRegister(l);
  endif;
end;

function Excluded(s : Set; w : Way) : boolean;
begin
  return (exists i : Index do
            poc[i].valid & poc[i].recorded & SetOf(poc[i].line) = s & poc[i].way = w
          endexists)
       | (exists t : TableSlot do
            table[t].valid & SetOf(table[t].line) = s & table[t].way = w
          endexists);
end;

-- F5 for an operation that needs a new entry; false when it must wait
function FindWay(var op : Op; s : Set) : boolean;
begin
  for w : Way do
    if !wide[s][w].valid then
      op.writeWay := w;
      return true;
    endif;
  endfor;
  return false;
end;

var stallF5 : boolean;

procedure StageF5(var op : Op);
var l : Line;
var s : Set;
var r : Reg;
var vw : Way;
var found : boolean;
begin
  alias e : poc[op.entry] do
    l := e.line;
    s := SetOf(l);

    if op.corrected then
      return;
    endif;

    -- a BI entry of the line sends the operation back to sleep in its place
    if BiOnLine(l) then
      event := BiSleep;
      e.status := Sleep;
      op.writes := false;
      op.valid := false;
      return;
    endif;

    assert e.position = 0 "same-line requests served out of order";
    assert !exists j : Index do
             j != op.entry & poc[j].valid & poc[j].line = l & poc[j].status = Waiting
           endexists "two decided requests on one line";
    assert !InTable(l) "request decided while its line waits for a CompAck";

    if !op.hit then
      assert !held[l] "line treated as unheld while an agent may hold it";
    endif;
    stalled := 0;

    switch e.kind
    case Read:
      if op.hit then
        e.recorded := true;
        e.way := op.hitWay;
        e.status := Waiting;
        op.writes := true;
        op.writeWay := op.hitWay;
        op.newEntry := wide[s][op.hitWay];
      else
        -- the register chosen in F4, corrected against the last commit
        r := op.choice;
        if isundefined(r) then
          found := false;
        else
          found := !(FIX_SATURATION & regs[r].valid & regs[r].count >= MAX_COUNT);
        endif;
        if !found then
          e.status := Ready;
          e.region := NotLooked;
          op.valid := false;
          event := SaturatedReplay;
          return;
        endif;

        if !FindWay(op, s) then
          -- set full: victim choice takes a second F5 cycle
          if !op.victim then
            op.victim := true;
            stallF5 := true;
            return;
          endif;
          found := false;
          for w : Way do
            if !found & !Excluded(s, w) then
              vw := w;
              found := true;
            endif;
          endfor;
          if !found | !exists b : Bi do !bi[b].valid endexists then
            e.status := Blocked;
            op.valid := false;
            return;
          endif;
          found := false;
          for b : Bi do
            if !bi[b].valid & !found then
              bi[b].valid := true;
              bi[b].line := wide[s][vw].line;
              bi[b].reg := wide[s][vw].reg;
              bi[b].done := false;
              found := true;
            endif;
          endfor;
          op.writeWay := vw;
        endif;

        incValid := true;
        incReg := r;
        incLine := l;
        op.writes := true;
        op.newEntry.valid := true;
        op.newEntry.line := l;
        op.newEntry.reg := r;
        op.newEntry.flipped := false;
        e.recorded := true;
        e.way := op.writeWay;
        e.status := Waiting;
        held[l] := true;
      endif;

    case Evict, Atomic:
      if op.hit then
        decAValid := true;
        decA := wide[s][op.hitWay].reg;
        op.writes := true;
        op.writeWay := op.hitWay;
        undefine op.newEntry;
        op.newEntry.valid := false;
        held[l] := false;
      endif;
      e.status := Waiting;

    endswitch;
  endalias;
end;

procedure StageF6(var op : Op);
var s : Set;
begin
  s := SetOf(op.line);
  assert !queue[s].valid "second write queued for a locked set";
  if op.corrected then
    event := Corrected;
    if FIX_CORRECT then
      -- write the corrected words back before the replay
      queue[s].valid := true;
      queue[s].fixWide := exists w : Way do wide[s][w].flipped endexists;
      queue[s].fixNarrow := narrow[s].flipped;
    endif;
    poc[op.entry].status := Ready;
    poc[op.entry].region := NotLooked;
    return;
  endif;
  if op.writes then
    queue[s].valid := true;
    queue[s].way := op.writeWay;
    queue[s].entry := op.newEntry;
    queue[s].fixWide := false;
    queue[s].fixNarrow := false;
  endif;
end;

-- A write takes a cycle in which the bank is not read
procedure DrainQueue();
var w : Way;
var done : boolean;
begin
  if pipe[1].valid | pipe[3].valid then
    return;
  endif;
  done := false;
  for s : Set do
    if queue[s].valid & !done then
      done := true;
      if queue[s].fixWide | queue[s].fixNarrow then
        for v : Way do
          wide[s][v].flipped := false;
        endfor;
        narrow[s].flipped := false;
      else
        w := queue[s].way;
        if queue[s].entry.valid then
          wide[s][w] := queue[s].entry;
          narrow[s].valid[w] := true;
          narrow[s].partial[w] := PartialTag(queue[s].entry.line);
        else
          undefine wide[s][w];
          wide[s][w].valid := false;
          wide[s][w].flipped := false;
          narrow[s].valid[w] := false;
          undefine narrow[s].partial[w];
        endif;
      endif;
      undefine queue[s];
      queue[s].valid := false;
    endif;
  endfor;
end;

function Eligible(i : Index) : boolean;
begin
  return poc[i].valid & poc[i].status = Ready & !SetLocked(SetOf(poc[i].line));
end;

procedure ClearOp(var op : Op);
begin
  undefine op;
  op.valid := false;
end;

procedure Clock(pick : Depth; issue : boolean);
var op : Op;
var wakeLine : Line;
var wakeBi : boolean;
begin
  wakeBi := false;
  event := NoEvent;
  incValid := false;
  decAValid := false;
  decBValid := false;
  undefine incReg;
  undefine incLine;
  undefine decA;
  undefine decB;
  stallF5 := false;

  -- a completed BI entry is decremented and wakes its chain
  for b : Bi do
    if bi[b].valid & bi[b].done & !decBValid then
      decBValid := true;
      decB := bi[b].reg;
      held[bi[b].line] := false;
      wakeLine := bi[b].line;
      wakeBi := true;
      undefine bi[b];
      bi[b].valid := false;
    endif;
  endfor;

  -- F6 and the write queue see the state at the start of the cycle
  DrainQueue();
  if pipe[6].valid then
    op := pipe[6];
    StageF6(op);
  endif;

  if pipe[5].valid then
    op := pipe[5];
    StageF5(op);
    pipe[5] := op;
  endif;
  if pipe[4].valid then
    op := pipe[4];
    StageF4(op);
    pipe[4] := op;
  endif;
  if pipe[2].valid then
    op := pipe[2];
    StageF2(op);
    pipe[2] := op;
  endif;
  if pipe[1].valid then
    op := pipe[1];
    StageF1(op);
    pipe[1] := op;
  endif;

  Commit();

  -- a completed BI entry wakes only the next entry of its chain
  if wakeBi then
    WakeHead(wakeLine);
    WakeBlocked(SetOf(wakeLine));
  endif;

  -- watchdog for awake work that never reaches a decision
  if drain & (exists i : Index do poc[i].valid endexists)
     & !(exists i : Index do poc[i].valid & poc[i].status = Waiting endexists)
     & !(exists b : Bi do bi[b].valid endexists)
     & !(exists t : TableSlot do table[t].valid endexists) then
    assert stalled < BOUND "a request went BOUND cycles without a decision";
    stalled := stalled + 1;
  else
    stalled := 0;
  endif;

  -- advance, F5 holds for the victim cycle
  if stallF5 then
    ClearOp(pipe[6]);
  else
    pipe[6] := pipe[5];
    if pipe[6].valid & !pipe[6].corrected & !pipe[6].writes then
      ClearOp(pipe[6]);
    elsif pipe[6].valid then
      -- F6 needs only the write
      undefine pipe[6].region;
      undefine pipe[6].narrowHit;
      undefine pipe[6].freeWay;
      undefine pipe[6].setFull;
      undefine pipe[6].hit;
      undefine pipe[6].hitWay;
      undefine pipe[6].choice;
      undefine pipe[6].victim;
    endif;
    pipe[5] := pipe[4];
    pipe[4] := pipe[3];
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    ClearOp(pipe[1]);
    if issue then
      poc[pick].status := Issued;
      pipe[1].valid := true;
      pipe[1].entry := pick;
      pipe[1].line := poc[pick].line;
      pipe[1].corrected := false;
      pipe[1].victim := false;
      pipe[1].writes := false;
      pipe[1].hit := false;
    endif;
  endif;
end;

-- Events between clock edges

-- One rule per cycle: at most one completion from outside (a POC entry's
-- snoops and CompAck, or the BI entry), at most one accepted request, and
-- the F0 pick. Events seen in a cycle take effect at its clock edge, so the
-- pick is made from the state before them.

function KindOf(k : 0..2) : Kind;
begin
  switch k
  case 0: return Read;
  case 1: return Evict;
  else return Atomic;
  endswitch;
end;

function CanAccept(k : Kind; l : Line) : boolean;
begin
  return !drain & (exists i : Index do !poc[i].valid endexists)
    & (k != Evict | held[l])
    & (l % 2 = 0 & l / 2 < SET0_LINES | l % 2 = 1 & l / 2 < SET1_LINES);
end;

procedure Accept(k : Kind; l : Line);
var n : Depth;
var placed : boolean;
begin
  n := 0;
  for j : Index do
    if poc[j].valid & poc[j].line = l then
      n := n + 1;
    endif;
  endfor;
  if InTable(l) then
    n := n + 1;
  endif;
  placed := false;
  for i : Index do
    if !placed & !poc[i].valid then
      placed := true;
      poc[i].valid := true;
      poc[i].kind := k;
      poc[i].line := l;
      poc[i].position := n;
      poc[i].recorded := false;
      undefine poc[i].way;
      if n = 0 & !BiOnLine(l) then
        poc[i].status := Ready;
        poc[i].region := RegionLookup(l);
      else
        poc[i].status := Sleep;
        poc[i].region := NotLooked;
      endif;
    endif;
  endfor;
end;

-- The event from outside is one of: POC entry done has its snoops and
-- CompAck or memory write in, the BI entry completes, the CompAck of table
-- slot done - ENTRIES - 1 arrives, or nothing. For a read, the first event
-- stands for its grant leaving. The read then hands its CompAck to the table
-- if a slot is free, and otherwise its own wait is folded into that event.
ruleset pick : Depth; done : 0..ENTRIES+TABLE+1; k : 0..3; l : Line do
  rule "Cycle"
    (k = 3 & l = 0 | k < 3 & (k != 2 | ATOMICS) & (k != 1 | EVICTS) & CanAccept(KindOf(k), l))
    & (done = ENTRIES + TABLE + 1
       | done = ENTRIES & bi[0].valid
       | done < ENTRIES & poc[done].valid & poc[done].status = Waiting
       | done > ENTRIES & done <= ENTRIES + TABLE & table[done - ENTRIES - 1].valid)
    & (pick < ENTRIES & Eligible(pick)
       | pick = ENTRIES & !exists i : Index do Eligible(i) endexists)
  ==>
  begin
    if done = ENTRIES then
      bi[0].done := true;
    endif;
    Clock(pick, pick < ENTRIES);
    if done < ENTRIES then
      if HANDOFF & poc[done].kind = Read & exists t : TableSlot do !table[t].valid endexists then
        HandOff(done);
      else
        Complete(done);
      endif;
    elsif done > ENTRIES & done <= ENTRIES + TABLE then
      CompAck(done - ENTRIES - 1);
    endif;
    if k < 3 then
      Accept(KindOf(k), l);
    endif;
  end;
endruleset;

ruleset s : Set; w : Way do
  rule "FlipWide" !drain & errorsLeft > 0 & wide[s][w].valid & !wide[s][w].flipped ==>
  begin
    errorsLeft := errorsLeft - 1;
    wide[s][w].flipped := true;
  end;
endruleset;

ruleset s : Set do
  rule "FlipNarrow" !drain & errorsLeft > 0 & !narrow[s].flipped ==>
  begin
    errorsLeft := errorsLeft - 1;
    narrow[s].flipped := true;
  end;
endruleset;

startstate "reset"
begin
  for s : Set do
    for w : Way do
      undefine wide[s][w];
      wide[s][w].valid := false;
      wide[s][w].flipped := false;
      narrow[s].valid[w] := false;
      undefine narrow[s].partial[w];
    endfor;
    narrow[s].flipped := false;
  endfor;
  for r : Reg do
    undefine regs[r];
    regs[r].valid := false;
  endfor;
  for i : Index do
    undefine poc[i];
    poc[i].valid := false;
  endfor;
  for b : Bi do
    undefine bi[b];
    bi[b].valid := false;
  endfor;
  for t : TableSlot do
    undefine table[t];
    table[t].valid := false;
  endfor;
  for k : Stage do
    ClearOp(pipe[k]);
  endfor;
  for s : Set do
    undefine queue[s];
    queue[s].valid := false;
  endfor;
  drain := false;
  event := NoEvent;
  stalled := 0;
  for l : Line do
    held[l] := false;
  endfor;
  errorsLeft := ERRORS;
  incValid := false;
  decAValid := false;
  decBValid := false;
  stallF5 := false;
end;

-- Properties

function Pointing(r : Reg) : 0..SETS*WAYS+BI_ENTRIES;
var n : 0..SETS*WAYS+BI_ENTRIES;
begin
  n := 0;
  for s : Set do
    for w : Way do
      if wide[s][w].valid & wide[s][w].reg = r then
        n := n + 1;
      endif;
    endfor;
  endfor;
  for b : Bi do
    if bi[b].valid & bi[b].reg = r then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function WritePending() : boolean;
begin
  return pipe[6].valid | exists s : Set do queue[s].valid endexists;
end;

-- F5 commits the region change and F6 writes the entry afterwards, so an
-- entry is checked only once its set has no write in flight
function Settled(s : Set) : boolean;
begin
  return !queue[s].valid & !(pipe[6].valid & SetOf(pipe[6].line) = s);
end;

invariant "each count equals the entries and BI entries pointing to its register"
  !WritePending() ->
    forall r : Reg do
      regs[r].valid -> regs[r].count = Pointing(r)
    endforall;

invariant "a free register has no entry pointing to it"
  !WritePending() ->
    forall r : Reg do
      !regs[r].valid -> Pointing(r) = 0
    endforall;

invariant "every entry is covered by its register"
  forall s : Set do
    forall w : Way do
      Settled(s) & wide[s][w].valid -> Covers(wide[s][w].reg, wide[s][w].line)
    endforall
  endforall;

invariant "every BI entry is covered by its register"
  forall b : Bi do
    bi[b].valid -> Covers(bi[b].reg, bi[b].line)
  endforall;

invariant "the narrow word matches the wide entries"
  forall s : Set do
    !queue[s].valid -> NarrowMatches(s)
  endforall;

invariant "a held line is in the directory or under back-invalidation"
  !WritePending() ->
    forall l : Line do
      held[l] ->
        BiOnLine(l)
        | exists w : Way do wide[SetOf(l)][w].valid & wide[SetOf(l)][w].line = l endexists
    endforall;

invariant "one entry per line"
  forall s : Set do
    forall w : Way do
      forall v : Way do
        w != v & wide[s][w].valid & wide[s][v].valid -> wide[s][w].line != wide[s][v].line
      endforall
    endforall
  endforall;

invariant "two operations on one set are never in F1 to F6 together"
  forall j : Stage do
    forall k : Stage do
      j != k & pipe[j].valid & pipe[k].valid ->
        SetOf(pipe[j].line) != SetOf(pipe[k].line)
    endforall
  endforall;

function Quiet() : boolean;
begin
  return (forall i : Index do !poc[i].valid endforall)
       & (forall b : Bi do !bi[b].valid endforall)
       & (forall t : TableSlot do !table[t].valid endforall)
       & !WritePending();
end;

-- Corner cases each run must reach. A cover that the run's lines or
-- requests cannot reach is met by its first term.

cover "count reaches zero in the cycle of an increment"
  SET0_LINES <= WAYS | event = ZeroWithIncrement | event = ZeroWithWidening;
cover "count reaches zero in the cycle of a widening of that register"
  SET0_LINES <= WAYS | SET0_LINES + SET1_LINES <= REGS | event = ZeroWithWidening;
cover "allocation widens a register"
  SET0_LINES + SET1_LINES <= REGS | exists r : Reg do regs[r].valid & regs[r].mask != 7 endexists;
cover "BI ahead of an awake request with another asleep behind it"
  SET0_LINES <= WAYS
  | exists b : Bi do
      bi[b].valid
      & (exists i : Index do
           poc[i].valid & poc[i].line = bi[b].line & poc[i].position = 0
           & (poc[i].status = Ready | poc[i].status = Issued)
         endexists)
      & (exists j : Index do
           poc[j].valid & poc[j].line = bi[b].line & poc[j].status = Sleep
         endexists)
    endexists;
cover "operation sent back to sleep by a BI in F5" SET0_LINES <= WAYS | event = BiSleep;
cover "allocation replayed at a saturated register" SET1_LINES = 0 | event = SaturatedReplay;
cover "correctable error written back" ERRORS = 0 | event = Corrected;
cover "request asleep on a line in the CompAck table"
  !HANDOFF | exists t : TableSlot do
    table[t].valid
    & exists i : Index do poc[i].valid & poc[i].line = table[t].line endexists
  endexists;
cover "allocation blocked by a way held for a CompAck"
  !HANDOFF | SET0_LINES <= WAYS
  | exists t : TableSlot do
      table[t].valid
      & exists i : Index do
          poc[i].valid & poc[i].status = Blocked & SetOf(poc[i].line) = SetOf(table[t].line)
        endexists
    endexists;

-- Progress: once new requests stop, every request must complete. A stuck
-- state is a deadlock, and the watchdog above catches a replay loop.
rule "StartDrain" !drain ==>
begin
  drain := true;
end;

rule "EndDrain" drain & Quiet() ==>
begin
  drain := false;
end;
