Design review
=============

The architecture was reviewed before any RTL by reviewers who had no part in it and
worked only from the requirements and the plan. They worked concrete cases through the
plan and recomputed its budgets. A second reading of the plan added cases 12 to 17, and the protocol models (``doc/protocol_models.rst``) added cases 18 and 19.
Cases 20 to 25 come from a review of the later recovery and migration rules. Cases 26 to
40 come from a review of the throughput rules: the scheduler's read-ahead, exact deficit
and wakes (26 to 34), the transmit builder's 4 KB reads (35 to 39) and the QP_RATE
ceiling (40). Cases 41 to 55 come from a review of the rules that fixed the resend ratio
at 1,024 QPs, the full range queue, expiries under pause and migration at the deadline,
and cases 56 to 62 from a review of two later designs for migration at the deadline.
Cases 63 to 67 come from reviews of the context cache's port holds and their age order,
68, 69, 81 and 82 from reviews of the scheduler's paced queue, its read-ahead under
pause and its held append, 70 to 72 from a review of the event slots, and 73 to 80
from a review of the recovery rules for pauses, full queues, flushes under XOFF,
go-back-N, read errors on resends and the migrating expiry's lead. Cases 83 to 88 come
from a review of the scheduler's op pipeline and its WQE bursts, a design not yet built,
case 89 from a review of the cache's several locks on the scheduler port and the WQE
unit's bursts, 90 to 93 from a review of the pooled held-immediate store, and 94 to 100
from a review of the CQE bursts, the runs under one lock and the event slots sized for
gap fills. Cases 101 and 102 come from a review of the QP error CQE formed from the
responder's flush event and of flush done on write responses, 103 to 106 from a
review of quiesce and STATUS.idle, 107 to 109 from a review of the receive buffer's
descriptor lines, 110 to 112 from a review of ACK intake during flushes, the RNR
wait of a QP on the RTO wheel and the age of the last job, and 113 to 115 from a
review of the acknowledgment unit's frame credits per priority, its timer rule and its
frame counters. Cases 116 to 118 come from a review of the RNR wait, the orphans of the
RTO wheel and the turns of timer work in the acknowledgment unit and the retransmit
manager. Cases 119 and 120 are faults seen at the ports of release 1.2, and 121 to 126
come from a review of the acknowledgment unit's bounded select and its request bits.
Each row gives the failing case, its severity, the fix now in the design, and the test
or run that covers it. "No test yet" means exactly that.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A sender that has used every receive credit and has nothing outstanding never
       learns of new receive posts, because ACKs are sent only for arriving packets and
       no timer runs. Bring-up with a zero limit and a lost credit ACK hang the same way.
     - high
     - A receive post queues a credit ACK. A sender blocked on credit stays on the
       retransmit timer and sends a credit probe at each expiry, which the responder
       answers. An unanswered probe counts as a retry.
     - ``ref_recv_credit`` (sender resumes after a late post), ``case_probe_retry``

   * - 2
     - A completion or ACK stamped before the writes of its packet are issued lets a CQE
       and an MSI reach firmware while part of the message is not yet in memory.
     - high
     - Every event a packet causes travels through placement's in-order queue and is
       stamped after the AW of the packet's last burst. ACKs carry ackPSN, which covers
       released events only.
     - ``ref_one_qp_1mib`` and every reference test: the scoreboard fails any CQE written before all of its data and all earlier data of its QP have their write responses; ``cmpl`` unit test (release against the B count)

   * - 3
     - After a migration every resent packet is a duplicate, and its re-ACK goes on the
       dead path, so a healthy QP times out again and fails.
     - high
     - An ACK or NAK caused by a packet goes on that packet's path. The QP's ACK path
       follows every CRC-good packet, duplicates included.
     - ``ref_imm_before_loss_migrate``, ``ref_failover``

   * - 4
     - One full CQ stalls the responder, the receive buffer fills and every frame of every
       QP is dropped, ACKs included.
     - high
     - CQEs are reserved before their work starts (at the send doorbell, the receive
       post and on leaving RESET), so writing a CQE never waits. ACK and NAK frames
       bypass the data buffer through a control queue.
     - ``cq_full``, ``ref_cq_small``, ``case_held_imm_cq``, ``rx_buffer_full``

   * - 5
     - A QP that fails while holding a bitmap, held immediates, a WQE slot or a list
       place leaks it, and 64 such failures stop the engine. A QP reset while linked is
       linked twice.
     - high
     - The flush returns every resource and sets a done bit, and ERROR to RESET is
       refused before it. List membership is a flag in the context, so stale links are
       skipped.
     - ``ref_fw_error``, ``case_flush_unstarted``; unit tests ``inflight`` (flush of started and unstarted WRs), ``resp`` (bitmap returned on flush), ``sched`` (slot returned)

   * - 6
     - A reset in the middle of a write burst leaves the interconnect pairing an old
       address with new data, and stale read data is sent with a good CRC.
     - high
     - The memory interconnect is reset with the engine. The quiesce bit drains open
       bursts and outstanding responses before the engine is reset alone.
     - ``reset_mid_traffic``, ``quiesce``

   * - 7
     - Splitting a loss range under the context lock takes one dependent table read per
       WR and breaks the lock bound. Done outside the lock, the walk races with frees.
     - medium
     - The in-flight tracker splits ranges outside any lock from a per-QP cursor kept in
       the context. A free that passes the cursor moves it to the head.
     - ``inflight`` unit test (range split from the cursor); ``ref_loss_perf``

   * - 8
     - One paused priority at the head of in-order staging blocks every priority, and a
       long pause migrates or fails healthy QPs.
     - medium
     - Staging is paged with per-priority frame queues, and the output sends the oldest
       unpaused frame. No job of a paused priority is issued. An expiry while the QP's
       priority is paused only re-arms.
     - ``xoff``; ``tx`` unit test (paused frames discarded as local loss); ``retx`` unit test (paused expiry only re-arms)

   * - 9
     - At the fourth expiry the migrated packet waits behind 3.2 us of committed payload
       and misses the failover bound.
     - high
     - Committed payload is capped at 40 KB and the migrating expiry fires 12 us
       (4 x RTO_LEAD) before the deadline. Migration drops the QP's queued resends and
       sends one urgent packet ahead of every other resend.
     - ``ref_failover``, ``ref_failover_64``

   * - 10
     - Pinning the oldest WQE of every timed-out QP starves the WQE slots and can
       deadlock.
     - high
     - Nothing is pinned. The WQE is fetched again into one of 8 slots kept for resends.
     - ``sched`` unit test (resend pieces fetched into the 8 kept slots); ``ref_lost_ack_retx``

   * - 11
     - WQE fetches queued behind stalled payload reads cap the WQE rate at about half of
       what 4 KB WRs need.
     - medium
     - The 40 KB commit cap keeps R stalls rare, so 8 fetches sustain about 6.7 million
       WQEs a second.
     - ``perf_64qp_1us`` (WQE fetches of 16 KB WRs at line rate); not measured with 4 KB WRs

   * - 12
     - A QP sends one 8-packet WR and goes idle. The 8-packet ACK leaves before the
       writes complete, and no later packet triggers another, so the sender waits for
       its RTO on a lossless link and a single-path QP can fail.
     - high
     - The completion unit reports each ackPSN advance to the acknowledgment unit, which
       keeps its 2 us timer running while the last ackPSN sent is behind ePSN.
     - ``case_late_b_ack``; ``ack`` unit test

   * - 13
     - A write-with-immediate completes as successful on both sides in the cycle after
       an earlier write of its QP got an error response.
     - high
     - The completion unit marks the QP failed in the cycle of the error response and
       discards its later events.
     - ``case_slverr_then_imm``, ``ref_slverr_write``, ``case_slverr_16qp`` (16 QPs
       within 1 us); ``cmpl`` unit test

   * - 14
     - 56 QPs blocked on receive credit hold every new-data WQE slot and stop all other
       QPs.
     - high
     - A QP blocked on credit or window gives up its slot and keeps its WR progress in
       the context. It fetches the WQE again when it is woken.
     - ``case_blocked_slots``; ``sched`` unit test

   * - 15
     - Four held immediates take every receive CQE of a 4-entry CQ, the resent first
       packet gets an RNR NAK, and the QP hangs without error.
     - high
     - The receive CQE is reserved when the receive slot is posted, and a post the CQ
       cannot cover is refused. A held immediate therefore always has its CQE.
     - ``case_held_imm_cq``; ``regs`` unit test (posts refused beyond the CQ)

   * - 16
     - The error flush must write completions for WRs that never reserved a CQE, and
       would overwrite unread entries or stall every QP.
     - high
     - Send CQEs are reserved at the doorbell for every posted WR, and the QP's error
       CQE on leaving RESET, so the flush always has its entries.
     - ``case_flush_unstarted``, ``ref_fw_error``; ``inflight`` and ``cmpl`` unit tests

   * - 17
     - After a burst drops the last 64 packets of a QP, each expiry resends one quantum
       and the last packets wait 16 RTOs.
     - high
     - An expiry resends every outstanding PSN not known to be received that was sent at
       least half an RTO earlier, split into quantum-sized jobs by the scheduler.
     - ``case_lost_tail``
   * - 18
     - The final ACK of a message is lost while both its PSNs are received but not yet
       written. Every expiry finds nothing to resend, so the QP migrates to a dead
       standby path and fails although the partner completed the message.
     - high
     - An expiry that finds every outstanding PSN received but ackPSN behind sends a
       probe, which the responder answers with an ACK.
     - ``case_empty_expiry_probe``
   * - 19
     - A QP blocked on receive credit counts a retry at the expiry that sends its first
       probe, so it survives one loss fewer than a QP with data outstanding and can
       fail with its path alive.
     - medium
     - A credit probe counts a retry only while the previous probe is unanswered.
     - ``case_probe_retry``

   * - 20
     - With the deadline of the last advancing ACK kept across a later send, a QP that
       sends into a dying path 17 to 37 us after that ACK finds the send young at its
       first expiry. The expiry counts no retry, and the QP migrates a whole RTO late.
     - high
     - A young verdict moves the deadline to one RTO after the young job instead of by
       a whole RTO, and the failover bound runs from the later of the last advancing
       ACK and the first send after it. Restarting the deadline at every send with
       nothing outstanding was tried first and made ``ref_failover`` 7 us slower.
     - ``retx`` unit test (rule 3 deadline after the young job)
   * - 21
     - At full load most QPs have nothing outstanding when their path dies. Each learns
       of the death only at its next DRR turn, up to 174 us later with 64 QPs, and
       resumes up to about 317 us after the death.
     - high
     - Not fixed. A failed route shared among QPs is not built. The bound is specified
       from the QP's first send into the dead path, and the miss measured from the death
       is a known issue.
     - ``ref_failover_64`` checks the bound from each QP's deadline and prints the time
       from the death
   * - 22
     - A QP whose retry count was left at the limit by the migration fails at the first
       lost packet on the new path, with that path alive.
     - high
     - The migrating write clears retry_count and probe_pending, as the RTL already
       did. The rule is now written down.
     - ``retx`` unit test (retry count 0 after the migration)
   * - 23
     - Only the final ACK is lost, the migration resends the acknowledged PSN, and the
       partner's ACK carries ePSN equal to next_psn. The catch-up range from ePSN to
       next_psn - 1 is inverted.
     - medium
     - Catch-up queues a range only when ePSN is before next_psn. The RTL already had the
       guard, and the rule is now written down.
     - ``retx`` unit test (migration with everything received)
   * - 24
     - A pause of 1 us over the migrating visit moves the deadline by an RTO, so the QP
       resumes 37 us late. A pause over any earlier visit costs the same.
     - medium
     - The migrating visit ignores the pause, and its resend waits in the scheduler. Not
       fixed for the earlier visits, because revisiting every paused QP each bucket
       costs more wheel time than 1,024 QPs leave.
     - ``retx`` unit test (migration under pause)
   * - 25
     - A QP blocked on credit whose previous probe was answered counts no retry at the
       first probe after its path dies, so it migrates one RTO later than a QP with data
       outstanding.
     - medium
     - Not fixed. Counting every probe makes a credit-blocked QP survive one lost answer
       fewer, which case 19 and its test rule out.
     - ``case_probe_retry`` (the rule that causes the delay)
   * - 26
     - The scheduler's deficit RAM, the rate ceilings and the transmit job queue, each
       within budget alone, come to 160.53 KB together (161.15 KB on the measured base).
     - high
     - The job queue moves to flops (14 x 285 bits, 3,990 bits) and adds no macro. The
       deficit RAM (1,024 x 16, 2 KB) and the ceiling RAM (1,024 x 16, 2 KB) stay, for
       159.27 KB by the table.
     - ``make synth`` (RAM total)
   * - 27
     - A doorbell or ACK wake of a flushed QP cancels the release that the flush marked
       while a read-ahead was in flight, so the chain is never freed and ERROR to RESET
       is refused for ever.
     - high
     - Only a wake of a QP in RTS cancels a release, and a landing frees the chain
       whenever the QP is not in RTS.
     - ``sched`` unit test (flush while a read-ahead is in flight)
   * - 28
     - A continuation pick after the path manager writes ERROR issues a job, which is
       appended after the in-flight flush walk, so flush_done is never set.
     - high
     - Every pick, landing and wake checks RTS under its lock and, out of RTS, does what
       the flush op does and issues nothing. The pick already checked, and the rule is
       now written down for every op.
     - ``sched`` unit test (flush of a QP in its turn)
   * - 29
     - A carried deficit of up to the quantum plus an MTU lets one job reach twice the
       quantum, which overruns the migration resend budget.
     - high
     - A job takes at most the quantum's worth of full packets, and the rest of the turn
       is spent in further jobs.
     - ``sched`` unit test (deficit carry)
   * - 30
     - With two WQEs read ahead and the turn ending when the chain runs dry, a QP with
       4 KB WRs gets 8 KB a round against 64 KB, and with more than 40 heads no QP
       reads ahead.
     - medium
     - Three WQEs are read ahead, and a QP whose chain runs dry keeps its turn and
       returns to the head of the ready list when the read lands. The text states the
       WR sizes and QP counts for which the share holds.
     - ``sched_drr_fair``, ``sched_drr_fair_q4096``, ``sched_drr_fair_loss`` and the
       mixed WR size test
   * - 31
     - A paced QP that comes off the wheel with nothing outstanding restarts from one
       packet of tokens and sends a quarter of its rate.
     - medium
     - Only a doorbell or ACK wake restarts the bucket, as the RTL already did. A QP
       off the wheel keeps its refill.
     - ``sched_pace_256``, ``sched_pace_200g``, ``sched_pace_100g``
   * - 32
     - Every wake of a paced QP also reads a WQE ahead, which is freed at the park, so
       256 paced QPs need 9.2 million WQE reads a second against 6.7 million.
     - medium
     - Paced QPs read no WQE ahead, so the wakes need 4.6 million reads a second.
     - ``sched_pace_256``
   * - 33
     - The 127.5 us hold on a reopened QP's first wake holds only for a link on the
       wheel. A link on the ready list is reached after up to one round of the list.
     - medium
     - A flush of a QP parked on the pacing wheel sweeps the wheel, so the stale link
       is reached within microseconds, and the other parked QPs are parked again after
       one WQE read each. ERROR to RESET waits for none of it.
     - ``sched_flush_parked`` (the reopened QP sends 0.5 us after its doorbell),
       ``sched`` unit test
   * - 34
     - The text puts the deficit words into the link RAM's macros, which have 6 spare
       bits a word, while the RAM table adds four macros.
     - low
     - The text now says four more macros.
     - None needed

   * - 35
     - A read error found while a flush of the same QP waits at the builder puts the QP
       on the failed list, no later flush removes the entry, and the reopened QP never
       sends again. Nothing bounds the list.
     - high
     - No report while a flush of the QP waits at the builder or the QP is already
       failed (as the RTL did), and a read error on a QP already in ERROR gets a flush
       for the builder alone, which removes its entry. The filler now takes a packet
       only while it holds fewer packets than the list has free entries.
     - ``tx`` unit test (read error under a pending flush, then the QP sends again)
   * - 36
     - A resend waits behind 56 KB of committed payload, an ACK covers it and its send
       CQE is written, firmware unmaps the buffer, and the late read returns SLVERR. The
       read error fails a healthy QP.
     - medium
     - A covered packet is dropped without a report whatever its payload. Every other
       read error on a resend now goes to the path manager with its PSN, and one that
       the QP's own acked_psn covers is dropped and counted (counter 25), so the QP stays
       in RTS. A resend cut after another QP's ACK can still reach the wire as a
       duplicate, which stays a known issue.
     - ``tx`` and ``path`` unit tests, ``edge_covered_resend_error``
   * - 37
     - The migration budget still counts 40 KB of committed payload ahead of the urgent
       resend.
     - medium
     - The row counts 64 + 64 + 56 KB (7.4 us), the total is 9.6 us, and about 26 more
       migrations fit in a bucket.
     - ``ref_failover``, ``ref_failover_64``
   * - 38
     - The stated flush delay leaves out the reads of the QP's own job, up to 128 KB
       with the largest quantum.
     - medium
     - The bound now counts the cap plus the largest job at the rate of 16 tags, plus
       one memory latency (about 6 us).
     - ``tx`` unit test (flush in the middle of a 32-packet job)
   * - 39
     - WRs of 4,096 bytes that start off a 4 KB boundary take two reads each, so the
       tags, not the cap, limit them to about 175 Gb/s at 1.5 us of latency.
     - low
     - The text states when the tags limit. No tag is added.
     - No test yet
   * - 40
     - The interface text "a cut that RATE_MIN would hold above the ceiling sets the
       ceiling" can be read as rewriting the stored ceiling of a QP opened below
       RATE_MIN.
     - low
     - The text now says that such a cut sets the rate to the ceiling. The ceiling is
       written once per open and never changed by a cut.
     - ``path`` unit test (QP opened at 0x0200 under RATE_MIN 0x0400)
   * - 41
     - A QP blocked on credit for a long time loses a probe or its answer now and then.
       If answered probes never cleared retry_count, three such losses over milliseconds
       would migrate it off a working path, and three more would put it in ERROR.
     - high
     - An accepted ACK with nothing outstanding clears retry_count (the RTL already did
       this), and one that answers a probe now also counts as progress, which clears
       paths_tried.
     - ``retx`` unit test (answered probe clears the count and reports progress)
   * - 42
     - A held frame for a migration at its deadline is staged after its release was
       forgotten (a pause over the deadline), and nothing ever ends the hold. After four
       such frames no QP can migrate.
     - high
     - Migration at the deadline is not built (see case 45), so no frame is held.
     - not applicable
   * - 43
     - A paused resend holds retransmit slots at the scheduler, the range queue stays full
       for the whole pause, and deferred visits of an unpaused QP on a dead path push its
       migration 170 us late.
     - high
     - A paused resend is set aside and holds no slot (case 73), so the range queue
       drains, and a visit waits for room without counting its retry. The earlier fix,
       a retry counted without its resend after half an RTO, is gone.
     - ``retx`` unit test, ``edge_pause_isolation``, ``edge_queue_full_retry``
   * - 44
     - Only four migrations can be prepared at once, so the fifth of eight QPs with the
       same deadline misses the bound.
     - medium
     - Not applicable, because migration at the deadline is not built.
     - not applicable
   * - 45
     - A QP on its last path prepares a held frame for a path that does not exist and
       takes one of the four places. Four held 4 KB frames fill all 16 staging pages and
       stop the line for up to 9.5 us. The scheduler's path check drops the prepared
       piece itself.
     - medium
     - Migration at the deadline is withdrawn. The hold needs a staging reserve, a
       notice for every held piece that never becomes a frame and exemptions in the
       scheduler and the builder, all in units that are being reworked. The migrating
       visit stays MIGRATE_LEAD ahead of the deadline, a known issue.
     - ``ref_failover``, ``ref_failover_64`` (the bound as today)
   * - 46
     - The third expiry runs more than 31 us late after a full queue, past the time of the
       migrating visit, and the text does not say where that visit goes.
     - medium
     - The wait is capped at half an RTO after the deadline (case 43), and every link whose
       bucket has passed goes to the next bucket, as the RTL already did.
     - ``retx`` unit test (full queue, wait and cap)
   * - 47
     - A late expiry keeps a deadline only RTO_LEAD ahead, so the next expiry counts the
       late resend as unanswered before it can be answered, and resends it again.
     - medium
     - The exception now applies when the next deadline would be less than half an RTO
       ahead.
     - ``retx`` unit test (expiry after a long pause)
   * - 48
     - After XON with 65 QPs of one priority due, the last resend leaves 18 us or more
       after XON, and stack order leaves no bound on which QP is last.
     - medium
     - The paused lists are FIFOs, and the bound after XON is stated for up to 8 QPs of
       a priority, with what each further QP adds.
     - ``retx`` unit test (expiries under pause, visit order after XON)
   * - 49
     - Deferred visits are walked again in every bucket, so with 200 deferred QPs the
       wheel falls 12 us behind, and a migrating visit behind them is late.
     - medium
     - Deferred QPs wait on a FIFO wait list, and one is visited again for each time the
       range queue has room. The wheel never walks them in a bucket.
     - ``retx`` unit test (full queue, wait and cap)
   * - 50
     - Rule 1 ignores the retransmit mark, so the first expiry resends a PSN that SACK
       recovery resent less than a round trip before, which costs 1/16 of random losses a
       second resend at full quanta.
     - medium
     - The first expiry after an advancing ACK starts at the mark when it is past ePSN,
       and sends a probe when nothing is left. The cut to the packet at ePSN of later
       expiries ignores the mark, so a lost SACK resend is still recovered.
     - ``retx`` unit test (expiry after a SACK resend), ``ref_loss_perf``
   * - 51
     - A last ACK lost in the fabric costs a resend of the PSNs it covered, like an ACK
       dropped in the control FIFO.
     - medium
     - No change. The resend target is for data loss, and the text now says so. Sending
       each last ACK twice would cost one more operation per WR at both ends.
     - ``ref_scale_1024`` (data loss only)
   * - 52
     - The operation cost was counted with three decision stages, where the manager has
       four.
     - low
     - Corrected to 8 cycles on a hit and about 10 on a miss.
     - ``ref_scale_1024`` (measured operation count and busy time)
   * - 53
     - The link engine could rewrite a QP's link before the walk has read it, which cuts
       the rest of the detached list off the wheel.
     - low
     - A walk reads the link of the QP it is about to visit before the visit starts. The
       text now says so.
     - ``retx`` unit test (three QPs in one bucket, the first deferred)
   * - 54
     - Rule 3 took a QP whose old PSNs had all arrived but were not acknowledged, so a
       second job sent after the first held the migration back by the gap between them.
     - medium
     - Rule 3 applies only when every outstanding PSN is young, and rule 2 counts a retry
       when every old PSN is known received.
     - ``retx`` unit test (old PSNs received, young job outstanding)
   * - 55
     - A QP blocked on credit needs five expiries to migrate, one more than a QP with data,
       so it resumed an RTO late (case 25).
     - medium
     - Its bound starts at its first unanswered probe, and a credit probe moves the
       deadline to now plus rto_us, so the migrating deadline falls 151 us after that
       probe at RTO 40 us.
     - ``retx`` unit test (credit probe deadline)
   * - 56
     - The argument that the transmit builder cannot both leave at the deadline and meet
       4 RTO + 1 us costed its held frame with the 12 us lead and 64 KB jobs. With a
       6 us prepare lead and 16 KB jobs the hold is about 3 us, two frames at most.
     - high
     - The architecture now describes that third design and its costs. It is not built.
     - ``ref_answer_before_migration``
   * - 57
     - The time for new data ahead of a migration resend is 6.7 us in two places and
       7.4 us in the budget table, and the example's total is 8.9 us against 9.6 us.
       Counted in frames of 4,096 bytes the term is 7.8 us, which puts the 10 us claim
       for resends after XON at 10.2 us.
     - medium
     - Not fixed. The figures stand as written.
     - ``ref_failover_64``, ``ref_pause_expiry`` (measured, within their bounds)
   * - 58
     - With the migrating visit at RTO_LEAD, ``ref_failover_64`` gave 172.7 us, 15.7 us
       after the visit, against the table's 9.6 us.
     - medium
     - Not fixed. That run was made on an earlier RTL, and the missing term has not been
       traced.
     - No test yet
   * - 59
     - The tolerance of about 26 migrations a bucket leaves out each migration's own
       0.17 us packet. It is about 20.
     - low
     - Not fixed in the text.
     - No test yet
   * - 60
     - Any design that leaves at the deadline fits only two or three 4 KB first packets
       in the 1 us, and the spacing of deadlines shrinks with DRR_QUANTUM.
     - medium
     - Stated with the third design. The number of deadlines per bucket in
       ``ref_failover_64`` has not been measured.
     - No test yet
   * - 61
     - The needs listed for the first design include a flush exemption, which would be
       wrong, and a notice for held pieces, a path exemption and an output lane, which
       can be avoided.
     - low
     - The list is gone from the architecture with the first design's costing.
     - No test
   * - 62
     - With 1 us of slack, the bound holds only from where the specification starts it
       (the last advancing ACK or the first send after it), not from the path's death.
     - low
     - The start point is stated in ``doc/interface.rst`` and beside the README's
       figure.
     - ``ref_failover``, ``ref_failover_64``
   * - 63
     - The context cache's new port holds give a ready from flops alone, but the reset rule of
       the context store asks for its readies to be low in every cycle of a reset,
       including the first, when the hold flops still show empty.
     - low
     - The ready is high only while the hold is empty, the sweep is over and ``i_rst_n`` is
       high, so it depends on flops and the reset alone.
     - ``ctx`` unit test, which fails on any ready or response in a cycle of a reset
   * - 64
     - With the holds (and in the arbiter before them), a port whose QP is locked at its round-
       robin turn can be passed over again and again by another port that locks the same
       QP after each of its write-backs. The protocol model of the cache found the run.
     - medium
     - Requests for one QP leave their holds in the order they were taken (age bits among the 8
       request holds). This rule was added after the review of the holds and
       reviewed on its own (cases 65 to 67).
     - ``make model`` (the cache model fails its serve bound without the rule), ``ctx`` unit
       test (no request of a QP answered ahead of one taken earlier)
   * - 65
     - Requests for one QP taken in the same cycle are ordered by the round robin, so a request
       can wait for the lock of a request that is not older than it, and the wait bound
       stated for the cache counted only older requests.
     - medium
     - The bound now counts the requests taken before it or in the same cycle, at most 8 write-
       backs. The wait stays finite, so the design is unchanged.
     - ``make model``, ``ctx`` unit test
   * - 66
     - No number bounds the time a request can spend in its hold, and nothing asserts one, so a
       regression that brought the starvation of case 64 back would show only as a slow
       test.
     - low
     - Not fixed. The architecture says that no assertion bounds the wait in the hold.
     - No test
   * - 67
     - Two sentences of the cache section contradicted the age rule (a pick "as among offers
       that waited at the ports", and a request for a locked QP that waits "while the
       other ports go on").
     - low
     - Both sentences rewritten.
     - No test
   * - 68
     - Paced rates that add up to the line or more keep the paced queue non-empty at every
       pick, so the ready list is never served and unpaced QPs stop.
     - high
     - After 8 picks in a row from the paced queue while the ready list holds QPs, the next
       pick goes to the ready list. Strict alternation was tried first and left 36 paced
       QPs of ``sched_pace_256`` off their rate.
     - ``sched`` unit test (run of at most 8, a copy without the limit fails),
       ``sched_pace_256`` (every paced QP within 3%, a known failure)
   * - 69
     - A paced QP that ends a turn on a write-with-immediate can be served again from the paced
       queue before the partner has completed the immediate, and a slow B response then
       leads to a needless resend.
     - medium
     - Only a paced QP with every PSN acknowledged joins the paced queue. Any other goes to the
       tail of the ready list.
     - ``sched`` unit test (a copy without the condition fails)
   * - 70
     - A packet that fills a gap releases up to 4 held receive CQEs at once, and receive CQEs
       drain only at the CQE writer's 8 writes in flight, so a few such fills fill the
       event slots, stall placement for microseconds and make the receive buffer drop.
     - medium
     - The CQE writer gathers consecutive CQEs of one CQ into bursts of up to 8 beats with 80
       outstanding, and the completion unit serves a run of up to 6 events of one QP under
       one lock. The slots are sized again for gap fills, with the target time of a 100-
       completion fill. Fills beyond the 56 free payload entries still hold the responder
       for a write latency (case 94).
     - ``case_gap_fill_100``, ``case_cqe_burst_wrap``, ``cmpl`` unit test (bursts, rate at
       1.5 us)
   * - 71
     - EV_PLACED was used in the sizing of the event slots but defined nowhere.
     - low
     - The responder's events of every packet kind are listed, and only receive CQEs and QP
       errors carry a payload.
     - ``fv_cmpl``, ``make formal``
   * - 72
     - Each bitmap holds only 4 immediates, so a write-with-immediate beyond the 4th above a
       gap is dropped and resent. With few QPs of small write-with-immediates one fabric
       loss costs about 32 resends, against 1.05 per loss.
     - high
     - Held immediates are pooled: 256 entries that every bitmap shares with no limit per
       bitmap, in the 2 KB macro of the old store, released in PSN order by a walk over
       their tags. An immediate is dropped only when the pool is empty, counted in counter
       26. 1 KB write-with-immediates at 1% loss can still empty it (case 90).
     - ``ref_loss_imm_4k``, ``case_gap_fill_100``, ``case_imm_pool_exhaust``, ``resp`` unit
       test, ``fv_resp`` and ``fv_resp_held`` (``make formal``)
   * - 73
     - With the half-RTO give-up gone, a 17th paused resend that finds the set-aside table full
       holds the head, and a dead path of another priority never fails over while the
       pause lasts.
     - high
     - A paused resend never holds the head while another resend waits. With the table full it
       is dropped, and the retransmit manager moves the QP's mark back to its PSN (a
       locked roll), so its next ACK or expiry resends it. An expiry taken more than a
       quarter of an RTO late moves the next deadline to at least three quarters of an
       RTO after itself.
     - ``edge_pause_isolation``, ``edge_queue_full_retry``, ``retx`` and ``sched`` unit tests
       (the table-full drop only there)
   * - 74
     - XON windows shorter than a WQE read: each expiry taken at XON counts a retry while its
       set-aside resend never reaches the wire, so a QP on a working path migrates and
       ends in ERROR.
     - high
     - Fixed in part. An expiry taken while a resend of its QP is set aside sends nothing and
       counts nothing. An expiry that falls due while the resend is between the table
       and the wire still counts, and this is listed among the known issues.
     - ``retx`` and ``sched`` unit tests. No test runs a storm of short XONs
   * - 75
     - A QP reset and opened again, on another priority or with a shorter RTO, while its old
       link on the RTO wheel is still threaded has no timer until that link is reached,
       without bound on a paused priority.
     - high
     - A QP whose link request finds its old link threaded goes into a 4-entry table and is
       visited once a microsecond until the walk reaches the old link. Beyond 4 at once
       the old bound (up to 255 us, or XON of the old priority) stands and is listed. The
       table has since given way to a bit per QP with no limit (case 117).
     - ``retx`` unit test, ``edge_flush_under_xoff``. No top-level test reopens a QP on another
       priority
   * - 76
     - An expiry at XON and a set-aside resend of the same QP both send the packet at the
       partner's ePSN.
     - low
     - Fixed by the rule of case 74. The set-aside resend stands for the expiry.
     - ``retx`` unit test
   * - 77
     - An expiry before the migrating one that was taken late leaves its resend less than three
       quarters of an RTO before the migrating expiry, against the text.
     - medium
     - The gap is stated from the time the expiry before was due. A late expiry moves its next
       deadline to at least 3/4 RTO after itself, so the resend still has at least 3/4
       RTO less the lead (20 us at RTO 40 us).
     - ``edge_migrating_lead``, ``retx`` unit test. The late case has no top-level test
   * - 78
     - In go-back-N mode the catch-up after an unanswered expiry and a sequence NAK for the
       same gap both resend the window.
     - medium
     - An accepted NAK clears the catch-up, whose range it stands for. An ACK taken before the
       NAK still resends and the NAK resends again, as any sequence NAK does, and the
       text says so.
     - ``retx`` unit test (catch-up on an ACK). No test of the race
   * - 79
     - Below an RTO of 12 us the migrating expiry's lead, bounded by RTO/4, is shorter than
       RTO_LEAD, so it fires later than an ordinary expiry (at its deadline from RTO 1
       to 3 us).
     - low
     - Not changed, because the lead must never exceed a quarter of the RTO. Stated, with no
       target at such RTOs.
     - No test
   * - 80
     - A resend marked covered by the transmit builder whose read then fails could be counted
       in counter 24, counter 25, both or neither.
     - low
     - Counter 24 takes it, and counter 25 counts only read errors of unmarked resends that the
       path manager finds covered.
     - ``tx`` and ``path`` unit tests, ``edge_covered_resend_error``
   * - 81
     - The append and RTO arm of a pick that goes on into a WQE already read are held until the
       repick's context request is taken. If another unit locks the QP in between and
       writes ERROR, the in-flight tracker can take the flush before that append, and
       the started WR would be neither completed nor flushed, with its table entry
       leaked.
     - high
     - No fault in the RTL, a gap in the text. The tracker drops an append or free whose QP is
       in ERROR, and its flush completes every WR from sq_done up to sq_pi, started or
       not, so the WR is flushed and no entry leaks. The rule is now in the flush table.
       The hold was also narrowed to a pick that arms the RTO and goes on into a WQE
       already read.
     - ``sched`` unit test (the append offered only after the repick's context). No test forces
       a flush into the hold, and no run reaches the tracker's drop
   * - 82
     - Paused QPs that each read one WQE ahead can fill the read-ahead share of the WQE slots,
       leaving a priority that still sends with about a third of its rate during the
       pause.
     - medium
     - Fixed in part. A paused pick reads ahead only while no job has been sent for 256 cycles,
       and never more than one WQE. A priority that starts sending after the paused QPs
       have read ahead still finds one slot held by each of them until XON, and this is
       listed among the known issues.
     - ``sched`` unit test (a paused QP reads exactly one WQE ahead). No test runs the two-
       priority case
   * - 83
     - Requests taken 2 cycles apart can still answer in consecutive cycles when one waits
       in the cache's request hold behind a miss. With a skid that spaces the captures 2
       cycles apart, the third of three such responses is captured 2 cycles late and its
       write-back comes 9 cycles after its response, past the 8 that every lock must meet.
     - high
     - In the pipeline design, which is not built: every response is captured in the cycle it arrives, into its own op table entry,
       and the job stages, decisions and queues after them take one op a cycle. The
       write-back is offered 7 cycles after every response.
     - No test yet, because the pipeline is not built
   * - 84
     - tsh_wqe frees the slot of a failed or FLUSHED burst result, and the scheduler's
       landing rule, which did not look at the status, freed it again or linked it into a
       chain, where a pick could send from a slot already handed to another QP.
     - high
     - In the pipeline design, which is not built: the WQE unit alone frees a slot whose result is not OK. The scheduler never links
       or frees it and only counts the result against the burst.
     - No test yet, because the pipeline is not built
   * - 85
     - A park whose wait is formed before a slot boundary and pushed after the splice of
       that slot's bucket would wait a whole turn of the wheel.
     - medium
     - In the pipeline design, which is not built: no fault. The bucket is formed at the push from the wheel's current slot, which
       moves on only with the splice of the due bucket, so a park always lands in a bucket
       not yet spliced. The text now says so.
     - No test yet, because the pipeline is not built
   * - 86
     - The hold on the append and arm queues after a repick ended only at a request for
       the same QP or an idle pipeline. Paced picks reserving the queues could stop the
       repick and every other pick, for microseconds behind a stream of wakes.
     - medium
     - In the pipeline design, which is not built: the hold also ends 16 cycles after it began.
     - No test yet, because the pipeline is not built
   * - 87
     - The text named one op every 2 cycles and also 4 ops in 11 cycles, and a 2-entry job
       queue limited picks to one every 5.5 cycles.
     - medium
     - In the pipeline design, which is not built: the job, append and arm queues hold 4 entries, so picks are limited by the locks
       alone. The text states the rate the structure gives (one locked op every 2.75
       cycles) and why 4 locks of 10 cycles cannot give one every 2. The filed rate is
       listed as not met.
     - No test yet, because the pipeline is not built
   * - 88
     - The 64-QP read-ahead case needed about 96 landed slots beside 30 being read, and
       with bursts gated by the 16-slot reserve every fetch would fall to one WQE. The
       specification, the Send path and the Paced queue figures still described reads of
       three WQEs ahead at 1.2 us.
     - medium
     - In the pipeline design, which is not built: a fetch op of an unpaced QP always asks for a whole burst, which the WQE unit holds
       until its slots are free, and only read-ahead waits for the reserve. The text
       gives the slot budget and leaves the 64-QP figure to the measurement. The
       specification keeps the three WQEs that the built sequencer reads ahead.
     - No test yet, because the pipeline is not built
   * - 89
     - The WQE fetch budget used 1.2 us a read and left out that read-ahead waits for 16
       free slots. At the measured 1.35 us, 8 tags give 23.7 million WQEs a second in
       bursts of 4, 7% above the 22.1 million 1 KB WRs of the line, and with read-ahead
       bursts alone only about 10 landed WQEs fit beside the 30 being read.
     - medium
     - The text uses 1.35 us, states that the bursts must average 3.73 WQEs, that a landed
       WQE may wait about 1.2 us on average with 26 slots left, and that only read-ahead
       waits for the 16 free slots while a fetch-op burst waits in the fetch register for
       its own. A longer backlog of landed WQEs runs 1 KB WRs below line rate.
     - ``wqe`` unit test (bursts of four, failures inside a burst, ring and page ends). No
       top-level test, because the built scheduler asks for one WQE at a time

   * - 90
     - 1 KB one-packet write-with-immediates at 22 million a second hold about 286 entries over
       one 13 us gap. With two QPs at 1% loss, a lost resend keeps one QP's entries until
       its RTO while the other keeps opening gaps, so the pool stays empty for most of the
       RTO and 150 to 250 immediates are dropped and resent, near 3 resends per loss.
     - high
     - Not fixed. The hold time is worked out with the WQE read and the committed payload reads
       (13 us), and 4 KB write-with-immediates stay within the pool even with a lost resend.
       A larger pool needs RAM that the budget does not leave, and a faster resend of a
       lost resend is a change to selective recovery. Listed among the known issues.
     - ``ref_loss_imm_4k`` for 4 KB. No test runs 1 KB write-with-immediates under loss
   * - 91
     - A flush taken while a gap fill streams its held completions could put receive CQEs after
       the QP error CQE, or free entries still in the release set a second time.
     - medium
     - The release is part of its packet's job, and the responder takes no flush until it
       ends, so EV_QP_ERROR follows the last held completion and EV_PROGRESS. The wait is
       stated (about 260 cycles for 255 completions, more while event slots are full).
     - ``resp`` unit test (a flush offered during a release)
   * - 92
     - The order of the drop causes of an out-of-order write-with-immediate (RNR, no bitmap,
       empty pool) was not given, and they differ in the NAK, the counter and the receive
       slot.
     - low
     - The order is stated: region, receive slot, bitmap, pool. A pool drop uses no slot and
       sets no bit.
     - ``resp`` unit test (a write-with-immediate with no slot posted while the pool is empty)
   * - 93
     - The release's minimum search over 256 8-bit offsets needs four compare levels in each of
       its two stages, against one compare a stage.
     - low
     - The search is gone. The release walks the PSNs one a cycle, and each stage holds one
       8-bit equality, a 16-bit encode or the group select. It is also faster, one
       completion a cycle.
     - ``resp`` unit test (100 released, 148 to 153 cycles from the filling packet's take to
       its EV_PROGRESS with placement ready three cycles in four). ``make synth`` has not
       timed it yet

   * - 94
     - A gap fill of about 250 held completions, usual for 1 KB write-with-immediates at 22
       million a second, keeps the responder waiting for slots for the filling packet's write
       latency and more, 1.7 us at 1 us and 2.2 us at 1.5 us, so the receive buffer drops 10
       to 22 packets a fill at full line rate, far past the resend ratio.
     - high
     - Not fixed. Held completions would have to stay in the pool until due, with the
       completion unit reading and freeing them, which needs a second reader on the pool RAM.
       The limit and the figures are stated (Gap fills) and listed among the known issues.
     - ``case_gap_fill_100`` covers 100. No test runs a fill of 250
   * - 95
     - In a gap fill every receive CQE found the writer free and left as a lone burst, so
       101 CQEs hit the 80-burst limit and the last one waited a second write latency.
     - medium
     - A group is not issued while the CQE behind it is about to join it, so the runs of the
       sequencer form bursts of up to 6 and a 101-CQE fill takes about 17 bursts.
     - ``cmpl`` unit test (bursts of 1 to 17 entries), ``case_gap_fill_100``
   * - 96
     - The new queues were thought to push the ``make synth`` RAM figure over 160 KB, whose
       margin is 0.11 KB and not 0.73 KB.
     - high
     - No change to the design. ``make synth`` counts only the flop arrays of the RAM
       wrappers, and every new array is a ``tsh_fifo`` or registers. Where each array lives
       and its bits are now stated.
     - ``make synth`` (run at integration)
   * - 97
     - At 1.5 us of write latency 1 KB write-with-immediates at 22 million a second need 67
       event slots and 42 placement bursts, against 64 and 32.
     - medium
     - The slots grow to 72 (64 in the completion unit) and the failing-B FIFO to 148.
       Placement's 32 bursts stay, and the receive bound at 1.5 us (16.7 million unaligned
       packets a second) is stated and listed among the known issues.
     - ``cmpl`` unit test (rate at 1.5 us). No test runs the receive path at 1.5 us
   * - 98
     - After an error response to a CQE burst firmware waits forever on an entry that is
       never written, and the rules for an MSI, for earlier bursts and for the flush of a QP
       whose error CQE was lost were wrong or missing.
     - medium
     - The interface states the recovery (quiesce, then every entry below PI with the old
       phase was lost), limits the MSI and visibility rules to bursts that returned OKAY,
       states that the flush does not wait for the error CQE's response, and the ARM row
       speaks of bursts.
     - ``cmpl`` unit test (an error response on a burst of 8). No test runs the recovery
   * - 99
     - Send completions come from the in-flight tracker one per lock, about 7 cycles apart,
       so they form no runs and the sequencer load was understated.
     - low
     - The load is restated, 73% of the cycles on hits, and the limit at 1,024 QPs, where
       most accesses miss (about 18 million completions a second each way).
     - ``cmpl`` unit test (send completions 7 cycles apart)
   * - 100
     - Ports still gave 32 outstanding writes, so a memory sized from it would stall CQE
       bursts.
     - low
     - Ports gives 116 writes on AWID 0 (32 placement, 80 CQE, 4 MSI).
     - None needed
   * - 101
     - Flush done compares one count of written CQEs with the count formed up to the
       QP's last CQE. If CQEs of another CQ could get their B responses ahead of an
       earlier CQE of the QP, the count would be reached early and ERROR to RESET
       accepted with a completion of the QP still on its way.
     - medium
     - No change to the design. The writer keeps formed order across CQs (a CQE joins
       only the newest group, groups leave oldest first), which is now stated and
       asserted (``a_issue_oldest``, and ``a_fv_cqe_formed_order`` on every CQE).
     - ``cmpl`` unit test and ``fv_cmpl`` (every flush-done write-back checked against
       the write responses of the QP's CQEs), ``done_after_written`` in the proof
   * - 102
     - While the done queue is full the sequencer forms no CQE. If the writer held a
       partial burst for more entries of its CQ, the head's count would never be
       reached.
     - low
     - No change to the design. A group waits only for a CQE already in the stage
       behind it, so the last partial burst leaves. Stated under Flush done.
     - ``cmpl`` unit test (20 flushes within one write latency, the done queue full)
   * - 103
     - Under quiesce a QP whose ACKs are dropped still counts retries at its expiries and,
       on its last path, fails and writes error CQEs and an MSI some RTOs after
       STATUS.idle read 1. The migrating expiry is not parked under a pause.
     - high
     - Quiesce reaches the retransmit manager as a pause of every priority, and its
       expiry rule parks the migrating expiry too while quiesce is set.
     - No test yet
   * - 104
     - Idle terms taken from another unit's output valid and ANDed at the top cross two
       units in one cycle and make the hand-off argument depend on each unit's internal
       timing.
     - medium
     - Every ``o_idle`` is a register of its own unit's state and output valids, and the
       register port registers the AND once more. STATUS.idle lags by two cycles.
     - ``regs`` and ``mem_mux`` unit tests, ``quiesce_ack``
   * - 105
     - ACK frames of a paused priority queued in the transmit builder would hold
       STATUS.idle at 0 for the whole pause.
     - low
     - The transmit builder's idle counts jobs, payload reads and staged data frames only.
     - No test yet
   * - 106
     - A qp_modify command written between a STATUS read of idle 1 and the reset of the
       engine runs into the reset.
     - low
     - The interface says that firmware writes no command in that interval, and a read
       after the command's write response shows idle 0.
     - ``regs`` unit test
   * - 107
     - Every good frame also needed one of 16 descriptors, so the 32 KB receive buffer was
       full at 16 frames: 32 back-to-back 103-byte writes lost 10, and 29 QPs sending one
       16-byte write each lost 6 or 7 and were never acknowledged.
     - high
     - Descriptors take one of 8 queue places and, behind them, a line of the buffer
       before their payload. The interface counts the buffer in lines, so a burst that
       fits passes at any rate.
     - ``rx`` unit test (the five bursts of the case, and a full buffer of 4 KB frames),
       ``case_gap_fill_100``
   * - 108
     - A descriptor kept in a line costs the buffer RAM a write and a read, so small
       frames can no longer drain at line rate.
     - low
     - The RAM schedule is stated. Descriptors in the queue cost nothing, so while the
       responder keeps up the buffer drains from 211 bytes of payload as before, and from
       836 bytes when every descriptor is in a line.
     - ``sched_perf_mtu1024``, ``sched_perf_imm_1k``, ``sched_perf_write_1k`` (figures
       unchanged)
   * - 109
     - The descriptor queue and the boundary FIFO form credit loops with placement's
       frees, and nothing checked them.
     - low
     - Assertions on the line count (free, reserved and held lines make 512), on the
       queue places and on the descriptor lines held against the boundary FIFO.
     - ``rx`` unit test (boundary FIFO full)
   * - 110
     - A pending-free picker that always starts at the lowest QP lets a busy low-numbered
       QP hold off the frees, and so the send completions, of a high-numbered one.
     - low
     - The picker takes the first QP after the last one picked, in QP order.
     - ``retx`` unit test (round-robin order of three pending frees)
   * - 111
     - The orphan table holds 8 QPs, so a ninth QP that gets an RNR NAK while its timer
       runs resends up to 255 us late, as an RNR storm on a partner that is slow to post
       receives can cause.
     - low
     - Fixed by case 117: the orphan table became one orphan bit per QP.
     - ``retx`` unit test (RNR resends of QPs on the wheel). No top-level test runs more
       than 8 at once
   * - 112
     - Ordinary path events go on while a flush is held, and the text did not say why a
       migrating event that arrives meanwhile is neither lost nor passed.
     - low
     - The architecture states it: the migrating event waits in the one-entry event hold,
       and later events wait behind it in the retransmit manager's path queue.
     - ``path`` unit test (a migration held over a held flush)
   * - 113
     - A responder QP in ERROR whose one NAK is lost answers the sender's probes with
       ACKs at its frozen ackPSN, each of which clears the sender's retries, so the
       sender's QP never reaches its retry limit.
     - medium
     - A QP in ERROR sends no ACK. The responder drops its probes and data packets, and
       the acknowledgment unit drops every ACK that falls due for it, so only its NAKs
       leave.
     - ``ack`` unit test (a QP in ERROR)
   * - 114
     - With the ACK timer queue full during a pause, an owed frame gets no timer entry
       and waits for the QP's next packet, up to an RTO after XON.
     - low
     - Not fixed. The bound is stated beside the XON rule and among the README's known
       issues.
     - No test yet
   * - 115
     - Counter 23 counts RNR NAKs as they are queued while counter 14 counts NAK frames
       as they leave, so the two disagree while frames wait for XON.
     - low
     - The counter table says what each counts.
     - None needed
   * - 116
     - An RNR wait was linked RTO_LEAD ahead of its end, as an expiry is, and a wait that
       ended within RTO_LEAD resent at once, so the resend could leave before RNR_DELAY
       had passed.
     - medium
     - An RNR wait takes no lead. It is linked in the bucket of its end and found due
       only once the end has passed.
     - ``rnr_delay_resend`` and the ``retx`` unit test. No test yet sets RNR_DELAY
       below RTO_LEAD
   * - 117
     - A bit per QP for orphans makes every orphan a visit per microsecond, so an RNR storm
       on many linked QPs costs one context operation per QP and microsecond.
     - low
     - Accepted. The visits run after the due bucket and behind the bounded wheel turn
       below, and the cost is listed among the README's known issues.
     - No test yet
   * - 118
     - The ACK timer head and the RTO wheel steps were taken only when every other input
       was idle, so a steady stream of other QPs' reports or ACKs held them back for as
       long as it lasted.
     - high
     - Fixed in both units. In the retransmit manager a wheel step that ACKs, arms or
       rolls have passed over three times goes next. In the acknowledgment unit an
       input passed over its limit (four, and one for expiries) goes ahead of the
       others, so none waits more than seven operations. Both bounds are asserted.
     - The ``retx`` and ``ack`` unit tests, the ACK proof, ``ack_timer_under_load`` and
       ``ack_timer_bidir_6qp``
   * - 119
     - A receive doorbell waited for room in the register port's 4-entry credit queue,
       which the acknowledgment unit drained only when no report waited, so under a
       stream of small writes a doorbell and every access behind it were answered
       1,000 to 2,500 cycles after the address, against 256.
     - high
     - A credit request sets a bit per QP in the acknowledgment unit, which is ready in
       every cycle, so the queue drains one entry a cycle.
     - ``regs_db_answer_under_load``, ``regs_db_answer_mixed_64qp``, the ``ack`` unit
       test and the ACK proof (credit ready)
   * - 120
     - A WQE landing behind a released read-ahead chain was freed at once, and a wake
       between two landings (a credit ACK) cancelled the release with a gap in the
       chain. Every later landing missed the index expected next, and the QP waited for
       good with WRs not sent, so their send completions were never written.
     - high
     - Landings are linked while a release is pending, and only the last one frees the
       chain, so a cancelled release finds the chain whole.
     - ``sched`` unit test (a credit back between two landings of a released chain) and
       ``sched_small_wr_mix_settled``
   * - 121
     - Every expiry goes through the one timer input, which got one operation in five
       with reports and ackPSN changes full, so 48 QPs due at once beside 64 busy QPs
       were acknowledged up to 8.2 us after their packets.
     - medium
     - Expiries turn urgent after one pass, so they take every other operation under
       full load, and ackPSN changes are a bit per QP that any other operation of the
       QP clears. The interface states the allowance of the ACK bounds and what each QP
       due ahead adds.
     - The ``ack`` unit test, ``ack_timer_under_load`` and ``ack_timer_many_due`` (32 to
       48 QPs due within 1 us beside 8 busy QPs)
   * - 122
     - Credit requests ahead of reports let a storm of receive posts cut the report
       rate below the packet rate of 1 KB writes, so the receive buffer drops.
     - low
     - Reports go ahead of credit requests until a credit request turns urgent, since the
       credit bits already free the register port.
     - No test yet
   * - 123
     - A post that lands after its QP's credit operation is taken sets the bit again,
       so a second credit ACK with the same total follows, where the interface said
       posts share one.
     - low
     - The interface states that one more credit ACK with the same total can follow.
     - ``ack`` unit test (posts to 40 QPs, some twice)
   * - 124
     - A credit bit outlives a reset of its QP, so a QP opened again can send a credit
       ACK that no post of its new life asked for.
     - low
     - Accepted and stated in the interface. The ACK carries the new context's total.
     - No test yet
   * - 125
     - The README, case 118 and a comment still described the old order and a limit of
       three, and the architecture's bound of eight was loose.
     - low
     - The documents and comments give the limits and the bound of seven.
     - None needed
   * - 126
     - The unit test never made an input urgent, and the proof's depth of four
       operations reached no urgent input at the product's limit.
     - low
     - The unit test holds every input busy for thousands of cycles, and the proof's
       copy lowers the limits so that urgent inputs are reached.
     - The ``ack`` unit test and the ACK proof

Every covering test above passes except those that stand among the README's known
failures: ``sched_drr_mixed`` (case 30), ``sched_pace_256`` (cases 31, 32 and 68),
``case_gap_fill_100`` at seed 1 and with the busy phase alone (cases 70, 72, 94, 95 and
107), ``sched_perf_imm_1k`` and ``sched_perf_write_1k`` (case 108) and
``ref_loss_imm_4k_1qp`` at seed 1 (cases 72 and 90). Cases 39, 58 to 61, 66, 67, 79,
103, 105, 114, 117, 122 and 124 have no test, and cases 83 to 88 have none because the
pipeline they review is not built. Cases 21, 45, 56 to 60, 66, 90, 94 and 114 are not
fixed, cases 36, 70, 72, 74, 75, 82, 97 and 98 are fixed only in part, and all of them
stand among the README's known issues. Cases 24 and 25 are fixed by cases 48 and 55.
