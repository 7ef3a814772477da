Microarchitecture
=================

tussah-RDMA is built as eleven units around one context store. Every per-QP field lives
in an 80-byte context, and every unit that acts on a QP reads and writes that context
through one cache with per-QP locks. Units talk to each other through valid/ready
streams of the structs in ``tsh_pkg``, and the top, ``tsh_rdma``, only wires them
together. This document describes the RTL as it stands. What firmware and the wire see
is fixed in the tussah-RDMA interface specification and is not repeated here.

Block diagram
-------------

::

     firmware AXI4-Lite                                  memory AXI4 master
            |                                                    |
     +------+-------+     +------------------+           +-------+-------+
     | tsh_regs     |     | tsh_ctx          |           | tsh_mem_mux   |
     | MR, CQ, MSI, |     | 1,024 x 80 B     |<-- all    | reads: WQE,   |
     | doorbells    |     | 32-line cache    |    units  | payload       |
     +------+-------+     +------------------+           | writes: place,|
            | wake                                       | CQE, MSI      |
            v                                            +---------------+
     +------+-------+  fetch   +--------------+
     | tsh_sched    |<-------->| tsh_wqe      |
     |              |  append  +--------------+  send cmpl
     |              |--------->| tsh_inflight |------------------+
     |              |<---------|              |                  |
     +------+-------+  pieces  +------+-------+                  |
            | jobs                    ^ free, ranges             |
            v                  +------+-------+                  |
     +------+-------+          | tsh_retx     |---> tsh_path     |
     | tsh_tx       |          | RTO wheel    |                  |
     +--+--------+--+          +------+-------+                  |
        |        ^                    ^ ACK, NAK                 |
     MAC TX      | ACK, NAK    +------+-------+                  |
                 | frames      | tsh_rx       |<--- MAC RX       |
     +-----------+--+          +------+-------+                  |
     | tsh_ack      |                 | descriptors              |
     |              |  reports +------+-------+                  |
     |              |<---------| tsh_resp     |                  |
     |              |          +------+-------+                  |
     |              |                 | items                    |
     |              |          +------+-------+                  |
     |              |          | tsh_place    |                  |
     |              |          +------+-------+                  |
     |              |                 | stamped events           |
     |              |  ackPSN  +------+-------+                  |
     |              |<---------| tsh_cmpl     |<-----------------+
     +--------------+          +--------------+

Not drawn are the credit requests from the register port to ``tsh_ack``, the ACK frame
credits that ``tsh_tx`` returns to ``tsh_ack``, the wakes from
``tsh_retx`` to the scheduler and the local losses from ``tsh_tx`` to ``tsh_retx``.
Every error request goes to ``tsh_path``, which alone moves a QP to ERROR and forks the
flush to the scheduler, the in-flight tracker, the responder and the completion unit.

Units
-----

=============================  =====================================================
Unit and modules               Job
=============================  =====================================================
Register and doorbell port     AXI4-Lite decode, port registers and counters, route
(``tsh_regs``, ``_axil``,      table, MR table, CQ table with CQE reservation
``_port``, ``_qp``,            counts, qp_modify, send and receive-post doorbells,
``_window``, ``_cq``,          MSI writes
``_mr``)
Context store (``tsh_ctx``,    1,024 contexts in one-port SRAM behind a 32-line
``tsh_ctx_plru``)              write-back cache with locks
WQE fetch (``tsh_wqe``)        64 WQE slots (56 new data, 8 retransmit), 8
                               outstanding reads of 1 to 4 WQEs, WQE checks
In-flight tracker              2,048-entry WR table kept as per-QP lists, frees on
(``tsh_inflight``, ``_data``)  cumulative ACK, splits loss ranges at WR boundaries
Scheduler (``tsh_sched``,      Fetch queue, ready list, paced queue and wheel buckets
``_job``, ``_retx``,           in one link RAM, retransmit pieces first, deficit round
``_wake``, ``_ahead``,         robin with WQE read-ahead, token buckets on a timer
``_wheel``, ``_recip``,        wheel, pending wakes, pause gating, input buffers,
``_in``, ``_out``, ``_wb``)    output registers and the context write-back
Transmit builder (``tsh_tx``,  Payload reads, job queue, segmentation, frame slots,
``_read``, ``_seg``,           paged staging, CRC-32, header build, ACK queues,
``_slots``, ``_fill``,         frame output
``_out``, ``_ackq``)
Receive parser (``tsh_rx``,    Header, length and CRC checks, 32 KB receive buffer,
``_stream``, ``_header``)      8-entry descriptor queue, 8-entry control FIFO
Responder (``tsh_resp``,       PSN window, bitmap pool, held immediates, MR check,
``_decide``)                   receive slots
Placement (``tsh_place``)      AXI write bursts from the receive buffer, B-count
                               stamps on events
Completion (``tsh_cmpl``,      In-order release of events, ackPSN, CQE writes,
``_events``, ``_cqe``)         placement error handling
Acknowledgment (``tsh_ack``,   ACK and NAK decisions, coalescing, ACK timer queue
``tsh_ack_timer``)
Retransmit manager             ACK and NAK processing, RTO wheel, SACK loss ranges,
(``tsh_retx``,                 retry counts
``tsh_retx_decide``,
``tsh_retx_expiry``,
``tsh_retx_wheel``,
``tsh_retx_sack``)
Path manager (``tsh_path``)    QP to ERROR, flush fork, path migration, AIMD rate
                               under the QP_RATE ceiling
Shared                         Memory port sharing (``tsh_mem_mux``), FIFOs, RAM
                               wrappers, CRC-32, time base (``tsh_time``)
=============================  =====================================================

Clock, reset and time
---------------------

Everything runs on ``i_clk`` and resets synchronously on ``i_rst_n`` low. ``tsh_time``
pulses a tick every 60 cycles (125 ns at 480 MHz) and counts ticks in a 32-bit word,
which every unit reads for its timers. The retransmit manager works in microseconds
(tick count divided by 8), the scheduler and the path manager in 12-bit tick stamps.

RAM contents are never reset, so three stores are swept after reset before their owner
takes work. The cache and every other control register are reset directly.

Most ports between units open one cycle after reset ends. The acknowledgment,
completion, retransmit and path units, like the scheduler, the WQE fetch and the
transmit builder, raise their readies from a run flag that is cleared in reset and set
in the first cycle after it, so no ready depends on ``i_rst_n`` within the cycle. The
in-flight tracker opens its ports when its table sweep ends. A ready from a flop can
still be high in the first cycle of a reset, before the reset is sampled, which loses
nothing because both sides of every internal port share the reset. The memory port and
the context store qualify their readies and valids with ``i_rst_n`` itself, so that they
are low in every cycle of a reset. The engine's AXI ports must be, and the context
store's testbench checks the same of its own ports.

======================  =================================================  ======
Store                   Sweep                                              Cycles
======================  =================================================  ======
Context SRAM            Every context written to zero, which puts every    1,024
                        QP in RESET. The cache takes no request until
                        the sweep is done.
In-flight table         Entry *n* gets next pointer *n* + 1, which         2,048
                        threads all entries into the free stack
RTO wheel bucket heads  Every bucket marked empty                          256
======================  =================================================  ======

Quiesce
~~~~~~~

``CTRL.quiesce`` stops new work at four places. The scheduler starts no job and the WQE
fetch takes no fetch. The receive parser reserves nothing for a new frame, so data, ACK
and NAK frames alike are dropped at the reservation stage and counted as buffer full.
The retransmit manager sees every priority as paused, and its wheel parks every due
expiry on the paused lists, including the one that passes the retry limit.

Everything that was under way when quiesce was set runs to its end. ``STATUS.idle`` is
the AND of quiesce and one ``o_idle`` output per unit that can hold such work. Each is 1
when its unit holds nothing that can lead to a memory transfer without new input from
outside the engine. A resend piece that waits for the scheduler does not count, because
the scheduler starts none under quiesce. Nor do ACK, NAK and credit frames queued for
transmit, which cause no memory transfer and can wait out a pause.

Every ``o_idle`` is a register set from its own unit's state and output valids, never
from an input port. An item that leaves one unit at a clock edge is in the next unit's
state from that edge on, so in every cycle one of the two registers counts it. The
register port registers the AND once more before the STATUS read mux. STATUS.idle
therefore rises two cycles after the last unit empties and falls two cycles after a
unit takes new work.

==============================  ======================================================
Unit                            ``o_idle`` is 0 while it holds
==============================  ======================================================
Register port                   a pending or outstanding MSI, or a busy qp_modify
                                command
Scheduler                       a job in its output register or a job op in its
                                sequencer
WQE fetch                       an open fetch ready (it is low under quiesce), a WQE
                                read waiting or outstanding, or a read error report
Transmit builder                a job, a payload read, a staged data frame, or a loss
                                or error report not yet taken
Receive parser                  a reserved frame, a frame in the receive buffer (beats
                                not yet freed by placement, counted in ``held_r``) or a
                                frame in the control FIFO
Responder                       a descriptor or flush under way, or a held release
                                walk
Placement                       an item, a buffer read or a write burst
Completion unit                 an event, a CQE in the gather queue, a burst awaiting
                                its response, a flush, or a context op under way
Retransmit manager              an ACK or NAK in its intake or op, or a free, path
                                event or error request not yet taken
In-flight tracker               a free, a flush or a send completion not yet taken
Path manager                    an error request, a migration or a flush fork
Memory port                     an address in a holding register or the skid buffer, a
                                read or write awaiting its response, or a response on
                                its way to its owner
==============================  ======================================================

Context store
-------------

Layout
~~~~~~

The context is the packed struct ``ctx_t`` (640 bits). Each group belongs to exactly one
writing unit, and the cache asserts that a write-back sets mask bytes of its own group
only. The byte ranges below come from the ``CTX_*_LO`` offsets and ``$bits`` of each
group, counted from the least significant byte.

========  ========  ==================================================  ==============
Group     Bytes     Fields                                              Writer
========  ========  ==================================================  ==============
ack       0 to 3    ack_psn_sent, pkt_count, ecn_pending, timer_queued, acknowledgment
                    owed
cmpl      4 to 7    ack_psn, flush_done, err_cqe_used, place_failed,    completion
                    resp_flushed, flush_queued
resp      8 to 13   epsn, bitmap_valid, bitmap_idx, rq_consumed,        responder
                    ack_path, nak_gap
path      14 to 19  path_idx, paths_tried, rate, last_decrease,         path manager
                    last_increase, ceiling_saved
retx      20 to 29  acked_psn, credit_limit, retry_count, mark_offset,  retransmit
                    peer_epsn_offset, rto_deadline, on_wheel,           manager
                    rnr_wait, probe_pending, job_old, hole_length,
                    catch_up
inflight  30 to 38  head, tail, nonempty, cursor, cursor_valid,         in-flight
                    cursor_idx, sq_done                                 tracker
sched     39 to 53  next_psn, sq_ci, wr_psn, wr_active, slot_valid,     scheduler
          and 79    slot, imm_started, list, tokens, token_time,
                    last_job_npkts, and in byte 79 deficit bits 17:16,
                    deficit_valid and credit_wait
db        54 to 57  state, err_cqe_reserved, rq_posted, sq_pi           register port,
                                                                        path manager
                                                                        (byte 54)
cfg       58 to 78  mtu, gbn, ipv6, prio, retry_limit, path_count_m1,   register port
                    sq_log_size, send_cq, recv_cq, dest_qp, rto_us,
                    sq_base, four paths of {route, sport}
========  ========  ==================================================  ==============

The QP state is the one field with two writers. The register port writes it for
RESET to INIT, RTR or RTS, for INIT to RTR, for RTR to RTS, and for ERROR to RESET once
the flush is done. Every move to ERROR, including one that firmware asks for, goes
through the path manager, whose mask covers byte 54. Note that byte 54 also holds
err_cqe_reserved and the low four bits of rq_posted, and the path manager writes them
back as it read them under its lock. While a QP is in RESET the register port writes
the whole context, and every other unit writes nothing (mask 0) and acts on nothing.

Cache and locks
~~~~~~~~~~~~~~~

Eight client ports (register port, scheduler, in-flight tracker, retransmit manager,
path manager, responder, completion, acknowledgment) share one pipeline. S0 arbitrates,
S1 compares all 32 tags, S2 reads the line RAM, and S3 answers or merges a write. A hit
answers 3 cycles after it enters S1's register and one access enters a cycle. A miss
holds the pipeline, reads the SRAM and answers after about 5 cycles. The line RAM is
1R1W and the context SRAM is one-port, and the SRAM only ever sees whole-context reads
and writes, because byte masks are merged into the line.

Every port has two holds in front of S0, one for its requests and one for its
write-backs. Each holds one entry, except the scheduler's write-back hold, which holds
one for each of its locks (below). A port's ready is high whenever its hold has room,
the sweep is over and ``i_rst_n`` is high, so it comes from flops and the reset alone
and no path runs from a port's inputs to a ready. The reset term keeps the readies low in every cycle of a
reset, including the first, as the reset rules above require of the context store. An
offer that is taken either enters the pipeline at once, when S0 picks it in the same
cycle, or waits in its hold. S0 picks among the held entries and the offers taken in
that cycle, by the rules below. A request that S0 can take at once therefore answers 3
cycles after its offer was taken. A hold empties in the cycle its entry enters the
pipeline, and its port's ready rises in the next cycle.

A request is either a plain read or a locked read-modify-write. A locked read takes a
lock entry of its port for that QP when it enters the pipeline, and the same port must
send back a write that names the QP, with a byte mask of its own group. The write
clears that entry when it enters the pipeline, and a mask of 0 only releases the lock.
Every port has one lock entry except the scheduler, which has ``SCHED_LOCKS`` (4) so
that its op pipeline can keep ops on four QPs in flight. The one-op sequencer that the
scheduler runs today holds one lock at a time, so the extra entries serve the pipeline
designed under Scheduling and rate control, which is not built yet. A client sees its request taken
before the lock check and its write-back taken before it is applied. The rules are:

* Write-backs win arbitration over requests, round robin among ports, and always hit
  because locked lines are never chosen as victims.
* No request enters the pipeline in a cycle in which any write-back is held or taken.
  A write-back and a request taken in the same cycle therefore apply in that order,
  and a port's next request waits behind its own write-back, whatever QP it names.
* A request for a QP that any port holds locked waits in its hold, together with every
  younger request for that QP, while requests for other QPs go on. The lock entry is
  cleared when the write-back leaves its hold, not when it is taken, so a request for
  that QP taken in the same cycle as the write-back, or while the write-back waits,
  reads the written data. A lock of the requesting port counts too, so a second
  scheduler op on a QP waits for the first op's write-back, and the scheduler's later
  requests wait behind it in the one-entry request hold.
* A locked request whose port has all its lock entries in use waits in its hold until
  a write-back of that port frees one. Only the scheduler can meet this, because the
  other units send each write-back before their next locked request.
* Write-backs of one port leave its hold in the order they were taken, and each clears
  the entry of the QP it names, whatever the order in which the locks were taken.
* Requests for one QP leave their holds in the order they were taken, and two taken in
  the same cycle go by the round robin. Without this a port whose QP is locked at its
  turn could be passed over again and again by later requests for the QP, each taken
  while the lock was still held and granted as soon as it was released.
* A line written in S3 in the same cycle that the next access to it reads the line RAM
  is taken from a forward register, because the 1R1W RAM returns the old data then.
* The victim is an empty line, else the pseudo-LRU choice among lines that are neither
  locked nor in S2. A dirty victim goes to a one-line eviction buffer, which is written
  to the SRAM when the next dirty victim displaces it or when no access is held, taken
  or in S1. A miss for the QP in the buffer fills from the buffer.
* A held request claims no line. The line of its QP can be evicted while it waits, and
  it then misses and fills from the SRAM or the eviction buffer. A held write-back
  always finds its line, because the line stays locked until the write-back leaves the
  hold.

For example, the acknowledgment unit returns its write-back of QP 17 in the same cycle
as the responder offers a locked read of QP 17. Both are taken. The write-back enters
S1 at once and clears the acknowledgment unit's lock entry, the read waits one cycle in
its hold and enters S1 the next cycle, and its S3 takes the written line from the
forward register.

A second example shows the scheduler's locks. The scheduler locks QP 17 in one cycle
and QP 40 two cycles later, and both hits answer while it holds two entries. If its
next request names QP 17 again, that request waits in the hold until the write-back of
QP 17 leaves the write-back hold, and it then reads the written context. A write-back
of QP 40 may come before that of QP 17, and it clears only the entry of QP 40.

At most 7 + ``SCHED_LOCKS`` = 11 lock entries are in use at once. A line's lock bit is
set when the locked read passes S1 or fills, after its entry is set, and cleared when
the write-back passes S1, one cycle after its entry is cleared. The lines locked in a
cycle therefore belong to entries in use in the cycle before, at most 11 of the 32.
The victim choice also passes over the line in S2, which leaves at least 20 lines to
choose from, so a miss always finds a victim. The age order of requests is kept per
request hold as before, and the scheduler's requests follow it like any port's.

Locks cannot deadlock because no lock holder waits for anything that a waiting request
can hold up. Each unit reserves room in its output FIFOs before it locks, computes,
writes back, and only then pushes its outputs, so it never waits on another unit while
it holds a lock. The scheduler never makes the write-back of an op wait for the
response to a later request of its own, so its later locks cannot hold up an earlier
one. Every lock's write-back is presented within 8 cycles of its response, is taken in
the cycle it is presented and, going ahead of every request, leaves its hold within 13
cycles (below). A lock is therefore released within 21 cycles of its response whatever
the requests do. A request waits only for locks, lock entries and write-backs, none of
which waits for a request, so no chain of waits closes on itself. A waiting request
waits at most for the lock held when it was taken and the locks of the requests for
its QP taken before it or in the same cycle, one write-back each (at most 8). On top of
these it waits for write-backs of any port and for its round-robin turn. The unit test
checks that no request of a QP is answered ahead of one taken in an earlier cycle, but
no assertion bounds the time a request spends in its hold. The one read under a lock that crosses units is the
acknowledgment unit's read of the responder's bitmap RAM, and the responder's bitmap
port is ready whether its own request waits in the hold or at the port, so a client
whose request is held still serves the lock holder. ``tsh_ctx`` asserts the lock
entries in use on each port (at most one, or four on the scheduler port), one entry
per locked QP, the 8-cycle return of every lock, the write-back bounds below,
own-group masks and unique tags.

The 8 cycles run, for each lock, from its response to the cycle in which the unit
presents the write-back that names its QP. The write-back is taken into its hold in
that cycle and the unit goes on at once. A port with one lock entry finds its hold
empty, because its previous write-back left before its next request entered the
pipeline, and the scheduler's hold has an entry for each of its locks. A write-back at
the head of its hold enters the pipeline within 10 cycles, because write-backs leave
round robin, up to seven of other ports can be ahead, and a miss in progress holds the
pipeline for up to 3 cycles. No request enters while a write-back is held, so no port
gains a lock meanwhile and each other port has at most one write-back to send. A
scheduler write-back behind others in its own hold also waits for those, at most
three, so it leaves within 13 cycles of being taken. ``tsh_ctx`` asserts 10 cycles at
the head of every hold and 13 from take to leave. The units count their own lock age
to the presented write-back, the scheduler once for each of its locks.

Send path
---------

A doorbell write reaches ``tsh_regs_qp``, which locks the context, checks that the QP is
in RTS and that the new producer index is at most one ring ahead, reserves one send CQE
per new WR on the QP's send CQ in ``tsh_regs_cq``, writes sq_pi and sends a wake to the
scheduler. A doorbell to a QP not in RTS is ignored and counted, and one that the send
CQ cannot cover is refused with SLVERR.

The scheduler keeps each QP in at most one list threaded through a 1,024-entry link
RAM: the fetch queue, the ready list, the paced queue, one bucket of the pacing wheel or
the wake queue. The list code in the context says where the QP is, so a stale link is
skipped when reached. One sequencer serves wheel slots, fetch results, retransmit pieces, picks,
flushes and wakes, each as its own context access. A QP with work and no WQE slot is
fetched by ``tsh_wqe`` into one of the 56 new-data slots. While the QP is on the ready
list up to three WQEs are read ahead into slots of their own, so its turn can go on
from one WR into the next (see Scheduling and rate control).

A pick locks the context, reads the WQE slot and runs a four-stage job pipeline. The QP
gets a job when its window has room (next_psn minus acked_psn below 256), a
write-with-immediate that has not started has credit (imm_started before credit_limit
in 12-bit serial order), its priority is not paused, a paced QP's bucket covers one
full packet and its deficit covers one packet. A job takes the packets that the
deficit, the window, the end of the WR and, for a paced QP, the bucket allow. When the
job starts a WR the scheduler appends {QP, first PSN, imm} to the in-flight tracker,
and when nothing was outstanding it asks the retransmit manager to arm the RTO. A QP
short of window or credit leaves the lists until an ACK wakes it and gives its WQE
slots back (a QP short of credit also sets credit_wait, below), and a paced QP whose
bucket is left short of one full packet goes to the wheel. A QP that still has work goes
back to the tail of the ready list. A paced QP whose WQE has just been read with nothing
outstanding goes to the paced queue instead, whose picks take turns with the ready
list's (see Paced queue).

The transmit builder reads each job's payload in bursts of up to 4 KB, cuts the
packets from the data as it arrives into staging and sends ACK and NAK frames ahead of
data. Its rules are given under Transmit builder below.

*Example.* QP 17 has next PSN 0x000200, MTU 4,096 and DRR_QUANTUM 65,536. Firmware posts one
10,000-byte write-with-immediate (imm 0x5A01) and writes producer index 1. The register
port reserves one CQE on the send CQ and wakes the scheduler, which puts QP 17 on the
fetch queue. The WQE read returns into slot 5, and QP 17 joins the ready list. Its pick
finds credit (the partner had posted slots), issues one job {PSN 0x000200, 3 packets},
appends the WR to the in-flight list, arms the RTO, moves next_psn to 0x000203, frees
slot 5 and advances sq_ci to 1. The builder sends WRITE_FIRST (4,096 bytes),
WRITE_MIDDLE (4,096 bytes) and WRITE_LAST_IMM (1,808 bytes with the immediate).

WQE fetch
~~~~~~~~~

``tsh_wqe`` keeps 64 WQE slots, 56 for new data and 8 for retransmission, and up to 8
reads outstanding. A fetch request names a QP, the address and ring index of its first
WQE, and a count of 1 to 4 consecutive WQEs (``count_m1`` is the count minus one). The
one-op sequencer asks for one WQE in a fetch op and for up to three in a read-ahead
(Reading ahead). A request is read as one burst of that many 64-byte beats with
ARID 0. Each WQE lands in a slot of
its own, and the scheduler gets one result per WQE in ring order, with its slot, its
ring index and a ``last`` flag on the last WQE of the burst. Reads return in order, so
a FIFO of the outstanding requests pairs each R beat with its slot.

The scheduler asks only for posted WQEs (up to sq_pi), and a burst stays inside its
ring and inside one 4 KB page. Since the ring is 4 KB aligned, a burst from ring index
i holds at most n - (i mod n) WQEs, where n is the smaller of the ring size and 64.
Retransmit fetches read one WQE. ``tsh_wqe`` asserts the page rule and the single
retransmit read, and the scheduler checks the other two.

The new-data slots of a burst are taken in order from a free list of slot numbers in
flops, up to four in one cycle. They need not be adjacent. The scheduler chains its
slots by number, and adjacent slots would need a search for four free in a row and
would strand free slots between held ones. The retransmit slots keep their free map,
and the last free one is kept for an urgent fetch.

Every slot is free, fetching or occupied, and the three counts add up to 56 for new
data and 8 for retransmission. An accepted fetch moves its slots from free to
fetching. A WQE that lands moves its slot to occupied, one that fails moves it back to
free, and the scheduler's slot free moves an occupied slot to free. A fetch is taken
only when all its slots are free, with a read tag and room for its address, so a
burst never waits inside ``tsh_wqe`` for a slot. ``o_fetch_ready`` comes from a flop and
is decided a cycle ahead from the next counts. For an offer it has not seen yet it
needs 4 free new-data slots and 2 free retransmit slots, enough for any offer. An offer
that waits is held unchanged, so its own kind and count decide the next cycle, and a
burst of 4 offered while 3 slots are free waits for the next slot to be freed. The
scheduler asks for read-ahead only while ``o_ahead_room`` is high, that is while at
least 16 new-data slots are free. The flag reaches the scheduler two cycles late, and
two bursts taken in that time leave at least 8 slots for the first fetches of QPs on
the fetch queue. A fetch-op burst does not look at the flag, and waits in the fetch
register until its slots are free.
``tsh_wqe`` asserts the split of every slot, the free count of each kind against it, and
that each accepted fetch found its slots free.

Each WQE of a burst is checked on its own. One that comes with RRESP other than OKAY,
or is malformed, is returned with its status, its slot is freed, and the path manager
gets a report with its ring index, as for a single read. A WQE behind the first failure
of its burst that passes its own check is returned with status FLUSHED and its slot is
freed, without a report, because the first failure puts the QP in ERROR and the flush
completes that WR. The scheduler therefore never receives a good WQE behind a failed
one. Every beat of the burst is still taken, and the read tag is freed with the last.

At MTU 1,024 a frame with 1 KB of payload takes 1,130 bytes of wire, so single-packet
WRs at line rate come to 22.1 million a second. A WQE read holds its tag about 1.35 us
(Where the line goes), so 8 tags give 5.9 million reads a second. One WQE per read
covers 27% of that rate, and bursts of 4 give 23.7 million WQEs a second, 7% above
the line. The reads then stay 93% busy, and the bursts must hold 3.73 WQEs on average,
so nearly every read must be a full burst of 4.

The slots set the second limit. At 22.1 million WRs a second about 30 WQEs are being
read at any time, which leaves 26 of the 56 new-data slots for WQEs that have landed
and wait for their turn. By Little's law a landed WQE may wait about 1.2 us on average
before the slots rather than the reads limit the rate. Read-ahead stops once 40 slots
are in use, so with only read-ahead bursts about 10 WQEs can wait landed, 0.45 us on
average. Above that the fetch-op bursts of QPs back from the fetch queue fill the
slots, and each waits in the fetch register until four are free. A backlog of landed
WQEs that waits longer than this brings the average burst under 3.73, and 1 KB WRs
then run below line rate.

*Example.* QP 17 has WRs 8 to 13 posted in a ring of 256. The scheduler asks for a burst
of 4 at index 8, which is read as one burst of 4 beats into the slots at the head of
the free list, say 12, 30, 31 and 2. Four results come back for indices 8 to 11, the
last with ``last`` set. Had the second beat returned SLVERR, the results would be OK
(8), LOCAL_READ_ERR (9, reported to the path manager), FLUSHED (10) and FLUSHED (11).

Transmit builder
----------------

The builder works on a job in four steps. The read issuer (``tsh_tx_read``) turns the
job's payload into memory reads and puts the job into the job queue. The segmenter
(``tsh_tx_seg``) takes jobs from the queue and cuts them into MTU packets, each with a
frame slot. The filler (``tsh_tx_fill``) takes the R beats in order, gives each packet
its bytes, writes them into 1 KB staging pages and feeds the CRC. The output
(``tsh_tx_out``) sends ACK and NAK frames first, then the oldest complete data frame
whose priority is not paused. A frame becomes eligible when all its payload is staged
and its CRC is known, so a read error stops the packet before its first byte.
``tsh_tx_slots`` keeps the frame slots, the page free list and the choice of frame.

Reads
~~~~~

A job's payload runs from its local_addr for min(npkts x MTU, bytes_left) bytes. The
issuer covers it with reads in address order, each of which ends at the next 4 KB
boundary or at the end of the payload, whichever comes first. A read therefore spans at
most 64 beats and can hold several packets, part of one, or the end of one packet and
the start of the next. A probe and a zero-length WR have no payload and get no read.
Reads never cross from one job into the next.

A read is issued when one of the 16 read tags is free and its payload bytes fit under
the commit cap. Every payload read uses ARID 1, so memory returns them in issue order,
and a tag comes back with the last beat of its read. The issuer accepts the next job
once every read of the current one is issued and the job queue has room.

Every read that is issued is taken in full by the filler, and every job that enters
the queue is cut into all of its packets. The packet stream and the beat stream
therefore never get out of step. A packet that must not be sent (read error, killed
job, flushed or failed QP, covered resend) is dropped only after its payload is in.

*Example.* A job of QP 17 at MTU 1,024 has 10 packets from PSN 0x000200, local_addr
0x8000_0C10 and a WR with more than 10,240 bytes left. Its payload is 0x8000_0C10 to
0x8000_340F, and the issuer sends four reads:

=============  =====  =============  ========================================
Address        Beats  Payload bytes  Packets fed
=============  =====  =============  ========================================
0x8000_0C00    16     1,008          start of PSN 0x200
0x8000_1000    64     4,096          end of 0x200, 0x201 to 0x203, start of 0x204
0x8000_2000    64     4,096          end of 0x204, 0x205 to 0x207, start of 0x208
0x8000_3000    17     1,040          end of 0x208, 0x209
=============  =====  =============  ========================================

The job takes four tags, where one read per packet would take at least ten.

Job queue and packets
~~~~~~~~~~~~~~~~~~~~~

The job queue holds 14 jobs in flops (14 x 285 bits, under the 4,096 bits that the RAM
wrapper keeps in flops). An entry keeps what the segmenter needs to cut the job: the
header fields of ``tx_job_t``, whether the WR is a write-with-immediate, the low six
bits of local_addr, the payload length and whether the payload reaches the end of the
WR. A job leaves the queue when the segmenter starts it. The depth follows from the read
tags. Only jobs whose reads are issued wait in the queue, so with jobs of one read each
the 14 queued jobs and the one being cut hold 15 of the 16 tags, and longer jobs need
fewer entries.

Every packet of a job but the last carries MTU bytes, so every packet starts at the
same byte offset within a beat (local_addr bits 5:0). When that offset is not zero a
packet's first beat is the last beat of the packet before it, and the segmenter marks
the packet as sharing that beat. The filler then starts the packet from the beat it
already holds and takes one beat fewer from R. The first packet of a job never shares.
A packet is WRITE_LAST or WRITE_LAST_IMM when it is the last of its job and the job's
payload reaches the end of the WR.

The segmenter runs at most two packets ahead of the filler. A packet takes its frame
slot when it is cut, so a slot is held from a little before the first beat of its
payload until the frame leaves, and 16 slots cover the 16 KB of staging at any MTU.

Credits
~~~~~~~

Four credit loops govern the builder. The staging loop carries its invariant as an
assertion, and the others assert their bounds.

* Read tags. Free tags plus reads outstanding equals 16.
* Committed payload. Room plus committed bytes equals the cap of 56 KB. Bytes are
  committed when their read is issued and returned when their packet leaves on the
  MAC, is dropped or is released.
* Staging pages. Free pages plus pages filling plus pages staged equals 16.
* Frame slots. Free slots plus slots cut, filling and staged equals 16.

The cap of 56 KB covers 1.5 us of memory latency at 200 Gb/s (37.5 KB) plus the
16 KB of staging. Because reads come back in order, one slow read holds back every
read behind it, so the cap must cover the slowest latency rather than the mean.
With reads of 4 KB the 16 tags cover 64 KB, so the cap is the limit. The tags limit
instead when reads average under 2.3 KB (37.5 KB over 16 tags), for example with WRs of
4,096 bytes that start off a 4 KB boundary, which take two reads each. Such jobs then
reach about 175 Gb/s at 1.5 us of latency and the full line at 1 us.

The filler stalls R when it needs a page and none is free, and the segmenter waits
when no slot is free. If either waits, nothing can drain, and paused frames hold what
is missing, the newest paused frame is discarded and its PSN is reported to the
retransmit manager as a local loss.

Resends
~~~~~~~

A resend piece of up to 4 packets is a job with retx set and is read like any other.
Every cumulative ACK that the retransmit manager hands to the in-flight tracker is
also seen by the builder, a cycle later. Each frame slot that holds a resend of that
QP below the new ackPSN is marked covered, and a covered frame is never chosen. If it
is still filling its pages are freed when its payload is complete, and if it is staged
it is released like a flushed frame, in both cases without a loss report. A frame in
the output's prepare stage is handed back the same way. A packet is compared against
the latest ACK when it is cut, which keeps the cost at 16 PSN compares and one more.
The cost of a miss is one duplicate at the partner, and a read error on a missed
resend is settled by the path manager (see Read errors). The read of a covered resend is
never cancelled, because its beats are already promised to the filler.

Read errors
~~~~~~~~~~~

A packet is bad when any beat it takes, the shared first beat included, has a response
other than OKAY. The first bad packet of a job sends a local read error {QP, status,
sq_idx} to the path manager, and its job is killed, so every later packet of that job
is dropped when its payload completes. The QP also enters an 8-entry failed list, and
until its flush arrives every job of it is dropped at the input and every packet of
it is dropped at completion. A SLVERR on a 4 KB read at MTU 1,024 therefore reports
once, for the first of its packets, and the rest of the read is taken and thrown
away.

A bad packet sends no report when its QP is already failed, when a flush of its QP is
waiting at the builder, or when it is a resend that is marked covered, because a
covered packet is dropped whatever its payload.

A bad resend is different, because its WR may already be complete and its buffer
freed by firmware. The builder's covered mark compares only with the latest ACK, so a
resend cut after an ACK of another QP is not marked, and the builder holds no per-QP
ackPSN to do better. Such a packet therefore reports {QP, sq_idx, PSN, resend} to the
path manager but neither kills its job nor enters the failed list, and each bad packet
of the job reports on its own. The path manager compares the PSN with the QP's
acked_psn under the same lock in which it would write ERROR. When acked_psn is past the
PSN it drops the report and counts it (counter 25), and otherwise the QP goes to ERROR
as for any read error. A bad packet that is marked covered counts in counter 24 like
any covered resend. The retransmit manager writes acked_psn before it hands the
ACK to the in-flight tracker, so a send completion is never written before the
acked_psn that covers its WR, and a read that fails after the completion always finds
its PSN covered. Until the flush of a resend that did fail the QP arrives, later
packets of the QP can still go out, as they can between a qp_modify to ERROR and its
flush. A report of a resend for a QP that is already in ERROR is dropped without a
flush, because no failed-list entry waits for it. The path manager answers a read error
on a QP that is already in ERROR with a flush for the builder alone, so every entry of
the failed list is removed when its flush is taken. The filler takes a new packet only
while it holds fewer packets than the failed list has free entries, and never while a
read error waits to be taken. Each packet it holds can add at most one entry, so a read
error always finds room.

Flush
~~~~~

From the cycle a flush arrives until it is taken, the QP's jobs are dropped at the
input, its packets are dropped when their payload completes, and its staged frames are
never chosen and are released one a cycle. The flush notes how many jobs were in the
queue when it arrived. It is taken once all of them have left the queue, the segmenter
is not cutting a job of the QP, no slot holds a packet of the QP and no job of it waits
at the input. The reads of a flushed job are still taken in full. The flush therefore
waits for the reads of every job accepted before it, which is the 56 KB cap plus the
largest job (DRR_QUANTUM bytes) at the rate that 16 tags allow, plus one memory
latency. With a 128 KB job at 1.5 us
of latency that is about 6 us. The path manager holds one flush at a time, so a second
flush waits there until every consumer has taken the first.

Receive path
------------

``tsh_rx`` takes a beat every cycle and keeps ``o_rx_tready`` high out of reset. The header pipeline
decodes the first two beats and reserves receive-buffer lines, payload is realigned to
lane 0 and written into the buffer, and the verdict comes five cycles after the last
beat. ACK and NAK frames go to the 8-entry control FIFO instead of the buffer, so a full
buffer never costs an acknowledgment.

The buffer is 512 lines of 64 bytes in two 256 x 512 banks, even lines in one and odd
lines in the other, so placement reads 1,024-bit rows of two lines. A data frame or
probe takes one line per 64 bytes of payload. The payload lines are written as they
arrive, two lines a row where they pair up, and a row shared by two frames is written
one half at a time. A dropped frame returns its reservation, and its lines are
overwritten because the write pointer advances only for good frames.

The responder takes descriptors from an 8-entry queue. The third header stage reserves
a place in it for the frame's descriptor when a place is free, counting places reserved
by frames still waiting for their verdict, and no earlier descriptor is kept in the
buffer or reserved a line. Otherwise it reserves one more line, just before the
payload, for the descriptor. A descriptor with a place goes into the queue at the
verdict. A descriptor line is written in the verdict cycle, whatever the verdict, and
its frame is counted as held. No payload write can fall in that cycle, because the
frame's own payload ends a cycle earlier and the next frame's payload starts a cycle
later, so the write enable comes from flops and never waits on the CRC compare. A
reader fetches the held descriptor lines in arrival order into the queue. Each
descriptor line also holds the line of the next frame's descriptor, so the reader
follows the chain with one read every two cycles, as fast as frames of two beats can
arrive. Writes take the RAM first, then the reader, then placement's row reads.

While the responder keeps up, every descriptor finds a place and the buffer holds
payload only. The queue of 8 matches the buffer at the largest frames, because 8
payloads of 4 KB fill the 512 lines exactly. Smaller frames pile up in greater numbers
when the responder stalls, and those beyond the first 8 cost one line each.

Placement frees payload lines in order, up to two a cycle, and knows nothing of the
descriptor lines, so the parser frees those itself. It counts the payload lines handed
to the queue, and when the reader fetches a descriptor it pushes the count of payload
lines handed out before that frame into a 32-entry boundary FIFO. It frees the
descriptor line once placement's count of freed lines reaches that value, because every
earlier line is then free and the line joins the free space in order. A frame's lines
are therefore all free once its payload is placed or dropped and every earlier frame's
lines are free. The reader waits while the boundary FIFO is full, which takes 32
fetched frames whose earlier payload placement has not yet freed.

The buffer is one RAM port per bank, so every access counts against the frame's time
on the wire, 0.0192 cycles a byte at 200 Gb/s with 20 bytes of preamble and gap. A
frame of *n* payload lines needs up to n/2 + 1 row writes and as many row reads by
placement, and a descriptor kept in a line two more accesses. A 1,024-byte payload (16
lines) thus needs up to 18 cycles, or 20 when its descriptor is kept in a line, against
21.6 on the wire. With every descriptor in the queue the buffer drains at line rate
from 211 bytes of payload, and with every descriptor in a line from 836 bytes. Below
about 420 bytes the responder, at about 10 cycles a descriptor, is slower than the wire
anyway, so a long run of small frames fills the buffer and is dropped from there.

*Example.* The buffer is empty, the responder is busy and 29 QPs each send one 16-byte
WRITE_ONLY back to back. The first 8 frames reserve a place and one line each, and the
other 21 reserve 2 lines each, 50 lines in all, so none is dropped. Frame 8 writes its
payload to line 7, and frame 9 its descriptor to line 8 and its payload to line 9. When
the responder takes a descriptor, the reader fetches line 8, which names line 10 as the
next descriptor, and pushes 8 into the boundary FIFO. Line 8 is freed once placement has
freed lines 0 to 7. A frame that spans the end of the buffer simply wraps, so a frame
whose descriptor is in line 511 has its payload from line 0 on.

The responder serves one descriptor at a time. It locks the context and reads the MR
entry together, then decides in four short stages. A flush from the path manager goes
ahead of descriptors. The responder decides from the flush offer of the cycle before,
so it starts a flush the cycle after it is offered, which needs the path manager to hold
the offer until it is taken (``a_flush_held``). The PSN distance from ePSN selects
one of these actions:

=================================  ====================================================
Case                               Action
=================================  ====================================================
In order                           Accepted. ePSN moves past the packet and every set
                                   bit above it, and the bitmap is shifted or freed.
Within 256 above ePSN, selective   A bitmap is taken from the pool of 64 if the QP has
                                   none, and the bit is set. A last packet of a
                                   write-with-immediate also takes an entry of the
                                   held-immediate pool (Held immediates).
Duplicate, or its bit already set  Dropped and reported, which sends an ACK at once
Out of order in go-back-N, or      Dropped, one sequence NAK per gap (nak_gap)
beyond the window
No bitmap free, or a held          Dropped and counted, each cause apart
immediate with the pool empty
MR check fails                     Remote access NAK, QP error
Last packet of a write-with-       Dropped, RNR NAK
immediate, rq_consumed equal to
rq_posted
=================================  ====================================================

Every packet that passes the state check sets the QP's ack_path to its own path index,
duplicates included. The responder writes the context back and only then emits one
placement item for the packet, the events it releases and one report to the
acknowledgment unit. Room in the FIFOs is reserved up front for all of them except the
held completions, which wait for room one at a time (Held immediates). Events go out in
PSN order: the packet's own receive completion, then held completions that the new
ePSN passes, then one EV_PROGRESS with the new ePSN. A packet accepted out of order
moves no ePSN and sends one EV_PLACED instead, which carries only its QP and PSN and lets the completion unit charge
an SLVERR on its write to the QP. A dropped packet sends no event. A flush sends one
EV_QP_ERROR with the flush status. Only EV_RECV_CQE and EV_QP_ERROR carry an immediate,
a length or a status.

``tsh_place`` takes items in order. The front stage issues each packet's AW bursts
(split at 4 KB and at 64 beats, so at most two for one packet) and stamps every event
with the count of bursts issued so far. Behind it a read engine fetches buffer rows and
a write engine rotates payload to the destination byte offset, sets strobes and frees
each buffer beat as it leaves. Drop items free their beats in the same order, so the
buffer is always freed from its oldest beat. At most 32 bursts are outstanding.

*Example.* At the partner, the three packets of QP 17 arrive in order with ePSN
0x000200. The first two are accepted and each emits a write item and EV_PROGRESS
(0x000201, then 0x000202). The third finds rq_consumed below rq_posted, increments
rq_consumed, and emits its write item, EV_RECV_CQE {PSN 0x000202, imm 0x5A01, length
10,000} and EV_PROGRESS (0x000203).

Held immediates
~~~~~~~~~~~~~~~

A write-with-immediate whose last packet is accepted out of order cannot complete until
ePSN passes it, so the responder keeps its immediate and message length in a pool of
256 entries that all bitmaps share, with no limit per bitmap. Each entry has a tag in
registers, {valid, bitmap index, PSN low byte}, and a word {imm, length} in one 256 x
64 RAM at the same index. A QP never has more than 255 PSNs above its ePSN, so one QP
alone always finds an entry. A packet is dropped for want of an entry only when all
256 are held, and that drop is counted apart from the drops for want of a bitmap. The
checks come in the order of the table above: a region failure, then a missing receive
slot (RNR NAK), then no free bitmap, then an empty pool. A packet dropped for the pool
sets no bit and uses no receive slot.

The free entries are the tags with valid clear. A pick over 16 groups of 16 tags, two
registered stages, offers the lowest free entry, and an out-of-order
write-with-immediate takes it in the write state, where its tag is set and its word
written. The decide stage of the next packet comes at least 4 cycles after the last
allocation or release, so the pick it sees is never stale.

We don't link the entries. A list per bitmap in PSN order would need a walk to insert
a resend that lands below the list's tail, which happens whenever a second gap's resend
arrives while an earlier gap is still open. The release finds its entries by their
tags instead. When an in-order packet advances ePSN by *A*, the update stage marks
every valid entry of the QP's bitmap whose PSN offset from the old ePSN is below *A*,
which gives a 256-bit release set. After the write-back the responder emits the
packet's write item and its own receive completion, and then walks the PSNs from the
old ePSN + 1 upwards, one a cycle, in three registered stages:

#. Every tag in the release set compares its PSN low byte with the walk's PSN, an 8-bit
   equality. At most one entry matches, because a PSN takes at most one entry, and it
   leaves the set.
#. Each group of 16 encodes its match.
#. The group select gives the entry, which is freed, and its word is read.

In the next cycle EV_RECV_CQE {PSN, imm, length} goes into the item FIFO. The walk
stops when the release set is empty, so it covers the PSNs up to the last held one and
no further, and the whole pipeline stalls while the item FIFO is full. A release of *H*
completions whose last one sits *K* PSNs above the old ePSN therefore takes about *K*
+ 4 cycles when placement keeps up, *H* + 4 when every PSN in between holds one.
EV_PROGRESS follows the last completion.

A release sends at most 255 receive completions, the entries of one bitmap, at most one
a cycle. The held packets' bursts completed long before, so these events are due as
soon as the resend's own burst is back. The release runs after the context write-back
and holds no lock, but it is part of its packet's job: the responder takes no
descriptor and no flush until it ends. A flush of the QP that arrives meanwhile
therefore waits behind it, about 260 cycles for 255 completions when placement takes
them and longer while they wait for event slots (Gap fills), and its EV_QP_ERROR always
follows the last held completion and the EV_PROGRESS. The completion unit forms the QP
error CQE only from that EV_QP_ERROR (Errors and flush), so the error CQE is written
after every completion that the fill released, whatever moved the QP to ERROR.

A flush of a QP that holds a bitmap clears every tag of that bitmap in the cycle its
write-back is first presented. A bitmap is freed only when ePSN passes its last set bit, and every held
entry sits on a set bit, so an in-order packet that frees a bitmap has released all its
entries first.

*Example.* QP 17 has ePSN 0x000300. PSN 0x000300 is lost, and the 100 one-packet
write-with-immediates 0x000301 to 0x000364 take 100 entries. The resend of 0x000300
advances ePSN to 0x000365 and frees the bitmap. The responder emits the resend's write
item and its EV_RECV_CQE, the 100 held completions in PSN order and EV_PROGRESS
(0x000365), the last about 106 cycles (0.22 us) after the write-back if placement keeps
up. The completion unit and the CQE writes then set the time to the last CQE in memory,
and Event slots gives its bound.

The pool size follows from the held time of a gap, about a fabric round trip plus the
SACK resend's WQE read (about 1.2 us) and its payload read behind the committed reads
(about 2.5 us), 13 us at a 10 us round trip. At 180 Gb/s of 4 KB write-with-immediates
(5.5 million packets a second) about 72 entries are held over one loss, and gaps of
several QPs at once hold about as many in total, because the QPs share the line. When a
resend is lost too, its QP holds entries until its RTO (40 us): 255 at most for one QP
alone, which the pool covers, and with the line split between QPs at most 5.5 million x
50 us / *n* for the stuck one beside about 72 for the others (210 for *n* = 2), so 4 KB
write-with-immediates at 1% loss should not empty the pool. Each dropped immediate costs
one resend beyond the loss, against the 0.05 per loss that the resend ratio leaves. 1 KB
write-with-immediates at 22 million a second are beyond the pool. They hold about 286
entries over one gap, and with two or more QPs one lost resend empties the pool for most
of an RTO, at a cost of 150 to 250 resends. That case is listed among the README's known
issues. 256 entries of 64 bits fill one 256 x 64 macro, the 2 KB that the old store
used, and a wider entry or 512 entries would take 3 or 4 KB, more than the budget leaves
(RAM budget).

Completion ordering
-------------------

Every memory write uses one AWID, so B responses come back in issue order and one
16-bit counter of placement B responses tells how many bursts are done. The completion
unit holds stamped events in a 64-entry queue and releases the head once the B count
has reached its stamp in 16-bit serial order. EV_PROGRESS sets the QP's ackPSN and tells
the acknowledgment unit. EV_RECV_CQE becomes a receive CQE. A completion is therefore
written exactly once, in PSN order, and only after its own data and every earlier
burst are in memory. Send completions arrive from the in-flight tracker and take the
same locked path. The CQEs go to ``tsh_cmpl_cqe``, which writes consecutive CQEs of one
CQ as one burst. CQEs were reserved before their work started, so a CQE write never
waits for ring space. Once a burst's B response is back, the register port sends an
MSI if the CQ is armed.

Runs under one lock
~~~~~~~~~~~~~~~~~~~

A locked operation takes about 7 cycles on a cache hit (the request, three cycles to the
response, the write-back and the next take). A stream of 1 KB write-with-immediates at
MTU 1,024 and 180 Gb/s brings 22 million packets a second, each with an EV_RECV_CQE and
an EV_PROGRESS, and the same stream the other way brings 22 million send completions.
One operation a lock would need 66 million locks a second, 7.3 cycles each, with no
room left for a cache miss or a write-back of another unit.

So the sequencer keeps the lock for a run of operations of one QP. It takes the first
in the response cycle, and in each of the next five cycles it takes the next one if
that is from the same source (event queue or send completions), for the same QP, and
the CQE queue has room. An event also must be due, an EV_PROGRESS or an EV_RECV_CQE,
and not charged with a failing B. A run therefore holds at most 6 operations, and the
write-back is presented 6 cycles after the response at the latest, inside the 8 that
the context store allows. Each CQE enters the 8-entry CQE queue in the cycle after its
operation, the write-back carries the last ackPSN of the run, and one ackPSN update
leaves for the run. Flushes, SLVERR charges, QP errors and flush-done operations still
run alone, and a flush that is offered during a run ends it, so that the flush keeps its
place ahead of later events.

A run that finds nothing more to take spends one cycle finding out, so a
write-with-immediate packet costs one lock of about 8 cycles. Send completions seldom
form runs, because the in-flight tracker pops one WR per lock of its own, about 7 cycles
apart, so each costs a lock of about 8 cycles too. The full stream above then keeps the
sequencer busy for about 73% of the cycles on cache hits. A miss adds about 5 cycles to
a lock, so at 1,024 QPs, where most accesses miss, the sequencer carries only about 18
million packets and 18 million send completions a second. Held completions released by
a gap fill are served in runs of 6 in about 11 cycles (0.55 a cycle).

CQE writer
~~~~~~~~~~

``tsh_cmpl_cqe`` keeps the producer index of every CQ. It takes at most one CQE a cycle,
gives it the next index of its CQ and the phase of that pass, and appends it to a
16-entry gather queue. Consecutive CQEs of one CQ form a group, which is written as one
INCR burst of 64-byte beats, two CQEs a beat. A burst that starts on an odd entry
strobes only the upper 32 bytes of its first beat, and one that ends on an even entry
only the lower 32 bytes of its last beat. A CQE starts a new group when any of these
holds:

* its CQ differs from that of the newest group,
* the newest group has already been issued,
* it is entry 0 of its ring, so that no burst runs past the ring's end,
* its address is on a 4 KB boundary, or
* the newest group already reaches 8 beats (16 CQEs, or 15 from an odd entry).

The oldest group is issued as soon as the address register is free and fewer than 80
bursts are outstanding, unless the CQE in the stage behind it is about to join it. A
group therefore grows while CQEs of its CQ arrive back to back, as the runs of the
sequencer deliver them, and while the writer is held by the outstanding limit or by the
memory port. It never waits for a CQE that has not yet arrived. A lone CQE that finds
the writer free has its address on the memory port 3 cycles after the writer takes it,
as a single write did. The 101 receive CQEs of the gap fill example below arrive in runs
of up to 6 and leave in about 17 bursts, far below the limit.

*Example.* CQ 3 has 16 entries and its next index is 13. Six CQEs of CQ 3 arrive while
80 bursts are outstanding. Entries 13 to 15 form one group of two beats, the first
strobed on bytes 32 to 63 only. Entry 0 of the next pass starts a second group, and
entries 0 to 2 (phase 0) leave as two beats, the last strobed on bytes 0 to 31 only.

Send and receive CQEs at 22 million a second each make 44 million a second. A burst
turns around in the 1.5 us write latency plus about 12 cycles through the memory port
and the B report, 1.53 us, so by Little's law 67 CQEs are in flight. Bursts help only
while CQEs of one CQ queue up, and with a send CQ and a receive CQ served in turn every
burst can hold one CQE, so the writer allows 80 bursts outstanding (52 million lone CQEs
a second). Every write of the engine uses one AWID, so B responses come back in issue
order, and an 80-entry FIFO of {CQ, CQE count} matches each to its burst. The memory
port's B owner FIFO holds 32 placement, 80 CQE and 4 MSI writes, 116 of its 128
entries, and its W channel takes the lone CQEs' 44 million beats a second beside the
placement's 374 million (17 beats for an unaligned 1 KB packet), under the 480 million
it carries.

The gather queue is 16 registers of 137 bits, the fields of a CQE that can be nonzero,
because a beat reads two entries at once. The group FIFO (16 x 52 bits) and the burst
FIFO (80 x 9 bits) are ``tsh_fifo`` flops. None of them sits in a RAM wrapper, so ``make
synth`` does not count them as RAM, but they cost about 3,800 flops.

Each B response gives the register port one report {CQ, CQE count, error}, and the
same count goes to the done queue (Flush done). With an OKAY response on an armed CQ
the port clears the arm bit and sends the MSI. The MSI writer counts its writes from AW
to B response and starts none while 4 are out, so its share of the B owner FIFO is never
exceeded. The memory port routes MSI responses back to it by the owner FIFO like every
other write response. An MSI always follows the B response of the burst holding the CQE
that triggered it, and B responses in issue order mean that every earlier CQE of the CQ
is in memory too. An error response sets ERR_STICKY bit 0 and sends no MSI, as ``doc/interface.rst``
(Completion queue entry) states. The count feeds the CQEs-written counter one a cycle.

Placement SLVERR
~~~~~~~~~~~~~~~~

A placement SLVERR is charged to the first event stamped at or beyond the failing B.
Its number waits in a 148-entry FIFO until that event reaches the head. The unit then
locks the QP's context and sets place_failed in the completion group, and only if the
bit was clear does it owe the QP a remote operation NAK and an error request. Every later
event of the QP takes the lock like any other, finds place_failed and is discarded
without a CQE or an ackPSN update. The bit lives in the context, so any number of QPs
can fail at once and none is forgotten while its events are still in flight. It is
cleared when the register port zeroes the context at ERROR to RESET.

Owed reports are one bit per QP (1,024 flops). A scan takes one group of 32 QPs a cycle
and moves the first owed QP it finds into a report register, from which the NAK and the
error request leave together. Events never wait for a report. That matters because the
path manager's flush for one failed QP waits for the responder, whose output waits on
placement and on our event queue, so a unit that stopped its events until the path
manager took its next error request could deadlock, for example with 16 QPs failing at
once.

The FIFO holds the failing B numbers above the stamp of the last event that left.
Placement stops issuing bursts once its own 8 events and our 64 are queued, every
packet has at most two bursts, and every packet that writes also sends an event, so at
most 2 x 72 + 2 = 146 can wait there, and the FIFO has 148 entries.

Flush done
~~~~~~~~~~

A QP's flush is done once every CQE of the QP, its QP error CQE included, has had its
write response. CQEs of all CQs go through the CQE queue and the writer in the order in
which they are formed: the gather queue is read in order, a CQE joins only the newest
group, and groups are issued oldest first, so a burst holds CQEs formed back to back and
no CQE is issued ahead of one formed before it, whatever its CQ. B responses come back
in issue order, so we only count both ends. A 16-bit count of formed CQEs advances with every push into the CQE queue, and a
16-bit count of written CQEs advances by the CQE count of every B report, error
responses included. An error response therefore still completes the flush, although the
entries of its burst may be lost.

The flush conditions are checked under the lock by every operation of the QP: the QP is
in ERROR, resp_flushed and err_cqe_used are set (err_cqe_used only when a CQE was
reserved), the in-flight list is empty and sq_done has reached sq_pi. The first
operation that finds them met sets flush_queued, and at its write-back puts {QP, formed
count} into the 16-entry done queue, so that the count includes the operation's own
CQE. Once the written count has reached the head's count, the sequencer takes the head
ahead of every other operation, locks the QP once more and sets flush_done, which the
register port reads for ERROR to RESET. Between the two counts lie at most 1,305 CQEs
(the 8-entry CQE queue, the writer's input stage, its 16-entry gather queue and 80
bursts of 16), far inside the half range of the serial compare.

The done queue is filled at a write-back and emptied only by write responses, which
never wait on the sequencer, so the sequencer simply takes no other operation while the
queue is full. That takes 16 flushes within one write latency. No CQE is formed
meanwhile, and none is needed to drain the writer, because a group waits only for a CQE
already in the stage behind it and otherwise leaves as soon as the address register is
free (CQE writer). The last group of the QP's CQEs is therefore issued, however few
entries it holds.

*Example.* QP 17 holds the 100 completions of the gap fill example, and firmware moves
it to ERROR 50 cycles after the resend arrives. The completion unit takes its copy of
the flush at once and changes nothing. The responder takes its copy after the release
walk and emits EV_QP_ERROR behind the 100 completions and EV_PROGRESS. When that event
is released the QP-error CQE is formed, and as QP 17 has no WR in flight it enters the
done queue with the count of its error CQE. flush_done is set a few cycles after the B
response of the burst that holds the error CQE, about one write latency later, and an
ERROR to RESET before then is refused with FLUSH_PENDING.

Event slots
~~~~~~~~~~~

An event takes a slot when placement stamps it and gives it back when the completion
unit releases it, so the loop turns around in one memory write latency plus the wait
for the lock. Over that time placement can have at most 32 bursts outstanding. A packet
taken in order sends one EV_PROGRESS and at most its own receive CQE, and every packet
that writes has at least one burst, so in-order traffic brings at most two events a
burst. By the turnaround rule of "NoC credit flow control", section 3 (Turnaround time:
where the lower bound on buffer depth comes from), the slots must cover 32 bursts x 2
events = 64 at 1 us. At 1.5 us of write latency 1 KB write-with-immediates at 22 million
a second bring 2 x 22 M x 1.53 us = 67 events, so we keep 72 slots.

The 72 slots are the 8 of placement's event FIFO and 64 in the completion unit.
Placement's 32 bursts then set the limit at 1.5 us: one unaligned 1 KB packet in four
crosses a 4 KB boundary and takes two bursts, so the 32 carry about 16.7 million such
packets a second (20.9 million aligned), short of the 22 million. Only
EV_RECV_CQE and EV_QP_ERROR carry an immediate, a length or a status, so the completion
unit keeps its events in two FIFOs: an order queue of 64 x 52 bits {stamp, kind, QP,
PSN} that every event enters, and a payload queue of 56 x 72 bits {imm, length,
status} that only those two kinds enter and leave. Both keep event order, so the head of
the payload queue always belongs to the first such event in the order queue. An event
is taken only when both queues have room. The payload queue takes 56 entries, the most
that stays under 4,096 bits, so that a gap fill can fill nearly every slot with receive
completions (Gap fills).

*Example.* Sixteen QPs at MTU 4,096 each post a 2 KB write and a 256-byte
write-with-immediate together, so the 32 packets arrive back to back. Each write sends
one EV_PROGRESS and each write-with-immediate an EV_RECV_CQE and an EV_PROGRESS, 48
events for 32 bursts.
With only 24 slots placement would stop after 16 bursts, and the other 16 would wait
for the first B, one memory latency later. With 64 slots all 32 bursts go out at once
and 16 slots stay free.

A packet with no payload sends its events without a burst. Those events are due as
soon as the bursts before them are back, so they wait only for the lock.

The three queues are ``tsh_fifo`` flops, each under 4,096 bits, and sit in no RAM
wrapper, so ``make synth`` does not count them as RAM. The order queue (64 x 52), the
payload queue (56 x 72) and the failing-B FIFO (148 x 16) take 9,728 flops.

*Example.* Suppose placement had issued 40 bursts before QP 17's packets. The three
packets are one burst each (4,096 bytes on a 4 KB boundary, then 4,096, then 1,808), so
the first EV_PROGRESS is stamped 41, the second 42, and EV_RECV_CQE and the last
EV_PROGRESS are stamped 43. If B responses 41 and 42 are back but 43 is not, ackPSN
stands at 0x000202 and no CQE is written. When B 43 returns, the receive CQE {QP 17,
WRITE_IMM received, imm 0x5A01, ok} is written and ackPSN becomes 0x000203.

Gap fills
^^^^^^^^^

A gap fill is the case that sizes the slots again. The filling packet releases the held
completions that the new ePSN passes, up to 255 (Held immediates), as EV_RECV_CQE events
with a payload, up to one a cycle behind its own events. They are stamped behind the
filling packet's burst, so each of them holds its slot for that burst's write latency
*L* and then for its turn in a run. By the turnaround rule, a release of *H* held
completions runs at its own rate only if the slots cover what it brings within one
turnaround, min(*H*, *L*) with *L* in cycles, beside the in-order 72. At 1.5 us (720
cycles) that is all 255, 327 slots in all, and two queues of that depth would take
about 40,000 flops, against the least-area rule.

So the slots stay at 72 and the payload queue at 56. A release that fits the free slots
never waits. A larger one waits, once the slots are full, until the filling packet's
burst is back, and then goes on at the rate of the runs, 0.55 events a cycle. While it
waits the responder takes no descriptor and the receive buffer fills. With *S* free
payload entries the responder is therefore busy for about *L* + (*H* - *S*) / 0.55
cycles after the filling packet's burst, and the 32 KB receive buffer holds 1.3 us of
line rate.

*Example.* QP 17 loses PSN 0x000300 and holds the 100 completions of 0x000301 to
0x000364 (Held immediates), and nothing else is queued when the resend arrives. Its
burst is on the memory port about 0.1 us after its last beat arrives. The resend's own
EV_RECV_CQE and 55 held completions fill the 56 free payload entries within about 60
cycles, and the other 45 and the EV_PROGRESS wait in the responder. When the burst's B
returns, one write latency later, the runs take the events at 0.55 a cycle, so the last
receive CQE is formed about 190 cycles (0.4 us) after the B. The writer gathers the
runs into about 17 bursts, and the last beat is on the memory port a few cycles later.
The responder is busy for *L* + 85 cycles, 1.18 us at 1 us of write latency and 1.68 us
at 1.5 us.

The target for the time from the resend's last beat at the receive port to the beat of
the last receive CQE on the memory port is *L* plus 0.75 us (1.75 us at 1 us of write
latency, 2.25 us at 1.5 us), which leaves about 0.25 us over the figures above for cache
misses and other units' write-backs. The fill releases all 100 completions in PSN
order with no drop when nothing arrives behind the filling packet. With 4 KB writes
arriving behind it at line rate the receive buffer drops 1 or 2 frames, which the
sender resends.

Larger fills are not covered. 1 KB write-with-immediates at 22 million a second hold
about 250 completions over one gap, and a fill of 250 keeps the responder busy for about
*L* + 350 cycles, 1.7 us at 1 us and 2.2 us at 1.5 us. At full line rate the receive
buffer then drops about 10 and 22 packets, each resent, far past the 0.05 extra resends
per loss that the resend ratio leaves. The way out is to leave held completions in the
pool until they are due: the filling packet's EV_PROGRESS would carry the release, and
the completion unit would read and free the pool entries itself once that event is
due, so a release of any size takes one slot. That needs a second reader on the pool
RAM and is not built. It stands among the known issues.

Acknowledgment
--------------

Each responder report, completion NAK, ackPSN change, credit request and timer expiry is
one locked operation on the QP's ack group. An ACK falls due at once after ACK_COUNT
packets, for a duplicate, a new gap or a probe, for an ECN-marked packet, and for a
credit request. A NAK falls due at once. Otherwise the QP is put on the ACK timer queue,
a 256-entry FIFO of {QP, due time} that stays in time order because every QP waits
ACK_TIMER. An expiry sends an ACK only when something is new since the QP's last ACK:
a packet counted in pkt_count (out-of-order packets included), an ackPSN advance
(ack_psn_sent behind ackPSN) or an owed frame (below). An expiry that finds none of
these sends nothing. The timer is queued again while any of them is left, and while
ackPSN is behind ePSN in a QP that is not in ERROR, because its writes will still
complete. When the timer queue is full, a due ACK is sent at once instead.

The unit takes one operation at a time from five inputs, in the order completion NAK,
report, credit request, ackPSN change and expiry. An input that the others have passed
over its limit is urgent and goes ahead of those that are not, in the same order. The
limit is four, the number of other inputs, so no input passes an urgent one twice.
Expiries have a limit of one, because every due QP waits for all the heads ahead of it
in the timer queue and only expiries have a deadline. No input waits for more than seven
operations of others (an ackPSN change: four passes, then the three urgent inputs ahead
of it), and under a load that keeps every input full the expiries take every other
operation. For example, while reports of seven busy QPs keep that input full, an expired
timer of an eighth QP is taken after at most one report and the urgent inputs ahead of
it, where a fixed order would hold it for as long as the reports kept coming.

Credit requests and ackPSN changes do not queue in the unit. Each sets its QP's bit in
a 1,024-bit vector of its own (``tsh_ack_pick``), and a picker offers the first set
bit after the last one picked, in QP order, a group of 32 first and then a bit in it,
one cycle each. A request that finds no bit set is offered in the next cycle. The
operation reads rq_posted and ackPSN under its lock, so one bit stands for every
request since the QP's last operation of that kind, and both inputs are ready in every
cycle. A receive doorbell therefore never waits for this unit. Every operation of a
QP queues its timer for an ackPSN change as the ackPSN operation does, so any other
operation of the QP clears its ackPSN bit, and a busy QP's changes cost no operations of
their own. A request that lands in the cycle its bit is taken or cleared keeps the bit
set, because the operation may have read the context before the request's write. That
can cost one more operation, and for a credit request one more credit ACK with the same
total.

A QP in ERROR has a frozen ackPSN, and an ACK of it could answer the sender's probe
and clear its retries, so the unit sends it no ACK at all. An ACK that falls due for
it, or is owed, is dropped, and its timer is queued again only for an owed NAK. The
responder already drops its probes and data packets, so only reports taken before the
move reach the unit. Its NAKs leave as for any QP.

An ACK carries ackPSN as the cumulative PSN, ePSN with the 256-bit bitmap above it (read
from the responder while the lock is held, so they match), rq_posted as the credit
limit, and the ECN echo. A marked packet sets ecn_pending, and the QP's next ACK or NAK
carries the echo and clears it, so each mark is echoed once. A packet-caused ACK or
NAK goes on that packet's path, and a timer or credit ACK goes on ack_path.

Frames wait in the transmit builder, in 2-entry queues per priority (ACK_QUEUE_DEPTH),
where the builder computes their CRC on the way in. ``tsh_ack`` keeps a credit count
per priority for these queues. It starts at 2, a frame pushed takes one, and the
builder returns one when a frame of that priority starts on MAC transmit. A frame that
falls due uses the QP's priority from the context. With a credit it is pushed. Without
one it is owed: ack.owed keeps its kind, pkt_count and ecn_pending are kept, and the
QP goes on the timer queue. When a second frame falls due first, the owed kind becomes
the more serious of the two, in the order remote operation NAK, remote access NAK, RNR
NAK, sequence NAK, ACK. The owed frame leaves with the QP's next
operation that finds a credit, at the latest at its first expiry after XON, and a
frame sent by an expiry goes on ack_path. Note that an owed frame with a full timer
queue waits for the QP's next operation, at the latest the sender's probe one RTO
later.

The unit takes no operation while a priority that is not paused (``i_xoff``,
registered once) has no credit. An unpaused queue drains within one data frame, so its
frames are never owed, and a paused priority without credit holds up nothing. Frames
already queued for a paused priority leave at XON, whatever happened to their QP
meanwhile. An owed frame of a QP that is reset is dropped, because the unit acts on
nothing in RESET and the register port writes the whole ack group when the QP opens.

*Example.* Priority 2 is paused with two ACKs of QP 40 in its queue, so it has no
credit. A duplicate for QP 41, also of priority 2, makes its ACK owed and puts QP 41 on
the timer queue, while the gap ACK of QP 17 on priority 0 leaves at once. Expiries of
QP 41 during the pause find no credit and queue the timer again. At XON the two frames
of QP 40 leave, their credits return, and the next expiry of QP 41, at most 2 us later,
sends its ACK on ack_path.

The responder's bitmap port gives the acknowledgment unit a ready from flops. When its
read meets the responder's own bitmap read at a context response, the acknowledgment
unit's read goes first, and the responder reads a cycle later from its context register
while its check stage waits.

On the sender, ``tsh_retx`` takes each ACK under the lock. An ACK that advances acked_psn
resets the retry count, re-arms the RTO at now plus rto_us, frees WRs through the
in-flight tracker and wakes the scheduler. The credit limit is stored and a rise wakes
the scheduler too. ECN echo and progress go to the path manager. The tracker pops one
WR per lock whose end is covered, and each pop becomes a send completion in SQ order.

Frees do not pass through a queue. An ACK that advances acked_psn sets the QP's bit in a
1,024-bit pending-free vector at its write-back, and a picker offers the tracker one QP
whose bit is set at a time. It takes the first group of 32 with a bit set at or after
the group after the last pick, then the first bit in it at or after the bit after the
last pick, in two cycles. The round robin keeps a busy low-numbered QP from holding off
the frees of others. The tracker compares with the acked_psn it reads
under its own lock, so one free stands for every ACK of that QP taken before it. We do
this because the tracker can be busy flushing other QPs for tens of microseconds, and a
queue in front of it would stop ACK intake for every QP. The wake, path and error
queues still need room before an operation starts. Their consumers never wait on a
flush for long, because the path manager takes path events while a flush is held
(see Errors and flush).

*Example.* The partner's three reports leave pkt_count at 3, so QP 17 goes on the timer
queue at the first packet. At expiry 2 us later ackPSN is 0x000203, and one ACK
{ackPSN 0x000203, ePSN 0x000203, empty bitmap, credit limit} goes out on the path of the
last packet. On the sender, acked_psn moves to 0x000203, the WR is popped and the send
CQE {QP 17, WRITE_IMM sent, ok} is written. The QP leaves the RTO wheel at its next visit.

Loss recovery and failover
--------------------------

The RTO wheel has 256 buckets of 1 us linked through a 1,024-entry link RAM. The
retransmit manager detaches a bucket when its time comes and visits each QP on it under
the lock. A QP is linked at its deadline less RTO_LEAD (3 us by default), so the resend
has time for a WQE fetch and the payload re-read. A QP whose deadline is further out is
linked again, and each expiry moves the deadline by exactly rto_us, so expiries do not
drift. The one exception is a visit that comes more than a quarter of an RTO after its
deadline (after a pause or a wait for the range queue, below). That expiry moves the
deadline to now plus three quarters of rto_us instead, so the late resend has time to be
answered before the next expiry counts it as unanswered.

Operations and their cost
~~~~~~~~~~~~~~~~~~~~~~~~~

ACKs and NAKs, arms from the scheduler and wheel visits are each one locked operation,
and they run one at a time, in that order of priority. Arms and local losses wait in
one-entry holds at their ports, and ACKs in the intake described below. An arm that
waits goes ahead of any ACK that entered the intake after it (``arm_first_r``), so the
arms and ACKs of a QP are applied in the order the retransmit manager took them. A port
holds one lock at a time, so an operation takes the request cycle, the cache's answer
(3 cycles on a hit, about 5 on a miss) and the four decision stages up to the
write-back, 8 cycles on a hit and about 10 on a miss. At 1,024 QPs nearly every
operation misses. Three things keep the operation at that length:

* The highest and lowest set bits of an ACK's bitmap are found in a two-stage intake
  ahead of the sequence, while the previous operation runs, so an ACK sends its context
  request in the cycle it is taken.
* Linking a QP into a bucket (read the head, write the link, write the head) runs in a
  link engine beside the sequence and overlaps the next operation. Only a walk step
  waits for it, because both use the wheel RAMs. A walk reads the link of the QP it is
  about to visit before the visit starts, so the visit can link that QP elsewhere
  without cutting the rest of the detached list.
* An ACK with an empty bitmap does not wait for the SACK range engine, which only
  walks bitmaps.

A visit that finds nothing outstanding, no credit block and no RNR wait takes the QP off
the wheel at once, whether or not it is due. Every WR of a QP that sends one small WR
per DRR turn then costs three operations (the arm, its ACK and one visit).

The receive parser holds ACKs in an 8-entry control FIFO and drops the newest when it is
full, because the MAC cannot be held. A dropped ACK is not harmful on its own, since a
later one carries the same cumulative PSN. A dropped last ACK of a WR is harmful,
because nothing else follows it and the expiry then resends PSNs that the partner holds.
With all 1,024 QPs and WRs of up to 6,144 bytes, as in ``ref_scale_1024``, almost every
WR is acknowledged on its own by the partner's 2 us ACK timer, and ACKs arrive in bursts
of up to eight back to back behind each data frame that the partner sends.

With the intake, the link engine and the early leave, the control FIFOs of both engines
of ``ref_scale_1024`` (``make test``) drop no ACK. Between 270 and 560 us engine A's
manager runs 7,265 operations in 139,155 cycles and is busy 64% of the time, about 12
cycles an operation with the walk steps and the cache's grant. Engine A resends 73 data
frames for 47 lost. The 41 losses of QPs in selective mode cost exactly 41 resends. The
other 32 go to 6 losses of go-back-N QPs (every 16th QP of the test), whose partner
drops what follows a gap, so those packets are resent as well. The resend target
therefore holds in selective mode, and a go-back-N QP pays for every packet in flight
behind a loss.

The resend target is for data loss, with ACKs delivered. An ACK lost in the fabric has
the effect of a dropped one: when it was the last of its WR, the expiry resends what it
covered, up to the WR's unacknowledged packets. Sending every last ACK twice would
leave that cost only where both copies are lost, at one more operation per WR at both
ends, and is not built.

A QP is blocked on credit only while credit_wait is set and imm_started has reached
credit_limit. The scheduler sets credit_wait, in context byte 79, when a pick finds a
write-with-immediate that has not started and has no credit, and clears it with the
next new-data job. A plain write is never held for credit, so a QP that has used all
its credits and goes on with plain writes is not blocked, and its visits send no
credit probes. The flag can only be stale while credit has come back, and then the
credit compare alone makes the QP not blocked. A pick that blocks on credit with
nothing outstanding also arms the timer, so a QP whose last ACK came before that pick
still gets its probes.

An accepted ACK with nothing outstanding clears retry_count, so a QP blocked on credit
counts only unanswered probes in a row. When such an ACK answers a probe, it also tells
the path manager that the path works, which clears paths_tried as progress does.

Selective recovery
~~~~~~~~~~~~~~~~~~

Selective recovery runs on ACKs. After the write-back the range engine walks the zero
runs below the highest set bit of the bitmap, starting at the retransmit mark, and emits
each run as one loss range. The mark (kept relative to acked_psn) then moves to the
highest SACKed PSN, so a later ACK does not resend the same run. The in-flight tracker
splits each range at WR boundaries outside any lock, stepping from the per-QP cursor,
and emits one piece per WR and at most PIECE_PKTS (4) packets, so a long range becomes
several pieces. The scheduler fetches the WQE again into one of the 8 retransmit slots
and issues retransmit jobs ahead of new data. A slot is freed once its piece is issued,
so no piece holds a slot for more than 4 packets. Urgent pieces (the first packet of a
migration), ordinary pieces and new data each have a fetch register of their own,
offered to ``tsh_wqe`` in that order. The WQE fetch decides its ready a cycle ahead
from the offer that waits, so when a higher class replaces a waiting offer the
scheduler withdraws it for one cycle (``fetch_withdraw_r``). Urgent pieces also have a
pending queue of their own, so an urgent piece is taken while an ordinary fetch waits
for a slot and its job goes ahead of ordinary resends. A resend fetch never waits
behind a new-data fetch, because that one can wait for a WQE slot that only a pick
frees, a pick can wait for room in the arm queue, and the retransmit manager takes arms
only while the in-flight tracker, and so the scheduler, takes its pieces. Any part of a
piece that acked_psn already covers is skipped when the job is built.

Expiries
~~~~~~~~

The manager takes ACKs and NAKs first, then arms and rolls, then a wheel step (a walk
of a due bucket or a paused list, one QP of the wait list, or an orphan). A step that
those operations have passed over three times, by a wish registered the cycle before,
goes next, so a steady ACK stream delays an expiry by at most three operations per
visit instead of holding it back for as long as the stream lasts.

An expiry needs the age of what is outstanding. The scheduler keeps the packet count of
its last new-data job in last_job_npkts, next to token_time, which it writes at every job.
A job that goes on with its QP's turn within 16 ticks of the one before adds its packets
to the count instead, so the jobs of one turn count as one.
PSNs from next_psn - last_job_npkts up to next_psn are young while the job is less than
half an RTO old, and every older PSN is old. Parking a QP on the wheel leaves token_time
alone unless the last job is 1,024 ticks or more behind. Only then is token_time moved
without a job, and the scheduler clears last_job_npkts so that the last job counts as
old, which can only cost a needless resend.

The age is taken in ticks on the 12-bit token_time, which wraps every 512 us, so an age
read on its own can be short by any multiple of 512 us. The manager therefore trusts an
age only below 1,024 ticks (128 us) and keeps job_old, which says that the last job is
old whatever its stamp shows. Every operation on the QP sets job_old when it reads an
age of 1,024 ticks or more, and an arm, whose job is new, sets it from its own reading.
A QP with something outstanding is on the wheel, and the wheel visits it at least every
256 us (a deadline further out is linked into the bucket of its low 8 bits and linked
again from there). An age read below 128 us is therefore never more than 384 us old by
the next operation, and the next reading is exact. Two visits can be further apart, and
they set job_old as well: a due visit taken 128 us or more after its deadline (after a
pause or a wait for the range queue), and a visit while the wheel lags the time by
128 us or more. A job is young only when job_old is clear, its age is below 1,024 ticks
and below half the RTO. So at an RTO above 256 us a job between 128 us and half an RTO
old counts as old, which can only cost a needless resend. job_old stays set until the
next arm, so a QP that goes on sending while a job of it has aged past 128 us treats
its new jobs as old until nothing is outstanding.

An expiry then takes the first rule that fits:

1. When an old PSN at or after the partner's ePSN is outstanding, the old PSNs from ePSN
   are resent up to the lowest PSN that the last bitmap showed received, and a retry is
   counted. hole_length keeps that distance in 4 bits. All ones means the bitmap showed
   nothing within 14 PSNs of ePSN, and the resend then runs to the newest old PSN, which
   can repeat PSNs that the partner already holds in a long run of losses. The first
   expiry after an advancing ACK starts at the retransmit mark when that is past ePSN,
   because SACK recovery has resent everything below it since that ACK, and it sends a
   probe instead when nothing is left. When retry_count is already above 0, the
   previous expiry went unanswered and the resend is cut to the one packet at ePSN,
   mark or not, which also covers a SACK resend that was lost again.
2. When every old PSN is below the partner's ePSN and at least one old PSN is
   outstanding, or when ePSN equals next_psn, the partner holds everything that could
   have been lost and only ackPSN lags. A probe asks for a fresh ACK, and a retry is
   counted.
3. When every outstanding PSN is young, the deadline moves to rto_us after the last job
   (the job's age is taken off now plus rto_us). No retry is counted.
4. A QP blocked on credit (see above) with nothing outstanding sends a probe, and its deadline moves
   to now plus rto_us. It counts a retry only while probe_pending shows that the
   previous probe has no answer yet. Every accepted ACK clears probe_pending.
5. Anything else leaves the wheel.

Rule 3 applies only when every outstanding PSN belongs to the last job. That job was
then sent after the last advancing ACK with nothing outstanding, which is where the
failover bound starts, so moving the deadline to an RTO after it costs the bound nothing.
A QP whose old PSNs have all arrived but are not yet acknowledged (the partner's writes
are slow) takes rule 2 and counts a retry, so that a second job sent after the first
cannot hold the migration back by the gap between the two jobs.

Rule 4 restarts the deadline at the visit for the same reason. The probe after an
answered probe counts no retry (design review case 19), so a credit-blocked QP needs
five expiries to migrate where a QP with data needs four. Its bound starts at that
first unanswered probe. With each later deadline rto_us - RTO_LEAD after the one
before, the deadline that migrates falls 40 + 3 x 37 = 151 us after the visit that
sent the probe, at RTO 40 us.

Because the age is exact, rule 3 can apply again at the next expiry only when that job
is still younger than half an RTO, which happens below an RTO of 2 x RTO_LEAD. The
deadline then stays where rule 3 put it, and the QP is visited at each wheel step until
the job is old, so the resend still leaves by the deadline.

*Example.* At RTO 520 us a packet is sent at 0 and lost. The wheel visits the QP at
8 us and 264 us (bucket 5 of its target, 517 us), and the visit at 264 us reads an age
of 264 us and sets job_old. The expiry at 517 us resends the packet. Without job_old it
would read the wrapped age of 5 us, take rule 3 and move the deadline to 1,039 us.

In go-back-N mode an old ePSN resends everything from ePSN to next_psn, because the
partner drops what follows a gap, and a sequence NAK resends from the PSN in the NAK.
An expiry with retry_count above 0 resends only the packet at ePSN, as in selective
mode, and sets catch_up. The first accepted ACK then queues the go-back range from its
ePSN to next_psn - 1, the same step that follows a migration, so a run lost twice is
resent one round trip after the second expiry instead of at the third. Any accepted
NAK clears catch_up too. A sequence NAK queues its own go-back range, so when new data
sent after the expiry draws a NAK before the timer ACK arrives, the window is resent
once and not twice. An ACK taken before such a NAK still resends, and the NAK then
resends again, as any sequence NAK does.

An RNR NAK sets rnr_wait and moves the deadline to the NAK's tick count plus RNR_DELAY,
rounded up to a whole microsecond, without counting a retry. The wait is a least wait,
so unlike an expiry it takes no lead: the QP is linked in the bucket of the deadline
itself, and a visit finds it due only once the deadline has passed. The NAK asks for a
link even when the QP is on the wheel already. Its old link is then still threaded, so
the QP becomes an orphan (see Errors and flush) and is visited at every wheel step until
the walk reaches the old link. The visit that ends the wait resends from the partner's
ePSN and restarts the deadline at now plus rto_us. With RNR_DELAY at its reset value of
10 us the resend is queued 10 to 11 us after the NAK is taken, plus the wheel's lag.

An arm from the scheduler (a send with nothing outstanding) keeps the deadline of the
last advancing ACK, so the first send after an idle spell does not push it back. This
holds only while that deadline lies at most rto_us and at least RTO/2 + RTO_LEAD ahead
(23 to 40 us at RTO 40 us). Otherwise the deadline restarts at the arm plus rto_us. A
deadline closer than that would bring a visit that finds the new send less than half
an RTO old, and because the young count covers only the scheduler's last job, the
earlier jobs of the same burst would go as old and be resent while their ACK is still
on its way. The restarted deadline is where a correct young verdict would have put it.

*Example.* QP 17 has PSNs 200 to 219 outstanding, the last ACK reported ePSN 204 with
an empty bitmap, and the scheduler's last job sent 212 to 219 seven microseconds before
the expiry (RTO 40 us). The expiry resends 204 to 211 and leaves 212 to 219 to the
ACKs that are still on their way. Had the ACK reported ePSN 212, the expiry would have
sent a probe and counted a retry.

A full range queue
~~~~~~~~~~~~~~~~~~

Resends and probes of expiries leave through the 8-entry range queue. A visit that
needs the queue and finds it full changes nothing in the context. It counts no retry,
keeps its deadline and mark, and puts the QP on a wait list instead of a bucket. The
wait list is a FIFO chained through the link RAM like a bucket, with head and tail
registers. Whenever the queue has room and no operation is due ahead of it, the QP at
the head of the list is visited again, so a waiting QP is visited once per entry that
frees up and not once per bucket.

A visit waits on the list for as long as the queue stays full, and its retry is counted
only in the write that pushes its range, so a local queue never moves a QP to another
path or to ERROR. The queue is full only while the in-flight tracker and the scheduler
are busy with earlier resends. Paused resends are set aside (see Expiries under pause),
so the queue drains at the rate the scheduler issues resends.

A wait that ends less than a quarter of an RTO after the deadline changes none of the
later visits. A longer one moves the deadline to now plus three quarters of rto_us, as
any late visit does, which delays the later visits, the migrating one included, by the
excess. Migration gives the time this leaves the late resend. A whole RTO would give it
more, but it would also move the deadlines of QPs on a dying path whose visits come a
few microseconds late in a busy bucket, and so stretch the failover bound.

Expiries under pause
~~~~~~~~~~~~~~~~~~~~

A due visit of a QP whose priority is paused would only send a resend that cannot leave.
The visit therefore changes nothing in the context and puts the QP on the paused list
of its priority instead of a bucket. There are eight paused lists, one per priority,
FIFOs like the wait list. When XOFF of a priority falls, its whole list is taken at once
as if it were a bucket that had just come due, ahead of the wait list and the next
bucket, and every QP on it takes the expiry it missed, oldest first.

The migrating expiry is not parked. It moves the QP to its next path at once, and its
one-packet resend is set aside like any other paused resend.

Resends already on their way when XOFF rises, and those that ACKs, NAKs, local losses
and migrations bring during the pause, are handled in the scheduler. A resend op whose
QP's priority is paused leaves the piece at the head of the retransmit or urgent queue
(``retx_paused_r``) as long as nothing else waits: no second piece in the ready queues,
nothing pending a WQE read and no piece at the input. The piece keeps its WQE there,
so a short XON is enough to send it. As soon as another resend waits
(``o_aside_go`` of ``tsh_sched_retx``), the op takes the paused piece off the head,
frees its retransmit WQE slot and sets it aside, from the PSN it had reached. The op
writes nothing in the context, and the next op can be another resend.

``tsh_sched_retx`` holds up to 16 set-aside pieces (ASIDE_DEPTH) in a table of {QP,
priority, path index, PSN, packet count, probe}, 44 bits an entry. With the table full,
the piece is dropped instead and sent to the retransmit manager as a drop, which runs
DO_ROLL under the lock. That op moves the mark back to the dropped PSN, or clears
probe_pending for a dropped probe. The next ACK's SACK walk starts at the mark and the
first expiry after an advancing ACK starts there too, so the dropped PSN is resent
like a fresh loss. A drop can resend PSNs between the new and the old mark a second
time, which only happens past 16 set-aside pieces.

The retransmit manager asks the scheduler whether the QP of each operation has a piece
in the table or in its output register (``o_aside_query_qp``, answered from a register
a cycle later, long before D1 samples it), and it checks its own hold as well. A visit
that would expire while the answer is yes sends nothing, counts no retry and moves the
deadline as any expiry does, because the set-aside piece will go at XON. Without this, the
paused-list visits at XON would resend what the table releases a few cycles later. A QP
whose paused frames were all discarded as local losses would then send its whole job
twice after XON, once from the table and once from its first expiry, which finds every
PSN old.

An entry whose priority's registered XOFF bit is low is offered to the retransmit
manager, lowest index first, as a range with its path index known. The manager takes it
through a one-entry hold into the range queue, after SACK ranges and local losses, and
it goes through the in-flight tracker and the WQE fetch again like any resend. A piece
whose QP has moved on is dropped at the scheduler's path check, and one that the
acknowledged PSN has passed is trimmed to nothing. A flush op clears every entry of its
QP. A set-aside piece costs one WQE read before it is set aside and another when it is
taken up, which the pause leaves time for.

A paused list of N QPs takes about 10N cycles to visit after XON, and the set-aside
entries enter the range queue one every few cycles. Each resend then needs a WQE read
and waits behind the resends queued before it and the new data already in the transmit
builder. With up to 8 resends waiting and 12 packets in them, the first packet of each
leaves within 10 us of XON at full load (1 us of visits and fetches, 2 us of resends
ahead and 6.7 us of new data, as in the budget below).

A QP that goes to ERROR keeps whatever link it has on the RTO wheel, in a bucket, on the
wait list or on a paused list, and ERROR to RESET does not wait for it (see Errors and
flush).

Short XON intervals are the weak spot. A set-aside piece that is queued again at XON
needs a WQE read before its job can be issued, and if XOFF returns within that read it
is set aside again. The paused-list visits at XON see the piece still in the table and
count nothing. A visit that falls due while the piece is between the table and the
wire cannot see it, counts its retry and resends. Without contention the piece stays
at the head with its WQE and is sent in the first interval.

Why a dead path gets at most one packet per RTO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cut after an unanswered expiry is what keeps a dead path from eating the line.
Suppose 64 QPs share a path that dies at full load. An unanswered expiry of each QP
costs one 4 KB packet, 64 packets or 10.9 us of line time per 40 us RTO. If every QP
resent a DRR quantum (65,536 bytes) instead, the same RTO would cost 4 MB, or 168 us of
line time, and the retransmit queues would still be full of dead-path resends when the
QPs migrate. The first expiry is not cut, because it resends only PSNs that are older
than half an RTO and still unacknowledged. For all QPs together those were sent within
about RTO/2 plus one round trip before the expiries, so they take about as long to
resend (roughly 25 us of a 40 us RTO) and are gone before the second expiry.

On a live path the cut only slows a rare case. When a whole resend is lost again, the
second expiry sends the packet at ePSN, and its ACK brings the bitmap that lets SACK
recovery resend the rest. In go-back-N mode that ACK finds catch_up set and resends the
rest from its ePSN. On a dead path no ACK comes, so catch_up costs nothing there.

Migration
~~~~~~~~~

The expiry that would pass retry_limit is visited MIGRATE_LEAD ahead of its deadline
instead of RTO_LEAD, because the first packet on the new path needs more lead than an
ordinary resend (see the budget below). MIGRATE_LEAD is 4 x RTO_LEAD (12 us by
default), but never more than rto_us / 4, both in whole microseconds. A lead of 12 us
at RTO 12 us would put the migrating visit before the deadline of the expiry ahead of
it, and the last retry would never be answered. With the bound, the migrating visit
comes at least three quarters of an RTO after the time the visit before it was due
(RTO + RTO_LEAD - rto_us / 4). At RTO 40 us the lead is 10 us and at RTO 16 us it is
4 us. A visit that waited on the wait list or a paused list runs late, and since a
late visit moves the next deadline to at least three quarters of an RTO after itself, its
resend then has at least 3/4 RTO minus the lead before the migrating visit (20 us at RTO
40 us). Pushing the migrating deadline out in that case would stretch the failover
bound, so we accept it. Below RTO 12 us the bounded lead is shorter than RTO_LEAD, and
the migrating visit comes later than an ordinary one would (at the deadline from RTO
1 to 3 us). No target is set at such RTOs, and the packet on the new path then leaves
after the deadline.

The retransmit manager sees that the next expiry migrates when retry_count equals
retry_limit, and links the QP at the earlier bucket. Both the due test and the bucket
take the same bounded lead, computed per QP from rto_us. Every other expiry keeps
RTO_LEAD, and the deadline itself still moves by exactly rto_us.

At that visit the retransmit manager sends a retry-exceeded event and holds a one-packet
resend of acked_psn, marked urgent (or, for a QP blocked on credit, a probe). The same
write clears retry_count and probe_pending, so the new path gets its own
retry_limit expiries. The path manager moves path_idx to the next path, counts it in
paths_tried and pulses o_migrate_done in the cycle after the cache takes its write.
Only then is the held resend released, so the scheduler, which reads path_idx when it
builds each job, sends it on the new path.
The visit also sets catch_up and moves the mark to the end of the window. While the
resend is held the wheel waits, but ACKs and arms go on, because the path manager can
wait on flush consumers that in turn wait on the retransmit manager. Progress clears
paths_tried. When paths_tried would pass path_count_m1, the QP goes to ERROR with
status 5.

The rest of the window is resent when the new path answers. The first accepted ACK of a
QP with catch_up set queues an ordinary go-back range from the partner's ePSN to
next_psn - 1 and clears catch_up. When that ePSN equals next_psn, everything has
arrived and only catch_up is cleared. If that ACK is lost, the next expiry on the new path
resends the old PSNs as usual. The scheduler drops every piece that was split before the
move, because its path index is the old one.

Urgent work never waits behind ordinary work in the retransmit manager or the in-flight
tracker:

* The urgent resend leaves the retransmit manager through a register of its own that is
  offered ahead of the range queue.
* The in-flight tracker takes an urgent range ahead of ordinary ranges. A walk of an
  ordinary range that finds an urgent range waiting stops after its current piece, keeps
  the rest of its range in a resume register and goes on from the cursor once the urgent
  range is done. Ranges enter through two one-entry holds, one for each kind, and the
  range ready, a flop, cannot see the kind offered. While an ordinary range is held, an
  urgent offer is therefore refused for one cycle, noted, and let in the next cycle.
  This relies on the retransmit manager keeping an urgent range offered, unchanged,
  until it is taken, which ``a_urgent_offer_held`` checks.
* An urgent piece leaves the in-flight tracker through its own output register, which the
  scheduler sees ahead of the ordinary piece queue.
* The scheduler takes an urgent piece while an ordinary fetch waits, and the WQE fetch
  keeps the last free retransmit slot for an urgent fetch.
* The migrating visit needs no room in the range queue. An ordinary visit waits for
  room on the wait list without counting its retry (see A full range queue).

Because the migrating visit comes MIGRATE_LEAD before the deadline, a path is given up
that much early (10 us at RTO 40 us), and an ACK that would have arrived in that time no
longer keeps the QP on it. The specification takes this exit: an ACK taken before the
migrating visit clears retry_count and the QP stays, and one taken after it is the
first ACK on the new path, which resends the rest of the window through catch_up.

Leaving only at the deadline leaves 1 us, the slack of the requirement, from the
decision to the first packet on the new path. A payload read started after the deadline
uses up that 1 us by itself at 1 us of memory latency, so the first packet must be read
and staged before the deadline and held until the deadline decides. The exit at the
deadline is not built. There are three ways to build it.

The first holds the prepared frame from the migrating visit at MIGRATE_LEAD. With 64 KB
jobs ahead of it the frame waits in staging for up to about 9 us, and in
``ref_failover_64`` the migrating visits come about 2.7 us apart, so four held 4 KB
frames would fill the 16 KB of staging and stop the line (design review case 45).

The second reads only the WQE ahead and keeps it in the QP's retransmit slot. The
payload read would then come back behind up to 56 KB of committed reads, because every
payload read uses ARID 1, and it would still have to start about 1.5 us before the
deadline into 4 KB of staging. A staging area of its own for held frames does not fit,
because the RAM is at 159.89 KB of the 160 KB allowed (``make synth``).

In the third (design review cases 56 to 62), a prepare visit 6 us before the deadline
sends a held one-packet resend, built with the next path's route, and new-data jobs are
cut to 16 KB so that the frame waits in the shared staging for about 3 us at most. At
the deadline the retransmit manager sends the builder a release after the path write, or
a cancel when an advancing ACK came first, and the builder frees a cancelled frame like
a covered one. It costs no RAM and about 250 flops. It allows only two migrating
deadlines in the same microsecond, where the built design allows about 20, because each
first packet takes 0.17 us of the 1 us of line time. It leaves 0.3 us of margin before
the deadline at 1 us of memory latency, and its job cap makes a 64 KB turn four
scheduler picks. It needs the migration model to gain the prepare, release and cancel
messages first, and the payload figures measured again with the job cap.

``ref_answer_before_migration`` checks both sides of the exit that is built.

Budget for a migration resend
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table bounds the time from the migrating visit to the first packet of the QP on the
new path, at RTO 40 us, retry limit 3, DRR quantum 65,536 bytes and MTU 4,096, with 64 QPs
at full load on the dying path. A 4 KB packet takes 0.17 us on the 200 Gb/s line.

=========================================  ==========================================  =======
Step                                       Bound                                       Time
=========================================  ==========================================  =======
Visit, path write and release              about 64 cycles, times the migrations       0.13 us
                                           ahead of it in the same bucket              each
In-flight tracker                          one ordinary piece step, then the urgent    0.1 us
                                           walk
Retransmit slot                            the WQE fetch keeps the last free           0.2 us
                                           retransmit slot for urgent fetches, and
                                           the scheduler takes an urgent piece while
                                           an ordinary fetch waits, so only another
                                           one-packet urgent piece can hold it
WQE read                                   1 us memory latency, reads in order         1.1 us
Urgent pieces ahead                        up to 4 one-packet urgent jobs              0.7 us
Job register, job being read, committed    64 KB + 64 KB + 56 KB of new data at        7.4 us
payload                                    25 GB/s, which already covers the payload
                                           read of the urgent packet
Total, one migration in its bucket                                                     9.6 us
=========================================  ==========================================  =======

MIGRATE_LEAD at RTO 40 us (10 us) plus the 1 us of slack in the requirement gives
11 us, which leaves 1.4 us, or about 10 more migrations in the same 1 us bucket. Under
DRR at full load the QPs take their turns one after another, a quantum (2.7 us of line time) apart, so the sends and
ACKs that set their deadlines, and hence their migrating visits, are spread by that much
and meet at most two to a bucket. The bound does not hold when more than about 10 QPs
had their deadlines set within the same microsecond. The largest
item is the new data already handed to the transmit builder, which the scheduler cannot
overtake.

``make test`` measures the result in ``ref_failover`` (8 QPs) and ``ref_failover_64``
(64 QPs at full load), from the time the specification's rules last set each QP's
deadline to its first packet on the new path. The worst QP takes 157.0 us and 156.6 us,
so the migrating visit at 150 us is followed by its first packet within 7.0 us.

The bound is measured from the later of the QP's last advancing ACK and its first send
after that ACK with nothing outstanding, and for a QP blocked on credit from its first
probe that gets no answer. A QP that has nothing outstanding when the
path dies starts its RTO only with its next send into the dead path, so measured from
the death it resumes later by the time it waits for that turn (up to a DRR round, 174 us
with 64 QPs at full load). Sharing a failed path among the QPs that use the same route
would cure this (see Not built yet).

*Example.* With rto_us 40, retry_limit 3 and two paths, path 0 dies right after the last
ACK at time 0. Visits come at 37, 77 and 117 us (the lead is 3 us) for expiries 1 to 3.
The first resends the old PSNs, the second and third one packet each. After the third,
retry_count equals 3, so the fourth visit comes at 160 - 10 = 150 us (the lead is
min(12, 40 / 4) us). It migrates to path 1 and releases the urgent resend of acked_psn,
which leaves within the 9.6 us of the budget, by 159.6 us. The ACK from path 1 then queues the rest of the window.

Errors and flush
----------------

Every unit that finds an error sends {QP, status} to the path manager, which takes
requests round robin. For a QP in INIT, RTR or RTS it writes ERROR and sends one flush
request, held until the scheduler, the in-flight tracker, the responder, the
completion unit and the transmit builder have each taken it. Path events that cannot
migrate (no retry_exceeded) are still taken while that flush is held, because the
retransmit manager's ACK intake waits for room in its path queue. Error requests and
migrating events wait for the held flush to be taken. A migrating event that arrives
meanwhile waits at the head of the path manager's one-entry event hold, and the events
behind it wait in the retransmit manager's path queue, so no event is lost or passed.

A move to ERROR by firmware must take account of every ACK that arrived before the
QP_CMD write. So before the path manager takes an error request of the register port, it
fences the retransmit manager's ACK input. The fence starts 16 cycles after the request
is seen, which covers the receive parser's verdict latency, and ends when the manager
has written back CTRL_FIFO_DEPTH + 2 ACK operations since the start (the FIFO, the
intake and the operation in hand), or when its intake and the parser's control FIFO
are empty and no ACK operation runs. Either way every ACK that was in the
parser or its FIFO when the fence started has written acked_psn. The fence waits on the
manager alone, which takes ACKs ahead of all its other work, so it ends within about
10 ACK operations (about 0.3 us).

A remote access or remote operation NAK both advances acked_psn and asks for the error.
The tracker's flush pops the WRs that its ackPSN covers with success, whichever of the
free and the flush it takes first, so the error status goes to the first WR that the NAK
does not cover.

The flush must also find every started WR in the QP's list, because the end of the
tail WR is taken from next_psn (or wr_psn while a WR is part sent). An append can wait
a long time in the scheduler's 2-entry append queue, since while four flushes take turns
in the tracker's re-queue FIFO no new request starts until one of them ends. The
scheduler queues a QP's appends under its context lock, so every one of them is queued
before the path manager writes ERROR. The tracker therefore counts the appends in that
queue and in its own hold when a flush arrives (``i_append_queued``), and starts the
flush only after that many appends have started. An append that finds its QP in ERROR
is linked as usual, and only one that finds sq_done at sq_pi, with the flush done, is
dropped. For example, with 33 QPs moved to ERROR one after another
(``acked_before_error``), one QP's append of a 1 KB WR started 3,000 cycles after the
partner's ACK for that WR was applied. Without the wait, its flush took the tail's end
3 PSNs too far and failed a WR acknowledged 786 cycles before the QP_CMD write.

=====================  ==============================================================
Unit                   Flush action
=====================  ==============================================================
In-flight tracker      Starts once the appends queued ahead of it are linked, then
                       pops every started WR, one per lock. A WR whose end the
                       acked_psn read under that lock covers completes with success.
                       The first WR that it does not cover completes with the error
                       status, or the WR that the request names, and the rest with
                       FLUSHED. It then completes the WRs that never started, up to
                       sq_pi, with FLUSHED. A free that finds the QP in ERROR is
                       dropped and its WR is completed by the flush.
Responder              Frees the QP's bitmap and held immediates
Scheduler              Takes the QP off its list or the wheel at once, frees its
                       WQE slots, clears its deficit and its set-aside resends.
                       Retransmit pieces of a QP not in RTS are dropped when
                       reached.
Completion             Writes one QP-error CQE on the receive CQ when the responder's
                       EV_QP_ERROR, the QP's last event, passes (resp_flushed), also
                       when a failing write is charged to it or place_failed is set.
                       Its own copy of the flush changes nothing. Sets flush_done once
                       the in-flight list is empty, every posted WR has its send
                       completion, and every CQE of the QP has had its write response
                       (Flush done)
Retransmit manager     Not a consumer. The QP's link on the RTO wheel stays and is
                       dropped when reached
Transmit builder       Drops the QP's jobs and packets and releases its staged frames,
                       and takes the flush once the jobs queued before it are cut
=====================  ==============================================================

ERROR to RESET is refused with MOD_FLUSH_PENDING until flush_done is set and the QP is
off the scheduler's lists and holds no WQE slot. The register port then zeroes the
context and releases CQE reservations that were never used.

The RTO wheel is not waited for, because its lists are singly linked and a QP cannot be
taken out of the middle of one. A QP in a bucket would hold up its reset for up to an
RTO, and one on a paused list until XON. Instead the wheel keeps a linked bit per QP,
set when the QP is linked and cleared when the walk reads its link, and drops a link
request for a QP whose bit is set. A QP that is reset and opened again while its old
link is threaded is therefore never linked twice. Its first arm sets on_wheel as usual,
and its dropped link makes it an orphan, as a QP that waits on an RNR NAK does (see
Expiries). ``tsh_retx_wheel`` keeps an orphan bit and a due bit per QP (2,048 flops),
so any number of QPs can be orphans at once. At every wheel step each orphan becomes due,
and a scan offers the due orphans of one 32-bit word at a time for a visit of its own,
after the due bucket, so its expiries come on time whatever its old link waits for. The
walk that reads the old link clears the QP's orphan bit, and that visit links it at its
own deadline. A visit that finds on_wheel clear drops the link. Each orphan costs one
visit per microsecond, so a storm of RNR NAKs on n linked QPs adds up to n visits a
microsecond until their waits end.

*Example.* A packet of QP 17 carries an rkey whose tag does not match MR 0x31. The
partner's responder NAKs it (remote access), emits EV_QP_ERROR and sends an error
request, and its QP-error CQE is written when the event is released in order. On the
sender the NAK makes the retransmit manager request ERROR with status 3, the head WR
completes with status 3 and every later started WR with status 6.

Credit loops
------------

Every buffer keeps the invariant of "NoC credit flow control: how an on-chip network
keeps router buffers from ever overflowing", section 2 (The credit flow-control loop: one
ticket per flit): in flight plus occupied plus credits held equals depth. Its section 3
(Turnaround time: where the lower bound on buffer depth comes from) sizes each loop as
turnaround times rate, and the background is "Chapter 2: Routing Algorithms and Flow
Control", section 2.5.1 (Credit-Based Flow Control). Most loops carry the invariant as a
concurrent assertion in the owning module.

==================  ==========  ============  ===================  ============================
Loop                Depth       Holder        Returned when        Turnaround that sizes it
==================  ==========  ============  ===================  ============================
Frame slots         16          segmenter     frame leaves or is   two packets cut ahead of the
                                              discarded            filler plus frames filling
                                                                   and staged, at most 16 KB
Staging pages       16 of 1 KB  filler        frame leaves or is   first R beat to last
                                              discarded            transmit beat, about 150
                                                                   cycles a frame
Committed payload   56 KB       read issuer   byte leaves on MAC   1.5 us read latency at line
                                              transmit             rate plus 16 KB of staging
Payload reads       16 tags     read issuer   last R beat          56 KB in reads of up to 4 KB
Transmit job queue  14 jobs     read issuer   segmenter starts     one job a read tag, less the
                                              the job              job being cut and one tag
WQE reads           8 tags      WQE fetch     last beat of the     about 1.35 us a fetch, 23.7
                                              burst lands in its   million WQEs a second in
                                              slot                 bursts of 4 against 22.1
                                                                   million 1 KB WRs
WQE slots           56 + 8      WQE fetch     WR fully issued,     one per active QP, and
                                              piece done, fetch    about 30 fetching with 1 KB
                                              error, flush         WRs at line rate
In-flight table     2,048       in-flight     cumulative ACK pops  WRs started and not yet
                                tracker       the WR, or flush     acknowledged, all QPs
Receive buffer      512 beats   receive       placement reads the  placement waiting on AW
                    (32 KB)     parser        beat, or a drop      and W ready
Control FIFO        8 frames    receive       retransmit manager   one locked operation per
                                parser        takes the ACK        ACK
Placement writes    32 bursts   placement     B response           1 us write latency at line
                                                                   rate in 1 KB packets,
                                                                   about 24 bursts
CQE bursts          80          CQE writer    B response           44 million CQEs a second in
                                                                   1.53 us, one CQE a burst
                                                                   (CQE writer)
Event slots         8 + 64      placement     completion unit      2 events a packet at 22
                                              releases the event   million packets a second in
                                                                   1.53 us, gap fills up to 56
                                                                   (Event slots)
Bitmaps             64          responder     ePSN passes the      QPs with a gap open at once
                                              last set bit, or
                                              flush
Held immediates     256         responder     the release walk     one QP's window of one-packet
                                              reaches the entry,   write-with-immediates
                                              or flush             (Held immediates)
Receive slots       posted      sender        the next ACK         one fabric round trip
(end to end)        total       (credit       carries the raised
                                limit)        total
CQ ring             2^log_size  register      firmware writes the  set by firmware
                                port          consumer index
ACK frame queues    8 x 2       ACK unit      the frame starts on  one frame on the wire
                                              MAC transmit
ACK timer queue     256         ACK unit      expiry, or an ACK    QPs with unacknowledged
                                              at once when full    packets within 2 us
Memory write        128         memory port   B response           32 placement, 80 CQE bursts
owners                                                             and 4 MSI writes in flight
==================  ==========  ============  ===================  ============================

Receive is the one place that drops rather than holds credit. Pausing the partner would
need on/off flow control, and section 5 of the same document (Comparison with on/off
flow control: the price of saving wires) shows that the XOFF high-water mark must leave
room for a full loop delay at line rate. Over a 10 us fabric round trip at 200 Gb/s that
is 250 KB for each paused priority, more than the whole RAM budget. So the parser keeps
``o_rx_tready`` high, drops whole frames when the buffer is full, counts them, and lets
the sender's SACK and RTO recover them. Only receive slots are end-to-end credits, and
they cost no buffer.

Scheduling and rate control
---------------------------

The scheduler runs deficit round robin over the ready list, as described in "Chapter 2:
Routing Algorithms and Flow Control", section 2.6.2 (Scheduling Algorithms), with the
deficit kept exactly in payload bytes. A turn adds DRR_QUANTUM (at least 4,096 bytes).
A job then takes whole packets while their payload fits the deficit: a full packet is
charged the MTU and the last packet of a WR its own bytes. What is left carries to the
next turn, up to the quantum plus the MTU minus 1, which is the most a turn can leave
when it stops for something other than the deficit (window, bucket, pause or a WQE not
yet read). Retransmit pieces go ahead of picks and are charged to the same deficit,
which may go down to -65,536 bytes. A paused retransmit piece stays at the head while
new data gets the next turn.

Deficit storage
~~~~~~~~~~~~~~~

The exact deficit needs 18 bits: it runs from -65,536 to 135,166 bytes (a quantum of
131,071 plus an MTU of 4,096 minus 1), and it is stored with a bias of 65,536. The
scheduler group of the context has no bits to spare for it. Of its 128 bits, 100 are
read by other units at their full width (next_psn, sq_ci, wr_psn, wr_active,
slot_valid, imm_started, list, token_time and last_job_npkts), and slot and tokens use
all of theirs. So context byte 79 keeps deficit bits 17:16 and a valid bit, and bits
15:0 sit in a scheduler RAM of 1,024 x 16 words, four more 512 x 8 macros tiled like
the link RAM. The RAM is never swept. A context whose valid bit is
clear (every context after the reset sweep and after RESET) reads a deficit of 0, and
every write of the deficit sets the bit. The RAM is read with the context request of a
pick or resend, whose response carries byte 79, and it is written in the decision
cycle, so one port serves both.

Reading ahead
~~~~~~~~~~~~~

A QP whose WRs end often must not lose its turn while its next WQE is read, so the
scheduler reads up to three WQEs ahead of the one in use. The QP's chain of slots is
kept in flops, one entry per slot index: the next slot, a done flag for a WR that
is fully issued, and, in the entry of the slot that the context names (the head), the
count of read-ahead WQEs that have landed, the count issued, the chain's last slot, a
release flag and a turn-open flag. A pick that sends a job of an unpaced QP also asks
for one read-ahead burst that fills the chain up to three WQEs behind its head slot.
The burst is issued only while the new-data fetch register is free and ``tsh_wqe``
has at least 16 free new-data slots, and it holds the smallest of three counts:

* three, less the reads already issued behind the head slot,
* the WRs posted beyond those already issued,
* the WQEs left before the end of the ring or of its 4 KB page (the page rule under
  WQE fetch).

While any QP waits on the fetch queue, the burst holds one WQE, so the chain grows by
one WQE per pick. A slot is worth more as the first WQE of a waiting QP than as the
third of a QP that already sends. With bursts of three, the first QPs to land hold
three slots each and take several turns while others still wait for their first slot
(64 backlogged QPs of 64 KB WRs in ``ref_failover_64``).

So a chain never holds more than three reads behind its head slot, and the 8 read tags
of ``tsh_wqe`` bound the reads of all QPs together. The 16 free slots are a rule for
starting a burst, so a burst of three can leave 13. The reserve keeps read-ahead from
taking the slots that QPs on the fetch queue need. The counts are taken before the
job, so a job that promotes a landed WQE leaves two reads behind the new head until the
next pick. Reading one further there puts the first stretch after a rate cut in
``sched_aimd`` out of its tolerance. Paced QPs read no WQE ahead, because most of their
jobs end in a park, which gives the slots back. A read-ahead result comes back as a
fetch result marked as such, and its op locks the context. If the QP is in RTS, still holds its head slot and the index
is the one expected next, the slot is linked at the end of the chain in the flops.
Otherwise the slot is freed.

A job takes at most the quantum's worth of full packets, like a resend job, so the
migration budget under Loss recovery and failover is unchanged. What the turn has left
is spent in further jobs. A QP whose turn goes on is put back at the head of the ready
list with the turn-open flag set, and a pick of a QP with that flag adds no quantum.
The turn goes on while the deficit left covers one full packet, unless the job parks a
paced QP or ends a write-with-immediate. The partner releases the immediate's
completion about a write latency after its last packet arrives, and until then its ACKs
carry an ePSN ahead of the ackPSN, which the retransmit manager reads as a loss of the
immediate's packet once later packets of the QP arrive. Ending the turn there leaves a
round of the ready list for the completion. When a job ends its WR, sq_ci advances and the chain decides what follows:

* With a landed WQE, the next slot becomes the head, the finished slot is freed, and
  the turn goes on.
* With none landed but a read in flight or issued by this pick, the finished slot
  stays as the head, marked done, and the QP waits off the lists (list code of the
  fetch queue, not linked). The same pick has filled the chain, so up to three reads
  are outstanding during the wait. The first landing makes its slot the head and puts
  the QP back at the head of the ready list, with its turn still open if it was, so
  the wait costs no turn, and the landings behind it are linked to the new head.
* With nothing read ahead, more WRs posted and no read-ahead possible (fetch register
  busy or fewer than 16 free slots), the slot is freed and the QP goes to the fetch
  queue. Its deficit carries.
* With no WR left, the QP leaves the lists and its deficit is cleared.

Every pick, landing and wake checks the QP state under its lock. One that finds the QP
out of RTS does what the flush op does (list code 0, slots given back, deficit cleared)
and issues no job or fetch. A QP that gives its slots back (window or credit short,
parked, flushed, or out of RTS) frees its whole chain through a free queue that hands
``tsh_wqe`` one slot a cycle. If a read-ahead is still in flight the chain is only
marked for release, slot_valid stays set, and the last landing frees every slot and
clears slot_valid. The landings before the last one are still linked. A wake of a QP
in RTS whose chain is marked for release cancels the release, and it must find the
chain whole, because a landing freed before the wake would leave a gap. Every later
landing would then miss the index expected next, and the QP would wait off the lists
for a WQE that never lands. A landing that finds the QP out of RTS frees the chain in
any case. A QP on the ready list holds at most four new-data slots.

A paused pick issues one read-ahead when none is issued yet and no job has been sent
for 256 cycles (0.53 us), under the same conditions as a pick that sends. The QP then
has its next WQE in hand when XON comes, and a turn whose first job ends a WR goes
straight on into the next one. Without it, when many QPs are released at once, the
second WRs of the first QPs go out between the first WRs of the later ones. The slot is
held for as long as the pause lasts, and QPs of priorities that
still send read ahead into the same 40 slots. With 20 paused QPs each holding one,
four QPs of another priority with 1 KB writes would be left about one read-ahead among
them. So a paused pick reads ahead only while the line sends nothing, and never more
than one WQE. A priority that starts sending after the paused QPs have read ahead
still finds one slot held by each of them until XON.

The read-ahead keeps a QP at its fair share while three WQE reads cover it:
3 x WR bytes / 1.2 us must exceed the share. With WRs of 1 to 8 KB (4.5 KB on average)
that is 90 Gb/s, so such QPs keep their share beside any number of QPs with long WRs.
With 1 KB WRs it is 20 Gb/s. The reserve also bounds how many QPs read ahead at once:
heads and read-ahead slots together stay within 40, so fairness across WR ends holds
for up to 10 backlogged QPs with short WRs. Beyond that the short-WR QPs send about
one WR per WQE read time.

*Example.* Quantum 6,000, MTU 1,024, a QP with WRs of 2,500 bytes and a deficit of 700.
Its turn makes the budget 6,700. The first job sends 3 packets (2,500 bytes) and ends
the WR with 4,200 left. The next WQE has landed, so the QP goes back to the head of the
ready list and its next pick sends 3 more packets without a new quantum, leaving 1,700.
The third WQE is still in flight, so the QP waits off the lists. When the read lands it
returns to the head and sends one packet of the third WR (1,024 bytes), leaving 676,
which is less than a full packet, so it goes to the tail of the ready list.

*Example.* One unpaced QP with 4 KB WRs at MTU 4,096 and 1 us memory latency. The pick
of WR 0 ends it with nothing read ahead, asks for WRs 1 to 3 in one burst and waits.
About 1.2 us later the three land one after the other. The pick of WR 1 promotes WR 2
and reads 4, the pick of WR 2 promotes WR 3 and reads 5, and the pick of WR 3 finds
nothing landed, reads 6 and waits for 4. So three WRs leave per WQE read time
(``sched_one_qp_small`` runs 1 KB write-with-immediates at MTU 1,024 in the same way).

Picks of one QP in a row
~~~~~~~~~~~~~~~~~~~~~~~~

A QP whose turn goes on is put back at the head of the ready list, so the next pick
usually takes it again. The job's append to the in-flight tracker and, when nothing was
outstanding, its RTO arm each take a locked access of the same context, and a pick
queued behind them would wait about 13 cycles for the two locks. So after a pick that
arms the RTO, ends a WR and puts its QP back at the head with the next WQE already read,
the append and arm queues offer no new entry until the sequencer's next context request
is taken, or until the sequencer has no op to start. A splice of the pacing wheel in
the cycle after the pick does not end the hold, because the repick follows it. An entry
already offered stays offered. The tracker and the retransmit manager get the entries about 12 cycles later,
long before an ACK can refer to them.

Other repicks keep their timing. A QP with packets outstanding has no arm, and its next
pick waits for the append alone, about 6 cycles. Holding its append as well would delay
its ECN cuts and push the first stretch after a cut past its 3% rate tolerance
(``sched_aimd``), and holding the entries after the repicks of paced QPs would put some
of them more than 3% under their rate (``sched_pace_256``).

*Example.* 16 QPs of priority 0 each post a 256-byte write and a 256-byte
write-with-immediate while the priority is paused (``case_slverr_16qp_pairs``). During
the pause every QP's first WQE lands and one of its paused picks reads the second. At
XON each pick sends a write and puts the QP back at the head with the immediate's WQE
in hand, and the next pick sends the immediate, which ends the turn. The 32 picks take
12 cycles each, so the writes leave over 0.75 us and reach the partner over 0.79 us
at seed 2 (``make test``).

Job pipeline
~~~~~~~~~~~~

The job pipeline sizes each job in four stages after the context arrives and forms
what the job leaves in a fifth, so the write-back is offered 6 cycles after the
response and held, valid and unchanged, until the cache takes it. The lock-age
assertion counts to the offer. The wake slot of a parked QP is finished in three more
stages, needed only when the QP is pushed to the wheel after the write-back.

The write-back leaves ``tsh_sched`` from registers, so that none of the decision logic
runs into the cache's port in the same cycle. A second copy of the decision
(``u_decide_wr``) computes only the written fields a cycle early, from the fifth stage's
results before they are registered, and the offer still goes out 6 cycles after the
response. Only two inputs can change in that last cycle. A pause of the QP's priority
makes a pick write back what it read and a resend write nothing, and a fetch register
that is busy or a read-ahead that has no room clears the slot's valid bit. The early
copy flags both cases, and ``a_ctx_wr_decided`` checks in every simulation that the
offered write-back equals the full decision.

The WQE slot read leaves ``tsh_sched`` from a register in stage 1, a cycle after the
context response, so that no path runs from the cache's response into the WQE fetch.
The WQE then arrives in stage 2, which forms the WR's packet count in one step (the
length shifted by the MTU, plus one for a remainder), so the registered read adds no
cycle to a pick or a resend.

=====  ================================================================================
Stage  Work
=====  ================================================================================
1      Window room, deficit plus quantum, refill product rate x ticks (16 x 12
       bits), position of the rate's highest bit, bucket cap, WQE slot read
2      WQE fields, packet count and bytes of the WR's last packet, bucket refill
       and cap, packets the deficit covers and the window allows, rate mantissa
3      Packets left in the WR, payload offset, bytes the bucket covers (a 14 x 8
       multiply), tokens of the WR's last packet, reciprocal table lookup
4      Packet count, with the bytes and tokens charged for both the count that ends
       the WR and the count that is cut short, addresses
5      Deficit left and its carry cap, resend floor, whether the turn goes on,
       bucket left and whether it parks the QP
6      Shortfall of the bucket after the job against the wake target, after the
       write-back
7      Wake product shortfall x reciprocal (10 x 10 bits)
8      Wake slot from the product
=====  ================================================================================

Pacing
~~~~~~

Pacing uses a 14-bit token bucket per QP in tokens of 128/21 bytes, so a full packet
costs 168, 336 or 672 tokens and charges are shifts and adds. The refill is rate times
the ticks since the last job, shifted by 7 or 8 for the 200 or 100 Gb/s base. A token
so bought is 3,125/512 bytes against the 128/21 that it pays for, so paced QPs run
0.14% slow. Refill is counted from the last job, not from the last park, so it is
rounded once per job.

A paced QP whose job leaves its bucket short of one full packet is parked on the pacing
wheel (``tsh_sched_wheel``) in the same write-back, and so is one that is picked with a
short bucket. It stays parked until the bucket holds the wake target of 673 tokens
(4 KB and one token), so a wake brings a job of four packets at MTU 1,024, two at
2,048 and one at 4,096. The wheel has 256 buckets of 4 ticks whose heads and tails sit
in flops and whose links share the scheduler's link RAM. Each slot boundary makes the
next bucket due, and the sequencer splices it whole onto a wake queue in one link
write, ahead of any other op. While both the wake queue and the fetch queue hold QPs,
WQE reads alternate between them, because serving the wake queue only when the fetch
queue is empty lets four unpaced QPs that keep ending WRs hold 256 paced QPs back for
good.

Paced queue
~~~~~~~~~~~

A paced QP whose WQE has been read does not wait for a round of the ready list. It goes
to the paced queue, a FIFO in the link RAM with its head and tail in flops. A pick takes
the head of the paced queue ahead of the ready list, except that after 8 picks in a row
from the paced queue while the ready list held QPs, the next pick goes to the ready
list. A woken paced QP therefore waits for the pick in progress, the paced QPs ahead of
it and one ready-list pick for every 8 of them. The push that goes there is any push of
a paced QP with every PSN acknowledged (next_psn equal to acked_psn) that does not
follow its own pick: a WQE landing (the fetched result of a QP on the fetch queue, or a
read-ahead that lands on a done head), and a wake or a fetch op that finds the QP still
holding its slot. Paced means a rate below 0xFFFF in the context that the op reads.
Every push that follows a pick (paused, deficit short, job sent with the turn going on
or not) goes to the ready list, so a paced QP cut short by its deficit waits
for its next round like any other. A pick from the paced queue is an ordinary turn. It
adds the quantum unless the QP's turn is open, and the job is sized by the deficit, the
window, the WR and the bucket.

The acknowledgment condition keeps the round that a turn ending on a
write-with-immediate leaves for the partner's completion (see Reading ahead). A paced QP
with PSNs outstanding, for example one at a high rate that ended a turn on an immediate
and whose next WQE lands within a microsecond, goes to the tail of the ready list. A
slow paced QP, the case that needs the paced queue, has its last job
acknowledged long before its wheel slot comes (56 us for 4 KB at rate 0x00C0 against an
ACK within about 2 us).

The ready list keeps at least one pick in 9 while it holds QPs, whatever the paced rates
add up to, because firmware can set rates whose sum exceeds the line and AIMD can make
several 0xFFFF QPs paced at half the line at once. Each paced pick sends at most the
bucket cap (17.5 KB at rate 0xFFFE) and each ready-list pick up to the quantum, so the
QPs on the ready list keep at least quantum / (quantum + 8 x 17.5 KB) of the line, and a
round of a ready list of n QPs takes at most 9n picks. For six QPs at 0x8000 and MTU
4,096 (12.9 KB a pick) and a quantum of 65,536 that is 39%. A run of 8 keeps the paced
QPs ahead in the cases that need it. With 256 QPs at 0x00C0 beside four unpaced QPs, the
paced frames fill about 80% of the line in picks of 4 to 5 KB against the unpaced QPs'
4 KB. While the paced rates sum to less
than the line, the paced QPs take no more than their rates (over any stretch a paced QP
sends at most its rate times the stretch plus the bucket cap), and the QPs on the ready
list share the rest. A paced QP whose priority is paused when it is picked goes to the
tail of the ready list, as any paused pick does, so a pause never keeps the paced queue
busy. A QP that AIMD raises back to 0xFFFF while it waits in the paced queue gets that
one turn ahead of the round.

The paced queue and the ready list share the ready list's code 2. A QP is threaded in
one list at a time (its linked bit holds back its wakes until a stale link is reached),
so the code only has to tell a live link from a stale one, and a pick of either head
checks it the same way. Picks from the paced queue can come between the jobs of an open
turn. The turn's flag and deficit are kept, so the turn goes on when its QP is reached
again at the head of the ready list.

*Example.* QP 600 at rate 0x00C0 and MTU 1,024 comes off the wheel with 673 tokens. Its
fetch takes the next alternate WQE read, and the WQE lands about 1.2 us later. The
landing finds its last job acknowledged and pushes QP 600 onto the paced queue. With no
other paced QP queued, the next pick takes QP 600, ahead of the ready list. The pick
adds the quantum of 4,096, sends four packets for 672 tokens and parks the QP again.

A wake costs three context accesses (the fetch, its result and the pick that sends and
parks again) for every 4 KB. With 256 QPs at rate 0x00C0 and MTU 1,024 (150 Gb/s
together) that is about 14 million accesses a second, a third of what the sequencer
serves. The wakes also need 4.6 million WQE reads a second of the 6.7 million that 8
read tags give at 1.2 us, since paced QPs read no WQE ahead. A parked QP gives its WQE
slots back, like a QP blocked on window, so its WQE is read again when it wakes. A QP
parked for only a slot or two must not keep its slots either, because a slot held on the
wheel can be the one that a waiting new-data fetch needs, while that fetch holds up the
wake queue that would return it. The bucket cap of 8 KB plus three quarters of a slot of
refill is about the same at every MTU and leaves 4 KB above the wake target, so the wait
for a turn after a wake costs no tokens unless it is longer than 4 KB of the QP's rate
(56 us at 0x00C0).

The cap also bounds what a QP sends above its rate after it has been held up, because
over any stretch it sends at most its rate times the stretch plus the cap. With the
transmit builder at line rate, a QP cut from 0xFFFF to 0x7FFF waits about 2 us for a
wake and its WQE read while the frames issued before the cut drain, and comes back with
a full bucket. With three quarters of a slot the cap is 12.9 KB at that rate, so over
the 14.6 us stretch after the cut that ``sched_aimd`` checks, the QP can send up to 7%
over its new rate while staying inside the cap. That test therefore allows a stretch
the bucket cap over its rate where the cap is more than its 3% tolerance. The cap cannot go much lower, because fast QPs with MTU
4,096 wake for one packet at a time and wait for a WQE read at each wake. A QP at rate
0x8000 and MTU 4,096 runs 0.4% under its rate with this cap. A rate change takes effect
at the QP's next job, since every job reads the rate afresh.

A QP that a doorbell or an ACK wakes with nothing outstanding starts from one full packet,
because its stamp may be older than the 12-bit time reaches. A QP that comes off the
wheel keeps its refilled bucket, because parking keeps its stamp within the 12-bit
span (a stamp 1,024 ticks old is moved when the QP is parked again).

The wait in slots is the shortfall times the reciprocal of the rate. The rate is
normalized to an 8-bit mantissa m and an exponent, the 128-entry table
(``tsh_sched_recip``, written by ``rtl/sched/gen_recip.py``) gives ceil(65,536 / m),
and the product is shifted by the exponent. The mantissa is truncated and the table
rounded up, so the wait is never short by more than the one slot that the shift
rounds away. A QP woken early finds its bucket short by a few tokens and is parked
again. A wait beyond 254 slots parks the QP at the far end and is computed again there.

Wakes and doorbells
~~~~~~~~~~~~~~~~~~~

Doorbell wakes from the register port and ACK wakes from the retransmit manager each
set the QP's bit in a 1,024-bit pending-wake vector, and the scheduler takes a wake in
the cycle it is offered. Nothing in the scheduler can hold a wake back, so the register
port never waits on the scheduler, whatever XOFF does. The sequencer serves the vector
as wake ops. A two-level search (32 words of 32 bits and a 32-bit summary of nonzero
words) finds the next set bit at or after a rotating pointer, one cycle ahead of the
op, so every pending QP is served within 1,024 wake ops. Ops are started in this order:
wheel splice, fetch result, resend, probe, resend piece, pick on its turn, flush, wake,
fetch, pick. A pick takes the head of the paced queue, or of the ready list when the
paced queue is empty or has had 8 picks in a row.

Flush
~~~~~

The flush op takes a QP off whatever list it is on, the wheel included, at once: it
writes list code 0, gives its slots back (or marks the chain for release) and clears
its deficit. Its link stays where it was and is dropped when reached. A 1,024-bit
linked vector marks every QP that is threaded in a list or bucket, set at each push and
cleared at each pop, and a QP whose bit is set is masked out of the wake search. So a
stale link is never overwritten, and a QP that is reset and opened again while its old
link is still threaded has its first wake held until the link is reached.

The hold must stay short, because firmware may reuse the QP as soon as ERROR to RESET
is accepted. On the ready list it lasts at most one round of the list, and on the
paced, fetch or wake queue until the QP reaches the head. A link in a wheel bucket could wait
for its slot, up to 127.5 us, so a flush of a QP whose list code is the wheel starts a
sweep of the wheel (``tsh_sched_wheel``). The sweep steps through the 256 buckets one a
cycle and offers each nonempty one to the sequencer, which splices it onto the wake
queue like a due bucket. Due buckets go first. The buckets are singly linked through
the link RAM and cannot be searched for the one QP, so every parked QP is woken early.
Each of them costs one WQE read and a pick, finds its bucket short of the wake target
and is parked again, and its bucket keeps filling meanwhile. A flush that comes during
a sweep starts it again for a full round.

*Example.* A QP at rate 0x0100 is parked 88 slots ahead when it goes to ERROR. Its
flush starts a sweep, which splices its bucket within 256 cycles, and the wake queue
reaches its stale link a few WQE reads later, which clears its linked bit. Firmware
resets it and rings it at rate 0xFFFF, and its first packet leaves about 0.5 us after
the doorbell.

Rate control
~~~~~~~~~~~~

The path manager runs AIMD on every ACK event, following the ECN with AIMD material of
section 2.6.4 (Congestion Management) of the same chapter. An ECN echo cuts the rate by
AIMD_DEC_SHIFT, at most once per AIMD_DEC_INTERVAL and not below RATE_MIN. An ACK
without echo adds AIMD_INC_STEP at most once per AIMD_INC_INTERVAL.

The rate that firmware writes in QP_RATE is the QP's ceiling as well as its starting
rate. An increase stops at the ceiling, and a cut that RATE_MIN would hold above the
ceiling stops at the ceiling too, so the rate never exceeds what firmware wrote and a
QP opened below RATE_MIN is never cut.

The ceiling is kept outside the context, because no group has 16 bits to spare. The
path group has 3 spare bits and the configuration group none, and the only field of the
two whose range allows narrowing is dest_qp (a partner has 1,024 QPs), which would give
6 bits. A coarser ceiling would not hold a QP at the rate that was written, and a
wider context would move every group's bytes and the CTX_READ layout. So the path
manager keeps the ceilings in an array of its own, 1,024 x 16 in one-port RAM (2 KB),
and the path group gets a flag, ceiling_saved, in one of its spare bits.

Opening a QP writes QP_RATE into the rate and zero into the flag, and only the path
manager changes the rate after that. The first locked access of the path manager that
finds the QP in RTS with the flag clear takes the rate from the context as the ceiling,
writes it into the array in the cycle of the response and sets the flag with its
write-back. Every access reads the array at the QP in the cycle that the cache takes the
request, so the word is ready two cycles before the earliest response, and the word is
used only when the flag is set. The array is therefore never swept: the context sweep
after reset and every open clear the flag, and a stale word is never used.

Where the line goes
~~~~~~~~~~~~~~~~~~~

At MTU 4,096 a frame with 4 KB of payload takes 4,202 bytes of wire (82 bytes of
headers and CRC, 24 of preamble, FCS and gap), which is 168 ns or 80.7 cycles. The
190 Gb/s of the requirements is 5.8 million such frames a second, one every 83 cycles.
With write-with-immediates of 4 KB every frame is a WR of its own, and since a turn ends
at an immediate it is a turn of its own too. The table gives what one such frame costs
each resource of the send path with 64 QPs, and the share of the resource that
190 Gb/s takes.

==============  =========================================  ==============================
Resource        Use per 4 KB frame                         Share at 190 Gb/s
==============  =========================================  ==============================
Sequencer       a pick (about 12 cycles: request, 3-cycle  21 of 83 cycles, 25%
                hit, five stages, decision, push) and the
                landing of the WQE read ahead for it
                (about 9 cycles)
Context cache   two locked accesses of the scheduler       2 of 83 cycles of the shared
                                                           pipeline, a miss 5 more
WQE reads       one, of 8 outstanding at about 1.2 us      5.8 of 6.7 million a second,
                                                           87%
Payload reads   one 4 KB read, 16 tags, 56 KB cap          23.8 KB in flight at 1 us:
                                                           6 tags (38%), 42% of the cap
Staging         4 of 16 pages, first R beat to last        about 150 cycles a frame, so
                transmit beat                              two frames' pages at a time
==============  =========================================  ==============================

With 1,024 QPs that each hold one WR at a time nothing is read ahead, and every frame
costs a fetch op, a landing and a pick, three locked accesses of which the first finds
its context evicted.

The testbench monitor ``tb_idle_causes`` (bound into each engine and enabled by
``+IDLE_CAUSES``) checks this budget. It counts the cycles in which the transmit MAC
port is idle while a QP has work, and it splits them by the first cause in the table
below that holds in the cycle. The port is idle when ``i_tx_tready`` is high,
``o_tx_tvalid`` is low and no priority is paused. A QP has work when one is on the
ready list, the paced queue, the fetch queue or the wake queue, when the sequencer is
in an op, a WQE read is outstanding, a job is offered, the read issuer is busy, a
payload read is outstanding or a frame slot is in use. The first four causes need the
read issuer to be waiting for a job (idle, with no job offered).

=============================  ==========================================================
Cause, in order                Definition
=============================  ==========================================================
Sequencer busy                 The sequencer is in an op and not waiting on the cache
Context access waiting         The sequencer waits for its request to be taken, for the
                               response or for its write-back to be taken. The wait is
                               counted as a miss when the cache handles a miss, of any
                               port, before the wait ends, and as a hit otherwise
No WQE fetch tag               A new-data fetch waits in the scheduler's fetch register
                               and all 8 WQE reads are outstanding
No new-data WQE slot           The same, with none of the 56 new-data slots free
Payload reads or commit cap    The read issuer holds a read that it cannot issue, because
                               16 reads are outstanding or the read's bytes exceed the
                               room under the 56 KB cap
Staging full                   The filler waits for a page or the segmenter for a slot
Other                          None of these: a payload read outstanding (payload in
                               flight), the issuer waiting with a WQE read outstanding,
                               or the rest
=============================  ==========================================================

A cause is that of the cycle itself, so a job that the scheduler issues late shows up
about a microsecond later as payload in flight. The monitor also counts the cycles in
which the read issuer waits for a job while a QP has work, split the same way. The
builder runs ahead of the line, so those cycles cost nothing by themselves, but they
show where the scheduler spends its time. The counts below are for engine A over the
whole run (the window of the test for ``sched_pace_256``).

.. list-table::
   :header-rows: 1

   * - Run (``make test``)
     - Payload
     - Idle with work, of all cycles
     - Sequencer
     - Cache hit
     - Cache miss
     - WQE tag
     - WQE slot
     - Payload reads
     - Staging
     - Other
   * - ``sched_perf_imm_4k``
     - 194.1 Gb/s
     - 2,293 of 184,649
     - 809
     - 534
     - 280
     - 380
     - 0
     - 0
     - 0
     - 290
   * - ``sched_perf_imm_64k``
     - 194.1 Gb/s
     - 1,996 of 349,469
     - 560
     - 396
     - 215
     - 187
     - 0
     - 521
     - 0
     - 117
   * - ``perf_64qp_1us``
     - 194.1 Gb/s
     - 1,703 of 106,695
     - 477
     - 462
     - 39
     - 175
     - 0
     - 468
     - 0
     - 82
   * - ``sched_perf_imm_4k_1024qp``
     - 163.0 Gb/s
     - 62,283 of 546,425
     - 12,104
     - 9,241
     - 4,147
     - 34,158
     - 0
     - 152
     - 0
     - 2,481
   * - ``sched_pace_256``
     - 148.7 Gb/s paced
     - 19,736 of 829,152
     - 5,559
     - 1,345
     - 1,442
     - 32
     - 63
     - 3,186
     - 60
     - 8,049

With 64 QPs the line is idle with work in 0.6 to 1.6% of the cycles, the start of the
run included, and no cause stands out. The line carries 195.0 Gb/s of
payload at MTU 4,096, and all three runs reach 194.1 Gb/s.

With 1,024 QPs the WQE reads are the limit. More than half of the idle cycles come
while a fetch waits with all 8 reads outstanding, and the test finds 8 outstanding in
71% of its window. A read holds its tag about 1.35 us (6.7 outstanding on average at
5.0 million reads a second), and every frame needs one, since no WQE is read ahead.
The 8 outstanding fetches are the requirements' own figure. The sequencer and the
cache account for 41% of the idle cycles together, less than the WQE tags, so the
sequencer still runs one op at a time.

In ``sched_pace_256`` the paced frames of 1 KB make the line work hardest. The idle
cycles are 2.4% of the window, most of them with payload in flight or the sequencer
busy.

Op pipeline (designed, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL still runs the one-op sequencer of Job pipeline above, and the scheduler asks the
WQE fetch for one WQE at a time. This subsection and the next give the reviewed design
that is to replace it (design review cases 83 to 88). An implementation was measured
and not merged, because it failed three tests that pass with the sequencer
(``ref_loss_perf``, ``ref_failover_64`` and ``sched_small_wr_mix_settled``).

The scheduler's work comes as ops, one context access each: wheel splices, fetch
results, resends, probes, resend pieces, picks, flushes, wakes and fetches. They run
in one in-order pipeline. An issue stage starts at most one op every 2 cycles, the
context request goes out from a register in the next cycle, and the response is
captured into the op's entry of a four-entry op table in the cycle it arrives. Five job
stages and the decision follow at fixed offsets from the capture, so decisions are
made in the order the ops started. The write-back goes into a four-entry write-back
queue and is offered from its head, and the cache's write-back hold for the scheduler
has an entry for each lock, so it is taken when offered. The list push waits in a
four-entry push queue until the wake slot of a parked QP is known.

======  ===============================================================================
Cycle   Step of one op, with a context hit taken in the cycle it is offered
======  ===============================================================================
0       Issue: pick the op, pop its list head or take its input, fill the request
        register and an op table entry, read the deficit RAM
1       Request offered and taken; the lock is set when it enters the cache
4       Response, captured into the op table
5 to 9  Job stages 1 to 5 (WQE slot read in stage 1, WQE in stage 2)
10      Decision: job, fetch, append, arm, chain order, deficit write, retransmit
        queue pop or advance, write-back queued; the op table entry is free
11      Write-back offered and taken
11-13   Wake slot stages 6 to 8
13      Push queued
14      Push applied, or 15 when 14 is an issue beat
======  ===============================================================================

Every op takes the same path, the short ops (wakes, fetches, landings, flushes) too,
because one fixed length is what keeps the decisions in order. Requests are taken at
least 2 cycles apart, but a request can wait in the cache's request hold behind a
miss, so up to four responses can come in consecutive cycles. Each is captured at once,
and its write-back is offered 7 cycles after it whatever came before, so the lock of
every op is returned within 8 cycles of its response. Every job stage register belongs
to the op in that stage, and the stages read the op's captured context from the op
table by the tag that they carry. Everything written at the decision takes one op a
cycle: the chain orders and the job, append and arm queues directly, and the
write-back, push and deficit write queues of four entries.

Issue beats and push beats alternate: the issue stage works only in even cycles and
the push queue and the deficit write queue drain only in odd ones, so the link RAM and
the deficit RAM each see a read and a write in different cycles. A due wheel bucket is
spliced in an issue beat in which no op starts.

At most 4 ops (SCHED_LOCKS) are in flight between issue and the cycle their write-back
is taken, so the scheduler holds locks on at most 4 QPs, all distinct. A new op can
start every 2 cycles while fewer than 4 are in flight. A locked op holds its lock from
cycle 1 to cycle 11, and a new op can start only when one of the four leaves, so a
steady stream of locked hits runs at 4 ops in 11 cycles, one every 2.75 cycles, and
not at one every 2 cycles. Any locked op holds its lock for the 3-cycle hit, the
capture and the five job stages that the Timing rules need for sizing a job, and the
write-back, so 4 locks give at best one op every 2.5 cycles. A short op could return
its lock after two stages, and that is not built. A miss holds its op and every later
one, and the issue stage stops once 4 are waiting.

That rate is more than the line needs. A 1 KB write-with-immediate costs a pick, a WQE
landing and a quarter of a fetch op, about 6 cycles of the pipeline against the 21.7
cycles its frame takes on the wire.

An op needs room for what its decision may produce, so the issue stage reserves it.
A pick or resend starts only when the job queue (4 entries) has room for it beside the
jobs of the picks and resends already in flight, a pick likewise in the append and arm
queues (4 entries each), and any op only when the 32-entry slot free queue has room
for 6 slots for each op in flight and the one starting. One resend op and one piece op
are in flight at a time, because each acts on the head of a retransmit queue. A fetch
op reserves the new-data fetch register at issue, and a pick's decision issues a
read-ahead only when the register is free and not reserved.

Ops on one QP never overlap. The cache lock would order them, but a request that
waits on a lock blocks every later request of the port, so the issue stage does not
start an op whose QP matches one in the op table, the push queue or the deficit write
queue (twelve 10-bit compares). The source of that op waits, and lower sources go on:
a fetch result for a QP whose pick is in flight stays in its input buffer while a wake
of another QP starts. A QP taken from a list cannot match, since it was pushed after
its last op decided. The QP's next op therefore starts after the push and after its
deficit write, and its decision comes at least 14 cycles after the previous one.

Pauses, flushes, splices and the other events enter the pipeline as follows.

* XOFF is sampled into ``xoff_r`` and read at the decision, as a single op did. A paused
  pick writes back what it read and a paused resend writes nothing. A job already in
  the job queue is held at the transmit builder's output like any other.
* A flush is an op. Its retransmit entries are dropped at issue, and its QP waits in
  the flush buffer while an op of the QP is in flight. A flush of a parked QP starts the
  wheel sweep at its decision.
* A due bucket or a swept one is spliced onto the wake queue in the next issue beat,
  ahead of every op, in one link write.
* A park names its bucket when its push is applied, from the wheel's slot at that
  moment plus the wait that stage 8 formed. The slot moves on only with the splice of
  the due bucket, so a park never lands in a bucket that has already been spliced.
* Resend pieces, probes and resends keep their order among themselves, because each
  class has one op in flight and acts on its own queue head.
* Each fetch result is an op of its own, burst results too (see Reading ahead).
* Wakes are taken from the pending-wake search at issue. The search registers a new
  candidate every cycle and offers it only while its pending bit is set and its linked
  bit clear, so the 2-cycle issue never takes the same wake twice.

The classes are started in the order given under Wakes and doorbells. A class that
cannot start (its QP in flight or its room short) lets the next one go in the same
issue beat.

Pipeline hazards (designed, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An op reads some of the scheduler's state at issue or at its response and writes it at
its decision or push. The table gives every structure that a later op can read before
an earlier op's write is done, and what covers it.

===================  ====================  =========================  ================================================
Structure            Read                  Written                    Hazard and cover
===================  ====================  =========================  ================================================
Context (scheduler   Response (cycle 4)    Write-back (cycle 11)      A later op on the QP reads before the write-back.
group, byte 79)                                                       No op of a QP in flight starts, and the cache
                                                                      lock orders the scheduler against other units
Deficit RAM          Issue beat, into the  Decision, through a four-  Read and write meet on the one-port RAM. Reads
                     op table              entry queue drained in     use even cycles and writes odd ones. A QP with a
                                           push beats                 write still queued is not started, so its next
                                                                      read always finds the write done
Ready list and       Pick at issue (head   Push at a push beat,       A pop and a push of one list in one beat, and a
paced queue          and its link)         pop moves the head in the  pop reading the link of a tail that the last push
(link RAM)                                 next beat                  wrote. Pops and pushes use alternate cycles, the
                                                                      pop's head move and a push of the same list in
                                                                      one beat are merged (the push goes onto the
                                                                      popped list), and the RAM returns the new link a
                                                                      cycle after the write
Fetch queue and      Fetch op at issue     Push at a push beat;       As above. A splice takes an issue beat without a
wake queue                                 splice at an issue beat    pop, so it never meets a pop's head move
Wheel buckets        Splice at issue       Park at a push beat        A park and a splice of one bucket in one cycle.
                                                                      They use different beats, and the park's bucket
                                                                      is formed from the wheel's slot at the push
New-data fetch       Fetch op and pick     Fetch op decision, pick    Two decisions want the register. The fetch op
register             decisions             decision (read-ahead)      reserves it at issue, and a pick reads ahead only
                                                                      while it is free and unreserved
Read-ahead chains    Stage 1 (turn flag,   Decision (order), slot     A later op of the QP reads the chain before the
(flops by head       read-ahead offset)    free queue                 order. Decisions of one QP are 14 cycles apart,
slot)                and decision                                     and the order applies at the decision. Freed
                                                                      slots leave through a 32-entry queue, one a
                                                                      cycle, reserved at issue
Pending-wake         Wake search (two      Wake take at issue;        The search can offer a QP that the last take
vector and linked    stages before issue)  linked set at push,        cleared or that a push linked. The offer is
bits                                       cleared at pop             masked with the current bits. A wake op of a QP
                                                                      whose push is pending finds its list code set
                                                                      and does nothing
Job, append and arm  Issue (room)          Decision                   Several picks in flight could overfill them.
queues                                                                Room is reserved at issue
Retransmit queue     Resend op at issue    Decision (pop, advance,    A second resend would read the head before the
head, pending and                          set aside)                 pop. One resend op and one piece op at a time
probe queues
===================  ====================  =========================  ================================================

Two ops on one QP are the only case in which one op's write changes what a later
op's decision should be, and that case never overlaps. Every other structure is shared
by QPs, and a later op either reads it after the earlier op's write, because the
write is at a fixed offset ahead, or has room reserved for it at issue.

Reading ahead in bursts (designed, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the pipeline, WQEs are read in bursts of up to 4 consecutive WQEs of one QP
(``count_m1`` of the fetch request), because 8 outstanding reads of about 1.35 us each give 5.9 million reads a
second, while single-packet WRs at MTU 1,024 need 22 million WQEs a second. A burst never
goes past sq_pi and never crosses the end of the ring or of a 4 KB page, so from index
i it holds at most n - (i mod n) WQEs, where n is the smaller of the ring size and 64.
The WQE unit returns one result per WQE, in ring order, each with its own slot and
index, and marks the last one (``last``). The scheduler never assumes that the slots of
a burst are consecutive.

* A fetch op of an unpaced QP without a slot asks for min(4, sq_pi - sq_ci, the page
  rule) WQEs. The WQE unit holds such an offer until its slots are free, so a QP
  leaves the fetch queue with a whole burst even when slots are short. A paced QP
  asks for one, because its job will park it and give the slots back.
* A pick that sends a job of an unpaced QP reads ahead when no read of its chain is in
  flight and no WQE has landed behind the head, the ring holds a WR beyond the head,
  the new-data fetch register is free and unreserved, and ``o_ahead_room`` is high. It
  asks for min(4, WRs posted beyond the head, the page rule). The reserve of 16 keeps
  read-ahead from taking the slots that QPs on the fetch queue need.
* A paused pick reads one WQE ahead, as below.

The first result of a fetch-op burst becomes the head. Every later result of a burst,
and every result of a read-ahead, is a landing on the chain. The issued count is kept
as the landed count plus one while a burst is open: a burst's first result (or its
issue, for a read-ahead) opens it, and a result with ``last`` closes it. A landing is
linked at the end of the chain if its status is OK, the QP is in RTS, still holds its
head slot, the chain is not marked for release and the index is the one expected next
(sq_ci plus the landed count plus one, or sq_ci for a done head, whose landing becomes
the new head). Otherwise a good result's slot is freed by the scheduler. The WQE unit
frees the slot of every result whose status is not OK, so the scheduler never links or
frees such a slot and only counts the result (the issued count, the last flag).
Results behind a failed WQE come back FLUSHED, so a chain never links a good WQE
behind a failed one. A result that reaches a QP still on the fetch queue without a
head (a failed first result, or any result after it) is handled the same way, and the
burst's last result takes the QP off the fetch queue, so no new fetch of the QP can
start while results of its old burst are still coming back. Paced QPs read no WQE ahead,
because most of their jobs end in a park, which gives the slots back.

With 1 KB write-with-immediates each turn sends one WR, because a turn ends at an
immediate. A QP back from the fetch queue holds four WQEs and spends them over four
rounds of the ready list, and the pick that spends the last landed one reads the next
four ahead while 16 slots are free. Each read then serves four WRs, 5.5 million reads a
second at line rate, and about 30 of the 56 slots are being read at any time. That
leaves about 26 slots for landed WQEs, and by Little's law a landed WQE can wait about
1.2 us, about 1.5 rounds of a ready list of 18 QPs. With 64 backlogged QPs the slots
limit the QPs in the rotation: the reserve stops read-ahead, chains run out, their QPs
go back to the fetch queue and return with a burst of four when four slots are free.
Whether that keeps the line full is measured by ``sched_perf_imm_1k``.

RAM budget
----------

``tsh_ram_sp`` and ``tsh_ram_1r1w`` build arrays of up to 4,096 bits in flops and tile
larger ones from the PDK's macros. The one-port plan picks the macro depth (2,048 for
widths up to 39, 512 for widths up to 16, else 256, 128, 64 or 32), fills the width with
main columns and one narrower remainder macro, and stacks rows for the depth. The 1R1W
plan uses the 32 x 46, 64 x 64 or 128 x 64 register files. The macros have no write
mask, so every write is a whole word.

==================  ======================  ==============================  ======
Store               Organization            Macros                          KB
==================  ======================  ==============================  ======
Context SRAM        1,024 x 640             4 rows of 2 x (256 x 256) and   80.00
                                            1 x (256 x 128)
Receive buffer      2 banks of 256 x 512    4 x (256 x 256)                 32.00
Transmit staging    128 x 1,024             16 x (128 x 64)                 16.00
In-flight table     2,048 x 39              1 x (2,048 x 39)                9.75
MR table            256 x 128               1 x (256 x 128)                 4.00
Cache lines (1R1W)  32 x 640                14 x (32 x 46), 644 bits wide   2.52
WQE slots           64 x 216                1 x (64 x 256)                  2.00
Bitmaps             64 x 256                1 x (64 x 256)                  2.00
Held immediates     256 x {imm, length}     1 x (256 x 64)                  2.00
Scheduler links     1,024 x 10              2 rows of 2 x (512 x 8)         2.00
Scheduler deficits  1,024 x 16              2 rows of 2 x (512 x 8)         2.00
RTO wheel links     1,024 x 10              2 rows of 2 x (512 x 8)         2.00
ACK timer queue     256 x 27                1 x (256 x 32)                  1.00
Rate ceilings       1,024 x 16              2 rows of 2 x (512 x 8)         2.00
Total                                       68 macros                       159.27
==================  ======================  ==============================  ======

The requirement is 160 KB or less as ``make synth`` reports it, and that figure counts
the RAM macros alone. Arrays that the RAM wrapper, the FIFO wrapper or plain registers
keep in flops are logic, like every other flop, and are not counted. The macros leave
0.73 KB, so any new array above 4,096 bits needs a line here first. The figures are counted from the
wrapper's tiling at the macros' physical size (1 KB = 1,024 bytes) and stand as a budget
until ``make synth`` measures them. Registers that are compared in parallel are not a
RAM and never pass the wrapper: the held-immediate pool's tags (256 x 15) and its release
set and match vector (2 x 256). Small arrays sit in flops and are not counted here: the
RTO bucket heads (256 x 11), the pacing wheel's bucket heads and
tails (256 x 21), the scheduler's pending-wake and linked vectors (2 x 1,024) and
read-ahead chain (64 x 19), the WQE fetch's free list (64 x 6), the transmit job queue (14 x 285), the cache tags, the frame
slot
descriptors and the FIFOs.

Timing rules
------------

The clock period is 2.08 ns. The RTL follows these rules so that every stage fits:

* A stage holds at most one 32-bit add or compare, or one 24-bit PSN compare. Wider
  sums (48-bit addresses, 64-bit remote addresses) add the low 32 bits and pick a
  precomputed high half by the carry.
* The 32-way tag compare has a stage of its own (S1 of the cache).
* Searches over 256 bits take two stages: 16 groups of 16 bits, then the group select
  (SACK ranges, responder bitmaps, the held-immediate pool's free pick and the
  encode of its release match).
* CRC-32 over a 512-bit beat takes three stages.
* Multiplies are 16 bits or narrower and alone in their stage. There is no divide. The
  pacing wheel's wait uses a 128-entry reciprocal table instead.
* No loop searches a RAM. Free entries come from stacks, lists and flop bitmaps, and
  long walks (frees, flushes) are re-queued one step per lock.
* A unit returns each locked context within 8 cycles of its response.
* RAM read data arrives the cycle after the read. The macro output is held in flops
  because it is undefined after a write.
* Every AXI channel of the memory port passes a two-entry skid buffer, so no client's
  ready or data logic reaches a port. Each client's address reaches the round robin
  through a one-entry holding register. An address that wins at once passes in the
  cycle it is offered, and one that loses waits there. The client's ready is a flop,
  low while its own address waits and while a waiting address of another client comes
  first in the round robin, so no client is taken twice while another waits.
* The retransmit manager decides on a locked context in four registered stages. The
  first takes the context alone, because the cache's forward select fills most of the
  response cycle. The second forms every 24-bit difference and compare the decision
  needs, the third decides on 9-bit offsets (the window keeps every outstanding count
  within 256), and the fourth adds the chosen offset back to a PSN and picks the wheel
  bucket. The write-back is presented 4 cycles after the response.

``make synth`` times the whole design before layout, and ``make pnr`` times each unit
after layout at both corners. ``doc/layout.rst`` describes the units, the constraints
and the results.

The log of ``make synth`` lists the four latest paths of each kind by the layout
estimate. Synthesis trades any spare time for area, so paths that are not the latest
come out close to the clock as well, and the estimate alone cannot show a 10% margin.
The figures below are from ``make synth``.

=====================================  ==================
Figure (``make synth``)                Value
=====================================  ==================
Layout estimate after repair           +21 ps
Ideal clocks, before repair            -3,177 ps
Cells                                  451,941
On-chip RAM (macros)                   159.27 KB
=====================================  ==================

The latest paths are:

==========================================  ======================================  ========
Start                                       End                                     Slack
==========================================  ======================================  ========
``u_path.pending_data_r``                   ``u_tx.u_slots.page_free_r``            21
``u_place.ready_r``                         ``o_axil_wready``, ``o_axil_arready``   38
``u_mem_mux.u_r_skid.skid_valid_r``         ``o_mem_rready``                        130
==========================================  ======================================  ========

Slacks are in picoseconds. The paths above are under 208 ps (a tenth of the
period). No make target measures the margin of
the paths that the log does not list.

Unknown values from the RAM models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The simulation models of the PDK's one-port macros drive their read data to X after a
write, because the real macro leaves it undefined then. These models are the only text
in the design that writes an unknown value (the register-file models write none). The
synthesis lint (``make elab``) follows that X forward and prints a warning that an
unknown value may reach two-state logic at each operator where simulation would read it
as 0 and the netlist could take any value. Every such warning is listed in the table
below, and a new one needs a row before it is merged.

None of them can reach a used result. ``tsh_ram_sp`` shows the macro output only in the
cycle after a read (``read_r``) and shows ``hold_r`` otherwise, which loads only in such a
cycle. An X written by the macro therefore stays inside the wrapper. The lint does not
see through that select, and it appears to treat a struct register as unknown when one
field may be, so it reports on the paths from a RAM's read data onward. Each consumer in
the table also takes the data only under a valid or state of its own. Most warnings come
through the context SRAM. A cache line is filled in ``ST_FILL``, the cycle after the
``ST_READ`` read of ``u_ctx_ram``, and the units see the context only in the cycle their
response valid is asserted.

The RAM models are not the only source of unknowns in simulation, though. Registers
without a reset start as X, and the one-entry holds at the unit boundaries (the arm and
loss holds of ``tsh_retx``, the request holds of ``tsh_inflight`` and ``tsh_path``, and
the skid and holding registers of ``tsh_sched``, ``tsh_tx`` and ``tsh_mem_mux``) have
unreset data registers that load whatever their input carries in every cycle they are
empty, valid or not. The lint does not follow these, because no text writes the X. We
checked that every consumer takes a hold's data only under the hold's flag or the
input's valid. For example, ``tsh_retx`` loads ``arm_qp`` into ``op_qp_r`` only on
``take_arm``, and pushes ``loss_range`` only on ``loss_push``, both of which need the held
or offered valid.

==================  ==========================================  =======================  ==========================================
Unit                Signal or operator                          Unknown comes from       Why no used result sees it
==================  ==========================================  =======================  ==========================================
Context store       Victim choice (``usable``, and the walk     Write data in the same   The lint counts the struct whole.
                    of ``tsh_ctx_plru``)                        struct as                ``s2_op_r.way`` comes from the tags and
                                                                ``s2_op_r.way``          carries no RAM data
Scheduler (lists)   ``nonempty`` in ``list_popped`` of          Link RAM ``u_links``,    A pop is applied only to a list that is
                    ``tsh_sched_lists`` (head against tail)     through a list's head    not empty (``a_pop_nonempty``), whose
                                                                                         head was pushed or linked. The head left
                                                                                         by popping the last entry is never
                                                                                         compared, because the push or splice
                                                                                         that fills the list writes it
Scheduler           Context capture in ``tsh_sched_job``:       Context response         Loaded only on ``i_capture``
(job pipeline)      ``c_rts``, ``c_win_used``, ``c_elapsed``,   (``u_ctx_ram`` through   (``S_RSP`` with the context response
                    ``c_credit_ok``, ``c_idle``,                the line RAM), deficit   valid). The deficit word is read in
                    ``c_has_work``, ``c_paced``,                RAM ``u_deficits``       ``S_REQ`` and is used only when the
                    ``c_retx_behind``, ``c_deficit``                                     context's ``deficit_valid`` is set
Scheduler           ``deficit_left``, ``deficit_charged``,      Captured context, WQE    The stage registers load every cycle,
(job pipeline)      ``tokens_left``, ``deficit_kept``,          slot RAM ``u_slots`` of  but a job is taken only on ``i_decide``
                    ``deficit_floored``, ``turn_goes_on``       ``tsh_wqe``              and ``i_job`` for the QP just captured.
                    (also the WQE opcode compare),                                       The WQE reaches the pipeline in stage 2
                    ``tokens_charged``, ``park_after``                                   from the registered slot read
Scheduler           ``dec_pausable`` in ``tsh_sched_decide``    Captured context and     Used by the early copy of the decision
(decision)          (probe, RTS and path of the retransmit      the retransmit head      only when the QP's priority is paused,
                    head)                                       piece                    and the write-back it forms is offered
                                                                                         only for the QP captured in ``S_RSP``
Package             ``psn_lt`` and ``psn_diff`` (the operator   PSNs of the context,     Each caller compares under its own
                    in each function, named once for all its    of a resend piece or of  valid. The scheduler's
                    calls)
                                                                an entry of the          ``c_retx_behind`` is the capture
                                                                in-flight table          above, and the in-flight walk compares
                                                                                         the entry in ``S_RNG_CURSOR``, the cycle
                                                                                         after ``S_RSP`` reads it
Responder           Flush compare of the held-immediate tags    Context response         The compare counts only under ``i_flush``,
(held immediates)   (``flush_hit`` and its count in             (``ctx_r``)              which the responder raises in
                    ``tsh_resp_held``)                                                   ``ST_FLUSH_WRITE``, the cycle after
                                                                                         ``ctx_r`` loads with the response valid
Transmit builder    ``ends_wr`` in ``tsh_tx_read`` (bytes left  Scheduler job (context   ``job_r`` loads only on ``job_fire``, and
                    in the WR against the job's span)           and WQE slot RAM)        the byte count is used only in ``R_LEN``,
                                                                                         the cycle after, for the job just taken
In-flight tracker   Walk index step (``walk_idx_r``) in         Context response         Loaded in ``S_RSP`` with the response
                    ``tsh_inflight_data``                       (``cursor_idx`` or       valid, or in ``S_RNG_CURSOR`` from the
                                                                ``sq_done``)             captured ``inf_r``, and stepped only in
                                                                                         the walk that follows. It leaves only
                                                                                         with a piece push and in the locked
                                                                                         write-back
Retransmit manager  First decision stage of                     Context response         ``c_r`` loads on ``i_rsp_take``
                    ``tsh_retx_decide``: ``p_out``,             (``c_r``)                (``ST_WAIT`` with the response valid),
                    ``p_out_adv``, ``p_mark_rel_adv``,                                   and the stage is strobed by ``i_dec_0``
                    ``p_start_rel``, ``p_next_m1``,                                      only after that
                    ``p_young_deadline``, ``p_now_rto``,
                    ``p_deadline_rto``
Retransmit manager  Expiry rules of ``tsh_retx_expiry`` (the    ``c_r`` and ``p_out``    The rules are combinational, and their
                    second decision stage of a wheel visit):                             results enter the decision registers
                    ``retry_next``, ``old_end``,                                         only on ``i_dec_1``, which follows
                    ``hole_end``, ``resend_cap``,                                        ``i_dec_0``
                    ``catch_up``
Retransmit manager  ``sack_hi_rel`` (SACK end against the       ``p_epsn_rel``           Formed under ``i_dec_1`` and used only
                    window)                                                              for an ACK with ``i_high_any``
Retransmit manager  ``range_data.psn_hi``                       ``acked_psn`` of the     Pushed only with ``o_push_range``,
                                                                context                  after the write-back
==================  ==========================================  =======================  ==========================================

The table holds every warning that ``make elab`` printed on this RTL and on the changes
merged into it, 18 on the current tree. The lint names only the first operators it meets
on a path, and which paths it names moves with code that has nothing to do with them,
so a row stays while its path is still real. A warning whose operand
comes from ``tsh_ram_sp`` is covered by the wrapper's select as long as the consumer
takes the data under a valid. A warning from any other source would be a real unknown
and must be fixed.

Not built yet
-------------

The RTL differs from the plan, or stops short of the specification, in these points.

* The op pipeline described under Scheduling and rate control (Op pipeline, Pipeline
  hazards and Reading ahead in bursts) is designed but not merged. The
  scheduler still runs the one-op sequencer, and only its read-ahead asks the WQE
  fetch for more than one WQE, so the figures and idle counts of Where the line goes
  are those of the sequencer.

* A failed route is not shared among the QPs that use it (design review case 21), so a
  QP with nothing outstanding when its path dies learns of the death only at its next
  send.

The measured figures are in the README, each with the target that measured it.
