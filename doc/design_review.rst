Design review
=============

The architecture was reviewed before any RTL by reviewers who had no part in it and
worked only from the requirements and the plan. They worked concrete cases through the
plan and recomputed its budgets. A second reading of the plan added cases 12 to 17, and the protocol models (``doc/protocol_models.rst``) added cases 18 and 19.
Cases 20 to 25 come from a review of the later recovery and migration rules, and cases
26 and 27 from the review of the QP_RATE ceiling.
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
     - The migrating write clears retry_count, young_hold and probe_pending, as the RTL
       already did. The rule is now written down.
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
     - The rate ceilings (1,024 x 16, 2.00 KB), the scheduler's exact deficit (1,024 x 16,
       2.00 KB) and the transmit builder's job queue (32 x 294, 1.26 KB), each within
       160 KB alone, together come to 160.53 KB by the RAM table and 161.15 KB on the
       measured base.
     - high
     - Not fixed by the rate change, because a ceiling held in fewer bits would not keep
       a QP at the rate that was written. With the ceilings alone ``make synth`` measures
       157.89 KB. The three can land together only once at least 1.15 KB goes
       elsewhere, for example the job queue in flops (at most 4,096 bits).
     - ``make synth`` after the merge
   * - 27
     - The interface text "a cut that RATE_MIN would hold above the ceiling sets the
       ceiling" can be read as rewriting the stored ceiling of a QP opened below
       RATE_MIN.
     - low
     - The text now says that such a cut sets the rate to the ceiling. The ceiling is
       written once per open and never changed by a cut.
     - ``path`` unit test (QP opened at 0x0200 under RATE_MIN 0x0400)

Every covering test above passes, and the run that covers case 26 waits for the merge.
Cases 21, 24, 25 and 26 are not fixed, or fixed only in part, and stand among the
README's known issues.
