Formal proofs
=============

Three units carry state that simulation exercises poorly: the completion sequencer
(``tsh_cmpl``), ACK coalescing (``tsh_ack``) and the responder bitmap (``tsh_resp``),
whose held-immediate pool (``tsh_resp_held``) gets a job of its own. Each job in
``dv/formal`` checks the unit's own RTL inside a small harness. The harness drives the unit's inputs from free signals, holds every offered
transfer until it is taken, and stands in for the context cache with a store of two QPs
and one lock. The store keeps only the unit's own context group (and the fields that
the harness itself changes). The rest of each context stays at its start value.
Properties are immediate assertions in a clocked block of the harness. A few of them
look inside the unit by hierarchical name (the event queue head, the write of the
locked context, the ACK timer pushes and the bitmap pool), where the ports alone do not
show when a decision was made.

Every property comes with a cover of the case that could break it, for example a second
receive CQE for ``ordered_cqe`` or a bitmap returned by an in-order packet for
``bitmap_held``. A bounded proof only means something if its depth reaches such a case,
so the cover run shows that it does. Every property also has a planted bug in a copy of
the RTL that must make it fail within the same depth (see Planted bugs below).

Running
-------

``make formal`` runs ``dv/formal/run_formal.sh``. It copies the RTL of the three units
into the build folder, blanks the concurrent assertions (the formal front end does not
read them, and lines are kept so messages point at the source), sets the formal sizes
below and runs two tasks of each job, two at a time:

* ``bmc``: a bounded proof of every assertion with ``abc bmc3``;
* ``cover``: every cover with ``smtbmc``, to the same depth, with yices for ``cmpl``,
  ``ack`` and ``resp_held`` and bitwuzla for ``resp``, which it solves about twice as
  fast. The assertions are also checked on the traces it finds. This task reads the
  harness with ``COVER_READY`` defined, which holds every ready signal of the harness
  high, and in the ``resp`` harness also sends only write-only packets of 64 bytes,
  with or without an immediate, with no flushes and no bitmap reads by the ACK unit. The traces are then found much sooner, and a
  cover that is reached with these restrictions is also reached without them.

It prints one line per assertion and cover. The target fails when an assertion fails,
when a cover is not reached, and when a task ends in an error, a time-out
(``FORMAL_TIMEOUT``, 1,800 s by default) or any result other than a pass.

``make formal-bugs`` runs the planted bugs and is not part of CI (see below).

Formal sizes
------------

The copy of the RTL is changed in eleven places, ten of them sizes:

==========================  ========  ======  =====================================================
Constant                    Product   Proofs  Reason
==========================  ========  ======  =====================================================
``NUM_QP``                  1,024     64      the owed-report bits of ``tsh_cmpl`` shrink to two
                                              groups of 32, and every harness uses QPs 0 and 1
``NUM_BITMAPS``             64        2       the bitmap pool has one bitmap for each QP of the
                                              harness, and its RAMs become flops
``HELD_ENTRIES``            256       4       the held-immediate pool keeps two groups of two
                                              entries, and its RAM becomes flops
ACK timer macro rows        256       8       the 256 x 32 macro model of the ACK timer queue
                                              keeps 8 rows
``ACK_QUEUE_DEPTH``         2         1       one credit per priority, so the ``ack`` harness
                                              can owe a frame within its depth
``EVENT_DEPTH``,            64, 56,   8 each  the event, payload and failing-B queues of
``PAYLOAD_DEPTH``,          148               ``tsh_cmpl_events`` hold at most the 5 events and 8
``FAIL_PENDING_DEPTH``                        failing B responses that the ``cmpl`` harness offers,
                                              so they never fill
``CQE_BURSTS``              80        4       the CQE writer keeps 4 bursts outstanding
``GATHER_DEPTH``            16        4       the CQE writer's gather queue keeps 4 entries
``PASS_LIMIT``              4         2       an input of the ACK unit's select turns urgent after
                                              two passes, within the ``ack`` depth, and still
                                              after the expiry's ``TIMER_PASS_LIMIT`` of 1
==========================  ========  ======  =====================================================

The harness of ``tsh_ack`` asserts ``timer_rows``, that the queue's read and write
pointers stay below 8, so the smaller macro can never hide a fault: a run that needs more
rows fails. With two QPs and at most one timer entry each, the pointers move by one per
entry that has to wait behind the head.

An operation of ``tsh_ack`` takes 4 steps, so the ``ack`` proof's depth holds five of
them and its covers' depth four, and at the product's ``PASS_LIMIT`` an input could
hardly turn urgent within them. At 2 the select's order is checked with urgent inputs,
and the expiry, whose limit stays 1, turns urgent before the others, as it does in the
product. The script also checks that the RTL's ``TIMER_PASS_LIMIT`` is still 1, and
stops if it is not. Within the depth the only urgent input that goes ahead of an earlier
waiting one is the expired timer head, because an input passed over twice and an earlier
one still waiting take more inputs than the harness offers. The other inputs' turn to go
first is checked in simulation. Each input's bound is its limit plus its place in the
order (see ACK coalescing). It rests on ``PASS_LIMIT`` being at least the number of
other inputs, so at 2 it holds only within the depth, because completion NAKs and
reports that keep coming could take turns ahead of the rest. The product's bounds are
checked in simulation (see Simulation).

The ``ack`` job maps the select's five pass counters to flops and reads a variable
part-select out of range as zero before the proof, because the AIG step refuses the
undefined words of a five-entry array. The counters are read at fixed indices, so none
is reached. The credit and ackPSN pickers (``tsh_ack_pick``) are sized from ``NUM_QP``,
so at 64 QPs their group index has one bit and always names one of the two groups.

Harnesses
---------

Every harness keeps one cycle of reset and then runs freely. Ready signals of the
harness's side are random, but none stays low for two cycles in a row, so the latency
bounds below are finite.

========  ========================================================================
Job       Inputs
========  ========================================================================
cmpl      2 QPs, 5 events of any kind, 8 placement writes with OKAY or SLVERR B
          responses, send completions and flushes at any time
ack       2 QPs, 3 inputs (reports of any kind, completion NAKs, credits and
          ackPSN advances), ``ack_count`` free, ACK timer of 0 to 2 ticks, two
          priorities each paused at most once
resp      2 QPs, descriptors at ePSN -4 to +8 and at the window edge (+248 to +260),
          every write opcode and probes, selective and go-back-N QPs, flushes, bitmap
          reads by the ACK unit at any time
========  ========================================================================

Step 0 is the reset cycle and a job of depth N checks steps 0 to N-1. Each unit holds
one lock at a time. ``tsh_cmpl`` and ``tsh_ack`` need 4 steps for an
operation with every ready high, and ``tsh_resp`` needs 9 for a packet with placement
items (request, wait, check, decide, update, write, emit). The depth of each job is set
by its longest failing sequence:

* ``cmpl`` (depth 17): the first receive completion is released at step 6 at the
  earliest and watched from step 7. Its CQE goes through the CQE queue and the writer's
  take, group and issue stages and is on the W channel 6 cycles later at the earliest,
  and with the harness's stalls the longest wait within the depth is 8 cycles, so the
  bound is 9 cycles and a CQE that never comes breaks it at step 16. A QP error CQE
  that follows a receive completion of its QP needs a second lock and reaches the W
  channel at about step 18, and flush_done after a written CQE needs its B response
  and one more lock, about step 19. Within the depth ``error_after_recv`` therefore
  fails only on an error CQE formed too early (its planted bug fails it at step 12), and
  ``done_after_written`` only on a flush done too early. Their covers are an error CQE
  of a flushed QP and a flush done, and the order behind released completions is
  checked in simulation (below);
* ``ack`` (depth 22 for the proof, 17 for the covers): an advance that the expiry does
  not send breaks ``news_in_time`` at step 17 at the earliest, because the expiry can
  wait behind two others, and the proof runs to depth 22 to leave room for a few cycles
  more in the select. A NAK whose frame never comes breaks its bound at step 18. A frame
  owed under pause is sent by an expiry after XON at step 15 at the earliest
  (``frame_room_c``). Every cover is reached by then, so the covers keep depth 17;
* ``resp`` (depth 20): a second packet of the responder is written back at step 18 at
  the earliest, and the unit has left the write state, with the bitmap that the packet
  emptied back in the pool, at step 19. The placement item of that second packet leaves
  the item FIFO only at step 20, so within the depth ``placed_once`` can fail on a
  duplicate of a PSN received before the run (offsets -4 to -1), whose item can leave
  by step 11. Its cover is such a duplicate reaching the write-back. ``pool_in_use``
  and ``bitmap_held`` are checked in every state but the two write states, where the
  pool and the context change one after the other. The region read leaves a cycle
  after the descriptor is taken, but the region check is a stage shorter and still
  ends as the decide stage starts, so a packet takes the same 9 steps and the depth
  stays at 20.

* ``resp_held`` (depth 17): the free pick settles two cycles after an allocation, so
  allocations come every third cycle from step 3, and the pool of four is full at step
  13 and seen empty of free entries at step 16 (``pick_exact``). A release walks one PSN
  a cycle behind a load, so of two held entries the second leaves at step 15. The
  harness issues an operation only once the pool has settled, two cycles after an
  allocation, a flush or the end of a release, and ``pick_exact`` and ``pool_count`` are
  checked only then, because the responder uses the pick at least 4 cycles after them.

The ``resp`` harness also checks the held-immediate pool inside the responder. With a
pool of four and two packets within the depth, the pool never runs dry there, so the
drop for an empty pool is reached only by ``pick_exact`` in ``resp_held`` and by the
unit test.

PSNs start in the last 256 before the 24-bit wrap, so every run can cross it, and the
reports of the ``ack`` harness stay within 32 PSNs of their QP's start.

Completion ordering
-------------------

Each event carries its arrival number in ``imm`` and as its PSN offset from a free base,
so a released event can be recognized at the unit's outputs. The harness reads the
number from the PSN offset, because the unit keeps ``imm`` only for receive completions
and QP errors. The stamp is the number of
placement writes issued before the event, and B responses never outnumber the writes.
The reference for a SLVERR is the unit's rule: the failing B is charged to the first
event, in arrival order, stamped at or beyond it, and that event and every later event
of its QP must not complete. An event counts as released when the context it is applied to, as read
under the lock or as the run under that lock has left it, shows a live QP with
``place_failed`` clear, because the unit takes every event under the lock and discards a
failed QP's events only there. A beat can hold two receive CQEs, and the lower half is
taken first. Once a flush of a QP has been
offered, the harness sends that QP only the responder's flush event (EV_QP_ERROR), at
most once, and nothing after it, because the responder drops packets of a QP in error
and answers each flush with one flush event. The flush event can come before or after
the unit's own copy of the flush, as it does in the engine.

=============================  ==============================================================
Property                       Meaning
=============================  ==============================================================
``ordered_pop``                events leave the queue in arrival order, released or discarded
``ordered_release``            events are released in arrival order
``ordered_cqe``                receive CQEs are written in arrival order, the lower half of a
                               beat before the upper (``ordered_cqe_hi``)
``ordered_ackpsn``             ackPSN updates leave in arrival order, at most one for each
                               run under one lock
``release_after_b``            no event is released before the B count reaches its stamp
``cqe_once``                   each receive CQE is written at most once, in either half of a
                               beat (``cqe_once_hi``)
``cqe_released``               a receive CQE comes only from a receive-completion event
                               (``cqe_released_hi`` for the upper half)
``cqe_in_time``                a released receive completion is written within 9 cycles
``no_cqe_after_error``         no successful receive CQE for an event charged with a SLVERR
                               (``no_cqe_after_error_hi`` for the upper half)
``no_progress_after_error``    no ackPSN advance for such an event
``error_after_recv``           no QP error CQE while a receive completion of its QP that has
                               arrived and is not charged with a SLVERR is unwritten
                               (``error_after_recv_hi`` for the upper half)
``done_after_written``         flush_done is set only when every CQE of the QP is written and
                               its burst has had its B response
=============================  ==============================================================

Together, ``cqe_once`` and ``cqe_in_time`` say that a released receive completion is
written exactly once within the bound.

ACK coalescing
--------------

The harness plays the completion unit between the ACK unit's locks: it advances the
ackPSN of a QP by 1 to 4 and sends the ackPSN update, which the unit takes in every
cycle, so a QP can advance again before its first advance is taken up. ePSN starts 0 to 3 PSNs ahead of
ackPSN and is then left alone, so a QP can have writes outstanding. Each QP is in RTR,
RTS or ERROR and has priority 0 or 1. The harness also plays the builder's ACK queues
of these two priorities, one slot each at the formal size, and each priority can be
paused once for up to 10 cycles, so frames are owed and sent after XON. We check that
the report that brings a QP's count to ``ack_count`` sends the ACK or owes it, that the
count never exceeds 8 and that ``ack_count`` of zero sends on every report. Reports of
kind accept, duplicate, new gap and probe are counted.

The waits of ``report_in_time``, ``news_in_time`` and ``nak_sent`` are counted in cycles
from the end of the last pause. We leave out the harness's stalls (a ready or a response
held back, never for two cycles in a row) and the waits for the credit of an unpaused
priority, which are stalls of the builder, so an operation takes 4 counted cycles from
its take to its write-back. The first two properties count the cycles in which the unit
has nothing to do but expiries (no input waits in the harness, a skid buffer or a
picker), the expiries themselves included, so an expiry that keeps requeuing a QP
without sending cannot hide a lost ACK. A QP's entry is due at most
``ack_timer_ticks`` - 1 idle cycles after the write-back that queued it, and only the
other QP's expiry can go ahead of it, so two expiries give the bound of
``ack_timer_ticks`` + 8.

``nak_sent`` counts from the take of the NAK's own input and leaves out the other QP's
operations. Its wait before the take is bounded in operations by ``select_wait``, and
there only the cycles in which the unit idles count, so a select that stops taking the
NAK is still caught (one that never wants a completion NAK fails at step 14). With a
NAK waiting, the select idles only for credit. A bound from the NAK's arrival would
have to cover the operation under way and two operations that pass it, each with its
stalls and the credit of its frame, which is over 40 cycles and far beyond any depth
the job can afford.

After the take the frame leaves at age 3. A NAK owed under a pause goes with the next
operation of its QP that finds credit. An operation taken just as XON comes may still
find none (4 cycles), the expiry it requeues is due up to ``ack_timer_ticks`` - 1 idle
cycles later, and that expiry takes 4 more, so the bound is 10 cycles with the timer
at its 2 ticks. Within the depth the largest age reached is 7: a bound of 7 fails at
step 17 and one of 8 holds.

=========================  ==============================================================
Property                   Meaning
=========================  ==============================================================
``ack_within_count``       a QP that is not in ERROR never holds ``min(max(ack_count, 1),
                           8)`` counted reports without a frame, sent or owed
``ackpsn_monotonic``       the ackPSN of a QP's frames never goes backwards (24-bit serial)
``nak_sent``               a NAK report or completion NAK leaves as a NAK frame of its
                           syndrome, or of a more serious one of its QP, within 10
                           counted cycles of its take
``timer_once``             a QP is never on the ACK timer queue twice
``uncovered_has_timer``    a counted report not yet covered by a frame always has its QP
                           on the timer queue, so nothing is lost
``news_in_time``           an ackPSN advance of a QP not in ERROR, not yet sent, never
                           waits through more than ``ack_timer_ticks`` + 8 counted
                           cycles in which the unit has no other work than expiries
``report_in_time``         the same for a counted report, in order or not
``timer_news``             a frame sent by an expiry follows news of its QP since the QP's
                           last frame (a counted report, a NAK, a mark, a credit or an
                           ackPSN advance)
``echo_once``              a frame carries the ECN echo exactly when a mark of its QP
                           is not yet echoed, except that a QP in ERROR drops its marks
                           with its ACKs
``frame_room``             the unit never pushes a frame beyond its priority's queue slots
``timer_rows``             the timer queue stays within the 8 rows of the formal macro
``credit_ready_high``      a receive post is taken in every cycle once the unit runs
``ackpsn_ready_high``      an ackPSN update is taken in every cycle once the unit runs
``select_order``           the select takes the first input in fixed order (completion
                           NAK, report, credit request, ackPSN advance, expired timer head)
                           of those that waited their limit of operations of others
                           (``TIMER_PASS_LIMIT`` for the timer head, ``PASS_LIMIT`` for the
                           rest), or of all waiting inputs when none did
``select_wait``            every waiting input is taken within its limit plus its place in
                           the order (0 for a completion NAK, 4 for the timer head), in
                           operations of other inputs
``ackpsn_kept``            an ackPSN advance keeps its QP's bit set until an operation of
                           the QP is taken in a later cycle
=========================  ==============================================================

The harness counts the wait of each select input in operations taken for other inputs,
from the unit's own view of what waits (the skid outputs, the pickers' offers and the
expired timer head). An input that turns urgent waits only for the urgent inputs ahead
of it, once each, so at the product's limits a completion NAK waits for at most 4
operations of others, a report 5, a credit request 6, an ackPSN advance 7
(``WAIT_BOUND``) and the expired timer head 5. For example, a completion NAK that
arrives as a report, a credit request, an ackPSN advance and the timer head are all
urgent goes after all four of them, and then ahead of everything else.

Any operation of a QP queues the ACK timer for its ackPSN advance as the ackPSN
operation does, so the unit drops the QP's ackPSN bit when it takes another operation
of the QP. ``ackpsn_kept`` checks that no advance is lost that way: an operation taken
in the same cycle as the advance lands does not count, because the unit keeps the bit
then. That the advance then reaches the wire is ``news_in_time``, which counts the idle
ticks of an advance that no frame has carried. Credit requests and ackPSN advances held
in the per-QP bits count as work for ``report_in_time`` and ``news_in_time``, as inputs
still offered do.

Responder bitmap
----------------

Every region check passes and receive slots are plentiful, so acceptance depends on the
PSN alone. The remote address of a descriptor carries its QP and PSN offset, which
identifies every placement item. The reference keeps, per QP, one bit for each offset
that the harness can send: -4 to -1 (counted as received long ago), 0 to 8, and 248 to
260. Offset 9 is never sent, so ePSN stays within offsets 0 to 9, and the window edge
is still crossed from both sides.

=========================  ==============================================================
Property                   Meaning
=========================  ==============================================================
``epsn_advance``           the written ePSN is the first offset not yet received, so an
                           in-order packet advances past exactly the received PSNs
``accept_in_window``       only PSNs from ePSN to ePSN+255 are accepted
``accept_once``            a received PSN is never accepted again
``placed_once``            each PSN gets at most one placement item, and no PSN counted
                           as received long ago gets one
``pool_credit``            free bitmaps plus bitmaps in use equal the pool size
``pool_in_use``            bitmaps in use equal the QPs whose context holds one
``bitmap_held``            a QP holds a bitmap exactly while PSNs beyond ePSN are received,
                           so the bitmap returns when ePSN passes its last set bit
``held_owned``             between jobs, every held immediate belongs to a bitmap that a
                           QP's context holds, so a flush or a release leaves none behind
``held_count``             free entries plus the count of entries in use equal the pool
=========================  ==============================================================

Held-immediate pool
-------------------

The harness plays the responder: it allocates the offered entry for a PSN above one of
two bitmap bases, releases a bitmap with an advance that stops at a PSN it does not
hold (as ePSN stops at a gap), and flushes a bitmap, one operation at a time and only
when no release runs. A held word carries its own PSN and bitmap, so every released
word can be checked. The reference keeps the held offsets of each bitmap.

=========================  ==============================================================
Property                   Meaning
=========================  ==============================================================
``release_order``          when a completion leaves, no held entry below it is waiting
``release_once``           a completion leaves only for an entry that is held, so none
                           leaves twice
``release_in_range``       only entries below the advance leave
``release_data``           the word that leaves is the one written for that PSN
``release_all``            when the release ends, no entry below the advance is left
``pick_exact``             the pick offers an entry exactly while one is free
``pool_count``             the count of entries in use matches the reference
=========================  ==============================================================

Results
-------

Every job is a bounded model check, counted in steps from the reset cycle, and no
property is proved for all time. The figures are from one ``make formal`` run on the RTL
as it ships, two tasks at a time on the shared 8-core machine beside layout and
simulation runs, which took 18 minutes.

=========  =====  ===========================  ==============================  ========  =========
Job        Depth  Proofs (``abc bmc3``)        Covers (``smtbmc``)             Proof, s  Covers, s
=========  =====  ===========================  ==============================  ========  =========
cmpl       17     all 17 hold                  all 12 reached, steps 6 to 14   69        92
ack        22/17  all 16 hold                  all 17 reached, steps 4 to 15   583       389
resp       20     all 9 hold                   all 9 reached, steps 9 to 19    53        553
resp_held  17     all 7 hold                   all 7 reached, steps 8 to 16    25        7
=========  =====  ===========================  ==============================  ========  =========

The ``ack`` proof at depth 22 is the longest task, and the covers stay at depth 17,
where every one is reached.

One more step costs about two and a half times as much, so the depths are the shortest
that reach every failing sequence above.

Planted bugs
------------

``dv/formal/bugs.tsv`` lists deliberate test bugs, one for each property. Each row holds
the job, the file and line, the old and the new text of one line, and the property that
must fail. ``make formal-bugs`` applies each row to its own copy of the RTL in the build
folder, removes every other assertion and every cover of the job (``chformal``), and
runs the ``bmc`` task at the job's depth. A row passes only when that property fails.
A row whose property holds to the depth, or whose run ends in an error or a time-out,
fails the target. The product RTL never carries these changes. The target takes longer
than ``make formal``, because every row is a run of its own, so it is left out of CI and
run when a harness or its depth changes.

One ``make formal-bugs`` run on the RTL as it ships caught every row, at these steps. F09 names ``no_progress_after_error``, because the CQE of its failing case comes after the depth,
so ``no_cqe_after_error`` has no planted bug of its own:

====  ===========================  ===============================================================  ====
Id    Property                     Deliberate bug                                                   Step
====  ===========================  ===============================================================  ====
F01   ``ordered_pop``              events of QP 1 are accepted but never queued                     6
F02   ``ordered_release``          a released event is not popped, so it is taken again             7
F03   ``ordered_cqe``              a CQE later in a run carries the run's first entry               15
F04   ``ordered_ackpsn``           an ackPSN update is pushed on every cycle of a stalled write     10
F05   ``release_after_b``          an event is due one B response early                             5
F06   ``cqe_once``                 the CQE writer reads one gather entry again for the next beat    15
F07   ``cqe_released``             a send completion with immediate gets the receive opcode         12
F08   ``cqe_in_time``              receive CQEs are never pushed                                    16
F09   ``no_progress_after_error``  a SLVERR does not mark the QP's context                          14
F10   ``no_progress_after_error``  a SLVERR is charged to the event after the right one             10
F11   ``ack_within_count``         the count compares with ``>`` instead of ``>=``                  8
F12   ``timer_once``               a QP is queued on the timer even when already queued             12
F13   ``uncovered_has_timer``      the timer push is dropped when no frame is sent                  8
F14   ``news_in_time``             an expiry does not take an unsent ackPSN for news                17
F15   ``ackpsn_monotonic``         the frame takes the report PSN as its ackPSN                     13
F16   ``nak_sent``                 an RNR NAK is sent with the sequence syndrome                    18
F17   ``epsn_advance``             ePSN advances by one whatever the bitmap holds                   18
F18   ``accept_in_window``         the window check takes 512 PSNs instead of 256                   9
F19   ``accept_once``              the bitmap bit of a PSN is ignored                               18
F20   ``placed_once``              only state drops lose their placement item                       11
F21   ``pool_credit``              a freed bitmap is not taken off the in-use count                 16
F22   ``pool_in_use``              an emptied bitmap is freed but stays in the context              19
F23   ``bitmap_held``              a bitmap is freed one PSN late                                   19
F24   ``timer_rows``               the timer queue's write pointer steps by 8                       12
F25   ``held_owned``               a flush leaves the held immediates of its bitmap                 17
F26   ``held_count``               an allocation is not counted                                     10
F27   ``release_order``            the release walk starts one PSN late and passes an entry over    14
F28   ``release_once``             a completion stays valid after it is taken, so it leaves twice   12
F29   ``release_in_range``         the release set takes two PSNs beyond the advance                12
F30   ``release_data``             a held word is written to the neighbouring entry                 11
F31   ``release_all``              entries outside the first group never match the walk             15
F32   ``pick_exact``               the pick looks at the first group only                           10
F33   ``pool_count``               a flush leaves the count of entries in use unchanged             10
F34   ``error_after_recv``         the unit's own flush forms the QP error CQE                      12
F35   ``done_after_written``       flush_done is set as the QP's last CQE is formed                 8
F36   ``report_in_time``           an expiry does not take counted packets for news                 17
F37   ``timer_news``               an expiry sends while ackPSN is behind ePSN                      11
F38   ``echo_once``                a frame that a mark triggered leaves the mark pending            12
F39   ``frame_room``               a frame is pushed without a credit of its priority               13
F40   ``select_order``             the select drops its urgent inputs and keeps the fixed order     12
F41   ``credit_ready_high``        credit ready drops while the credit picker offers a request      4
F42   ``ackpsn_kept``              an advance landing as its QP's bit is dropped is lost            5
F43   ``ackpsn_kept``              an operation drops the offered QP's ackPSN bit, not its own      5
F44   ``ackpsn_ready_high``        ackPSN ready drops while the ackPSN picker offers an advance     4
====  ===========================  ===============================================================  ====

The run took 3 minutes with one row at a time on the shared 8-core machine. F14 is
caught at step 17, because an expiry that should send an advance can wait behind two
others. The ``ack`` proof runs to depth 22, so that it still catches it when the
select's timing moves by a few cycles.

``select_wait`` has no planted bug of its own, because at the formal size no input can
pass its bound within the depth. F40 is the fault that would let an input wait longer.

Simulation
----------

Every property is also written as concurrent SVA in a checker module that is bound into
the unit (``fv_cmpl_sva``, ``fv_ack_sva``, ``fv_resp_sva``, and ``fv_resp_held_sva``
bound into ``tsh_resp_held``), one assertion named
``a_fv_<property>`` for each. The checkers keep their own scoreboards instead of the
formal tags, so they run under the unit's existing testbench, and the tests ``fv_cmpl``,
``fv_ack`` and ``fv_resp`` of ``make test`` run them. Two of them differ from the proofs,
because the unit testbenches hold ready signals low for any length of time:
``a_fv_cqe_in_time`` checks that the CQE is written eventually, and ``a_fv_nak_sent``
checks that the NAK's write-back sends a frame. ``fv_cmpl_sva`` also checks that the
CQEs of every CQ are written in the order they were formed
(``a_fv_cqe_formed_order``), on which flush done relies, and ``fv_ack_sva`` checks that NAK
frames never outnumber NAK inputs (``a_fv_nak_not_duplicated``), which has no proof.
``timer_rows`` guards the formal macro and has no checker. ``fv_resp_held_sva`` runs in
``fv_resp`` under the responder's testbench, with the full pool of 256 entries.
``fv_ack_sva`` is bound with the unit's own limits (``PASS_LIMIT`` of 4 and
``TIMER_PASS_LIMIT`` of 1), so ``a_fv_select_wait`` checks the bounds of 4 to 7
operations, which the formal copy cannot reach. The busy-unit cases of the ACK unit
test keep other QPs' reports coming back to back while a timer expires, a credit
request or an ackPSN advance waits, and there a credit request or an ackPSN advance
turns urgent and goes ahead of the reports. The picker cases set credit and ackPSN
bits in several groups under the same stream and check the order of their operations
across the wrap from QP 1023 to QP 0. The test rows ``ack_pick_drop`` and
``fv_ack_pick_drop`` add an ackPSN offer withdrawn by a report of its QP, and advances
landing from two cycles before to four cycles after their QP's report. Both rows are
known to fail, because ``a_offer_stable`` of ``tsh_ack_pick`` does not allow for the
withdrawal, and every other check in them passes.

What is left out
----------------

The proofs are bounded. They show that no violation exists within the depth from reset,
not for every reachable state, and the covers show which cases fit in that depth. The
latency bounds hold to the depth only (9 cycles for a receive CQE, 10 counted cycles for
a NAK from its take, and
the ACK unit's select bounds at its formal ``PASS_LIMIT``), and
a second placement of a PSN that was received within the run would leave the
responder one step after the depth. No
induction step closes, because the harness reference models (the event tags of ``cmpl``,
the counted reports of ``ack``, the received offsets of ``resp``) are not tied to the
unit's queues and counters by strengthening invariants.

Each job sees at most two or three operations of each kind within its depth, so queues
never fill: the event queue of ``tsh_cmpl`` holds at most five events, its failing-B
FIFO at most eight, a run under one lock takes only a few of the 6 operations it may,
no cover shows a beat with two receive CQEs (so the ``_hi`` properties may hold
vacuously), no cover shows the CQE writer's 4 bursts or 4 gather entries full, and the responder's placement FIFO one packet's items. With
two QPs and two bitmaps the pool never runs dry, so ``ACT_NO_BITMAP`` is not reached, and
with two packets the responder holds at most two immediates, so its drop for an empty
held-immediate pool (``ACT_NO_IMM``) is not reached either. The
16-bit stamp wrap of ``tsh_cmpl`` is not reached, because its B counter starts from zero
at reset. The frame contents that the ACK unit copies from the context (routes, bitmap,
credits), the contents of the responder's receive completions and the CQE ring
addresses are not checked here, and the unit testbenches cover them. The store writes back only the unit's
own context group, so a write outside it would go unseen.
