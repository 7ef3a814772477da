// Top-level tests of loss recovery at its edges, chosen with +TEST=edge_<name>
`timescale 1ps / 1ps
package tsh_tests_edges_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;
  import tsh_tests_recovery_pkg::*;

  localparam int CNT_RESEND_COVERED = 24;
  localparam int CNT_RESEND_READ_COVERED = 25;
  localparam bit [19:0] REG_CTX_READ4 = 20'h01090;

  // Fabric faults aimed at chosen QPs: random loss of one priority's data, the next data
  // packet of an armed QP, every frame of a cut QP, and the ACKs of a held QP, of which the
  // furthest is kept for the test to put back later
  class tsh_edge_filter extends tb_frame_filter;
    int loss_prio = -1;
    int loss_ppm;
    tb_rng rng;
    bit drop_next[int];
    bit cut[int];
    bit hold[int];
    tb_frame held[int];
    int held_count;
    int copies[longint];

    int lost_qp[$];
    bit [23:0] lost_psn[$];
    int lost_copy[$];
    realtime lost_time[$];

    function new(bit [63:0] seed);
      rng = new(seed);
    endfunction

    function void record(tb_frame item, int copy);
      lost_qp.push_back(item.dest_qp());
      lost_psn.push_back(item.psn());
      lost_copy.push_back(copy);
      lost_time.push_back(item.t_start);
    endfunction

    virtual function bit drop(int direction, tb_frame item);
      int qp;
      int copy = 0;
      if (!item.has_transport()) begin
        return 0;
      end
      qp = item.dest_qp();
      if (direction == 0 && item.is_data()) begin
        longint index = (longint'(qp) << 24) | longint'(item.psn());
        copy = copies.exists(index) ? copies[index] + 1 : 1;
        copies[index] = copy;
      end
      if (cut.exists(qp)) begin
        if (direction == 0 && item.is_data()) begin
          record(item, copy);
        end
        return 1;
      end
      if (direction == 1 && item.is_ack_or_nak() && hold.exists(qp)) begin
        held_count++;
        if (!held.exists(qp) || !tsh_failover_timing::psn_ahead(held[qp].ack_psn(), item.ack_psn())) begin
          held[qp] = item.copy();
        end
        return 1;
      end
      if (direction != 0 || !item.is_data()) begin
        return 0;
      end
      if (drop_next.exists(qp)) begin
        drop_next.delete(qp);
        record(item, copy);
        return 1;
      end
      if (item.priority_code() == loss_prio && rng.chance_ppm(loss_ppm)) begin
        record(item, copy);
        return 1;
      end
      return 0;
    endfunction

    // Puts the furthest held ACK of a QP back on the fabric and lets later ones through
    function bit put_back(int qp, realtime delay_ps);
      tb_frame item;
      hold.delete(qp);
      if (!held.exists(qp)) begin
        return 0;
      end
      item = held[qp];
      held.delete(qp);
      item.dir = TB_DIR_RX;
      item.engine = 0;
      tb_env::fabric.insert(1, item, $realtime + delay_ps);
      return 1;
    endfunction

    function int lost_index(int qp, int copy);
      foreach (lost_qp[i]) begin
        if (lost_qp[i] == qp && lost_copy[i] == copy) begin
          return i;
        end
      end
      return -1;
    endfunction
  endclass

  // Follows one QP's payload through engine A's memory port. The second payload read of
  // its buffer is the resend's, and the held ACK is put back as it is issued. Once the
  // send completion is written the buffer is unmapped, so reads answered later fail.
  class tsh_edge_resend_watch extends tb_observer;
    int qp = -1;
    bit [47:0] low;
    bit [47:0] high;
    tsh_edge_filter filter;
    int payload_reads;
    tb_mem_read resend_read;
    realtime resend_read_time = -1;
    bit released;
    realtime unmap_time = -1;

    virtual function void mem_read(int engine, tb_mem_read read);
      bit [47:0] last = read.addr + 48'(read.beats * BEAT_BYTES) - 1;
      if (engine != 0 || read.id != 1 || qp < 0 || read.addr > high || last < low) begin
        return;
      end
      payload_reads++;
      if (payload_reads == 2) begin
        resend_read = read;
        resend_read_time = read.ar_time;
        released = filter.put_back(qp, 200_000.0);
      end
    endfunction

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      if (engine != 0 || int'(cqe.qp) != qp || unmap_time >= 0 || cqe.opcode > CQE_WRITE_IMM_SENT) begin
        return;
      end
      unmap_time = $realtime;
      tb_env::mem[0].late_error_add(low, high, unmap_time);
    endfunction
  endclass

  class tsh_edge_tests;
    localparam real RTO_US = 40.0;
    localparam real XON_RESEND_US = 10.0;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "edge_pause_isolation",
        "edge_queue_full_retry",
        "edge_gbn_twice_lost",
        "edge_covered_resend_error",
        "edge_flush_under_xoff",
        "edge_plain_write_credit",
        "edge_migrating_lead",
        "edge_recv_post_limit",
        "edge_fw_error_busy_path": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      tsh_case_tests::log = new();
      tb_hooks::add_observer(tsh_case_tests::log);
      case (name)
        "edge_pause_isolation": test_pause_isolation();
        "edge_queue_full_retry": test_queue_full_retry();
        "edge_gbn_twice_lost": test_gbn_twice_lost();
        "edge_covered_resend_error": test_covered_resend_error();
        "edge_flush_under_xoff": test_flush_under_xoff();
        "edge_plain_write_credit": test_plain_write_credit();
        "edge_migrating_lead": test_migrating_lead();
        "edge_recv_post_limit": test_recv_post_limit();
        "edge_fw_error_busy_path": test_fw_error_busy_path();
        default: begin
        end
      endcase
      tsh_ref_tests::sb.final_check();
    endtask

    // ----------------------------------------------------------------------------------------
    // Helpers

    static function tsh_ref_model model();
      return tsh_ref_tests::model;
    endfunction

    static task expect_counter(int engine, int index, int expected, string what);
      tsh_recovery_tests::expect_counter(engine, index, expected, what);
    endtask

    // Both ends of one QP from RESET to RTS
    static task connect_qp(int qp, int prio, int num_paths, int rto_us, int retry_limit,
                           bit gbn = 0, bit [15:0] rate = 16'hFFFF);
      for (int engine = 0; engine < 2; engine++) begin
        tb_qp_cfg cfg = new();
        int result;
        cfg.mtu_code = MTU_4096;
        cfg.gbn = gbn;
        cfg.num_paths = num_paths;
        cfg.prio = prio;
        cfg.sq_log2 = 8;
        cfg.rto_us = rto_us;
        cfg.retry_limit = retry_limit;
        cfg.rate = rate;
        cfg.send_cq = tsh_ref_tests::SEND_CQ;
        cfg.recv_cq = tsh_ref_tests::RECV_CQ;
        cfg.dest_qp = qp;
        cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
        for (int path = 0; path < 4; path++) begin
          cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
          cfg.route[path] = path % 2;
        end
        cfg.sq_psn = tsh_ref_tests::default_psn(engine, qp);
        cfg.rq_psn = tsh_ref_tests::default_psn(1 - engine, qp);
        tsh_ref_tests::fw[engine].qp_modify(qp, QPS_RTS, cfg, result);
        tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: RESET to RTS gave %0d",
                                                  tb_env::engine_name(engine), qp, result));
        tsh_ref_tests::cfgs[engine][qp] = cfg;
      end
    endtask

    // Engine A's data frames of one PSN, in the order sent
    static function void copies_of(int qp, bit [23:0] psn, ref tb_frame found[$]);
      found.delete();
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == qp && item.psn() == psn) begin
          found.push_back(item);
        end
      end
    endfunction

    static function bit sent_after(int qp, realtime after);
      for (int i = tb_env::frames[0][TB_DIR_TX].size() - 1; i >= 0; i--) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.t_start <= after) begin
          return 0;
        end
        if (item.is_data() && item.dest_qp() == qp) begin
          return 1;
        end
      end
      return 0;
    endfunction

    static function int probes(int qp, realtime from_time, realtime to_time = -1);
      int count = 0;
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.has_transport() && item.opcode() == OP_PROBE && item.dest_qp() == qp &&
            item.t_start >= from_time && (to_time < 0 || item.t_start < to_time)) begin
          count++;
        end
      end
      return count;
    endfunction

    static function longint payload(int qp, realtime from_time, realtime to_time);
      longint total = 0;
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == qp && item.t_start >= from_time &&
            item.t_start < to_time) begin
          total += item.payload_len();
        end
      end
      return total;
    endfunction

    // Active path of a QP of engine A, from its context (CTX_READ4 bits 31:30), or -1
    static task active_path(int qp, output int path);
      bit [31:0] status;
      bit [31:0] word;
      int polls = 0;
      tsh_ref_tests::fw[0].write_ok(REG_QP_CMD, 32'(qp & 10'h3FF));
      do begin
        tsh_ref_tests::fw[0].read_ok(REG_QP_CMD_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      tsh_ref_tests::fw[0].read_ok(REG_CTX_READ4, word);
      path = !status[0] && status[7:4] == MOD_OK ? int'(word[31:30]) : -1;
    endtask

    static function real to_us(realtime value);
      return value / 1.0e6;
    endfunction

    // A receive post on engine B that must be refused. It goes around the observers, because
    // a refused post changes nothing that the model keeps.
    static task refused_post(int qp, int count, string what);
      bit [1:0] resp;
      tsh_ref_tests::fw[1].reg_write(REG_RQ_DOORBELL + 20'(4 * qp), 32'(count), resp);
      tb_env::check(resp == RESP_SLVERR, $sformatf("QP %0d: receive post of %0d (%s) answered %0d, expected SLVERR",
                                                   qp, count, what, resp));
    endtask

    // Data frames of a QP that engine A started after a time
    static function int data_after(int qp, realtime after);
      int count = 0;
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == qp && item.t_start > after) begin
          count++;
        end
      end
      return count;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Tests

    // Four QPs of priority 0 and sixteen of priority 1 stream at one packet a turn. Each
    // priority 0 QP loses one packet, and the ACKs that show the gap are held until just
    // after priority 0 is paused, so their resends fall due under the pause, which lasts
    // three RTOs. Priority 1 loses 1% of its data throughout. Every priority 1 loss must be
    // resent by its deadline and no priority 1 QP may move. After XON the lost packet of
    // every priority 0 QP, and its first packet of any kind, must reach the wire within
    // 10 us. The 10 us hold for up to 8 resends, so the packets that the pause discards
    // before the wire, each of which becomes a resend too, must leave room for the four.
    static task test_pause_isolation();
      localparam int PAUSED_QPS = 4;
      localparam int XON_RESENDS = 8;
      localparam int FIRST_PAUSED = 500;
      localparam int OTHER_QPS = 16;
      localparam int FIRST_OTHER = 520;
      localparam int PAUSED_PRIO = 0;
      localparam int OTHER_PRIO = 1;
      localparam int WR_BYTES = 64 * 1024;
      localparam int PAUSED_WRS = 2;
      localparam int OTHER_WRS = 5;
      localparam real PAUSE_US = 3.0 * RTO_US;
      localparam int MIN_LOST_IN_PAUSE = 2;
      localparam real DEADLINE_TOLERANCE_US = 1.0;
      tsh_edge_filter filter = new(tb_env::seed ^ 64'hED6E_0001);
      realtime t_arm;
      realtime t_xoff;
      realtime t_xon;
      real deadline;
      int released = 0;
      int in_pause = 0;
      int first_losses = 0;
      int unsent = 0;
      int late = 0;
      int moved = 0;
      int slow_paused = 0;
      int local_losses;
      real worst_us = -1.0e9;
      real worst_xon_us = -1.0;
      bit ready;

      tsh_ref_tests::setup_pair();
      tsh_ref_tests::fw[0].write_ok(tsh_tests_cases_pkg::REG_DRR_QUANTUM, 32'd4096);
      for (int i = 0; i < PAUSED_QPS; i++) begin
        connect_qp(FIRST_PAUSED + i, PAUSED_PRIO, 2, int'(RTO_US), 3);
      end
      for (int i = 0; i < OTHER_QPS; i++) begin
        connect_qp(FIRST_OTHER + i, OTHER_PRIO, 2, int'(RTO_US), 3);
      end
      filter.loss_prio = OTHER_PRIO;
      filter.loss_ppm = 10_000;
      tb_env::fabric.filters.push_back(filter);

      for (int i = 0; i < OTHER_QPS + PAUSED_QPS; i++) begin
        int qp = i < OTHER_QPS ? FIRST_OTHER + i : FIRST_PAUSED + i - OTHER_QPS;
        tb_wqe wqes[$];
        for (int w = 0; w < (i < OTHER_QPS ? OTHER_WRS : PAUSED_WRS); w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        tsh_recovery_tests::post_ok(qp, wqes);
      end
      tsh_ref_tests::wait_us(20.0);

      // Each priority 0 QP loses its next packet; the ACKs that report the gap are held
      for (int i = 0; i < PAUSED_QPS; i++) begin
        filter.hold[FIRST_PAUSED + i] = 1;
        filter.drop_next[FIRST_PAUSED + i] = 1;
      end
      t_arm = $realtime;
      deadline = tsh_ref_tests::sys.now_ns() + 40_000.0;
      do begin
        tsh_ref_tests::sys.wait_cycles(48);
        ready = filter.drop_next.size() == 0;
        for (int i = 0; i < PAUSED_QPS && ready; i++) begin
          int index = filter.lost_index(FIRST_PAUSED + i, 1);
          ready = index >= 0 && sent_after(FIRST_PAUSED + i, filter.lost_time[index]);
        end
      end while (!ready && tsh_ref_tests::sys.now_ns() < deadline);
      tb_env::check(ready, "not every priority 0 QP lost a packet and sent another after it");
      tsh_ref_tests::wait_us(2.5);
      tb_env::mac[0].pause(PAUSED_PRIO);
      t_xoff = $realtime;
      tsh_ref_tests::wait_us(1.0);
      for (int i = 0; i < PAUSED_QPS; i++) begin
        released += filter.put_back(FIRST_PAUSED + i, 100_000.0);
      end
      tsh_ref_tests::wait_us(PAUSE_US - 1.0);
      tsh_recovery_tests::counter(0, CNT_TX_LOCAL_LOSS, local_losses);
      tb_env::mac[0].resume(PAUSED_PRIO);
      t_xon = $realtime;
      tsh_ref_tests::finish(3000.0);

      // Priority 1: every first copy lost is resent by its deadline
      foreach (filter.lost_qp[i]) begin
        int qp = filter.lost_qp[i];
        tsh_recovery_resend resend;
        if (qp < FIRST_OTHER || qp >= FIRST_OTHER + OTHER_QPS || filter.lost_copy[i] != 1) begin
          continue;
        end
        first_losses++;
        if (filter.lost_time[i] >= t_xoff && filter.lost_time[i] < t_xon) begin
          in_pause++;
        end
        resend = new(qp, filter.lost_psn[i], RTO_US);
        resend.measure(tsh_ref_tests::cfgs[0][qp].sq_psn);
        if (resend.resent < 0) begin
          unsent++;
          continue;
        end
        if (resend.late_us() > worst_us) begin
          worst_us = resend.late_us();
        end
        if (resend.late_us() > DEADLINE_TOLERANCE_US) begin
          if (late < 8) begin
            $display("pause_isolation: QP %0d PSN %0d lost at %0.2f us, deadline %0.2f us, resent %0.2f us after it",
                     qp, resend.lost_psn, to_us(filter.lost_time[i]), to_us(resend.deadline()), resend.late_us());
          end
          late++;
        end
      end
      for (int i = 0; i < OTHER_QPS; i++) begin
        int path;
        active_path(FIRST_OTHER + i, path);
        if (tsh_recovery_tests::first_sent(FIRST_OTHER + i, 0, 1) != null || path != 0) begin
          moved++;
        end
      end

      // Priority 0: the held loss of each QP is resent within 10 us of XON, and not before it
      for (int i = 0; i < PAUSED_QPS; i++) begin
        int qp = FIRST_PAUSED + i;
        int index = filter.lost_index(qp, 1);
        tb_frame found[$];
        real after_xon_us = -1.0;
        realtime first_after = tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, -1, t_xon);
        if (index >= 0) begin
          copies_of(qp, filter.lost_psn[index], found);
        end
        if (found.size() >= 2) begin
          after_xon_us = to_us(found[1].t_start - t_xon);
        end
        $display("pause_isolation: priority 0 QP %0d lost PSN %0d, first resend %0.2f us after XON, first packet %0.2f us after XON",
                 qp, index >= 0 ? filter.lost_psn[index] : 0, after_xon_us, to_us(first_after - t_xon));
        if (after_xon_us < 0.0 || after_xon_us > XON_RESEND_US || first_after < 0 ||
            to_us(first_after - t_xon) > XON_RESEND_US) begin
          slow_paused++;
        end
        if (after_xon_us > worst_xon_us) begin
          worst_xon_us = after_xon_us;
        end
      end

      $display("pause_isolation: XOFF %0.2f to %0.2f us, %0d held ACKs put back, %0d packets discarded before the wire, %0d priority 1 first copies lost (%0d in the pause), latest resend %0.2f us after its deadline, %0d priority 1 QPs on path 1",
               to_us(t_xoff), to_us(t_xon), released, local_losses, first_losses, in_pause, worst_us, moved);
      tb_env::check(released == PAUSED_QPS, $sformatf("%0d of %0d priority 0 QPs had a held ACK to put back under the pause",
                                                      released, PAUSED_QPS));
      tb_env::check(local_losses + PAUSED_QPS <= XON_RESENDS,
                    $sformatf("%0d packets discarded before the wire by XON, so priority 0 may have more than %0d resends waiting",
                              local_losses, XON_RESENDS));
      tb_env::check(in_pause >= MIN_LOST_IN_PAUSE, $sformatf("%0d priority 1 losses fell in the pause, the case needs %0d",
                                                             in_pause, MIN_LOST_IN_PAUSE));
      tb_env::check(unsent == 0, $sformatf("%0d of %0d priority 1 losses never resent", unsent, first_losses));
      tb_env::check(late == 0, $sformatf("%0d of %0d priority 1 losses resent more than %0.1f us after their deadline, worst %0.2f us",
                                         late, first_losses, DEADLINE_TOLERANCE_US, worst_us));
      tb_env::check(moved == 0, $sformatf("%0d priority 1 QPs sent on path 1 or left path 0", moved));
      tb_env::check(slow_paused == 0, $sformatf("%0d of %0d priority 0 QPs did not resend their loss and send again within %0.0f us of XON, latest resend %0.2f us",
                                                slow_paused, PAUSED_QPS, XON_RESEND_US, worst_xon_us));
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
    endtask

    // 64 QPs of one priority and retry limit 1 each send one packet after a pause, so their
    // deadlines crowd together, and every first copy is lost. From then on every read of
    // engine A takes 30 us. The resend slots pass about six resends per read latency, so
    // the last resends are queued about 250 us after their deadlines, while a resend that
    // has just been queued reaches the wire and is answered about 100 us later (the queue
    // ahead of it, its two reads and a round trip). At RTO 300 us an expiry queued just
    // short of RTO/2 after its deadline keeps that deadline, and its answer comes before
    // the migrating expiry 12 us ahead of the next one. A retry counted at RTO/2 without
    // its resend, as well, takes the QPs queued last to a second retry before their answer,
    // and so to path 1 although their path answers.
    static task test_queue_full_retry();
      localparam int QPS = 64;
      localparam int FIRST_QP = 700;
      localparam int BYTES = 512;
      localparam int SLOW_READ_NS = 30_000;
      localparam int MIN_IN_BUCKET = 16;
      localparam int MIN_LONG_WAITS = 8;
      localparam real QP_RTO_US = 300.0;
      tsh_recovery_resend resends[$];
      realtime sends[$];
      real deadline;
      int in_bucket = 0;
      int long_waits = 0;
      int unsent = 0;
      int wrong_copies = 0;
      int moved = 0;
      int path;
      real worst_us = -1.0e9;

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_qp(FIRST_QP + i, 0, 2, int'(QP_RTO_US), 1);
      end
      tsh_ref_tests::wait_us(5.0);

      // Posted under XOFF so the sends leave together
      tb_env::mac[0].pause(0);
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        tsh_ref_tests::faults.drop(0, FIRST_QP + i, tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn, 1);
        wqes.push_back(tsh_ref_tests::make_wr(0, BYTES, 1'b0, 0));
        tsh_recovery_tests::post_ok(FIRST_QP + i, wqes);
      end
      tsh_ref_tests::wait_us(5.0);
      tb_env::mac[0].resume(0);
      deadline = tsh_ref_tests::sys.now_ns() + 50_000.0;
      while (tsh_ref_tests::faults.dropped < QPS && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(48);
      end
      tb_env::mem[0].latency_mean_ns = SLOW_READ_NS;
      tb_env::mem[0].latency_jitter_pct = 0;
      tsh_ref_tests::finish(1500.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        bit [23:0] psn = tsh_ref_tests::cfgs[0][qp].sq_psn;
        tsh_recovery_resend resend = new(qp, psn, QP_RTO_US);
        tb_frame found[$];
        resend.measure(psn);
        resends.push_back(resend);
        sends.push_back(resend.bound_start);
        copies_of(qp, psn, found);
        if (resend.resent < 0) begin
          unsent++;
        end else begin
          if (resend.late_us() > worst_us) begin
            worst_us = resend.late_us();
          end
          if (resend.late_us() > QP_RTO_US / 2.0) begin
            long_waits++;
          end
        end
        if (found.size() != 2 || found.size() == 2 && found[1].path() != 0) begin
          if (wrong_copies < 8) begin
            $display("queue_full_retry: QP %0d sent PSN %0d %0d times, the last on path %0d",
                     qp, psn, found.size(), found.size() > 0 ? found[found.size() - 1].path() : -1);
          end
          wrong_copies++;
        end
        active_path(qp, path);
        if (tsh_recovery_tests::first_sent(qp, 0, 1) != null || path != 0) begin
          if (moved < 8) begin
            $display("queue_full_retry: QP %0d is on path %0d", qp, path);
          end
          moved++;
        end
      end

      sends.sort();
      foreach (sends[i]) begin
        int count = 0;
        foreach (sends[j]) begin
          if (sends[j] >= sends[i] && sends[j] < sends[i] + 1.0e6) begin
            count++;
          end
        end
        if (count > in_bucket) begin
          in_bucket = count;
        end
      end
      $display("queue_full_retry: at most %0d deadlines within 1 us, %0d resends more than RTO/2 after their deadline, latest %0.2f us, %0d QPs on path 1",
               in_bucket, long_waits, worst_us, moved);
      tb_env::check(tsh_ref_tests::faults.dropped == QPS,
                    $sformatf("%0d of %0d first copies lost", tsh_ref_tests::faults.dropped, QPS));
      tb_env::check(in_bucket >= MIN_IN_BUCKET,
                    $sformatf("at most %0d deadlines fell within 1 us, the case needs %0d", in_bucket, MIN_IN_BUCKET));
      tb_env::check(unsent == 0, $sformatf("%0d of %0d lost PSNs never resent", unsent, QPS));
      tb_env::check(long_waits >= MIN_LONG_WAITS,
                    $sformatf("%0d expiries waited more than RTO/2 for room, the case needs %0d", long_waits,
                              MIN_LONG_WAITS));
      tb_env::check(wrong_copies == 0, $sformatf("%0d of %0d QPs did not resend their lost PSN exactly once on path 0",
                                                 wrong_copies, QPS));
      tb_env::check(moved == 0, $sformatf("%0d QPs sent on path 1 or left path 0 while path 0 answered", moved));
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
    endtask

    // A go-back-N QP sends a 16-packet write-with-immediate from idle over a 10 us round
    // trip. All 16 first copies are lost and so is the whole resend of the first expiry.
    // The second expiry resends the first packet, and the ACK of that packet must resend
    // the other 15, so the QP completes within 2 RTOs and three round trips of the loss.
    static task test_gbn_twice_lost();
      localparam int QP = 610;
      localparam int RUN = 16;
      localparam real ONE_WAY_NS = 5000.0;
      bit [23:0] first_psn;
      realtime t_loss;
      real round_trip_us;
      real bound_us;
      real taken_us;
      int undelivered = 0;
      tsh_ref_wr wr;

      tb_env::fabric.set_delay(0, ONE_WAY_NS);
      tb_env::fabric.set_delay(1, ONE_WAY_NS);
      round_trip_us = (tb_env::fabric.delay_ns[0][0] + tb_env::fabric.delay_ns[1][0]) / 1000.0;
      tsh_ref_tests::setup_pair();
      connect_qp(QP, 0, 2, int'(RTO_US), 3, 1'b1);
      tsh_ref_tests::post_recv(1, QP, 1);
      tsh_ref_tests::wait_us(2.0 * round_trip_us);
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;
      for (int p = 0; p < RUN; p++) begin
        tsh_ref_tests::faults.drop(0, QP, 24'(first_psn + 24'(p)), 1);
        tsh_ref_tests::faults.drop(0, QP, 24'(first_psn + 24'(p)), 2);
      end
      tsh_ref_tests::post_one(0, QP, RUN * 4096, 1'b1, 32'h6B0F_0001);
      tsh_ref_tests::finish(400.0);

      tsh_case_tests::show_timeline("gbn_twice_lost", QP);
      t_loss = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, 0, int'(first_psn));
      wr = tsh_ref_tests::wr_of(0, QP, 0);
      for (int p = 0; p < RUN; p++) begin
        if (tsh_ref_tests::first_on_path(1, TB_DIR_RX, QP, -1, 0, int'(24'(first_psn + 24'(p)))) < 0) begin
          undelivered++;
        end
      end
      bound_us = 2.0 * RTO_US + 3.0 * round_trip_us;
      taken_us = wr.send_done ? to_us(wr.send_time - t_loss) : -1.0;
      $display("gbn_twice_lost: first loss at %0.2f us, send completion %0.2f us later, bound %0.1f us",
               to_us(t_loss), taken_us, bound_us);
      tb_env::check(tsh_ref_tests::faults.dropped == 2 * RUN,
                    $sformatf("%0d packets lost on purpose, expected %0d", tsh_ref_tests::faults.dropped, 2 * RUN));
      tb_env::check(undelivered == 0, $sformatf("%0d of %0d PSNs never reached the responder", undelivered, RUN));
      tb_env::check(wr.send_done && wr.send_status == ST_OK && tsh_case_tests::log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK) == 1,
                    "the write-with-immediate did not complete ok on both sides");
      tb_env::check(wr.send_done && t_loss >= 0 && taken_us <= bound_us,
                    $sformatf("the QP completed %0.2f us after its first loss, bound %0.1f us (2 RTOs and three round trips)",
                              taken_us, bound_us));
      tb_env::check(tsh_recovery_tests::first_sent(QP, 0, 1) == null, "the QP sent on path 1");
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
    endtask

    // Every read of engine A takes 8 us while three QPs stream beside QP 620. The ACKs of
    // QP 620 are held, so its one packet is resent at the expiry. As the resend's payload
    // read is issued, the held ACK, which covers the packet, is put back. Its send
    // completion is written, the buffer is unmapped at once, and the read in flight is
    // answered with SLVERR after ACKs of the other QPs have come in. The QP must stay in
    // RTS, drop the packet and complete its next WRs. The packet is counted in counter 25,
    // or in counter 24 when the transmit builder found it covered first, which depends on
    // when the builder cuts the resend into frames.
    static task test_covered_resend_error();
      localparam int QP = 620;
      localparam int FIRST_OTHER = 621;
      localparam int OTHERS = 3;
      localparam int READ_NS = 8000;
      tsh_edge_filter filter = new(tb_env::seed ^ 64'hED6E_0004);
      tsh_edge_resend_watch watch = new();
      tb_wqe wqe;
      tb_wqe wqes[$];
      tb_frame covering;
      tb_frame found[$];
      int others_between = 0;
      int dropped_covered;
      int dropped_read_error;
      real deadline;

      tb_env::mem[0].latency_mean_ns = READ_NS;
      tb_env::mem[0].latency_jitter_pct = 0;
      tsh_ref_tests::setup_pair();
      connect_qp(QP, 0, 2, int'(RTO_US), 3);
      for (int i = 0; i < OTHERS; i++) begin
        connect_qp(FIRST_OTHER + i, 0, 2, int'(RTO_US), 3);
      end
      filter.hold[QP] = 1;
      tb_env::fabric.filters.push_back(filter);
      watch.qp = QP;
      watch.filter = filter;
      tb_hooks::add_observer(watch);

      for (int i = 0; i < OTHERS; i++) begin
        wqes.delete();
        for (int w = 0; w < 8; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, 64 * 1024, 1'b0, 0));
        end
        tsh_recovery_tests::post_ok(FIRST_OTHER + i, wqes);
      end
      tsh_ref_tests::wait_us(10.0);
      wqe = tsh_ref_tests::make_wr(0, 4096, 1'b0, 0);
      watch.low = wqe.local_addr[47:0];
      watch.high = wqe.local_addr[47:0] + 48'(4096 - 1);
      wqes.delete();
      wqes.push_back(wqe);
      tsh_recovery_tests::post_ok(QP, wqes);

      // Until the resend's read has been answered
      deadline = tsh_ref_tests::sys.now_ns() + 200_000.0;
      while ((watch.resend_read == null || watch.resend_read.answer_time < 0) &&
             tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::poll_all();
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
      tsh_ref_tests::wait_us(5.0);
      tb_env::mem[0].latency_mean_ns = 100;
      tb_env::mem[0].latency_jitter_pct = 50;
      for (int w = 0; w < 2; w++) begin
        tsh_ref_tests::post_one(0, QP, 8192, 1'b0, 0);
      end
      tsh_ref_tests::finish(600.0);

      // The covering ACK in at engine A, and ACKs of the other QPs after it
      foreach (tb_env::frames[0][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_RX][i];
        if (!item.has_transport() || !item.is_ack_or_nak()) begin
          continue;
        end
        if (covering == null && item.dest_qp() == QP && item.t_start >= watch.resend_read_time) begin
          covering = item;
        end else if (covering != null && watch.resend_read != null && item.dest_qp() != QP &&
                     item.t_end > covering.t_end && item.t_end < watch.resend_read.answer_time) begin
          others_between++;
        end
      end
      copies_of(QP, tsh_ref_tests::cfgs[0][QP].sq_psn, found);
      tsh_case_tests::show_timeline("covered_resend_error", QP);
      $display("covered_resend_error: resend read issued %0.2f us, covering ACK in %0.2f us, send CQE and unmap %0.2f us, read answered %0.2f us with resp %0d, %0d ACKs of other QPs in between",
               to_us(watch.resend_read_time), covering == null ? -1.0 : to_us(covering.t_end),
               to_us(watch.unmap_time), watch.resend_read == null ? -1.0 : to_us(watch.resend_read.answer_time),
               watch.resend_read == null ? -1 : int'(watch.resend_read.resp), others_between);

      // The sequence itself
      tb_env::check(watch.resend_read != null && watch.released,
                    "the resend's payload read was never issued, or no ACK was held to put back");
      tb_env::check(covering != null && watch.unmap_time > watch.resend_read_time,
                    "the send completion was not written after the resend's read was issued");
      tb_env::check(watch.resend_read != null && watch.resend_read.resp == RESP_SLVERR &&
                    watch.resend_read.answer_time >= watch.unmap_time,
                    "the resend's read was not answered with SLVERR after the unmap");
      tb_env::check(others_between > 0, "no ACK of another QP came between the covering ACK and the read's answer");

      // The outcome
      tb_env::check(found.size() == 1, $sformatf("the covered packet went to the wire %0d times, expected once",
                                                  found.size()));
      tsh_recovery_tests::counter(0, CNT_RESEND_COVERED, dropped_covered);
      tsh_recovery_tests::counter(0, CNT_RESEND_READ_COVERED, dropped_read_error);
      $display("covered_resend_error: counter 24 reads %0d and counter 25 %0d", dropped_covered, dropped_read_error);
      tb_env::check(dropped_covered + dropped_read_error == 1,
                    $sformatf("counters 24 and 25 read %0d and %0d, expected the one covered resend in one of them",
                              dropped_covered, dropped_read_error));
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
      tb_env::check(model().count_status(0, QP, ST_OK) == 3,
                    $sformatf("QP %0d completed %0d of its 3 WRs ok", QP, model().count_status(0, QP, ST_OK)));
    endtask

    // Two QPs of priority 3 fail while it is paused. QP 630 has one path, cut by the
    // fabric, and retry limit 1: its first expiry resends before the pause and its second
    // passes the limit inside it. QP 631 loses every ACK, its expiry falls due in the pause,
    // and a WR whose WQE cannot be read then fails it. Once their flushes are written,
    // firmware moves both to RESET and back to RTS and posts new WRs, all while the pause
    // lasts. The moves must be taken at once and the new WRs complete after XON.
    static task test_flush_under_xoff();
      localparam int PRIO = 3;
      localparam int EXHAUSTED_QP = 630;
      localparam int READ_ERROR_QP = 631;
      localparam int QP_RTO_US = 20;
      localparam real PAUSE_US = 120.0;
      localparam real ACCEPT_US = 5.0;
      localparam real DONE_AFTER_XON_US = 20.0;
      tsh_edge_filter filter = new(tb_env::seed ^ 64'hED6E_0005);
      int qps[2] = '{EXHAUSTED_QP, READ_ERROR_QP};
      realtime t_send;
      realtime t_xoff;
      realtime t_xon;
      realtime t_flushed[2];
      realtime t_reset[2];
      int tries[2];
      bit [47:0] slot;
      real deadline;
      tb_frame found[$];

      tsh_ref_tests::setup_pair();
      connect_qp(EXHAUSTED_QP, PRIO, 1, QP_RTO_US, 1);
      connect_qp(READ_ERROR_QP, PRIO, 2, QP_RTO_US, 3);
      model().find_qp(0, EXHAUSTED_QP).paths_cut = 1;
      filter.cut[EXHAUSTED_QP] = 1;
      filter.hold[READ_ERROR_QP] = 1;
      tb_env::fabric.filters.push_back(filter);

      tsh_ref_tests::post_one(0, EXHAUSTED_QP, 4096, 1'b0, 0);
      tsh_recovery_tests::wait_sent(EXHAUSTED_QP, tsh_ref_tests::cfgs[0][EXHAUSTED_QP].sq_psn, 20.0, t_send);
      tb_env::check(t_send >= 0, "QP 630 never sent its packet");
      tsh_ref_tests::wait_us(8.0);
      tsh_ref_tests::post_one(0, READ_ERROR_QP, 4096, 1'b0, 0);
      tsh_ref_tests::wait_us(to_us(t_send + (QP_RTO_US + 1.0) * 1.0e6 - $realtime));
      tb_env::mac[0].pause(PRIO);
      t_xoff = $realtime;

      // The WQE of the second WR of QP 631 cannot be read
      tsh_ref_tests::wait_us(to_us(t_send + 30.0e6 - $realtime));
      slot = tsh_ref_tests::cfgs[0][READ_ERROR_QP].sq_base + 48'(WQE_BYTES);
      tsh_ref_tests::mem[0].slverr_add_range(slot, slot + 48'(WQE_BYTES - 1), 1'b0);
      tsh_ref_tests::post_one(0, READ_ERROR_QP, 4096, 1'b0, 0);

      // Flushes written, then ERROR to RESET to RTS and new WRs, under the pause
      foreach (qps[i]) begin
        t_flushed[i] = -1;
        t_reset[i] = -1;
      end
      deadline = tsh_ref_tests::sys.now_ns() + 60_000.0;
      while ((t_flushed[0] < 0 || t_flushed[1] < 0) && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::poll_all();
        foreach (qps[i]) begin
          tsh_ref_qp q = model().find_qp(0, qps[i]);
          if (t_flushed[i] < 0 && q.done() && q.error_cqes == 1) begin
            t_flushed[i] = $realtime;
          end
        end
        tsh_ref_tests::sys.wait_cycles(96);
      end
      tb_env::check(t_flushed[0] >= 0 && t_flushed[1] >= 0, "the two QPs did not both fail and flush within 60 us");
      tsh_ref_tests::mem[0].slverr_clear();
      filter.cut.delete(EXHAUSTED_QP);
      filter.hold.delete(READ_ERROR_QP);
      foreach (qps[i]) begin
        int result = MOD_FLUSH_PENDING;
        realtime limit = t_xoff + PAUSE_US * 1.0e6 - 10.0e6;
        if (t_flushed[i] < 0) begin
          continue;
        end
        while (result == MOD_FLUSH_PENDING && $realtime < limit) begin
          tsh_ref_tests::fw[0].qp_modify(qps[i], QPS_RESET, null, result);
          tries[i]++;
          if (result == MOD_FLUSH_PENDING) begin
            tsh_ref_tests::wait_us(0.5);
          end
        end
        if (result == MOD_OK) begin
          t_reset[i] = $realtime;
        end
      end

      // Reopened on a fresh ring, sending from the responder's expected PSN
      foreach (qps[i]) begin
        tb_qp_cfg cfg;
        tsh_ref_qp peer = model().find_qp(1, qps[i]);
        int result;
        if (t_reset[i] < 0) begin
          continue;
        end
        cfg = new();
        cfg.mtu_code = MTU_4096;
        cfg.num_paths = 2;
        cfg.prio = PRIO;
        cfg.sq_log2 = 8;
        cfg.rto_us = QP_RTO_US;
        cfg.retry_limit = 3;
        cfg.send_cq = tsh_ref_tests::SEND_CQ;
        cfg.recv_cq = tsh_ref_tests::RECV_CQ;
        cfg.dest_qp = qps[i];
        cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qps[i]) + 48'h2_0000;
        for (int path = 0; path < 4; path++) begin
          cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
          cfg.route[path] = path % 2;
        end
        cfg.sq_psn = i == 0 ? tsh_ref_tests::default_psn(0, qps[i]) : tsh_ref_tests::default_psn(0, qps[i]) + 24'd1;
        cfg.rq_psn = peer.next_psn;
        tsh_ref_tests::fw[0].qp_modify(qps[i], QPS_RTS, cfg, result);
        tb_env::check(result == MOD_OK, $sformatf("QP %0d: RESET to RTS under the pause gave %0d", qps[i], result));
        tsh_ref_tests::cfgs[0][qps[i]] = cfg;
        for (int w = 0; w < 2; w++) begin
          tsh_ref_tests::post_one(0, qps[i], 8192, 1'b0, 0);
        end
      end
      tsh_ref_tests::wait_us(to_us(t_xoff + PAUSE_US * 1.0e6 - $realtime));
      tb_env::mac[0].resume(PRIO);
      t_xon = $realtime;
      tsh_ref_tests::finish(300.0);

      foreach (qps[i]) begin
        tsh_case_tests::show_timeline("flush_under_xoff", qps[i]);
        $display("flush_under_xoff: QP %0d flushed %0.2f us after XOFF, RESET taken %0.2f us after the flush on try %0d, XON at %0.2f us after XOFF",
                 qps[i], to_us(t_flushed[i] - t_xoff), t_reset[i] < 0 ? -1.0 : to_us(t_reset[i] - t_flushed[i]),
                 tries[i], to_us(t_xon - t_xoff));
      end

      // Engine A's completions, for the log
      foreach (tsh_case_tests::log.cqes[i]) begin
        if (tsh_case_tests::log.engine_of[i] == 0) begin
          $display("flush_under_xoff: CQE %s at %0.2f us", tsh_case_tests::log.cqes[i].describe(),
                   to_us(tsh_case_tests::log.times[i]));
        end
      end

      // The failures happened under the pause, for the stated causes
      copies_of(EXHAUSTED_QP, tsh_ref_tests::default_psn(0, EXHAUSTED_QP), found);
      tb_env::check(found.size() >= 2 && found[1].t_start < t_xoff,
                    "QP 630 did not resend at its first expiry before the pause");
      tb_env::check(tsh_case_tests::log.count(0, EXHAUSTED_QP, CQE_WRITE_SENT, ST_RETRY_EXCEEDED) == 1,
                    "QP 630 did not fail with retry exceeded");
      tb_env::check(tsh_case_tests::log.count(0, READ_ERROR_QP, CQE_WRITE_SENT, ST_LOCAL_READ_ERR) == 1,
                    "QP 631 did not fail with a local read error");
      foreach (qps[i]) begin
        tb_env::check(t_flushed[i] > t_xoff && t_flushed[i] < t_xoff + PAUSE_US * 1.0e6,
                      $sformatf("QP %0d did not fail inside the pause", qps[i]));
        tb_env::check(t_reset[i] >= 0 && t_reset[i] - t_flushed[i] <= ACCEPT_US * 1.0e6,
                      $sformatf("QP %0d: ERROR to RESET taken %0.2f us after its flush was written (try %0d), bound %0.1f us, pause left %0.2f us",
                                qps[i], t_reset[i] < 0 ? -1.0 : to_us(t_reset[i] - t_flushed[i]), tries[i],
                                ACCEPT_US, to_us(t_xoff + PAUSE_US * 1.0e6 - t_flushed[i])));
      end

      // The new WRs, completed after XON
      foreach (qps[i]) begin
        tsh_ref_qp q = model().find_qp(0, qps[i]);
        int ok_after = 0;
        if (q == null || t_reset[i] < 0) begin
          tb_env::error($sformatf("QP %0d was not opened again under the pause, so its new WRs were never posted", qps[i]));
          continue;
        end
        foreach (q.sends[w]) begin
          if (q.sends[w].send_done && q.sends[w].send_status == ST_OK && q.sends[w].send_time > t_xon &&
              q.sends[w].send_time - t_xon <= DONE_AFTER_XON_US * 1.0e6) begin
            ok_after++;
          end
        end
        tb_env::check(ok_after == 2, $sformatf("QP %0d: %0d of its 2 new WRs completed ok within %0.0f us after XON",
                                               qps[i], ok_after, DONE_AFTER_XON_US));
      end
    endtask

    // Six QPs send plain writes with no receive credit to spare. Of each kind, no slot
    // posted, its one slot used by a first write-with-immediate, and plenty of slots, one
    // QP is unpaced and one paced at 0x0100, which sends a 4 KB packet about every 42 us,
    // so with RTO 20 us it has nothing outstanding at each expiry while its next plain
    // write waits for tokens. Every QP must get its share (the unpaced ones a third of what
    // they send together, the paced ones their rate) and no credit probe may be sent, also
    // over three idle RTOs. Then the QPs without credit post a write-with-immediate, which
    // must wait with probes at its expiries until a slot is posted.
    static task test_plain_write_credit();
      localparam int KINDS = 3;
      localparam int FIRST_UNPACED = 640;
      localparam int FIRST_PACED = 643;
      localparam bit [15:0] PACED_RATE = 16'h0100;
      localparam int QP_RTO_US = 20;
      localparam int UNPACED_WRS = 16;
      localparam int UNPACED_BYTES = 64 * 1024;
      localparam int PACED_WRS = 6;
      localparam int PACED_BYTES = 4096;
      localparam real SHARE_TOLERANCE = 0.05;
      localparam int MIN_PROBES = 2;
      int blocked[4] = '{FIRST_UNPACED, FIRST_UNPACED + 1, FIRST_PACED, FIRST_PACED + 1};
      realtime t_plain;
      realtime t_imm;
      realtime window_start = 0;
      realtime window_end = -1;
      longint share[KINDS];
      longint total = 0;
      real paced_target;
      int plain_probes = 0;
      int idle_probes = 0;
      bit [23:0] imm_psn[4];

      tsh_ref_tests::setup_pair();
      for (int kind = 0; kind < KINDS; kind++) begin
        connect_qp(FIRST_UNPACED + kind, 0, 2, QP_RTO_US, 3);
        connect_qp(FIRST_PACED + kind, 0, 2, QP_RTO_US, 3, 1'b0, PACED_RATE);
      end
      for (int offset = 0; offset < 4; offset += 3) begin
        tsh_ref_tests::post_recv(1, FIRST_UNPACED + offset + 1, 1);
        tsh_ref_tests::post_recv(1, FIRST_UNPACED + offset + 2, 64);
      end
      tsh_ref_tests::wait_us(5.0);
      tsh_ref_tests::post_one(0, FIRST_UNPACED + 1, 4096, 1'b1, 32'hC7ED_0641);
      tsh_ref_tests::post_one(0, FIRST_PACED + 1, 4096, 1'b1, 32'hC7ED_0644);
      tsh_case_tests::wait_sends(0, FIRST_UNPACED + 1, 1, 50.0);
      tsh_case_tests::wait_sends(0, FIRST_PACED + 1, 1, 50.0);

      // Plain writes, one packet each on the paced QPs
      t_plain = $realtime;
      for (int kind = 0; kind < KINDS; kind++) begin
        tb_wqe wqes[$];
        for (int w = 0; w < UNPACED_WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, UNPACED_BYTES, 1'b0, 0));
        end
        tsh_recovery_tests::post_ok(FIRST_UNPACED + kind, wqes);
        wqes.delete();
        for (int w = 0; w < PACED_WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, PACED_BYTES, 1'b0, 0));
        end
        tsh_recovery_tests::post_ok(FIRST_PACED + kind, wqes);
      end
      tsh_ref_tests::finish(600.0);
      foreach (blocked[i]) begin
        plain_probes += probes(blocked[i], t_plain);
      end
      tsh_ref_tests::wait_us(3.0 * QP_RTO_US);
      foreach (blocked[i]) begin
        idle_probes += probes(blocked[i], t_plain);
      end
      idle_probes -= plain_probes;

      // Unpaced shares while all three were backlogged
      for (int kind = 0; kind < KINDS; kind++) begin
        int qp = FIRST_UNPACED + kind;
        realtime first = tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, -1, t_plain);
        realtime last = -1;
        for (int f = tb_env::frames[0][TB_DIR_TX].size() - 1; f >= 0; f--) begin
          tb_frame item = tb_env::frames[0][TB_DIR_TX][f];
          if (item.is_data() && item.dest_qp() == qp) begin
            last = item.t_start;
            break;
          end
        end
        if (first > window_start) begin
          window_start = first;
        end
        if (window_end < 0 || last < window_end) begin
          window_end = last;
        end
      end
      for (int kind = 0; kind < KINDS; kind++) begin
        share[kind] = window_end > window_start ? payload(FIRST_UNPACED + kind, window_start, window_end) : 0;
        total += share[kind];
      end
      $display("plain_write_credit: unpaced shares from %0.2f to %0.2f us: %0d, %0d and %0d bytes",
               to_us(window_start), to_us(window_end), share[0], share[1], share[2]);
      tb_env::check(window_end - window_start > 20.0e6, "the unpaced QPs were not backlogged together for 20 us");
      for (int kind = 0; kind < KINDS; kind++) begin
        tb_env::check(total > 0 && real'(share[kind]) >= (1.0 - SHARE_TOLERANCE) * real'(total) / 3.0,
                      $sformatf("QP %0d sent %0d of %0d bytes while the three were backlogged, under its share by more than %0.0f%%",
                                FIRST_UNPACED + kind, share[kind], total, SHARE_TOLERANCE * 100.0));
      end

      // Paced rates, from the first plain write to the last
      paced_target = model().paced_gbps(PACED_RATE, 1'b1);
      for (int kind = 0; kind < KINDS; kind++) begin
        int qp = FIRST_PACED + kind;
        realtime first = tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, -1, t_plain);
        realtime last = tb_env::frames[0][TB_DIR_TX].size() == 0 ? -1 : first;
        real gbps;
        foreach (tb_env::frames[0][TB_DIR_TX][f]) begin
          tb_frame item = tb_env::frames[0][TB_DIR_TX][f];
          if (item.is_data() && item.dest_qp() == qp && item.t_start > last) begin
            last = item.t_start;
          end
        end
        gbps = last > first && first >= 0 ? real'(payload(qp, first + 1.0, last + 1.0)) * 8.0 / ((last - first) / 1000.0) : 0.0;
        $display("plain_write_credit: paced QP %0d sent from %0.2f to %0.2f us at %0.3f Gb/s, rate %0.3f Gb/s",
                 qp, to_us(first), to_us(last), gbps, paced_target);
        tb_env::check(gbps >= (1.0 - SHARE_TOLERANCE) * paced_target,
                      $sformatf("paced QP %0d sent its plain writes at %0.3f Gb/s, its rate is %0.3f Gb/s",
                                qp, gbps, paced_target));
      end
      tb_env::check(plain_probes == 0, $sformatf("%0d credit probes sent while plain writes were posted", plain_probes));
      tb_env::check(idle_probes == 0, $sformatf("%0d credit probes sent in three idle RTOs", idle_probes));

      // A write-with-immediate waits for credit and probes for it
      t_imm = $realtime;
      foreach (blocked[i]) begin
        imm_psn[i] = model().find_qp(0, blocked[i]).next_psn;
        tsh_ref_tests::post_one(0, blocked[i], 4096, 1'b1, 32'hC7ED_1000 | 32'(i));
      end
      tsh_ref_tests::wait_us(4.0 * QP_RTO_US);
      foreach (blocked[i]) begin
        int count = probes(blocked[i], t_imm);
        int sent = tsh_case_tests::count_data(0, TB_DIR_TX, blocked[i], int'(imm_psn[i]));
        $display("plain_write_credit: QP %0d write-with-immediate: %0d copies sent, %0d probes in %0d us",
                 blocked[i], sent, count, 4 * QP_RTO_US);
        tb_env::check(sent == 0, $sformatf("QP %0d started a write-with-immediate with no credit", blocked[i]));
        tb_env::check(count >= MIN_PROBES,
                      $sformatf("QP %0d sent %0d credit probes in 4 RTOs while blocked, expected at least %0d",
                                blocked[i], count, MIN_PROBES));
      end
      foreach (blocked[i]) begin
        tsh_ref_tests::post_recv(1, blocked[i], 1);
      end
      tsh_ref_tests::finish(300.0);
      for (int qp = FIRST_UNPACED; qp < FIRST_PACED + KINDS; qp++) begin
        tb_env::check(model().count_status(0, qp, ST_OK) == model().find_qp(0, qp).sends.size(),
                      $sformatf("QP %0d did not complete every WR ok", qp));
      end
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
    endtask

    // RTO 16 us and retry limit 3 over a dead path. The migrating expiry's lead is bounded
    // by a quarter of the RTO, so every retry, the move included, comes at least three
    // quarters of an RTO after the one before it. The QP then finishes on path 1.
    static task test_migrating_lead();
      localparam int QP = 650;
      localparam int QP_RTO_US = 16;
      localparam int LIMIT = 3;
      localparam real MIN_GAP_US = 0.75 * QP_RTO_US;
      bit [23:0] first_psn;
      tb_frame found[$];
      tb_frame moved;
      realtime retries[$];
      realtime t_dead;
      int short_gaps = 0;
      int path;
      real shortest_us = 1.0e9;

      tsh_ref_tests::setup_pair();
      connect_qp(QP, 0, 2, QP_RTO_US, LIMIT);
      tsh_ref_tests::post_recv(1, QP, 1);
      tsh_ref_tests::wait_us(5.0);
      tb_env::fabric.dead_path[0] = 1'b1;
      t_dead = $realtime;
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;
      tsh_ref_tests::post_one(0, QP, 4 * 4096, 1'b1, 32'h1EAD_0650);
      tsh_ref_tests::finish(300.0);

      tsh_case_tests::show_timeline("migrating_lead", QP);
      copies_of(QP, first_psn, found);
      foreach (found[i]) begin
        if (found[i].path() == 0) begin
          retries.push_back(found[i].t_start);
        end
      end
      moved = tsh_recovery_tests::first_sent(QP, t_dead, 1);
      if (moved != null) begin
        retries.push_back(moved.t_start);
      end
      for (int i = 1; i < retries.size(); i++) begin
        real gap_us = to_us(retries[i] - retries[i - 1]);
        $display("migrating_lead: retry %0d %0.2f us after the send before it%s", i, gap_us,
                 i == retries.size() - 1 && moved != null ? " (the move)" : "");
        if (gap_us < shortest_us) begin
          shortest_us = gap_us;
        end
        if (gap_us < MIN_GAP_US) begin
          short_gaps++;
        end
      end
      tb_env::check(retries.size() == LIMIT + 2 && moved != null,
                    $sformatf("%0d copies of PSN %0d on path 0 and %s on path 1, expected %0d and a move",
                              retries.size() - (moved != null), first_psn, moved == null ? "nothing" : "a packet",
                              LIMIT + 1));
      tb_env::check(short_gaps == 0, $sformatf("%0d retries came less than %0.1f us after the one before, shortest %0.2f us",
                                               short_gaps, MIN_GAP_US, shortest_us));
      tb_env::check(model().count_status(0, QP, ST_OK) == 1 &&
                    tsh_case_tests::log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK) == 1,
                    "the write-with-immediate did not complete ok exactly once on both sides");
      active_path(QP, path);
      tb_env::check(path == 1, $sformatf("QP %0d ends on path %0d, expected 1", QP, path));
      expect_counter(0, CNT_MIGRATION, 1, "path migrations");
    endtask

    // One receive post fills the 2,047 slots that may be posted and not yet used, and a post
    // of one more is refused. The sender must start its write-with-immediates at once. Once
    // 64 slots are used, a post of 65 is refused and one of 64 is taken, twice over, so the
    // sender's credit stands 2,047 ahead of its started count again.
    static task test_recv_post_limit();
      localparam int QP = 600;
      localparam int MAX_OUTSTANDING = 2047;
      localparam int WRS = 64;
      localparam int ROUNDS = 2;
      localparam real START_US = 20.0;
      tsh_ref_qp responder;
      realtime t_post;
      realtime first;

      tsh_ref_tests::setup_pair(10, 12);
      connect_qp(QP, 0, 2, 40, 3);
      tsh_ref_tests::post_recv(1, QP, MAX_OUTSTANDING);
      responder = model().find_qp(1, QP);
      tb_env::check(responder.recv_posted == MAX_OUTSTANDING,
                    $sformatf("QP %0d took %0d of the %0d slots posted", QP, responder.recv_posted,
                              MAX_OUTSTANDING));
      refused_post(QP, 1, "one past 2,047 outstanding");

      for (int round = 0; round < ROUNDS; round++) begin
        tb_wqe wqes[$];
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b1, 32'hC2ED_0000 | 32'(round * WRS + w)));
        end
        t_post = $realtime;
        tsh_recovery_tests::post_ok(QP, wqes);
        tsh_ref_tests::finish(400.0);
        first = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, t_post);
        tb_env::check(first >= 0 && first - t_post < START_US * 1.0e6,
                      $sformatf("round %0d: first data frame %0.2f us after the doorbell, expected under %0.1f us",
                                round, first < 0 ? -1.0 : to_us(first - t_post), START_US));
        refused_post(QP, WRS + 1, "one past 2,047 outstanding after slots were used");
        tsh_ref_tests::post_recv(1, QP, WRS);
      end
      expect_counter(1, CNT_DB_REFUSED, 1 + ROUNDS, "refused receive posts");
      tsh_ref_tests::finish(100.0);
    endtask

    // Firmware moves QP 700 to ERROR while four QPs keep the transmit builder's job queue
    // full, so its flush holds the path manager for a while, and moves QP 710 to ERROR
    // right after. The ACKs of both are held, so none of their WRs can complete with
    // success. Once the second command is done, QP 710 must start no data frame, and a
    // doorbell rung on it at once must be ignored.
    static task test_fw_error_busy_path();
      localparam int LOADED = 3;
      localparam int FIRST_QP = 700;
      localparam int HELD_QP = 710;
      localparam int QP_RTO_US = 400;
      localparam int WRS = 128;
      localparam int WR_BYTES = 4096;
      localparam real QUIET_US = 20.0;
      tsh_edge_filter filter = new(tb_env::seed ^ 64'hED6E_0007);
      tb_wqe late[$];
      bit [1:0] resp;
      int result;
      int ignored_before;
      int ignored_after;
      realtime t_done;

      tsh_ref_tests::setup_pair();
      for (int q = 0; q < LOADED; q++) begin
        connect_qp(FIRST_QP + q, 0, 2, QP_RTO_US, 3);
      end
      connect_qp(HELD_QP, 0, 2, QP_RTO_US, 3);
      filter.hold[FIRST_QP] = 1;
      filter.hold[HELD_QP] = 1;
      tb_env::fabric.filters.push_back(filter);
      for (int q = 0; q <= LOADED; q++) begin
        tb_wqe wqes[$];
        int qp = q == LOADED ? HELD_QP : FIRST_QP + q;
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        tsh_recovery_tests::post_ok(qp, wqes);
      end
      tsh_ref_tests::wait_us(20.0);

      tsh_ref_tests::fw[0].qp_modify(FIRST_QP, QPS_ERROR, null, result);
      tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", FIRST_QP, result));
      tsh_ref_tests::fw[0].qp_modify(HELD_QP, QPS_ERROR, null, result);
      t_done = $realtime;
      tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", HELD_QP, result));
      tb_env::check(data_after(HELD_QP, t_done - 5.0e6) > 0,
                    $sformatf("QP %0d sent nothing in the 5 us before its move", HELD_QP));
      tsh_recovery_tests::counter(0, CNT_DB_IGNORED, ignored_before);
      late.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b0, 0));
      tsh_ref_tests::post(0, HELD_QP, late, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("doorbell after the move answered %0d", resp));
      tsh_recovery_tests::counter(0, CNT_DB_IGNORED, ignored_after);
      tb_env::check(ignored_after == ignored_before + 1,
                    $sformatf("doorbell after the move: %0d doorbells ignored, expected %0d",
                              ignored_after - ignored_before, 1));

      tsh_ref_tests::wait_us(QUIET_US);
      tb_env::check(data_after(HELD_QP, t_done) == 0,
                    $sformatf("QP %0d started %0d data frames after its move to ERROR was done", HELD_QP,
                              data_after(HELD_QP, t_done)));
      tsh_ref_tests::finish(800.0);
      tb_env::check(model().count_status(0, FIRST_QP, ST_OK) == 0 &&
                    model().count_status(0, HELD_QP, ST_OK) == 0,
                    "a QP whose ACKs are held completed a WR with success");
      tsh_ref_tests::release_qp(0, FIRST_QP);
      tsh_ref_tests::release_qp(0, HELD_QP);
    endtask
  endclass
endpackage
