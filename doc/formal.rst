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

All three jobs are bounded model checks with ``abc bmc3``, counted in cycles from the
end of reset. The induction step was not attempted, so no property is proved for all
time. The figures below are from ``make formal``, with the three jobs in parallel on
an 8-core machine. The cmpl figure is from the job run alone (``FORMAL_JOBS=cmpl``)
on a loaded machine, after the failed-QP bit moved into the context, the
pending-failure FIFO grew to 64 entries and the owed reports became one bit per QP.
Those 2,048 extra state bits more than doubled the time, which now takes about
two thirds of the job's 1,500-second limit.

========  ===========  =====  =========================  ========
Job       Engine       Depth  Result                     Time (s)
========  ===========  =====  =========================  ========
cmpl      abc bmc3     16     every property holds       1,055
ack       abc bmc3     16     every property holds       528
resp      abc bmc3     17     every property holds       513
========  ===========  =====  =========================  ========

Deeper runs take about 2.5 times longer per extra cycle. The ``ack`` job was also run
to depth 18 once and held, in about 12 minutes on a loaded machine.

The latency bounds (``cqe_in_time``, ``nak_sent``, ``news_in_time``) were chosen so that
a violation can show within these depths. A property counts as failing on any
counterexample, and a job that times out counts as failing.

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

Simulation
----------

Every property is also written as concurrent SVA in a checker module that is bound into
the unit (``fv_cmpl_sva``, ``fv_ack_sva``, ``fv_resp_sva``). The checkers keep their own
scoreboards instead of the formal tags, so they run under the unit's existing testbench.
The tests ``fv_cmpl``, ``fv_ack`` and ``fv_resp`` of ``make test`` run them.

What is left out
----------------

The proofs are bounded. They show that no violation exists within the depth from reset,
not for every reachable state. The induction step would need strengthening invariants
for the harness reference models. The 16-bit stamp wrap of
``tsh_cmpl`` is not reached, because its B counter starts from zero at reset. The ACK
timer queue and the bitmap RAMs are the unit's own, but only a few of their rows are
used within the depth. The frame contents that the ACK unit copies from the context
(routes, bitmap, credits) and the CQE ring addresses are not checked here, and the unit
testbenches cover them.
