Coverage
========

Code coverage is measured with Verilator, because the simulator we run the tests in counts no line or branch coverage. ``make coverage`` builds every testbench of ``dv/tests.list`` once in Verilator with line, branch and user (cover property) coverage, runs each test at its listed seeds, merges the results and sums them over the RTL. It fails if any build or listed test fails, or if the total falls under 90% of lines or 90% of branches.

What is counted
---------------

Only files under ``rtl/`` are counted. The models under ``rtl/macros/`` are left out because they stand in for the PDK's RAM macros in simulation and are never synthesized. Testbench, reference model and checker code is not counted either.

Verilator records a coverage point for every statement block and for every arm of an ``if``, ``case`` and ``?:``. We merge points by source position, so a line counts as hit when any instance of its module, at any parameter setting, executes it in any passing test. The two figures are:

- lines: source lines spanned by at least one point, hit when one of those points has a nonzero count;
- branches: arms of ``if``, ``case`` and ``?:``, each counted once per source position.

A line that holds a whole ``if`` and its statement counts as hit when its condition is evaluated, so the branch figure is the stricter one. Code in a generate branch that no testbench elaborates has no points at all and does not show in either figure.

A design file with procedural code that no passing run elaborates fails the run, so a unit cannot drop out of the total unnoticed. Files of pure wiring such as ``tsh_rdma.sv`` carry no points and are not checked.

Only passing runs are merged. A test listed as a known failure is still run, but its data is dropped unless it passes.

Running it
----------

.. code-block:: sh

   make coverage
   make coverage BUILD_DIR=/tmp/cov NPROC=4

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
   * - ``annotated/``
     - sources annotated by ``verilator_coverage``
   * - ``merged.dat``
     - merged coverage data, readable by ``verilator_coverage``
   * - ``logs/``
     - build and run logs

A unit is the directory under ``rtl/`` (``top`` for ``tsh_rdma.sv`` and the package). The table gives, per unit and in total, lines hit over lines counted and branches hit over branches counted, each with its percentage.

The tests run under Verilator with ``+verilator+seed+N``, so a seed reproduces in Verilator but draws different numbers from the same seed in the simulator. Each run writes its pcap files under ``$BUILD_DIR/coverage/pcap/``.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one entry a line, each with its reason. An entry that removes nothing fails the run, so stale entries do not pile up. The kinds are:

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

An exclusion is meant for logic that cannot be reached or is never built into silicon, such as assertion-only code and unreachable defaults. Reachable logic that no test reaches needs a test, not an entry. The current entries are:

- The ``ifndef SYNTHESIS`` regions. They hold the shadow counters behind the concurrent assertions and are not synthesized.
- The top-level testbench and ``tb_tsh_cmpl``, for now, because neither builds in Verilator. The unit testbench writes its expected error completions as ``'{qp: QP_B, status: ST_REMOTE_OP_ERR}``, which leaves out two members of ``err_req_t``. Adding ``default: '0`` to the pattern fixes it.
- In the top-level testbench, Verilator 5.052 generates C++ that does not compile for ``foreach (qps[engine, qp])`` over the reference model's array of associative arrays (``tsh_ref_qp qps[2][int]``). Writing the loop as ``foreach (qps[engine]) foreach (qps[engine][qp])`` builds and runs. The entry goes when the reference model and the scoreboard use the nested form.

Cover points
------------

The test plan's cover points are cover properties in ``dv/coverage/cover_tsh_rdma.sv``, bound into every ``tsh_rdma`` instance. Most of them watch the event pulses that feed the statistics counters, so a cover point and its counter agree. The script adds a bind file to a build only when the testbench contains the module it binds to, so today only the top-level testbench carries them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Property
   * - receive buffer full
     - ``c_rx_drop_full``
   * - MAC error, bad header, bad CRC
     - ``c_rx_drop_mac_err``, ``c_rx_drop_header``, ``c_rx_drop_crc``
   * - QP out of range, QP not ready
     - ``c_rx_drop_qp_range``, ``c_rx_drop_qp_state``
   * - bitmap pool empty
     - ``c_rx_drop_no_bitmap``
   * - control frame dropped
     - ``c_rx_ctrl_drop``
   * - duplicate arrival
     - ``c_rx_duplicate``
   * - ECN-marked arrival
     - ``c_rx_ecn``, ``c_rx_ecn_marked_last``
   * - NAK sent, RNR NAK sent
     - ``c_nak_sent``, ``c_rnr_nak_sent``
   * - retransmission, local loss
     - ``c_tx_retx``, ``c_tx_local_loss``
   * - RTO expiry, path migration, QP error
     - ``c_rto_expiry``, ``c_migration``, ``c_qp_error``
   * - doorbell ignored or refused
     - ``c_db_ignored``, ``c_db_refused``
   * - interrupt write
     - ``c_msi_sent``
   * - XOFF during a frame
     - ``c_xoff_in_frame``
   * - transmit stall in a frame, receive backpressure
     - ``c_tx_stall_in_frame``, ``c_rx_backpressure``

Whether each point is reached is read from ``cover_points.txt`` and printed at the end of the run, and a point that no test reaches is listed there by name. A cover point that is not reached does not fail the run on its own.

The following cases of the test plan have no cover property yet and rest on the named test only: PSN wrap during a loss burst (``ref_psn_wrap_loss``), each NAK syndrome separately, each error status of an error completion, and a timer firing while its context is evicted from the cache under a lock wait.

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

The pacing windows are long enough that one packet more or less changes a rate by at most 1%. The performance tests also sample the payload reads outstanding at the memory port in their window, so a shortfall can be placed.
