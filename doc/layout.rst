Layout
======

The whole engine synthesizes to about 345,000 cells (``make synth``), far past the 40,000 at which a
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
with three free cores we run three units at a time on one core each
(``make pnr PNR_JOBS=3 PNR_CORES=1``). ``tsh_tx`` then sets the length of the run.

Units
-----

Each unit is one module of ``rtl/`` with everything below it. The counts are cells
after synthesis of the unit alone, before layout adds buffers, and come from
``make pnr-unit`` on the current RTL.

================  ===========================================  ========
Layout unit       Modules                                      Cells
================  ===========================================  ========
``tsh_time``      time base                                    158
``tsh_path``      path manager                                 2,872
``tsh_mem_mux``   memory port sharing                          8,785
``tsh_wqe``       WQE fetch                                    3,732
``tsh_ack``       acknowledgment                               5,714
``tsh_inflight``  in-flight tracker                            6,546
``tsh_sched``     scheduler                                    34,796
``tsh_cmpl``      completion                                   21,344
``tsh_retx``      retransmit manager                           20,763
``tsh_ctx``       context store and cache                      22,769
``tsh_place``     placement                                    23,586
``tsh_tx``        transmit builder                             113,522
``tsh_resp``      responder                                    29,355
``tsh_regs``      register and doorbell port                   35,562
``tsh_rx``        receive parser                               42,027
================  ===========================================  ========

The transmit builder is laid out whole, with its six submodules (read issue,
segmentation, frame slots, fill and CRC, ACK queues and output) inside it, so the
wires between them are timed as the internal paths they are. At about 114,000 cells it
is far over the 40,000 mark, but at 35 % utilization the router took it to a clean
final layout in about ten minutes on three cores, and it is the longest unit of
``make pnr``. The receive parser is also laid out whole, slightly over the mark. Only the OR of the units' counter strobes in ``tsh_rdma``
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
that reaches a unit's clock pin is therefore 450 ps less that middle. Once the unit's
tree is built, ``syn/clock_branch.tcl`` (the flow's ``POST_CTS_TCL``) gives ``i_clk``
this branch as source latency, so the repair after global routing and the final
reports time the unit's ports as they will be in the chip. For example, the tree of
``tsh_time`` reached its registers 337 to 355 ps after the edge at the slow corner once
it was built, so its middle was at 346 ps and its branch 104 ps, and after routing its
worst skew pair saw the clock at 438 and 456 ps with the branch.

The middle is taken from the placement estimate of the tree, because the repair
after global routing needs the branch. On ``tsh_time``, ``tsh_place``, ``tsh_regs``,
``tsh_rx`` and ``tsh_tx`` the routed tree came out 3 to 23 ps shallower than that
estimate, so their registers see the clock that much before 450 ps. A unit whose own
tree is wide, such as ``tsh_tx``, whose RAM macros are clocked some 80 ps before its
flip-flops, has little room left for that.

The tree's own skew is held to 40 ps (``CTS_ARGS`` with ``-max_skew``), so the
shrink after routing moves the registers together. The layout report then checks
one rule: with the branch, the two registers of the unit's worst skew pair see the
clock within the setup uncertainty (50 ps) of 450 ps. A tree whose estimate lies past
450 ps gets no branch, and the rule still holds it to the routed figure. On
``tsh_mem_mux`` the estimate read 454 ps and the routed tree 416 to 434 ps.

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
the timer found the paths that the walk had listed. No make target runs the walk. On
the current RTL it finds no path in 12 of the 15 units. It lists 18 outputs of
``tsh_mem_mux``, 3 of ``tsh_ctx`` and 2 of ``tsh_resp``, which are the rows of the
second table below.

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

``tsh_time``, ``tsh_regs`` and ``tsh_rx`` have none. The run flags of ``tsh_retx``,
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
   * - ``tsh_resp``
     - ``i_desc``, ``i_desc_valid``
     - ``o_mr_rd_idx``, ``o_mr_rd_valid``
     - The memory region read goes out with the descriptor take. Issuing it a cycle
       later from ``desc_r`` passed the unit and top-level tests, but the responder's
       proof harness answers context reads in one cycle, so every decision then waited
       a cycle for the region, and ``make formal`` no longer reached five of the
       responder's covers at depth 20. A skid buffer on the descriptor input failed
       the responder's unit test, because a descriptor is then taken before the
       responder is free. Closing the path needs a deeper cover bound or a shorter
       region check.
   * - ``tsh_ctx``
     - ``i_req``, ``i_req_valid``, ``i_wr_valid``
     - ``o_req_ready``, ``o_wr_ready``
     - A request is checked against the locks held in the cycle it is taken, and a
       waiting write-back holds requests off. A hold in front of the cache would take
       a request before its lock check, and a client that then goes to its wait state
       can hold up the lock holder (the responder's bitmap port and the acknowledgment
       unit, for one). Grants decided a cycle ahead add a cycle to every access. On
       an earlier RTL with both grants of the cache registered, ``case_slverr_16qp``
       (``make test``, seed 2) needed 1.050 us for its 16 error responses, against
       0.834 us without them and its limit of 1 us. Closing the path needs a
       protocol in which a client offers its access a cycle before it needs it.
   * - ``tsh_mem_mux``
     - ``i_rst_n``
     - every ready and valid toward the clients and the AXI port (18 outputs)
     - The interface keeps every valid and ready at the engine's ports low during
       reset, and a registered one is still high in the first cycle of a reset. These
       paths stay combinational and are timed over two cycles (see Constraints).
   * - ``tsh_ctx``
     - ``i_rst_n``
     - ``o_req_ready``, ``o_wr_ready``, ``o_rsp_valid``
     - Same rule and the same two-cycle timing. The context store's testbench checks
       that no ready or response is high in any cycle of a reset.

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
* a signal net with two or more pins and no wire in the final DEF,
* a violation left by the detailed router,
* an equivalence check that does not end with the two designs proved equal,
* hold repair adding more than 10 % of the unit's cells before repair,
* a unit's own tree whose middle at the slow corner lies past the latency stated in
  the SDC (450 ps), or no record of the branch in the clock tree log,
* a clock arrival, with the branch, more than the setup uncertainty (50 ps) away from
  the stated latency.

The flow times every corner and reports the worst slack of each check over both, so the
table gives the setup and hold slack with the corner where each is worst, and a failing
unit gets its worst path listed below the table. The branch column gives the chip's
branch that ``syn/clock_branch.tcl`` set, and the latency column the clock arrival,
branch included, at the two registers of the worst skew pair of ``i_clk`` in the finish
report, which is taken at the slow corner, where the skew is widest. An arrival far
earlier than stated is a fault as well as a far later one, because the neighbours of
the unit time their inputs against the stated figure. Hold cells are the buffers that
the repair after the clock tree and after global routing inserted. The last column
gives the minutes from the start of the unit's synthesis to the end of its equivalence
check. ``make pnr-unit`` prints the table for its unit.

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

Cells are counted after layout, without fillers and taps, so they include the buffers
that layout adds. Slacks are in picoseconds at the slow (WC) and the fast (BC) corner.

Current constraints
~~~~~~~~~~~~~~~~~~~

The first layout of ``tsh_path`` under the current SDC showed 453.7 ps of setup slack,
but the SDC then set the outputs' minimum delay without ``-add_delay``, which dropped
their maximum delay, so no output was timed for setup and no feedthrough could show.
With that fixed, two units were laid out on the RTL before the scheduler, transmit and
recovery work of this release was merged (``make pnr-unit PNR_UNIT=UNIT``):

================  =======  ===========  ==========  ===========  ==========  =========
Unit              Cells    Setup        Hold        Hold cells   Latency     Report
================  =======  ===========  ==========  ===========  ==========  =========
``tsh_time``      210      255.1 (WC)   19.5 (BC)   0            334-352     fails
``tsh_path``      4,729    -258.8 (WC)  13.0 (BC)   39 (0.8 %)   414-432     fails
================  =======  ===========  ==========  ===========  ==========  =========

Both have every net routed, no violation left by the detailed router and their routed
netlists proved equal to their RTL. ``tsh_path`` fails setup on the feedthroughs of the
census (10 endpoints, worst ``i_err_valid[2]`` to ``o_err_ready[3]``), as the SDC
intends. ``tsh_time`` meets timing, but its tree reaches the registers 98 to 116 ps
before the stated 450 ps, because the router did not pad its tree up to the figure.
Its outputs can then change that much earlier than its neighbours assume for hold.

``make synth`` of the whole design on that RTL and the same SDC gave 343,683 cells,
155.89 KB of on-chip RAM and +7 ps of setup slack by its layout estimate after repair
(-2,303 ps with ideal clocks and fan-out wires before repair). Its latest path runs
from the QP state of the register port into the SACK state of the retransmit manager.
The completion unit's owed-report bits and the transmit builder's page free list are no
longer among the latest paths, and the in-flight tracker's urgent piece into the
scheduler is, with 14.5 ps to spare.

Constraints counted from one register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below were laid out each on its own under the constraints before the current
ones, with the port delays counted from the clock at the first register that the timer
listed (``make pnr-unit PNR_UNIT=UNIT``). Every one of them has every net routed, no
violation left by the detailed router and no negative slack, and its routed netlist
was proved equal to its RTL.

================  =======  ==========  =========  ==========  =========
Unit              Cells    Setup, WC   Hold, WC   Setup, BC   Hold, BC
================  =======  ==========  =========  ==========  =========
``tsh_time``      484      69.1        84.9       1,090.3     13.1
``tsh_path``      10,467   239.2       56.6       525.1       10.9
``tsh_mem_mux``   27,213   202.5       63.4       506.0       6.6
``tsh_wqe``       9,240    355.0       61.2       579.4       9.7
``tsh_ack``       18,449   351.8       58.8       580.9       8.9
``tsh_inflight``  12,126   249.9       54.2       528.5       9.5
``tsh_sched``     61,722   52.8        29.5       434.3       7.8
``tsh_cmpl``      47,546   200.2       60.7       499.9       8.2
``tsh_retx``      35,100   41.4        57.9       438.0       6.3
``tsh_ctx``       50,112   137.9       38.0       472.1       6.1
``tsh_place``     44,821   457.9       60.8       623.9       9.3
``tsh_resp``      57,996   42.8        24.2       519.0       8.1
``tsh_regs``      95,128   313.7       44.1       876.4       7.6
``tsh_rx``        85,456   466.0       61.0       961.1       5.7
``tsh_tx_seg``    6,611    286.8       72.2       547.7       9.8
``tsh_tx_ackq``   46,948   54.7        74.9       428.3       8.8
``tsh_tx_out``    50,316   263.4       52.2       538.1       6.8
``tsh_tx_fill``   48,938   342.7       69.7       574.6       5.5
``tsh_tx``        -        -           -          -           -
================  =======  ==========  =========  ==========  =========

``tsh_time`` was laid out first, as a check of the new constraints. ``tsh_tx_seg``
first missed hold at the fast corner by 15.0 ps at 45 % utilization, on 218 register
paths for which hold repair found no room left in the rows. It passes at 25 %, which
gives the figures above. The tightest setup paths are now in the retransmit manager
(41.4 ps) and the responder (42.8 ps).

``tsh_tx`` did not finish under these constraints either. With the port delays counted
from its own clock, the inputs no longer miss hold, but every one of its 7,337 output
bits must now hold for 104 ps after its own clock, which runs 162 to 361 ps late
(the clock tree synthesis report). Hold repair added some 52,700 buffers after the
tree and met hold, with the placement estimate at +2.1 ps of hold and +0.02 ps of
setup slack. Global routing then stopped on congestion, 9,208 tracks short on 6,950
edges of its grid, worst at the left edge of the die between 178 and 224 um, where
1,321 nets must cross 790 tracks. It was laid out under two changed constraints, a
virtual clock that took the latency of the unit's own tree and the register
reference, and no more.

``tsh_ack``, ``tsh_place`` and ``tsh_rx`` were laid out last, after the units whose RTL
had changed, so every unit but ``tsh_tx`` has figures under these constraints. Under
them the 18 units grow from 334,701 cells after synthesis to 708,673 after layout.

Constraints counted from the ideal edge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An earlier SDC counted every port delay from the ideal clock edge. These are the
figures of ``make pnr`` under it at 480 MHz, on the RTL as it stood before the
scheduler's timing wheel, the four-stage retransmit decision and the changes merged
with them. Every unit but ``tsh_tx`` had every net routed and no violation left by the
detailed router, and its routed netlist was proved equal to its RTL.

================  =======  ==========  =========  ==========  =========
Unit              Cells    Setup, WC   Hold, WC   Setup, BC   Hold, BC
================  =======  ==========  =========  ==========  =========
``tsh_time``      473      103.1       84.4       1,097.8     11.6
``tsh_path``      8,525    373.0       20.8       585.2       5.4
``tsh_mem_mux``   11,170   380.4       14.9       593.7       9.5
``tsh_wqe``       8,078    574.8       36.2       686.7       3.0
``tsh_ack``       14,812   477.6       27.7       632.1       4.6
``tsh_inflight``  10,842   421.6       29.9       617.3       4.0
``tsh_sched``     26,567   176.6       22.4       530.9       2.4
``tsh_cmpl``      32,510   269.7       34.6       571.2       7.4
``tsh_retx``      38,348   99.5        27.6       468.8       1.8
``tsh_ctx``       51,461   165.6       26.6       488.7       3.6
``tsh_place``     43,934   614.1       49.9       703.8       2.5
``tsh_resp``      58,523   51.2        31.5       637.1       9.6
``tsh_regs``      70,598   298.1       31.1       949.1       7.4
``tsh_rx``        77,262   429.3       46.2       913.8       5.2
``tsh_tx_seg``    5,619    388.5       17.8       596.0       7.3
``tsh_tx_ackq``   49,037   194.0       41.3       486.2       3.2
``tsh_tx_out``    55,713   436.9       42.2       618.6       6.5
``tsh_tx_fill``   43,840   422.9       23.0       614.7       5.1
``tsh_tx``        -        -           -          -           -
================  =======  ==========  =========  ==========  =========

There ``tsh_tx`` did not finish. Its clock tree was 433 ps deep at the slow corner, but
the minimum input delay of 104 ps counted from the ideal edge, so about 13,000 input
bits missed hold by up to 344 ps (``i_xoff[7]`` to ``xoff_r[7]``), and hold repair
stopped at its buffer limit after adding some 45,000 buffers. This led to the
constraints counted from one register.

Under the constraints counted from the ideal edge the units below were also laid out
alone on a later RTL (``make pnr-unit PNR_UNIT=UNIT``), with the same checks, and
passed them all.

================  =======  ==========  =========  ==========  =========
Unit              Cells    Setup, WC   Hold, WC   Setup, BC   Hold, BC
================  =======  ==========  =========  ==========  =========
``tsh_retx``      38,546   175.4       65.9       491.9       7.5
``tsh_sched``     62,508   181.6       43.1       501.6       9.7
``tsh_inflight``  11,782   413.5       49.8       604.7       3.2
``tsh_cmpl``      42,526   264.4       35.3       571.5       5.7
================  =======  ==========  =========  ==========  =========

Hold is tightest at the fast corner, where the repair stops a few picoseconds above
zero by design. The units whose RTL holds an x somewhere were proved with that x free
to take any value. In the runs counted from the ideal edge these were ``tsh_ack``,
``tsh_cmpl``, ``tsh_ctx``, ``tsh_mem_mux``, ``tsh_path``, ``tsh_place``, ``tsh_regs``,
``tsh_resp``, ``tsh_retx``, ``tsh_sched``, ``tsh_tx_ackq`` and ``tsh_tx_out``. In the
runs counted from one register ``tsh_inflight`` joined them.

Under the constraints counted from one register a unit took 2 to 7 minutes of layout
on one to four cores of a shared machine, and about a minute each for its synthesis and
its equivalence check. Under the constraints
counted from the ideal edge, ``make pnr`` over 18 units took 91 minutes, 11 of them for
the synthesis of the whole design. ``tsh_path`` took 3 minutes under the current SDC.

Netlist simulation
------------------

``make gls`` synthesizes the whole design and runs two tests on the netlist with the
PDK's cell models and RAM models of ``rtl/macros``, without delays. The first is
``e2e_one_qp`` of the two-engine testbench with both engines replaced by the netlist.
The second, ``dv/gls/tb_reset_x.sv``, starts the netlist with every register unknown,
holds reset for 16 cycles with every input idle, and then checks for 2,200 cycles,
past the 2,048-cycle sweep of the in-flight table, that every valid and ready at the
ports is known and that no valid is asserted. A ``tlast`` or ``wlast`` is checked only
while its valid is high.

On the current RTL both tests pass (``make gls``), as they did on the RTL of the
layout results. In ``e2e_one_qp`` the reference model made 878 checks with no error,
and the 300 frames captured in each direction have clean framing. The two tests ran
side by side in six to seven minutes, after five to eleven minutes of synthesis.
