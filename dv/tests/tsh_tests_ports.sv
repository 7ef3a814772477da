// Top-level tests of pause, quiesce, acknowledgment, MSI, counter and register rules at the ports
`timescale 1ps / 1ps
package tsh_tests_ports_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  class tsh_port_tests;
    // ACK pipeline and timer granularity on top of ACK_TIMER
    localparam real ACK_SLACK_US = 0.5;

    static tb_rng rng;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ack_pause_priority",
        "quiesce_idle": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      rng = new(tb_env::seed ^ 64'h9047_0001);
      case (name)
        "ack_pause_priority": test_ack_pause_priority();
        "quiesce_idle": test_quiesce_idle();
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

    static function real to_us(realtime value);
      return value / 1.0e6;
    endfunction

    // Both ends of one QP from RESET to RTS
    static task connect(int qp, int prio, int mtu_code, int num_paths, int rto_us,
                        int retry_limit, int send_cq = tsh_ref_tests::SEND_CQ);
      for (int engine = 0; engine < 2; engine++) begin
        tb_qp_cfg cfg = new();
        int result;
        cfg.mtu_code = mtu_code;
        cfg.prio = prio;
        cfg.num_paths = num_paths;
        cfg.sq_log2 = 8;
        cfg.rto_us = rto_us;
        cfg.retry_limit = retry_limit;
        cfg.send_cq = send_cq;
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

    // Frames of one opcode and QP that an engine sent in [from_time, to_time)
    static function int count_sent(int engine, int qp, bit [7:0] opcode, realtime from_time,
                                   realtime to_time);
      int found = 0;
      foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        if (item.has_transport() && item.opcode() == opcode && item.dest_qp() == qp &&
            item.t_start >= from_time && item.t_start < to_time) begin
          found++;
        end
      end
      return found;
    endfunction

    // First frame of an opcode and QP that an engine sent at or after a time, or null
    static function tb_frame first_sent(int engine, int qp, bit [7:0] opcode, realtime after);
      foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        if (item.has_transport() && item.opcode() == opcode && item.dest_qp() == qp &&
            item.t_start >= after) begin
          return item;
        end
      end
      return null;
    endfunction

    // End of the last data frame of a QP that reached an engine, or -1
    static function realtime last_arrival(int engine, int qp);
      realtime last = -1;
      foreach (tb_env::frames[engine][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_RX][i];
        if (item.is_data() && item.dest_qp() == qp && item.t_end > last) begin
          last = item.t_end;
        end
      end
      return last;
    endfunction

    static task counter(int engine, int index, output int value);
      bit [31:0] raw;
      tb_env::fw[engine].counter_read(index, raw);
      value = int'(raw);
    endtask

    static task clear_counter(int engine, int index);
      tb_env::fw[engine].write_ok(REG_COUNTER + 20'(4 * index), 32'h0);
    endtask

    // Waits for a QP's send completions to reach a count, reading every CQ
    static task wait_sends(int qp, int count, real timeout_us, output bit reached);
      tsh_ref_qp q = model().find_qp(0, qp);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      while (q.send_next < count && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_case_tests::poll_except();
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
      tsh_case_tests::poll_except();
      reached = q.send_next >= count;
    endtask

    // ----------------------------------------------------------------------------------------
    // Tests

    // Three to six QPs on a paused priority and one to three on a running one each take one
    // small write while engine B, the responder, has the first priority paused for 10 us.
    // The paused priority's writes go first, so its ACKs fall due first. Every QP of the
    // running priority must be acknowledged within ACK_TIMER of its packet, and the ACKs of
    // the paused priority must wait for XON and then leave within ACK_TIMER of it.
    static task test_ack_pause_priority();
      localparam int PRIO_PAUSED = 2;
      localparam int PRIO_RUNNING = 5;
      localparam real PAUSE_US = 10.0;
      int paused_qps[$];
      int running_qps[$];
      int paused_count = int'(rng.range(3, 6));
      int running_count = int'(rng.range(1, 3));
      realtime t_xoff;
      realtime t_xon;
      real bound_us = tsh_ref_tests::ACK_TIMER_US + ACK_SLACK_US;

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < paused_count; i++) begin
        paused_qps.push_back(80 + i);
        connect(80 + i, PRIO_PAUSED, MTU_4096, 1, 40, 3);
      end
      for (int i = 0; i < running_count; i++) begin
        running_qps.push_back(90 + i);
        connect(90 + i, PRIO_RUNNING, MTU_4096, 1, 40, 3);
      end

      tb_env::mac[1].pause(PRIO_PAUSED);
      t_xoff = $realtime;
      foreach (paused_qps[i]) begin
        tsh_ref_tests::post_one(0, paused_qps[i], int'(rng.range(16, 64)), 1'b0, 0);
      end
      tsh_ref_tests::wait_us(0.2);
      foreach (running_qps[i]) begin
        tsh_ref_tests::post_one(0, running_qps[i], int'(rng.range(16, 64)), 1'b0, 0);
      end
      tsh_ref_tests::sys.wait_cycles(int'(PAUSE_US * tsh_ref_tests::CYCLES_PER_US) -
                                     int'(($realtime - t_xoff) / CLOCK_PERIOD_PS));
      tb_env::mac[1].resume(PRIO_PAUSED);
      t_xon = $realtime;
      tsh_case_tests::finish(200.0);

      $display("ack_pause_priority: %0d QPs of priority %0d paused from %0.2f to %0.2f us, %0d of priority %0d running",
               paused_count, PRIO_PAUSED, to_us(t_xoff), to_us(t_xon), running_count, PRIO_RUNNING);
      foreach (running_qps[i]) begin
        realtime arrival = last_arrival(1, running_qps[i]);
        tb_frame ack = first_sent(1, running_qps[i], OP_ACK, arrival);
        real delay_us = ack == null ? -1.0 : to_us(ack.t_start - arrival);
        $display("ack_pause_priority: running QP %0d packet at %0.2f us, first ACK %0.2f us later (bound %0.2f)",
                 running_qps[i], to_us(arrival), delay_us, bound_us);
        tb_env::check(arrival > 0 && ack != null && delay_us <= bound_us,
                      $sformatf("QP %0d of the running priority: first ACK %0.2f us after its packet, bound %0.2f us (XON at %0.2f us)",
                                running_qps[i], delay_us, bound_us, to_us(t_xon)));
      end
      foreach (paused_qps[i]) begin
        realtime arrival = last_arrival(1, paused_qps[i]);
        int during = count_sent(1, paused_qps[i], OP_ACK, t_xoff, t_xon);
        tb_frame ack = first_sent(1, paused_qps[i], OP_ACK, t_xon);
        real delay_us = ack == null ? -1.0 : to_us(ack.t_start - t_xon);
        $display("ack_pause_priority: paused QP %0d packet at %0.2f us, %0d ACKs in the pause, first ACK %0.2f us after XON (bound %0.2f)",
                 paused_qps[i], to_us(arrival), during, delay_us, bound_us);
        tb_env::check(during == 0, $sformatf("QP %0d of the paused priority: %0d ACKs sent under XOFF",
                                             paused_qps[i], during));
        tb_env::check(arrival > 0 && arrival < t_xon && ack != null && delay_us <= bound_us,
                      $sformatf("QP %0d of the paused priority: first ACK %0.2f us after XON, bound %0.2f us",
                                paused_qps[i], delay_us, bound_us));
      end
      tb_env::check(tb_env::mac[1].xoff_violations == 0,
                    $sformatf("engine B started %0d frames of a paused priority", tb_env::mac[1].xoff_violations));
    endtask

    // Memory transfers of engine A that started after a time, and the first of them
    static function int transfers_after(realtime after, output realtime first);
      int found = 0;
      first = -1;
      foreach (tb_env::mem[0].writes[i]) begin
        if (tb_env::mem[0].writes[i].aw_time > after) begin
          found++;
          if (first < 0 || tb_env::mem[0].writes[i].aw_time < first) begin
            first = tb_env::mem[0].writes[i].aw_time;
          end
        end
      end
      foreach (tb_env::mem[0].reads[i]) begin
        if (tb_env::mem[0].reads[i].ar_time > after) begin
          found++;
          if (first < 0 || tb_env::mem[0].reads[i].ar_time < first) begin
            first = tb_env::mem[0].reads[i].ar_time;
          end
        end
      end
      return found;
    endfunction

    // Time of the next address handshake on engine A's register port
    static task watch_write_handshake(output realtime taken);
      virtual tb_axil_if vif = tb_env::fw[0].vif;
      do begin
        @(posedge vif.clk);
      end while (!(vif.awvalid && vif.awready));
      taken = $realtime;
    endtask

    // Reads STATUS back to back until it shows idle; the time is that of the read response
    static task poll_idle(real timeout_us, output bit idle, output realtime idle_time);
      bit [31:0] status;
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      idle = 0;
      idle_time = -1;
      while (!idle && tsh_ref_tests::sys.now_ns() < deadline) begin
        tb_env::fw[0].read_ok(REG_STATUS, status);
        if (status[0]) begin
          idle = 1;
          idle_time = $realtime - realtime'(CLOCK_PERIOD_PS);
        end
      end
    endtask

    // One round of quiesce on engine A with one WR waiting for its ACK. Round 0 quiesces
    // before the ACK is let go, so the ACK arrives at an idle engine. Later rounds let the
    // ACK go and write CTRL a chosen number of cycles after the ACK's last beat was taken.
    static task quiesce_round(int qp, int round, int offset);
      localparam real QUIET_US = 5.0;
      tsh_ref_qp q = model().find_qp(0, qp);
      int sends_before = q.send_next;
      int frames_before;
      int dropped;
      int arrived = 0;
      bit idle;
      bit done;
      bit [31:0] status;
      realtime idle_time;
      realtime ctrl_time;
      realtime quiet_end;
      realtime first;
      int late;
      real deadline;

      tb_env::fw[0].cq_arm(tsh_ref_tests::SEND_CQ);
      tb_env::fabric.hold_qp[1][qp] = 1;
      tsh_ref_tests::post_one(0, qp, 1024, 1'b0, 0);
      deadline = tsh_ref_tests::sys.now_ns() + 20_000.0;
      while (tb_env::fabric.held[1].size() == 0 && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(8);
      end
      tb_env::check(tb_env::fabric.held[1].size() > 0,
                    $sformatf("round %0d: engine B sent no ACK for the WR within 20 us", round));
      clear_counter(0, CNT_RX_DROP_FULL);
      tb_env::fabric.hold_qp[1].delete(qp);

      if (round == 0) begin
        fork
          watch_write_handshake(ctrl_time);
          tb_env::fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_QUIESCE | CTRL_PACE_200G);
        join
        poll_idle(50.0, idle, idle_time);
        frames_before = tb_env::frames[0][TB_DIR_RX].size();
        void'(tb_env::fabric.release_held(1, $realtime));
      end else begin
        realtime taken;
        frames_before = tb_env::frames[0][TB_DIR_RX].size();

        // A negative offset lets the ACK go after the CTRL write has started
        fork
          begin
            if (offset < 0) begin
              watch_write_handshake(ctrl_time);
            end
          end
          begin
            if (offset < 0) begin
              tb_env::fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_QUIESCE | CTRL_PACE_200G);
            end
          end
          begin
            if (offset < 0) begin
              tsh_ref_tests::sys.wait_cycles(-offset);
            end
            void'(tb_env::fabric.release_held(1, $realtime));
            while (tb_env::frames[0][TB_DIR_RX].size() == frames_before) begin
              tsh_ref_tests::sys.wait_cycles(1);
            end
          end
        join
        taken = tb_env::frames[0][TB_DIR_RX][frames_before].t_end;
        if (offset >= 0) begin
          while ($realtime + realtime'(CLOCK_PERIOD_PS) < taken + realtime'(offset * CLOCK_PERIOD_PS)) begin
            tsh_ref_tests::sys.wait_cycles(1);
          end
          fork
            watch_write_handshake(ctrl_time);
            tb_env::fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_QUIESCE | CTRL_PACE_200G);
          join
        end
        poll_idle(50.0, idle, idle_time);
        $display("quiesce_idle: round %0d, CTRL write %0d cycles after the ACK was taken (asked %0d), idle read %0d cycles after the write",
                 round, int'((ctrl_time - taken) / CLOCK_PERIOD_PS), offset,
                 int'((idle_time - ctrl_time) / CLOCK_PERIOD_PS));
      end
      tb_env::check(idle, $sformatf("round %0d: engine A never read idle under quiesce (STATUS 0x%08h)",
                                    round, tb_env::fw[0].last_status));
      tb_env::check(tb_env::mem[0].writes_outstanding == 0 &&
                    tb_env::mem[0].reads_outstanding[0] + tb_env::mem[0].reads_outstanding[1] == 0,
                    $sformatf("round %0d: idle with %0d writes and %0d reads outstanding", round,
                              tb_env::mem[0].writes_outstanding,
                              tb_env::mem[0].reads_outstanding[0] + tb_env::mem[0].reads_outstanding[1]));

      // Quiesced: no transfer may start, whatever arrives
      tsh_ref_tests::wait_us(QUIET_US);
      tb_env::fw[0].read_ok(REG_STATUS, status);
      quiet_end = $realtime;
      late = transfers_after(idle_time, first);
      $display("quiesce_idle: round %0d, %0d memory transfers started in the %0.1f us after idle was read, first %0d cycles after it; STATUS then 0x%08h",
               round, late, QUIET_US, late > 0 ? int'((first - idle_time) / CLOCK_PERIOD_PS) : -1, status);
      tb_env::check(late == 0, $sformatf("round %0d: %0d memory transfers started while STATUS.idle read 1, the first %0d cycles after the read",
                                         round, late, late > 0 ? int'((first - idle_time) / CLOCK_PERIOD_PS) : -1));
      tb_env::check(status[0], $sformatf("round %0d: STATUS 0x%08h under quiesce after idle was read", round, status));

      // Every frame that reached the quiesced engine is dropped and counted
      if (round == 0) begin
        for (int i = frames_before; i < tb_env::frames[0][TB_DIR_RX].size(); i++) begin
          if (tb_env::frames[0][TB_DIR_RX][i].t_start < quiet_end) begin
            arrived++;
          end
        end
        counter(0, CNT_RX_DROP_FULL, dropped);
        $display("quiesce_idle: round 0, %0d frames reached the quiesced engine, counter 1 reads %0d",
                 arrived, dropped);
        tb_env::check(arrived > 0 && dropped == arrived,
                      $sformatf("round 0: %0d frames reached the quiesced engine, counter 1 reads %0d",
                                arrived, dropped));
      end

      // Resumed: the WR completes, by resend if its ACK was dropped
      tb_env::fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_PACE_200G);
      wait_sends(qp, sends_before + 1, 100.0, done);
      tb_env::check(done, $sformatf("round %0d: the WR did not complete within 100 us after quiesce was cleared",
                                    round));
    endtask

    // Quiesce around an ACK: first an ACK that arrives after idle was read, then one taken
    // 8 cycles before the CTRL write, then a random spread of that offset
    static task test_quiesce_idle();
      localparam int QP = 23;
      localparam int ROUNDS = 7;
      tsh_ref_tests::setup_pair();
      connect(QP, 0, MTU_4096, 1, 20, 7);
      for (int round = 0; round < ROUNDS; round++) begin
        int offset = round == 1 ? 8 : int'(rng.range(0, 60)) - 12;
        quiesce_round(QP, round, offset);
      end
      tsh_case_tests::finish(100.0);
    endtask

  endclass
endpackage
