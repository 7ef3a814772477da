Layout
======

The whole engine synthesizes to about 475,000 cells (``make synth``), far past the 40,000 at which a
block is still laid out in one piece, so we lay it out unit by unit. Every unit is
synthesized on its own from the same file list, then placed and routed from one
configuration, ``syn/config.mk``, and one SDC, ``syn/constraints.sdc``, which
``make synth`` also uses for the whole design. ``make pnr`` passes the unit's module as
``DESIGN_NAME`` and its netlist as ``SYNTH_NETLIST_FILES``, and nothing else changes
from one unit to the next but the floorplan settings listed below. The team tools
behind each step are listed in ``tools/README.rst``.

``make pnr`` lays out ``PNR_JOBS`` units at a time, each on ``PNR_CORES`` cores, and
starts the longest units first (``PNR_FIRST``). Each unit is synthesized, laid out and
checked for equivalence in its own folder under ``build/pnr``, and one table from
``syn/layout_report.py`` closes the run. A unit that stops early still gets its row,
with the missing figures named below the table. ``make pnr-unit PNR_UNIT=tsh_path``
does the same for one unit. Most steps of a layout run on one core, so on a machine
with six free cores we run three units at a time on two cores each
(``make pnr PNR_JOBS=3 PNR_CORES=2``). ``tsh_tx`` then sets the length of the run.

Units
-----

Each unit is one module of ``rtl/`` with everything below it. The counts are cells
after synthesis of the unit alone, before layout adds buffers, and come from
``make pnr`` on the current RTL.

================  ===========================================  ========
Layout unit       Modules                                      Cells
================  ===========================================  ========
``tsh_time``      time base                                    160
``tsh_path``      path manager                                 4,504
``tsh_mem_mux``   memory port sharing                          10,391
``tsh_wqe``       WQE fetch                                    7,154
``tsh_ack``       acknowledgment                               18,702
``tsh_inflight``  in-flight tracker                            7,026
``tsh_sched``     scheduler                                    62,737
``tsh_cmpl``      completion                                   56,034
``tsh_retx``      retransmit manager                           43,828
``tsh_ctx``       context store and cache                      27,388
``tsh_place``     placement                                    23,551
``tsh_tx``        transmit builder                             115,821
``tsh_resp``      responder                                    46,162
``tsh_regs``      register and doorbell port                   36,035
``tsh_rx``        receive parser                               39,888
================  ===========================================  ========

The transmit builder is laid out whole, with its six submodules (read issue,
segmentation, frame slots, fill and CRC, ACK queues and output) inside it, so the
wires between them are timed as the internal paths they are. At about 116,000 cells it
is far over the 40,000 mark, but at 35 % utilization the router took it to a clean
final layout in about five minutes on two cores, and it is the longest unit of
``make pnr``. The receive parser, at about 40,000 cells, is also laid out whole. Only the OR of the units' counter strobes in ``tsh_rdma``
itself lies outside every unit.

Constraints
-----------

There is one clock, ``i_clk``, at 480 MHz (2,083 ps). Every unit is timed as if it sat in
the chip between neighbours of the same kind, so its port delays describe the registers
of the units around it. The chip's clock tree is taken to reach the registers of every
unit 450 ps after the edge, and the port delays count from that moment through a
virtual clock, ``port_clk``, with that source latency.

A unit's own tree is shallower than that, and how much depends on its size and shape.
The chip's tree makes up the difference. It balances each unit as one sink whose
insertion delay is the middle of the unit's own tree at the slow corner, as a
top-level tree does with a block's clock tree path in its timing model. The branch
that reaches a unit's clock pin is therefore 450 ps less that middle, and we add 10 ps
to it (20 ps for ``tsh_tx``) for the reason below. Once the unit's tree is built, ``syn/clock_branch.tcl`` (the flow's ``POST_CTS_TCL``) gives ``i_clk``
this branch as source latency, so the repair after global routing and the final
reports time the unit's ports as they will be in the chip. For example, the tree of
``tsh_time`` reached its registers 337 to 355 ps after the edge at the slow corner once
it was built, so its middle was at 346 ps and its branch 104 ps (before the 10 ps were
added), and after routing its registers saw the clock at 448 to 466 ps with the
branch.

The middle is taken from the placement estimate of the tree, because the repair
after global routing needs the branch. The routed trees come out 3 to 40 ps shallower
than that estimate, so their registers see the clock that much before the aim. The
branch therefore aims the estimate 10 ps past 450 ps, which keeps a tree 50 ps wide
inside the tolerance for a shrink of up to 35 ps. ``tsh_tx`` has the widest tree
(about 48 ps routed) and the least room, and its estimate is aimed 20 ps past 450 ps
(``CLOCK_ROUTED_SHRINK`` in ``syn/config.mk``). Aiming later costs hold buffers,
because a register that sees the clock later must hold an input that comes straight
from a port for longer.

The tree's own skew is held to 40 ps (``CTS_ARGS`` with ``-max_skew``), so the
shrink after routing moves the registers together. The layout report then checks
one rule: with the branch, every clock sink of the unit, flip-flops and RAM macros
alike, sees the clock within the setup uncertainty (50 ps) of 450 ps at the slow
corner. The flow's final hook (``syn/final_checks.tcl``) writes the earliest and latest
arrival over all of them. A tree whose estimate lies so far past 450 ps that its
branch would have to be negative gets none and fails the report.

The rule holds the registers of two neighbouring units at the same stated latency
within the same tolerance as before, so the port budgets below still add up between
them. Padding a small unit's own tree up to 450 ps would do the same at the same cost
in buffers, but a tree cannot be aimed at a latency with the router's own clock tree
options, only nudged by its buffer choice, and it would have to be tuned again for
every unit and every RTL change.

==============================  =============  ======================================
Figure                          Value          Reason
==============================  =============  ======================================
Clock latency at the registers  450 ps         at least the deepest unit tree seen at
                                               the slow corner (433 ps, ``tsh_tx``
                                               cut into pieces)
Input maximum delay             625 ps (30 %)  the driver's share ends here
Output maximum delay            1,458 ps       the receiver's 70 % starts at its
                                (70 %)         input, so the driver keeps 30 %
Input minimum delay             25 ps          fastest clock-to-output of the PDK's
                                               flip-flops at the fast corner
Output minimum delay            0 ps from      an output is launched by a register
                                the unit's     and needs no hold budget of its own
                                clock pin
Setup uncertainty               50 ps          jitter and skew between units
Hold uncertainty                15 ps          skew between units at the fast corner
==============================  =============  ======================================

The budgets add up along every path from a register of one unit to a register of
another. The driver must bring its output out within 30 % of the period after the
clock at its registers, and the receiver gets the remaining 70 % from its input, less
the setup uncertainty. For hold, the receiver assumes that an input changes no earlier
than one fast clock-to-output after its neighbour's clock, which every registered
output gives by itself, so a unit holds its own inputs and its outputs cost nothing.

A path from an input port straight to an output port would need the same 30 % twice,
and under these figures it has no budget left, so it shows as a setup failure in the
unit's layout. Every such boundary must be registered on one side, with one
exception. A valid or ready that reset forces low (the memory port's AXI valids and
readies, the context store's readies) is gated by ``i_rst_n`` on its way out. Reset is
held for at least two cycles and every neighbour shares it, so these paths get two
cycles (a multicycle path from ``i_rst_n`` to the outputs), and the interface promises
the outputs low from the second cycle of a reset. The only other exception is a false
path from ``i_rst_n`` in synthesis alone (``SDC_PRE_PLACEMENT=1``). The reset net is
buffered only during placement, so before that its fan-out of tens of thousands of
registers would look like one slow wire.

One latency and one branch serve both corners, because every tree, the chip's
included, is about half as deep at the fast corner (221 to 243 ps for ``tsh_path``).
At the fast corner a unit's registers see the branch plus their own fast tree, well
before the 450 ps from which its inputs count. The fast-corner hold check of a unit's
inputs is therefore lenient by the difference, about 200 ps, and covers the unit's
internal paths in full but its inputs only against the stated latency. Before the
tree is built, ``i_clk`` carries the same latency as an ideal figure, so synthesis and
placement see the ports as the routed unit will.

Under the previous constraints the port delays counted from the clock at the first
register that the timer listed, inputs and outputs both had 30 % of the period, and
every output had to hold for 104 ps plus 50 ps after the unit's clock. Paths through
two units could take 140 % of the period, and hold buffers doubled the laid-out units.
The results below under "Constraints counted from one register" come from those runs.

Feedthroughs
------------

Because an input-to-output path of a unit has no budget, every such path must be
registered on one side of the boundary. We take a census of these paths from the RTL
with a walk through the gates after Yosys ``proc``, ``flatten``, ``memory`` and
``techmap``, stopping at every register, with the RAM macros as registered black boxes.
A structural walk before logic optimization can only over-report, and on ``tsh_path``
the timer found the paths that the walk had listed. No make target runs the walk, but
every layout run lists the paths it finds in the routed unit, each with its slack (see
Checks). Its last whole run found no path in 12 of the 15 units. It listed 18 outputs of
``tsh_mem_mux``, 3 of ``tsh_ctx`` and 2 of ``tsh_resp``. The two of ``tsh_resp`` (the
region read) have been registered since. The walk of ``tsh_ctx`` was repeated after its
holds were added. It now reaches the three outputs from ``i_rst_n`` alone, and on the
RTL before the holds it reached ``o_req_ready`` and ``o_wr_ready`` from the data inputs
as well.

Most paths are closed in one of three ways. A one-entry hold in front of a unit's
select makes the port ready whenever the hold is empty, and a request that the select
can take at once passes in the cycle it arrives, so neither latency nor throughput
changes in the common case. A ready can instead be decided a cycle ahead into a flop.
An output strobe, such as a counter event, can simply leave a cycle later.

Registered in this tree:

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
     - How
   * - ``tsh_tx``
     - ``i_ack``
     - ``o_ack_ready``
     - skid register in front of the ACK queues, ready from ``running_r`` and the
       register. A frame that finds room in its priority's queue goes straight in.
   * - ``tsh_tx``
     - ``i_job``, ``i_job_valid``, ``i_flush``, ``i_flush_valid``
     - ``o_job_ready``, ``o_flush_ready``
     - both readies from flops. The read issuer's ready is decided a cycle ahead, and
       a waiting job of a failed or flushed QP is dropped from a registered decision,
       a cycle later while the issuer is busy. A flush that is no longer held stays so,
       so its ready is decided a cycle ahead too, and it is taken a cycle later.
   * - ``tsh_tx``
     - ``i_flush``, ``i_flush_valid``, ``i_tx_tready``
     - ``o_cnt``
     - counter strobes registered
   * - ``tsh_wqe``
     - ``i_fetch``, ``i_cfg``, ``i_ar_ready``
     - ``o_fetch_ready``
     - ready from a flop, decided from the next slot state. A waiting fetch gets the
       ready of its own kind, and a new offer needs a slot of every kind. Read
       addresses wait in a two-entry FIFO, and quiesce stops fetches a cycle later.
   * - ``tsh_wqe``
     - ``i_slot_rd_valid``
     - ``o_r_ready``
     - parsed beats wait in a skid buffer, which replaces the parse register
   * - ``tsh_sched``
     - ``i_fetched``, ``i_fetched_valid``
     - ``o_fetched_ready``
     - skid register for fetch results. A result that the sequencer can start on at
       once goes straight in, so a migration resend lands on time.
   * - ``tsh_sched``
     - ``i_ctx_rsp_data``, ``i_ctx_rsp_valid``
     - ``o_slot_rd_slot``, ``o_slot_rd_valid``
     - WQE slot read from a register a cycle after the context response. The job
       pipeline takes the WQE in stage 2.
   * - ``tsh_sched``
     - ``i_piece``, ``i_piece_valid``, ``i_cfg``, ``i_flush_valid``
     - ``o_piece_ready``, ``o_flush_ready``
     - a skid buffer for urgent pieces, one for ordinary pieces and one for flushes,
       so an urgent piece still passes an ordinary one that waits
   * - ``tsh_sched``
     - ``i_xoff``, ``i_ahead_room``
     - ``o_ctx_wr``
     - both registered at the input. The read-ahead room is then two cycles late in
       all, which the reserve of 16 slots covers.
   * - ``tsh_retx``
     - ``i_arm_valid``, ``i_loss_valid``, ``i_time``, ``i_xoff``, ``i_rst_n``
     - ``o_arm_ready``, ``o_loss_ready``, ``o_ctrl_ready``
     - a hold on the arm input and one on the local-loss input, readies from the holds
       and ``run_r``. The ACK intake register already stands in front of the select.
       A held arm goes ahead of an ACK that entered the intake after it.
   * - ``tsh_retx``
     - ``i_ctx_wr_ready``
     - ``o_cnt``
     - registered
   * - ``tsh_inflight``
     - ``i_append_valid``, ``i_free_valid``, ``i_flush_valid``, ``i_range_valid``,
       ``i_range``
     - ``o_append_ready``, ``o_free_ready``, ``o_flush_ready``, ``o_range_ready``
     - a hold on each input, readies from the holds and the sweep state. Urgent and
       ordinary ranges have holds of their own, and an urgent range offered behind a
       held ordinary one is let in the next cycle.
   * - ``tsh_path``
     - ``i_err_valid``, ``i_event_valid``, ``i_rst_n``
     - ``o_err_ready``, ``o_event_ready``
     - a hold on each of the six error sources and on the event input, readies from
       the holds and ``run_r``
   * - ``tsh_path``
     - ``i_ctx_wr_ready``
     - ``o_cnt``, ``o_migrate_done``
     - registered, a cycle after the cache takes the write
   * - ``tsh_mem_mux``
     - ``i_wqe_ar_valid``, ``i_pay_ar_valid``, and the three ``aw_valid`` inputs
     - ``o_wqe_ar_ready``, ``o_pay_ar_ready``, and the three ``aw_ready`` outputs
     - a holding register per client in front of the round robin. An address that
       wins at once passes straight through. The ready is a flop, low while the
       client holds an address or while another client that the round robin serves
       first holds one.
   * - ``tsh_mem_mux``
     - ``i_mem_bvalid``, ``i_mem_bresp``
     - ``o_*_b_valid``, ``o_*_b_resp``
     - registered
   * - ``tsh_resp``
     - ``i_flush_valid``
     - ``o_desc_ready``, ``o_mr_rd_valid``
     - flush offer registered (``flush_offered_r``). A flush starts a cycle after it
       is offered and still goes ahead of descriptors.
   * - ``tsh_resp``
     - ``i_desc``, ``i_desc_valid``
     - ``o_mr_rd_idx``, ``o_mr_rd_valid``
     - the region read leaves a cycle after the descriptor is taken, from ``desc_r``
       and a registered strobe. The length is added to the address in that cycle, so
       the region check takes two stages after the read instead of three and is done
       in the same cycle as before.
   * - ``tsh_resp``
     - ``i_ctx_rsp_valid``
     - ``o_bm_rd_ready``
     - ready from flops. When the acknowledgment unit's read meets the responder's own
       at a context response, the responder reads a cycle later and ``ST_CHECK``
       waits a cycle.
   * - ``tsh_ack``
     - the four input valids, ``i_rst_n``
     - the four input readies
     - a skid buffer on each input, readies from the buffers and ``running_r``
   * - ``tsh_ack``
     - ``i_ctx_wr_ready``
     - ``o_cnt``
     - registered
   * - ``tsh_cmpl``
     - ``i_flush_valid``, ``i_send_cmpl_valid``, ``i_rst_n``
     - ``o_flush_ready``, ``o_send_cmpl_ready``, ``o_event_ready``
     - a skid buffer on the flush and send completion inputs, readies from the
       buffers or the event queue and ``running_r``
   * - ``tsh_cmpl``
     - ``i_cqe_b_valid``, ``i_cqe_b_resp``
     - ``o_cqe_done_valid``, ``o_cqe_done``, ``o_cnt``
     - registered
   * - ``tsh_place``
     - ``i_item_valid``
     - ``o_idle``
     - registered
   * - ``tsh_ctx``
     - ``i_req``, ``i_req_valid``, ``i_wr``, ``i_wr_valid``
     - ``o_req_ready``, ``o_wr_ready``
     - a one-entry hold on each request and each write-back port, readies from the
       holds, the sweep state and ``i_rst_n``. An access that S0 takes at once
       passes in the cycle it is offered. A request whose QP is locked waits in its
       hold, and a write-back keeps only the bytes of its port's group.

``tsh_time``, ``tsh_regs`` and ``tsh_rx`` have none. The holds of ``tsh_ctx`` take a
request before its lock check, which is safe because no client serves the lock holder
differently while its own request waits (see the architecture, Cache and locks). The run flags of ``tsh_retx``,
``tsh_path``, ``tsh_ack`` and ``tsh_cmpl``, like those of ``tsh_wqe``, ``tsh_sched`` and
``tsh_tx``, are cleared in reset and set one cycle after it ends. A ready from such a
flag can still be high in the first cycle of a reset, before the reset is sampled. That
is harmless, because both sides of every port between units share the reset.

Left open:

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
     - Reason
     - Slack
   * - ``tsh_mem_mux``
     - ``i_rst_n``
     - every ready and valid toward the clients and the AXI port (18 outputs)
     - The interface keeps every valid and ready at the engine's ports low during
       reset, and a registered one is still high in the first cycle of a reset. These
       paths stay combinational and are timed over two cycles (see Constraints).
     - Worst of the 18 outputs: setup 1,701.5 ps at WC and 1,877.0 ps at BC, hold
       572.8 ps at WC and 512.4 ps at BC (``make pnr``). Every output is listed
       under Results.
   * - ``tsh_ctx``
     - ``i_rst_n``
     - ``o_req_ready``, ``o_wr_ready``, ``o_rsp_valid``
     - Same rule and the same two-cycle timing. The context store's testbench checks
       that no ready or response is high in any cycle of a reset.
     - Worst of the 24: setup 1,528.4 ps at WC and 1,785.2 ps at BC, hold
       637.9 ps at WC and 508.8 ps at BC (``make pnr``)

Settings
--------

All settings are variables of the stock flow.

==========================  ==========================================================
Setting                     Value and reason
==========================  ==========================================================
``CORNERS``                 ``WC BC``, the slow and the fast corner of the platform,
                            with the macros' libraries added to both
``CORE_UTILIZATION``        45 %, except for units whose ports need a longer edge
                            than their cells (25 % for ``tsh_path``, 20 % for
                            ``tsh_mem_mux`` and 5 % for ``tsh_time``), and 35 % for
                            ``tsh_tx``, to leave room for the routes of its
                            512-bit datapath
``CORE_ASPECT_RATIO``       1, except 2 at 20 % utilization for ``tsh_inflight``,
                            whose 2,048 x 39 macro is 167 um tall
``PLACE_DENSITY``           0.60
``IO_PLACER_H``,            pins on M4 and M6, and on M5 and M7, because several
``IO_PLACER_V``             units have thousands of port bits
``MACRO_PLACE_HALO``        2 um around every RAM macro
``ADDITIONAL_LEFS``,        the macros that the unit's netlist instantiates, and no
``ADDITIONAL_LIBS``         others
``POST_CTS_TCL``            ``syn/clock_branch.tcl``, which gives ``i_clk`` the
                            chip's branch as source latency once the unit's tree
                            is built
``POST_FINAL_REPORT_TCL``   ``syn/port_paths.tcl``, which times every path from an
                            input straight to an output at both corners
``HOLD_SLACK_MARGIN``       10 ps
``GDS_ALLOW_EMPTY``         ``fake.*``, because the platform's RAM macros have no
                            layout
==========================  ==========================================================

Hold is repaired by the stock flow's own steps after the clock tree and after global
routing. The branch is set after the first of them, so the second repairs the port
paths against it. The previous constraints needed a repeated repair of their own,
because every output had to hold for 104 ps after the unit's clock, and that is gone
with them.

Checks
------

For every unit ``make pnr`` runs the flow to the final layout and then the equivalence
check. ``syn/layout_report.py`` reads the flow's own reports into one table (the finish
report, the metrics of the clock tree, global and detailed routing and finish stages,
and the final DEF) and fails on any of the following:

* a missing or unreadable figure, including a unit whose flow stopped early,
* negative setup or hold slack, or a setup or hold violation, at either corner,
* a path from an input straight to an output with negative setup or hold slack at
  either corner, one that the timer does not time, or a missing or unreadable
  report of these paths,
* a signal net with two or more pins and no wire in the final DEF,
* a violation left by the detailed router,
* an equivalence check that does not end with the two designs proved equal,
* hold repair adding more than 10 % of the unit's cells before repair,
* a unit's own tree whose middle at the slow corner lies past the latency stated in
  the SDC (450 ps) by more than the aim, so that no branch can be given, or no record
  of the branch in the clock tree log,
* a clock arrival at any register or macro clock pin, with the branch, more than the
  setup uncertainty (50 ps) away from the stated latency, or no record of the
  arrivals.

The flow times every corner and reports the worst slack of each check over both, so the
table gives the setup and hold slack with the corner where each is worst, and a failing
unit gets its worst path listed below the table. The branch column gives the chip's
branch that ``syn/clock_branch.tcl`` set, and the latency column the earliest and
latest clock arrival, branch included, over every clock sink of ``i_clk`` at the slow
corner, where the tree is deepest. An arrival far
earlier than stated is a fault as well as a far later one, because the neighbours of
the unit time their inputs against the stated figure. Hold cells are the buffers that
the repair after the clock tree and after global routing inserted. The last column
gives the minutes from the start of the unit's synthesis to the end of its equivalence
check. ``make pnr-unit`` prints the table for its unit.

A second table gives every input port and output port that a path joins with no
register on the way, with the slack of the worst such path between them. After the flow's final report, ``syn/port_paths.tcl`` (the
flow's ``POST_FINAL_REPORT_TCL``) walks back from the outputs to the inputs that reach
them, pairs each such input with every output that it reaches, and times each pair on
its own at both corners for setup and hold, with the same parasitics as the final
report. The pairs go to ``6_port_paths.rpt`` in the unit's reports. Each row of the
table is one pair, with its four slacks and the required time of its setup check at
the slow corner, which shows how many cycles the SDC gives it. A one-cycle path is
required at 1,024.9 ps and a reset path of two cycles one period later, at 3,107.9 ps
(``make pnr-unit`` of ``tsh_ctx`` and ``tsh_mem_mux``, see Results). A unit without
such a path gets the single word "none". A failing unit gets one line per corner and
check below the table, with the number of failing paths and the worst of them. The
hold figures at BC are lenient in the same way as every input's (see Constraints),
because their inputs count from the stated latency.

The equivalence check compares the routed netlist with the RTL of the unit, with the RAM
macros compared at their pins. It first pairs the registers one to one, which is the
stronger claim. Where synthesis has merged registers of the same next state, dropped
registers that reach no port or tied off constant ones, no such pairing exists, and
the unit is proved with the registers free, so that the checker may match the
netlist's state to the RTL's as it finds. The registers pair by name, so where some
register of the RTL has no flip-flop of its name in the netlist, the paired proof is
not tried at all, because it would only give up at the end of its search. An x in the RTL, such as the default of a
case that matches no item, needs free registers as well, because the netlist may then
take any value there. ``equiv/free.txt`` in the unit's folder lists every register and
every x that was left free, each with its reason and, for an x, the registers that it
reaches. For example, in ``tsh_place`` 6 of the 48 bits of ``aw_addr_r`` have no
flip-flop of their name, and the default of a case reaches ``aw_addr_r``.

Results
-------

All 15 units were laid out from the RTL as it ships in one run of ``make pnr``, three at
a time on two cores each, in 9 minutes beside other work on the 8-core machine. Cells
are counted after layout, without fillers and taps,
so they include the buffers that layout adds. Setup and hold are the worst slack over
both corners, in picoseconds, with the corner where it occurs. Hold cells are the
buffers that hold repair added, as a share of the cells before repair. Latency is the
earliest and latest clock arrival over every clock sink at the slow corner, with the
branch.

================  =======  ===========  ==========  ==========  =============  ======  =========
Unit              Cells    Setup        Hold        Violations  Hold cells     Branch  Latency
================  =======  ===========  ==========  ==========  =============  ======  =========
``tsh_time``      210      255.1 WC     19.5 BC     0/0         0 (0.0 %)      114     448-466
``tsh_path``      6,628    300.1 WC     12.2 BC     0/0         106 (1.6 %)    121     427-457
``tsh_mem_mux``   14,701   166.6 WC     9.4 BC      0/0         137 (0.9 %)    11      418-445
``tsh_wqe``       8,865    260.0 WC     13.9 BC     0/0         443 (5.3 %)    146     437-465
``tsh_ack``       21,901   267.2 WC     13.5 BC     0/0         223 (1.0 %)    19      432-459
``tsh_inflight``  8,234    188.6 WC     14.6 BC     0/0         344 (4.4 %)    16      435-462
``tsh_sched``     69,581   238.0 WC     10.2 BC     0/0         792 (1.2 %)    89      420-454
``tsh_cmpl``      63,239   306.9 WC     12.1 BC     0/0         609 (1.0 %)    15      411-443
``tsh_retx``      48,100   162.9 WC     12.1 BC     0/0         485 (1.0 %)    11      431-459
``tsh_ctx``       37,736   106.3 WC     8.3 BC      0/0         2,546 (7.2 %)  78      430-477
``tsh_place``     26,826   202.4 WC     14.1 BC     0/0         252 (0.9 %)    11      424-448
``tsh_tx``        135,999  148.6 WC     9.2 BC      0/0         3,881 (2.9 %)  29      410-459
``tsh_resp``      52,418   68.7 WC      9.8 BC      0/0         945 (1.8 %)    100     424-461
``tsh_regs``      45,218   242.7 WC     15.0 BC     0/0         352 (0.8 %)    18      419-449
``tsh_rx``        48,800   102.7 WC     9.9 BC      0/0         1,773 (3.8 %)  24      408-460
================  =======  ===========  ==========  ==========  =============  ======  =========

Every unit has every net routed and no violation left by the detailed router, its
routed netlist was proved equal to its RTL, and it passes every check of the report
(``make pnr``). The tightest setup slack is 68.7 ps in ``tsh_resp`` and the
tightest hold slack 8.3 ps in ``tsh_ctx``. Hold is tightest at the fast
corner, where repair stops a few picoseconds above zero by design. The largest share of
hold cells is 7.2 % in ``tsh_ctx``, against the limit of 10 %, and most of them sit on
the write-back inputs, which go straight into the port holds.

Only ``tsh_time`` was proved with every register paired. In the other 14 units
synthesis merged, tied off or dropped some register bits (constant fields, duplicated
flags, unused struct members), so some registers of the RTL have no flip-flop of the
same name, and the check goes straight to a proof with every register free. Each
unit's ``equiv/free.txt`` lists every register and every x left free with its reason.

``make synth`` of the whole design on this RTL gives 474,911 cells, 159.27 KB of
on-chip RAM, which counts the RAM macros alone, and +9 ps of setup slack by its layout
estimate after repair (-3,177 ps with ideal clocks and fan-out wires before repair).

Paths from input to output
~~~~~~~~~~~~~~~~~~~~~~~~~~

The same run lists every path from an input to an output without a register. It finds
none in 13 units. In ``tsh_mem_mux`` it finds the 18 outputs of the census, every one
reached from ``i_rst_n`` alone, and every setup check is required at 3,107.9 ps, one
period later than on a path of one cycle. The slack of each, in picoseconds, is:

====================  ========  ========  =======  =======
Output                Setup WC  Setup BC  Hold WC  Hold BC
====================  ========  ========  =======  =======
``o_cqe_aw_ready``    1,859.4   1,957.2   569.5    508.9
``o_cqe_b_valid``     1,758.1   1,907.1   669.6    555.9
``o_cqe_w_ready``     1,764.2   1,911.0   629.7    536.2
``o_mem_arvalid``     1,718.6   1,886.9   694.4    570.4
``o_mem_awvalid``     1,753.1   1,905.8   661.5    553.5
``o_mem_bready``      1,813.8   1,934.6   621.7    531.5
``o_mem_rready``      1,825.3   1,936.8   596.0    524.3
``o_mem_wvalid``      1,766.4   1,912.6   648.6    547.8
``o_msi_aw_ready``    1,850.6   1,953.0   575.2    511.5
``o_msi_b_valid``     1,776.2   1,913.1   666.1    546.2
``o_msi_w_ready``     1,796.1   1,924.3   636.6    538.6
``o_pay_ar_ready``    1,847.0   1,949.7   578.2    514.0
``o_pay_r_valid``     1,686.4   1,862.5   751.9    592.8
``o_place_aw_ready``  1,848.5   1,951.8   577.4    512.6
``o_place_b_valid``   1,757.6   1,906.8   670.1    556.1
``o_place_w_ready``   1,780.1   1,918.5   622.4    533.0
``o_wqe_ar_ready``    1,848.1   1,950.2   577.0    513.4
``o_wqe_r_valid``     1,686.7   1,862.8   751.3    592.4
====================  ========  ========  =======  =======

In ``tsh_ctx`` it finds 24 pairs, all from ``i_rst_n``, which reach every bit of
``o_req_ready``, ``o_wr_ready`` and ``o_rsp_valid``. They are required at 3,107.9 ps as
well and keep at least 1,632.6 ps of setup slack at WC and 1,840.6 ps at BC, and
700.4 ps and 532.7 ps of hold slack. The data inputs of the cache no longer reach
any output.

Earlier runs
~~~~~~~~~~~~

Earlier releases were laid out under two older SDCs, one with port delays counted from
the ideal clock edge and one counted from the first register of the unit, with
``tsh_tx`` cut into its submodules. Under both, every unit but ``tsh_tx`` met timing
and passed its equivalence check, and ``tsh_tx`` stopped at hold repair or at global
routing. Those constraints let a path through two units take up to 140 % of the period,
so their figures do not carry over.

Netlist simulation
------------------

``make gls`` synthesizes the whole design and runs two tests on the netlist with the
PDK's cell models and RAM models of ``rtl/macros``, without delays. The first is
``e2e_one_qp`` of the two-engine testbench with both engines replaced by the netlist,
without the idle-cause monitor, which binds to the RTL's hierarchy.
The second, ``dv/gls/tb_reset_x.sv``, starts the netlist with every register unknown,
holds reset for 16 cycles with every input idle, and then checks for 2,200 cycles,
past the 2,048-cycle sweep of the in-flight table, that every valid and ready at the
ports is known and that no valid is asserted. A ``tlast`` or ``wlast`` is checked only
while its valid is high.

On the current RTL both tests pass (``make gls``). In ``e2e_one_qp`` the reference
model made 878 checks with no error, and the 300 frames captured in each direction
have clean framing. The netlist simulation took about seven minutes after a synthesis
of about ten, beside other runs.
