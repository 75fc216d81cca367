-- Duncannon-HN coherence protocol, message level

const
  AGENTS     : 3;
  ADDRS      : 2;
  QUEUE      : 1;      -- request queue slots ahead of the POC
  TRACKER    : 2;      -- POC entries shared by the caching agents
  CHAIN      : 3;      -- TRACKER plus the I/O port's reserved entry
  TABLE      : 1;      -- CompAck table slots
  SF_WAYS    : 1;      -- snoop-filter entries for both lines
  BUF_LINES  : 1;      -- data-buffer lines that agent requests may take
  BI_ENTRIES : 1;

  -- with one line, a BI may start whenever an allocation to another line of
  -- the set could have chosen this line's way
  ANY_VICTIM : true;

  -- Pointer build in reduced form: one pointer, two of the agents share a group
  POINTER    : false;
  POINTERS   : 1;

  -- request types offered, so that each run fits its time
  READ_UNIQUE  : true;
  CLEAN_UNIQUE : true;
  EVICTS       : true;
  MAKE_UNIQUE  : true;
  ATOMICS      : true;
  IO_PORT      : true;
  IO_WRITES    : true;

  -- uncorrectable error in the entry of one line
  ECC        : false;

  -- fixes adopted after the runs in the protocol models document
  FIX_BUFFER : true;   -- only an awake entry reserves a buffer line
  FIX_COARSE : true;   -- CleanUnique on a coarse entry is served as ReadUnique
  -- WriteBackFull on a damaged entry: 0 Comp, 1 WbGrant, 2 SnpOnce probe
  ECC_WB     : 2;
  FIX_REBUILD : true;  -- a rebuilt entry records a clean unique holder as U
  FIX_TABLE_HAZARD : true;  -- a line in the CompAck table holds its requests
  FIX_TABLE_CHAIN : true;   -- requests already chained stay asleep at the handoff
  FIX_TABLE_VICTIM : true;  -- a line in the CompAck table is never a victim
  FIX_WRITE_B : true;       -- an entry with a memory write frees only after B

  -- a read served from memory hands its line to the table at memory issue
  HANDOFF    : true;

  -- WriteBackFull meeting an S entry: 0 allowed, 1 an error on arrival,
  -- 2 an error at its decision
  WB_SHARED  : 0;

type
  Agent  : scalarset(AGENTS);
  Addr   : scalarset(ADDRS);
  Value  : scalarset(2);
  Depth  : 0..CHAIN;
  Slot   : 0..CHAIN-1;
  Count  : 0..TRACKER;
  QueueCount : 0..QUEUE;
  QSlot  : 0..QUEUE-1;
  TSlot  : scalarset(TABLE);

  Cache : enum { I, S, E, O, M };

  Request : enum {
    ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteBackFull, Evict,
    Atomic, IoRead, IoWriteFull, IoWritePartial
  };

  Snoop : enum {
    SnpOnce, SnpShared, SnpSharedFwd, SnpUnique, SnpUniqueFwd, SnpMakeInvalid
  };

  Response : enum { RetryAck, Comp, CompUC, CompUD, WbGrant };

  Grant : enum { GrantS, GrantE, GrantM, GrantAtomic };

  DirState : enum { DirShared, DirUnique, DirOwned };

  Plan : enum {
    PlanMemory, PlanForward, PlanCollect, PlanComp, PlanWriteBack, PlanDone,
    PlanAtomic, PlanIoRead, PlanIoWriteFull, PlanIoWritePartial, PlanProbe,
    PlanRebuild
  };

  Line : record
    state   : Cache;
    data    : Value;     -- also kept in I while a WriteBackFull is outstanding
    busy    : boolean;
    request : Request;
    retried : boolean;
  end;

  DirEntry : record
    present : boolean;
    state   : DirState;
    sharers : array [Agent] of boolean;
    owner   : Agent;
    coarse  : boolean;
  end;

  Entry : record
    kind      : Request;
    io        : boolean;
    source    : Agent;
    decided   : boolean;
    plan      : Plan;
    grant     : Grant;
    buffer    : boolean;
    snoop     : array [Agent] of boolean;
    hasData   : boolean;
    data      : Value;
    forwarded : boolean;
    wasOwner  : boolean;
    ackWait   : boolean;
    memWrite  : boolean;
    strobe    : boolean;
    writeData : Value;
    wbWait    : boolean;
    holders   : array [Agent] of boolean;   -- found by a broadcast
    dirtyAt   : Agent;
    uniqueAt  : Agent;
  end;

  Chain : record
    length : Depth;
    entry  : array [Slot] of Entry;
  end;

  QueuedRequest : record
    agent : Agent;
    addr  : Addr;
    kind  : Request;
  end;

  -- a grant whose CompAck is awaited after its entry was freed
  AckSlot : record
    valid    : boolean;
    addr     : Addr;
    agent    : Agent;
    blocking : boolean;
    reading  : boolean;   -- handed off, memory data not yet sent
    grant    : Grant;
  end;

  -- a memory write still in flight after its entry freed
  LateWrite : record
    valid  : boolean;
    strobe : boolean;
    data   : Value;
  end;

  BiEntry : record
    active   : boolean;
    snoop    : array [Agent] of boolean;
    hasData  : boolean;
    data     : Value;
    memWrite : boolean;
  end;

  ReqMsg : record
    valid  : boolean;
    kind   : Request;
    resend : boolean;
  end;

  SnpMsg : record
    valid     : boolean;
    kind      : Snoop;
    forwardTo : Agent;
    overshoot : boolean;
  end;

  RspMsg : record
    valid : boolean;
    kind  : Response;
  end;

  DatMsg : record
    valid : boolean;
    grant : Grant;
    data  : Value;
  end;

  SnpRspMsg : record
    valid     : boolean;
    hasData   : boolean;
    data      : Value;
    dirty     : boolean;
    forwarded : boolean;
    held      : boolean;
    unique    : boolean;
  end;

  WbMsg : record
    valid : boolean;
    data  : Value;
  end;

var
  cache    : array [Agent] of array [Addr] of Line;
  credits  : array [Agent] of Count;

  dir      : array [Addr] of DirEntry;
  damaged  : array [Addr] of boolean;
  chain    : array [Addr] of Chain;
  bi       : array [Addr] of BiEntry;
  queue    : array [QSlot] of QueuedRequest;
  queued   : QueueCount;
  reserved : QueueCount;
  allocated : Count;
  table    : array [TSlot] of AckSlot;
  late     : array [Addr] of LateWrite;
  owed     : array [Agent] of Count;
  freeBuf  : 0..BUF_LINES;
  ioBusy   : boolean;
  errorUsed : boolean;
  drain    : boolean;    -- no new work, so every request must complete
  paired   : array [Agent] of boolean;   -- the coarse group of two

  mem      : array [Addr] of Value;
  ghost    : array [Addr] of Value;   -- last written value

  reqNet   : array [Agent] of array [Addr] of ReqMsg;
  snpNet   : array [Agent] of array [Addr] of SnpMsg;
  rspNet   : array [Agent] of array [Addr] of RspMsg;
  datNet   : array [Agent] of array [Addr] of DatMsg;
  snpRsp   : array [Agent] of array [Addr] of SnpRspMsg;
  wbNet    : array [Agent] of array [Addr] of WbMsg;
  ackNet   : array [Agent] of array [Addr] of boolean;

-- Helpers

function Toggle(v : Value) : Value;
var w : Value;
begin
  for u : Value do
    if u != v then
      w := u;
    endif;
  endfor;
  return w;
end;

function SameGroup(x : Agent; y : Agent) : boolean;
begin
  return x = y | paired[x] & paired[y];
end;

function OwedTotal() : 0..AGENTS*TRACKER;
var n : 0..AGENTS*TRACKER;
begin
  n := 0;
  for x : Agent do
    n := n + owed[x];
  endfor;
  return n;
end;

function SharerCount(a : Addr) : 0..AGENTS;
var n : 0..AGENTS;
begin
  n := 0;
  for x : Agent do
    if dir[a].sharers[x] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function WaysUsed() : 0..ADDRS*2;
var n : 0..ADDRS*2;
begin
  n := 0;
  for a : Addr do
    if dir[a].present then
      n := n + 1;
    endif;
    if damaged[a] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function BiUsed() : 0..ADDRS;
var n : 0..ADDRS;
begin
  n := 0;
  for a : Addr do
    if bi[a].active then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function InTable(a : Addr) : boolean;
begin
  return exists t : TSlot do table[t].valid & table[t].addr = a endexists;
end;

function TableFull() : boolean;
begin
  return forall t : TSlot do table[t].valid endforall;
end;

-- a request of the line must wait for the CompAck in the table
function TableBlocks(a : Addr) : boolean;
begin
  return FIX_TABLE_HAZARD
    & exists t : TSlot do table[t].valid & table[t].addr = a & table[t].blocking endexists;
end;

-- an entry whose lookup has recorded the way, so the way cannot be a victim
function Recorded(a : Addr) : boolean;
begin
  return chain[a].length > 0 & chain[a].entry[0].decided | FIX_TABLE_VICTIM & InTable(a);
end;

function Victim(a : Addr) : boolean;
begin
  return exists v : Addr do
    v != a & dir[v].present & !Recorded(v) & !bi[v].active
  endexists;
end;

function SnoopsOut(a : Addr) : boolean;
begin
  return exists x : Agent do chain[a].entry[0].snoop[x] endexists;
end;

function IsOwner(a : Addr; x : Agent) : boolean;
begin
  return dir[a].present & dir[a].state != DirShared & dir[a].owner = x;
end;

-- Network sends, one message per slot

procedure SendSnoop(x : Agent; a : Addr; k : Snoop; over : boolean);
begin
  assert !snpNet[x][a].valid "two snoops of one line to one agent";
  snpNet[x][a].valid := true;
  snpNet[x][a].kind := k;
  snpNet[x][a].overshoot := over;
  undefine snpNet[x][a].forwardTo;
end;

procedure SendForward(x : Agent; a : Addr; k : Snoop; r : Agent);
begin
  SendSnoop(x, a, k, false);
  snpNet[x][a].forwardTo := r;
end;

procedure SendRsp(x : Agent; a : Addr; k : Response);
begin
  assert !rspNet[x][a].valid "two responses of one line to one agent";
  rspNet[x][a].valid := true;
  rspNet[x][a].kind := k;
end;

procedure SendData(x : Agent; a : Addr; g : Grant; v : Value);
begin
  assert !datNet[x][a].valid "two data messages of one line to one agent";
  datNet[x][a].valid := true;
  datNet[x][a].grant := g;
  datNet[x][a].data := v;
end;

-- Directory

procedure FreeEntry(a : Addr);
begin
  undefine dir[a];
  dir[a].present := false;
end;

procedure MakeUniqueEntry(a : Addr; x : Agent);
begin
  dir[a].present := true;
  dir[a].state := DirUnique;
  for y : Agent do
    dir[a].sharers[y] := (y = x);
  endfor;
  dir[a].owner := x;
  dir[a].coarse := false;
end;

procedure Widen(a : Addr);
begin
  for y : Agent do
    for z : Agent do
      if dir[a].sharers[z] & SameGroup(y, z) then
        dir[a].sharers[y] := true;
      endif;
    endfor;
  endfor;
end;

procedure AddSharer(a : Addr; x : Agent);
begin
  dir[a].sharers[x] := true;
  if POINTER & (dir[a].coarse | SharerCount(a) > POINTERS) then
    dir[a].coarse := true;
    Widen(a);
  endif;
end;

procedure RemoveHolder(a : Addr; x : Agent);
begin
  if !dir[a].present then
    return;
  endif;
  -- a coarse group bit stays, another agent of the group may hold the line
  if !dir[a].coarse then
    dir[a].sharers[x] := false;
  endif;
  if dir[a].state != DirShared & dir[a].owner = x then
    undefine dir[a].owner;
    dir[a].state := DirShared;
  endif;
  if !dir[a].coarse & SharerCount(a) = 0 then
    FreeEntry(a);
  endif;
end;

-- Back-invalidation

procedure StartBi(v : Addr);
begin
  bi[v].active := true;
  bi[v].hasData := false;
  bi[v].memWrite := false;
  undefine bi[v].data;
  for y : Agent do
    bi[v].snoop[y] := dir[v].sharers[y];
    if dir[v].sharers[y] then
      SendSnoop(y, v, SnpUnique, dir[v].coarse);
    endif;
  endfor;
  FreeEntry(v);

  -- the head of the victim's chain goes back to sleep behind the BI entry
  if FIX_BUFFER & chain[v].length > 0 then
    if chain[v].entry[0].buffer then
      chain[v].entry[0].buffer := false;
      freeBuf := freeBuf + 1;
    endif;
  endif;
end;

procedure Allocate(a : Addr);
begin
  if dir[a].present then
    return;
  endif;
  if WaysUsed() >= SF_WAYS then
    for v : Addr do
      if !bi[v].active & v != a & dir[v].present & !Recorded(v) & WaysUsed() >= SF_WAYS then
        StartBi(v);
      endif;
    endfor;
  endif;
  assert WaysUsed() < SF_WAYS "allocation without a free way";
  dir[a].present := true;
  for y : Agent do
    dir[a].sharers[y] := false;
  endfor;
  dir[a].coarse := false;
end;

-- POC entries

procedure ReleaseBuffer(a : Addr);
begin
  if chain[a].entry[0].buffer then
    chain[a].entry[0].buffer := false;
    freeBuf := freeBuf + 1;
  endif;
end;

procedure Pop(a : Addr);
begin
  alias c : chain[a] do
    for i : Slot do
      if i + 1 < c.length then
        c.entry[i] := c.entry[i + 1];
      endif;
    endfor;
    undefine c.entry[c.length - 1];
    c.length := c.length - 1;
  endalias;
end;

procedure TableCover(a : Addr);
begin
  cover "CompAck handed to the table with a request asleep behind it"
    TRACKER = 1 & !IO_PORT | chain[a].length > 1;
end;

procedure TryFinish(a : Addr);
var placed : boolean;
begin
  alias e : chain[a].entry[0] do
    if !e.decided | SnoopsOut(a) | e.wbWait then
      return;
    endif;

    -- without the fix, the entry leaves its memory write in flight
    if e.memWrite & !FIX_WRITE_B & !late[a].valid then
      late[a].valid := true;
      late[a].strobe := e.strobe;
      if !e.strobe then
        late[a].data := e.writeData;
      endif;
      e.memWrite := false;
    endif;
    if e.memWrite then
      return;
    endif;

    -- The grant has left. Its CompAck goes to the table if a slot is free,
    -- otherwise the entry waits for it. Forwarded data keeps its entry.
    if e.ackWait then
      if e.forwarded | TableFull() then
        return;
      endif;
      placed := false;
      for t : TSlot do
        if !placed & !table[t].valid then
          placed := true;
          table[t].valid := true;
          table[t].addr := a;
          table[t].agent := e.source;
          table[t].blocking := FIX_TABLE_CHAIN | chain[a].length = 1;
          table[t].reading := false;
        endif;
      endfor;
      TableCover(a);
    endif;

    ReleaseBuffer(a);
    if e.io then
      ioBusy := false;
    else
      allocated := allocated - 1;
    endif;
  endalias;
  Pop(a);
end;

procedure SnoopHolders(a : Addr; k : Snoop; skipSource : boolean);
begin
  alias e : chain[a].entry[0] do
    for y : Agent do
      if dir[a].present & dir[a].sharers[y] & !(skipSource & y = e.source) then
        e.snoop[y] := true;
        SendSnoop(y, a, k, dir[a].coarse);
      endif;
    endfor;
  endalias;
end;

-- a damaged entry hits every agent, so the line is broadcast
procedure Broadcast(a : Addr; k : Snoop; skipSource : boolean);
begin
  alias e : chain[a].entry[0] do
    for y : Agent do
      if !(skipSource & y = e.source) then
        e.snoop[y] := true;
        SendSnoop(y, a, k, true);
      endif;
    endfor;
  endalias;
end;

procedure SendCompData(a : Addr; g : Grant; v : Value);
begin
  alias e : chain[a].entry[0] do
    SendData(e.source, a, g, v);
    ReleaseBuffer(a);
  endalias;
end;

-- The memory read has issued with the directory written and no snoop out,
-- so a slot takes the line, its buffer line and the CompData still to come.
procedure HandOff(a : Addr; g : Grant);
var placed : boolean;
begin
  alias e : chain[a].entry[0] do
    placed := false;
    for t : TSlot do
      if !placed & !table[t].valid then
        placed := true;
        table[t].valid := true;
        table[t].addr := a;
        table[t].agent := e.source;
        table[t].blocking := FIX_TABLE_CHAIN | chain[a].length = 1;
        table[t].reading := true;
        table[t].grant := g;
      endif;
    endfor;
    TableCover(a);
    e.buffer := false;
    e.ackWait := false;
    e.hasData := false;
    undefine e.data;
  endalias;
end;

-- a read served from memory keeps its entry only when the table is full
procedure MemoryGrant(a : Addr; g : Grant);
begin
  if HANDOFF & !TableFull() then
    HandOff(a, g);
  else
    SendCompData(a, g, chain[a].entry[0].data);
  endif;
end;

procedure Alu(a : Addr);
begin
  alias e : chain[a].entry[0] do
    assert e.data = ghost[a] "atomic operand is stale";
    SendData(e.source, a, GrantAtomic, e.data);
    ghost[a] := Toggle(ghost[a]);
    e.memWrite := true;
    e.strobe := false;
    e.writeData := ghost[a];
  endalias;
end;

-- the broadcast responses give the exact holders, written into a clean way
procedure Rebuild(a : Addr);
var x : Agent;
var others : boolean;
begin
  alias e : chain[a].entry[0]; d : dir[a] do
    if !e.io then
      x := e.source;
    endif;
    others := exists y : Agent do e.holders[y] & (e.io | y != x) endexists;
    switch e.kind
    case ReadShared:
      e.ackWait := true;
      for y : Agent do
        d.sharers[y] := e.holders[y] | y = x;
      endfor;
      d.coarse := false;
      if !isundefined(e.dirtyAt) then
        d.state := DirOwned;
        d.owner := e.dirtyAt;
      elsif others then
        d.state := DirShared;
        undefine d.owner;
      else
        d.state := DirUnique;
        d.owner := x;
      endif;
      if others then
        e.grant := GrantS;
      else
        e.grant := GrantE;
      endif;
      if e.hasData then
        SendCompData(a, e.grant, e.data);
        e.plan := PlanDone;
      else
        e.plan := PlanMemory;
      endif;

    case ReadUnique, CleanUnique:
      e.ackWait := true;
      MakeUniqueEntry(a, x);
      e.plan := PlanCollect;
      e.grant := GrantE;

    case MakeUnique:
      e.ackWait := true;
      MakeUniqueEntry(a, x);
      e.plan := PlanComp;

    case IoRead:
      if !(exists y : Agent do e.holders[y] endexists) then
        FreeEntry(a);
      else
        for y : Agent do
          d.sharers[y] := e.holders[y];
        endfor;
        d.coarse := false;
        if !isundefined(e.uniqueAt) & FIX_REBUILD then
          d.state := DirUnique;
          d.owner := e.uniqueAt;
        elsif !isundefined(e.dirtyAt) then
          d.state := DirOwned;
          d.owner := e.dirtyAt;
        else
          d.state := DirShared;
          undefine d.owner;
        endif;
      endif;
      e.plan := PlanIoRead;

    case Atomic:
      e.plan := PlanAtomic;

    case IoWriteFull:
      e.plan := PlanIoWriteFull;

    case IoWritePartial:
      e.plan := PlanIoWritePartial;

    else
      error "rebuild for a request that does not broadcast";
    endswitch;
  endalias;
end;

-- memory data cannot change under the line hazard, so the read is served at once
procedure ReadMemory(a : Addr);
begin
  alias e : chain[a].entry[0] do
    e.hasData := true;
    e.data := mem[a];
    assert e.data = ghost[a] "memory read returned stale data";
    switch e.plan
    case PlanMemory, PlanForward:
      MemoryGrant(a, e.grant);
    case PlanCollect:
      MemoryGrant(a, GrantE);
    case PlanAtomic:
      Alu(a);
    else
    endswitch;
  endalias;
end;

procedure AfterSnoops(a : Addr);
begin
  if chain[a].entry[0].plan = PlanRebuild then
    Rebuild(a);
  endif;
  alias e : chain[a].entry[0] do
    switch e.plan
    case PlanMemory:
      ReadMemory(a);

    case PlanForward:
      if e.forwarded then
        ReleaseBuffer(a);
      else
        ReadMemory(a);
      endif;

    case PlanCollect:
      if e.hasData then
        SendCompData(a, GrantM, e.data);
      else
        ReadMemory(a);
      endif;

    case PlanComp:
      if e.wasOwner | e.hasData | e.kind = MakeUnique then
        SendRsp(e.source, a, CompUD);
      else
        SendRsp(e.source, a, CompUC);
      endif;
      ReleaseBuffer(a);

    case PlanAtomic:
      if e.hasData then
        Alu(a);
      else
        ReadMemory(a);
      endif;

    case PlanIoRead:
      if !e.hasData then
        ReadMemory(a);
      endif;

    case PlanIoWriteFull:
      ghost[a] := Toggle(ghost[a]);
      e.memWrite := true;
      e.strobe := false;
      e.writeData := ghost[a];

    case PlanIoWritePartial:
      if e.hasData then
        assert e.data = ghost[a] "merged owner data is stale";
        ghost[a] := Toggle(ghost[a]);
        e.memWrite := true;
        e.strobe := false;
        e.writeData := ghost[a];
      else
        ghost[a] := Toggle(ghost[a]);
        e.memWrite := true;
        e.strobe := true;
      endif;

    case PlanProbe:
      -- requester still dirty: it is the owner, so it may write back
      if e.hasData then
        e.hasData := false;
        undefine e.data;
        e.wbWait := true;
        SendRsp(e.source, a, WbGrant);
      else
        ReleaseBuffer(a);
        SendRsp(e.source, a, Comp);
      endif;

    else
    endswitch;
  endalias;
end;

-- Decisions

procedure DecideUnique(a : Addr; x : Agent);
begin
  alias e : chain[a].entry[0]; d : dir[a] do
    e.ackWait := true;
    if !d.present then
      Allocate(a);
      MakeUniqueEntry(a, x);
      e.plan := PlanMemory;
      e.grant := GrantE;
    elsif d.state = DirUnique & d.owner != x then
      e.plan := PlanForward;
      e.grant := GrantE;
      e.snoop[d.owner] := true;
      SendForward(d.owner, a, SnpUniqueFwd, x);
      MakeUniqueEntry(a, x);
    else
      e.plan := PlanCollect;
      e.grant := GrantE;
      SnoopHolders(a, SnpUnique, true);
      MakeUniqueEntry(a, x);
    endif;
  endalias;
end;

function NeedsAlloc(a : Addr) : boolean;
begin
  alias e : chain[a].entry[0] do
    if dir[a].present | damaged[a] then
      return false;
    endif;
    return e.kind = ReadShared | e.kind = ReadUnique | e.kind = CleanUnique | e.kind = MakeUnique;
  endalias;
end;

function NeedsBuffer(a : Addr) : boolean;
begin
  alias e : chain[a].entry[0] do
    if e.io then
      return false;
    endif;
    switch e.kind
    case ReadShared, ReadUnique, CleanUnique, Atomic:
      return true;
    case WriteBackFull:
      return IsOwner(a, e.source) | damaged[a] & !dir[a].present;
    else
      return false;
    endswitch;
  endalias;
end;

function CanDecide(a : Addr) : boolean;
begin
  if chain[a].length = 0 | bi[a].active | TableBlocks(a) then
    return false;
  endif;
  if chain[a].entry[0].decided then
    return false;
  endif;
  if NeedsBuffer(a) & !chain[a].entry[0].buffer & freeBuf = 0 then
    return false;
  endif;
  if NeedsAlloc(a) & WaysUsed() >= SF_WAYS & !(Victim(a) & BiUsed() < BI_ENTRIES) then
    return false;
  endif;
  return true;
end;

procedure DecideDamaged(a : Addr);
begin
  alias e : chain[a].entry[0] do
    switch e.kind
    case WriteBackFull:
      if ECC_WB = 2 then
        e.plan := PlanProbe;
        e.snoop[e.source] := true;
        SendSnoop(e.source, a, SnpOnce, true);
      elsif ECC_WB = 1 then
        e.plan := PlanWriteBack;
        e.wbWait := true;
        SendRsp(e.source, a, WbGrant);
      else
        e.plan := PlanDone;
        SendRsp(e.source, a, Comp);
      endif;
    case Evict:
      e.plan := PlanDone;
      SendRsp(e.source, a, Comp);
    case ReadShared:
      e.plan := PlanRebuild;
      Allocate(a);
      Broadcast(a, SnpShared, true);
    case IoRead:
      e.plan := PlanRebuild;
      Allocate(a);
      Broadcast(a, SnpOnce, false);
    case MakeUnique, IoWriteFull:
      e.plan := PlanRebuild;
      if e.kind = MakeUnique then
        Allocate(a);
      endif;
      Broadcast(a, SnpMakeInvalid, false);
    else
      e.plan := PlanRebuild;
      if e.kind = ReadUnique | e.kind = CleanUnique then
        Allocate(a);
      endif;
      Broadcast(a, SnpUnique, false);
    endswitch;
    undefine e.dirtyAt;
    undefine e.uniqueAt;
    for y : Agent do
      e.holders[y] := false;
    endfor;
  endalias;
end;

procedure Decide(a : Addr);
var x : Agent;
var held : boolean;
begin
  alias e : chain[a].entry[0]; d : dir[a] do
    if !e.io then
      x := e.source;
    endif;
    e.decided := true;
    e.hasData := false;
    e.forwarded := false;
    e.wasOwner := false;
    e.ackWait := false;
    e.memWrite := false;
    e.wbWait := false;
    for y : Agent do
      e.snoop[y] := false;
    endfor;
    if NeedsBuffer(a) & !e.buffer then
      e.buffer := true;
      freeBuf := freeBuf - 1;
    endif;

    if damaged[a] & !d.present then
      DecideDamaged(a);
    else
      switch e.kind
      case ReadShared:
        e.ackWait := true;
        if !d.present then
          Allocate(a);
          MakeUniqueEntry(a, x);
          e.plan := PlanMemory;
          e.grant := GrantE;
        elsif d.state = DirShared then
          AddSharer(a, x);
          e.plan := PlanMemory;
          e.grant := GrantS;
        else
          assert d.owner != x "ReadShared from the owner";
          e.plan := PlanForward;
          e.grant := GrantS;
          e.snoop[d.owner] := true;
          SendForward(d.owner, a, SnpSharedFwd, x);
          d.state := DirOwned;
          AddSharer(a, x);
        endif;

      case ReadUnique:
        DecideUnique(a, x);

      case CleanUnique:
        held := d.present & d.sharers[x];
        if d.present & d.coarse & FIX_COARSE then
          held := IsOwner(a, x);
        endif;
        if held then
          e.ackWait := true;
          e.plan := PlanComp;
          e.wasOwner := IsOwner(a, x);
          SnoopHolders(a, SnpUnique, true);
          MakeUniqueEntry(a, x);
        else
          DecideUnique(a, x);
        endif;

      case MakeUnique:
        e.ackWait := true;
        e.plan := PlanComp;
        if !d.present then
          Allocate(a);
        else
          SnoopHolders(a, SnpMakeInvalid, true);
        endif;
        MakeUniqueEntry(a, x);

      case WriteBackFull:
        if WB_SHARED = 2 then
          assert !(d.present & d.state = DirShared) "WriteBackFull meets an S entry";
        endif;
        if IsOwner(a, x) then
          e.plan := PlanWriteBack;
          e.wbWait := true;
          SendRsp(x, a, WbGrant);
          RemoveHolder(a, x);
        else
          e.plan := PlanDone;
          SendRsp(x, a, Comp);
        endif;

      case Evict:
        e.plan := PlanDone;
        RemoveHolder(a, x);
        SendRsp(x, a, Comp);

      case Atomic:
        e.plan := PlanAtomic;
        SnoopHolders(a, SnpUnique, false);
        FreeEntry(a);

      case IoRead:
        e.plan := PlanIoRead;
        if d.present & d.state != DirShared then
          e.snoop[d.owner] := true;
          SendSnoop(d.owner, a, SnpOnce, false);
        endif;

      case IoWriteFull:
        e.plan := PlanIoWriteFull;
        SnoopHolders(a, SnpMakeInvalid, false);
        FreeEntry(a);

      case IoWritePartial:
        e.plan := PlanIoWritePartial;
        SnoopHolders(a, SnpUnique, false);
        FreeEntry(a);
      endswitch;
    endif;

    if !SnoopsOut(a) then
      AfterSnoops(a);
    endif;
  endalias;
  TryFinish(a);
end;

procedure Append(a : Addr; k : Request; io : boolean; x : Agent);
var awake : boolean;
begin
  awake := chain[a].length = 0 & !bi[a].active & !TableBlocks(a);

  -- the first request after the chain has drained sleeps on the table slot
  if chain[a].length = 0 then
    for t : TSlot do
      if table[t].valid & table[t].addr = a then
        table[t].blocking := true;
      endif;
    endfor;
  endif;
  alias e : chain[a].entry[chain[a].length] do
    undefine e;
    e.kind := k;
    e.io := io;
    if !io then
      e.source := x;
    endif;
    e.decided := false;
    e.buffer := false;
    if !io & (k = ReadShared | k = ReadUnique | k = CleanUnique | k = Atomic) then
      if freeBuf > 0 & (awake | !FIX_BUFFER) then
        e.buffer := true;
        freeBuf := freeBuf - 1;
      endif;
    endif;
  endalias;
  chain[a].length := chain[a].length + 1;
end;

-- Agent requests

function AgentIdle(x : Agent) : boolean;
begin
  return forall b : Addr do !cache[x][b].busy endforall;
end;

procedure Issue(x : Agent; a : Addr; k : Request);
begin
  alias l : cache[x][a] do
    l.busy := true;
    l.request := k;
    l.retried := false;
    assert !reqNet[x][a].valid "two requests of one line from one agent";
    reqNet[x][a].valid := true;
    reqNet[x][a].kind := k;
    reqNet[x][a].resend := false;
    if k = Evict then
      l.state := I;
      undefine l.data;
    endif;
  endalias;
end;

procedure Done(x : Agent; a : Addr);
begin
  cache[x][a].busy := false;
  undefine cache[x][a].request;
  undefine cache[x][a].retried;
end;

ruleset x : Agent; a : Addr do
  alias l : cache[x][a] do

    rule "ReadShared" !drain & AgentIdle(x) & l.state = I ==>
    begin
      Issue(x, a, ReadShared);
    end;

    rule "ReadUnique" !drain & READ_UNIQUE & AgentIdle(x) & l.state = I ==>
    begin
      Issue(x, a, ReadUnique);
    end;

    rule "CleanUnique" !drain & CLEAN_UNIQUE & AgentIdle(x) & (l.state = S | l.state = O) ==>
    begin
      Issue(x, a, CleanUnique);
    end;

    rule "MakeUnique" !drain & MAKE_UNIQUE & AgentIdle(x) & (l.state = I | l.state = S) ==>
    begin
      Issue(x, a, MakeUnique);
    end;

    rule "WriteBackFull" !drain & AgentIdle(x) & (l.state = M | l.state = O) ==>
    begin
      Issue(x, a, WriteBackFull);
    end;

    rule "Evict" !drain & EVICTS & AgentIdle(x) & (l.state = S | l.state = E) ==>
    begin
      Issue(x, a, Evict);
    end;

    rule "Atomic" !drain & ATOMICS & AgentIdle(x) & (l.state = I | l.state = S) ==>
    begin
      Issue(x, a, Atomic);
    end;

    rule "Store" !drain & !l.busy & (l.state = E | l.state = M) ==>
    begin
      l.state := M;
      ghost[a] := Toggle(ghost[a]);
      l.data := ghost[a];
    end;

    rule "Resend" l.busy & l.retried & credits[x] > 0 & !reqNet[x][a].valid ==>
    begin
      credits[x] := credits[x] - 1;
      l.retried := false;
      reqNet[x][a].valid := true;
      reqNet[x][a].kind := l.request;
      reqNet[x][a].resend := true;
    end;

    -- Home answers

    rule "Response" rspNet[x][a].valid ==>
    begin
      switch rspNet[x][a].kind
      case RetryAck:
        assert l.busy & !l.retried "RetryAck with no request";
        l.retried := true;

      case Comp:
        assert l.busy "Comp with no request";
        if l.request = Evict then
          Done(x, a);
        elsif l.request = WriteBackFull then
          assert l.state = I "WriteBackFull dropped the only dirty copy";
          undefine l.data;
          Done(x, a);
        else
          error "Comp for a request that does not expect it";
        endif;

      case CompUC, CompUD:
        assert l.busy "Comp with no request";
        if l.request = CleanUnique then
          assert l.state = S | l.state = O "CleanUnique granted to an agent that lost the line";
          if rspNet[x][a].kind = CompUD then
            l.state := M;
          else
            l.state := E;
          endif;
        elsif l.request = MakeUnique then
          assert rspNet[x][a].kind = CompUD "MakeUnique granted clean";
          l.state := M;
          ghost[a] := Toggle(ghost[a]);
          l.data := ghost[a];
        else
          error "unique grant for a request that does not expect it";
        endif;
        Done(x, a);
        assert !ackNet[x][a] "two CompAcks of one line from one agent";
        ackNet[x][a] := true;

      case WbGrant:
        assert l.busy & l.request = WriteBackFull "WbGrant with no writeback";
        assert l.state = M | l.state = O "WbGrant to an agent that is no longer the owner";
        wbNet[x][a].valid := true;
        wbNet[x][a].data := l.data;
        l.state := I;
        undefine l.data;
        Done(x, a);
      endswitch;
      undefine rspNet[x][a];
      rspNet[x][a].valid := false;
    end;

    rule "Data" datNet[x][a].valid ==>
    begin
      assert l.busy "data with no request";
      switch datNet[x][a].grant
      case GrantAtomic:
        assert l.request = Atomic "atomic data for another request";
        Done(x, a);

      case GrantS:
        assert l.request = ReadShared "shared data for another request";
        assert l.state = I "ReadShared data to a holder";
        l.state := S;
        l.data := datNet[x][a].data;
        Done(x, a);
        assert !ackNet[x][a] "two CompAcks of one line from one agent";
        ackNet[x][a] := true;

      case GrantE, GrantM:
        assert l.request = ReadShared & datNet[x][a].grant = GrantE
             | l.request = ReadUnique | l.request = CleanUnique "unique data for another request";
        if datNet[x][a].grant = GrantM then
          l.state := M;
        else
          l.state := E;
        endif;
        l.data := datNet[x][a].data;
        Done(x, a);
        assert !ackNet[x][a] "two CompAcks of one line from one agent";
        ackNet[x][a] := true;
      endswitch;
      undefine datNet[x][a];
      datNet[x][a].valid := false;
    end;

    -- Snoops are answered from whatever the agent still has

    rule "Snoop" snpNet[x][a].valid ==>
    var r : Agent;
    begin
      assert !snpRsp[x][a].valid "snoop before the previous response was taken";
      if !POINTER & !snpNet[x][a].overshoot then
        assert l.state != I | l.busy & l.request = Evict "snoop to an agent that holds nothing";
      endif;
      snpRsp[x][a].valid := true;
      snpRsp[x][a].hasData := false;
      snpRsp[x][a].dirty := false;
      snpRsp[x][a].forwarded := false;
      undefine snpRsp[x][a].data;

      switch snpNet[x][a].kind
      case SnpOnce, SnpShared:
        if l.state != I then
          snpRsp[x][a].hasData := true;
          snpRsp[x][a].data := l.data;
          snpRsp[x][a].dirty := l.state = M | l.state = O;
        endif;
        if snpNet[x][a].kind = SnpShared then
          if l.state = M then
            l.state := O;
          elsif l.state = E then
            l.state := S;
          endif;
        endif;

      case SnpSharedFwd:
        if l.state != I then
          r := snpNet[x][a].forwardTo;
          SendData(r, a, GrantS, l.data);
          snpRsp[x][a].forwarded := true;
          if l.state = M then
            l.state := O;
          elsif l.state = E then
            l.state := S;
          endif;
        endif;

      case SnpUniqueFwd:
        if l.state != I then
          r := snpNet[x][a].forwardTo;
          if l.state = M | l.state = O then
            SendData(r, a, GrantM, l.data);
          else
            SendData(r, a, GrantE, l.data);
          endif;
          snpRsp[x][a].forwarded := true;
          l.state := I;
        endif;

      case SnpUnique:
        if l.state = M | l.state = O then
          snpRsp[x][a].hasData := true;
          snpRsp[x][a].data := l.data;
          snpRsp[x][a].dirty := true;
        endif;
        l.state := I;

      case SnpMakeInvalid:
        l.state := I;
      endswitch;

      snpRsp[x][a].held := l.state != I;
      snpRsp[x][a].unique := l.state = E | l.state = M;

      -- a writeback keeps its data until the home answers it
      if l.state = I & !(l.busy & l.request = WriteBackFull) then
        undefine l.data;
      endif;
      undefine snpNet[x][a];
      snpNet[x][a].valid := false;
    end;

  endalias;
endruleset;

ruleset x : Agent do
  rule "CreditGrant" owed[x] > 0 & queued + reserved < QUEUE ==>
  begin
    owed[x] := owed[x] - 1;
    reserved := reserved + 1;
    credits[x] := credits[x] + 1;
  end;
endruleset;

-- Home

ruleset x : Agent; a : Addr do

  rule "Accept" reqNet[x][a].valid ==>
  var fresh : boolean;
  begin
    if WB_SHARED = 1 & reqNet[x][a].kind = WriteBackFull then
      assert !(dir[a].present & dir[a].state = DirShared) "WriteBackFull arrives at an S entry";
    endif;
    fresh := !reqNet[x][a].resend & queued + reserved + OwedTotal() < QUEUE;
    if reqNet[x][a].resend then
      assert reserved > 0 "resent request without a credit";
      reserved := reserved - 1;
    endif;
    if reqNet[x][a].resend | fresh then
      assert queued < QUEUE "request queue overflow";
      queue[queued].agent := x;
      queue[queued].addr := a;
      queue[queued].kind := reqNet[x][a].kind;
      queued := queued + 1;
    else
      owed[x] := owed[x] + 1;
      SendRsp(x, a, RetryAck);
    endif;
    undefine reqNet[x][a];
    reqNet[x][a].valid := false;
  end;

  rule "SnoopResponse" snpRsp[x][a].valid ==>
  begin
    if bi[a].active then
      assert bi[a].snoop[x] "unexpected response to a back-invalidation";
      bi[a].snoop[x] := false;
      if snpRsp[x][a].hasData then
        bi[a].hasData := true;
        bi[a].data := snpRsp[x][a].data;
      endif;
      if !(exists y : Agent do bi[a].snoop[y] endexists) then
        if bi[a].hasData then
          bi[a].memWrite := true;
        else
          undefine bi[a];
          bi[a].active := false;
        endif;
      endif;
    else
      assert chain[a].length > 0 "snoop response with no transaction";
      alias e : chain[a].entry[0] do
        assert e.decided & e.snoop[x] "unexpected snoop response";
        e.snoop[x] := false;
        if e.plan = PlanRebuild then
          e.holders[x] := snpRsp[x][a].held;
          if snpRsp[x][a].dirty & snpRsp[x][a].held then
            e.dirtyAt := x;
          endif;
          if snpRsp[x][a].unique then
            e.uniqueAt := x;
          endif;
        endif;
        if snpRsp[x][a].hasData
           & (snpRsp[x][a].dirty | !e.hasData & e.plan != PlanProbe) then
          e.hasData := true;
          e.data := snpRsp[x][a].data;
        endif;
        if snpRsp[x][a].forwarded then
          e.forwarded := true;
        endif;
        if !SnoopsOut(a) then
          AfterSnoops(a);
        endif;
      endalias;
      TryFinish(a);
    endif;
    undefine snpRsp[x][a];
    snpRsp[x][a].valid := false;
  end;

  rule "CompAck" ackNet[x][a] ==>
  var found : boolean;
  begin
    found := false;
    for t : TSlot do
      if table[t].valid & table[t].addr = a & table[t].agent = x then
        assert !found "two CompAck table slots for one grant";
        assert !table[t].reading "CompAck ahead of its CompData";
        found := true;
        undefine table[t];
        table[t].valid := false;
      endif;
    endfor;
    if !found then
      assert chain[a].length > 0 "CompAck with no transaction";
      alias e : chain[a].entry[0] do
        assert e.decided & e.ackWait & e.source = x "unexpected CompAck";
        e.ackWait := false;
      endalias;
    endif;
    ackNet[x][a] := false;
    if !found then
      TryFinish(a);
    endif;
  end;

  rule "WriteData" wbNet[x][a].valid ==>
  begin
    assert chain[a].length > 0 "writeback data with no transaction";
    alias e : chain[a].entry[0] do
      assert e.decided & e.wbWait & e.source = x "unexpected writeback data";
      assert wbNet[x][a].data = ghost[a] "stale writeback data";
      e.wbWait := false;
      e.memWrite := true;
      e.strobe := false;
      e.writeData := wbNet[x][a].data;
    endalias;
    undefine wbNet[x][a];
    wbNet[x][a].valid := false;
  end;

endruleset;

-- requests leave the queue in arrival order for a free agent entry
rule "Allocate" queued > 0 & allocated < TRACKER ==>
begin
  allocated := allocated + 1;
  Append(queue[0].addr, queue[0].kind, false, queue[0].agent);
  for i : QSlot do
    if i + 1 < queued then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[queued - 1];
  queued := queued - 1;
end;

ruleset a : Addr do

  rule "Decide" CanDecide(a) ==>
  begin
    Decide(a);
  end;

  rule "MemoryWrite"
    chain[a].length > 0 & chain[a].entry[0].decided & chain[a].entry[0].memWrite ==>
  begin
    alias e : chain[a].entry[0] do
      if e.strobe then
        mem[a] := Toggle(mem[a]);
        assert mem[a] = ghost[a] "partial write merged with stale memory";
      else
        mem[a] := e.writeData;
      endif;
      e.memWrite := false;
    endalias;
    TryFinish(a);
  end;

  rule "LateMemoryWrite" late[a].valid ==>
  begin
    if late[a].strobe then
      mem[a] := Toggle(mem[a]);
    else
      mem[a] := late[a].data;
    endif;
    undefine late[a];
    late[a].valid := false;
  end;

  rule "BiMemoryWrite" bi[a].active & bi[a].memWrite ==>
  begin
    mem[a] := bi[a].data;
    undefine bi[a];
    bi[a].active := false;
  end;

  rule "IoRead" !drain & IO_PORT & !ioBusy ==>
  var none : Agent;
  begin
    ioBusy := true;
    Append(a, IoRead, true, none);
  end;

  rule "IoWriteFull" !drain & IO_PORT & IO_WRITES & !ioBusy ==>
  var none : Agent;
  begin
    ioBusy := true;
    Append(a, IoWriteFull, true, none);
  end;

  rule "IoWritePartial" !drain & IO_PORT & IO_WRITES & !ioBusy ==>
  var none : Agent;
  begin
    ioBusy := true;
    Append(a, IoWritePartial, true, none);
  end;

  rule "VictimChosen" !drain & ANY_VICTIM & dir[a].present & !Recorded(a) & !bi[a].active
                      & BiUsed() < BI_ENTRIES ==>
  begin
    StartBi(a);
  end;

  -- the flipped bits make the entry unreadable, and the way stays valid
  rule "UncorrectableError" !drain & ECC & !errorUsed & dir[a].present & !Recorded(a) & !bi[a].active ==>
  begin
    errorUsed := true;
    damaged[a] := true;
    FreeEntry(a);
  end;

endruleset;

-- the data path sends a handed-off read's CompData once memory answers
ruleset t : TSlot do
  rule "HandedOffData" table[t].valid & table[t].reading ==>
  begin
    alias slot : table[t] do
      assert mem[slot.addr] = ghost[slot.addr] "handed-off read returned stale data";
      SendData(slot.agent, slot.addr, slot.grant, mem[slot.addr]);
      freeBuf := freeBuf + 1;
      slot.reading := false;
      undefine slot.grant;
    endalias;
  end;
endruleset;

startstate "idle"
var n : 0..AGENTS;
begin
  for x : Agent do
    for a : Addr do
      undefine cache[x][a];
      cache[x][a].state := I;
      cache[x][a].busy := false;
      undefine reqNet[x][a];
      reqNet[x][a].valid := false;
      undefine snpNet[x][a];
      snpNet[x][a].valid := false;
      undefine rspNet[x][a];
      rspNet[x][a].valid := false;
      undefine datNet[x][a];
      datNet[x][a].valid := false;
      undefine snpRsp[x][a];
      snpRsp[x][a].valid := false;
      undefine wbNet[x][a];
      wbNet[x][a].valid := false;
      ackNet[x][a] := false;
    endfor;
    credits[x] := 0;
    owed[x] := 0;
  endfor;
  for a : Addr do
    FreeEntry(a);
    damaged[a] := false;
    undefine chain[a];
    chain[a].length := 0;
    undefine bi[a];
    bi[a].active := false;
    undefine late[a];
    late[a].valid := false;
    for v : Value do
      mem[a] := v;
      ghost[a] := v;
    endfor;
  endfor;
  for i : QSlot do
    undefine queue[i];
  endfor;
  queued := 0;
  reserved := 0;
  allocated := 0;
  for t : TSlot do
    undefine table[t];
    table[t].valid := false;
  endfor;
  freeBuf := BUF_LINES;
  ioBusy := false;
  errorUsed := false;
  drain := false;
  n := 0;
  for x : Agent do
    paired[x] := POINTER & n < 2;
    n := n + 1;
  endfor;
end;

-- Properties

function Writable(c : Cache) : boolean;
begin
  return c = E | c = M;
end;

invariant "one writer or many readers"
  forall a : Addr do
    forall x : Agent do
      Writable(cache[x][a].state) ->
        forall y : Agent do y = x | cache[y][a].state = I endforall
    endforall
  endforall;

invariant "one dirty owner"
  forall a : Addr do
    forall x : Agent do
      forall y : Agent do
        x != y & cache[x][a].state = O -> cache[y][a].state != O & cache[y][a].state != M
      endforall
    endforall
  endforall;

invariant "every valid copy holds the last written value"
  forall a : Addr do
    forall x : Agent do
      cache[x][a].state != I -> cache[x][a].data = ghost[a]
    endforall
  endforall;

-- a held line may also be covered by a damaged way, about to be invalidated
-- by its transaction, or granted its writeback
invariant "inclusion"
  forall a : Addr do
    forall x : Agent do
      cache[x][a].state != I ->
        (dir[a].present & dir[a].sharers[x])
        | (bi[a].active & bi[a].snoop[x])
        | damaged[a]
        | (snpNet[x][a].valid & (snpNet[x][a].kind = SnpUnique
                                 | snpNet[x][a].kind = SnpUniqueFwd
                                 | snpNet[x][a].kind = SnpMakeInvalid))
        | (chain[a].length > 0 & chain[a].entry[0].decided
           & chain[a].entry[0].kind = WriteBackFull & chain[a].entry[0].wbWait
           & chain[a].entry[0].source = x)
    endforall
  endforall;

function Quiet() : boolean;
begin
  return !ioBusy & queued = 0
    & (forall t : TSlot do !table[t].valid endforall)
    & forall a : Addr do
        chain[a].length = 0 & !bi[a].active & !late[a].valid
        & forall x : Agent do
            !cache[x][a].busy & !reqNet[x][a].valid & !snpNet[x][a].valid
            & !rspNet[x][a].valid & !datNet[x][a].valid & !snpRsp[x][a].valid
            & !wbNet[x][a].valid & !ackNet[x][a]
          endforall
      endforall
    & forall x : Agent do owed[x] = 0 & credits[x] = 0 endforall;
end;

invariant "memory is current when no agent is dirty"
  Quiet() ->
    forall a : Addr do
      (forall x : Agent do cache[x][a].state != M & cache[x][a].state != O endforall)
        -> mem[a] = ghost[a]
    endforall;

invariant "idle slice holds no resources"
  Quiet() -> allocated = 0 & reserved = 0 & freeBuf = BUF_LINES;

-- Crossings and corner cases each run must reach. A cover whose request or
-- snoop type is switched off in a run is met by its first term.

function Crossing(k : Snoop; r : Request) : boolean;
begin
  return exists x : Agent do
    exists a : Addr do
      snpNet[x][a].valid & snpNet[x][a].kind = k & cache[x][a].busy
      & cache[x][a].request = r & (r != WriteBackFull | cache[x][a].state != I)
    endexists
  endexists;
end;

function BiCrossing(r : Request) : boolean;
begin
  return exists x : Agent do
    exists a : Addr do
      bi[a].active & snpNet[x][a].valid & cache[x][a].busy & cache[x][a].request = r
    endexists
  endexists;
end;

function HeadPlan(p : Plan) : boolean;
begin
  return exists a : Addr do
    chain[a].length > 0 & chain[a].entry[0].decided & chain[a].entry[0].plan = p
  endexists;
end;

cover "Evict crosses SnpOnce" !(EVICTS & IO_PORT) | Crossing(SnpOnce, Evict);
cover "Evict crosses SnpShared" !(EVICTS & ECC) | Crossing(SnpShared, Evict);
cover "Evict crosses SnpSharedFwd" !EVICTS | Crossing(SnpSharedFwd, Evict);
cover "Evict crosses SnpUnique" !EVICTS | Crossing(SnpUnique, Evict);
cover "Evict crosses SnpUniqueFwd"
  !(EVICTS & (READ_UNIQUE | CLEAN_UNIQUE)) | Crossing(SnpUniqueFwd, Evict);
cover "Evict crosses SnpMakeInvalid"
  !(EVICTS & (MAKE_UNIQUE | IO_PORT & IO_WRITES)) | Crossing(SnpMakeInvalid, Evict);
cover "Evict crosses a back-invalidation"
  !(EVICTS & (ANY_VICTIM | ADDRS > SF_WAYS)) | BiCrossing(Evict);
cover "WriteBackFull crosses SnpOnce" !IO_PORT | Crossing(SnpOnce, WriteBackFull);
cover "WriteBackFull crosses SnpShared" !ECC | Crossing(SnpShared, WriteBackFull);
cover "WriteBackFull crosses SnpSharedFwd" Crossing(SnpSharedFwd, WriteBackFull);
cover "WriteBackFull crosses SnpUnique" Crossing(SnpUnique, WriteBackFull);
cover "WriteBackFull crosses SnpUniqueFwd"
  !(READ_UNIQUE | CLEAN_UNIQUE) | Crossing(SnpUniqueFwd, WriteBackFull);
cover "WriteBackFull crosses SnpMakeInvalid"
  !(MAKE_UNIQUE | IO_PORT & IO_WRITES) | Crossing(SnpMakeInvalid, WriteBackFull);
cover "WriteBackFull crosses a back-invalidation"
  !(ANY_VICTIM | ADDRS > SF_WAYS) | BiCrossing(WriteBackFull);
cover "stale WriteBackFull answered Comp"
  exists x : Agent do exists a : Addr do
    rspNet[x][a].valid & rspNet[x][a].kind = Comp & cache[x][a].busy
    & cache[x][a].request = WriteBackFull
  endexists endexists;
cover "request queue full and RetryAck sent"
  AGENTS <= TRACKER + QUEUE
  | exists x : Agent do exists a : Addr do
      rspNet[x][a].valid & rspNet[x][a].kind = RetryAck
    endexists endexists;
cover "credit grant ahead of its RetryAck"
  AGENTS <= TRACKER + QUEUE
  | exists x : Agent do exists a : Addr do
    credits[x] > 0 & rspNet[x][a].valid & rspNet[x][a].kind = RetryAck
  endexists endexists;
cover "queued request waits for an entry" queued > 0 & allocated = TRACKER;
cover "request meets a line in the CompAck table"
  exists a : Addr do InTable(a) & chain[a].length > 0 endexists;
-- with fewer filter ways than lines, a line in the table keeps the other
-- line from allocating, so the table cannot fill
cover "CompAck table full while an entry waits for its own CompAck"
  ADDRS = 1 | SF_WAYS < ADDRS | TableFull() & exists a : Addr do
    chain[a].length > 0 & chain[a].entry[0].decided & chain[a].entry[0].ackWait
    & !chain[a].entry[0].forwarded & !SnoopsOut(a)
  endexists;
cover "read handed off before its CompData"
  !HANDOFF | exists t : TSlot do table[t].valid & table[t].reading endexists;
cover "request asleep behind a handed-off read"
  !HANDOFF | exists t : TSlot do
    table[t].valid & table[t].reading & chain[table[t].addr].length > 0
  endexists;
cover "own request ahead of its CompAck"
  exists x : Agent do exists a : Addr do
    ackNet[x][a] & chain[a].length > 0
    & !chain[a].entry[chain[a].length - 1].io & chain[a].entry[chain[a].length - 1].source = x
  endexists endexists;
cover "CleanUnique answered with data"
  !CLEAN_UNIQUE
  | exists x : Agent do exists a : Addr do
      datNet[x][a].valid & cache[x][a].busy & cache[x][a].request = CleanUnique
    endexists endexists;
cover "request waiting behind a back-invalidation"
  !(ANY_VICTIM | ADDRS > SF_WAYS)
  | exists a : Addr do bi[a].active & chain[a].length > 0 endexists;
cover "coarse entry" !POINTER | exists a : Addr do dir[a].present & dir[a].coarse endexists;
cover "damaged entry rebuilt" !ECC | HeadPlan(PlanRebuild);
cover "writeback probed on a damaged entry" !ECC | HeadPlan(PlanProbe);
cover "atomic on a held line"
  !ATOMICS | exists a : Addr do
    chain[a].length > 0 & chain[a].entry[0].decided & chain[a].entry[0].kind = Atomic
    & exists y : Agent do chain[a].entry[0].snoop[y] endexists
  endexists;
cover "partial write merged with owner data"
  !(IO_PORT & IO_WRITES) | exists a : Addr do
    chain[a].length > 0 & chain[a].entry[0].decided
    & chain[a].entry[0].kind = IoWritePartial & chain[a].entry[0].hasData
  endexists;

-- Progress: once new work stops, a state with no enabled rule is a deadlock,
-- and leaving the drain needs every request to have completed. Every rule
-- left enabled while draining consumes a message or an entry, so a drain
-- cannot loop.
rule "StartDrain" !drain ==>
begin
  drain := true;
end;

rule "EndDrain" drain & Quiet() ==>
begin
  drain := false;
end;
