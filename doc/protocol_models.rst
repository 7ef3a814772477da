Protocol models
===============

Two Murphi models check the rules that the retransmit path and the context
cache must follow before their RTL is trusted. ``selective_repeat.m`` holds
the messages between the sender and the responder of one QP, and
``context_cache.m`` holds the context cache pipeline cycle by cycle. Both
live in ``dv/protocol`` and run with ``make model``, which calls
``dv/protocol/run_models.sh``.

The script generates C with rumur, compiles it with ``gcc -O2 -mcx16``,
runs each verifier under a five-minute limit and prints one line per model.
It fails on any violated invariant or assertion, an unreached cover point, a
state with no enabled rule, a time-out or a log without a verdict. Build
output goes to the directory given as the first argument (default
``build/model``). The message model has an idle rule that is enabled only
in its legal end states, so a stuck state anywhere else is reported as a
deadlock. The cache model's clock rule is always enabled, so there a
deadlock shows up as a request that is not served within its bound.

Results
-------

Measured with ``dv/protocol/run_models.sh`` (8 verifier threads on a
shared, loaded machine, about 2.5 min for both models with compilation). State
counts are exact and repeat from run to run. Times vary with load, so the
CPU time of a single-thread verifier is also given.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Wall time
     - CPU time, one thread
     - Result
   * - ``selective_repeat``
     - 522,063
     - 2,265,820
     - 15 s
     - not measured
     - pass
   * - ``context_cache``
     - 623,071
     - 1,721,229
     - 101 s
     - not measured
     - pass

The cache row is from a ``make model`` run of the cache model with the
scheduler's two locks, on a machine with a load average near 50, in which
the message model gave the states and rules of its row in 15 s. The message row is from an
earlier run on a machine with a load average near 30, with the recovery
rules of one packet after an unanswered expiry, the catch-up after a
migration and the first expiry starting at the retransmit mark. The duplicated-packet run below is from before that last
rule. With the fabric allowed
one duplicated packet (``DUP_BUDGET`` 1) the model found no violation and
reached every cover point in 2,274,657 states, but took 418 s, most of it
in the liveness proof, which is past the five-minute limit. ``make model``
therefore runs it without duplication (``DUP_BUDGET`` 0), which leaves
duplicated data packets and ACKs to the ``ref_duplicates`` test. Its
single-thread CPU time was not measured, nor was the cache model's.

The checks were also run on copies of the models with one rule removed,
and each copy failed: an ACK that reports ePSN as its cumulative PSN, a
sender that ignores its credit limit and B responses taken out of order in
the message model, and in the cache model with the holds a fill that
ignores the write-back buffer (a lost write), a cache without write
forwarding (stale data), a victim that may be the line a write is merging
into (the write finds its line gone), requests of one QP out of the order
taken (a request not served within the bound), an arbiter that ignores the
lock (two holders of one QP) and a serve bound one cycle shorter. Those
cache copies were run on the model before the scheduler's second lock. On
the present model a copy in which a port's own lock does not hold back its
request (``OWN_LOCK_BLOCKS``) fails with two lock entries for one QP, and a
serve bound one cycle shorter fails. Each finding below also returns when
its rule is switched off in the model.

Selective repeat model
----------------------

The model has one QP with a sender, a responder and two paths. Each path
has a data channel and an ACK channel, each a FIFO of depth 2, so packets
reorder across paths but not within one. The fabric may lose any two
packets or ACKs, duplicate one (the copy joins the tail of its channel),
and kill either path or both. A dead path drops everything on it in both
directions and everything later sent on it.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - PSN width, first PSN
     - 3 bits, PSN 6 (the sequence wraps after two packets)
     - 24 bits
   * - Window and bitmap
     - 2 PSNs, 1 bitmap bit
     - 256 PSNs, 256 bits
   * - Messages
     - write-with-immediate of 2 packets, write of 1, write-with-immediate of 1
     - any
   * - Receive slots
     - 1 posted at start, 1 more posted at any time, sender limit 0 at start
     - any
   * - retry_limit
     - 1 (the second expiry migrates)
     - per QP (3 in the failover target)
   * - Timer expiries
     - when the QP is quiet, plus one early expiry at any time
     - RTO after the last advancing ACK

An expiry is quiet when both channels of every path are empty, placement
has no write outstanding, the responder has nothing left to acknowledge and
the sender has nothing left to send. This stands for an RTO longer than the
round trip. The single early expiry covers a timer that fires while
packets and ACKs are still in flight.

The sender keeps the acknowledged PSN, next PSN, the PSNs known to be
received (below the last ePSN or set in a bitmap), a retransmit queue, the
retransmit mark, the retry and failed-path counts, the credit limit and its
count of started write-with-immediates. The responder keeps ePSN, the bitmap
above it, the placement queue whose B responses return in order, and
ackPSN, which a completion event raises when the B response of the packet
that carried it returns. A receive completion is written when ackPSN
passes the last PSN of a write-with-immediate. An ACK carries ackPSN, ePSN,
the bitmap and the posted total, and is sent on the QP's ACK path whenever
the responder has something new to report. We do not model the 8-packet or
2 us coalescing timer, only that an ACK eventually follows. Nor do we tell
an ACK caused by a packet from a timer ACK: a pending ACK goes on the path
of the latest CRC-good packet, which is the packet's own path when the ACK
is sent at once.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Send completions exactly once, in order, only after the responder wrote every packet of the WR
     - assertion at each completion, invariant on the acknowledged PSN
   * - Receive completions exactly once, in order, only after their data and every earlier PSN are written
     - assertion at each completion
   * - ackPSN never passes a PSN without its B response
     - invariant
   * - Receive slots never exceeded
     - invariant (slots used, started write-with-immediates and credit limit never above the posted total)
   * - Unexpected messages
     - error on a PSN beyond the responder window, a write-with-immediate without a slot, an ACK beyond next PSN, an ePSN outside the sent window, or a SACK bit for a PSN never sent
   * - ERROR only on path failure
     - invariant: the QP reaches ERROR only when every path is dead, or after retry_limit + 1 losses or an early expiry
   * - Progress
     - liveness: from every state a state is reachable in which every WR has completed or the QP is in ERROR, and no state lacks an enabled rule
   * - Corner cases reached
     - cover points: resend across the PSN wrap, SACK recovery, catch-up after a migration, a held immediate released by a resend on the second path, stale ACK dropped, duplicate behind ePSN, probe answered, QP finishing on the second path, QP failing

The model leaves out go-back-N mode, NAKs (sequence, RNR, remote access and
remote operation), the SLVERR and ERROR flush paths of the responder, ECN
and rate control, pause and the expiries held over it, pacing and
the DRR quantum, the earlier migrating visit and the age of a job (the model
has no time), urgent resends passing ordinary ones, a full range queue and
the visits that wait for it, bitmap and
held-immediate pool exhaustion, CQ space, WQE refetch and the in-flight table, more than
one QP and more than two paths, and every timing value. RNR cannot occur
while credits hold, so the model treats it as an error.

Context cache model
-------------------

One rule firing is one clock cycle. Two ports share a cache of 2 fully
associative lines over a backing SRAM of 3 QPs, so a miss on the third QP
evicts. Port 0 stands for the scheduler. It does RMWs of QP 0 or 1 and can
have two of them in flight, with two lock entries and a write hold of two.
Port 1 does RMWs of QP 1 or 2, or a plain read of QP 0 as a timer would, so
the ports meet on QP 1 with locks and on QP 0 with a read. Each QP has a
field for each port. A port returns each write in the cycle after its data
returns, port 0 with its own field in the byte mask and port 1 with its
field or an empty mask. In a stall cycle, which comes at most every other
cycle and only while a write of the model waits or is returned, the arbiter
serves a write-back of one of the six ports that the model leaves out, so a
write can wait in its hold behind another.

The pipeline is the RTL's, with S1 to S3 folded into a tag stage and a
data stage. Every port has a request hold and a write hold, and an offer
joins arbitration in the cycle it is made. The arbiter puts one access a
cycle into the tag stage: a held write if there is one, else a held request
whose QP is not locked, round robin over ports. A QP is locked from the
cycle an RMW leaves its request hold until its write leaves the write hold,
so a request for a locked QP waits in its hold, the port's own lock
included, and a port's next request may enter its hold while its own write
is still held. A locked request also waits while every lock entry of its
port is in use, counting the writes in its write hold. Writes of one port
leave in the order they were taken, and each names its QP. Requests for one
QP leave in the order they were taken. A write unlocks its
line in the tag stage and merges its field in the data stage. A read is
launched in the tag stage, so it returns the line as it was before that
cycle's merge, and a write that merges in the same cycle is forwarded into
it. A miss holds the tag stage until its fill is written to the line. Its
victim is an invalid line if there is one, otherwise the least recently
used line that is neither locked nor merged into by the write in the data
stage, and a dirty victim moves to the single-entry write-back buffer. The
single-port SRAM serves a fill read ahead of the buffer drain. The buffer
drains, as in the RTL, when no access is held, offered or in the tag stage,
and at once when a miss needs it.

Data values are not stored. Every copy of every field (line, buffer, fill
in flight, SRAM, data stage) carries a flag that says whether it holds the
newest write. A returned write clears the flag in every copy when it enters
its hold, and sets it in the line when it merges, so an access that passes
a held write reads a stale flag. This is exact for stale data and smaller
than a ghost copy of real values.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - No access sees stale data
     - assertion in the data stage that every field of the returned line is the newest
   * - No write is lost
     - invariant: the newest copy of every field is a returned write that has not merged, else the cached line, else the fill in flight, else the buffer, else the SRAM
   * - One lock entry per QP
     - invariants: at most one lock entry of any port for each QP, no port with more lock entries in use than it has, every op holding a lock and every held write owns a locked line of its QP, a locked line belongs to its holder or to the write in the tag stage
   * - Locked lines stay cached
     - assertions at eviction, at a returned write and at a write in the tag stage, which must find its line locked by its port, and at the merge, which must find the line it unlocked, and a write hold never full at a return
   * - Every request served within a bound
     - one request of port 1, picked when it is raised, is timed to its data. The data returns at most 21 cycles after the cycle in which the request is raised, and a bound one cycle shorter fails
   * - Corner cases reached
     - cover points: port 0 holding two locks, a request waiting on its own port's lock, a write taken behind another of its port, a write returned while the port holds another lock, the arbiter taken by another port while a write waits, write forwarded to a waiting access, fill from the write-back buffer, a plain read meeting its own evicted context, a plain read waiting in its hold on a QP that port 0 has locked, a write-back and a request of its QP taken together, a request waiting behind its own held write-back, a held request whose line is evicted

With 2 lines a miss could find every line locked, for example while port 0
holds both. The full cache never meets that case, because it has 32 lines
and at most 11 locks, and in the model a miss stalled in the tag stage
would hold back the write-backs that unlock the lines. The model's arbiter
therefore does not take a request that would miss while both lines are
locked.

The model leaves out the real number of lines, QPs and ports, field
values, LRU order among more than two lines, SRAM latency above one cycle,
hits under a miss, the separate S2 and S3 of the RTL, firmware context
access through the register port, and locks held longer than 1 cycle after
the data returns. Port 0 has two lock entries rather than four. Because it
returns every write one cycle after its data, its writes leave in lock
order, and a locked request never finds all its port's entries in use,
which needs a write held for two cycles. The unit test of the context store
covers both, the scheduler's write-backs out of lock order and a fifth
locked request. The model times only port 1's requests, and port 0 never
returns an empty mask. An earlier version with
the scheduler's two ops beside a locking port and a separate timer port ran
past the five-minute limit, so the timer's reads moved to port 1. The unit
test of the context store covers locked accesses of every port on shared
QPs, and the scheduler port with four locks.

Findings
--------

Finding 1: an expiry with nothing to resend sends nothing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Path 1 has died while idle. Both packets of the first write-with-immediate
(PSN 6 and 7) arrive on path 0, and an ACK with ePSN 0 and ackPSN 6 tells
the sender that both were received while their writes are still open. The
writes complete, and the ACK that raises ackPSN to 0 is lost. No other
packet is lost. The first expiry finds no PSN that is not known to be
received, so nothing is sent. The second expiry migrates to path 1 and
resends both PSNs into the dead path, and the next two expiries fail over
back and put the QP in ERROR. The partner has already completed the
message, so the two completion streams disagree. Without a dead path the
same lost ACK still costs retry_limit + 1 RTOs and a needless migration.

Proposed rule: an expiry that finds no PSN to resend sends a probe on the
QP's path. The responder answers it with an ACK on that path, which carries
the current ackPSN. The model holds the rule as ``EMPTY_EXPIRY_PROBE``, and
setting it to false shows the trace above.

Finding 2: the first credit probe is charged as a retry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sender that starts with a credit limit of 0, blocked on its first
write-with-immediate with nothing outstanding, counted a retry at the
expiry that sent its first probe, although nothing had been sent that
could go unanswered. When the first probe on path 0 (or its answer) was
lost, the second expiry migrated to path 1. Path 1 died, and two more
expiries put the QP in ERROR with path 0 alive after a single loss. A QP
blocked on credit therefore tolerated one loss fewer than a QP with data
outstanding.

Proposed rule: an expiry of a QP blocked on credit counts a retry only when
the probe of the previous expiry is still unanswered. After a migration the
probe on the new path is sent at once and counts from then on. The model
holds the rule as ``PROBE_RETRY_WHEN_UNANSWERED``.

Finding 3: a request for a locked QP can be passed over for ever
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port 1 waits in its hold for QP 1, which port 0 holds locked, while the
timer reads QP 0. Each time port 0's write leaves its hold, port 0 offers
its next RMW of QP 1 at once, and the round robin, which skips a request
whose QP is locked, reaches port 1 only in cycles in which QP 1 is locked
again or another access takes the slot. Port 1 is never served. An earlier
version of the model, in which the timer also did RMWs, found the same with
the timer relocking QP 0 against port 0. The cache arbiter without holds
had the same fault, because it skipped blocked offers in the same way, and
the earlier model did not show it because its lock check sat in the tag
stage.

Rule: requests for one QP leave their holds in the order they were taken,
and requests taken in the same cycle go by the round robin. The model holds
the rule as ``AGE_ORDER``. The unit test of the context store checks it at
every response, and fails on the RTL without it.

Rules fixed by the models
-------------------------

These rules were needed to make the models complete. The RTL and the
reference model follow them.

Sender
~~~~~~

- An ACK is classified by ackPSN minus the acknowledged PSN, modulo the PSN
  space. A difference in the upper half means an older ACK, which is
  dropped whole: it changes neither the credit limit, the retry count nor
  the SACK state. A difference above next PSN minus the acknowledged PSN,
  an ePSN outside that range, or a bitmap bit at or past next PSN is a
  protocol error.
- Every accepted ACK resets the retry count and the count of paths failed,
  and cancels a pending probe. The count of paths failed counts migrations
  since the last accepted ACK, and the QP goes to ERROR when it reaches the
  number of paths.
- The sender keeps the larger of its credit limit and the limit in an
  accepted ACK. The model also passes when the ACK's limit is taken as it
  is, because a lower limit only delays a start until the next ACK or
  probe.
- PSNs below the latest ePSN and PSNs set in a bitmap count as known to be
  received. The first RTO expiry after an accepted ACK queues every
  outstanding PSN that is not known to be received and not below the
  retransmit mark (``FIRST_EXPIRY_FROM_MARK``), because selective recovery
  has resent those, and a later one only the oldest such PSN, mark or not. A migration queues the acknowledged PSN alone and
  sets catch-up, and the first accepted ACK after it queues every
  outstanding PSN from the ACK's ePSN, known ones included.
- The retransmit mark is a PSN. SACK recovery resends lost PSNs at or above
  the mark and below the highest SACKed PSN, then raises the mark to the
  highest SACKed PSN. An expiry, a migration or a catch-up sets the mark to
  next PSN.
  Every accepted ACK raises the mark to at least the acknowledged PSN, which
  keeps its serial comparison inside the window. The mark is never lowered,
  and a recovery episode ends when the acknowledged PSN passes it. A PSN
  resent by SACK recovery and lost again is recovered by the next expiry.
- An expiry with nothing to resend sends a probe (finding 1). An expiry of a
  QP blocked on credit counts a retry only while the previous probe is
  unanswered (finding 2).

Responder
~~~~~~~~~

- A data PSN is classified by its distance above ePSN, modulo 2^24. Below
  the window (256) it is accepted, from 2^23 up it is a duplicate, and in
  between it is beyond the window and answered with a sequence NAK. With
  a correct sender the last case arises only from a packet that outlives
  2^23 - 256 PSNs of progress (about 0.3 s at line rate with 1,024-byte
  packets), which the fabric does not allow. The model shows it never
  arises otherwise.
- A probe carries no PSN that the responder checks. The responder answers
  it with an ACK on the probe's path, and the probe, like any CRC-good
  packet, becomes the QP's ACK path.
- The receive slot is taken when the last packet of a write-with-immediate
  is accepted, in order or not. The ACK's credit limit is the posted total.
- The completion event of a packet carries the ePSN reached after that
  packet, and is released with the packet's B response. Because B responses
  return in order, every PSN below the released ePSN is written by then.

Context cache
~~~~~~~~~~~~~

- A returned write waits in its port's write hold and leaves ahead of every
  request. It releases its lock when it leaves the hold, and an access
  waiting on that QP enters the tag stage in the next cycle, reads the line
  while the write merges and takes the write's masked bytes by forwarding.
  Reads wait on a locked QP as RMWs do, in their holds.
- A port's next request may enter its hold while its write is held, and
  leaves only after the write. A port other than the scheduler therefore
  never holds two locks. The scheduler holds one lock for each op in flight,
  all for distinct QPs. Its request for a QP it holds waits for its own
  write, and a locked request waits while all its lock entries are in use.
- The line that a write merges into in the data stage is never the victim,
  because the write has already unlocked it (``KEEP_WRITTEN_LINE``).
- A write with an empty byte mask releases the lock and leaves the line
  clean if it was clean.
- A miss holds the tag stage until its line is filled. The victim is an
  invalid line, else the least recently used unlocked line. A dirty victim
  waits until the write-back buffer is free, and a buffer that a waiting
  miss needs drains at once.
- The SRAM port serves a fill read ahead of the buffer drain. A fill of the
  QP in the buffer takes the buffer's data, and the buffer still drains
  afterwards. The filled line is clean, and if it is written before the
  drain, the drain's older data is overwritten when the dirty line is
  evicted in turn.
- The arbiter is round robin over ports, and one access enters the tag
  stage in any cycle in which the stage is empty or its access moves on. An
  offer made in that cycle competes with the held accesses.

Directed tests
--------------

Each finding becomes a directed test of the top-level testbench. The
expected outcome follows the proposed rule, and the plan's outcome is what
the model showed without it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
     - Plan without the rule
   * - Lost final ACK with a dead standby path
     - QP 17 on paths A and B, retry_limit 3. The fabric drops everything on
       path B from the start. The memory model holds placement B responses
       for 5 us, so the first ACK of a 2-packet write-with-immediate on A
       carries ePSN past the message and ackPSN behind it. The fabric drops
       the first ACK on A whose ackPSN covers the message, and nothing else.
     - The first expiry sends a probe on A, its ACK completes the WR. One
       send CQE and one receive CQE, both ok. The QP stays on A in RTS.
     - No packet at the first three expiries, migration to B at the fourth,
       QP in ERROR after eight. The send WR is flushed with an error while
       the partner reports the message received.
   * - Lost probe answers with a dead standby path
     - QP 17 on paths A and B, retry_limit 3, sender credit limit 0 and one
       slot posted on the partner before the sender's QP enters RTS, so the
       credit ACK is not seen. The fabric drops everything on B, and the
       ACKs that answer the first three probes on A.
     - The fourth probe is answered on A. The write-with-immediate is sent
       and completes on A, with no migration.
     - The fourth expiry migrates to B and the QP reaches ERROR with A
       alive.
