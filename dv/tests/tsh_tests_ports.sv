// Top-level tests of pause, quiesce, acknowledgment, MSI, counter and register rules at the ports
`timescale 1ps / 1ps
package tsh_tests_ports_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam bit [19:0] REG_DRR_QUANTUM = 20'h00040;
  localparam bit [19:0] REG_RTO_LEAD = 20'h00044;
  localparam bit [19:0] REG_RNR_DELAY = 20'h00048;
  localparam bit [19:0] REG_ACK_COUNT = 20'h0004C;
  localparam bit [19:0] REG_ACK_TIMER = 20'h00050;
  localparam bit [19:0] REG_AIMD_DEC_SHIFT = 20'h00054;
  localparam bit [19:0] REG_AIMD_INC_STEP = 20'h00058;
  localparam bit [19:0] REG_AIMD_DEC_INTERVAL = 20'h0005C;
  localparam bit [19:0] REG_AIMD_INC_INTERVAL = 20'h00060;
  localparam bit [19:0] REG_RATE_MIN = 20'h00064;

  // Data copies of chosen PSNs are lost while held, and the first NAK of chosen QPs is lost.
  // A sender whose NAK was lost hears nothing more from its failed partner, so the model may
  // see it end at its retry limit.
  class tsh_port_filter extends tb_frame_filter;
    bit hold[longint];
    int held_copies;
    bit lose_nak[int];
    realtime nak_lost_time[int];

    function longint key(int qp, bit [23:0] psn);
      return (longint'(qp) << 24) | longint'(psn);
    endfunction

    virtual function bit drop(int direction, tb_frame item);
      int qp;
      tsh_ref_qp sender;
      if (!item.has_transport()) begin
        return 0;
      end
      qp = item.dest_qp();
      if (direction == 0 && item.is_data() && hold.exists(key(qp, item.psn()))) begin
        held_copies++;
        return 1;
      end
      if (direction == 1 && item.opcode() == OP_NAK && lose_nak.exists(qp)) begin
        lose_nak.delete(qp);
        nak_lost_time[qp] = $realtime;
        sender = tsh_ref_tests::model.find_qp(0, qp);
        sender.paths_cut = 1;
        return 1;
      end
      return 0;
    endfunction
  endclass

  // Marks chosen data packets of engine A Congestion Experienced on their first copy. The
  // fabric takes the frame right after the callbacks, so a marking window of one picosecond
  // from now covers this frame alone.
  class tsh_port_marker extends tb_observer;
    bit mark[longint];
    int marked;

    virtual function void frame(int engine, int dir, tb_frame captured);
      longint index;
      if (engine != 0 || dir != TB_DIR_TX || !captured.is_data()) begin
        return;
      end
      index = (longint'(captured.dest_qp()) << 24) | longint'(captured.psn());
      if (mark.exists(index)) begin
        mark.delete(index);
        marked++;
        tb_env::fabric.mark_sport(int'(captured.udp_sport()), $realtime, $realtime + 1.0);
      end
    endfunction
  endclass

  class tsh_port_tests;
    // ACK pipeline and timer granularity on top of ACK_TIMER, and the bound of an ACK sent at once
    localparam real ACK_SLACK_US = 0.5;
    localparam real AT_ONCE_US = 0.3;
    localparam int MAX_MSI_WRITES = 4;
    localparam int MAX_AWID0_WRITES = 116;

    static tsh_port_filter filter;
    static tsh_port_marker marker;
    static tb_rng rng;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ack_pause_priority",
        "quiesce_idle",
        "ack_timer_error_qp",
        "ack_timer_error_qp_lost_nak",
        "ack_timer_out_of_order",
        "ack_ecn_echo_once",
        "msi_outstanding_limit",
        "ack_counter_once": begin
        end
        "reg_address_low_bits": begin
          rng = new(tb_env::seed ^ 64'h9047_0012);
          warm_up();
          test_reg_address_low_bits();
          return;
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      filter = new();
      tb_env::fabric.filters.push_back(filter);
      marker = new();
      tb_hooks::add_observer(marker);
      rng = new(tb_env::seed ^ 64'h9047_0001);
      warm_up();
      case (name)
        "ack_pause_priority": test_ack_pause_priority();
        "quiesce_idle": test_quiesce_idle();
        "ack_timer_error_qp": test_ack_timer_error_qp(1'b0);
        "ack_timer_error_qp_lost_nak": test_ack_timer_error_qp(1'b1);
        "ack_timer_out_of_order": test_ack_timer_out_of_order();
        "ack_ecn_echo_once": test_ack_ecn_echo_once();
        "msi_outstanding_limit": test_msi_outstanding_limit();
        "ack_counter_once": test_ack_counter_once();
        default: begin
        end
      endcase
      tsh_ref_tests::sb.final_check();
    endtask

    // ----------------------------------------------------------------------------------------
    // Helpers

    // The first draws of two seeds often agree in their low bits, which pick the counts and
    // offsets of these tests, so a few draws are thrown away first
    static function void warm_up();
      repeat (8) begin
        void'(rng.next());
      end
    endfunction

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

    // Bit i of an ACK's bitmap: PSN ePSN + i was received
    static function bit bitmap_bit(tb_frame ack, int index);
      return ack.data[ack.transport_offset() + TRANSPORT_HEADER_BYTES + index / 8][index % 8];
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

    // Each QP takes a write-with-immediate, then, once that has completed, a write whose
    // placement write gets SLVERR and a further write-with-immediate. The responder sends
    // one NAK, and from then on no ACK is owed, so at most one ACK may follow the NAK within
    // ACK_TIMER and none later in a 20 us window. With the NAK lost, the sender must still
    // end the QP.
    static task test_ack_timer_error_qp(bit lose_nak);
      localparam real WINDOW_US = 20.0;
      int count = lose_nak ? int'(rng.range(1, 4)) : int'(rng.range(1, 16));
      int qps[$];
      realtime last_nak = 0;
      real bound_us = tsh_ref_tests::ACK_TIMER_US + ACK_SLACK_US;
      string test = lose_nak ? "ack_timer_error_qp_lost_nak" : "ack_timer_error_qp";

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < count; i++) begin
        qps.push_back(100 + i);
        if (lose_nak) begin
          connect(100 + i, 0, MTU_4096, 2, 10, 1);
          filter.lose_nak[100 + i] = 1;
        end else begin
          connect(100 + i, 0, MTU_4096, 1, 40, 3);
        end
        tsh_ref_tests::post_recv(1, 100 + i, 4);
      end
      foreach (qps[i]) begin
        tsh_ref_tests::post_one(0, qps[i], 4096, 1'b1, 32'h3A00_0000 | 32'(qps[i] * 4));
      end
      foreach (qps[i]) begin
        bit done;
        wait_sends(qps[i], 1, 50.0, done);
        tb_env::check(done, $sformatf("QP %0d: the first write-with-immediate did not complete", qps[i]));
      end
      foreach (qps[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        bit [47:0] failing;
        wqes.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b0, 0));
        wqes.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b1, 32'h3A00_0002 | 32'(qps[i] * 4)));
        failing = wqes[0].remote_addr[47:0];
        tb_env::mem[1].slverr_add_range(failing, failing + 48'h0FFF, 1'b1);
        tsh_ref_tests::post(0, qps[i], wqes, resp);
      end
      tsh_case_tests::finish(lose_nak ? 300.0 : 200.0, 1.0);

      foreach (qps[i]) begin
        tb_frame nak = first_sent(1, qps[i], OP_NAK, 0);
        if (nak != null && nak.t_start > last_nak) begin
          last_nak = nak.t_start;
        end
      end
      if ($realtime < last_nak + WINDOW_US * 1.0e6) begin
        tsh_ref_tests::sys.wait_cycles(int'((last_nak + WINDOW_US * 1.0e6 - $realtime) / CLOCK_PERIOD_PS) + 1);
      end
      tsh_case_tests::poll_except();

      foreach (qps[i]) begin
        tb_frame nak = first_sent(1, qps[i], OP_NAK, 0);
        realtime t_nak = nak == null ? 0 : nak.t_start;
        int naks = count_sent(1, qps[i], OP_NAK, 0, t_nak + WINDOW_US * 1.0e6);
        int near = count_sent(1, qps[i], OP_ACK, t_nak + 1.0, t_nak + bound_us * 1.0e6);
        int later = count_sent(1, qps[i], OP_ACK, t_nak + bound_us * 1.0e6, t_nak + WINDOW_US * 1.0e6);
        int probes = count_sent(0, qps[i], OP_PROBE, t_nak, $realtime);
        $display("%s: QP %0d NAK at %0.2f us, %0d NAKs, %0d ACKs within %0.2f us after it, %0d ACKs in the %0.0f us after that (limit 0), %0d probes from A",
                 test, qps[i], to_us(t_nak), naks, near, bound_us, later, WINDOW_US, probes);
        tb_env::check(nak != null, $sformatf("QP %0d: the responder sent no NAK", qps[i]));
        tb_env::check(lose_nak || naks == 1, $sformatf("QP %0d: %0d NAKs, expected the one", qps[i], naks));
        tb_env::check(near <= 1, $sformatf("QP %0d: %0d ACKs within %0.2f us of the NAK, at most 1",
                                           qps[i], near, bound_us));
        tb_env::check(later == 0, $sformatf("QP %0d in ERROR: %0d ACKs between %0.2f and %0.0f us after its NAK, expected none",
                                            qps[i], later, bound_us, WINDOW_US));
        if (lose_nak) begin
          tsh_ref_wr failing_wr = tsh_ref_tests::wr_of(0, qps[i], 1);
          int failing_status = failing_wr.send_done ? int'(failing_wr.send_status) : -1;
          tb_env::check(filter.nak_lost_time.exists(qps[i]),
                        $sformatf("QP %0d: the fabric lost no NAK", qps[i]));
          $display("%s: QP %0d failing WR completed with status %0d", test, qps[i], failing_status);
          tb_env::check(failing_status == ST_REMOTE_OP_ERR || failing_status == ST_RETRY_EXCEEDED,
                        $sformatf("QP %0d: failing WR completed with status %0d, expected 4 or 5",
                                  qps[i], failing_status));
        end
      end
      foreach (qps[i]) begin
        tsh_ref_tests::release_qp(0, qps[i]);
        tsh_ref_tests::release_qp(1, qps[i]);
      end
    endtask

    // Data packets of a QP above its first PSN that reached engine B, with the ends of the
    // first and the last of them
    static function int arrivals_above(int qp, bit [23:0] first_psn, output realtime first,
                                       output realtime last);
      int count = 0;
      first = -1;
      last = -1;
      foreach (tb_env::frames[1][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_RX][i];
        if (item.is_data() && item.dest_qp() == qp && item.psn() != first_psn) begin
          count++;
          last = item.t_end;
          if (first < 0) begin
            first = item.t_end;
          end
        end
      end
      return count;
    endfunction

    // Six QPs each lose the packet at ePSN while 2 to 7 packets above it arrive, one QP for
    // each count. An ACK whose bitmap shows every one of them must leave within ACK_TIMER of
    // the last. Then the lost packets are let through and the WRs complete.
    static task test_ack_timer_out_of_order();
      localparam int FIRST_QP = 110;
      localparam int QPS = 6;
      bit [23:0] first_psn[QPS];
      int above[QPS];
      real deadline;
      real bound_us = tsh_ref_tests::ACK_TIMER_US + ACK_SLACK_US;
      bit all_arrived = 0;

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        above[i] = 2 + i;
        connect(FIRST_QP + i, 0, MTU_4096, 1, 10, 7);
        first_psn[i] = tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn;
        filter.hold[filter.key(FIRST_QP + i, first_psn[i])] = 1;
      end
      for (int i = 0; i < QPS; i++) begin
        tsh_ref_tests::post_one(0, FIRST_QP + i, (above[i] + 1) * 4096, 1'b0, 0);
      end

      deadline = tsh_ref_tests::sys.now_ns() + 30_000.0;
      while (!all_arrived && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(16);
        all_arrived = 1;
        for (int i = 0; i < QPS; i++) begin
          realtime first;
          realtime last;
          all_arrived &= arrivals_above(FIRST_QP + i, first_psn[i], first, last) == above[i];
        end
      end
      tsh_ref_tests::wait_us(bound_us + 1.0);

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        realtime first;
        realtime last;
        int arrived = arrivals_above(qp, first_psn[i], first, last);
        int acks_after = 0;
        tb_frame full;

        // The earliest ACK since the gap opened that shows all of them
        foreach (tb_env::frames[1][TB_DIR_TX][j]) begin
          tb_frame item = tb_env::frames[1][TB_DIR_TX][j];
          bit all_shown;
          if (!item.has_transport() || item.opcode() != OP_ACK || item.dest_qp() != qp ||
              item.t_start < first) begin
            continue;
          end
          acks_after++;
          all_shown = item.ack_epsn() == first_psn[i] && !bitmap_bit(item, 0);
          for (int bit_index = 1; bit_index <= above[i]; bit_index++) begin
            all_shown &= bitmap_bit(item, bit_index);
          end
          if (all_shown && full == null) begin
            full = item;
          end
        end
        $display("ack_timer_out_of_order: QP %0d, %0d of %0d packets above PSN %0d, last at %0.2f us; %0d ACKs since the gap opened; first ACK showing all %0.2f us after the last (bound %0.2f)",
                 qp, arrived, above[i], first_psn[i], to_us(last), acks_after,
                 full == null ? -1.0 : to_us(full.t_start - last), bound_us);
        tb_env::check(arrived == above[i], $sformatf("QP %0d: %0d of the %0d packets above the gap arrived",
                                                     qp, arrived, above[i]));
        tb_env::check(full != null && full.t_start - last <= bound_us * 1.0e6,
                      $sformatf("QP %0d: no ACK showing the %0d packets above the gap within %0.2f us of the last (first such ACK %0.2f us after it)",
                                qp, above[i], bound_us, full == null ? -1.0 : to_us(full.t_start - last)));
      end
      tb_env::check(filter.held_copies >= QPS, $sformatf("the fabric lost %0d copies of the packets at ePSN, expected at least %0d",
                                                         filter.held_copies, QPS));

      for (int i = 0; i < QPS; i++) begin
        filter.hold.delete(filter.key(FIRST_QP + i, first_psn[i]));
      end
      tsh_case_tests::finish(100.0);
    endtask

    // Marked packets at the responder and the ACKs that echo them. A mark is echoed at once
    // by one ACK, and no ACK echoes a mark that an earlier ACK already echoed.
    static task test_ack_ecn_echo_once();
      localparam int QP = 120;
      bit [23:0] first_psn;
      realtime marks[$];
      realtime echoes[$];
      real deadline;
      int ecn_received;
      int next_mark = 0;
      int stale = 0;

      tsh_ref_tests::setup_pair();
      connect(QP, 0, MTU_4096, 1, 40, 3);
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;
      clear_counter(1, CNT_RX_ECN);

      // A marked packet, another marked one once the first is echoed, an unmarked one 5 us
      // later and a last marked one 5 us after that
      marker.mark[(longint'(QP) << 24) | longint'(first_psn)] = 1;
      tsh_ref_tests::post_one(0, QP, 256, 1'b0, 0);
      deadline = tsh_ref_tests::sys.now_ns() + 10_000.0;
      while (tsh_ref_tests::sys.now_ns() < deadline) begin
        bit echoed = 0;
        foreach (tb_env::frames[1][TB_DIR_TX][i]) begin
          echoed |= tb_env::frames[1][TB_DIR_TX][i].is_ack_or_nak() &&
                    tb_env::frames[1][TB_DIR_TX][i].ecn_echo();
        end
        if (echoed) begin
          break;
        end
        tsh_ref_tests::sys.wait_cycles(16);
      end
      marker.mark[(longint'(QP) << 24) | longint'(24'(first_psn + 1))] = 1;
      tsh_ref_tests::post_one(0, QP, 256, 1'b0, 0);
      tsh_ref_tests::wait_us(5.0);
      tsh_ref_tests::post_one(0, QP, 256, 1'b0, 0);
      tsh_ref_tests::wait_us(5.0);
      marker.mark[(longint'(QP) << 24) | longint'(24'(first_psn + 3))] = 1;
      tsh_ref_tests::post_one(0, QP, 256, 1'b0, 0);
      tsh_case_tests::finish(100.0);

      foreach (tb_env::frames[1][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_RX][i];
        if (item.is_data() && item.dest_qp() == QP && item.ip_ecn() == 2'b11) begin
          marks.push_back(item.t_end);
        end
      end
      foreach (tb_env::frames[1][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_TX][i];
        if (item.is_ack_or_nak() && item.dest_qp() == QP && item.ecn_echo()) begin
          echoes.push_back(item.t_start);
        end
      end
      counter(1, CNT_RX_ECN, ecn_received);
      $display("ack_ecn_echo_once: %0d marked packets (counter 9 reads %0d), %0d ACKs with the echo",
               marks.size(), ecn_received, echoes.size());
      foreach (marks[i]) begin
        $display("ack_ecn_echo_once: mark %0d at %0.2f us", i, to_us(marks[i]));
      end
      foreach (echoes[i]) begin
        $display("ack_ecn_echo_once: echo %0d at %0.2f us", i, to_us(echoes[i]));
      end
      tb_env::check(marker.marked == 3 && marks.size() == 3 && ecn_received == 3,
                    $sformatf("%0d packets marked, %0d arrived marked, counter 9 reads %0d, expected 3",
                              marker.marked, marks.size(), ecn_received));

      // Each echo must answer a mark that no earlier echo answered
      foreach (echoes[i]) begin
        int fresh = 0;
        while (next_mark < marks.size() && marks[next_mark] <= echoes[i]) begin
          fresh++;
          next_mark++;
        end
        if (fresh == 0) begin
          stale++;
        end
      end
      tb_env::check(stale == 0 && echoes.size() == marks.size(),
                    $sformatf("%0d ACKs echo %0d marks, %0d of them with no new mark since the previous echo",
                              echoes.size(), marks.size(), stale));

      // Each mark is echoed at once
      foreach (marks[i]) begin
        real delay_us = -1.0;
        foreach (echoes[j]) begin
          if (echoes[j] >= marks[i]) begin
            delay_us = to_us(echoes[j] - marks[i]);
            break;
          end
        end
        tb_env::check(delay_us >= 0.0 && delay_us <= AT_ONCE_US,
                      $sformatf("mark %0d at %0.2f us: first echo %0.2f us later, bound %0.2f us",
                                i, to_us(marks[i]), delay_us, AT_ONCE_US));
      end
    endtask

    // Sixteen armed CQs, one QP on each, one WR each, ACKed packet by packet, with every
    // memory response of engine A after 5 us. MSI writes awaiting their response are
    // sampled every cycle.
    static task test_msi_outstanding_limit();
      localparam int QPS = 16;
      int max_msi = 0;
      int max_writes = 0;
      int msi_sent = 0;
      bit stop = 0;

      tsh_ref_tests::setup_pair();
      tb_env::mem[0].latency_mean_ns = 5000;
      tb_env::mem[0].latency_jitter_pct = 0;
      for (int cq = 2; cq < NUM_CQ; cq++) begin
        for (int engine = 0; engine < 2; engine++) begin
          tb_env::fw[engine].cq_setup(cq, tsh_ref_tests::CQ_REGION + tsh_ref_tests::CQ_STRIDE * 48'(4 + cq), 4,
                                      tsh_ref_tests::MSI_REGION + 48'(64 * cq), engine == 0);
        end
      end
      tb_env::fw[0].cq_arm(tsh_ref_tests::SEND_CQ);
      tb_env::fw[1].write_ok(REG_ACK_COUNT, 32'd1);
      for (int i = 0; i < QPS; i++) begin
        connect(130 + i, 0, MTU_4096, 1, 100, 3, i);
      end

      fork
        begin
          while (!stop) begin
            tsh_ref_tests::sys.wait_cycles(1);
            if (tb_env::mem[0].msi_writes_outstanding > max_msi) begin
              max_msi = tb_env::mem[0].msi_writes_outstanding;
            end
            if (tb_env::mem[0].writes_outstanding > max_writes) begin
              max_writes = tb_env::mem[0].writes_outstanding;
            end
          end
        end
        begin
          for (int i = 0; i < QPS; i++) begin
            tsh_ref_tests::post_one(0, 130 + i, 1024, 1'b0, 0);
          end
          tsh_case_tests::finish(200.0, 20.0);
          stop = 1;
        end
      join

      foreach (tb_env::mem[0].writes[i]) begin
        if (tb_env::mem[0].writes[i].msi) begin
          msi_sent++;
        end
      end
      $display("msi_outstanding_limit: %0d MSI writes, at most %0d awaiting their response (limit %0d), at most %0d writes on AWID 0 (limit %0d)",
               msi_sent, max_msi, MAX_MSI_WRITES, max_writes, MAX_AWID0_WRITES);
      tb_env::check(msi_sent == QPS, $sformatf("%0d MSI writes for %0d armed CQs", msi_sent, QPS));
      tb_env::check(max_msi <= MAX_MSI_WRITES,
                    $sformatf("%0d MSI writes awaited their response at once, at most %0d", max_msi,
                              MAX_MSI_WRITES));
      tb_env::check(max_writes <= MAX_AWID0_WRITES,
                    $sformatf("%0d writes on AWID 0 outstanding, at most %0d", max_writes, MAX_AWID0_WRITES));
    endtask

    // Counters 10, 13 and 14 of both engines against the frames each sent since they were
    // cleared
    static task compare_frame_counters(string stage, realtime since);
      for (int engine = 0; engine < 2; engine++) begin
        int frames = 0;
        int acks = 0;
        int naks = 0;
        int sent_count;
        int ack_count;
        int nak_count;
        realtime stop_time;
        counter(engine, CNT_TX_FRAMES, sent_count);
        counter(engine, CNT_ACK_SENT, ack_count);
        counter(engine, CNT_NAK_SENT, nak_count);
        stop_time = $realtime;
        foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
          tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
          if (item.t_start >= since && item.t_start < stop_time) begin
            frames++;
            acks += item.opcode() == OP_ACK;
            naks += item.opcode() == OP_NAK;
          end
        end
        $display("ack_counter_once: %s, engine %s sent %0d frames, %0d ACKs and %0d NAKs; counters 10, 13, 14 read %0d, %0d, %0d",
                 stage, tb_env::engine_name(engine), frames, acks, naks, sent_count, ack_count, nak_count);
        tb_env::check(sent_count == frames && ack_count == acks && nak_count == naks,
                      $sformatf("%s, engine %s: counters 10, 13, 14 read %0d, %0d, %0d for %0d frames, %0d ACKs and %0d NAKs on MAC transmit",
                                stage, tb_env::engine_name(engine), sent_count, ack_count, nak_count,
                                frames, acks, naks));
      end
    endtask

    // One receive post puts one credit ACK on the wire; then traffic with loss, and a bad
    // key that draws a NAK
    static task test_ack_counter_once();
      realtime since;
      tsh_ref_tests::setup_pair();
      connect(140, 0, MTU_1024, 1, 10, 7);
      connect(141, 0, MTU_4096, 1, 40, 3);
      tsh_ref_tests::wait_us(2.0);
      since = $realtime;
      for (int engine = 0; engine < 2; engine++) begin
        clear_counter(engine, CNT_TX_FRAMES);
        clear_counter(engine, CNT_ACK_SENT);
        clear_counter(engine, CNT_NAK_SENT);
      end

      tsh_ref_tests::post_recv(1, 140, 8);
      tsh_ref_tests::wait_us(4.0);
      compare_frame_counters("after one receive post", since);

      tb_env::fabric.drop_ppm[0] = 30_000;
      for (int w = 0; w < 6; w++) begin
        tsh_ref_tests::post_one(0, 140, int'(rng.range(1, 16384)), w % 2 == 1, 32'h1400_0000 | 32'(w));
      end
      begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        wqes.push_back(tsh_ref_tests::make_wr(0, 8192, 1'b0, 0));
        wqes[0].rkey = tsh_ref_tests::BAD_RKEY;
        tsh_ref_tests::post(0, 141, wqes, resp);
      end
      tsh_case_tests::finish(400.0);
      compare_frame_counters("after traffic", since);
      tsh_ref_tests::release_qp(0, 141);
      tsh_ref_tests::release_qp(1, 141);
    endtask

    // ----------------------------------------------------------------------------------------
    // Register port

    // Writes one register at aligned + low with random strobes, then reads it at every
    // address of its word
    static task unaligned_write(int engine, bit [19:0] aligned, int low, bit [31:0] mask,
                                bit [31:0] value, inout int failures);
      tb_fw fw = tb_env::fw[engine];
      bit [3:0] strobes = 4'(rng.range(0, 15));
      bit [1:0] resp;
      bit [31:0] data;
      fw.reg_write(aligned + 20'(low), value, resp, strobes);
      if (resp != RESP_OKAY) begin
        failures++;
        tb_env::error($sformatf("write of 0x%08h at 0x%05h with strobes 0x%0h answered %0d", value,
                                aligned + 20'(low), strobes, resp));
      end
      for (int word_offset = 0; word_offset < 4; word_offset++) begin
        fw.reg_read(aligned + 20'(word_offset), data, resp);
        tb_env::check(resp == RESP_OKAY && data == (value & mask),
                      $sformatf("write of 0x%08h at 0x%05h (strobes 0x%0h): read at 0x%05h gives 0x%08h, expected 0x%08h",
                                value, aligned + 20'(low), strobes, aligned + 20'(word_offset), data, value & mask));
        if (data != (value & mask)) begin
          failures++;
        end
      end
    endtask

    // A modify command written at QP_CMD + low; an aligned RTS to ERROR then shows whether it
    // took effect, because ERROR from RESET is refused
    static task unaligned_command(int qp, int low, inout int failures);
      tb_fw fw = tb_env::fw[0];
      bit [1:0] resp;
      bit [31:0] status;
      bit [31:0] alias_status;
      int polls = 0;
      fw.reg_write(REG_QP_CMD + 20'(low), 32'h8000_0000 | (32'(QPS_RTS) << 16) | 32'(qp),
                   resp, 4'(rng.range(0, 15)));
      tb_env::check(resp == RESP_OKAY, $sformatf("QP_CMD at 0x%05h answered %0d", REG_QP_CMD + 20'(low), resp));
      do begin
        fw.read_ok(REG_QP_CMD_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      for (int word_offset = 1; word_offset < 4; word_offset++) begin
        fw.reg_read(REG_QP_CMD_STATUS + 20'(word_offset), alias_status, resp);
        tb_env::check(alias_status == status, $sformatf("QP_CMD_STATUS at 0x%05h reads 0x%08h, at 0x%05h 0x%08h",
                                                        REG_QP_CMD_STATUS + 20'(word_offset), alias_status,
                                                        REG_QP_CMD_STATUS, status));
      end
      fw.write_ok(REG_QP_CMD, 32'h8000_0000 | (32'(QPS_ERROR) << 16) | 32'(qp));
      polls = 0;
      do begin
        fw.read_ok(REG_QP_CMD_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      $display("reg_address_low_bits: QP_CMD at 0x%05h for QP %0d, then RTS to ERROR gives result %0d",
               REG_QP_CMD + 20'(low), qp, int'(status[7:4]));
      tb_env::check(status[7:4] == MOD_OK,
                    $sformatf("QP_CMD at 0x%05h did not move QP %0d to RTS: RTS to ERROR gave %0d",
                              REG_QP_CMD + 20'(low), qp, int'(status[7:4])));
      if (status[7:4] != MOD_OK) begin
        failures++;
      end
    endtask

    // Every read-write register of the port, the context window and one entry of each table,
    // written at each of the three unaligned addresses of its word with random strobes, then
    // doorbells, a counter and QP_CMD at unaligned addresses
    static task test_reg_address_low_bits();
      bit [19:0] addresses[$];
      bit [31:0] masks[$];
      bit [31:0] id;
      bit [1:0] resp;
      int failures = 0;
      tb_qp_cfg cfg = new();

      tb_env::fw[0].wait_clear_done();
      addresses = '{REG_CTRL, REG_SRC_MAC_LO, REG_SRC_MAC_HI, REG_SRC_IPV4, REG_SRC_IPV6,
                    REG_SRC_IPV6 + 4, REG_SRC_IPV6 + 8, REG_SRC_IPV6 + 12, REG_UDP_DPORT,
                    REG_VLAN, REG_DSCP, REG_DRR_QUANTUM, REG_RTO_LEAD, REG_RNR_DELAY, REG_ACK_COUNT,
                    REG_ACK_TIMER, REG_AIMD_DEC_SHIFT, REG_AIMD_INC_STEP, REG_AIMD_DEC_INTERVAL,
                    REG_AIMD_INC_INTERVAL, REG_RATE_MIN, REG_QP_CFG0, REG_QP_CFG1, REG_QP_CFG2,
                    REG_QP_CFG3, REG_QP_CFG4, REG_QP_CFG4 + 4, REG_QP_CFG4 + 8, REG_QP_CFG4 + 12,
                    REG_QP_SQ_PSN, REG_QP_RQ_PSN, REG_QP_RATE, REG_ROUTE + 32 * 5,
                    REG_ROUTE + 32 * 5 + 4, REG_ROUTE + 32 * 5 + 8, REG_ROUTE + 32 * 5 + 20,
                    REG_CQ + 32 * 9 + CQ_BASE_HI, REG_CQ + 32 * 9 + CQ_MSI_ADDR_HI,
                    REG_MR + 16 * 7 + MR_BASE_LO, REG_MR + 16 * 7 + MR_BASE_HI,
                    REG_MR + 16 * 7 + MR_LENGTH};
      masks = '{32'h0000_0005, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'h0000_0FFF,
                32'h0000_003F, 32'h0001_FFFF, 32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_000F, 32'h0000_FFFF,
                32'h0000_000F, 32'h0000_FFFF, 32'h0000_0FFF, 32'h0000_0FFF, 32'h0000_FFFF,
                32'h00FF_FFFF, 32'h0FFF_FFFF, 32'hFFFF_FFFF, 32'h0000_000F, 32'h000F_FFFF,
                32'h000F_FFFF, 32'h000F_FFFF, 32'h000F_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF,
                32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                32'h0000_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF, 32'h0000_FFFF, 32'hFFFF_FFFF};

      // Read-only words answer at every word_offset too
      for (int word_offset = 1; word_offset < 4; word_offset++) begin
        tb_env::fw[0].reg_read(REG_ID + 20'(word_offset), id, resp);
        tb_env::check(resp == RESP_OKAY && id == ID_VALUE,
                      $sformatf("ID read at 0x%05h gives 0x%08h", REG_ID + 20'(word_offset), id));
      end

      // CTRL keeps enable and the pacing base with quiesce clear. DRR_QUANTUM gets at least
      // 4,096, because a smaller value is stored as 4,096.
      foreach (addresses[i]) begin
        for (int low = 1; low < 4; low++) begin
          bit [31:0] value = rng.next();
          if (addresses[i] == REG_CTRL) begin
            value = (value & ~32'h7) | CTRL_ENABLE | CTRL_PACE_200G;
          end
          if (addresses[i] == REG_DRR_QUANTUM) begin
            value = (value & ~32'h1_FFFF) | rng.range(4096, 32'h1_FFFF);
          end
          unaligned_write(0, addresses[i], low, masks[i], value, failures);
        end
      end

      // Doorbells of a QP in RESET at each unaligned address are ignored and counted, and a
      // write at an unaligned counter address clears the counter
      begin
        bit [31:0] ignored;
        tb_env::fw[0].write_ok(REG_COUNTER + 20'(4 * CNT_DB_IGNORED), 32'h0);
        for (int low = 1; low < 4; low++) begin
          tb_env::fw[0].reg_write(REG_SQ_DOORBELL + 20'(4 * 20 + low), 32'(low), resp, 4'(rng.range(0, 15)));
          tb_env::check(resp == RESP_OKAY, $sformatf("SQ doorbell at 0x%05h answered %0d",
                                                     REG_SQ_DOORBELL + 20'(4 * 20 + low), resp));
        end
        tb_env::fw[0].read_ok(REG_COUNTER + 20'(4 * CNT_DB_IGNORED), ignored);
        $display("reg_address_low_bits: 3 doorbells of QP 20 in RESET at unaligned addresses, counter 18 reads %0d",
                 ignored);
        tb_env::check(ignored == 3, $sformatf("counter 18 reads %0d after 3 ignored doorbells, expected 3", ignored));
        tb_env::fw[0].reg_write(REG_COUNTER + 20'(4 * CNT_DB_IGNORED + 3), rng.next(), resp, 4'(rng.range(0, 15)));
        tb_env::fw[0].read_ok(REG_COUNTER + 20'(4 * CNT_DB_IGNORED), ignored);
        tb_env::check(resp == RESP_OKAY && ignored == 0,
                      $sformatf("write at 0x%05h answered %0d and left counter 18 at %0d, expected 0",
                                REG_COUNTER + 20'(4 * CNT_DB_IGNORED + 3), resp, ignored));
      end

      // Modify commands at QP_CMD + 1 to + 3, each with a valid staged configuration
      tb_env::fw[0].cq_setup(0, tsh_ref_tests::CQ_REGION, 8, tsh_ref_tests::MSI_REGION, 1'b0);
      tb_env::fw[0].cq_setup(1, tsh_ref_tests::CQ_REGION + tsh_ref_tests::CQ_STRIDE, 8,
                             tsh_ref_tests::MSI_REGION + 64, 1'b0);
      cfg.mtu_code = MTU_4096;
      cfg.sq_log2 = 8;
      cfg.rto_us = 40;
      cfg.retry_limit = 3;
      cfg.send_cq = 0;
      cfg.recv_cq = 1;
      cfg.num_paths = 1;
      cfg.dest_qp = 7;
      cfg.sq_base = tsh_ref_tests::SQ_REGION;
      tb_env::fw[0].write_ok(REG_QP_CFG0, cfg.cfg0());
      tb_env::fw[0].write_ok(REG_QP_CFG1, cfg.cfg1());
      tb_env::fw[0].write_ok(REG_QP_CFG2, 32'(cfg.sq_base[43:12]));
      tb_env::fw[0].write_ok(REG_QP_CFG3, 32'(cfg.sq_base[47:44]));
      for (int path = 0; path < 4; path++) begin
        tb_env::fw[0].write_ok(REG_QP_CFG4 + 20'(4 * path), cfg.path_word(path));
      end
      tb_env::fw[0].write_ok(REG_QP_RATE, 32'hFFFF);
      for (int low = 1; low < 4; low++) begin
        unaligned_command(6 + low, low, failures);
      end
      $display("reg_address_low_bits: %0d unaligned accesses failed", failures);
    endtask
  endclass
endpackage
