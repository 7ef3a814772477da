// Top-level tests of the loss recovery and migration bounds
`timescale 1ps / 1ps
package tsh_tests_recovery_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;
  import tsh_tests_scale_pkg::*;

  // Data sent and received, completions and placement of a run too large for the reference
  // model. Every placement write in the destination region is compared with the source as it
  // lands and then taken out of the memory model, because 1 GiB of stored lines overflows
  // the simulator's heap.
  class tsh_recovery_meter extends tb_observer;
    bit [47:0] destination;
    longint destination_bytes;
    bit [47:0] sources[$];
    int message_bytes;
    longint placed[int];
    int wrong_bytes;
    int stray_writes;
    int sends[longint];
    int data_frames;
    int repeats;
    bit arrived[longint];
    realtime arrival_time[$];
    int arrival_bytes[$];
    int send_ok[int];
    int recv_ok[int];
    bit [31:0] expected_imm[int];
    int wrong_cqes;
    string first_wrong = "";

    function longint key(tb_frame item);
      return (longint'(item.dest_qp()) << 24) | longint'(item.psn());
    endfunction

    virtual function void frame(int engine, int dir, tb_frame captured);
      longint index;
      if (!captured.has_transport() || !captured.is_data()) begin
        return;
      end
      index = key(captured);
      if (engine == 0 && dir == TB_DIR_TX) begin
        data_frames++;
        if (sends.exists(index)) begin
          repeats++;
          sends[index]++;
        end else begin
          sends[index] = 1;
        end
      end else if (engine == 1 && dir == TB_DIR_RX && !captured.corrupted && !captured.tuser &&
                   !arrived.exists(index)) begin
        arrived[index] = 1;
        arrival_time.push_back(captured.t_end);
        arrival_bytes.push_back(captured.payload_len());
      end
    endfunction

    // A placement write lands in whole lines, each beat compared with the QP's source
    virtual function void mem_write_data(int engine, tb_mem_write write);
      if (engine != 1 || !write.overlaps(destination, destination + 48'(destination_bytes - 1))) begin
        return;
      end
      for (int beat = 0; beat < write.strb.size(); beat++) begin
        bit [47:0] address = write.addr + 48'(beat * BEAT_BYTES);
        longint offset = longint'(address - destination);
        int qp = int'(offset / message_bytes);
        bit [511:0] expected;
        if (write.strb[beat] == 0) begin
          continue;
        end
        if (address < destination || offset >= destination_bytes || address[5:0] != 0) begin
          stray_writes++;
          continue;
        end
        expected = tb_env::mem[0].read_line(sources[qp % sources.size()] + 48'(offset % message_bytes));
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (write.strb[beat][lane] && write.data[beat][lane*8+:8] != expected[lane*8+:8]) begin
            wrong_bytes++;
          end
        end
        placed[qp] = (placed.exists(qp) ? placed[qp] : 0) + longint'($countones(write.strb[beat]));
        tb_env::mem[1].lines.delete(address[47:6]);
      end
    endfunction

    function void wrong(tb_cqe cqe);
      if (wrong_cqes == 0) begin
        first_wrong = cqe.describe();
      end
      wrong_cqes++;
    endfunction

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      int qp = int'(cqe.qp);
      if (engine == 0 && cqe.opcode == CQE_WRITE_IMM_SENT && cqe.status == ST_OK) begin
        send_ok[qp] = send_ok.exists(qp) ? send_ok[qp] + 1 : 1;
      end else if (engine == 1 && cqe.opcode == CQE_WRITE_IMM_RECV && cqe.status == ST_OK &&
                   expected_imm.exists(qp) && cqe.imm == expected_imm[qp]) begin
        recv_ok[qp] = recv_ok.exists(qp) ? recv_ok[qp] + 1 : 1;
      end else begin
        wrong(cqe);
      end
    endfunction

    // Unique payload between the 10% and 90% points of all that arrived, in Gb/s
    function real steady_gbps(output longint total_bytes);
      longint cumulative = 0;
      realtime t_low = -1;
      realtime t_high = -1;
      total_bytes = 0;
      foreach (arrival_bytes[i]) begin
        total_bytes += arrival_bytes[i];
      end
      foreach (arrival_bytes[i]) begin
        cumulative += arrival_bytes[i];
        if (t_low < 0 && cumulative >= total_bytes / 10) begin
          t_low = arrival_time[i];
        end
        if (t_high < 0 && cumulative >= total_bytes - total_bytes / 10) begin
          t_high = arrival_time[i];
        end
      end
      return t_high > t_low ? 0.8 * real'(total_bytes) * 8.0 / ((t_high - t_low) / 1000.0) : 0.0;
    endfunction
  endclass

  // First resend of one lost PSN and the QP's deadline at that moment, replayed from the
  // frames at the sender's MAC. The deadline runs from the later of the last advancing ACK
  // and the first send after it that found nothing outstanding, as for the failover bound.
  class tsh_recovery_resend;
    int qp;
    bit [23:0] lost_psn;
    real rto_us;
    realtime lost = -1;
    realtime resent = -1;
    realtime bound_start = -1;

    function new(int qp_index, bit [23:0] psn, real rto);
      qp = qp_index;
      lost_psn = psn;
      rto_us = rto;
    endfunction

    // Stops at the second copy of the PSN, or at the end of the logs
    function void measure(bit [23:0] first_psn);
      int tx_index = 0;
      int rx_index = 0;
      int copies = 0;
      bit [23:0] acked = first_psn;
      bit [23:0] next = first_psn;
      bit sent_since_ack = 0;
      int tx_count = tb_env::frames[0][TB_DIR_TX].size();
      int rx_count = tb_env::frames[0][TB_DIR_RX].size();

      while (tx_index < tx_count || rx_index < rx_count) begin
        tb_frame sent = tx_index < tx_count ? tb_env::frames[0][TB_DIR_TX][tx_index] : null;
        tb_frame received = rx_index < rx_count ? tb_env::frames[0][TB_DIR_RX][rx_index] : null;

        if (received != null && (sent == null || received.t_end <= sent.t_start)) begin
          rx_index++;
          if (received.has_transport() && received.is_ack_or_nak() && received.dest_qp() == qp &&
              !received.corrupted && !received.tuser &&
              tsh_failover_timing::psn_ahead(received.ack_psn(), acked)) begin
            acked = received.ack_psn();
            sent_since_ack = 0;
            bound_start = received.t_end;
          end
          continue;
        end

        tx_index++;
        if (!sent.has_transport() || !sent.is_data() || sent.dest_qp() != qp) begin
          continue;
        end
        if (sent.psn() == lost_psn) begin
          copies++;
          if (copies == 1) begin
            lost = sent.t_start;
          end else begin
            resent = sent.t_start;
            return;
          end
        end
        if (sent.psn() == next || tsh_failover_timing::psn_ahead(sent.psn(), next)) begin
          if (!sent_since_ack && acked == next) begin
            bound_start = sent.t_start;
          end
          sent_since_ack = 1;
          next = sent.psn() + 24'd1;
        end
      end
    endfunction

    function realtime deadline();
      return bound_start + rto_us * 1.0e6;
    endfunction

    // Time of the resend past the deadline, negative when it came first
    function real late_us();
      return (resent - deadline()) / 1.0e6;
    endfunction
  endclass

  // Holds back every ACK and NAK of one QP toward its sender while holding is set, and keeps
  // the one with the furthest ackPSN for the test to put back into the fabric later
  class tsh_recovery_ack_hold extends tb_frame_filter;
    int qp = -1;
    bit holding = 1;
    int held;
    tb_frame latest;

    virtual function bit drop(int direction, tb_frame item);
      if (direction != 1 || !holding || !item.has_transport() || !item.is_ack_or_nak() ||
          item.dest_qp() != qp) begin
        return 0;
      end
      held++;
      if (latest == null || !tsh_failover_timing::psn_ahead(latest.ack_psn(), item.ack_psn())) begin
        latest = item.copy();
      end
      return 1;
    endfunction
  endclass

  // Kills path 0 of one QP in both directions: at once, at the QP's first probe (which is
  // lost with it), or right after an ACK whose ackPSN lags its ePSN has gone through
  class tsh_recovery_path_cut extends tb_frame_filter;
    int qp = -1;
    bit on_probe;
    bit on_lagging_ack;
    bit cut;
    realtime cut_time = -1;
    realtime first_lost_send = -1;

    function void start();
      cut = 1;
      cut_time = $realtime;
    endfunction

    virtual function bit drop(int direction, tb_frame item);
      if (!item.has_transport() || item.dest_qp() != qp || item.path() != 0) begin
        return 0;
      end
      if (!cut && on_probe && direction == 0 && item.opcode() == OP_PROBE) begin
        start();
      end
      if (cut) begin
        if (direction == 0 && first_lost_send < 0) begin
          first_lost_send = item.t_start;
        end
        return 1;
      end
      if (on_lagging_ack && direction == 1 && item.opcode() == OP_ACK && item.ack_psn() != item.ack_epsn()) begin
        start();
      end
      return 0;
    endfunction
  endclass

  class tsh_recovery_tests;
    localparam real TARGET_LOSS_GBPS = 180.0;
    localparam real TARGET_RETX_RATIO = 1.05;
    localparam real RTO_US = 40.0;
    localparam int RETRY_LIMIT = 3;

    // An expiry that finds the range queue full may wait up to RTO/2 past its deadline, and
    // its resend then has the RTO lead to reach the wire. A resend dropped instead comes
    // only at the next expiry, almost an RTO late.
    localparam real RESEND_WAIT_US = RTO_US / 2.0 + tsh_ref_tests::RTO_LEAD_US;

    // Resend of an expiry that fell due under XOFF, from XON
    localparam real XON_RESEND_US = 10.0;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ref_resend_bucket",
        "ref_pause_expiry",
        "ref_answer_before_migration",
        "ref_failover_credit",
        "ref_failover_second_job",
        "ref_loss_1024_1mib": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      case (name)
        "ref_resend_bucket": test_resend_bucket();
        "ref_pause_expiry": test_pause_expiry();
        "ref_answer_before_migration": test_answer_before_migration();
        "ref_failover_credit": test_failover_credit();
        "ref_failover_second_job": test_failover_second_job();
        "ref_loss_1024_1mib": test_loss_1024_1mib();
        default: begin
        end
      endcase
      if (name != "ref_loss_1024_1mib") begin
        tsh_ref_tests::sb.final_check();
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Helpers

    static function tsh_ref_model model();
      return tsh_ref_tests::model;
    endfunction

    static task counter(int engine, int index, output int value);
      bit [31:0] raw;
      tb_env::fw[engine].counter_read(index, raw);
      value = int'(raw);
    endtask

    static task expect_counter(int engine, int index, int expected, string what);
      int value;
      counter(engine, index, value);
      tb_env::check(value == expected, $sformatf("engine %s counter %0d (%s) is %0d, expected %0d",
                                                 tb_env::engine_name(engine), index, what, value,
                                                 expected));
    endtask

    // Both ends of one QP from RESET to RTS on a chosen priority
    static task connect_qp(int qp, int num_paths, int prio = 0);
      for (int engine = 0; engine < 2; engine++) begin
        tb_qp_cfg cfg = new();
        int result;
        cfg.mtu_code = MTU_4096;
        cfg.num_paths = num_paths;
        cfg.prio = prio;
        cfg.sq_log2 = 8;
        cfg.rto_us = int'(RTO_US);
        cfg.retry_limit = RETRY_LIMIT;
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

    static task post_ok(int qp, tb_wqe wqes[$]);
      bit [1:0] resp;
      tsh_ref_tests::post(0, qp, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell of %0d WRs answered %0d", qp,
                                                 wqes.size(), resp));
    endtask

    // First transport frame of a QP that engine A sent at or after a time, on a path or on
    // any (path below 0), of any opcode or of one; -1 if none
    static function tb_frame first_sent(int qp, realtime after, int path = -1, int opcode = -1);
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.t_start >= after && item.has_transport() && !item.is_ack_or_nak() &&
            item.dest_qp() == qp && (path < 0 || item.path() == path) &&
            (opcode < 0 || int'(item.opcode()) == opcode)) begin
          return item;
        end
      end
      return null;
    endfunction

    // Waits until engine A has sent a data packet of a PSN and returns its start, or -1
    static task wait_sent(int qp, bit [23:0] psn, real timeout_us, output realtime sent);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      sent = -1;
      while (tsh_ref_tests::sys.now_ns() < deadline) begin
        sent = tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, -1, 0, int'(psn));
        if (sent >= 0) begin
          return;
        end
        tsh_ref_tests::sys.wait_cycles(48);
      end
    endtask

    static task wait_on_path(int qp, int path, realtime after, real timeout_us);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      while (first_sent(qp, after, path) == null && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Tests

    // 64 QPs each post a one-packet write while their priority is paused, so that all the
    // packets leave within about 3 us of XON, and every first copy is lost. The deadlines
    // then crowd into a few wheel buckets on a live path (at least 16 within 1 us), and the
    // expiries queue far more loss ranges than the retransmit manager's 8-entry queue holds.
    // An expiry may wait for room, but no resend may be dropped.
    static task test_resend_bucket();
      localparam int QPS = 64;
      localparam int FIRST_QP = 700;
      localparam int BYTES = 512;
      localparam int MIN_IN_BUCKET = 16;
      tsh_recovery_resend resends[$];
      realtime sends[$];
      realtime t_xon;
      int in_bucket = 0;
      int late = 0;
      int unsent = 0;
      real worst_us = -1.0e9;

      // Reads of 500 ns keep the 8 retransmit WQE slots busy long enough for the range queue
      // to fill. The 64 resends then need about 4 us.
      tb_env::mem[0].latency_mean_ns = 500;
      tb_env::mem[0].latency_jitter_pct = 0;
      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_qp(FIRST_QP + i, 2);
      end
      tsh_ref_tests::wait_us(5.0);

      // Posted under XOFF so the sends leave together
      tb_env::mac[0].pause(0);
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        tsh_ref_tests::faults.drop(0, FIRST_QP + i, tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn, 1);
        wqes.push_back(tsh_ref_tests::make_wr(0, BYTES, 1'b0, 0));
        post_ok(FIRST_QP + i, wqes);
      end
      tsh_ref_tests::wait_us(5.0);
      tb_env::mac[0].resume(0);
      t_xon = $realtime;
      tsh_ref_tests::finish(400.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        tsh_recovery_resend resend = new(qp, tsh_ref_tests::cfgs[0][qp].sq_psn, RTO_US);
        resend.measure(tsh_ref_tests::cfgs[0][qp].sq_psn);
        resends.push_back(resend);
        sends.push_back(resend.bound_start);
      end

      // Most deadlines in one 1 us window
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
      $display("resend_bucket: first sends from %0.3f to %0.3f us after XON, at most %0d deadlines within 1 us",
               (sends[0] - t_xon) / 1.0e6, (sends[QPS - 1] - t_xon) / 1.0e6, in_bucket);

      foreach (resends[i]) begin
        if (resends[i].resent < 0) begin
          unsent++;
          continue;
        end
        if (resends[i].late_us() > worst_us) begin
          worst_us = resends[i].late_us();
        end
        if (resends[i].late_us() > RESEND_WAIT_US) begin
          if (late < 8) begin
            $display("resend_bucket: QP %0d PSN %0d has its deadline at %0.2f us and was resent %0.2f us after it",
                     resends[i].qp, resends[i].lost_psn, resends[i].deadline() / 1.0e6, resends[i].late_us());
          end
          late++;
        end
      end
      $display("resend_bucket: latest resend %0.2f us after its deadline", worst_us);
      tb_env::check(tsh_ref_tests::faults.dropped == QPS,
                    $sformatf("%0d of %0d first copies lost", tsh_ref_tests::faults.dropped, QPS));
      tb_env::check(in_bucket >= MIN_IN_BUCKET,
                    $sformatf("at most %0d deadlines fell within 1 us, the case needs %0d", in_bucket, MIN_IN_BUCKET));
      tb_env::check(unsent == 0, $sformatf("%0d of %0d lost PSNs never resent", unsent, QPS));
      tb_env::check(late == 0, $sformatf("%0d of %0d lost PSNs resent more than %0.1f us after their deadline, worst %0.2f us",
                                         late, QPS, RESEND_WAIT_US, worst_us));
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
    endtask

    // The last packet of a four-packet write-with-immediate is lost, and the QP's priority
    // is paused from before its first expiry fires until after its deadline. Once XON comes
    // the lost packet must be resent within 10 us, not at the next expiry.
    static task test_pause_expiry();
      localparam int QP = 90;
      localparam int PRIO = 2;
      localparam int PACKETS = 4;
      localparam real PAUSE_LEAD_US = 4.0;
      localparam real PAUSE_PAST_US = 2.0;
      bit [23:0] first_psn;
      bit [23:0] lost_psn;
      tsh_recovery_resend resend;
      realtime deadline;
      realtime t_xoff;
      realtime t_xon;

      tsh_ref_tests::setup_pair();
      connect_qp(QP, 2, PRIO);
      tsh_ref_tests::post_recv(1, QP, 2);
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;
      lost_psn = first_psn + 24'(PACKETS - 1);
      tsh_ref_tests::faults.drop(0, QP, lost_psn, 1);
      tsh_ref_tests::post_one(0, QP, PACKETS * 4096, 1'b1, 32'h9A05_0001);
      tsh_ref_tests::wait_us(20.0);

      // The deadline from the advancing ACK of the first three packets
      resend = new(QP, lost_psn, RTO_US);
      resend.measure(first_psn);
      deadline = resend.deadline();
      tb_env::check(resend.bound_start >= 0 && resend.resent < 0,
                    "no advancing ACK before the pause, or the lost packet was already resent");
      tsh_ref_tests::wait_us((deadline - $realtime) / 1.0e6 - tsh_ref_tests::RTO_LEAD_US - PAUSE_LEAD_US);
      tb_env::mac[0].pause(PRIO);
      t_xoff = $realtime;
      tsh_ref_tests::wait_us((deadline - $realtime) / 1.0e6 + PAUSE_PAST_US);
      tb_env::mac[0].resume(PRIO);
      t_xon = $realtime;
      tsh_ref_tests::finish(300.0);

      resend.measure(first_psn);
      $display("pause_expiry: deadline %0.2f us, XOFF %0.2f to %0.2f us, lost PSN resent at %0.2f us (%0.2f us after XON)",
               deadline / 1.0e6, t_xoff / 1.0e6, t_xon / 1.0e6, resend.resent / 1.0e6,
               (resend.resent - t_xon) / 1.0e6);
      tb_env::check(t_xoff < deadline - tsh_ref_tests::RTO_LEAD_US * 1.0e6 && t_xon > deadline,
                    "the pause did not cover the expiry and its deadline");
      tb_env::check(resend.resent >= t_xon,
                    $sformatf("the lost packet was resent at %0.2f us, inside the pause", resend.resent / 1.0e6));
      tb_env::check(resend.resent >= 0 && (resend.resent - t_xon) / 1.0e6 <= XON_RESEND_US,
                    resend.resent < 0 ? "the lost packet was never resent" :
                    $sformatf("the lost packet was resent %0.2f us after XON, bound %0.1f us",
                              (resend.resent - t_xon) / 1.0e6, XON_RESEND_US));
      tb_env::check(first_sent(QP, 0, 1) == null, "the QP sent on path 1");
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
    endtask

    // Every ACK of QPs 69 and 70 is held back in the fabric, so each sender sees a dead path
    // and counts its retries. The deadlines are RTO apart from the first send, which found
    // nothing outstanding, and the migrating expiry fires at most 4 x RTO_LEAD before the
    // fourth. The latest held ACK of QP 69 arrives 4 us before that earliest firing, so QP
    // 69 must stay on path 0. That of QP 70 arrives 5 us before the fourth deadline, after
    // the expiry has fired and the QP has left, so QP 70 must go on over path 1. A second
    // write of each then completes on its path, with nothing lost or duplicated.
    static task test_answer_before_migration();
      localparam int QPS = 2;
      localparam int FIRST_QP = 69;
      localparam real EARLY_LEAD_US = 4.0 * tsh_ref_tests::RTO_LEAD_US + 4.0;
      localparam real LATE_LEAD_US = 5.0;
      localparam real ARRIVAL_TOLERANCE_US = 0.25;
      real answer_lead_us[QPS] = '{EARLY_LEAD_US, LATE_LEAD_US};
      int expected_path[QPS] = '{0, 1};
      tsh_recovery_ack_hold holds[QPS];
      bit [23:0] first_psn[QPS];
      realtime t_first[QPS];
      realtime fourth_deadline[QPS];
      realtime answer_due[QPS];
      realtime arrival[QPS];
      int expiries[QPS];

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_qp(FIRST_QP + i, 2);
        tsh_ref_tests::post_recv(1, FIRST_QP + i, 2);
        first_psn[i] = tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn;
      end

      // The credit ACKs go through before the hold starts
      tsh_ref_tests::wait_us(5.0);
      for (int i = 0; i < QPS; i++) begin
        holds[i] = new();
        holds[i].qp = FIRST_QP + i;
        tb_env::fabric.filters.push_back(holds[i]);
        tsh_ref_tests::post_one(0, FIRST_QP + i, 4 * 4096, 1'b1, 32'hA4CE_0001 | 32'(i << 8));
      end
      for (int i = 0; i < QPS; i++) begin
        wait_sent(FIRST_QP + i, first_psn[i], 50.0, t_first[i]);
        tb_env::check(t_first[i] >= 0, $sformatf("QP %0d never sent its first packet", FIRST_QP + i));
        if (t_first[i] < 0) begin
          return;
        end
        fourth_deadline[i] = t_first[i] + 4.0 * RTO_US * 1.0e6;
        answer_due[i] = fourth_deadline[i] - answer_lead_us[i] * 1.0e6;
      end

      // The early answer first, then the late one
      for (int i = 0; i < QPS; i++) begin
        tsh_ref_tests::wait_us((answer_due[i] - $realtime) / 1.0e6 - 1.5);
        counter(0, CNT_RTO_EXPIRY, expiries[i]);
        holds[i].holding = 0;
        tb_env::check(holds[i].latest != null && holds[i].latest.ack_psn() == first_psn[i] + 24'd4,
                      holds[i].latest == null ? $sformatf("the responder sent QP %0d no ACK", FIRST_QP + i) :
                      $sformatf("the latest held ACK of QP %0d has ackPSN %0d, expected %0d", FIRST_QP + i,
                                holds[i].latest.ack_psn(), first_psn[i] + 24'd4));
        if (holds[i].latest != null) begin
          holds[i].latest.dir = TB_DIR_RX;
          holds[i].latest.engine = 0;
          tb_env::fabric.insert(1, holds[i].latest, answer_due[i] - 20_000.0);
        end
      end
      tsh_ref_tests::finish(300.0);

      // A second write on the path each QP is left on
      for (int i = 0; i < QPS; i++) begin
        tsh_ref_tests::post_one(0, FIRST_QP + i, 4096, 1'b1, 32'hA4CE_0002 | 32'(i << 8));
      end
      tsh_ref_tests::finish(100.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        tb_frame moved = first_sent(qp, 0, 1);
        bit [23:0] second_psn = first_psn[i] + 24'd4;
        arrival[i] = -1;
        foreach (tb_env::frames[0][TB_DIR_RX][f]) begin
          tb_frame item = tb_env::frames[0][TB_DIR_RX][f];
          if (arrival[i] < 0 && item.t_start > t_first[i] && item.has_transport() && item.is_ack_or_nak() &&
              item.dest_qp() == qp) begin
            arrival[i] = item.t_end;
          end
        end
        tsh_case_tests::show_timeline("answer_before_migration", qp);
        $display("answer_before_migration: QP %0d first send %0.2f us, fourth deadline %0.2f us, first ACK after it in at %0.2f us (%0.2f us before the deadline), %0d expiries before it, %s",
                 qp, t_first[i] / 1.0e6, fourth_deadline[i] / 1.0e6, arrival[i] / 1.0e6,
                 (fourth_deadline[i] - arrival[i]) / 1.0e6, expiries[i],
                 moved == null ? "nothing sent on path 1" : $sformatf("first sent on path 1 at %0.2f us", moved.t_start / 1.0e6));
        tb_env::check(arrival[i] >= 0 && ((fourth_deadline[i] - arrival[i]) / 1.0e6 - answer_lead_us[i]) <= ARRIVAL_TOLERANCE_US &&
                      ((fourth_deadline[i] - arrival[i]) / 1.0e6 - answer_lead_us[i]) >= -ARRIVAL_TOLERANCE_US,
                      $sformatf("the first ACK of QP %0d reached the sender %0.2f us before the fourth deadline, the case needs %0.1f us",
                                qp, (fourth_deadline[i] - arrival[i]) / 1.0e6, answer_lead_us[i]));
        tb_env::check(expiries[i] >= RETRY_LIMIT * (i + 1),
                      $sformatf("%0d timer expiries before the answer of QP %0d, the case needs %0d", expiries[i], qp,
                                RETRY_LIMIT * (i + 1)));
        if (expected_path[i] == 0) begin
          tb_env::check(moved == null, moved == null ? "" :
                        $sformatf("QP %0d sent %s on path 1 at %0.2f us, although its answer came before the migrating expiry",
                                  qp, moved.describe(), moved.t_start / 1.0e6));
        end else begin
          tb_env::check(moved != null && moved.t_start < arrival[i],
                        $sformatf("QP %0d did not move to path 1 before its answer arrived after the migrating expiry", qp));
        end
        tb_env::check(tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, expected_path[i], 0, int'(second_psn)) >= 0 &&
                      tsh_ref_tests::first_on_path(0, TB_DIR_TX, qp, 1 - expected_path[i], 0, int'(second_psn)) < 0,
                      $sformatf("QP %0d did not send its second write on path %0d alone", qp, expected_path[i]));
        tb_env::check(model().count_status(0, qp, ST_OK) == 2,
                      $sformatf("QP %0d: the two write-with-immediates did not both complete ok", qp));
      end
      expect_counter(0, CNT_MIGRATION, 1, "path migrations");
    endtask

    // Two QPs have one receive slot each. The first write-with-immediate completes, and the
    // second waits for credit with nothing outstanding, probing at each expiry. Path 0 of
    // QP 71 dies as its first probe leaves, and path 0 of QP 72 right after its first probe
    // was answered. A probe in flight is outstanding, so the bound of each QP runs from its
    // first probe that found the path dead, and by 4 RTOs plus 1 us from there the QP must
    // send on path 1. The slots for the second messages are posted once that is seen.
    static task test_failover_credit();
      localparam int QPS = 2;
      localparam int FIRST_QP = 71;
      tsh_recovery_path_cut cuts[QPS];
      tb_frame answer;
      real deadline;
      int done;

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_qp(FIRST_QP + i, 2);
        tsh_ref_tests::post_recv(1, FIRST_QP + i, 1);
      end
      tsh_ref_tests::wait_us(5.0);
      for (int i = 0; i < QPS; i++) begin
        cuts[i] = new();
        cuts[i].qp = FIRST_QP + i;
        cuts[i].on_probe = i == 0;
        tb_env::fabric.filters.push_back(cuts[i]);
        tsh_ref_tests::post_one(0, FIRST_QP + i, 4096, 1'b1, 32'hC4ED_0001 | 32'(i << 8));
      end
      deadline = tsh_ref_tests::sys.now_ns() + 50_000.0;
      do begin
        tsh_ref_tests::poll_all();
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
        done = 0;
        for (int i = 0; i < QPS; i++) begin
          done += model().find_qp(0, FIRST_QP + i).send_next;
        end
      end while (done < QPS && tsh_ref_tests::sys.now_ns() < deadline);
      tb_env::check(done == QPS, $sformatf("%0d of %0d first write-with-immediates completed", done, QPS));
      for (int i = 0; i < QPS; i++) begin
        tsh_ref_tests::post_one(0, FIRST_QP + i, 4096, 1'b1, 32'hC4ED_0002 | 32'(i << 8));
      end

      // QP 72 loses its path once its first probe has been answered
      deadline = tsh_ref_tests::sys.now_ns() + 100_000.0;
      while (answer == null && tsh_ref_tests::sys.now_ns() < deadline) begin
        tb_frame probe = first_sent(FIRST_QP + 1, 0, 0, OP_PROBE);
        if (probe != null) begin
          foreach (tb_env::frames[0][TB_DIR_RX][i]) begin
            tb_frame item = tb_env::frames[0][TB_DIR_RX][i];
            if (answer == null && item.t_start > probe.t_start && item.has_transport() &&
                item.opcode() == OP_ACK && item.dest_qp() == FIRST_QP + 1) begin
              answer = item;
            end
          end
        end
        tsh_ref_tests::sys.wait_cycles(48);
      end
      tb_env::check(answer != null, $sformatf("QP %0d: the credit probe on path 0 was not answered", FIRST_QP + 1));
      cuts[1].start();

      for (int i = 0; i < QPS; i++) begin
        wait_on_path(FIRST_QP + i, 1, 0, 4.0 * RTO_US + 100.0);
        tsh_ref_tests::post_recv(1, FIRST_QP + i, 1);
      end
      tsh_ref_tests::finish(300.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        tb_frame resumed = first_sent(qp, 0, 1);
        tb_frame first_probe = first_sent(qp, 0, 0, OP_PROBE);
        real taken_us = resumed == null ? -1.0 : (resumed.t_start - cuts[i].first_lost_send) / 1.0e6;
        tsh_case_tests::show_timeline("failover_credit", qp);
        $display("failover_credit: QP %0d path 0 cut at %0.2f us, first probe lost %0.2f us, first on path 1 (opcode 0x%02h) at %0.2f us, %0.2f us after the bound's start and %0.2f us after the first probe",
                 qp, cuts[i].cut_time / 1.0e6, cuts[i].first_lost_send / 1.0e6,
                 resumed == null ? 0 : resumed.opcode(), resumed == null ? -1.0 : resumed.t_start / 1.0e6,
                 taken_us, resumed == null || first_probe == null ? -1.0 : (resumed.t_start - first_probe.t_start) / 1.0e6);
        tb_env::check(tsh_case_tests::count_data(0, TB_DIR_TX, qp, -1, 0, cuts[i].cut_time) == 1,
                      $sformatf("QP %0d: the second write-with-immediate started with no receive slot", qp));
        tb_env::check(cuts[i].first_lost_send >= 0 && tsh_case_tests::nth_frame_item(0, TB_DIR_TX, qp, OP_PROBE, 1) != null,
                      $sformatf("QP %0d sent no probe into the dead path", qp));
        tb_env::check(resumed != null, $sformatf("QP %0d never sent on path 1", qp));
        tb_env::check(resumed != null && cuts[i].first_lost_send >= 0 && taken_us <= 4.0 * RTO_US + 1.0,
                      $sformatf("QP %0d sent on path 1 %0.2f us after the bound's start, bound %0.0f us", qp,
                                taken_us, 4.0 * RTO_US + 1.0));
        tb_env::check(model().count_status(0, qp, ST_OK) == 2,
                      $sformatf("QP %0d: the two write-with-immediates did not both complete ok", qp));
      end
    endtask

    // Placement writes at the partner take 5 us, so the first ACK after a one-packet job has
    // ePSN past the job and ackPSN behind it. Path 0 of the QP dies right after that ACK. A
    // second job follows the first by 4 to 31 us and is lost, and the first expiry finds
    // every old PSN received but not acknowledged. The QP sent the first job with nothing
    // outstanding, so its bound of 4 RTOs plus 1 us runs from that send.
    static task test_failover_second_job();
      localparam int QPS = 6;
      localparam int FIRST_QP = 80;
      localparam real GAPS_US[QPS] = '{4.0, 12.0, 18.0, 22.0, 26.0, 31.0};
      tsh_recovery_path_cut cuts[QPS];
      realtime first_job[QPS];
      realtime second_job[QPS];

      tb_env::mem[1].latency_mean_ns = 5000;
      tb_env::mem[1].latency_jitter_pct = 0;
      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_qp(FIRST_QP + i, 2);
        cuts[i] = new();
        cuts[i].qp = FIRST_QP + i;
        cuts[i].on_lagging_ack = 1;
        tb_env::fabric.filters.push_back(cuts[i]);
      end

      for (int i = 0; i < QPS; i++) begin
        automatic int k = i;
        fork
          begin
            int qp = FIRST_QP + k;
            tsh_ref_qp q;
            tsh_ref_tests::wait_us(2.0 * k);
            tsh_ref_tests::post_one(0, qp, 4096, 1'b0, 0);
            q = model().find_qp(0, qp);
            wait_sent(qp, q.sends[0].first_psn, 50.0, first_job[k]);
            tsh_ref_tests::wait_us(GAPS_US[k] - ($realtime - first_job[k]) / 1.0e6 - 1.0);
            tsh_ref_tests::post_one(0, qp, 8192, 1'b0, 0);
            wait_sent(qp, q.sends[1].first_psn, 50.0, second_job[k]);
          end
        join_none
      end
      wait fork;

      for (int i = 0; i < QPS; i++) begin
        wait_on_path(FIRST_QP + i, 1, 0, 4.0 * RTO_US + 100.0);
      end
      tsh_ref_tests::finish(300.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        tb_frame resumed = first_sent(qp, 0, 1);
        real taken_us = resumed == null ? -1.0 : (resumed.t_start - first_job[i]) / 1.0e6;
        tsh_case_tests::show_timeline("failover_second_job", qp);
        $display("failover_second_job: QP %0d first job at %0.2f us, path 0 cut at %0.2f us, second job %0.2f us after the first, first on path 1 %0.2f us after the first job",
                 qp, first_job[i] / 1.0e6, cuts[i].cut_time / 1.0e6, (second_job[i] - first_job[i]) / 1.0e6,
                 taken_us);
        tb_env::check(cuts[i].cut_time > first_job[i] && cuts[i].cut_time < second_job[i],
                      $sformatf("QP %0d: the lagging ACK did not come between the two jobs", qp));
        tb_env::check(first_job[i] >= 0 && second_job[i] - first_job[i] > 3.0e6,
                      $sformatf("QP %0d: the second job left %0.2f us after the first, the case needs more than 3 us",
                                qp, (second_job[i] - first_job[i]) / 1.0e6));
        tb_env::check(resumed != null, $sformatf("QP %0d never sent on path 1", qp));
        tb_env::check(resumed != null && taken_us <= 4.0 * RTO_US + 1.0,
                      $sformatf("QP %0d sent on path 1 %0.2f us after its first job, bound %0.0f us", qp,
                                taken_us, 4.0 * RTO_US + 1.0));
        tb_env::check(model().count_status(0, qp, ST_OK) == 2,
                      $sformatf("QP %0d: %0d of 2 writes completed ok", qp, model().count_status(0, qp, ST_OK)));
      end
    endtask

    // Every QP writes one 1 MiB write-with-immediate over a 10 us round trip that loses 1% of
    // the data frames. The reference model and scoreboard would keep about 12 GB of byte
    // history for the 1 GiB of payload, so they are taken off the hooks, and the meter
    // counts frames, completions and placed bytes instead. The 1,024 destinations fill the
    // memory region exactly.
    static task test_loss_1024_1mib();
      localparam int WR_BYTES = 1 << 20;
      localparam int SOURCES = 16;
      localparam int MIN_LOST = 500;
      tsh_recovery_meter meter = new();
      int qps = 1024;
      real gbps;
      longint delivered;
      real ratio;
      int lost;
      int wrong_qps = 0;
      int missing_sends = 0;
      int missing_recvs = 0;
      int counted_resends;
      real deadline;

      void'($value$plusargs("LOSS_QPS=%d", qps));
      tb_hooks::observers.delete();
      tb_hooks::add_observer(meter);
      tb_env::keep_frames = 0;
      for (int engine = 0; engine < 2; engine++) begin
        tsh_ref_tests::mem[engine].keep_log = 0;
      end
      tb_env::fabric.set_delay(0, 5000.0);
      tb_env::fabric.set_delay(1, 5000.0);
      tsh_ref_tests::setup_pair(12, 12);
      for (int qp = 0; qp < qps; qp++) begin
        tsh_scale_tests::connect_pair(qp, MTU_4096, qp % 3 == 0, 2, 1'b0, 40, 3);
        tsh_scale_tests::post_recv_ok(1, qp, 1);
      end
      meter.destination = tsh_ref_tests::DST_REGION;
      meter.destination_bytes = longint'(qps) * WR_BYTES;
      meter.message_bytes = WR_BYTES;
      for (int i = 0; i < SOURCES; i++) begin
        meter.sources.push_back(tsh_ref_tests::SRC_REGION + 48'(i) * 48'(2 * WR_BYTES));
        tsh_ref_tests::mem[0].fill_random(meter.sources[i], WR_BYTES, tb_env::seed ^ 64'(i * 7919 + 17));
      end
      tb_env::fabric.drop_ppm[0] = 10_000;

      for (int qp = 0; qp < qps; qp++) begin
        tb_wqe wqe = new();
        tb_wqe wqes[$];
        wqe.opcode = WR_WRITE_IMM;
        wqe.imm = 32'h1024_0000 | 32'(qp);
        wqe.local_addr = 64'(meter.sources[qp % SOURCES]);
        wqe.remote_addr = 64'(tsh_ref_tests::DST_REGION + (48'(qp) << 20));
        wqe.rkey = tsh_ref_tests::RKEY;
        wqe.length = 32'(WR_BYTES);
        meter.expected_imm[qp] = wqe.imm;
        wqes.push_back(wqe);
        tsh_scale_tests::post_ok(0, qp, wqes);
      end

      deadline = tsh_ref_tests::sys.now_ns() + 100_000_000.0;
      while ((meter.send_ok.size() < qps || meter.recv_ok.size() < qps) &&
             tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::poll_all();
        tsh_ref_tests::wait_us(20.0);
      end
      tsh_ref_tests::wait_us(20.0);
      tsh_ref_tests::poll_all();

      for (int qp = 0; qp < qps; qp++) begin
        missing_sends += meter.send_ok.exists(qp) && meter.send_ok[qp] == 1 ? 0 : 1;
        missing_recvs += meter.recv_ok.exists(qp) && meter.recv_ok[qp] == 1 ? 0 : 1;
        if (!meter.placed.exists(qp) || meter.placed[qp] != WR_BYTES) begin
          if (wrong_qps < 8) begin
            $display("loss_1024_1mib: QP %0d had %0d bytes placed for %0d", qp,
                     meter.placed.exists(qp) ? meter.placed[qp] : 0, WR_BYTES);
          end
          wrong_qps++;
        end
      end

      gbps = meter.steady_gbps(delivered);
      lost = tb_env::fabric.dropped(0);
      ratio = lost > 0 ? real'(meter.repeats) / real'(lost) : 0.0;
      counter(0, CNT_TX_RETX_PKTS, counted_resends);
      $display("PERF loss_1024_1mib_payload_gbps=%0.1f target=%0d", gbps, int'(TARGET_LOSS_GBPS));
      $display("PERF loss_1024_1mib_retx_ratio=%0.3f target=%0.2f", ratio, TARGET_RETX_RATIO);
      $display("loss_1024_1mib: %0d data frames lost, %0d resent (counter 11 reads %0d), %0d sent in all, %0d payload bytes delivered by %0.1f us",
               lost, meter.repeats, counted_resends, meter.data_frames, delivered, $realtime / 1.0e6);
      tb_env::check(meter.wrong_cqes == 0, $sformatf("%0d CQEs that are not a good completion of their QP, first %s",
                                                     meter.wrong_cqes, meter.first_wrong));
      tb_env::check(missing_sends == 0 && missing_recvs == 0,
                    $sformatf("%0d QPs without exactly one good send completion, %0d without exactly one receive completion", missing_sends,
                              missing_recvs));
      tb_env::check(meter.wrong_bytes == 0 && meter.stray_writes == 0,
                    $sformatf("%0d placed bytes differ from their source, %0d beats placed outside a destination line",
                              meter.wrong_bytes, meter.stray_writes));
      tb_env::check(wrong_qps == 0, $sformatf("%0d of %0d destinations were not placed exactly once", wrong_qps, qps));
      tb_env::check(lost >= MIN_LOST, $sformatf("%0d data frames lost, the measurement needs %0d", lost, MIN_LOST));
      tb_env::check(gbps >= TARGET_LOSS_GBPS, $sformatf("payload rate %0.1f Gb/s under 1%% loss, target %0.0f",
                                                        gbps, TARGET_LOSS_GBPS));
      tb_env::check(ratio <= TARGET_RETX_RATIO, $sformatf("%0d frames resent for %0d lost, ratio %0.3f, target %0.2f",
                                                          meter.repeats, lost, ratio, TARGET_RETX_RATIO));
    endtask
  endclass
endpackage
