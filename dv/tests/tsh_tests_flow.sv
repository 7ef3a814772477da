// Top-level tests of flushes, error completions, the receive buffer, WQE read-ahead and timers
`timescale 1ps / 1ps
package tsh_tests_flow_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam bit [19:0] REG_RNR_DELAY = 20'h00048;
  localparam bit [19:0] REG_ACK_TIMER = 20'h00050;
  localparam int CNT_RNR_NAK = 23;
  localparam bit [7:0] SYNDROME_REMOTE_ACCESS = 8'd2;
  localparam bit [7:0] SYNDROME_REMOTE_OP = 8'd3;
  localparam bit [7:0] SYNDROME_RNR = 8'd4;
  localparam bit [7:0] ANY_DATA = 8'hFF;

  // Every CQE with the write that carried it, so its response time can be read later
  class tsh_flow_log extends tb_observer;
    int engine_of[$];
    tb_cqe cqes[$];
    tb_mem_write writes[$];

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      engine_of.push_back(engine);
      cqes.push_back(cqe);
      writes.push_back(write);
    endfunction
  endclass

  class tsh_flow_tests;
    localparam real US = 1.0e6;
    localparam real CYCLE_PS = real'(CLOCK_PERIOD_PS);

    // Frames taken this many cycles or more before a QP_CMD write count as seen by it
    localparam int PIPELINE_MARGIN_CYCLES = 64;

    // No timer granularity is given for the retransmit and RNR timers, so both are
    // allowed this much either way
    localparam real TIMER_TOLERANCE_US = 2.0;

    static tsh_flow_log log;
    static tb_frame_builder builder;

    // QP_CMD writes as the register port takes them, per engine
    static realtime cmd_time[2][$];
    static bit [31:0] cmd_data[2][$];

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "flush_during_gap_fill",
        "acked_before_error",
        "nak_covers_wrs",
        "rx_small_frame_bursts",
        "one_qp_read_ahead",
        "rnr_delay_resend",
        "rto_long": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      log = new();
      tb_hooks::add_observer(log);
      builder = new();
      builder.src_mac = tsh_ref_tests::MAC_A;
      builder.dst_mac = tsh_ref_tests::MAC_B;
      builder.src_ipv4 = tsh_ref_tests::IPV4_A;
      builder.dst_ipv4 = tsh_ref_tests::IPV4_B;
      fork
        watch_commands(0);
        watch_commands(1);
      join_none
      case (name)
        "flush_during_gap_fill": test_flush_during_gap_fill();
        "acked_before_error": test_acked_before_error();
        "nak_covers_wrs": test_nak_covers_wrs();
        "rx_small_frame_bursts": test_rx_small_frame_bursts();
        "one_qp_read_ahead": test_one_qp_read_ahead();
        "rnr_delay_resend": test_rnr_delay_resend();
        "rto_long": test_rto_long();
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

    static task counter(int engine, int index, output int value);
      bit [31:0] raw;
      tb_env::fw[engine].counter_read(index, raw);
      value = int'(raw);
    endtask

    static function real to_us(realtime value);
      return value / US;
    endfunction

    // The register port samples the handshake at the rising edge, as the engine does
    static task watch_commands(int engine);
      virtual tb_axil_if vif = tb_env::fw[engine].vif;
      forever begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready && vif.awaddr == REG_QP_CMD) begin
          cmd_time[engine].push_back($realtime);
          cmd_data[engine].push_back(vif.wdata);
        end
      end
    endtask

    // A move to a state whose QP_CMD write time is returned
    static task modify(int engine, int qp, int state, output int result, output realtime written);
      int earlier = cmd_time[engine].size();
      tb_env::fw[engine].qp_modify(qp, state, null, result);
      written = cmd_time[engine].size() > earlier ? cmd_time[engine][earlier] : -1;
    endtask

    // Offset of a PSN from a QP's first PSN, in the 24-bit space
    static function int psn_offset(bit [23:0] psn, bit [23:0] first);
      return int'(24'(psn - first));
    endfunction

    // Next transport frame of a QP at a MAC that starts at or after a time; ANY_DATA
    // matches every data opcode, and a PSN below zero every PSN
    static task wait_frame(int engine, int dir, int qp, bit [7:0] opcode, int psn,
                           realtime after, real timeout_us, output tb_frame found);
      realtime deadline = $realtime + timeout_us * US;
      int next = 0;
      found = null;
      forever begin
        while (next < tb_env::frames[engine][dir].size()) begin
          tb_frame item = tb_env::frames[engine][dir][next];
          next++;
          if (item.has_transport() && item.dest_qp() == qp && item.t_start >= after &&
              (opcode == ANY_DATA ? item.is_data() : item.opcode() == opcode) &&
              (psn < 0 || item.psn() == 24'(psn))) begin
            found = item;
            return;
          end
        end
        if ($realtime >= deadline) begin
          return;
        end
        tsh_ref_tests::sys.wait_cycles(1);
      end
    endtask

    // Frames played as engine A straight into engine B's receive port, back to back at
    // line rate; the model predicts what engine B makes of each
    static function void inject(tb_frame item, realtime delay_ps = 0);
      item.dir = TB_DIR_RX;
      item.engine = 1;
      model().played_packet(1, item);
      tb_env::fabric.insert(0, item, $realtime + delay_ps);
    endfunction

    // Every played QP has 1 MB near the top of the memory region, and each PSN 512 bytes
    static function tb_frame data_frame(int qp, bit [7:0] opcode, bit [23:0] psn, int length,
                                        bit [31:0] imm);
      bit [23:0] first = tsh_ref_tests::default_psn(0, qp);
      bit [47:0] remote = tsh_ref_tests::DST_REGION + 48'h3000_0000 + 48'(qp) * 48'h10_0000 +
                          48'(24'(psn - first) & 24'h7FF) * 48'h200;
      return builder.data_packet(1'b0, 0, tsh_ref_tests::SPORT_BASE, opcode, 0, qp, psn, remote,
                                 tsh_ref_tests::RKEY, 32'(length), imm, length,
                                 tb_env::seed ^ 64'(qp) ^ (64'(psn) << 32));
    endfunction

    // Newest ackPSN offset that engine B sent for a QP in ACKs, from a time on
    static function int acked_offset(int qp, bit [23:0] first, realtime after);
      int best = -1;
      foreach (tb_env::frames[1][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_TX][i];
        if (item.has_transport() && item.opcode() == OP_ACK && item.dest_qp() == qp &&
            item.t_start >= after) begin
          int offset = psn_offset(item.ack_psn(), first);
          if (offset < 4096 && offset > best) begin
            best = offset;
          end
        end
      end
      return best;
    endfunction

    // ----------------------------------------------------------------------------------------
    // A move to ERROR during a gap fill

    // Each round opens a QP at engine B in RTR and plays 20 to 100 write-with-immediates
    // above its ePSN, then the packet at ePSN. Firmware moves the QP to ERROR 0 to 400
    // cycles after that packet's last beat, polls ERROR to RESET from then on, and opens
    // the QP again with one write-with-immediate of its own. In the last two rounds the
    // write responses at engine B take 5 us from the filling packet on. The held packets
    // are spaced 60 ns apart, so the receive buffer takes them all.
    static task test_flush_during_gap_fill();
      localparam int ROUNDS = 6;
      localparam int SLOW_ROUNDS = 2;
      localparam int FIRST_QP = 40;
      tsh_ref_tests::setup_pair(10, 10);
      for (int round = 0; round < ROUNDS; round++) begin
        bit slow = round >= ROUNDS - SLOW_ROUNDS;
        int held = int'(tsh_ref_tests::rng.range(20, 100));
        int delay = int'(tsh_ref_tests::rng.range(0, 400));
        tsh_ref_tests::mem[1].latency_mean_ns = 100;
        tsh_ref_tests::mem[1].latency_jitter_pct = 50;
        gap_fill_round(FIRST_QP + round, held, delay, slow);
        tsh_case_tests::poll_except();
      end
      tsh_case_tests::finish(60.0);
    endtask

    static task gap_fill_round(int qp, int held, int delay, bit slow);
      bit [23:0] epsn = tsh_ref_tests::default_psn(0, qp);
      bit [23:0] reopen_psn = 24'(epsn + 24'h1400);
      int first_log = log.cqes.size();
      tsh_ref_qp old_qp;
      tb_frame filler;
      tb_frame seen;
      realtime t_command;
      realtime t_try;
      realtime t_reset = -1;
      realtime t_reset_written = -1;
      realtime t_limit;
      int result;
      int refused = 0;
      int error_at = -1;
      int receive_cqes = 0;
      int after_error = 0;
      int unanswered = 0;
      realtime last_answer = 0;
      int stray = 0;
      int reopened = 0;
      int dropped_before;
      int dropped_after;
      real command_cycles;

      tsh_case_tests::connect_one(1, qp, QPS_RTR);
      old_qp = model().find_qp(1, qp);
      tsh_ref_tests::post_recv(1, qp, held + 1);
      counter(1, CNT_RX_DROP_FULL, dropped_before);
      for (int i = 1; i <= held; i++) begin
        inject(data_frame(qp, OP_WRITE_ONLY_IMM, 24'(epsn + 24'(i)), 64, 32'h4600_0000 | 32'(qp << 8) | 32'(i)),
               60_000.0 * real'(i - 1));
      end
      wait_frame(1, TB_DIR_RX, qp, ANY_DATA, int'(24'(epsn + 24'(held))), 0, 20.0, seen);
      tb_env::check(seen != null, $sformatf("QP %0d: the %0d held packets never reached engine B", qp, held));
      tsh_ref_tests::wait_us(2.0);
      counter(1, CNT_RX_DROP_FULL, dropped_after);
      tb_env::check(dropped_after == dropped_before,
                    $sformatf("QP %0d: %0d of the held packets dropped for a full receive buffer, so none are held as the case needs",
                              qp, dropped_after - dropped_before));
      if (slow) begin
        tsh_ref_tests::mem[1].latency_mean_ns = 5000;
        tsh_ref_tests::mem[1].latency_jitter_pct = 0;
      end

      // The filling packet, then the move timed from its last beat
      filler = data_frame(qp, OP_WRITE_ONLY_IMM, epsn, 64, 32'h4600_0000 | 32'(qp << 8));
      inject(filler);
      wait_frame(1, TB_DIR_RX, qp, ANY_DATA, int'(epsn), 0, 10.0, seen);
      if (seen == null) begin
        tb_env::error($sformatf("QP %0d: the filling packet never reached engine B", qp));
        return;
      end
      while ($realtime < seen.t_end + real'(delay) * CYCLE_PS) begin
        tsh_ref_tests::sys.wait_cycles(1);
      end
      modify(1, qp, QPS_ERROR, result, t_command);
      tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTR to ERROR gave %0d", qp, result));
      command_cycles = (t_command - seen.t_end) / CYCLE_PS;

      // ERROR to RESET from the command's end on, until it is taken
      t_limit = $realtime + 60.0 * US;
      do begin
        modify(1, qp, QPS_RESET, result, t_try);
        if (result == MOD_FLUSH_PENDING) begin
          refused++;
          tsh_ref_tests::sys.wait_cycles(20);
        end
      end while (result == MOD_FLUSH_PENDING && $realtime < t_limit);
      tb_env::check(result == MOD_OK, $sformatf("QP %0d: ERROR to RESET gave %0d after %0d refusals",
                                                qp, result, refused));
      if (result == MOD_OK) begin
        t_reset = $realtime;
        t_reset_written = t_try;
      end

      // Opened again with one write-with-immediate of its own
      tsh_case_tests::connect_one(1, qp, QPS_RTR, 1, 40, 3, 0, -1, int'(reopen_psn));
      tsh_ref_tests::post_recv(1, qp, 1);
      inject(data_frame(qp, OP_WRITE_ONLY_IMM, reopen_psn, 64, 32'h4700_0000 | 32'(qp)));
      tsh_ref_tests::wait_us(slow ? 16.0 : 6.0);
      tsh_case_tests::poll_except();

      // The old QP's completions in the order they were written
      for (int i = first_log; i < log.cqes.size(); i++) begin
        tb_cqe cqe = log.cqes[i];
        tb_mem_write write = log.writes[i];
        bit old = t_reset < 0 || write.aw_time <= t_reset;
        if (log.engine_of[i] != 1 || int'(cqe.qp) != qp) begin
          continue;
        end
        if (cqe.opcode == CQE_WRITE_IMM_RECV && cqe.psn == 32'(reopen_psn)) begin
          reopened++;
          continue;
        end
        if (!old) begin
          stray++;
          continue;
        end
        if (cqe.opcode == CQE_QP_ERROR && error_at < 0) begin
          error_at = i;
        end else if (cqe.opcode == CQE_WRITE_IMM_RECV) begin
          receive_cqes++;
          after_error += error_at >= 0;
        end
        if (t_reset >= 0 && (!write.done || write.b_time > t_reset)) begin
          unanswered++;
        end
        if (write.done && write.b_time > last_answer) begin
          last_answer = write.b_time;
        end
      end

      // A fill that the move overtook releases nothing, and then no completion is owed
      if (receive_cqes == 0 && command_cycles < PIPELINE_MARGIN_CYCLES && old_qp != null) begin
        foreach (old_qp.recvs[i]) begin
          old_qp.recvs[i].recv_required = 0;
        end
      end

      $display("flush_during_gap_fill: QP %0d, %0d held, QP_CMD %0.0f cycles after the fill's last beat, write responses %0d ns: %0d receive CQEs (%0d after the QP error CQE), ERROR to RESET refused %0d times and taken %0.2f us after the move, last old response at %0.2f us, %0d old completions without response then, %0d stray after the reset",
               qp, held, command_cycles, tsh_ref_tests::mem[1].latency_mean_ns, receive_cqes,
               after_error, refused, to_us(t_reset_written - t_command), to_us(last_answer),
               unanswered, stray);
      tb_env::check(error_at >= 0, $sformatf("QP %0d: no QP error CQE before the reset", qp));
      tb_env::check(after_error == 0,
                    $sformatf("QP %0d: %0d of %0d released receive completions written after the QP error CQE",
                              qp, after_error, receive_cqes));
      tb_env::check(receive_cqes == held + 1 ||
                    receive_cqes == 0 && command_cycles < PIPELINE_MARGIN_CYCLES,
                    $sformatf("QP %0d: %0d receive completions for a fill of %0d, QP_CMD %0.0f cycles after its last beat",
                              qp, receive_cqes, held + 1, command_cycles));
      tb_env::check(unanswered == 0,
                    $sformatf("QP %0d: ERROR to RESET taken at %0.2f us with %0d completions of the QP without write response (last response %0.2f us)",
                              qp, to_us(t_reset), unanswered, to_us(last_answer)));
      tb_env::check(stray == 0, $sformatf("QP %0d: %0d completions of the old QP written after the reset",
                                          qp, stray));
      tb_env::check(reopened == 1, $sformatf("QP %0d: %0d completions of the reopened QP's write-with-immediate",
                                             qp, reopened));
    endtask

    // ----------------------------------------------------------------------------------------
    // Acknowledged before a move to ERROR

    // 32 to 64 QPs each post 60 WRs of 1 KB with 1 us memory latency, and from 30 us on
    // firmware moves them to ERROR one after another. Every WR below the highest ackPSN
    // that reached engine A's receive port before the QP's QP_CMD write, by the pipeline
    // margin, must complete with success.
    static task test_acked_before_error();
      localparam int WRS = 60;
      localparam int WR_BYTES = 1024;
      localparam int FIRST_QP = 100;
      localparam real START_US = 30.0;
      int qps = int'(tsh_ref_tests::rng.range(32, 64));
      int order[$];
      realtime t_command[int];
      int covered_total = 0;
      int bad_total = 0;
      int open_total = 0;
      int bad_qps = 0;
      string first_bad = "";

      for (int engine = 0; engine < 2; engine++) begin
        tsh_ref_tests::mem[engine].latency_mean_ns = 1000;
        tsh_ref_tests::mem[engine].latency_jitter_pct = 0;
      end
      tsh_ref_tests::setup_pair(12, 10);
      for (int q = 0; q < qps; q++) begin
        tsh_ref_tests::connect(FIRST_QP + q, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
        order.push_back(FIRST_QP + q);
      end
      for (int q = 0; q < qps; q++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, FIRST_QP + q, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", FIRST_QP + q, resp));
      end
      order.shuffle();

      tsh_ref_tests::wait_us(START_US);
      foreach (order[i]) begin
        int result;
        realtime written;
        modify(0, order[i], QPS_ERROR, result, written);
        tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", order[i], result));
        t_command[order[i]] = written;
        tsh_ref_tests::sys.wait_cycles(int'(tsh_ref_tests::rng.range(0, 480)));
      end
      tsh_case_tests::finish(200.0);

      foreach (t_command[qp]) begin
        bit [23:0] first = tsh_ref_tests::cfgs[0][qp].sq_psn;
        realtime limit = t_command[qp] - real'(PIPELINE_MARGIN_CYCLES) * CYCLE_PS;
        int acked = 0;
        realtime acked_at = 0;
        int bad = 0;
        foreach (tb_env::frames[0][TB_DIR_RX][i]) begin
          tb_frame item = tb_env::frames[0][TB_DIR_RX][i];
          if (item.has_transport() && item.is_ack_or_nak() && item.dest_qp() == qp &&
              item.t_end <= limit && !item.tuser && !item.corrupted) begin
            int offset = psn_offset(item.ack_psn(), first);
            if (offset <= WRS && offset > acked) begin
              acked = offset;
              acked_at = item.t_end;
            end
          end
        end

        // One packet per WR, so WR w is covered once ackPSN is past offset w
        for (int w = 0; w < acked; w++) begin
          tsh_ref_wr wr = tsh_ref_tests::wr_of(0, qp, w);
          if (wr == null || !wr.send_done || wr.send_status != ST_OK) begin
            if (bad == 0 && bad_qps == 0) begin
              first_bad = $sformatf("QP %0d WR %0d completed %s with ackPSN offset %0d taken %0.0f cycles before the QP_CMD write",
                                    qp, w, wr == null || !wr.send_done ? "never" :
                                    $sformatf("with status %0d", wr.send_status), acked,
                                    (t_command[qp] - acked_at) / CYCLE_PS);
            end
            bad++;
          end
        end
        covered_total += acked;
        open_total += WRS - acked;
        bad_total += bad;
        bad_qps += bad > 0;
      end
      $display("acked_before_error: %0d QPs moved to ERROR, %0d WRs acknowledged at the receive port at least %0d cycles before their QP's command, %0d of them without success on %0d QPs, %0d WRs not acknowledged then",
               qps, covered_total, PIPELINE_MARGIN_CYCLES, bad_total, bad_qps, open_total);
      tb_env::check(bad_total == 0,
                    $sformatf("%0d acknowledged WRs on %0d QPs did not complete with success (first: %s)",
                              bad_total, bad_qps, first_bad));
      tb_env::check(covered_total > 0 && open_total > 0,
                    $sformatf("the moves came with %0d WRs acknowledged and %0d not, so they did not meet traffic",
                              covered_total, open_total));
    endtask

    // ----------------------------------------------------------------------------------------
    // A NAK that acknowledges the WRs below it

    // Two QPs each send 2 to 6 good WRs, which engine B writes but does not acknowledge
    // (ACK_TIMER raised, fewer than ACK_COUNT packets), then a WR that fails at the partner
    // with 2 more behind it. QP 30 fails on the key (remote access NAK), QP 31 on an error
    // response to the placement write (remote operation NAK). The remote operation NAK
    // waits for that response, so an ACK may cover the good WRs before it.
    static task test_nak_covers_wrs();
      localparam int TAIL_WRS = 2;
      localparam int WR_BYTES = 1024;
      localparam int ACK_TIMER_TICKS = 400;
      int qps[2] = '{30, 31};
      int good[2];
      realtime t_post[2];

      tsh_ref_tests::setup_pair();
      tb_env::fw[1].write_ok(REG_ACK_TIMER, 32'(ACK_TIMER_TICKS));
      foreach (qps[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        tsh_ref_tests::connect(qps[i], MTU_4096, 1'b0, 1, 1'b0, 200, 3);
        good[i] = int'(tsh_ref_tests::rng.range(2, 6));
        for (int w = 0; w < good[i]; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, qps[i], wqes, resp);
      end
      tsh_ref_tests::wait_us(4.0);

      foreach (qps[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        tb_wqe failing = tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0);
        if (i == 0) begin
          failing.rkey = tsh_ref_tests::BAD_RKEY;
        end else begin
          tsh_ref_tests::mem[1].slverr_add_range(failing.remote_addr[47:0],
                                                 failing.remote_addr[47:0] + 48'(WR_BYTES - 1), 1'b1);
        end
        wqes.push_back(failing);
        for (int w = 0; w < TAIL_WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        t_post[i] = $realtime;
        tsh_ref_tests::post(0, qps[i], wqes, resp);
      end
      tsh_case_tests::finish(100.0);

      foreach (qps[i]) begin
        int qp = qps[i];
        bit [23:0] first = tsh_ref_tests::cfgs[0][qp].sq_psn;
        bit [7:0] syndrome = i == 0 ? SYNDROME_REMOTE_ACCESS : SYNDROME_REMOTE_OP;
        bit [7:0] error_status = i == 0 ? ST_REMOTE_ACCESS_ERR : ST_REMOTE_OP_ERR;
        tb_frame nak = tsh_case_tests::nth_frame_item(0, TB_DIR_RX, qp, OP_NAK, 1);
        int acked_before = 0;
        int covered;
        int wrong = 0;
        string seen = "";
        if (nak == null || nak.syndrome() != syndrome) begin
          tb_env::error($sformatf("QP %0d: no NAK with syndrome %0d reached engine A", qp, syndrome));
          continue;
        end
        foreach (tb_env::frames[0][TB_DIR_RX][j]) begin
          tb_frame item = tb_env::frames[0][TB_DIR_RX][j];
          if (item.has_transport() && item.opcode() == OP_ACK && item.dest_qp() == qp &&
              item.t_start < nak.t_start && psn_offset(item.ack_psn(), first) > acked_before &&
              psn_offset(item.ack_psn(), first) <= good[i]) begin
            acked_before = psn_offset(item.ack_psn(), first);
          end
        end
        covered = psn_offset(nak.ack_psn(), first);
        for (int w = 0; w < good[i] + 1 + TAIL_WRS; w++) begin
          tsh_ref_wr wr = tsh_ref_tests::wr_of(0, qp, w);
          bit [7:0] expected = w < covered ? ST_OK : w == covered ? error_status : ST_FLUSHED;
          int status = wr != null && wr.send_done ? int'(wr.send_status) : -1;
          seen = {seen, $sformatf(" %0d", status)};
          wrong += status != int'(expected);
        end
        $display("nak_covers_wrs: QP %0d, %0d good WRs then the failing one, ACKs before the NAK up to offset %0d, NAK syndrome %0d with ackPSN offset %0d; statuses%s",
                 qp, good[i], acked_before, nak.syndrome(), covered, seen);
        tb_env::check(covered >= 1 && covered <= good[i] && (i > 0 || covered > acked_before),
                      $sformatf("QP %0d: the NAK's ackPSN covers %0d WRs and ACKs before it %0d, so it frees nothing of its own",
                                qp, covered, acked_before));
        tb_env::check(wrong == 0,
                      $sformatf("QP %0d: send statuses%s, expected %0d successes below the NAK's ackPSN, then %0d, then %0d",
                                qp, seen, covered, error_status, ST_FLUSHED));
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Bursts of small frames into the receive buffer

    // Five bursts, each played back to back at line rate into engine B, far below 32 KB:
    // 32 duplicates of 103 bytes, 64 and 128 frames of 98 bytes, 64 of 482 bytes, and one
    // 98-byte frame to each of 29 QPs. None may be dropped for a full buffer.
    static task test_rx_small_frame_bursts();
      tsh_ref_tests::setup_pair();
      small_burst("32 duplicates of 103 bytes", 60, 1, 32, 103, 1'b1);
      small_burst("64 frames of 98 bytes", 61, 1, 64, 98, 1'b0);
      small_burst("128 frames of 98 bytes", 62, 1, 128, 98, 1'b0);
      small_burst("64 frames of 482 bytes", 63, 1, 64, 482, 1'b0);
      small_burst("29 QPs with one frame of 98 bytes", 70, 29, 1, 98, 1'b0);

      // One write-with-immediate, so a receive completion closes the run
      tsh_ref_tests::post_recv(1, 70, 1);
      inject(data_frame(70, OP_WRITE_ONLY_IMM, 24'(tsh_ref_tests::default_psn(0, 70) + 24'd1), 16,
                        32'h5200_0046));
      tsh_case_tests::finish(20.0);
    endtask

    static task small_burst(string what, int first_qp, int qps, int frames, int frame_bytes,
                            bit duplicates);
      int payload = frame_bytes - 82;
      int start[int];
      int after[int];
      int unacknowledged = 0;
      int sent = 0;
      realtime t_burst;
      tb_frame frame;

      for (int q = first_qp; q < first_qp + qps; q++) begin
        tsh_case_tests::connect_one(1, q, QPS_RTR);
      end
      if (duplicates) begin
        inject(data_frame(first_qp, OP_WRITE_ONLY, tsh_ref_tests::default_psn(0, first_qp), payload, 0));
        tsh_ref_tests::wait_us(5.0);
      end
      for (int index = 0; index < 8; index++) begin
        int value;
        counter(1, index, value);
        start[index] = value;
      end

      t_burst = $realtime;
      for (int q = first_qp; q < first_qp + qps; q++) begin
        bit [23:0] epsn = tsh_ref_tests::default_psn(0, q);
        for (int i = 0; i < frames; i++) begin
          frame = data_frame(q, OP_WRITE_ONLY, duplicates ? epsn : 24'(epsn + 24'(i)), payload, 0);
          tb_env::check(frame.len() == frame_bytes, $sformatf("built a frame of %0d bytes, not %0d",
                                                              frame.len(), frame_bytes));
          inject(frame);
          sent++;
        end
      end
      tsh_ref_tests::wait_us(10.0);
      for (int index = 0; index < 8; index++) begin
        int value;
        counter(1, index, value);
        after[index] = value - start[index];
      end

      // Every packet acknowledged: a cumulative ACK past it after the burst began
      for (int q = first_qp; q < first_qp + qps; q++) begin
        int expected = duplicates ? 1 : frames;
        int acked = acked_offset(q, tsh_ref_tests::default_psn(0, q), t_burst);
        unacknowledged += acked < expected ? expected - (acked < 0 ? 0 : acked) : 0;
      end
      $display("rx_small_frame_bursts: %s: %0d frames received, %0d dropped for a full buffer (counter 1), %0d duplicates, %0d packets not acknowledged",
               what, after[CNT_RX_FRAMES], after[CNT_RX_DROP_FULL], after[CNT_RX_DUPLICATE],
               unacknowledged);
      tb_env::check(after[CNT_RX_FRAMES] == sent,
                    $sformatf("%s: counter 0 rose by %0d for %0d frames", what, after[CNT_RX_FRAMES], sent));
      tb_env::check(after[CNT_RX_DROP_FULL] == 0,
                    $sformatf("%s: %0d frames dropped for a full receive buffer", what, after[CNT_RX_DROP_FULL]));
      tb_env::check(!duplicates || after[CNT_RX_DUPLICATE] == sent,
                    $sformatf("%s: %0d of %0d duplicates counted", what, after[CNT_RX_DUPLICATE], sent));
      tb_env::check(unacknowledged == 0, $sformatf("%s: %0d packets never acknowledged", what, unacknowledged));
    endtask

    // ----------------------------------------------------------------------------------------
    // WQE read-ahead of one QP

    // One QP posts 40 WRs of 4 KB with one doorbell, with 1 us memory latency on both
    // engines. WQE reads are the ARID 0 reads inside the QP's send ring, and each beat
    // holds one WQE.
    //
    // The bound: three WRs per WQE read time (1.2 us at 1 us latency) give 16.0 us for the
    // 40, after the first WQE read (1.2 us) and the first payload read (1.2 us). The last
    // WR then needs the way out (1 us), its placement write (1 us), the ACK timer (2 us)
    // and the way back (1 us) before its send CQE: 23.4 us from the doorbell.
    static task test_one_qp_read_ahead();
      localparam int QP = 17;
      localparam int WRS = 40;
      localparam int WR_BYTES = 4096;
      localparam real WQE_READ_US = 1.2;
      localparam real BOUND_US = real'(WRS) / 3.0 * WQE_READ_US + WQE_READ_US + 1.2 + 1.0 + 1.0 +
                                 tsh_ref_tests::ACK_TIMER_US + 1.0;
      tb_wqe wqes[$];
      bit [1:0] resp;
      bit [47:0] ring_low;
      bit [47:0] ring_high;
      realtime t_doorbell;
      realtime t_done = 0;
      realtime t_last_send = 0;
      realtime edges[$];
      int steps[$];
      int outstanding_wqes = 0;
      int most_wqes = 0;
      int outstanding_reads = 0;
      int most_reads = 0;
      int wqe_reads = 0;

      for (int engine = 0; engine < 2; engine++) begin
        tsh_ref_tests::mem[engine].latency_mean_ns = 1000;
        tsh_ref_tests::mem[engine].latency_jitter_pct = 0;
      end
      tsh_ref_tests::setup_pair();
      tsh_ref_tests::connect(QP, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      ring_low = tsh_ref_tests::cfgs[0][QP].sq_base;
      ring_high = ring_low + (48'(WQE_BYTES) << tsh_ref_tests::cfgs[0][QP].sq_log2) - 1;
      for (int w = 0; w < WRS; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
      end
      t_doorbell = $realtime;
      tsh_ref_tests::post(0, QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("doorbell of %0d WRs answered %0d", WRS, resp));
      tsh_case_tests::finish(200.0);

      for (int w = 0; w < WRS; w++) begin
        tsh_ref_wr wr = tsh_ref_tests::wr_of(0, QP, w);
        if (wr != null && wr.send_done && wr.send_time > t_done) begin
          t_done = wr.send_time;
        end
      end
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == QP && item.t_start > t_last_send) begin
          t_last_send = item.t_start;
        end
      end

      // Outstanding from the address to the last beat, counted in reads and in WQEs
      foreach (tsh_ref_tests::mem[0].reads[i]) begin
        tb_mem_read read = tsh_ref_tests::mem[0].reads[i];
        if (read.id != 0 || read.addr < ring_low || read.addr > ring_high) begin
          continue;
        end
        wqe_reads++;
        edges.push_back(read.ar_time);
        steps.push_back(read.beats);
        edges.push_back(read.answer_time < 0 ? $realtime :
                        read.answer_time + real'(read.beats - 1) * CYCLE_PS);
        steps.push_back(-read.beats);
      end
      for (int i = 0; i < edges.size(); i++) begin
        for (int j = i + 1; j < edges.size(); j++) begin
          if (edges[j] < edges[i] || edges[j] == edges[i] && steps[j] < steps[i]) begin
            realtime moved = edges[i];
            int step = steps[i];
            edges[i] = edges[j];
            steps[i] = steps[j];
            edges[j] = moved;
            steps[j] = step;
          end
        end
      end
      foreach (steps[i]) begin
        outstanding_wqes += steps[i];
        outstanding_reads += steps[i] > 0 ? 1 : -1;
        if (outstanding_wqes > most_wqes) begin
          most_wqes = outstanding_wqes;
        end
        if (outstanding_reads > most_reads) begin
          most_reads = outstanding_reads;
        end
      end

      $display("one_qp_read_ahead: %0d WQE reads, at most %0d reads and %0d WQEs outstanding; last first send %0.2f us and last send CQE %0.2f us after the doorbell (%0.2f WRs a microsecond), bound %0.2f us",
               wqe_reads, most_reads, most_wqes, to_us(t_last_send - t_doorbell),
               to_us(t_done - t_doorbell), real'(WRS) / to_us(t_done - t_doorbell), BOUND_US);
      tb_env::check(most_wqes >= 3,
                    $sformatf("at most %0d WQEs were being read at once (%0d reads), expected 3 ahead of the one sent",
                              most_wqes, most_reads));
      tb_env::check(t_done > 0 && to_us(t_done - t_doorbell) <= BOUND_US,
                    $sformatf("the %0d WRs completed %0.2f us after the doorbell, bound %0.2f us",
                              WRS, to_us(t_done - t_doorbell), BOUND_US));
    endtask

    // ----------------------------------------------------------------------------------------
    // Resend after an RNR NAK

    // Engine B posts one receive slot for QP 19, and a write-with-immediate played as
    // engine A at engine B's first PSN takes it. Engine A's own QP starts one PSN later,
    // so it has credit for its write-with-immediate, which engine B refuses with RNR NAKs.
    // Engine A waits RNR_DELAY (10 ticks) before each resend, with RTO 200 us and retry
    // limit 1 on two paths, so a counted retry would show as a move to path 1. After the
    // third NAK a second slot is posted and the WR completes.
    static task test_rnr_delay_resend();
      localparam int QP = 19;
      localparam int RNR_TICKS = 10;
      localparam real RNR_US = real'(RNR_TICKS) * 0.125;
      localparam int NAKS = 3;
      bit [23:0] psn;
      tb_frame nak;
      tb_frame resend;
      realtime after;
      int migrations;
      int naks_sent;
      int late = 0;
      int other_path = 0;

      tsh_ref_tests::setup_pair();
      psn = 24'(tsh_ref_tests::default_psn(0, QP) + 24'd1);
      tsh_case_tests::connect_one(0, QP, QPS_RTS, 2, 200, 1, 0, int'(psn), -1);
      tsh_case_tests::connect_one(1, QP, QPS_RTS, 2, 200, 1, 0, -1, -1);
      tb_env::fw[0].write_ok(REG_RNR_DELAY, 32'(RNR_TICKS));
      tsh_ref_tests::post_recv(1, QP, 1);
      inject(data_frame(QP, OP_WRITE_ONLY_IMM, tsh_ref_tests::default_psn(0, QP), 64, 32'h5A00_0019));
      tsh_ref_tests::wait_us(4.0);
      tsh_case_tests::poll_except();
      tsh_ref_tests::post_one(0, QP, 256, 1'b1, 32'h5A01_0019);

      after = 0;
      for (int round = 1; round <= NAKS; round++) begin
        real gap_us;
        wait_frame(0, TB_DIR_RX, QP, OP_NAK, -1, after, 20.0, nak);
        if (nak == null || nak.syndrome() != SYNDROME_RNR || nak.ack_epsn() != psn) begin
          tb_env::error($sformatf("RNR NAK %0d for PSN %0d never reached engine A", round, psn));
          break;
        end
        if (round == NAKS) begin
          tsh_ref_tests::post_recv(1, QP, 1);
        end
        wait_frame(0, TB_DIR_TX, QP, ANY_DATA, int'(psn), nak.t_end,
                   RNR_US + TIMER_TOLERANCE_US + 5.0, resend);
        if (resend == null) begin
          late++;
          tb_env::error($sformatf("no resend of PSN %0d within %0.2f us of RNR NAK %0d (RNR_DELAY %0.2f us)",
                                  psn, RNR_US + TIMER_TOLERANCE_US + 5.0, round, RNR_US));
          if (round < NAKS) begin
            tsh_ref_tests::post_recv(1, QP, 1);
          end
          break;
        end
        gap_us = to_us(resend.t_start - nak.t_end);
        $display("rnr_delay_resend: RNR NAK %0d at %0.2f us, resend %0.2f us later on path %0d (RNR_DELAY %0.2f us, tolerance %0.1f us)",
                 round, to_us(nak.t_end), gap_us, resend.path(), RNR_US, TIMER_TOLERANCE_US);
        tb_env::check(gap_us >= RNR_US - TIMER_TOLERANCE_US && gap_us <= RNR_US + TIMER_TOLERANCE_US,
                      $sformatf("resend %0.2f us after RNR NAK %0d, expected %0.2f us within %0.1f us",
                                gap_us, round, RNR_US, TIMER_TOLERANCE_US));
        after = resend.t_start;
      end
      tsh_case_tests::finish(300.0);

      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        other_path += item.is_data() && item.dest_qp() == QP && item.path() != 0;
      end
      counter(0, CNT_MIGRATION, migrations);
      counter(1, CNT_RNR_NAK, naks_sent);
      $display("rnr_delay_resend: %0d RNR NAKs sent, %0d migrations, %0d data frames off path 0",
               naks_sent, migrations, other_path);
      tb_env::check(late > 0 || naks_sent == NAKS,
                    $sformatf("engine B sent %0d RNR NAKs, expected %0d", naks_sent, NAKS));
      tb_env::check(migrations == 0 && other_path == 0,
                    $sformatf("RNR resends counted as retries: %0d migrations, %0d data frames off path 0",
                              migrations, other_path));
    endtask

    // ----------------------------------------------------------------------------------------
    // Long RTOs

    // One 1 KB write on each of five QPs loses its only packet, so the first resend comes
    // from the timer, RTO_LEAD before the send plus RTO. RTO 300 us is the control.
    static task test_rto_long();
      localparam int FIRST_QP = 21;
      int rtos[5] = '{515, 520, 700, 1000, 300};
      realtime t_send[5];
      realtime t_resend[5];
      realtime t_stop;
      int resent;

      tsh_ref_tests::setup_pair();
      foreach (rtos[i]) begin
        tsh_ref_tests::connect(FIRST_QP + i, MTU_4096, 1'b0, 1, 1'b0, rtos[i], 3);
        tsh_ref_tests::faults.drop(0, FIRST_QP + i, tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn, 1);
      end
      foreach (rtos[i]) begin
        tsh_ref_tests::post_one(0, FIRST_QP + i, 1024, 1'b0, 0);
      end

      // Waits past the latest resend the rule allows, and no further
      t_stop = $realtime + (1000.0 + TIMER_TOLERANCE_US + 2.0) * US;
      do begin
        tsh_ref_tests::wait_us(10.0);
        resent = 0;
        foreach (rtos[i]) begin
          resent += tsh_case_tests::count_data(0, TB_DIR_TX, FIRST_QP + i) >= 2;
        end
      end while (resent < 5 && $realtime < t_stop);

      foreach (rtos[i]) begin
        int qp = FIRST_QP + i;
        real expected_us;
        real error_us;
        t_send[i] = tsh_case_tests::nth_frame(0, TB_DIR_TX, qp, OP_WRITE_ONLY, 1);
        t_resend[i] = tsh_case_tests::nth_frame(0, TB_DIR_TX, qp, OP_WRITE_ONLY, 2);
        expected_us = real'(rtos[i]) - tsh_ref_tests::RTO_LEAD_US;
        error_us = to_us(t_resend[i] - t_send[i]) - expected_us;
        $display("rto_long: QP %0d RTO %0d us, sent at %0.2f us, first resend %s, expected %0.2f us after the send",
                 qp, rtos[i], to_us(t_send[i]),
                 t_resend[i] < 0 ? "not seen" : $sformatf("%0.2f us after the send", to_us(t_resend[i] - t_send[i])),
                 expected_us);
        tb_env::check(t_send[i] >= 0 && t_resend[i] >= 0 && error_us >= -TIMER_TOLERANCE_US &&
                      error_us <= TIMER_TOLERANCE_US,
                      $sformatf("QP %0d RTO %0d us: first resend %s, expected %0.2f us after the send within %0.1f us",
                                qp, rtos[i], t_resend[i] < 0 ? "not seen by the limit" :
                                $sformatf("%0.2f us after the send", to_us(t_resend[i] - t_send[i])),
                                expected_us, TIMER_TOLERANCE_US));
      end
      tsh_case_tests::finish(t_stop > $realtime ? to_us(t_stop - $realtime) + 20.0 : 20.0);
    endtask
  endclass
endpackage
