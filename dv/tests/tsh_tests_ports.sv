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
        "ack_pause_priority": begin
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

  endclass
endpackage
