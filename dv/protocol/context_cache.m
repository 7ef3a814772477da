-- Context cache pipeline, one rule firing per clock cycle

const
  NUM_QPS: 3;
  NUM_LINES: 2;
  NUM_PORTS: 2;
  -- port 0 stands for the scheduler and keeps two ops in flight
  NUM_AGENTS: 3;
  SCHED: 0;
  SCHED_LOCKS: 2;
  NUM_FIELDS: 2;
  SERVE_BOUND: 20;
  NONE: NUM_PORTS;
  NO_AGENT: NUM_AGENTS;

  -- bypasses stated by the plan, kept switchable to show that each is needed
  FORWARD_WRITE: true;
  FILL_READS_BUFFER: true;
  KEEP_WRITTEN_LINE: true;
  AGE_ORDER: true;
  OWN_LOCK_BLOCKS: true;

type
  Qp: 0..NUM_QPS-1;
  LineId: 0..NUM_LINES-1;
  PortId: 0..NUM_PORTS-1;
  Owner: 0..NUM_PORTS;
  AgentId: 0..NUM_AGENTS-1;
  AgentRef: 0..NUM_AGENTS;
  Field: 0..NUM_FIELDS-1;
  Fresh: array [Field] of boolean;
  WrIndex: 0..SCHED_LOCKS-1;
  WrCount: 0..SCHED_LOCKS;

  -- An agent is one op of a port: agents 0 and 1 belong to port 0 and
  -- agent 2 to port 1. A_REQ is a request in the port's
  -- request hold, A_PIPE one that left it, and A_HOLD a lock holder that
  -- has not returned its write. A returned write waits in its port's write
  -- hold until the arbiter takes it.
  AgentState: enum { A_IDLE, A_REQ, A_PIPE, A_HOLD };

  Agent: record
    st: AgentState;
    qp: Qp;
    rmw: boolean;
  end;

  Write: record
    qp: Qp;
    masked: boolean;
  end;

  Port: record
    wrCount: WrCount;
    wr: array [WrIndex] of Write;
  end;

  -- fresh[f] means the copy holds the last value written to field f
  Line: record
    valid: boolean;
    qp: Qp;
    fresh: Fresh;
    dirty: boolean;
    lock: Owner;
  end;

  Buffer: record
    valid: boolean;
    qp: Qp;
    fresh: Fresh;
  end;

  FillPhase: enum { F_IDLE, F_READ, F_DATA };

  Fill: record
    phase: FillPhase;
    line: LineId;
    qp: Qp;
    fresh: Fresh;
  end;

  -- an access in the pipeline, a read of an agent or a returned write
  Stage: record
    valid: boolean;
    write: boolean;
    agent: AgentId;
    port: PortId;
    qp: Qp;
    masked: boolean;
    line: LineId;
    fresh: Fresh;
  end;

var
  agent: array [AgentId] of Agent;
  port: array [PortId] of Port;
  line: array [LineId] of Line;
  lru: LineId;
  wb: Buffer;
  fill: Fill;
  sram: array [Qp] of Fresh;
  tagStage: Stage;
  dataStage: Stage;
  rr: PortId;
  wrr: PortId;
  -- the pipeline took an access of a port that the model does not hold
  stalled: boolean;
  -- older[d][c]: d's request was already held when c's was taken
  older: array [PortId] of array [PortId] of boolean;

  -- ghost: one request, picked when it is raised, is timed to its data
  watched: AgentRef;
  watchWait: 0..SERVE_BOUND;

function portOf(a: AgentId): PortId;
begin
  if a < 2 then
    return SCHED;
  endif;
  return 1;
end;

function locksOf(p: PortId): WrCount;
begin
  if p = SCHED then
    return SCHED_LOCKS;
  endif;
  return 1;
end;

-- each port owns the field of its number
function fieldOf(p: PortId): Field;
begin
  return p;
end;

function lineOf(q: Qp): 0..NUM_LINES;
begin
  for l: LineId do
    if line[l].valid & line[l].qp = q then
      return l;
    endif;
  end;
  return NUM_LINES;
end;

-- the agent of a port whose request waits in the port's request hold
function requester(p: PortId): AgentRef;
begin
  for a: AgentId do
    if portOf(a) = p & agent[a].st = A_REQ then
      return a;
    endif;
  end;
  return NO_AGENT;
end;

function idleAgent(p: PortId): AgentRef;
begin
  for a: AgentId do
    if portOf(a) = p & agent[a].st = A_IDLE then
      return a;
    endif;
  end;
  return NO_AGENT;
end;

procedure clearAgent(a: AgentId);
begin
  agent[a].st := A_IDLE;
  undefine agent[a].qp;
  undefine agent[a].rmw;
  if watched = a then
    watched := NO_AGENT;
    undefine watchWait;
  endif;
end;

procedure popWrite(p: PortId);
begin
  for i: WrIndex do
    if i + 1 < port[p].wrCount then
      port[p].wr[i] := port[p].wr[i + 1];
    endif;
  end;
  port[p].wrCount := port[p].wrCount - 1;
  undefine port[p].wr[port[p].wrCount];
end;

-- The lock entries of an agent: an RMW holds its QP from the cycle it
-- leaves the request hold until its write leaves the write hold.
function agentLocks(a: AgentId; q: Qp): boolean;
begin
  return ((agent[a].st = A_PIPE & agent[a].rmw) | agent[a].st = A_HOLD) & agent[a].qp = q;
end;

function heldWrites(p: PortId; q: Qp): 0..SCHED_LOCKS;
var
  n: 0..SCHED_LOCKS;
begin
  n := 0;
  for i: WrIndex do
    if i < port[p].wrCount & port[p].wr[i].qp = q then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- lock entries of a port for one QP
function entriesFor(p: PortId; q: Qp): 0..NUM_AGENTS;
var
  n: 0..NUM_AGENTS;
begin
  n := heldWrites(p, q);
  for a: AgentId do
    if portOf(a) = p & agentLocks(a, q) then
      n := n + 1;
    endif;
  end;
  return n;
end;

function holdsLock(p: PortId; q: Qp): boolean;
begin
  return entriesFor(p, q) > 0;
end;

function entriesInUse(p: PortId): 0..NUM_AGENTS;
var
  n: 0..NUM_AGENTS;
begin
  n := port[p].wrCount;
  for a: AgentId do
    if portOf(a) = p & ((agent[a].st = A_PIPE & agent[a].rmw) | agent[a].st = A_HOLD) then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- A request that would miss while every line is locked is not taken. The
-- RTL never meets that case, because it has 32 lines and at most 11 locks,
-- and a miss stalled in the tag stage would hold back the writes that free
-- the lines.
function roomFor(q: Qp): boolean;
begin
  if lineOf(q) < NUM_LINES then
    return true;
  endif;
  for l: LineId do
    if !line[l].valid | line[l].lock = NONE then
      return true;
    endif;
  end;
  return false;
end;

function lockedBy(q: Qp; p: PortId): boolean;
begin
  for d: PortId do
    if (OWN_LOCK_BLOCKS | d != p) & holdsLock(d, q) then
      return true;
    endif;
  end;
  return false;
end;

procedure clearLine(l: LineId);
begin
  line[l].valid := false;
  undefine line[l].qp;
  undefine line[l].fresh;
  undefine line[l].dirty;
  undefine line[l].lock;
end;

procedure clearStage(var s: Stage);
begin
  s.valid := false;
  undefine s.write;
  undefine s.agent;
  undefine s.port;
  undefine s.qp;
  undefine s.masked;
  undefine s.line;
  undefine s.fresh;
end;

procedure clearFill();
begin
  fill.phase := F_IDLE;
  undefine fill.line;
  undefine fill.qp;
  undefine fill.fresh;
end;

procedure clearBuffer();
begin
  wb.valid := false;
  undefine wb.qp;
  undefine wb.fresh;
end;

startstate "after reset"
begin
  watched := NO_AGENT;
  undefine watchWait;
  for a: AgentId do
    clearAgent(a);
  end;
  for p: PortId do
    port[p].wrCount := 0;
    undefine port[p].wr;
  end;
  for l: LineId do
    clearLine(l);
  end;
  lru := 0;
  clearBuffer();
  clearFill();
  for q: Qp do
    for f: Field do
      sram[q][f] := true;
    end;
  end;
  clearStage(tagStage);
  clearStage(dataStage);
  rr := 0;
  wrr := 0;
  stalled := false;
  for d: PortId do
    for e: PortId do
      older[d][e] := false;
    end;
  end;
end;

-- A port's input for the cycle. A port with an idle agent and an empty
-- request hold requests nothing (0) or an access. Port 0 asks for RMWs of
-- QP 0 or 1 (1, 2) and can have two in flight. Port 1 asks for an RMW of
-- QP 1 or 2 (1, 2) or a plain read of QP 0 (3), as a timer would, so the
-- ports meet on QP 1 with locks and on QP 0 with a read, and three QPs
-- share the two lines. A lock holder returns its write in the cycle after
-- its data, port 0 with its field and port 1 with its field or, when
-- empty1 is chosen, with an empty mask. A port whose write still waits in
-- its hold may already raise its next request. In a stall cycle the
-- arbiter serves an access of some other port, at most every other cycle,
-- which stands for the write-backs of the six ports left out.
function requestOk(p: PortId; r: 0..3): boolean;
begin
  if r = 0 then
    return true;
  endif;
  if p = SCHED & r = 3 then
    return false;
  endif;
  return requester(p) = NO_AGENT & idleAgent(p) != NO_AGENT;
end;

-- the lock holder of a port that returns its write in this cycle
function returner(p: PortId): AgentRef;
begin
  for a: AgentId do
    if portOf(a) = p & agent[a].st = A_HOLD then
      return a;
    endif;
  end;
  return NO_AGENT;
end;

-- A stall takes the arbiter only while a write-back of the model is held
-- or returned in the cycle, which is when another port's write-back can
-- come ahead of it.
function writeWaits(): boolean;
begin
  return port[0].wrCount != 0 | port[1].wrCount != 0
         | returner(0) != NO_AGENT | returner(1) != NO_AGENT;
end;

-- A watch choice times port 1's new request, because port 1 is the port
-- that waits behind port 0's locks.
ruleset
  r0: 0..2;
  r1: 0..3;
  empty1: boolean;
  stall: boolean;
  watch: boolean
do
rule "clock"
  requestOk(0, r0) & requestOk(1, r1)
  & (!empty1 | returner(1) != NO_AGENT)
  & (!stall | (!stalled & writeWaits()))
  & (!watch | (watched = NO_AGENT & r1 != 0))
==>
var
  req: array [PortId] of 0..3;
  ret: array [PortId] of AgentRef;
  masked: array [PortId] of boolean;
  bufferNeeded: boolean;
  preLine: array [LineId] of Line;
  preWb: Buffer;
  preFill: Fill;
  preData: Stage;
  nextData: Stage;
  a: AgentRef;
  c: PortId;
  q: Qp;
  hit: 0..NUM_LINES;
  victim: 0..NUM_LINES;
  f: Field;
  picked: boolean;
  portBusy: boolean;
  quiet: boolean;
  wasHeld: array [PortId] of boolean;
  newAgent: array [PortId] of AgentRef;
  overtakes: boolean;
  blocked: boolean;
begin
  for p: PortId do
    newAgent[p] := idleAgent(p);
  end;
  req[0] := r0;
  req[1] := r1;
  ret[0] := returner(0);
  ret[1] := returner(1);
  masked[0] := true;
  masked[1] := !empty1;
  preLine := line;
  preWb := wb;
  preFill := fill;
  preData := dataStage;
  clearStage(nextData);
  quiet := !tagStage.valid;
  for p: PortId do
    if requester(p) != NO_AGENT | port[p].wrCount != 0 | req[p] != 0 | ret[p] != NO_AGENT then
      quiet := false;
    endif;
  end;
  bufferNeeded := false;

  -- data stage returns the read data; a write merges at the end of the cycle
  if preData.valid & !preData.write then
    a := preData.agent;
    for g: Field do
      assert preData.fresh[g] "access returned stale data";
    end;
    if agent[a].rmw then
      agent[a].st := A_HOLD;
      if watched = a then
        watched := NO_AGENT;
        undefine watchWait;
      endif;
    else
      clearAgent(a);
    endif;
  endif;
  clearStage(dataStage);

  -- tag stage against the state at the start of the cycle
  if tagStage.valid then
    c := tagStage.port;
    q := tagStage.qp;
    hit := lineOf(q);
    if tagStage.write then
      -- a write-back always hits its locked line and unlocks it here
      assert hit < NUM_LINES & preLine[hit].lock = c "write-back finds no line it locks";
      line[hit].lock := NONE;
      nextData := tagStage;
      nextData.line := hit;
      lru := (hit + 1) % NUM_LINES;
      clearStage(tagStage);
    elsif hit < NUM_LINES then
      assert preLine[hit].lock = NONE "access passes a locked line";
      nextData := tagStage;
      nextData.line := hit;
      nextData.fresh := preLine[hit].fresh;
      if agent[tagStage.agent].rmw then
        line[hit].lock := c;
      endif;
      lru := (hit + 1) % NUM_LINES;
      clearStage(tagStage);
    elsif preFill.phase = F_IDLE then
      -- miss: pick a victim, invalid lines first, then LRU, never a locked
      -- line or the line that a write in the data stage merges into
      victim := NUM_LINES;
      for l: LineId do
        if victim = NUM_LINES & !preLine[l].valid then
          victim := l;
        endif;
      end;
      if victim = NUM_LINES & preLine[lru].lock = NONE
         & !(KEEP_WRITTEN_LINE & preData.valid & preData.write & preData.line = lru) then
        victim := lru;
      endif;
      if victim = NUM_LINES & preLine[(lru + 1) % NUM_LINES].lock = NONE
         & !(KEEP_WRITTEN_LINE & preData.valid & preData.write & preData.line = (lru + 1) % NUM_LINES) then
        victim := (lru + 1) % NUM_LINES;
      endif;
      if victim < NUM_LINES then
        if preLine[victim].valid & preLine[victim].dirty & preWb.valid then
          -- write-back buffer still busy, retry next cycle
          victim := NUM_LINES;
          bufferNeeded := true;
        endif;
      endif;
      if victim < NUM_LINES then
        assert !preLine[victim].valid | preLine[victim].lock = NONE "locked line evicted";
        for h: AgentId do
          if preLine[victim].valid & agent[h].st = A_REQ & agent[h].qp = preLine[victim].qp then
            cover "held request's line evicted" true;
          endif;
        end;
        if preLine[victim].valid & preLine[victim].dirty then
          wb.valid := true;
          wb.qp := preLine[victim].qp;
          wb.fresh := preLine[victim].fresh;
        endif;
        clearLine(victim);
        fill.phase := F_READ;
        fill.line := victim;
        fill.qp := q;
        undefine fill.fresh;
      endif;
    endif;
  endif;

  -- single-port SRAM: a fill read goes ahead of the buffer drain
  portBusy := false;
  if preFill.phase = F_DATA then
    line[preFill.line].valid := true;
    line[preFill.line].qp := preFill.qp;
    line[preFill.line].fresh := preFill.fresh;
    line[preFill.line].dirty := false;
    line[preFill.line].lock := NONE;
    clearFill();
  elsif preFill.phase = F_READ then
    portBusy := true;
    fill.phase := F_DATA;
    if FILL_READS_BUFFER & preWb.valid & preWb.qp = preFill.qp then
      cover "fill takes the write-back buffer" true;
      cover "plain read meets its evicted context" tagStage.valid & !tagStage.write & !agent[tagStage.agent].rmw;
      fill.fresh := preWb.fresh;
    else
      fill.fresh := sram[preFill.qp];
    endif;
  endif;
  -- the buffer drains when no access is held, offered or in the tag
  -- stage, or at once for a miss that needs it, and never ahead of a fill
  if !portBusy & preWb.valid & (quiet | bufferNeeded) then
    sram[preWb.qp] := preWb.fresh;
    clearBuffer();
  endif;

  -- a write in the data stage merges its field into the line, and the read
  -- that read the line in the tag stage in this cycle takes it by forwarding
  if preData.valid & preData.write then
    q := preData.qp;
    hit := lineOf(q);
    assert hit = preData.line "written line evicted before the write merged";
    if preData.masked then
      f := fieldOf(preData.port);
      line[hit].fresh[f] := true;
      line[hit].dirty := true;
      if nextData.valid & !nextData.write & nextData.qp = q then
        if FORWARD_WRITE then
          cover "write forwarded to a waiting access" true;
          nextData.fresh[f] := true;
        endif;
      endif;
    endif;
  endif;
  dataStage := nextData;

  -- the watched request ages, and must be served within the bound
  if watched != NO_AGENT then
    assert watchWait < SERVE_BOUND "request not served within the bound";
    watchWait := watchWait + 1;
  endif;

  -- returned writes enter the write holds. A write makes every copy of its
  -- field stale until it merges, so an access that passes it reads stale data.
  for p: PortId do
    a := ret[p];
    if a != NO_AGENT then
      assert port[p].wrCount < locksOf(p) "write hold full at a return";
      q := agent[a].qp;
      if port[p].wrCount > 0 then
        cover "write-back taken behind another of its port" true;
      endif;
      for b: AgentId do
        if b != a & portOf(b) = p & agent[b].st = A_HOLD then
          cover "write returned while the port holds another lock" agent[b].qp != q;
        endif;
      end;
      port[p].wr[port[p].wrCount].qp := q;
      port[p].wr[port[p].wrCount].masked := masked[p];
      port[p].wrCount := port[p].wrCount + 1;
      if masked[p] then
        f := fieldOf(p);
        hit := lineOf(q);
        assert hit < NUM_LINES & line[hit].lock = p "write returns to a line it does not lock";
        line[hit].fresh[f] := false;
        sram[q][f] := false;
        if wb.valid & wb.qp = q then
          wb.fresh[f] := false;
        endif;
      endif;
      clearAgent(a);
    endif;
  end;

  -- new requests enter the request holds, behind every request held before
  for d: PortId do
    wasHeld[d] := requester(d) != NO_AGENT;
  end;
  for r: PortId do
    if req[r] != 0 then
      a := newAgent[r];
      agent[a].st := A_REQ;
      for d: PortId do
        older[d][r] := wasHeld[d];
        older[r][d] := false;
      end;
      if req[r] = 3 then
        agent[a].qp := 0;
        agent[a].rmw := false;
      else
        agent[a].qp := r + req[r] - 1;
        agent[a].rmw := true;
      endif;
      for w: PortId do
        if ret[w] != NO_AGENT & w != r & port[w].wr[port[w].wrCount - 1].qp = agent[a].qp then
          cover "write-back and a request of its QP taken together" true;
        endif;
      end;
      if watch & r = 1 then
        watched := a;
        watchWait := 0;
      endif;
    endif;
  end;

  -- arbiter: held and new writes first, round robin, then a request whose
  -- QP is not locked and whose port has a free lock entry
  for p: PortId do
    if requester(p) != NO_AGENT & port[p].wrCount != 0 then
      cover "request waits behind its own held write-back" true;
    endif;
  end;
  if stall & !tagStage.valid then
    cover "arbiter taken by another port" exists p: PortId do port[p].wrCount != 0 end;
  endif;
  stalled := stall & !tagStage.valid;
  if !tagStage.valid & !stall then
    picked := false;
    for k := 0 to NUM_PORTS - 1 do
      c := (wrr + k) % NUM_PORTS;
      if !picked & port[c].wrCount != 0 then
        picked := true;
        tagStage.valid := true;
        tagStage.write := true;
        undefine tagStage.agent;
        tagStage.port := c;
        tagStage.qp := port[c].wr[0].qp;
        tagStage.masked := port[c].wr[0].masked;
        undefine tagStage.line;
        undefine tagStage.fresh;
        popWrite(c);
        wrr := (c + 1) % NUM_PORTS;
      endif;
    end;
    for k := 0 to NUM_PORTS - 1 do
      c := (rr + k) % NUM_PORTS;
      a := requester(c);
      if !picked & a != NO_AGENT then
        q := agent[a].qp;
        overtakes := false;
        for d: PortId do
          if AGE_ORDER & requester(d) != NO_AGENT & older[d][c] & agent[requester(d)].qp = q then
            overtakes := true;
          endif;
        end;
        blocked := lockedBy(q, c) | overtakes | !roomFor(q)
                   | (agent[a].rmw & entriesInUse(c) >= locksOf(c));
        if holdsLock(c, q) then
          cover "request waits on its own port's lock" true;
        endif;
        if !blocked then
          picked := true;
          tagStage.valid := true;
          tagStage.write := false;
          tagStage.agent := a;
          tagStage.port := c;
          tagStage.qp := q;
          undefine tagStage.masked;
          undefine tagStage.line;
          undefine tagStage.fresh;
          agent[a].st := A_PIPE;
          for d: PortId do
            older[c][d] := false;
            older[d][c] := false;
          end;
          rr := (c + 1) % NUM_PORTS;
        endif;
      endif;
    end;
  endif;

  -- Port 0's two agents are alike, so a lone op is always kept as agent 0.
  -- This halves the states and changes no check.
  if agent[0].st = A_IDLE & agent[1].st != A_IDLE then
    agent[0] := agent[1];
    if watched = 1 then
      watched := 0;
    endif;
    clearAgent(1);
    if tagStage.valid & !tagStage.write & tagStage.agent = 1 then
      tagStage.agent := 0;
    endif;
    if dataStage.valid & !dataStage.write & dataStage.agent = 1 then
      dataStage.agent := 0;
    endif;
  endif;
end;
end;

invariant "one line per QP"
  forall l: LineId do forall m: LineId do
    (l != m & line[l].valid & line[m].valid) -> line[l].qp != line[m].qp
  end end;

invariant "at most one lock entry per QP"
  forall q: Qp do
    (entriesFor(0, q) + entriesFor(1, q)) <= 1
  end;

invariant "a port holds at most its lock entries"
  forall p: PortId do entriesInUse(p) <= locksOf(p) end;

invariant "a lock holder owns its cached line"
  forall a: AgentId do
    agent[a].st = A_HOLD ->
      exists l: LineId do line[l].valid & line[l].qp = agent[a].qp & line[l].lock = portOf(a) end
  end
  & forall p: PortId do forall i: WrIndex do
    i < port[p].wrCount ->
      exists l: LineId do line[l].valid & line[l].qp = port[p].wr[i].qp & line[l].lock = p end
  end end;

invariant "a locked line belongs to a holder"
  forall l: LineId do
    (line[l].valid & line[l].lock != NONE) ->
      (holdsLock(line[l].lock, line[l].qp)
       | (tagStage.valid & tagStage.write & tagStage.port = line[l].lock & tagStage.qp = line[l].qp))
  end;

-- the newest copy of every field is a returned write not yet merged, else
-- the cached line, else the fill in flight, else the write-back buffer,
-- else the SRAM
function newestFresh(q: Qp; f: Field): boolean;
begin
  for p: PortId do
    for i: WrIndex do
      if i < port[p].wrCount & port[p].wr[i].qp = q & port[p].wr[i].masked & fieldOf(p) = f then
        return true;
      endif;
    end;
  end;
  if tagStage.valid & tagStage.write & tagStage.qp = q & tagStage.masked & fieldOf(tagStage.port) = f then
    return true;
  endif;
  if dataStage.valid & dataStage.write & dataStage.qp = q & dataStage.masked & fieldOf(dataStage.port) = f then
    return true;
  endif;
  for l: LineId do
    if line[l].valid & line[l].qp = q then
      return line[l].fresh[f];
    endif;
  end;
  if fill.phase = F_DATA & fill.qp = q then
    return fill.fresh[f];
  endif;
  if wb.valid & wb.qp = q then
    return wb.fresh[f];
  endif;
  return sram[q][f];
end;

invariant "no write is lost"
  forall q: Qp do forall f: Field do newestFresh(q, f) end end;

cover "plain read waits in its hold on a QP that the other port has locked"
  agent[2].st = A_REQ & !agent[2].rmw & holdsLock(SCHED, agent[2].qp);

cover "port 0 holds two locks"
  entriesInUse(SCHED) = SCHED_LOCKS;
