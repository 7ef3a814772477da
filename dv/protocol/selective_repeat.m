-- Selective repeat, receive-slot credits and path failover of one QP

const
  PSN_MOD: 8;
  PSN_HALF: 4;
  PSN_START: 6;
  WINDOW: 2;
  NUM_PKTS: 4;
  NUM_MSGS: 3;
  NUM_IMM: 2;
  NUM_PATHS: 2;
  RETRY_LIMIT: 1;
  MAX_POSTED: 2;
  INIT_POSTED: 1;
  CHAN_DEPTH: 2;
  LOSS_BUDGET: 2;
  -- One duplicate (1) passes too, but runs past five minutes
  DUP_BUDGET: 0;
  EARLY_RTO_BUDGET: 1;

  -- Rule proposed by the model. An expiry that finds no PSN to resend sends
  -- a probe, so the lost ACK of a fully received window is asked for again
  -- on the same path. Set to false to reproduce the finding.
  EMPTY_EXPIRY_PROBE: true;

  -- Rule proposed by the model. A credit-blocked expiry counts a retry only
  -- when the probe of the previous expiry is still unanswered, so the first
  -- probe is not charged for the idle time before it. Set to false to
  -- reproduce the finding.
  PROBE_RETRY_WHEN_UNANSWERED: true;

  -- The first expiry after an accepted ACK leaves out the PSNs below the
  -- retransmit mark, which selective recovery has already resent, and probes
  -- when nothing is left. Later expiries resend the oldest unknown PSN
  -- whatever the mark. Set to false for the rule before it.
  FIRST_EXPIRY_FROM_MARK: true;

type
  Psn: 0..PSN_MOD-1;
  Seq: 0..NUM_PKTS-1;
  SeqCount: 0..NUM_PKTS;
  MsgId: 0..NUM_MSGS-1;
  MsgCount: 0..NUM_MSGS;
  ImmCount: 0..NUM_IMM;
  PathId: 0..NUM_PATHS-1;
  Posted: 0..MAX_POSTED;
  Depth: 0..CHAN_DEPTH;
  Slot: 0..CHAN_DEPTH-1;
  PlaceCount: 0..NUM_PKTS;
  PlaceSlot: 0..NUM_PKTS-1;

  DataKind: enum { DATA, PROBE };

  DataPkt: record
    kind: DataKind;
    psn: Psn;
  end;

  AckPkt: record
    ack: Psn;
    epsn: Psn;
    sack: array [1..WINDOW-1] of boolean;
    limit: Posted;
  end;

  DataChan: record
    count: Depth;
    slot: array [Slot] of DataPkt;
  end;

  AckChan: record
    count: Depth;
    slot: array [Slot] of AckPkt;
  end;

  PlaceEntry: record
    seq: Seq;
    ackTo: SeqCount;
  end;

  SenderState: enum { S_RTS, S_ERROR };

var
  -- fabric
  alive: array [PathId] of boolean;
  toResp: array [PathId] of DataChan;
  toSend: array [PathId] of AckChan;
  lossLeft: 0..LOSS_BUDGET;
  dupLeft: 0..DUP_BUDGET;
  earlyLeft: 0..EARLY_RTO_BUDGET;

  -- sender
  sState: SenderState;
  sPath: PathId;
  una: SeqCount;
  nxt: SeqCount;
  known: array [Seq] of boolean;
  queued: array [Seq] of boolean;
  probeDue: boolean;
  probeOut: boolean;
  catchUp: boolean;
  retxMark: SeqCount;
  retry: 0..RETRY_LIMIT;
  failedPaths: 0..NUM_PATHS;
  limit: Posted;
  started: ImmCount;
  txDone: MsgCount;

  -- responder
  ePsn: SeqCount;
  ackPsn: SeqCount;
  rcv: array [Seq] of boolean;
  placeCount: PlaceCount;
  place: array [PlaceSlot] of PlaceEntry;
  posted: Posted;
  consumed: ImmCount;
  ackPath: PathId;
  ackDue: boolean;
  rxDone: ImmCount;

  -- ghost: payload that has its B response
  written: array [Seq] of boolean;

-- message layout: M0 write-with-immediate of PSN 0 and 1, M1 write of PSN 2,
-- M2 write-with-immediate of PSN 3

function msgOf(s: Seq): MsgId;
begin
  if s <= 1 then return 0; endif;
  if s = 2 then return 1; endif;
  return 2;
end;

function firstOf(m: MsgId): Seq;
begin
  if m = 0 then return 0; endif;
  if m = 1 then return 2; endif;
  return 3;
end;

function lastOf(m: MsgId): Seq;
begin
  if m = 0 then return 1; endif;
  if m = 1 then return 2; endif;
  return 3;
end;

function isImm(m: MsgId): boolean;
begin
  return m != 1;
end;

function immIndex(m: MsgId): ImmCount;
begin
  if m = 0 then return 0; endif;
  return 1;
end;

function completesImm(s: Seq): boolean;
begin
  return s = lastOf(msgOf(s)) & isImm(msgOf(s));
end;

function wire(s: SeqCount): Psn;
begin
  return (PSN_START + s) % PSN_MOD;
end;

-- distance from b forward to a, modulo the PSN space
function dist(a: Psn; b: Psn): Psn;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

function canSend(p: PathId): boolean;
begin
  return !alive[p] | toResp[p].count < CHAN_DEPTH;
end;

function anyQueued(): boolean;
begin
  for s: Seq do
    if queued[s] then return true; endif;
  end;
  return false;
end;

function needsCredit(s: SeqCount): boolean;
begin
  return s < NUM_PKTS & s = firstOf(msgOf(s)) & isImm(msgOf(s));
end;

function canStartNew(): boolean;
begin
  return nxt < NUM_PKTS & nxt < una + WINDOW & (!needsCredit(nxt) | started < limit);
end;

function creditBlocked(): boolean;
begin
  return una = nxt & nxt < NUM_PKTS & needsCredit(nxt) & started >= limit;
end;

-- every earlier transmission has been delivered or lost and nothing is
-- left to send, so a timer longer than the round trip has expired
function quiet(): boolean;
begin
  for p: PathId do
    if toResp[p].count > 0 | toSend[p].count > 0 then return false; endif;
  end;
  return placeCount = 0 & !ackDue & !anyQueued() & !probeDue & !canStartNew();
end;

-- channels

procedure pushData(p: PathId; k: DataKind; psn: SeqCount);
begin
  if alive[p] then
    assert toResp[p].count < CHAN_DEPTH "data channel overflow";
    toResp[p].slot[toResp[p].count].kind := k;
    if k = DATA then
      toResp[p].slot[toResp[p].count].psn := wire(psn);
    else
      undefine toResp[p].slot[toResp[p].count].psn;
    endif;
    toResp[p].count := toResp[p].count + 1;
  endif;
end;

procedure popData(p: PathId);
begin
  for i: Slot do
    if i + 1 < toResp[p].count then
      toResp[p].slot[i] := toResp[p].slot[i + 1];
    endif;
  end;
  toResp[p].count := toResp[p].count - 1;
  undefine toResp[p].slot[toResp[p].count];
end;

procedure popAck(p: PathId);
begin
  for i: Slot do
    if i + 1 < toSend[p].count then
      toSend[p].slot[i] := toSend[p].slot[i + 1];
    endif;
  end;
  toSend[p].count := toSend[p].count - 1;
  undefine toSend[p].slot[toSend[p].count];
end;

-- sender

procedure completeThrough(newUna: SeqCount);
var m: MsgId;
begin
  for s: Seq do
    if s >= una & s < newUna then
      if s = lastOf(msgOf(s)) then
        m := msgOf(s);
        assert txDone = m "send completion out of order or repeated";
        for t: Seq do
          if msgOf(t) = m then
            assert written[t] "send completion before the responder wrote the data";
          endif;
        end;
        txDone := txDone + 1;
      endif;
      known[s] := false;
      queued[s] := false;
    endif;
  end;
  una := newUna;
end;

procedure enterError();
begin
  sState := S_ERROR;
  for s: Seq do
    known[s] := false;
    queued[s] := false;
  end;
  probeDue := false;
  probeOut := false;
  catchUp := false;
  retry := 0;
  retxMark := una;
end;

procedure queueUnknown();
begin
  for s: Seq do
    if s >= una & s < nxt & !known[s] then
      queued[s] := true;
    endif;
  end;
end;

-- the first expiry, from the mark: what selective recovery has not resent
procedure queueUnknownFromMark();
begin
  for s: Seq do
    if s >= una & s < nxt & s >= retxMark & !known[s] then
      queued[s] := true;
    endif;
  end;
end;

-- after an unanswered expiry only the oldest PSN not known to be received
procedure queueOldest();
var done: boolean;
begin
  done := false;
  for s: Seq do
    if !done & s >= una & s < nxt & !known[s] then
      queued[s] := true;
      done := true;
    endif;
  end;
end;

procedure expire();
begin
  if retry = RETRY_LIMIT then
    -- migrate with PSN continuity: the acknowledged PSN alone, and the rest
    -- of the window at the first ACK on the new path
    retry := 0;
    failedPaths := failedPaths + 1;
    for s: Seq do
      queued[s] := false;
    end;
    if failedPaths = NUM_PATHS then
      enterError();
    else
      sPath := (sPath + 1) % NUM_PATHS;
      if una < nxt then
        queued[una] := true;
      endif;
      catchUp := una + 1 < nxt;
      retxMark := nxt;
      probeOut := false;
      if una = nxt then
        probeDue := true;
      endif;
    endif;
  elsif una = nxt & PROBE_RETRY_WHEN_UNANSWERED & !probeOut then
    probeDue := true;
  else
    if retry = 0 & FIRST_EXPIRY_FROM_MARK then
      queueUnknownFromMark();
    elsif retry = 0 then
      queueUnknown();
    else
      queueOldest();
    endif;
    retry := retry + 1;
    retxMark := nxt;
    if una = nxt then
      probeDue := true;
    elsif EMPTY_EXPIRY_PROBE & !anyQueued() then
      probeDue := true;
    endif;
  endif;
end;

procedure senderAck(a: AckPkt);
var
  d: Psn;
  e: Psn;
  eAbs: SeqCount;
  high: SeqCount;
  sacked: boolean;
  p: SeqCount;
begin
  d := dist(a.ack, wire(una));
  if d >= PSN_HALF then
    -- older than an ACK already taken
    cover "stale ACK dropped" true;
    return;
  endif;
  assert d <= nxt - una "ACK covers a PSN never sent";
  e := dist(a.epsn, wire(una));
  assert e >= d & e <= nxt - una "ACK with ePSN outside the sent window";
  eAbs := una + e;

  completeThrough(una + d);

  for s: Seq do
    if s >= una & s < eAbs then
      known[s] := true;
    endif;
  end;
  sacked := false;
  high := eAbs;
  for i := 1 to WINDOW - 1 do
    if a.sack[i] then
      p := eAbs + i;
      assert p < nxt "SACK of a PSN never sent";
      known[p] := true;
      sacked := true;
      high := p;
    endif;
  end;

  -- selective recovery, once per PSN above the retransmit mark
  if sacked then
    for s: Seq do
      if s >= eAbs & s < high & s >= retxMark & !known[s] then
        cover "SACK recovery resends a PSN" true;
        queued[s] := true;
      endif;
    end;
    if high > retxMark then
      retxMark := high;
    endif;
  endif;
  if retxMark < una then
    retxMark := una;
  endif;

  -- first ACK after a migration: go back over the window from its ePSN
  if catchUp then
    catchUp := false;
    for s: Seq do
      if s >= eAbs & s < nxt then
        cover "catch-up resends a PSN" true;
        queued[s] := true;
      endif;
    end;
    retxMark := nxt;
  endif;

  if a.limit > limit then
    limit := a.limit;
  endif;
  cover "probe answered" probeOut;
  retry := 0;
  failedPaths := 0;
  probeDue := false;
  probeOut := false;
end;

-- responder

procedure responderData(p: PathId; pkt: DataPkt);
var
  d: Psn;
  s: SeqCount;
begin
  ackPath := p;
  ackDue := true;
  if pkt.kind = PROBE then
    return;
  endif;

  d := dist(pkt.psn, wire(ePsn));
  if d >= PSN_HALF then
    -- duplicate behind ePSN
    cover "duplicate behind ePSN" true;
    return;
  endif;
  if d >= WINDOW then
    error "PSN beyond the responder window";
  endif;
  s := ePsn + d;
  assert s < NUM_PKTS "PSN past the last one sent";
  if d > 0 & rcv[s] then
    -- duplicate in the bitmap
    return;
  endif;

  cover "held immediate released by a resend on the second path"
    d = 0 & p != 0 & s + 1 < NUM_PKTS & rcv[s + 1] & completesImm(s + 1);
  if completesImm(s) then
    assert consumed < posted "write-with-immediate without a posted slot";
    consumed := consumed + 1;
  endif;

  if d = 0 then
    ePsn := ePsn + 1;
    while ePsn < NUM_PKTS & rcv[ePsn] do
      rcv[ePsn] := false;
      ePsn := ePsn + 1;
    end;
  else
    rcv[s] := true;
  endif;

  assert placeCount < NUM_PKTS "placement queue overflow";
  place[placeCount].seq := s;
  place[placeCount].ackTo := ePsn;
  placeCount := placeCount + 1;
end;

startstate "idle QP"
begin
  for p: PathId do
    alive[p] := true;
    toResp[p].count := 0;
    toSend[p].count := 0;
    for i: Slot do
      undefine toResp[p].slot[i];
      undefine toSend[p].slot[i];
    end;
  end;
  lossLeft := LOSS_BUDGET;
  dupLeft := DUP_BUDGET;
  earlyLeft := EARLY_RTO_BUDGET;

  sState := S_RTS;
  sPath := 0;
  una := 0;
  nxt := 0;
  for s: Seq do
    known[s] := false;
    queued[s] := false;
    rcv[s] := false;
    written[s] := false;
  end;
  probeDue := false;
  probeOut := false;
  catchUp := false;
  retxMark := 0;
  retry := 0;
  failedPaths := 0;
  limit := 0;
  started := 0;
  txDone := 0;

  ePsn := 0;
  ackPsn := 0;
  placeCount := 0;
  for i: PlaceSlot do
    undefine place[i];
  end;
  posted := INIT_POSTED;
  consumed := 0;
  ackPath := 0;
  ackDue := false;
  rxDone := 0;
end;

-- sender transmit: retransmissions first, then a probe, then new data
rule "sender transmits"
  sState = S_RTS & canSend(sPath) & (anyQueued() | probeDue | canStartNew())
==>
var
  found: boolean;
begin
  found := false;
  for s: Seq do
    if !found & queued[s] then
      found := true;
      cover "resend across the PSN wrap" wire(s) < wire(una);
      queued[s] := false;
      pushData(sPath, DATA, s);
    endif;
  end;
  if !found then
    if probeDue then
      probeDue := false;
      probeOut := true;
      pushData(sPath, PROBE, 0);
    else
      if needsCredit(nxt) then
        started := started + 1;
      endif;
      pushData(sPath, DATA, nxt);
      nxt := nxt + 1;
    endif;
  endif;
end;

rule "RTO expires"
  sState = S_RTS & (una < nxt | creditBlocked()) & quiet()
==>
begin
  expire();
end;

rule "RTO expires early"
  sState = S_RTS & (una < nxt | creditBlocked()) & !quiet() & earlyLeft > 0
  & !anyQueued() & !probeDue
==>
begin
  earlyLeft := earlyLeft - 1;
  expire();
end;

rule "placement write gets its B response"
  placeCount > 0
==>
var
  entry: PlaceEntry;
begin
  entry := place[0];
  written[entry.seq] := true;
  if entry.ackTo > ackPsn then
    for s: Seq do
      if s >= ackPsn & s < entry.ackTo then
        assert written[s] "ackPSN passes a PSN without its B response";
        if completesImm(s) then
          assert rxDone = immIndex(msgOf(s)) "receive completion out of order or repeated";
          for t: Seq do
            if msgOf(t) = msgOf(s) then
              assert written[t] "receive completion before its data is written";
            endif;
          end;
          rxDone := rxDone + 1;
        endif;
      endif;
    end;
    ackPsn := entry.ackTo;
    ackDue := true;
  endif;
  for i: PlaceSlot do
    if i + 1 < placeCount then
      place[i] := place[i + 1];
    endif;
  end;
  placeCount := placeCount - 1;
  undefine place[placeCount];
end;

rule "responder sends ACK"
  ackDue & (!alive[ackPath] | toSend[ackPath].count < CHAN_DEPTH)
==>
var
  a: AckPkt;
begin
  a.ack := wire(ackPsn);
  a.epsn := wire(ePsn);
  for i := 1 to WINDOW - 1 do
    a.sack[i] := ePsn + i < NUM_PKTS & rcv[ePsn + i];
  end;
  a.limit := posted;
  if alive[ackPath] then
    toSend[ackPath].slot[toSend[ackPath].count] := a;
    toSend[ackPath].count := toSend[ackPath].count + 1;
  endif;
  ackDue := false;
end;

rule "firmware posts a receive slot"
  posted < MAX_POSTED
==>
begin
  posted := posted + 1;
  ackDue := true;
end;

ruleset p: PathId do

  rule "data packet arrives"
    toResp[p].count > 0
  ==>
  var
    pkt: DataPkt;
  begin
    pkt := toResp[p].slot[0];
    popData(p);
    responderData(p, pkt);
  end;

  rule "data packet lost"
    toResp[p].count > 0 & lossLeft > 0
  ==>
  begin
    lossLeft := lossLeft - 1;
    popData(p);
  end;

  rule "data packet duplicated"
    toResp[p].count > 0 & toResp[p].count < CHAN_DEPTH & dupLeft > 0
  ==>
  begin
    dupLeft := dupLeft - 1;
    toResp[p].slot[toResp[p].count] := toResp[p].slot[0];
    toResp[p].count := toResp[p].count + 1;
  end;

  rule "ACK arrives"
    toSend[p].count > 0
  ==>
  var
    a: AckPkt;
  begin
    a := toSend[p].slot[0];
    popAck(p);
    if sState = S_RTS then
      senderAck(a);
    endif;
  end;

  rule "ACK lost"
    toSend[p].count > 0 & lossLeft > 0
  ==>
  begin
    lossLeft := lossLeft - 1;
    popAck(p);
  end;

  rule "ACK duplicated"
    toSend[p].count > 0 & toSend[p].count < CHAN_DEPTH & dupLeft > 0
  ==>
  begin
    dupLeft := dupLeft - 1;
    toSend[p].slot[toSend[p].count] := toSend[p].slot[0];
    toSend[p].count := toSend[p].count + 1;
  end;

  rule "path dies"
    alive[p]
  ==>
  begin
    alive[p] := false;
    toResp[p].count := 0;
    toSend[p].count := 0;
    for i: Slot do
      undefine toResp[p].slot[i];
      undefine toSend[p].slot[i];
    end;
  end;

end;

-- a finished or failed QP has nothing left to do, which is not a deadlock
rule "QP finished or failed"
  una = NUM_PKTS | sState = S_ERROR
==>
begin
end;

invariant "receive slots never exceeded"
  consumed <= posted & started <= posted & limit <= posted;

invariant "send completion implies written"
  forall s: Seq do s < una -> written[s] end;

invariant "ackPSN only covers written PSNs"
  forall s: Seq do s < ackPsn -> written[s] end & ackPsn <= ePsn;

invariant "sender never ahead of the responder"
  una <= ackPsn & ePsn <= nxt;

invariant "completion counts follow the PSNs"
  (una = NUM_PKTS -> txDone = NUM_MSGS) & (ackPsn = NUM_PKTS -> rxDone = NUM_IMM);

-- a live path is given up only after retry_limit + 1 losses or an early expiry
invariant "ERROR only when every path is dead"
  sState = S_ERROR ->
    (forall p: PathId do !alive[p] end)
    | LOSS_BUDGET - lossLeft > RETRY_LIMIT
    | earlyLeft < EARLY_RTO_BUDGET;

cover "QP finishes on the second path" una = NUM_PKTS & sPath = 1 & !alive[0];
cover "QP fails" sState = S_ERROR;

liveness "every QP finishes or fails"
  una = NUM_PKTS | sState = S_ERROR;
