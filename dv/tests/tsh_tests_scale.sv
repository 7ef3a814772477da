// Top-level tests of failover, errors and loss recovery with many QPs
`timescale 1ps / 1ps
package tsh_tests_scale_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  class tsh_scale_tests;
    // Requirement targets
    localparam real TARGET_FAILOVER_US = 161.0;
    localparam real TARGET_LOSS_GBPS = 180.0;
    localparam real TARGET_RETX_RATIO = 1.05;
    localparam real LINE_GBPS = 200.0;

    static tsh_case_log log;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ref_failover_64": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      log = new();
      tb_hooks::add_observer(log);
      case (name)
        "ref_failover_64": test_failover_64();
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

    // Both ends of a QP from RESET to RTS at once, in the reference tests' layout
    static task connect_pair(int qp, int mtu_code, bit ipv6, int num_paths, bit gbn, int rto_us,
                             int retry_limit);
      for (int engine = 0; engine < 2; engine++) begin
        automatic int e = engine;
        fork
          begin
            tb_qp_cfg cfg = new();
            int result;
            cfg.mtu_code = mtu_code;
            cfg.ipv6 = ipv6;
            cfg.gbn = gbn;
            cfg.num_paths = num_paths;
            cfg.sq_log2 = 8;
            cfg.rto_us = rto_us;
            cfg.retry_limit = retry_limit;
            cfg.send_cq = tsh_ref_tests::SEND_CQ;
            cfg.recv_cq = tsh_ref_tests::RECV_CQ;
            cfg.dest_qp = qp;
            cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
            for (int path = 0; path < 4; path++) begin
              cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
              cfg.route[path] = (ipv6 ? 2 : 0) + (path % 2);
            end
            cfg.sq_psn = tsh_ref_tests::default_psn(e, qp);
            cfg.rq_psn = tsh_ref_tests::default_psn(1 - e, qp);
            tsh_ref_tests::fw[e].qp_modify(qp, QPS_RTS, cfg, result);
            tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: RESET to RTS gave %0d",
                                                      tb_env::engine_name(e), qp, result));
            tsh_ref_tests::cfgs[e][qp] = cfg;
          end
        join_none
      end
      wait fork;
    endtask

    static task post_recv_ok(int engine, int qp, int count);
      bit [1:0] resp;
      tsh_ref_tests::fw[engine].post_recv(qp, count, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: receive post of %0d answered %0d",
                                                 tb_env::engine_name(engine), qp, count, resp));
    endtask

    static task post_ok(int engine, int qp, tb_wqe wqes[$]);
      bit [1:0] resp;
      tsh_ref_tests::post(engine, qp, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: doorbell of %0d WRs answered %0d",
                                                 tb_env::engine_name(engine), qp, wqes.size(), resp));
    endtask

    // Payload of data packets that left an engine in a window, in Gb/s
    static function real tx_gbps(int engine, realtime from_time, realtime to_time);
      longint bytes = 0;
      for (int i = tb_env::frames[engine][TB_DIR_TX].size() - 1; i >= 0; i--) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        if (item.t_start < from_time) begin
          break;
        end
        if (item.is_data() && item.t_start < to_time) begin
          bytes += item.payload_len();
        end
      end
      return real'(bytes) * 8.0 / ((to_time - from_time) / 1000.0);
    endfunction

    // Steady payload rate at a receiving engine: unique payload between the 10% and 90%
    // points of all that arrived, which leaves out the start and the last loss's timeout
    static function real steady_gbps(int engine, output longint total_bytes);
      longint cumulative = 0;
      realtime t_low = -1;
      realtime t_high = -1;
      total_bytes = 0;
      for (int i = 0; i < tsh_ref_tests::sb.rx_first_bytes[engine].size(); i++) begin
        total_bytes += tsh_ref_tests::sb.rx_first_bytes[engine][i];
      end
      for (int i = 0; i < tsh_ref_tests::sb.rx_first_bytes[engine].size(); i++) begin
        cumulative += tsh_ref_tests::sb.rx_first_bytes[engine][i];
        if (t_low < 0 && cumulative >= total_bytes / 10) begin
          t_low = tsh_ref_tests::sb.rx_first_time[engine][i];
        end
        if (t_high < 0 && cumulative >= total_bytes - total_bytes / 10) begin
          t_high = tsh_ref_tests::sb.rx_first_time[engine][i];
        end
      end
      return t_high > t_low ? 0.8 * real'(total_bytes) * 8.0 / ((t_high - t_low) / 1000.0) : 0.0;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Tests

    // 64 QPs send at line rate on path 0 when it dies. Every QP must send on path 1 within
    // 4 RTOs plus 1 us of the moment its retransmit deadline was last set.
    static task test_failover_64();
      localparam int QPS = 64;
      localparam int FIRST_QP = 640;
      localparam int WRS = 3;
      localparam int WR_BYTES = 64 * 1024;
      localparam real RTO_US = 40.0;
      localparam real KILL_US = 100.0;
      localparam real LOAD_WINDOW_US = 20.0;
      tsh_failover_timing timings[$];
      realtime t_dead;
      real load_gbps;
      real worst_deadline_us;
      real worst_death_us;
      int over;
      int resumed = 0;
      int migrations;
      int errors;

      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_pair(FIRST_QP + i, MTU_4096, i % 2 == 1, 2, 1'b0, int'(RTO_US), 3);
        post_recv_ok(1, FIRST_QP + i, WRS);
      end
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, w % 2 == 1,
                                                32'hFA64_0000 | 32'(i * 16 + w)));
        end
        post_ok(0, FIRST_QP + i, wqes);
      end

      tsh_ref_tests::wait_us(KILL_US);
      tb_env::fabric.dead_path[0] = 1'b1;
      t_dead = $realtime;
      load_gbps = tx_gbps(0, t_dead - LOAD_WINDOW_US * 1.0e6, t_dead);
      $display("failover_64: path 0 died at %0.2f us, payload sent in the %0.0f us before it %0.1f Gb/s",
               t_dead / 1.0e6, LOAD_WINDOW_US, load_gbps);
      tsh_ref_tests::finish(3000.0);

      for (int i = 0; i < QPS; i++) begin
        tsh_failover_timing timing = new(0, FIRST_QP + i, RTO_US, t_dead);
        timing.measure(tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn, 1);
        timings.push_back(timing);
        if (timing.resumed >= 0) begin
          resumed++;
        end
      end
      over = tsh_failover_timing::report("failover_64", timings, worst_deadline_us, worst_death_us);
      $display("PERF failover64_us=%0.1f target=%0d", worst_deadline_us, int'(TARGET_FAILOVER_US));
      $display("PERF failover64_from_death_us=%0.1f", worst_death_us);
      counter(0, CNT_MIGRATION, migrations);
      counter(0, CNT_QP_ERROR, errors);

      tb_env::check(load_gbps >= 0.9 * LINE_GBPS,
                    $sformatf("payload rate before the path died was %0.1f Gb/s, not full load", load_gbps));
      tb_env::check(resumed == QPS, $sformatf("%0d of %0d QPs sent on path 1", resumed, QPS));
      foreach (timings[i]) begin
        if (timings[i].resumed >= 0) begin
          tb_env::check(timings[i].from_deadline_us() <= TARGET_FAILOVER_US,
                        $sformatf("QP %0d resumed on path 1 %0.1f us after its deadline was set, target %0.0f us",
                                  timings[i].qp, timings[i].from_deadline_us(), TARGET_FAILOVER_US));
        end
      end
      tb_env::check(migrations == QPS, $sformatf("%0d path migrations for %0d QPs", migrations, QPS));
      tb_env::check(errors == 0, $sformatf("%0d QPs moved to ERROR", errors));
    endtask
  endclass
endpackage
