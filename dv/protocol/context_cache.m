-- Context cache pipeline, one rule firing per clock cycle

const
  NUM_QPS: 3;
  NUM_LINES: 2;
  NUM_CLIENTS: 3;
  TIMER: 2;
  NUM_FIELDS: 3;
  LOCK_MAX: 2;
  SERVE_BOUND: 18;
  NONE: NUM_CLIENTS;

  -- bypasses stated by the plan, kept switchable to show that each is needed
  FORWARD_WRITE: true;
  FILL_READS_BUFFER: true;
  KEEP_WRITTEN_LINE: true;
  AGE_ORDER: true;

type
  Qp: 0..NUM_QPS-1;
  LineId: 0..NUM_LINES-1;
  ClientId: 0..NUM_CLIENTS-1;
  Owner: 0..NUM_CLIENTS;
  Field: 0..NUM_FIELDS-1;
  Fresh: array [Field] of boolean;

  -- C_REQ is a request in the port's request hold, C_PIPE one that left it,
  -- and C_HOLD a lock holder that has not returned its write. A returned write
  -- waits in the port's write hold (wrHeld) until the arbiter takes it.
  ClientState: enum { C_IDLE, C_REQ, C_PIPE, C_HOLD };

  Client: record
    st: ClientState;
    qp: Qp;
    rmw: boolean;
    held: 0..LOCK_MAX-1;
    wrHeld: boolean;
    wrQp: Qp;
    wrMasked: boolean;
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

  -- an access in the pipeline, a read of its client or a returned write
  Stage: record
    valid: boolean;
    write: boolean;
    client: ClientId;
    qp: Qp;
    masked: boolean;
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
  wrr: ClientId;
  -- older[d][c]: d's request was already held when c's was taken
  older: array [ClientId] of array [ClientId] of boolean;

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

procedure clearWrite(c: ClientId);
begin
  client[c].wrHeld := false;
  undefine client[c].wrQp;
  undefine client[c].wrMasked;
end;

-- the lock table: an RMW holds its QP from the cycle it leaves the request
-- hold until its write leaves the write hold
function holdsLock(c: ClientId; q: Qp): boolean;
begin
  return ((client[c].st = C_PIPE & client[c].rmw) | client[c].st = C_HOLD) & client[c].qp = q
         | client[c].wrHeld & client[c].wrQp = q;
end;

-- A request that would miss while every line is locked is not taken. The
-- RTL never meets that case, because it has 32 lines and at most 8 locks,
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

function locked(q: Qp): boolean;
begin
  for c: ClientId do
    if holdsLock(c, q) then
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
  undefine s.client;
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
  watched := NONE;
  undefine watchWait;
  for c: ClientId do
    clearClient(c);
    clearWrite(c);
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
  for d: ClientId do
    for e: ClientId do
      older[d][e] := false;
    end;
  end;
end;

-- A port's input for the cycle. An idle port requests nothing (0) or an
-- access (1, 2). Port 0 asks for an RMW of QP 0 or 1, port 1 for an RMW of
-- QP 1 or 2, and the timer for a read of QP 0, so port 0 meets each other
-- port on one QP and three QPs share the two lines. A lock holder
-- keeps the lock (0), returns its write (1) or returns a write with an
-- empty byte mask (2), and must return in its last allowed cycle. A port
-- whose write still waits in its hold may already raise its next request.
function inputOk(c: ClientId; a: 0..2): boolean;
begin
  switch client[c].st
  case C_IDLE:
    return c != TIMER | a != 2;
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

-- A watch choice names the port whose new request is timed.
ruleset
  in0: 0..2;
  in1: 0..2;
  in2: 0..2;
  watch: Owner
do
rule "clock"
  (watch = NONE | watched = NONE)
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
  preData: Stage;
  nextData: Stage;
  c: ClientId;
  q: Qp;
  hit: Owner;
  victim: Owner;
  f: Field;
  picked: boolean;
  portBusy: boolean;
  quiet: boolean;
  wasHeld: array [ClientId] of boolean;
  overtakes: boolean;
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
  preData := dataStage;
  clearStage(nextData);
  quiet := !tagStage.valid;
  for k: ClientId do
    if client[k].st = C_REQ | client[k].wrHeld | req[k] != 0 | ret[k] then
      quiet := false;
    endif;
  end;
  bufferNeeded := false;

  -- data stage returns the read data; a write merges at the end of the cycle
  if preData.valid & !preData.write then
    c := preData.client;
    for g: Field do
      assert preData.fresh[g] "access returned stale data";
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
      if client[c].rmw then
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
        for h: ClientId do
          if preLine[victim].valid & client[h].st = C_REQ & client[h].qp = preLine[victim].qp then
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
      cover "timer access meets its evicted context" tagStage.valid & tagStage.client = TIMER;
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
      f := fieldOf(preData.client);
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

  -- returned writes enter the write holds. A write makes every copy of its
  -- field stale until it merges, so an access that passes it reads stale data.
  for w: ClientId do
    if ret[w] then
      assert !client[w].wrHeld "write hold full at a return";
      q := client[w].qp;
      client[w].wrHeld := true;
      client[w].wrQp := q;
      client[w].wrMasked := masked[w];
      if masked[w] then
        f := fieldOf(w);
        hit := lineOf(q);
        assert hit < NUM_LINES & line[hit].lock = w "write returns to a line it does not lock";
        line[hit].fresh[f] := false;
        sram[q][f] := false;
        if wb.valid & wb.qp = q then
          wb.fresh[f] := false;
        endif;
      endif;
      clearClient(w);
    endif;
  end;

  -- new requests enter the request holds, behind every request held before
  for d: ClientId do
    wasHeld[d] := client[d].st = C_REQ;
  end;
  for r: ClientId do
    if client[r].st = C_IDLE & req[r] != 0 then
      client[r].st := C_REQ;
      for d: ClientId do
        older[d][r] := wasHeld[d];
        older[r][d] := false;
      end;
      if r = TIMER then
        client[r].qp := 0;
        client[r].rmw := false;
      else
        client[r].qp := r + req[r] - 1;
        client[r].rmw := true;
      endif;
      for w: ClientId do
        if ret[w] & w != r & client[w].wrQp = client[r].qp then
          cover "write-back and a request of its QP taken together" true;
        endif;
      end;
    endif;
  end;
  if watch != NONE then
    watched := watch;
    watchWait := 0;
  endif;

  -- arbiter: held and new writes first, round robin, then a request whose
  -- QP is not locked
  for h: ClientId do
    if client[h].st = C_REQ & client[h].wrHeld then
      cover "request waits behind its own held write-back" true;
    endif;
  end;
  if !tagStage.valid then
    picked := false;
    for k := 0 to NUM_CLIENTS - 1 do
      c := (wrr + k) % NUM_CLIENTS;
      if !picked & client[c].wrHeld then
        picked := true;
        tagStage.valid := true;
        tagStage.write := true;
        tagStage.client := c;
        tagStage.qp := client[c].wrQp;
        tagStage.masked := client[c].wrMasked;
        undefine tagStage.line;
        undefine tagStage.fresh;
        clearWrite(c);
        wrr := (c + 1) % NUM_CLIENTS;
      endif;
    end;
    for k := 0 to NUM_CLIENTS - 1 do
      c := (rr + k) % NUM_CLIENTS;
      overtakes := false;
      for d: ClientId do
        if AGE_ORDER & client[d].st = C_REQ & older[d][c] & client[d].qp = client[c].qp then
          overtakes := true;
        endif;
      end;
      if !picked & client[c].st = C_REQ & !locked(client[c].qp) & !overtakes & roomFor(client[c].qp) then
        picked := true;
        tagStage.valid := true;
        tagStage.write := false;
        tagStage.client := c;
        tagStage.qp := client[c].qp;
        undefine tagStage.masked;
        undefine tagStage.line;
        undefine tagStage.fresh;
        client[c].st := C_PIPE;
        for d: ClientId do
          older[c][d] := false;
          older[d][c] := false;
        end;
        rr := (c + 1) % NUM_CLIENTS;
      endif;
    end;
  endif;
end;
end;

invariant "one line per QP"
  forall l: LineId do forall m: LineId do
    (l != m & line[l].valid & line[m].valid) -> line[l].qp != line[m].qp
  end end;

invariant "at most one lock holder per QP"
  forall c: ClientId do forall d: ClientId do forall q: Qp do
    (c != d & holdsLock(c, q)) -> !holdsLock(d, q)
  end end end;

invariant "a port holds at most one lock"
  forall c: ClientId do forall q: Qp do forall r: Qp do
    (q != r & holdsLock(c, q)) -> !holdsLock(c, r)
  end end end;

invariant "a lock holder owns its cached line"
  forall c: ClientId do
    (client[c].st = C_HOLD ->
      exists l: LineId do line[l].valid & line[l].qp = client[c].qp & line[l].lock = c end)
    & (client[c].wrHeld ->
      exists l: LineId do line[l].valid & line[l].qp = client[c].wrQp & line[l].lock = c end)
  end;

invariant "a locked line belongs to a holder"
  forall l: LineId do
    (line[l].valid & line[l].lock != NONE) ->
      (holdsLock(line[l].lock, line[l].qp)
       | (tagStage.valid & tagStage.write & tagStage.client = line[l].lock & tagStage.qp = line[l].qp))
  end;

-- the newest copy of every field is a returned write not yet merged, else
-- the cached line, else the fill in flight, else the write-back buffer,
-- else the SRAM
function newestFresh(q: Qp; f: Field): boolean;
begin
  for c: ClientId do
    if client[c].wrHeld & client[c].wrQp = q & client[c].wrMasked & fieldOf(c) = f then
      return true;
    endif;
  end;
  if tagStage.valid & tagStage.write & tagStage.qp = q & tagStage.masked & fieldOf(tagStage.client) = f then
    return true;
  endif;
  if dataStage.valid & dataStage.write & dataStage.qp = q & dataStage.masked & fieldOf(dataStage.client) = f then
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

cover "timer read waits in its hold on a QP that another port has locked"
  client[TIMER].st = C_REQ & !client[TIMER].rmw
  & exists c: ClientId do c != TIMER & holdsLock(c, client[TIMER].qp) end;
