Formal proofs
=============

Three units carry state that simulation exercises poorly: the completion sequencer
(``tsh_cmpl``), ACK coalescing (``tsh_ack``) and the responder bitmap (``tsh_resp``).
Each gets a SymbiYosys job in ``dv/formal`` that checks the unit's own RTL inside a small
harness. The harness drives the unit's inputs from free signals, holds every offered
transfer until it is taken, and stands in for the context cache with a store of two QPs
and one lock. Properties are immediate assertions in a clocked block of the harness. A
few of them look inside the unit by hierarchical name (the event queue head, the write
of the locked context, the ACK timer pushes and the bitmap pool), where the port alone
does not show when a decision was made.

``make formal`` runs ``dv/formal/run_formal.sh``. It blanks the concurrent assertions
of a copy of the RTL in the build folder (the formal front end does not read them, and
lines are kept so messages point at the source), runs the three jobs in parallel and
prints one line per property. Any failed, undecided, timed-out or missing result fails
the target.

Sizes
-----

Every harness keeps one cycle of reset and then runs freely. Ready signals of the
harness's side are random, but none stays low for two cycles in a row, so the latency
bounds below are finite. PSNs start from a free value, so the 24-bit wrap is covered
without a special case.

========  ========================================================================
Job       Size
========  ========================================================================
cmpl      2 QPs, 5 events of any kind, 8 placement writes with OKAY or SLVERR B
          responses, send completions and flushes at any time
ack       2 QPs, 3 inputs (reports of any kind, completion NAKs, credits and
          ackPSN advances), ``ack_count`` free, ACK timer of 0 to 2 ticks
resp      2 QPs, descriptors at ePSN -4 to +8 and +248 to +260, every opcode,
          selective and go-back-N QPs, flushes, bitmap reads by the ACK unit
========  ========================================================================

Depth
-----

A bounded check can only fail on a run that fits in its depth, so the depth has to reach
the longest sequence that a property needs. Step 0 is the reset cycle and a job of
depth N checks steps 0 to N-1. An input that the harness offers at step 1 is seen by
the unit at step 2. Each unit runs one locked operation at a time, and with every ready
high an operation takes a fixed number of steps. We counted them from the units' state
machines:

* ``tsh_cmpl`` takes an event, requests the context, waits for it and writes it back,
  which is 4 steps. An event enters the event queue at step 2, so events are taken at
  steps 3, 7, 11 and 15. An event is released when its locked read returns, 2 steps
  after it is taken, and its receive CQE is written 4 steps after that.
* ``tsh_ack`` needs the same 4 steps for an operation. It would need 2 more for a bitmap
  read, but the harness contexts hold no bitmap. Its inputs are taken at steps 2, 6 and
  10, and the frame that the third one causes leaves at step 14.
* ``tsh_resp`` needs 9 steps for an accepted packet with placement items (request, wait,
  check, decide, update, write, emit). A descriptor is taken at step 2 and written back
  at step 8, and the next one is taken at step 11 and written back at step 17. A dropped
  packet has no placement items, and the next descriptor is then written back at step 16.

This gives the following reach. No depth reaches the longest sequence of its harness.
The ``ack`` job comes closest, with every input processed.

========  =====  ===========================================  ==================================================
Job       Depth  Reached within the depth                     Not reached
========  =====  ===========================================  ==================================================
cmpl      16     four events taken, three released and two    the last three CQEs of the five events (steps 17,
                 receive CQEs written (steps 9 and 13), so    21 and 25). ``cqe_in_time`` cannot fail, because a
                 ordering, the B rule and the SLVERR rule     watched event is released at step 5 at the
                 are checked over two to four events          earliest, and its bound of 12 is first exceeded
                                                              at step 18.
ack       16     all three inputs and the frame of the third  an ACK sent by the timer after the third input,
                 (step 14), ``ack_count`` of 0 to 3 and the   which needs one more operation after step 13,
                 timer queue pushes                           and ``ack_count`` above 3. ``nak_sent`` can fail
                                                              only for a NAK taken at step 2, because its bound
                                                              of 12 is first exceeded at step 15.
resp      17     one accepted descriptor with its placement   a second accepted descriptor, so a bitmap is taken
                 items, or a dropped one followed by a        but never returned within the depth.
                 second, bitmap allocation and the pool       ``accept_once`` is checked only against the four
                 count                                        offsets counted as received long ago, and
                                                              ``placed_once`` cannot fail.
========  =====  ===========================================  ==================================================

The five events of ``cmpl`` need depth 26 for the fifth CQE. The ``resp`` harness has no
input budget, so its properties set the length it needs: a bitmap taken and returned
needs depth 18, the placement items of the second packet a few steps more. At about 2.5
times the run time per extra step, and with the ``cmpl`` job already at two thirds of
its time limit, neither fits in CI.

Completion ordering
-------------------

Each event carries its arrival number in ``imm`` and as its PSN offset from a free base,
so a released event can be recognized at the unit's outputs. The stamp is the number of
placement writes issued before the event, and B responses never outnumber the writes.
The reference for a SLVERR is the unit's rule: the failing B is charged to the first
event, in arrival order, stamped at or beyond it, and that event and every later event
of its QP must not complete. An event counts as released when its locked context read
shows a live QP with place_failed clear, because the unit takes every event under the
lock and discards a failed QP's events only there. Once a flush of a QP has been offered, the harness sends
no more events for that QP, because the responder drops packets of a QP in error.

=============================  ==============================================================
Property                       Meaning
=============================  ==============================================================
``ordered_pop``                events leave the queue in arrival order, released or discarded
``ordered_release``            events are released in arrival order
``ordered_cqe``                receive CQEs are written in arrival order
``ordered_ackpsn``             ackPSN updates leave in arrival order
``release_after_b``            no event is released before the B count reaches its stamp
``cqe_once``                   each receive CQE is written at most once
``cqe_released``               a receive CQE comes only from a receive-completion event
``cqe_in_time``                a released receive completion is written within 12 cycles
``no_cqe_after_error``         no successful receive CQE for an event charged with a SLVERR
``no_progress_after_error``    no ackPSN advance for such an event
=============================  ==============================================================

Together, ``cqe_once`` and ``cqe_in_time`` say that a released receive completion is
written exactly once within the bound.

ACK coalescing
--------------

The harness plays the completion unit between the ACK unit's locks: it advances the
ackPSN of a QP by 1 to 4 and sends the ackPSN update. ePSN is left alone, because the
harness's reports are free and would not match an ePSN change. The unit's
rule is that the report that brings a QP's count to ``ack_count`` sends the ACK, that
the count never exceeds 8 and that ``ack_count`` of zero sends on every report. Reports
of kind accept, duplicate, new gap and probe are counted. Note that a timer expiry
sends only when ackPSN or ePSN has moved since the last ACK. A counted report with no
such news (an out-of-order accept, for example) stays on the timer queue, which is
re-armed, until the count or a later event sends it, so we check that it always has a
timer rather than that it is sent.

=========================  ==============================================================
Property                   Meaning
=========================  ==============================================================
``ack_within_count``       a QP never holds ``min(max(ack_count, 1), 8)`` counted reports
                           without a frame
``ackpsn_monotonic``       the ackPSN of a QP's frames never goes backwards (24-bit serial)
``nak_sent``               a NAK report or completion NAK leaves as a NAK frame of its
                           syndrome within 12 cycles
``timer_once``             a QP is never on the ACK timer queue twice
``uncovered_has_timer``    a counted report not yet covered by a frame always has its QP
                           on the timer queue, so nothing is lost
``news_in_time``           an ackPSN advance not yet sent never waits through more than
                           6 cycles in which the unit has no other work
=========================  ==============================================================

Responder bitmap
----------------

Every region check passes and receive slots are plentiful, so acceptance depends on the
PSN alone. The remote address of a descriptor carries its QP and PSN offset, which
identifies every placement item. The reference keeps the set of accepted offsets per QP.
Offsets -4 to -1 count as received long ago.

=========================  ==============================================================
Property                   Meaning
=========================  ==============================================================
``epsn_advance``           the written ePSN is the first offset not yet received, so an
                           in-order packet advances past exactly the received PSNs
``accept_in_window``       only PSNs from ePSN to ePSN+255 are accepted
``accept_once``            a received PSN is never accepted again
``placed_once``            each PSN gets at most one placement item
``pool_credit``            free bitmaps plus bitmaps in use equal 64
``pool_in_use``            bitmaps in use equal the QPs whose context holds one
``bitmap_held``            a QP holds a bitmap exactly while PSNs beyond ePSN are received,
                           so the bitmap returns when ePSN passes its last set bit
=========================  ==============================================================

Results
-------

All three jobs are bounded model checks with ``abc bmc3``, counted in steps from the
reset cycle. No property is proved for all time (see Induction below). The figures
below are from ``make formal``, with the three jobs in parallel on an 8-core machine.
The cmpl figure is from the job run alone (``FORMAL_JOBS=cmpl``) on a loaded machine,
after the failed-QP bit moved into the context, the pending-failure FIFO grew to 64
entries and the owed reports became one bit per QP. Those 2,048 extra state bits more
than doubled the time, which now takes about two thirds of the job's 1,500-second
limit.

========  ===========  =====  =========================  ========
Job       Engine       Depth  Result                     Time (s)
========  ===========  =====  =========================  ========
cmpl      abc bmc3     16     every property holds       1,055
ack       abc bmc3     16     every property holds       528
resp      abc bmc3     17     every property holds       513
========  ===========  =====  =========================  ========

Deeper runs take about 2.5 times longer per extra cycle. The ``ack`` job was also run
to depth 18 once and held, in about 12 minutes on a loaded machine.

A property counts as failing on any counterexample, and a job that times out counts as
failing. The Depth section above says which latency bounds can show a violation within
these depths.

To show that a property can fail, a one-line fault is planted in a copy of the RTL in
the build folder and the job is run with every other assertion removed
(``chformal -assert -remove``). The formal runs of these faults have not been completed
yet. The simulator checkers below failed on planted faults as listed, and passed on the
unchanged RTL with seeds 1 and 2.

===============================  ===================================================
Checker assertion                Planted fault
===============================  ===================================================
``a_fv_ordered_ackpsn``          a released event is not popped from the event queue
``a_fv_release_after_b``         an event is due one B response early
``a_fv_cqe_once``                a CQE request is pushed on every cycle of the write-back
``a_fv_ack_within_count``        the count compares with ``>`` instead of ``>=``
``a_fv_ackpsn_monotonic``        the frame takes the report PSN as its ackPSN
``a_fv_nak_sent``                an RNR NAK report does not send
``a_fv_timer_once``              a QP is queued on the timer even when already queued
``a_fv_epsn_advance``            ePSN advances by one whatever the bitmap holds
``a_fv_accept_once``             the bitmap bit of a PSN is ignored
``a_fv_accept_in_window``        the window check takes 512 PSNs instead of 256
``a_fv_bitmap_held``             a bitmap is freed one PSN late
``a_fv_pool_credit``             a freed bitmap is not taken off the in-use count
===============================  ===================================================

Induction
---------

An induction step would prove a property for every reachable state, not only for the
first 16 or 17 steps. It does not close for these harnesses as they stand. The harness
reference models (the event stamps and tags of ``cmpl``, the counted reports and timer
shadows of ``ack``, the received offsets of ``resp``) are not tied to the unit's own
queues and counters by any assertion, so an induction step may start from a state in
which the two disagree and then fail although no run from reset reaches that state.
Closing it needs strengthening invariants that relate each shadow to the unit's
registers, which have not been written.

We also ran the ``ack`` job with property-directed reachability (``abc pdr`` in
``mode prove``), which finds such invariants itself when the state is small enough. It
ran for 54 minutes on a shared, heavily loaded machine, proved none of the six
properties and was stopped. The ``cmpl`` and ``resp`` jobs, whose harness state is
larger, were not run that way to the end. So all three jobs stay bounded model checks,
and no ``.sby`` file has a prove mode.

Simulation
----------

Every property is also written as concurrent SVA in a checker module that is bound into
the unit (``fv_cmpl_sva``, ``fv_ack_sva``, ``fv_resp_sva``). The checkers keep their own
scoreboards instead of the formal tags, so they run under the unit's existing testbench.
The tests ``fv_cmpl``, ``fv_ack`` and ``fv_resp`` of ``make test`` run them.

What is left out
----------------

The proofs are bounded. They show that no violation exists within the depth from reset,
not for every reachable state, and the Depth section says which sequences fit in that
depth. The 16-bit stamp wrap of
``tsh_cmpl`` is not reached, because its B counter starts from zero at reset. The ACK
timer queue and the bitmap RAMs are the unit's own, but only a few of their rows are
used within the depth. The frame contents that the ACK unit copies from the context
(routes, bitmap, credits) and the CQE ring addresses are not checked here, and the unit
testbenches cover them.
