Coverage
========

Code coverage is measured with Verilator, because the simulator we run the tests in
counts no line or branch coverage. ``make coverage`` builds each testbench of the coverage
set once in Verilator with line, branch and user (cover property) coverage, runs every
test of the set at its seeds, merges the results and sums them over the RTL. It is part
of the CI test command.

The run fails when any of these holds:

* a testbench does not build, or a test of the set that is listed to pass fails;
* lines or branches of ``rtl/`` fall under 90% in total;
* a cover point of the test plan is not reached, or is missing from the merged data;
* an exclusion removes nothing;
* a design file with procedural code has no data, so a unit cannot drop out of the
  total unnoticed.

The coverage set
----------------

The set is ``dv/coverage/tests.txt``, one test name of ``dv/tests.list`` a line, with
the seeds to run where they differ from the list. Everything else (testbench, file
list, plusargs, expected result) comes from ``dv/tests.list``, so the two cannot drift
apart. A name that is not in the list fails the run.

The set holds every unit test at its listed seeds and every top-level test that is
listed to pass at its first seed, except the long throughput, fairness, rate and
failover runs (``perf_64qp``, ``perf_64qp_1us``, ``ref_loss_perf``, ``ref_one_qp_1mib``,
``ref_failover``, ``ref_failover_64``, ``ref_failover_credit``,
``ref_failover_second_job``, ``ref_scale_1024``, ``sched_aimd``, the three
``sched_drr_fair`` runs, ``sched_flush_parked``, ``sched_perf_mtu1024``,
``sched_perf_mtu2048``, the four ``sched_perf_imm`` runs, ``sched_rate_ceiling`` and
``random_start_mixed``). The testbench
self-test is left out because it contains no RTL, and the formal checker tests
(``fv_cmpl``, ``fv_ack``, ``fv_resp``) because they replay the unit tests of the same
units with the same seeds, so they add checkers but no coverage. Known failures are not
in the set. ``make coverage COVERAGE_TESTS=`` runs the whole of ``dv/tests.list`` at its
listed seeds.

When a known failure is run (with the whole list, for example), its data is dropped
unless it passes, so only passing runs are merged.

What is counted
---------------

Only files under ``rtl/`` are counted. The models under ``rtl/macros/`` are left out,
because they stand in for the PDK's RAM macros in simulation and are never synthesized.
Testbench, reference model and checker code is not counted either.

Verilator records a coverage point for every statement block and for every arm of an
``if``, ``case`` and ``?:``. We merge points by source position, so a line counts as hit
when any instance of its module, at any parameter setting, executes it in any passing
test. The two figures are:

* lines: source lines spanned by at least one point, hit when one of those points has a
  nonzero count;
* branches: arms of ``if``, ``case`` and ``?:``, each counted once per source position.

A line that holds a whole ``if`` and its statement counts as hit when its condition is
evaluated, so the branch figure is the stricter one. Code in a generate branch that no
testbench elaborates has no points at all and does not show in either figure. Files of
pure wiring such as ``tsh_rdma.sv`` carry no points.

Running it
----------

.. code-block:: sh

   make coverage
   make coverage BUILD_DIR=build/cov NPROC=4
   make coverage COVERAGE_TESTS=

The script is ``dv/coverage/run_coverage.sh``. It writes into ``$BUILD_DIR/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - per-unit table and the exclusions with what each removed
   * - ``uncovered.txt``
     - every line and branch of ``rtl/`` that no test reaches, with its source text
   * - ``cover_points.txt``
     - hit count of every cover point
   * - ``tests.list``
     - the lines of ``dv/tests.list`` that were run
   * - ``annotated/``
     - sources annotated by ``verilator_coverage``
   * - ``merged.dat``
     - merged coverage data, readable by ``verilator_coverage``
   * - ``logs/``
     - build and run logs, and ``seconds.txt`` with the run time of each test

A unit is the directory under ``rtl/`` (``top`` for ``tsh_rdma.sv`` and the package).

The tests run under Verilator with ``+verilator+seed+N``, so a seed reproduces in
Verilator but draws different numbers from the same seed in the simulator. Each run
writes its pcap files under ``$BUILD_DIR/coverage/pcap/``.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one entry a line, each with its reason. The kinds
are:

.. list-table::
   :header-rows: 1

   * - Kind
     - Example
     - Removes
   * - ``line``, ``lines``
     - ``lines rtl/rx/tsh_rx.sv:410-412``
     - those source lines
   * - ``match``
     - ``match rtl/*/*.sv /default:\s*state_nxt\s*=\s*'x/``
     - every line that matches
   * - ``region``
     - ``region rtl/*.sv /^`ifndef SYNTHESIS/ /^`endif/``
     - each run of lines from START to END
   * - ``testbench``
     - ``testbench tb_top``
     - a testbench from the measurement, with all its tests

An exclusion is meant for logic that cannot be reached or is never built into silicon,
such as assertion-only code and unreachable defaults. Reachable logic that no test
reaches needs a test, not an entry. Because other work moves the RTL, entries name
their code by a pattern (``match`` or ``region``) rather than by line numbers wherever
they can, and an entry that stops matching fails the run instead of going stale.

The current entries are:

* the ``ifndef SYNTHESIS`` regions, which hold the shadow counters behind the concurrent
  assertions and are not synthesized;
* the constant functions of ``tsh_crc32`` and of the RAM wrappers, which compute the
  CRC matrices and the macro tiling at elaboration. Verilator gives them coverage
  points, but they never run in simulation and build no logic.

Cover points
------------

The test plan's cover points are cover properties in ``dv/coverage/cover_tsh_rdma.sv``,
bound into every ``tsh_rdma`` instance of the top-level testbench. Most of them watch the
event pulses that feed the statistics counters, so a cover point and its counter agree.
The script adds a bind file to a build only when the testbench contains the module it
binds to.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Property
     - Reached by
   * - receive buffer full
     - ``c_rx_drop_full``
     - ``rx_buffer_full``, ``quiesce``
   * - MAC error, bad header, bad CRC
     - ``c_rx_drop_mac_err``, ``c_rx_drop_header``, ``c_rx_drop_crc``
     - ``ref_lost_ack_retx``, ``reset_mid_traffic``, ``crc_error``
   * - QP out of range, QP not ready
     - ``c_rx_drop_qp_range``, ``c_rx_drop_qp_state``
     - ``cover_rx_events``, ``slverr_write`` and four more
   * - bitmap pool empty or held immediates full
     - ``c_rx_drop_no_bitmap``
     - ``cover_rx_events``
   * - control frame dropped
     - ``c_rx_ctrl_drop``
     - ``cover_rx_events``, ``case_evict_expiry``
   * - duplicate arrival
     - ``c_rx_duplicate``
     - ``ref_duplicates`` and five more
   * - ECN-marked arrival
     - ``c_rx_ecn``, ``c_rx_ecn_marked_last``
     - ``cover_rx_events``
   * - NAK sent, RNR NAK sent
     - ``c_nak_sent``, ``c_rnr_nak_sent``
     - ``ref_bad_key`` and eight more, ``cover_rx_events``
   * - retransmission, local loss
     - ``c_tx_retx``, ``c_tx_local_loss``
     - ``case_lost_tail`` and ten more, ``xoff``
   * - RTO expiry, path migration, QP error
     - ``c_rto_expiry``, ``c_migration``, ``c_qp_error``
     - ``ref_last_path_exhausted`` and others
   * - RTO expiry while its QP's context line is being evicted or waits in the eviction
       buffer
     - ``c_expiry_meets_eviction``
     - ``case_evict_sweep``
   * - ACK whose context access finds its QP in the eviction buffer
     - ``c_ack_meets_eviction_buffer``
     - ``cover_ack_eviction``
   * - RTO expiry that finds the 8-entry range queue full and waits for room
     - ``c_expiry_range_full``
     - ``ref_resend_bucket``
   * - doorbell ignored or refused
     - ``c_db_ignored``, ``c_db_refused``
     - ``cover_rx_events``, ``cq_full`` and three more
   * - interrupt write
     - ``c_msi_sent``
     - most top-level tests
   * - XOFF during a frame
     - ``c_xoff_in_frame``
     - ``xoff``
   * - transmit stall in a frame
     - ``c_tx_stall_in_frame``
     - ``backpressure``

The two eviction points watch the retransmit manager's port of the context store. An
operation of the manager is one locked read and one write-back, and an operation is
marked when its read request is pending (offered, or waiting in the cache's hold)
while the cache is filling a miss whose victim line belongs to the same QP, or while
that QP's context waits in the eviction buffer. Such a request misses and is filled from the buffer, or from the SRAM after the victim
is written back. The expiry point counts the marked operations that end in an RTO
expiry, and the ACK point the ACK operations whose request finds the QP in the buffer.
The evictions of interest come from other QPs' misses, so the test keeps more QPs busy
than the cache has lines.

An expiry meets its own eviction only when its QP's line reaches the end of the cache
within a few cycles of the visit. Loss traffic over many QPs gets there only by chance,
and the retransmit manager's faster visits were enough to lose the point in
``case_evict_expiry`` and ``case_evict_sets``. ``case_evict_sweep`` therefore sets the
meeting up and moves it over a wide range of timings. In each of its 32 steps, two
groups of 12 QPs, sent 0.75 us apart, lose the first copy of a one-packet write (RTO
10 us). The visits of each group then come together about 3 to 4.5 us before its
deadline, while the cache is otherwise quiet and the groups' lines are the newest in it.
A burst of short writes over 64 other QPs then pushes lines out. The burst starts at an
offset from the last send's deadline less RTO_LEAD which moves from -4.0 us to +0.65 us
in steps of 0.15 us, so the burst reaches a group's lines as they are visited in several
steps. If the visits or the evictions shift by up to about a microsecond, the meeting
moves to other steps instead of being lost. Both engines run the sweep at once, each with
QPs of its own. The test checks that every lost packet is resent by its deadline (the
send plus RTO), and the reference model checks memory and completions as in the ``ref_``
tests.

Receive backpressure was a cover point and was removed. ``o_rx_tready`` is low only in
reset and rises at the first clock edge after it, which is the earliest edge at which
an AXI4-Stream master may raise ``tvalid``. The specification states that receive never
back-pressures the MAC, so the point could only be reached by a MAC that breaks the
protocol. The top-level MAC model instead flags ``tready`` low in any cycle after the
first one out of reset.

The following cases of the test plan have no cover property and rest on the named test
only: PSN wrap during a loss burst (``ref_psn_wrap_loss``), each NAK syndrome
separately, and each error status of an error completion.

Results
-------

The figures below are from one run of ``make coverage`` on a clean checkout of the RTL
as it ships, on an 8-core machine with other checks beside it.
Every test of the coverage set passed, and all 26 cover points of the test plan were
reached. The ACK point, ``c_ack_meets_eviction_buffer``, is reached by
``cover_ack_eviction`` alone, which holds the ACKs of 16 QPs back at the fabric and
releases them in rounds over a miss stream, so some land while the eviction buffer
holds their QP's line. The three exclusions of code removed 97 lines and 50 branches.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - ack
     - 313 of 324 (96.6%)
     - 104 of 106 (98.1%)
   * - cmpl
     - 314 of 315 (99.7%)
     - 107 of 108 (99.1%)
   * - common
     - 158 of 159 (99.4%)
     - 59 of 60 (98.3%)
   * - ctx
     - 330 of 332 (99.4%)
     - 136 of 138 (98.6%)
   * - inflight
     - 436 of 439 (99.3%)
     - 189 of 192 (98.4%)
   * - mem
     - 116 of 116 (100.0%)
     - 48 of 48 (100.0%)
   * - path
     - 222 of 223 (99.6%)
     - 81 of 82 (98.8%)
   * - place
     - 159 of 161 (98.8%)
     - 71 of 72 (98.6%)
   * - regs
     - 776 of 777 (99.9%)
     - 237 of 242 (97.9%)
   * - resp
     - 464 of 467 (99.4%)
     - 151 of 156 (96.8%)
   * - retx
     - 1,024 of 1,033 (99.1%)
     - 316 of 322 (98.1%)
   * - rx
     - 414 of 414 (100.0%)
     - 133 of 134 (99.3%)
   * - sched
     - 1,187 of 1,315 (90.3%)
     - 368 of 372 (98.9%)
   * - tx
     - 860 of 864 (99.5%)
     - 290 of 292 (99.3%)
   * - wqe
     - 132 of 132 (100.0%)
     - 46 of 46 (100.0%)
   * - total
     - 6,905 of 7,071 (97.7%)
     - 2,336 of 2,370 (98.6%)

The low line figure of ``sched`` comes mostly from ``tsh_sched_recip``, a case table of
constants of which the tests use a few entries.

Scheduler and rate control tests
--------------------------------

The tests in ``dv/tests/tsh_tests_sched.sv`` measure the scheduler from the wire. A meter in the testbench (``tb_wire_meter``) records every frame that leaves engine A at its MAC with its QP, payload length and start time, and every ACK that engine A receives with its ECN echo flag. A QP's rate over a window is the payload of its frames that start in the window divided by the window's length. Expected shares and rates come from the specification's rules worked out in the test, never from the design, and the reference model and scoreboard check the data and completions of every run as in the ``ref_`` tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Window
     - Expected
   * - ``sched_drr_fair``
     - Six unpaced QPs, two each of MTU 1,024, 2,048 and 4,096, half of them IPv6, and DRR_QUANTUM 6,000 (1,000 in ``sched_drr_fair_q4096``, stored as 4,096). Every WR ends in a short packet and is at least one quantum long, because a job stops at the end of a WR.
     - From 10 us after the last QP starts to the first QP's last packet, at least 50 us
     - Equal payload bytes per QP within 5% of the mean
   * - ``sched_drr_fair_loss``
     - The same, with 5% of the first copies of the MTU 2,048 QP's packets dropped, so it resends all along
     - The same
     - The same, resends counted, and at least one resend in the window
   * - ``sched_pace_200g``, ``sched_pace_100g``
     - Four QPs with rate fields 0x8000, 0x4000, 0x199A and 0x051F (1/2, 1/4, 1/10 and 1/50) under each pacing base, each backlogged to the end. AIMD_INC_STEP is 0 here and in the other pacing tests, because the rate control rules otherwise raise every rate towards 0xFFFF.
     - Per QP, from 20 us after its first packet to its last, holding at least 100 of its packets
     - rate / 65,536 of the base, less the 0.14% that the token arithmetic loses, within 3%, and the rate field unchanged after the run
   * - ``sched_pace_256``
     - 256 QPs of MTU 1,024 at rate 0x00C0 (150 Gb/s together) beside four unpaced QPs of MTU 4,096, with DRR_QUANTUM 4,096 so that a round of the ready list stays within the time the paced QPs' bucket cap covers
     - From 20 us after the last paced QP starts to the first paced QP's last packet
     - Each paced QP and their sum within 3% of the rate, each over at least 100 packets, and the unpaced QPs' payload at least 97% of what the line time left by the paced frames carries at MTU 4,096
   * - ``sched_aimd``
     - One QP (not paced at first) has its data ECN-marked for 100 us on its source port, with shift 1, increase step 0x1000, decrease and increase intervals of 160 and 960 ticks and RATE_MIN 0x3000. A second QP, also not paced, uses another port and is offered 40 Gb/s in 16 KB writes.
     - Each stretch of constant expected rate less 3 us at either end, checked when it holds at least 100 packets
     - The expected rate worked out from the ACKs engine A receives by the rate control rules, within 3%. The rate field read through CTX_READ every 4 us equals it away from a change. The rate field samples also show at most one cut and one step between two samples. The unmarked QP gets no echo, its rate field stays 0xFFFF, and it sends its 40 Gb/s within 3%.
   * - ``sched_xoff_paced``
     - Sixteen QPs of priority 3 paced at 0x0400 beside an unpaced QP of priority 5, with priority 3 paused at random
     - The whole run
     - No priority 3 frame starts more than 4 cycles after its pause is sampled, at least 20 pauses fall while paced QPs have data, and priority 5 keeps sending during pauses
   * - ``sched_perf_mtu1024``, ``sched_perf_mtu2048``
     - 64 QPs, four 16 KB writes each, 1 us memory latency, no loss
     - From 10% to 90% of the payload leaving engine A
     - At least 95% of the payload the line carries at that MTU, 200 x MTU / (MTU + 106) Gb/s for IPv4 frames with preamble, FCS and gap
   * - ``sched_drr_mixed``
     - Four unpaced QPs with WRs of 1 to 8 KB beside two with 1 MiB WRs, all of MTU 4,096, with DRR_QUANTUM 6,000 and 1 us memory latency. The small quantum gives the window more than 100 rounds of the ready list, since a window can be off by one quantum per QP.
     - As in ``sched_drr_fair``
     - Equal payload bytes per QP within 5% of the mean
   * - ``sched_rate_ceiling``
     - One QP written at 0x4000 (a quarter of the 200 Gb/s base) with every AIMD register at its reset value, its data ECN-marked for 15 us after 1 ms
     - 1 ms from 20 us after its first packet, then 100 us from 3 us after the rate field is back at QP_RATE
     - 0x4000 / 65,536 of the base less 0.14%, within 3%, in both windows. The rate field read every 4 us equals QP_RATE through the first window, falls below it while marked, never exceeds it, and changes between two reads only by a cut, a step capped at QP_RATE, or both. The climb back takes at most one increase interval plus 3 us per step, and two sample periods more.
   * - ``sched_doorbell_pause``
     - 192 unpaced QPs of priority 0 with a WR each, paused after 10 us. In the pause 64 of them get a second WR, each doorbell followed by another register access, a spare QP is opened and given a WR, another one with data is moved to ERROR, and firmware keeps reading and writing until the pause ends 60 us after it began.
     - Every register access of engine A from the first doorbell to the end of the pause
     - Each access answered within 256 cycles of its address handshake, no priority 0 frame later than 4 cycles into the pause, and every QP sends the rest of its data after the pause
   * - ``sched_flush_parked``
     - One QP of MTU 4,096 and RTO 10 us paced at 0x0040, parked after its first packets for more than the wheel's 127.5 us span. 50 us later, with those packets acknowledged, firmware moves it to ERROR, then to RESET, opens it again at both ends and posts a 64 KB WR.
     - From the move to ERROR
     - The list field reads 3 (wheel) before the move. Flush completions within 10 us, and ERROR to RESET taken within one RTO and 1 us of the later of the flush completions and 1 us after the move, since the retransmit timer lets go at the QP's next visit. No packet after the move, and the first packet of the new WR within 20 us of its doorbell.

The pacing windows are long enough that one packet more or less changes a rate by at most 1%. The performance tests also sample the payload reads outstanding at the memory port in their window, so a shortfall can be placed.
