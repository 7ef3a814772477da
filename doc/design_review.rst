Design review
=============

The architecture was reviewed before any RTL by reviewers who had no part in it and
worked only from the requirements and the plan. They worked concrete cases through the
plan and recomputed its budgets. A second reading of the plan added cases 12 to 17.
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
     - No test yet
   * - 2
     - A completion or ACK stamped before the writes of its packet are issued lets a CQE
       and an MSI reach firmware while part of the message is not yet in memory.
     - high
     - Every event a packet causes travels through placement's in-order queue and is
       stamped after the AW of the packet's last burst. ACKs carry ackPSN, which covers
       released events only.
     - No test yet
   * - 3
     - After a migration every resent packet is a duplicate, and its re-ACK goes on the
       dead path, so a healthy QP times out again and fails.
     - high
     - An ACK or NAK caused by a packet goes on that packet's path. The QP's ACK path
       follows every CRC-good packet, duplicates included.
     - No test yet
   * - 4
     - One full CQ stalls the responder, the receive buffer fills and every frame of every
       QP is dropped, ACKs included.
     - high
     - CQEs are reserved before their work starts (at the send doorbell, the receive
       post and on leaving RESET), so writing a CQE never waits. ACK and NAK frames
       bypass the data buffer through a control queue.
     - No test yet
   * - 5
     - A QP that fails while holding a bitmap, held immediates, a WQE slot or a list
       place leaks it, and 64 such failures stop the engine. A QP reset while linked is
       linked twice.
     - high
     - The flush returns every resource and sets a done bit, and ERROR to RESET is
       refused before it. List membership is a flag in the context, so stale links are
       skipped.
     - No test yet
   * - 6
     - A reset in the middle of a write burst leaves the interconnect pairing an old
       address with new data, and stale read data is sent with a good CRC.
     - high
     - The memory interconnect is reset with the engine. The quiesce bit drains open
       bursts and outstanding responses before the engine is reset alone.
     - No test yet
   * - 7
     - Splitting a loss range under the context lock takes one dependent table read per
       WR and breaks the lock bound. Done outside the lock, the walk races with frees.
     - medium
     - The in-flight tracker splits ranges outside any lock from a per-QP cursor kept in
       the context. A free that passes the cursor moves it to the head.
     - No test yet
   * - 8
     - One paused priority at the head of in-order staging blocks every priority, and a
       long pause migrates or fails healthy QPs.
     - medium
     - Staging is paged with per-priority frame queues, and the output sends the oldest
       unpaused frame. No job of a paused priority is issued. An expiry while the QP's
       priority is paused only re-arms.
     - No test yet
   * - 9
     - At the fourth expiry the migrated packet waits behind 3.2 us of committed payload
       and misses the failover bound.
     - high
     - Committed payload is capped at 40 KB and the timer fires 3 us before the deadline.
       Migration drops the QP's queued resends.
     - No test yet
   * - 10
     - Pinning the oldest WQE of every timed-out QP starves the WQE slots and can
       deadlock.
     - high
     - Nothing is pinned. The WQE is fetched again into one of 8 slots kept for resends.
     - No test yet
   * - 11
     - WQE fetches queued behind stalled payload reads cap the WQE rate at about half of
       what 4 KB WRs need.
     - medium
     - The 40 KB commit cap keeps R stalls rare, so 8 fetches sustain about 6.7 million
       WQEs a second.
     - No test yet
   * - 12
     - A QP sends one 8-packet WR and goes idle. The 8-packet ACK leaves before the
       writes complete, and no later packet triggers another, so the sender waits for
       its RTO on a lossless link and a single-path QP can fail.
     - high
     - The completion unit reports each ackPSN advance to the acknowledgment unit, which
       keeps its 2 us timer running while the last ackPSN sent is behind ePSN.
     - No test yet
   * - 13
     - A write-with-immediate completes as successful on both sides in the cycle after
       an earlier write of its QP got an error response.
     - high
     - The completion unit marks the QP failed in the cycle of the error response and
       discards its later events.
     - No test yet
   * - 14
     - 56 QPs blocked on receive credit hold every new-data WQE slot and stop all other
       QPs.
     - high
     - Not fixed yet. The rule adopted is that a QP blocked on credit, CQ space or
       window gives up its slot and keeps its WR progress in the context.
     - No test yet
   * - 15
     - Four held immediates take every receive CQE of a 4-entry CQ, the resent first
       packet gets an RNR NAK, and the QP hangs without error.
     - high
     - The receive CQE is reserved when the receive slot is posted, and a post the CQ
       cannot cover is refused. A held immediate therefore always has its CQE.
     - No test yet
   * - 16
     - The error flush must write completions for WRs that never reserved a CQE, and
       would overwrite unread entries or stall every QP.
     - high
     - Send CQEs are reserved at the doorbell for every posted WR, and the QP's error
       CQE on leaving RESET, so the flush always has its entries.
     - No test yet
   * - 17
     - After a burst drops the last 64 packets of a QP, each expiry resends one quantum
       and the last packets wait 16 RTOs.
     - high
     - An expiry queues every outstanding PSN not known to be received, sent a quantum
       per scheduler turn.
     - No test yet
