-- Context cache pipeline, one rule firing per clock cycle

const
  NUM_QPS: 3;
  NUM_LINES: 2;
  NUM_CLIENTS: 3;
  TIMER: 2;
  NUM_FIELDS: 3;
  LOCK_MAX: 2;
  SERVE_BOUND: 16;
  NONE: NUM_CLIENTS;

  -- bypasses stated by the plan, kept switchable to show that each is needed
  FORWARD_WRITE: true;
  FILL_READS_BUFFER: true;

type
  Qp: 0..NUM_QPS-1;
  LineId: 0..NUM_LINES-1;
  ClientId: 0..NUM_CLIENTS-1;
  Owner: 0..NUM_CLIENTS;
  Field: 0..NUM_FIELDS-1;
  Fresh: array [Field] of boolean;

  ClientState: enum { C_IDLE, C_REQ, C_PIPE, C_HOLD };

  Client: record
    st: ClientState;
    qp: Qp;
    rmw: boolean;
    held: 0..LOCK_MAX-1;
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

  Stage: record
    valid: boolean;
    client: ClientId;
    line: LineId;
    fresh: Fresh;
  end;

var
  client: array [ClientId] of Client;
  line: array [LineId] of Line;
  lru: LineId;
  wb: Buffer;
  fill: Fill;
  sram: array [Qp] of Fresh;
  tagStage: Stage;
  dataStage: Stage;
  rr: ClientId;

  -- ghost: one request, picked when it is raised, is timed to its data
  watched: Owner;
  watchWait: 0..SERVE_BOUND;

-- client 0 owns field 0, client 1 field 1, the timer field 2
function fieldOf(c: ClientId): Field;
begin
  return c;
end;

function lineOf(q: Qp): Owner;
begin
  for l: LineId do
    if line[l].valid & line[l].qp = q then
      return l;
    endif;
  end;
  return NUM_LINES;
end;

procedure clearClient(c: ClientId);
begin
  client[c].st := C_IDLE;
  undefine client[c].qp;
  undefine client[c].rmw;
  undefine client[c].held;
  if watched = c then
    watched := NONE;
    undefine watchWait;
  endif;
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
  undefine s.client;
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
  watched := NONE;
  undefine watchWait;
  for c: ClientId do
    clearClient(c);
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
end;

-- A port's input for the cycle. An idle port requests nothing (0) or an
-- access (1, 2). Port 0 asks for an RMW of QP 0 or 1, port 1 for an RMW of
-- QP 1 or 2, and the timer for a read or an RMW of QP 0, so every pair of
-- ports meets on one QP and three QPs share the two lines. A lock holder
-- keeps the lock (0), returns its write (1) or returns a write with an
-- empty byte mask (2), and must return in its last allowed cycle.
function inputOk(c: ClientId; a: 0..2): boolean;
begin
  switch client[c].st
  case C_IDLE:
    return true;
  case C_HOLD:
    return a != 0 | client[c].held < LOCK_MAX - 1;
  else
    return a = 0;
  endswitch;
end;

function raises(c: ClientId; a: 0..2): boolean;
begin
  return client[c].st = C_IDLE & a != 0;
end;

-- A drain choice of false keeps the write-back buffer waiting, as when
-- other misses hold the SRAM port. A watch choice names the port whose new
-- request is timed.
ruleset
  in0: 0..2;
  in1: 0..2;
  in2: 0..2;
  drain: boolean;
  watch: Owner
do
rule "clock"
  (wb.valid | !drain) & (watch = NONE | watched = NONE)
  & inputOk(0, in0) & inputOk(1, in1) & inputOk(2, in2)
  & (watch = NONE
     | (watched = NONE
        & ((watch = 0 & raises(0, in0)) | (watch = 1 & raises(1, in1))
           | (watch = 2 & raises(2, in2)))))
==>
var
  ret: array [ClientId] of boolean;
  masked: array [ClientId] of boolean;
  req: array [ClientId] of 0..2;
  bufferNeeded: boolean;
  preLine: array [LineId] of Line;
  preWb: Buffer;
  preFill: Fill;
  nextData: Stage;
  newLock: Owner;
  lockLine: LineId;
  c: ClientId;
  q: Qp;
  hit: Owner;
  victim: Owner;
  owner: Owner;
  f: Field;
  picked: boolean;
  released: boolean;
  portBusy: boolean;
begin
  for k: ClientId do
    ret[k] := false;
    masked[k] := false;
    req[k] := 0;
  end;
  if client[0].st = C_HOLD then ret[0] := in0 != 0; masked[0] := in0 = 1; else req[0] := in0; endif;
  if client[1].st = C_HOLD then ret[1] := in1 != 0; masked[1] := in1 = 1; else req[1] := in1; endif;
  if client[2].st = C_HOLD then ret[2] := in2 != 0; masked[2] := in2 = 1; else req[2] := in2; endif;
  preLine := line;
  preWb := wb;
  preFill := fill;
  clearStage(nextData);
  newLock := NONE;
  undefine lockLine;
  bufferNeeded := false;

  -- data stage returns the read data
  if dataStage.valid then
    c := dataStage.client;
    for g: Field do
      assert dataStage.fresh[g] "access returned stale data";
    end;
    if client[c].rmw then
      client[c].st := C_HOLD;
      client[c].held := 0;
      if watched = c then
        watched := NONE;
        undefine watchWait;
      endif;
    else
      clearClient(c);
    endif;
  endif;
  clearStage(dataStage);

  -- tag stage against the state at the start of the cycle
  if tagStage.valid then
    c := tagStage.client;
    q := client[c].qp;
    hit := lineOf(q);
    if hit < NUM_LINES then
      owner := preLine[hit].lock;
      released := owner = NONE;
      if !released then
        released := ret[owner];
      endif;
      if released then
        -- a write returned in this cycle releases the lock at once
        nextData.valid := true;
        nextData.client := c;
        nextData.line := hit;
        nextData.fresh := preLine[hit].fresh;
        if client[c].rmw then
          newLock := c;
          lockLine := hit;
        endif;
        lru := (hit + 1) % NUM_LINES;
        clearStage(tagStage);
      endif;
    elsif preFill.phase = F_IDLE then
      -- miss: pick an unlocked victim, invalid lines first, then LRU
      victim := NUM_LINES;
      for l: LineId do
        if victim = NUM_LINES & !preLine[l].valid then
          victim := l;
        endif;
      end;
      if victim = NUM_LINES & preLine[lru].lock = NONE then
        victim := lru;
      endif;
      if victim = NUM_LINES & preLine[(lru + 1) % NUM_LINES].lock = NONE then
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
      else
        cover "miss finds every line locked" true;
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
      cover "timer access meets its evicted context" tagStage.valid & tagStage.client = TIMER;
      fill.fresh := preWb.fresh;
    else
      fill.fresh := sram[preFill.qp];
    endif;
  endif;
  -- the drain may wait for a free port, but never behind a stalled miss
  if !portBusy & preWb.valid & (drain | bufferNeeded) then
    sram[preWb.qp] := preWb.fresh;
    clearBuffer();
  endif;

  -- returned writes, byte-masked to the owner's field
  for w: ClientId do
    if ret[w] then
      q := client[w].qp;
      f := fieldOf(w);
      hit := lineOf(q);
      assert hit < NUM_LINES & line[hit].lock = w "write returns to a line it does not lock";
      if masked[w] then
        sram[q][f] := false;
        if wb.valid & wb.qp = q then
          wb.fresh[f] := false;
        endif;
        if nextData.valid & client[nextData.client].qp = q then
          if FORWARD_WRITE then
            cover "write forwarded to a waiting access" true;
            nextData.fresh[f] := true;
          else
            nextData.fresh[f] := false;
          endif;
        endif;
        line[hit].fresh[f] := true;
        line[hit].dirty := true;
      endif;
      line[hit].lock := NONE;
      clearClient(w);
    endif;
  end;
  if newLock != NONE then
    line[lockLine].lock := newLock;
  endif;
  dataStage := nextData;

  -- lock holders that keep the lock
  for h: ClientId do
    if client[h].st = C_HOLD & !ret[h] then
      client[h].held := client[h].held + 1;
    endif;
  end;

  -- the watched request ages, and must be served within the bound
  if watched != NONE then
    assert watchWait < SERVE_BOUND "request not served within the bound";
    watchWait := watchWait + 1;
  endif;

  -- round-robin arbiter fills a free tag stage
  if !tagStage.valid then
    picked := false;
    for k := 0 to NUM_CLIENTS - 1 do
      c := (rr + k) % NUM_CLIENTS;
      if !picked & client[c].st = C_REQ then
        picked := true;
        tagStage.valid := true;
        tagStage.client := c;
        undefine tagStage.line;
        undefine tagStage.fresh;
        client[c].st := C_PIPE;
        rr := (c + 1) % NUM_CLIENTS;
      endif;
    end;
  endif;

  -- new requests join arbitration next cycle
  for r: ClientId do
    if client[r].st = C_IDLE & req[r] != 0 then
      client[r].st := C_REQ;
      if r = TIMER then
        client[r].qp := 0;
        client[r].rmw := req[r] = 2;
      else
        client[r].qp := r + req[r] - 1;
        client[r].rmw := true;
      endif;
    endif;
  end;
  if watch != NONE then
    watched := watch;
    watchWait := 0;
  endif;
end;
end;

invariant "one line per QP"
  forall l: LineId do forall m: LineId do
    (l != m & line[l].valid & line[m].valid) -> line[l].qp != line[m].qp
  end end;

invariant "at most one lock holder per QP"
  forall c: ClientId do forall d: ClientId do
    (c != d & client[c].st = C_HOLD & client[d].st = C_HOLD) -> client[c].qp != client[d].qp
  end end;

invariant "a lock holder owns its cached line"
  forall c: ClientId do
    client[c].st = C_HOLD ->
      exists l: LineId do line[l].valid & line[l].qp = client[c].qp & line[l].lock = c end
  end;

invariant "a locked line belongs to a holder"
  forall l: LineId do
    (line[l].valid & line[l].lock != NONE) ->
      (client[line[l].lock].st = C_HOLD | client[line[l].lock].st = C_PIPE)
      & client[line[l].lock].qp = line[l].qp
  end;

-- the newest copy of every field is the cached line, else the fill in
-- flight, else the write-back buffer, else the SRAM
function newestFresh(q: Qp; f: Field): boolean;
begin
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

cover "timer reads a QP that another port has locked"
  client[TIMER].st = C_PIPE & !client[TIMER].rmw
  & exists c: ClientId do c != TIMER & client[c].st = C_HOLD & client[c].qp = client[TIMER].qp end;
