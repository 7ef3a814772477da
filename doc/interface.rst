tussah-RDMA interface specification
===================================

tussah-RDMA is a reliable RDMA write transport for 1,024 queue pairs (QPs) on one
Ethernet port. Firmware posts write and write-with-immediate work requests (WRs) in
send rings in host memory and rings a doorbell. The engine reads each WR, reads its
payload from memory, and sends it in packets of the house transport over UDP. The
partner engine places every packet straight into its memory, acknowledges it, and
completes each write-with-immediate exactly once and in order. Lost packets are resent
selectively, and a QP moves to another path when its active path stops answering.

Everything in this document can be seen at the ports: the MAC streams, the memory
master, the register slave, and the bytes on the wire. It is written so that a
testbench and a reference model can be built from it alone.

Clock and reset
---------------

The engine has one clock, ``i_clk`` (480 MHz in the target), and one synchronous
active-low reset, ``i_rst_n``. Reset returns every register to its reset value,
empties every queue and forgets every transfer in progress.

No port accepts a transfer while the engine is in reset. ``o_rx_tready``,
``o_axil_awready``, ``o_axil_wready`` and ``o_axil_arready`` are low during reset, and
every valid output (``o_tx_tvalid``, ``o_mem_awvalid``, ``o_mem_wvalid``,
``o_mem_arvalid``, ``o_axil_bvalid``, ``o_axil_rvalid``) is low. Reset must be held
for at least two cycles. The memory master's valids and readies are forced low by
``i_rst_n`` through logic whose timing is closed over two cycles, so in silicon they
are certain to be low from the second cycle of a reset on. The register port accepts
an access in the first cycle after reset ends.

After reset the engine clears its context store, which takes 1,024 cycles. Register
accesses are served during that time, but a qp_modify command or a doorbell waits
until the clear is done. Every QP starts in RESET.

The memory master is an AXI4 master, and AXI does not allow a master to be reset
alone while it has transactions outstanding. The memory interconnect must therefore
be reset together with the engine, unless firmware first sets ``CTRL.quiesce`` and
waits for ``STATUS.idle``. No memory transfer starts while ``STATUS.idle`` reads 1
under quiesce, so a reset of the engine alone never cuts a burst.

While quiesce is set the engine starts no new work. No transmit job or WQE read is
started, and every received frame is dropped and counted in counter 1, ACK and NAK
frames as well as data frames. Work already started finishes: jobs already handed to
the transmit builder are sent, frames already in the receive buffer or the control
FIFO are handled, the WRs that their ACKs free are completed, CQEs and MSIs that are
due are written, and every outstanding read and write response is awaited. A
retransmit expiry under quiesce waits until quiesce is cleared, with nothing counted
and the deadline unchanged, the expiry that passes the retry limit included.

``STATUS.idle`` reads 1 only when quiesce is set and no unit holds work that can lead
to a memory transfer. That means all of the following:

* the completion unit holds no event, CQE or gather entry, and no MSI is pending or
  awaits its write response,
* no free, flush or completion is pending in the retransmit manager, the in-flight
  tracker or the path manager,
* the transmit builder holds no job or staged payload, and placement has no write left,
* no frame waits in the receive buffer or the control FIFO,
* no qp_modify command is busy, and
* every read and write response is back.

A qp_modify command written under quiesce runs as usual, and a STATUS read that
follows the command's write response reads idle 0 until the command's work is done.
For a move to ERROR that is the flush and the CQEs it writes. Firmware must therefore
write no command between reading ``STATUS.idle`` as 1 and resetting the engine.
A doorbell written under quiesce only records its producer index, because no WQE is
read until quiesce is cleared. Once ``STATUS.idle`` has read 1 the engine can be reset
alone. A partner engine sees a reset engine as a dead peer.

Ports
-----

.. list-table:: Clock, reset and pause
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_xoff``
     - in
     - 8
     - Pause level per priority. No frame of a paused priority starts on MAC transmit
       later than 4 cycles after its bit is sampled high. A frame already started
       finishes.

The 4 cycles count from the clock edge that samples the bit high. The transmit builder
registers the pause bits at its input, and its frame output stage (``tsh_tx_out``)
registers them once more. A frame whose start is decided in the first cycle after the
sampling edge still puts its first beat on ``o_tx_tvalid`` in the second cycle, and no
frame of that priority starts after it, so 2 of the 4 cycles are used. The scheduler
decides on a registered copy of its own and can still hand the transmit builder a job
of the paused priority in that time. Its frames then wait for XON.

.. list-table:: MAC transmit (AXI4-Stream master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_tx_tvalid``
     - out
     - 1
     - Beat valid. Once a frame has started, tvalid stays high until its last beat.
   * - ``i_tx_tready``
     - in
     - 1
     - MAC accepts the beat
   * - ``o_tx_tdata``
     - out
     - 512
     - Frame bytes, byte 0 of the beat in bits 7:0
   * - ``o_tx_tkeep``
     - out
     - 64
     - Byte enables. All ones except on the last beat, where they are contiguous from
       lane 0.
   * - ``o_tx_tlast``
     - out
     - 1
     - Last beat of the frame

The frame excludes the FCS, preamble and gap, which the MAC adds.

.. list-table:: MAC receive (AXI4-Stream slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_rx_tvalid``
     - in
     - 1
     - Beat valid
   * - ``o_rx_tready``
     - out
     - 1
     - High whenever the engine is out of reset. Receive never back-pressures the MAC.
   * - ``i_rx_tdata``
     - in
     - 512
     - Frame bytes without FCS, byte 0 in bits 7:0
   * - ``i_rx_tkeep``
     - in
     - 64
     - Byte enables, contiguous from lane 0, only the last beat partial
   * - ``i_rx_tlast``
     - in
     - 1
     - Last beat
   * - ``i_rx_tuser``
     - in
     - 1
     - MAC frame error, sampled with tlast. The frame is dropped.
   * - ``i_rx_ecn``
     - in
     - 1
     - Congestion mark, sampled with tlast

.. list-table:: Memory master (AXI4)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_mem_aw*``
     - out
     - 
     - awvalid, awid (2), awaddr (48), awlen (8), awsize (3, always 6), awburst (2, INCR)
   * - ``i_mem_awready``
     - in
     - 1
     - 
   * - ``o_mem_w*``
     - out
     - 
     - wvalid, wdata (512), wstrb (64), wlast
   * - ``i_mem_wready``
     - in
     - 1
     - 
   * - ``i_mem_b*``
     - in
     - 
     - bvalid, bid (2), bresp (2)
   * - ``o_mem_bready``
     - out
     - 1
     - High out of reset
   * - ``o_mem_ar*``
     - out
     - 
     - arvalid, arid (2), araddr (48), arlen (8), arsize (3, always 6), arburst (2, INCR)
   * - ``i_mem_arready``
     - in
     - 1
     - 
   * - ``i_mem_r*``
     - in
     - 
     - rvalid, rid (2), rdata (512), rresp (2), rlast
   * - ``o_mem_rready``
     - out
     - 1
     - May drop while staging is full

Every beat is 64 bytes and every burst address is 64-byte aligned. Reads use ARID 0
for WQE fetches (one to four beats each) and ARID 1 for payload. Every write uses AWID 0, so B
responses return in issue order. A burst never crosses a 4 KB boundary and is at most
64 beats. Write data beats follow the order of their AW. The engine keeps at most 8
WQE reads and 16 payload reads outstanding, and at most 116 writes on AWID 0: 32
placement bursts, 80 CQE bursts and 4 MSI writes. RRESP or BRESP
other than OKAY is an error (see Errors).

.. list-table:: Firmware register slave (AXI4-Lite)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_axil_aw*``, ``o_axil_awready``
     - 
     - 
     - awvalid, awaddr (20)
   * - ``i_axil_w*``, ``o_axil_wready``
     - 
     - 
     - wvalid, wdata (32), wstrb (4)
   * - ``o_axil_b*``, ``i_axil_bready``
     - 
     - 
     - bvalid, bresp (2)
   * - ``i_axil_ar*``, ``o_axil_arready``
     - 
     - 
     - arvalid, araddr (20)
   * - ``o_axil_r*``, ``i_axil_rready``
     - 
     - 
     - rvalid, rdata (32), rresp (2)

The slave takes one write and one read at a time, and serves them in turn. Registers
are 32 bits and little-endian. Address bits 1:0 and the write strobes are ignored, so
every write replaces the whole register. This holds for reads and writes of every
register, the context window included, so a write to 0x019 writes SRC_IPV4 and a
write to 0x1041 is a QP_CMD command. Undefined bits read as 0 and are ignored on
write. Reads of an unmapped address return 0 with OKAY, and writes to one are ignored
and answered with SLVERR. Writes to read-only registers (ID, VERSION, STATUS, PI,
QP_CMD_STATUS, CTX_READ) are ignored with OKAY, and reads of QP_CMD and of the
doorbells return 0. Every read response is OKAY.

Every access, doorbells included, is answered within 256 cycles of the cycle in which
its address is accepted, while the master keeps BREADY and RREADY high. This holds
whatever XOFF does and however many QPs wait in the scheduler, because a doorbell only
queues a wake for its QP and never waits for the scheduler to act on it. The one
exception is a doorbell or qp_modify command in the 1,024 cycles of the context clear
after reset.

Queue pair states
-----------------

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - RESET
     - 0
     - Not in use. Frames to it are dropped and doorbells ignored.
   * - INIT
     - 1
     - Configured. Receive posts accepted.
   * - RTR
     - 2
     - Receives. Frames accepted, send doorbells ignored.
   * - RTS
     - 3
     - Sends and receives
   * - ERROR
     - 4
     - Failed. Outstanding work is flushed with error completions.

Firmware moves a QP with the qp_modify command in the context window. The legal
commands are:

* RESET to INIT, RTR or RTS: writes the whole context from the staging registers.
* INIT to RTR and RTR to RTS: change the state only.
* Any state but RESET to ERROR.
* ERROR to RESET, once the flush of the QP is done.

The engine itself moves a QP to ERROR when it finds an error on it (see Errors).

Register map
------------

Port registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x54534831
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Interface version
   * - 0x008
     - CTRL
     - RW
     - 0x4
     - [0] enable, [1] quiesce, [2] pacing base 200 Gb/s (1) or 100 Gb/s (0)
   * - 0x00C
     - STATUS
     - RO
     - 
     - [0] idle (quiesce set and no work left that can lead to a memory transfer, see
       Clock and reset), [1] qp_modify command busy, [2] context store clear done
   * - 0x010
     - SRC_MAC_LO
     - RW
     - 0
     - Source MAC bits 31:0
   * - 0x014
     - SRC_MAC_HI
     - RW
     - 0
     - [15:0] source MAC bits 47:32
   * - 0x018
     - SRC_IPV4
     - RW
     - 0
     - Source IPv4 address
   * - 0x020 to 0x02C
     - SRC_IPV6_0 to 3
     - RW
     - 0
     - Source IPv6 address. Word 0 holds the first four bytes on the wire, in its bits
       31:24, 23:16, 15:8 and 7:0.
   * - 0x030
     - UDP_DPORT
     - RW
     - 0x4C54
     - [15:0] UDP destination port of the house transport
   * - 0x034
     - VLAN
     - RW
     - 0
     - [11:0] VLAN identifier of every frame sent
   * - 0x038
     - DSCP
     - RW
     - 0
     - [5:0] DSCP of every frame sent
   * - 0x040
     - DRR_QUANTUM
     - RW
     - 0x10000
     - [16:0] payload bytes added to a QP's deficit at each scheduler turn. A value
       below 4,096 is stored as 4,096 (see Deficit round robin).
   * - 0x044
     - RTO_LEAD
     - RW
     - 24
     - [15:0] ticks (125 ns) by which the retransmit timer fires before its deadline
   * - 0x048
     - RNR_DELAY
     - RW
     - 80
     - [15:0] ticks a sender waits after an RNR NAK
   * - 0x04C
     - ACK_COUNT
     - RW
     - 8
     - [3:0] packets per coalesced ACK
   * - 0x050
     - ACK_TIMER
     - RW
     - 16
     - [15:0] ticks after which an unacknowledged packet is acknowledged
   * - 0x054
     - AIMD_DEC_SHIFT
     - RW
     - 1
     - [3:0] rate cut on an ECN echo is rate >> shift
   * - 0x058
     - AIMD_INC_STEP
     - RW
     - 0x0400
     - [15:0] rate increase per increase interval
   * - 0x05C
     - AIMD_DEC_INTERVAL
     - RW
     - 80
     - [11:0] ticks, at most one cut per interval
   * - 0x060
     - AIMD_INC_INTERVAL
     - RW
     - 80
     - [11:0] ticks, at most one increase per interval
   * - 0x064
     - RATE_MIN
     - RW
     - 0x0400
     - [15:0] lowest rate AIMD may set
   * - 0x080
     - ERR_STICKY
     - W1C
     - 0
     - [0] a CQE write got an error response, [1] an MSI write got an error response.
       A new error in the cycle of a clearing write wins. An error counts in the cycle
       the engine takes its write response (see CQ table).
   * - 0x100 + 4n
     - COUNTER n
     - RO, write clears
     - 0
     - 32-bit saturating event counter n (table below). Writing any value clears it,
       and an event in the same cycle leaves it at 1.

While CTRL.enable is 0, no WQE read and no transmit job (new data, resend or probe)
starts. Register accesses, commands, doorbells, receiving, acknowledgment and
completions go on, and posted WRs are sent once enable is set.

A tick is 125 ns, 60 cycles of the 480 MHz clock.

.. list-table:: Event counters
   :header-rows: 1

   * - n
     - Counts
   * - 0
     - frames received, dropped ones included
   * - 1
     - frames dropped because the receive buffer was full or quiesce was set
   * - 2
     - frames dropped for a MAC error
   * - 3
     - frames dropped for a bad Ethernet, IP, UDP or transport header or length
   * - 4
     - frames dropped for a bad CRC
   * - 5
     - frames dropped for a destination QP of 1,024 or more
   * - 6
     - data frames and probes dropped because the QP was not in RTR or RTS
   * - 7
     - duplicate data packets
   * - 8
     - out-of-order packets dropped because no bitmap was free
   * - 9
     - ECN-marked data frames and probes that pass the receive checks
   * - 10
     - frames sent
   * - 11
     - retransmitted packets sent
   * - 12
     - packets discarded before the wire (local loss)
   * - 13
     - ACK frames sent, each counted once as its last beat leaves on MAC transmit
   * - 14
     - NAK frames sent, each counted once as its last beat leaves on MAC transmit
   * - 15
     - retransmit timer expiries
   * - 16
     - path migrations
   * - 17
     - QPs moved to ERROR
   * - 18
     - doorbells ignored (QP not in a state that takes them)
   * - 19
     - doorbells and receive posts refused (CQ could not cover them)
   * - 20
     - CQEs written
   * - 21
     - MSI writes sent
   * - 22
     - ACK or NAK frames dropped because the control queue was full
   * - 23
     - RNR NAKs formed, each counted once as it is queued for transmit (so one that
       waits for XON is already counted, unlike counter 14)
   * - 24
     - resent packets dropped before the wire because a cumulative ACK covered them
   * - 25
     - resent packets whose payload read failed, dropped because their QP's
       acknowledged PSN covered them
   * - 26
     - out-of-order write-with-immediates dropped because the held-immediate pool was
       empty

Context window and qp_modify
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware configures a QP by writing the staging registers and then QP_CMD. The
write is answered at once and the command runs in the background. It locks the QP's
context, applies the rules of the state table above and writes it back. STATUS[1]
and QP_CMD_STATUS[0] read 1 while a command runs, and the result field keeps the
previous command's result until the new one finishes. A command written while another
runs is not executed. The result field reads BUSY from that write until the running
command finishes, when that command's result replaces it, so firmware writes QP_CMD
only while busy reads 0. A write to a staging register while a command runs is held
(its response is delayed) until the command is done. Staging registers keep their
values after a command.

A move to ERROR has no fixed duration, because it waits for the QP's current transmit
job and for the flushes ahead of it. The QP can start packets until the command is
done, or, after an error that the engine finds itself, until its flush has begun.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x1000
     - QP_CFG0
     - RW
     - [1:0] MTU (0 = 1,024, 1 = 2,048, 2 = 4,096 bytes), [2] go-back-N (1) or
       selective (0), [3] IPv6 (1) or IPv4 (0), [6:4] priority, [9:7] retry limit,
       [11:10] number of paths minus one, [15:12] log2 of the send ring size (1 to 15),
       [19:16] send CQ, [23:20] receive CQ
   * - 0x1004
     - QP_CFG1
     - RW
     - [15:0] destination QP at the partner, [27:16] RTO in microseconds (1 to 4,095)
   * - 0x1008
     - QP_CFG2
     - RW
     - Send ring base address bits 43:12 (the ring is 4 KB aligned)
   * - 0x100C
     - QP_CFG3
     - RW
     - [3:0] send ring base address bits 47:44
   * - 0x1010 to 0x101C
     - QP_CFG4 to 7
     - RW
     - Path 0 to 3: [15:0] UDP source port, [19:16] route table entry
   * - 0x1020
     - QP_SQ_PSN
     - RW
     - [23:0] first PSN the QP sends
   * - 0x1024
     - QP_RQ_PSN
     - RW
     - [23:0] first PSN the QP expects
   * - 0x1028
     - QP_RATE
     - RW
     - [15:0] starting rate and ceiling, in units of 1/65,536 of the pacing base. Rate
       control never raises the QP above it. 0xFFFF means the QP is not paced.
   * - 0x1040
     - QP_CMD
     - WO
     - [9:0] QP, [18:16] new state, [31] 1 to modify, 0 to read the context
   * - 0x1044
     - QP_CMD_STATUS
     - RO
     - [0] busy, [7:4] result of the last command (table below)
   * - 0x1080 to 0x10CC
     - CTX_READ0 to 19
     - RO
     - The 80-byte context read by the last read command, word 0 holding bytes 0 to 3

.. list-table:: qp_modify results
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Done
   * - 1
     - BUSY
     - A command was written while another ran. It was not executed.
   * - 2
     - BAD_STATE
     - The transition is not legal from the QP's current state
   * - 3
     - FLUSH_PENDING
     - ERROR to RESET before the QP's flush is done
   * - 4
     - BAD_QP
     - QP_CMD bits 15:10 are not zero
   * - 5
     - BAD_CONFIG
     - MTU code 3, send ring size 0, RTO 0, or a send or receive CQ that is not valid
   * - 6
     - CQ_FULL
     - Leaving RESET needs one entry on the receive CQ for the QP's error completion,
       and none was free

The checks are made in this order: the transition (RESET to ERROR and RESET to RESET
are BAD_STATE, ERROR to ERROR is accepted and changes nothing, with no CQE and no
count), then the
configuration when leaving RESET, then the CQ reservation. The path count, the
destination QP and the retry limit are not checked. ERROR to RESET is refused with
FLUSH_PENDING until the QP's flush is done and the QP has also left the scheduler's
queues. The flush is done once every completion of the QP, its QP error CQE included,
has had its write response. It does not wait for the retransmit timer (see Errors). The scheduler's queues, the pacing wheel included, let go of the QP within
1 us of its move to ERROR, or when its last outstanding WQE read returns if that is
later. A move to ERROR is done once the QP's state is ERROR and its flush has started,
so from then on the QP starts no packet. A doorbell or receive post that the register
port accepts after the QP_CMD write of the move is ignored, even while the command still
runs. A QP that is reset and opened again can be used at once. Its first doorbell is
served like that of any idle QP, within 20 us even when the QP was parked on the pacing
wheel when it went to ERROR. To take such a QP off the wheel, the engine wakes every QP
parked on the wheel early, and each of them is parked again after one WQE read. A read
command (bit 31 clear) reads the context in any state.

Leaving RESET writes the whole context: the configuration from QP_CFG0 to QP_CFG7,
the send PSN counters from QP_SQ_PSN, the expected PSN and the acknowledgeable PSN
from QP_RQ_PSN, the rate from QP_RATE, path 0 as the active path, and zero in every
other field. ERROR to RESET clears the context and returns the CQ entries that the QP
had reserved and not used.

Route table
~~~~~~~~~~~

Entry e (0 to 15) is at 0x2000 + 32e. A QP's paths name route entries.

.. list-table::
   :header-rows: 1

   * - Offset
     - Description
   * - +0x00
     - Destination MAC bits 31:0
   * - +0x04
     - [15:0] destination MAC bits 47:32
   * - +0x08 to +0x14
     - Destination IP, word 0 holding the first four bytes on the wire. An IPv4
       address is in word 3.

CQ table
~~~~~~~~

CQ c (0 to 15) is at 0x4000 + 32c. A CQ is a ring of 2^n 32-byte entries in host
memory. The engine writes the entries and the producer index (PI), and firmware
writes the consumer index (CI) after it has read entries.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - +0x00
     - BASE_LO
     - Ring base address bits 31:0 (64-byte aligned)
   * - +0x04
     - BASE_HI
     - [15:0] ring base address bits 47:32
   * - +0x08
     - SIZE
     - [3:0] log2 of the entry count (1 to 15), [31] valid
   * - +0x0C
     - CI
     - [15:0] consumer index, written by firmware
   * - +0x10
     - PI
     - [15:0] producer index (read only)
   * - +0x14
     - ARM
     - Write 1 to arm one MSI for the next CQE burst written, 0 to disarm
   * - +0x18
     - MSI_ADDR_LO
     - MSI write address bits 31:0 (4-byte aligned)
   * - +0x1C
     - MSI_ADDR_HI
     - [15:0] MSI write address bits 47:32

Every CQE is reserved before the work that produces it starts, so the engine never
waits for CQ space to write a completion and never overwrites an unread one. The
engine counts, per CQ, the entries reserved or written and not yet consumed. A
reservation of k entries succeeds only when that count plus k is at most the CQ size.
Reservations are made as follows:

* A send doorbell that adds k WRs reserves k entries on the QP's send CQ.
* A receive post of k slots reserves k entries on the QP's receive CQ.
* Leaving RESET reserves one entry on the receive CQ for the QP's error completion.

A CI write that advances the consumer index by k returns k entries. A CI write that
moves backwards or beyond PI is ignored. Rewriting a CQ's base or size resets neither
its consumer index nor its reservation count, so a CQ must be set up while it is idle.
After a size change, entry j has the phase of pass floor(j / size) of the new size,
the first pass being pass 0.

When the write response of a CQE burst (see Completion queue entry) returns OKAY and
its CQ is armed, the engine clears the arm bit and writes the CQ number as a 32-bit
MSI to the CQ's MSI address. The MSI is one 64-byte beat at the aligned address, with
the four strobes of the MSI word, and its address is issued only after that write
response. MSIs are sent one at a time, lowest CQ first, and at most 4 await their write
response. An MSI is therefore sent for the
first burst written after each arm. When it arrives, every CQE of its CQ up to the last
entry of that burst is in memory, unless an earlier burst had an error response (see
Completion queue entry). Firmware must arm the CQ again after handling
it, and should then read the ring once more, because a CQE written between the MSI and
the arm raises no further interrupt. A write response counts in the cycle the engine
takes it, which can be several cycles after its B handshake. An ARM write or a clear
of ERR_STICKY accepted in between is taken first. A write response and an ARM write
in the same cycle are taken in that order: the response sees the arm bit as it was.

MR table
~~~~~~~~

Entry m (0 to 255) is at 0x8000 + 16m. A memory region (MR) grants the partner write
access to a range of this engine's memory.

.. list-table::
   :header-rows: 1

   * - Offset
     - Description
   * - +0x0
     - Region base address bits 31:0
   * - +0x4
     - [15:0] region base address bits 47:32
   * - +0x8
     - Region length in bytes
   * - +0xC
     - [23:0] key tag, [30] write enable, [31] valid

A key (rkey) is ``{tag[23:0], index[7:0]}``. A packet passes the check when entry
``rkey[7:0]`` is valid and write-enabled, its tag equals ``rkey[31:8]``, and every
byte of the packet lies in the region. The remote address in a packet is the
physical address at the responder.

Only the valid bits of the table are reset. The key word reads back as valid in bit
31, write enable in bit 30 and the tag in bits 23:0. Entries are written a word at a
time, so firmware clears valid first and sets it last.

An MR entry rewritten while traffic uses it takes effect for the packets checked
after the register write completes. A packet checked before sees the old entry.
Firmware revokes a region by clearing its valid bit, and after the write response
no later packet is placed in it.

Doorbells
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x40000 + 4q
     - SQ_DOORBELL q
     - [15:0] new send ring producer index of QP q
   * - 0x41000 + 4q
     - RQ_DOORBELL q
     - [11:0] number of receive slots posted on QP q

A send doorbell is taken only when the QP is in RTS. Otherwise it is ignored (counted,
OKAY response). The number of new WRs is the new producer index minus the old one,
modulo 2^16. A doorbell that adds no WR does nothing. A doorbell is refused with
SLVERR, and changes nothing, when that number exceeds the ring size or the send CQ
cannot reserve an entry for each new WR. Firmware may then retry after consuming
completions.

A receive post is taken in INIT, RTR and RTS. It reserves one receive CQE per slot,
adds the count to the QP's posted total, and makes the engine send an ACK carrying the
new total (a credit ACK). Posts to one QP that come before its credit ACK is formed
share that ACK, which carries the latest total. A post that comes while the ACK is
formed can be followed by one more credit ACK with the same total. A post to a QP
that is reset before its credit ACK is formed can give the QP one credit ACK after it is
opened again, carrying the new total. It is refused with SLVERR when the CQ cannot cover it or
when the slots posted and not yet used would exceed 2,047. The limit is half the range
of the 12-bit credit limit, because the sender compares its count of write-with-immediates
started with the credit limit modulo 4,096 in serial order, and a larger gap would read
there as no credit. A post of 0 slots does nothing. Refused and ignored posts count with
the doorbells (counters 18 and 19).
The order of doorbells and commands is given under Where requests meet.

Memory structures
-----------------

Work queue entry
~~~~~~~~~~~~~~~~

The send ring of a QP is an array of 2^n 64-byte WQEs at the ring base. WR i of the
QP is at ``base + 64 * (i mod 2^n)``. Fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Opcode: 0 write, 1 write-with-immediate
   * - 1 to 3
     - Zero
   * - 4 to 7
     - Immediate
   * - 8 to 15
     - Local address of the payload (bits 63:48 zero)
   * - 16 to 23
     - Remote address at the partner
   * - 24 to 27
     - rkey
   * - 28 to 31
     - Length in bytes (0 to 2^31)
   * - 32 to 63
     - Zero

A WQE with any other opcode, a nonzero reserved byte, a length over 2^31 or a local
address above 48 bits is malformed. Firmware must not rewrite a WQE until its send
completion has been written, because the engine may read it again to resend.

Completion queue entry
~~~~~~~~~~~~~~~~~~~~~~

Entry j of a CQ is at ``base + 32 * (j mod size)``. Fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - Immediate (write-with-immediate received), else 0
   * - 4 to 7
     - Message length in bytes (write-with-immediate received), else 0
   * - 8 to 9
     - Send ring index of the WR (send completions), else 0
   * - 10 to 11
     - QP
   * - 12
     - Opcode: 0 write sent, 1 write-with-immediate sent, 2 write-with-immediate
       received, 3 QP error. A WR that had not started when its QP entered ERROR
       (flushed before its first packet was scheduled, or its WQE read failed or was
       malformed) completes with 0 whatever its own opcode, and firmware tells it by
       its send ring index. A WR whose first packet was scheduled keeps its own
       opcode, even when none of its packets was sent.
   * - 13
     - Status (table below). The QP error CQE carries the status of the error that
       moved the QP to ERROR (8 for a move by firmware).
   * - 14 to 15
     - Zero
   * - 16 to 19
     - PSN of the packet that completed it (receive), else 0
   * - 20 to 30
     - Zero
   * - 31
     - Bit 0: phase

The phase bit is 1 in the entries written on the first pass through the ring, 0 on
the second pass, and so on. Firmware starts with an expected phase of 1 and flips it
each time its consumer index wraps.

The engine writes consecutive CQEs of one CQ as one INCR burst of 64-byte beats, two
entries a beat, of up to 8 beats. A burst never runs past the ring's end or across a 4
KB boundary, and holds entries of one CQ only. An entry that is alone in its beat, at
the start or the end of a burst, is written with the 32 strobes of its half. A burst
grows while CQEs of its CQ are formed back to back and while earlier writes hold the
memory port. Otherwise it leaves as soon as the port takes its address, so a CQE is
never held back to wait for a later one. Up to 80 CQE bursts are outstanding.

The entries of one burst, and those of different outstanding bursts, may become visible
in memory in any order, because the memory may write beats and bursts in any order.
Firmware must therefore check the phase bit of every entry it reads, and must not take
an entry with the expected phase as a sign that earlier entries are written. The engine
relies on the memory making each 64-byte beat visible at once, so an entry whose phase
bit reads as expected is complete. Once the OKAY response of a burst has returned,
every entry of that burst is in memory, and so is every entry of an earlier burst that
returned OKAY.

An error response to a CQE burst sets ERR_STICKY bit 0, and from then on the burst is
treated as written:

* Any mix of its entries may have reached memory, and none of them is written again.
* PI has already moved past them, and their ring entries are returned by CI writes as
  usual.
* They count as CQEs written (counter 20).
* The burst sends no MSI, and the arm bit stays set, so the next burst of the CQ that
  returns OKAY sends it.
* No QP changes state because of it. The QPs whose completions were in the burst keep
  running, and their later CQEs are written as usual. A QP-error CQE in the burst still
  counts for the flush, so ERROR to RESET can be accepted for a QP whose error CQE was
  lost.

A single CQE is simply a burst of one entry. Firmware cannot see which entries were lost,
and an entry with the old phase may be one that is still on its way. After ERR_STICKY
bit 0 is set, firmware should set ``CTRL.quiesce`` and wait for ``STATUS.idle``. Every
entry below a CQ's PI has then had its write response, so an entry below PI whose phase
bit is still the old one was lost, and firmware steps over it.

.. list-table:: Completion status
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - Success
   * - 1
     - Local read error (error response to a WQE or payload read)
   * - 2
     - Malformed WQE
   * - 3
     - Remote access error (the partner refused the key, bounds or permission)
   * - 4
     - Remote operation error (the partner's memory write failed)
   * - 5
     - Retry limit exceeded on every path
   * - 6
     - Flushed (the QP went to ERROR before the WR completed)
   * - 7
     - Local write error (a placement write on this engine failed)
   * - 8
     - QP moved to ERROR by firmware

Wire format
-----------

Every frame is Ethernet II with one 802.1Q tag, IPv4 or IPv6 (per QP), UDP, the
32-byte transport header, the payload, and a 4-byte CRC. Multi-byte header fields are
big-endian. The engine pads nothing, because every frame is at least 82 bytes.

.. list-table:: Ethernet and IP headers
   :header-rows: 1

   * - Header
     - Fields
   * - Ethernet (18 bytes)
     - destination MAC (route entry), source MAC (SRC_MAC), 0x8100, TCI = priority in
       bits 15:13, DEI 0, VLAN in bits 11:0, EtherType 0x0800 or 0x86DD
   * - IPv4 (20 bytes)
     - 0x45, TOS = DSCP in bits 7:2 and ECN 10 (ECT(0)), total length, ID 0, flags
       and fragment 0x4000 (DF), TTL 64, protocol 17, header checksum, source
       (SRC_IPV4), destination (route entry word 3)
   * - IPv6 (40 bytes)
     - version 6, traffic class = DSCP in bits 7:2 and ECN 10, flow label 0, payload
       length, next header 17, hop limit 64, source (SRC_IPV6), destination (route
       entry)
   * - UDP (8 bytes)
     - source port (the path's port), destination port (UDP_DPORT), length,
       checksum 0

The UDP checksum is always 0 and is not checked on receipt, because the transport CRC
covers the transport header and payload. A partner or capture tool that requires a
UDP checksum on IPv6 must be told that this transport uses zero checksums.

.. list-table:: Transport header of a data packet (32 bytes)
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Opcode
   * - 1
     - Flags: [7:6] path index, [5] ECN echo (ACK only), [4] 0, [3:0] version 1
   * - 2 to 3
     - Payload length in bytes (0 to 4,096)
   * - 4
     - 0
   * - 5 to 7
     - Destination QP
   * - 8
     - 0
   * - 9 to 11
     - PSN
   * - 12 to 19
     - Remote address of the first payload byte
   * - 20 to 23
     - rkey
   * - 24 to 27
     - Message length (the WR's length)
   * - 28 to 31
     - Immediate on the last packet of a write-with-immediate, else 0

.. list-table:: Opcodes
   :header-rows: 1

   * - Code
     - Name
     - Use
   * - 0x00
     - WRITE_FIRST
     - First packet of a multi-packet write
   * - 0x01
     - WRITE_MIDDLE
     - 
   * - 0x02
     - WRITE_LAST
     - Last packet of a write
   * - 0x03
     - WRITE_ONLY
     - Single-packet write
   * - 0x04
     - WRITE_LAST_IMM
     - Last packet of a write-with-immediate
   * - 0x05
     - WRITE_ONLY_IMM
     - Single-packet write-with-immediate
   * - 0x10
     - ACK
     - Acknowledgment
   * - 0x11
     - NAK
     - Negative acknowledgment
   * - 0x12
     - PROBE
     - Probe, header only: flags, destination QP and PSN = the sender's next PSN, every
       other field 0

A WR of n bytes is sent as ``max(1, ceil(n / MTU))`` packets with consecutive PSNs.
Every packet but the last carries exactly MTU bytes. Packet k carries remote address
``remote + k * MTU``, so every packet can be placed on its own. PSNs are 24 bits and
wrap.

.. list-table:: ACK and NAK (32-byte header, then a 32-byte bitmap)
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - 0x10 (ACK) or 0x11 (NAK)
   * - 1
     - Flags: [7:6] path index, [5] ECN echo, [3:0] version 1
   * - 2 to 3
     - 0
   * - 4 to 7
     - Destination QP
   * - 8 to 11
     - ackPSN (low 24 bits): every PSN before it is placed and written
   * - 12 to 15
     - ePSN (low 24 bits): the next PSN the responder expects
   * - 16 to 19
     - Credit limit: the responder's posted receive total (low 12 bits significant)
   * - 20
     - Syndrome: 0 none, 1 sequence error, 2 remote access error, 3 remote operation
       error, 4 receiver not ready
   * - 21 to 31
     - 0
   * - 32 to 63
     - Bitmap: bit i (byte 32 + i/8, bit i mod 8) set means PSN ePSN + i was received

The CRC is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and final
XOR all ones) over the transport header, the payload and, for ACK and NAK, the
bitmap. It follows them as four bytes, least significant byte first.

.. list-table:: Frame lengths (without FCS)
   :header-rows: 1

   * - Frame
     - IPv4
     - IPv6
   * - Data with p payload bytes
     - 82 + p
     - 102 + p
   * - ACK or NAK
     - 114
     - 134
   * - Probe
     - 82
     - 102

Receive checks
~~~~~~~~~~~~~~

A received frame is dropped whole, and counted by cause, when any of these fails:
the MAC error flag, the destination MAC equal to SRC_MAC, the 802.1Q tag, the
EtherType, for IPv4 the version, header length 5, no fragmentation, protocol 17, a
valid header checksum, the destination address and the total length, for IPv6 the
version, next header 17, the destination address and the payload length, the UDP
destination port and length, the transport version and opcode, the payload length
field (equal to the UDP length minus 44 and at most 4,096, or 64 bytes of header and
bitmap for ACK and NAK), a destination QP below 1,024, the CRC, and room in the
receive buffer. The frame's ECN mark is set when the IP ECN field is 11 or
``i_rx_ecn`` is high with tlast.

Receive buffer
~~~~~~~~~~~~~~

The receive buffer holds 512 lines of 64 bytes, and beside them a queue holds the parse
results of up to 8 frames for the responder. A data frame or probe takes one line for
every 64 bytes of payload or part of them, counted from the payload length field and
not from the frame length. Its parse result takes a place in the queue if fewer than 8
parse results are waiting there and none waits in a line, and otherwise one more line.
A parse result waits from the time its frame's headers are decoded until the responder
takes it. A probe or a 0-byte write thus takes no line or 1 line, a 16-byte write 1 or
2, and a 1,024-byte payload 16 or 17.

The lines are taken when the frame's headers are decoded, before its last beat, and the
frame is dropped whole (counter 1) if that many lines are not free then. A frame
dropped for any other cause gives its lines back when it ends. The lines of a frame
that passed are free again at the latest once its payload has been placed or dropped by
the responder and the lines of every earlier frame are free. ACK and NAK frames take no
line.

A burst that arrives at an empty buffer therefore passes without a drop for space,
whatever its rate and however slowly its frames are placed, when its payload lines plus
one line for each frame beyond the first 8 come to 512 or fewer. For example, 8 frames
with 4,096-byte payloads take all 512 lines, 32 frames of 103 bytes (IPv4, 21-byte
payload) take 56, 128 frames of 98 bytes take 248, and 64 frames of 482 bytes (400-byte
payload) take 504.

Sending
-------

When a send doorbell is taken, the engine reads the QP's WQEs in ring order and sends
each WR's packets. A QP sends while all of these hold:

* fewer than 256 PSNs are outstanding (next PSN minus the acknowledged PSN);
* for a write-with-immediate that has not started, the count of write-with-immediates
  started is below the partner's credit limit;
* the QP's token bucket allows it (rate times the pacing base);
* its priority is not paused.

A send completion is written when the partner's ackPSN passes the WR's last PSN. Send
completions of a QP are written in ring order.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

QPs with work wait in one ready list and are served in deficit round robin. Each QP has
a deficit in payload bytes. A turn comes when the QP reaches the head of the list and
can send. The turn adds the quantum, DRR_QUANTUM (at least 4,096 bytes), and jobs then
take whole packets while their payload fits the deficit. Every packet but the last of a
WR is charged the MTU, and the last one its own payload. A job holds at most the
quantum's worth of full packets and never crosses the end of a WR, and the turn goes on
in further jobs, from one WR into the next, while the deficit covers a full packet. A
turn whose next WQE is still being read resumes when the read lands, ahead of every
other QP of the ready list. A turn stops at the deficit, the window, the token bucket of
a paced QP, a pause or the last packet of a write-with-immediate. What is left carries
to the QP's next turn, up to the quantum plus the MTU minus 1.

For example, with MTU 4,096 and the default quantum of 65,536 bytes, a QP with a
deficit of 300 bytes sends 16 packets from a long WR and keeps 300 bytes. If its WR had
10,000 bytes left (two full packets and 1,808 bytes), the turn would send those 3
packets for 10,000 bytes and go on into the next WR with 55,836 bytes, which is 13 more
packets.

Lost packets are resent ahead of new data, without waiting for a turn, and each resend
job is charged to the deficit in the same way. A resend job is at most the quantum's
worth of full packets (DRR_QUANTUM divided by the MTU, rounded down). The deficit can
go negative, down to -65,536 bytes, and a charge below that floor is not kept. A QP in
debt takes turns without a job, each adding the quantum, until its deficit covers one
packet. A QP in recovery therefore gets no more of the link than its quantum per round
of the ready list, beyond the one debt floor.

A backlogged QP's payload over n turns is within one quantum plus one MTU of n quanta,
whatever the lengths of its WRs, as long as its WQEs are read as fast as it sends them.
The engine reads up to three WQEs of an unpaced QP ahead of the one it sends, while at
least 16 of the 56 new-data WQE slots are free. So a QP keeps its share when three WRs
per WQE read time (about 1.2 us at 1 us memory latency) cover it, for example 90 Gb/s
with WRs of 1 to 8 KB, and up to about 10 QPs with short WRs can be backlogged at once.
While its priority is paused and the engine sends nothing else, an unpaced QP has one
WQE read ahead, so at XON its turn goes on from one WR into the next without waiting
for a read.

A QP that cannot send when it is reached keeps what the table says.

.. list-table::
   :header-rows: 1

   * - QP reached at the head of the ready list
     - Where it goes
     - Deficit
     - Tokens
   * - Priority paused
     - tail of the ready list
     - kept, no quantum added
     - kept
   * - Window full, or a write-with-immediate without receive credit
     - off the lists until an ACK wakes it, then the WQE is read again
     - kept
     - kept
   * - Paced and the bucket does not cover one full packet
     - parked on the pacing wheel, then the WQE is read again
     - kept
     - kept
   * - Deficit below one full packet after the quantum is added
     - tail of the ready list
     - quantum added and kept
     - kept
   * - Job sent, WR not finished, deficit below a full packet
     - tail of the ready list, or parked if paced and the bucket is left short of one
       full packet
     - carried
     - charged
   * - Job sent at the quantum or at the end of a WR, next WQE read, deficit covers a
       full packet
     - head of the ready list, the turn going on
     - carried, no quantum added
     - charged
   * - Job sent, WR finished, next WQE not yet read
     - off the lists, then back at the head of the ready list once the WQE is read,
       the turn going on
     - carried
     - charged
   * - Job sent, last posted WR finished
     - off the lists
     - cleared
     - charged

Pacing
~~~~~~

A QP whose rate field is below 0xFFFF is paced. It sends payload at rate / 65,536 of
the pacing base (100 or 200 Gb/s, CTRL bit 2), less the 0.14% that the token arithmetic
below loses. A parked QP holds neither a place in the ready list nor a WQE slot, so
paced QPs never block QPs that are not paced. Its WQE is read again when it leaves the
wheel.

Each paced QP has a token bucket. A token is 128/21 payload bytes (about 6.095), so a
packet costs ceil(payload x 21 / 128) tokens and a full 1,024-byte packet costs 168. The
bucket is refilled when the QP is reached, by floor(rate x ticks / 128) tokens at the
200 Gb/s base or floor(rate x ticks / 256) at the 100 Gb/s base, where ticks is the time
since the QP's last job in 125 ns ticks, and it is capped at 8,192 payload bytes plus
three quarters of a wheel slot of refill: 1,344 + floor(rate / 64) + floor(rate / 128)
tokens at the 200 Gb/s base, and 1,344 + floor(rate / 128) + floor(rate / 256) at the
100 Gb/s base.
Because the refill is counted from the last job and not from the last visit, it is
rounded once per job. A job of a paced QP is cut to the full packets that
floor(tokens x 195 / 32) bytes cover, and its packets are then charged to the bucket.
Resends are charged to the bucket too, but never wait for it, and the bucket stops at
zero.

A paced QP whose bucket holds fewer than 168 x MTU / 1,024 + 1 tokens, when it is
reached or after its job, is parked on the pacing wheel until the refill brings the
bucket to 673 tokens (4 KB and one token), so at MTU 1,024 it then sends four packets
at once. The wheel has 256 slots of 4 ticks
(500 ns), so a wait can reach 255 slots (127.5 us) ahead. The slot for a shortfall of S
tokens (673 less the bucket) is

   now + 1 + min(254, floor(S x R(m) / 2^(e + 4)))

at the 200 Gb/s base, with 2^(e + 3) at the 100 Gb/s base. Here now is the slot that
came last, e is the position of the rate's highest set bit (0 to 15), m is the 8 bits of
the rate from that bit down (128 to 255), and R is the reciprocal table R(m) =
ceil(65,536 / m). A rate of 0 parks the QP 255 slots ahead. Slot boundaries come every 4
ticks from reset. When its slot comes, the QP joins a wake queue. WQE reads alternate
between the wake queue and the fetch queue while both hold QPs, and the QP's bucket is
computed afresh at its next turn. A wait past the span parks it at the far end, where it
is computed again. A QP that finds its bucket still short, because the slot rounds down,
is parked once more.

The turn after a wake does not wait for a round of the ready list. A paced QP whose WQE
has been read while every PSN it sent is acknowledged joins a paced queue, in the order
in which the reads land, and is picked ahead of the ready list. After 8 picks in a row
from the paced queue while QPs wait on the ready list, the next pick goes to the ready
list. The turn adds the quantum like any other. A paced QP with PSNs outstanding, one
cut short by its deficit, and one whose priority is paused go to the tail of the ready
list and wait for their round.

For example, a QP with rate 0x0400 (1/64 of the base, 3.125 Gb/s at 200 Gb/s) and MTU
4,096 that has just sent a full packet with an empty bucket is short by S = 673 tokens.
Here e = 10, m = 128 and R(m) = 512, so it is parked floor(673 x 512 / 2^14) + 1 = 22
slots ahead and leaves the wheel 84 to 88 ticks after its last job, when its bucket has
gained 672 to 704 tokens.

A paced QP that a doorbell or an ACK wakes with nothing outstanding starts from a
bucket of one full packet (168 x MTU / 1,024 + 1 tokens) stamped at the wake, so it
sends one packet at once and is paced from there. A QP that comes off the wheel keeps
its refilled bucket. The 12-bit tick stamp of the last job spans 512 us. The
engine moves the stamp when a parked QP's last job is 1,024 ticks or more behind, so a
QP that keeps waiting on the wheel never outruns it. A QP blocked on the window for
longer than 512 us starts with a refill from the stamp's wrapped distance, which can be
smaller than the cap.

Because its rate bounds what a paced QP sends, the paced queue takes no more than the
paced rates from the QPs that are not paced, and the ready list keeps one pick in 9
whatever the rates add up to. A paced QP keeps its rate while the wait from its wheel
slot to its turn (a WQE read and the picks of the paced QPs queued before it) stays
within the time that its bucket cap covers above the wake target, 56 us at rate
0x00C0.

Scheduler context
~~~~~~~~~~~~~~~~~

The scheduler keeps these fields in the QP context, as read through CTX_READ0 to 19
(bit 0 is bit 0 of byte 0). A qp_modify that leaves RESET writes zero in all of them
except the next PSN.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 319:312
     - last_job_npkts
     - Packets of the last new-data job
   * - 331:320
     - token_time
     - Low 12 bits of the tick count at the last job
   * - 345:332
     - tokens
     - Token bucket, in tokens of 128/21 bytes
   * - 347:346
     - list
     - 0 on no list, 1 fetch queue, 2 ready list, 3 pacing wheel or wake queue
   * - 359:348
     - imm_started
     - Write-with-immediates started, 12-bit count
   * - 365:360
     - slot
     - WQE slot held
   * - 366
     - slot_valid
     - A WQE slot is held
   * - 367
     - wr_active
     - The current WR has started
   * - 391:368
     - wr_psn
     - First PSN of the current WR
   * - 407:392
     - sq_ci
     - Send ring consumer index
   * - 431:408
     - next_psn
     - Next PSN to send
   * - 633:632
     - deficit_hi
     - Bits 17:16 of the DRR deficit in bytes plus 65,536. Bits 15:0 are kept inside
       the scheduler and are not readable.
   * - 634
     - deficit_valid
     - The deficit has been written since the context was opened. When clear the
       deficit is 0.
   * - 635
     - credit_wait
     - The last pick found a write-with-immediate that had not started and had no
       credit. Cleared by the next new-data job.

Receiving
---------

The responder keeps an expected PSN (ePSN) per QP. A packet with PSN equal to ePSN is
accepted and advances ePSN. A packet before ePSN is a duplicate: it is dropped and
acknowledged again. A packet up to 255 PSNs beyond ePSN is out of order. In selective
mode it is placed and recorded in a bitmap, and in go-back-N mode it is dropped with
a sequence NAK, sent once per gap. A packet further ahead is dropped with a sequence
NAK. Placement writes the payload to the remote address in the packet.

A write-with-immediate uses one posted receive slot when its last packet is accepted.
With no slot posted the packet is dropped with an RNR NAK, and the sender resends it
after RNR_DELAY without counting a retry. The wait ends RNR_DELAY after the sender takes
the NAK, rounded up to its timer granularity of 1 us, and the resend is queued at the
first timer step after that, so it never leaves before RNR_DELAY has passed and leaves
within about 1 us plus its WQE and payload reads after it. RTO_LEAD does not shorten the
wait. This holds for any number of QPs at once, whether or not their retransmit timers
are running.

A last packet of a write-with-immediate accepted out of order holds its completion in
a pool of 256 held immediates that every QP shares, with no limit per QP, until ePSN
passes it. A QP never holds more than 255, so only several QPs holding the pool
together can empty it. With the pool empty, such a packet is dropped and counted
(counter 26), and the sender resends it. An out-of-order packet that finds no free
bitmap is dropped and counted in counter 8. The checks are made in this order: the
region (remote access NAK), a posted slot for a last packet of a write-with-immediate
(RNR NAK), a free bitmap (counter 8), then the pool (counter 26). A packet dropped for
the pool uses no receive slot and is not recorded in the bitmap, so its resend is taken
as new. When ePSN passes held completions, they are written in PSN order, after the
completion of the packet that filled the gap.

A receive completion is written exactly once per write-with-immediate, in PSN order
per QP, and only after every earlier PSN of the QP has been placed and every one of
those writes has had its write response. A receive CQE is therefore never visible
before its own data and all earlier data of the QP.

Acknowledgment
~~~~~~~~~~~~~~

ackPSN advances as writes complete in order. The responder sends an ACK after every
8 packets (ACK_COUNT), at once when a packet opens a new gap, for a duplicate, for a
probe and for the first ECN-marked packet since the last ACK, and otherwise within
ACK_TIMER (2 us) of the last packet, out-of-order packets included. These bounds count
from when the responder takes the packet, which can wait in the receive buffer behind
the frames ahead of it, and they allow 0.5 us for the timer's tick, the engine's own
operations and the transmit path. That holds whatever load other QPs put on the
engine, except that when many QPs fall due at once while other QPs keep the engine
busy, each QP due ahead of one can add up to two of the engine's operations on QP state
(about 30 cycles) to its ACK. That ACK's bitmap
shows every packet received above ePSN. While the last ackPSN sent is behind ePSN the
timer keeps running, so a QP whose writes complete after its last packet is
acknowledged within about 2 us of the last write response. An expiry that finds
nothing new since the last ACK (no packet and no ackPSN advance) sends nothing.

No ACK is formed for a QP in ERROR, so its frozen ackPSN is never repeated and never
answers the sender's probe. Its probes and data packets are dropped and counted in
counter 6, and only its NAK (see Errors) leaves. An ACK already queued for transmit
before the move (at most two per priority, while the priority is paused) still leaves.
Each ECN-marked data packet or probe is echoed on exactly one ACK or NAK of its QP. A mark not yet echoed when its QP enters ERROR goes
on the QP's NAK, if one is still to leave, and is otherwise dropped with the QP's
ACKs.

An ACK or NAK caused by a packet goes on that packet's path. Timer and credit ACKs (see
Doorbells) go on the path of the latest CRC-good packet of the QP.

ACK and NAK frames of a paused priority wait for XON, and one that falls due during
the pause leaves within ACK_TIMER of XON. The ACKs of other priorities are not held
up. Several frames that fall due for one QP while it waits leave as one frame, on the
path of the latest CRC-good packet: a NAK when any of them was a NAK (remote
operation first, then remote access, RNR and sequence), and an ACK otherwise. The
bound of ACK_TIMER after XON holds while at most 255 QPs have an ACK pending at once,
which is the room of the ACK timer queue. A QP whose frame falls due during the pause
when that queue is full sends it with its next packet instead, at the latest the
sender's probe one RTO later.

Loss recovery and failover
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sender keeps a retransmit timeout (RTO) per QP. Its deadline is the time of the
last ACK that advanced the QP plus RTO. When a packet is sent with nothing
outstanding, that deadline is kept if it lies at least RTO/2 + RTO_LEAD ahead, so that
its timer finds the send at least half an RTO old, and otherwise the deadline becomes
the send time plus RTO. A resend of the oldest outstanding PSN restarts the
deadline, and so does a credit probe. Each expiry moves the deadline by exactly RTO,
but never to less than 3/4 RTO after the expiry itself, which only an expiry taken late
(after a pause or a wait for the queue of resends) can reach. The timer fires RTO_LEAD
before the deadline so the resent packet can reach the wire by the deadline.

The expiry that would pass the retry limit (the migrating expiry) fires earlier,
because the first packet on the next path needs a WQE fetch and a payload read that
wait behind new data already handed to the transmit builder. Its lead is the smaller
of 4 x RTO_LEAD and a quarter of the QP's RTO, each taken in whole microseconds
rounded down. With the reset value of RTO_LEAD that is 12 us from RTO 48 us up,
10 us at RTO 40 us and 4 us at RTO 16 us. The bound by the RTO keeps the migrating
expiry at least three quarters of an RTO after the time the expiry before it was due,
so the last retry has time to be answered at any RTO from 1 to 4,095 us. Note that an
expiry before it that waited for room in the queue of resends or for XON (below) is
taken late, and its resend then has less time. Because a late expiry moves its next
deadline to at least 3/4 RTO after itself, the resend still has at least 3/4 RTO minus
the lead (20 us at RTO 40 us) before the migrating expiry. Below an RTO of
4 x RTO_LEAD the lead is shorter than RTO_LEAD, so the migrating expiry fires later
than the others (2 us before its deadline at RTO 8 us, and at its deadline from RTO
1 to 3 us).

On an ACK the sender frees every WR the ackPSN covers and, in selective mode, resends
the PSNs that the bitmap shows missing below the highest received PSN. This SACK
recovery resends each PSN once, and not one that an expiry has already resent. A later
ACK does not resend it again, also one that moves ackPSN forward, because the first
resend may still be on its way. A SACK resend that is lost is recovered by the expiries
(rule 1 below). The only exception is a resend dropped under a pause (see Recovery
under pause), which SACK recovery sends again. For example, PSNs 10 and 20 are missing
and both have been resent. The ACK that the resend of PSN 10 brings (ackPSN 20) resends
nothing, and if the resend of PSN 20 was lost as well, the first expiry after that ACK
resends PSN 20.

A resent packet that a cumulative ACK covers is not sent. A resend is trimmed when the
scheduler builds its job, and a resend already cut into frames is dropped before its
first byte when an ACK whose ackPSN is past its PSN is taken while it waits (counter
24). Only a frame whose start was already decided when the ACK arrived still goes out.
A resend cut after an ACK of another QP was taken can also still go out, because the
builder checks new frames against the latest ACK only, and the partner drops it as a
duplicate. The resend ratio counts resent packets that reach the wire (counter 11), so
dropped resends are not in it. A PSN is
known to be received when it is below the partner's ePSN or set in its bitmap. On a
sequence NAK the sender resends from the NAK's ePSN.

The payload of a resend is read from host memory again, so its read can fail after
firmware has taken the buffer back. A read error on a resent packet whose PSN is below
the QP's acknowledged PSN when the error is handled never fails the QP (see Errors), and
the QP's other packets go on as before. Only the QP's own acknowledged PSN counts,
whatever ACKs of other QPs arrive in between. This always holds when the send completion
of the packet's WR was written before the read was answered, so firmware may free a WR's
buffer as soon as its send completion is written. A read error on a resent packet that
is not covered fails the QP as any other read error does. A resend that the transmit
builder drops as covered (counter 24, as above) is counted there only, whether or not
its read failed, so counter 25 counts only the read errors of resends that were not
dropped that way.

An expiry of a QP whose priority is paused waits for the pause to end, with nothing
counted and the deadline unchanged, except the expiry that passes the retry limit,
which migrates as below and whose resend is then set aside (see Recovery under pause).
Otherwise the first of these rules that applies is taken:

#. Outstanding PSNs that are not known to be received and were sent at least half an
   RTO earlier are resent, starting at the partner's ePSN and ending at the lowest PSN
   the bitmap shows received, or at the newest such PSN when the bitmap shows none.
   The first expiry after an advancing ACK leaves out the PSNs that SACK recovery has
   already resent since that ACK, and sends a probe when none is left. When the retry
   count is already above 0, so the previous expiry went unanswered, only the one
   packet at the partner's ePSN is resent, in go-back-N mode too. A retry is counted.
   In selective mode SACK recovery resends the rest. In go-back-N mode the first ACK
   accepted after such an expiry resends everything from the partner's ePSN up to the
   newest PSN sent, as the first ACK after a move does (below). A sequence NAK accepted
   first stands for that ACK: it resends from its own ePSN as always, and the ACKs
   after it resend nothing more.
#. Every outstanding PSN sent at least half an RTO earlier is known to be received,
   and at least one such PSN is outstanding, or every outstanding PSN is known to be
   received. ackPSN is behind because an ACK was lost or the partner's writes were
   slow. A probe is sent, which the responder answers with an ACK, and a retry is
   counted.
#. Every outstanding PSN was sent less than half an RTO earlier. The deadline moves
   to one RTO after the newest send, and no retry is counted.
#. Nothing is outstanding and the QP is blocked on receive credit. A credit probe is
   sent. A retry is counted only when the previous probe has not been answered, and an
   accepted ACK with nothing outstanding clears the retry count.
#. Otherwise the QP leaves the timer.

In these rules a packet also counts as sent at least half an RTO earlier when it was
sent 128 us or more earlier, when the expiry is taken 128 us or more after its deadline,
and when the QP has sent packets without a break in what is outstanding since a packet
of it was 128 us old. Such a packet can be resent although its ACK is still on its way,
but never later than the rules say. Every expiry thus fires RTO_LEAD before its
deadline at any RTO from 1 to 4,095 us.

An expiry whose resend or probe finds the engine's queue of resends full waits, with
nothing counted and the deadline unchanged, and is taken as soon as there is room. A
retry is counted only when the expiry's resend or probe is queued, so a full queue,
however long it stays full, never counts a retry and never moves a QP to another path
or to ERROR. A late expiry moves its next deadline by the 3/4 RTO rule above, so that
its resend has time to be answered, and the QP's later expiries and any move to another
path come that much later.

For example, with RTO 40 us and a tail of 64 packets lost in a burst, the first expiry
resends all 64, because none of them is known to be received. If nothing answers, the
second expiry resends only the packet at the partner's ePSN. A QP whose last packet was
lost while its next turn's 16 packets are still in flight resends only the lost packet,
because the 16 are younger than half an RTO. A go-back-N QP that loses a run of 16
packets and then the whole resend of the first expiry resends the first of them at the
second expiry and the other 15 when the ACK of that packet arrives, so it completes
about two RTOs and two round trips after the first loss.

When the retry count passes the QP's retry limit, the QP moves to its next path and
its retry count restarts at 0. The move is made when the migrating expiry fires, not
at its deadline. An ACK that advances the acknowledged PSN, or answers a probe, and is
accepted before that expiry fires clears the retry count, so the QP stays on its path.
An ACK that arrives after the expiry has fired is taken as the first ACK after the
move (below), even when it comes over the old path before the deadline. Every packet
sent after the move carries the new path index. The first packet sent on the new path is a resend of the acknowledged PSN alone,
and it goes ahead of every other resend that is queued. The first ACK accepted after
the move resends everything from the partner's ePSN up to the newest PSN sent, with the
same PSNs, and nothing when that ePSN already equals the next PSN. A sequence NAK
accepted before any such ACK takes its place, so its own resend from its ePSN is the
only one. If that ACK is lost,
the next expiry resends as above. Resends of the QP that are still queued when it moves
are dropped. When every path has failed without an ACK advancing or answering a probe,
the QP goes to ERROR with status 5.

With RTO 40 us and retry limit 3, traffic resumes on the next path within 4 RTOs plus
1 us of the later of the last ACK that advanced the QP and the first send after it that
found nothing outstanding. A QP that has nothing outstanding when its path dies learns
of the death only from its own next send, so for such a QP the bound runs from that
send. For a QP blocked on credit it runs from its first credit probe that is not
answered, and the first packet on the next path is a credit probe.

A QP is blocked on receive credit when its next WR is a write-with-immediate that has
not started and the count of write-with-immediates started has reached the partner's
credit limit. A plain write uses no receive slot, so it never waits for credit, and a
QP whose next WR is a plain write is not blocked and sends no credit probe, whatever
its credit. A sender blocked on credit with nothing outstanding keeps its timer and
sends a credit probe at each expiry. The responder's answer is given under
Acknowledgment.

Rate control
~~~~~~~~~~~~

Each ACK (not a NAK) adjusts the QP's rate, the same 16-bit field that QP_RATE
initializes. An ACK with the ECN echo sets the rate to rate >> AIMD_DEC_SHIFT, but not
below RATE_MIN, if at least AIMD_DEC_INTERVAL ticks have passed since the last cut. An
ACK without the echo adds AIMD_INC_STEP if at least AIMD_INC_INTERVAL ticks have passed
since the last increase. The two intervals are kept apart, so a cut does not restart the
increase interval.

The value written in QP_RATE is the QP's ceiling, and the rate never exceeds it. An
increase stops at the ceiling, and a cut that RATE_MIN would hold above the ceiling
sets the rate to the ceiling, so a QP written below RATE_MIN keeps its rate. For example, with the
reset values a QP written at 0x4000 is cut to 0x2000 by an echo and is back at 0x4000
eight increase intervals later, where it stays. A QP written at 0xFFFF that gets an echo
is cut (to 0x7FFF with shift 1), is paced while it climbs, and is not paced once it is
back at 0xFFFF. Intervals are measured on 12-bit tick stamps, so a gap of more than
4,095 ticks (512 us) since the last cut or increase counts modulo 4,096.

The rate and its stamps can be read back through CTX_READ. They sit in context bytes 14
to 19, which CTX_READ3 and CTX_READ4 hold.

.. list-table::
   :header-rows: 1

   * - Field
     - Register and bits
   * - Active path index
     - CTX_READ4 [31:30]
   * - Paths tried since the last advancing ACK
     - CTX_READ4 [29:27]
   * - Rate
     - CTX_READ4 [26:11]
   * - Tick stamp of the last cut
     - CTX_READ4 [10:0] and CTX_READ3 [31], low bit in CTX_READ3
   * - Tick stamp of the last increase
     - CTX_READ3 [30:19]
   * - Ceiling saved by the path manager
     - CTX_READ3 [18]

Recovery under pause
~~~~~~~~~~~~~~~~~~~~

XOFF is per priority, and a paused priority never holds up the resends of another. A
resend or probe of a QP whose priority is paused waits at the head of the engine's
queue of resends only while no other resend is queued behind it. As soon as one is,
the paused resend is set aside. This holds for resends queued before the XOFF and for
those that ACKs, NAKs, a migration or a packet discarded before the wire bring during
the pause. A set-aside resend holds no WQE slot and no place in a queue, and it counts
no retry.

Up to 16 resends are set aside at once, over all priorities. A paused resend that
finds all 16 in use is dropped instead. The QP's SACK recovery then starts again from
the dropped PSN, so the QP's next ACK or expiry resends it, and a dropped probe no
longer counts as unanswered.

When XOFF of a priority falls, every expiry of that priority that waited is taken at
once, those of earlier deadlines first, and every resend of that priority that was set
aside is queued again, in any order. With up to 8 resends of that priority waiting
(expiries and set-aside resends together) and no more than 12 packets in them, the
first packet of each reaches the wire within 10 us of XON. A set-aside resend is
dropped when its QP is flushed. One whose QP has moved to another path, or whose PSNs
have all been acknowledged by the time it is queued again, is not sent.

An expiry taken while a resend of its QP is set aside sends nothing and counts no
retry, and its deadline moves on as after any expiry. The set-aside resend stands in
for it, so the two do not send the same packets twice, and no retry is counted for a
resend that has not left. The migrating expiry is the exception and goes on as above.
A set-aside resend is queued again at XON and needs its WQE read again. If XOFF returns
before that read lands, it is set aside once more. An expiry that falls due in the
short time between its resend leaving the set-aside store and reaching the wire counts
its retry and resends as usual.

For example, priority 0 is paused while QP 3 of priority 0 has a SACK resend of PSN
700 queued behind it and QP 9 of priority 1 loses PSN 40. QP 3's resend is set aside,
QP 9's resend goes out within its RTO, and PSN 700 is queued again at XON.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Bad frame (any receive check)
     - Dropped and counted by cause
   * - Duplicate PSN
     - Dropped, ACK sent
   * - PSN beyond the window, or out of order in go-back-N mode
     - Dropped, sequence NAK carrying ePSN as it stands when the NAK is formed, once
       per gap. That ePSN can be past the drop that called for the NAK, and behind
       ePSN when the frame leaves.
   * - No bitmap free, or the held-immediate pool empty for a write-with-immediate
     - Dropped and counted (counter 8 or 26), recovered by the sender
   * - Bad key, out of bounds or no write permission
     - NAK (remote access), responder QP to ERROR
   * - Write-with-immediate with no posted slot
     - Dropped, RNR NAK
   * - Error response to a placement write
     - One NAK (remote operation) and the responder QP to ERROR. From that write on,
       the QP writes no receive completion and its ackPSN does not advance until the
       QP is reset.
   * - Error response to a WQE or payload read, malformed WQE
     - The packet is not sent, the QP goes to ERROR and the WR completes with status
       1 or 2
   * - Error response to the payload read of a resent packet whose PSN the QP's
       acknowledged PSN covers
     - The packet is not sent and is counted (counter 25). The QP keeps its state.
   * - NAK remote access or remote operation received
     - The WRs that its ackPSN covers complete with success, the first WR it does not
       cover completes with status 3 or 4, QP to ERROR
   * - Retry limit on the last path
     - QP to ERROR, the WR completes with status 5
   * - Error response to a CQE burst or an MSI write
     - Sticky bit in ERR_STICKY, no QP changes state (Completion queue entry)

When a QP enters ERROR, the engine writes the failing WR's completion with its status
and a flushed completion (status 6) for every later WR in ring order, and one QP error
CQE on the receive CQ. A WR ahead of the failing one whose send completion has not yet
been written, because the partner had not acknowledged it when the QP entered ERROR,
is also flushed. Its data may still have reached the partner. A WR that an error
request does not name (a NAK or the retry limit) takes the error status at the oldest
uncompleted WR. The flush returns
every resource the QP holds, and ERROR to RESET is refused until it is done. The flush
does not wait for the QP's retransmit timer, for XON, or for an expiry that waits on a
pause or on a full queue of resends. An error on one QP changes no other QP's state or
traffic.

A WR that the partner acknowledged before the QP entered ERROR completes with success.
A remote access or remote operation NAK also acknowledges the PSNs below its ackPSN:
the WRs it covers complete with success, and the error status goes to the first WR it
does not cover. For a move by firmware, every ACK whose frame ended at the receive port
before the QP_CMD write was accepted is taken into account, whatever other QPs are
being flushed, unless the receive parser dropped it for a full control FIFO (counter
22). An ACK that arrives later may or may not be. For a move by firmware the send
completion can be written after QP_CMD_STATUS shows the command done, because CQE
writes wait for the memory port. In ring order every such
completion comes before the QP's first completion with an error or flushed status, and
its data is placed at the partner. So between the command's completion and that first
error completion, the send CQ of the QP can show only success completions of WRs whose
data reached the partner.

A QP that is opened again while an old timer entry of it is still pending keeps a
working timer, and so does a QP that gets an RNR NAK while its timer runs. Until the old
entry is reached, the QP is visited once a microsecond, so its expiries and its RNR
resend come as they would for any other QP, however many QPs are in this state.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two doorbells to one QP
     - Executed in the order the register port accepts them
   * - A doorbell and a qp_modify on one QP
     - Serialized, in the order the register port accepts them. A doorbell accepted
       after the QP_CMD write of a move to ERROR is ignored.
   * - A QP goes to ERROR while a gap fill releases its held receive completions
     - Every completion that the fill released is written before the QP error CQE, and
       the flush waits for the release to end.
   * - qp_modify to ERROR with traffic in flight
     - Packets already on the wire may still arrive at the partner. The flush begins
       with the QP's move to ERROR, which takes effect before QP_CMD_STATUS shows the
       command done. A frame whose start was already decided then may still be sent
       (one cycle), and no other packet of the QP starts after it. Every WR completes
       with an error or flushed status, except those that the partner had
       acknowledged before the move (see Errors).
   * - A CQ consumer write and a CQE write to the same CQ
     - Independent. The consumer write returns space, the CQE write uses space already
       reserved.
   * - A doorbell to a QP whose priority is paused
     - Taken and answered as at any other time. The QP's WQEs are read and its
       packets wait for XON.
   * - A packet for a QP whose priority is paused, when its ACK or NAK falls due
     - The frame waits for XON and leaves within ACK_TIMER of it. ACKs and NAKs of
       other priorities leave as at any other time.
   * - A QP moves to ERROR, or ERROR to RESET, while an ACK or NAK of it waits for XON
     - A frame already queued for transmit (at most two per priority) is sent at XON.
       Of the others, an ACK is dropped, and a NAK is dropped only by the move to
       RESET.
   * - qp_modify ERROR to RESET, then RESET to RTS, while the QP's priority is paused
     - Each is accepted as soon as the flush is done, which the pause does not hold
       up. WRs posted after the QP is opened again on the same priority are sent after
       XON. Resends set aside before the reset are not sent.
   * - An ACK and a retransmit timer expiry on one QP
     - Serialized by the context lock. The later one sees the earlier one's result.
   * - Error responses to placement writes of many QPs at once
     - Each QP is handled alone, with no limit on how many fail together. For
       example, when 16 QPs each have a write-with-immediate behind an earlier write
       and all 16 earlier writes fail within 1 us, each QP sends one NAK and no
       receive completion of the 16 is written. The NAKs of different QPs leave in
       any order.

Numbers
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - QPs
     - 1,024
   * - MTU
     - 1,024, 2,048 or 4,096 bytes
   * - Send window
     - 256 PSNs
   * - PSN width
     - 24 bits
   * - WQE slots
     - 64, of which 8 are kept for resends
   * - In-flight WRs
     - 2,048 over all QPs
   * - CQE bursts
     - 80 outstanding, up to 8 beats (16 entries) each
   * - Out-of-order bitmaps
     - 64 of 256 PSNs
   * - Held immediates
     - 256, shared by all QPs
   * - Memory regions
     - 256
   * - CQs
     - 16
   * - Routes
     - 16
   * - Paths per QP
     - 4
   * - Receive buffer
     - 32 KB in 512 lines of 64 bytes, and 8 parse results
   * - ACK coalescing
     - 8 packets (ACK_COUNT) or 2 us (ACK_TIMER)
   * - RTO lead
     - 3 us (RTO_LEAD)
   * - RNR delay
     - 10 us (RNR_DELAY)
   * - Pause reaction
     - 4 cycles
   * - Set-aside resends
     - 16, over all priorities
   * - QPs opened again with an old timer entry pending
     - Any number, each visited once a microsecond
