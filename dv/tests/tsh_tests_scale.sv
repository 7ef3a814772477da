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
        "ref_failover_64",
        "case_slverr_16qp",
        "case_slverr_16qp_pairs",
        "case_evict_expiry",
        "case_evict_sets",
        "case_evict_sweep",
        "ref_scale_1024",
        "ref_loss_long": begin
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
        "case_slverr_16qp": test_slverr_16qp(1'b0);
        "case_slverr_16qp_pairs": test_slverr_16qp(1'b1);
        "case_evict_expiry": test_evict_expiry();
        "case_evict_sets": test_evict_sets();
        "case_evict_sweep": test_evict_sweep();
        "ref_scale_1024": test_scale_1024();
        "ref_loss_long": test_loss_long();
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
    // 4 RTOs plus 1 us of its last advancing ACK, or of its first send after that ACK when
    // the send found nothing outstanding.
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
      real worst_start_us;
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
      over = tsh_failover_timing::report("failover_64", timings, worst_start_us, worst_death_us);

      // Every frame of the latest QP, for the owner of the miss
      if (over > 0) begin
        int worst = -1;
        foreach (timings[i]) begin
          if (timings[i].resumed >= 0 &&
              (worst < 0 || timings[i].from_start_us() > timings[worst].from_start_us())) begin
            worst = i;
          end
        end
        tsh_case_tests::show_timeline("failover_64", timings[worst].qp);
      end
      $display("PERF failover64_us=%0.1f target=%0d", worst_start_us, int'(TARGET_FAILOVER_US));
      $display("PERF failover64_from_death_us=%0.1f", worst_death_us);
      counter(0, CNT_MIGRATION, migrations);
      counter(0, CNT_QP_ERROR, errors);

      tb_env::check(load_gbps >= 0.9 * LINE_GBPS,
                    $sformatf("payload rate before the path died was %0.1f Gb/s, not full load", load_gbps));
      tb_env::check(resumed == QPS, $sformatf("%0d of %0d QPs sent on path 1", resumed, QPS));
      foreach (timings[i]) begin
        if (timings[i].resumed >= 0) begin
          tb_env::check(timings[i].from_start_us() <= TARGET_FAILOVER_US,
                        $sformatf("QP %0d resumed on path 1 %0.1f us after the start of its bound, target %0.0f us",
                                  timings[i].qp, timings[i].from_start_us(), TARGET_FAILOVER_US));
        end
      end
      tb_env::check(migrations == QPS, $sformatf("%0d path migrations for %0d QPs", migrations, QPS));
      tb_env::check(errors == 0, $sformatf("%0d QPs moved to ERROR", errors));
    endtask

    // 16 QPs each post a short write and then a write-with-immediate. Every write meets an
    // error response at the responder, all within 1 us. Placement writes take 2 us, so
    // every immediate has arrived and is being written when the first error returns. No
    // QP may report its immediate received, and both ends of every QP fail.
    // Doorbells of a run of QPs, each answered OKAY
    static task ring_all(int first_qp, int count);
      for (int i = 0; i < count; i++) begin
        bit [1:0] resp;
        tsh_ref_tests::fw[0].doorbell(first_qp + i, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", first_qp + i, resp));
      end
    endtask

    static task test_slverr_16qp(bit pairs);
      localparam int QPS = 16;
      localparam int FIRST_QP = 816;
      localparam int WRITE_BYTES = 256;
      localparam int IMM_BYTES = 256;
      localparam real SPREAD_US = 1.0;
      localparam real IMM_DELAY_US = 0.4;
      realtime first_error = -1;
      realtime last_error = -1;
      realtime first_arrival = -1;
      realtime last_arrival = -1;
      int slverrs = 0;
      int errors_a;
      int errors_b;
      int naks_b;

      tb_env::mem[1].latency_mean_ns = 2000;
      tb_env::mem[1].latency_jitter_pct = 0;
      tsh_ref_tests::setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect_pair(FIRST_QP + i, MTU_4096, i % 2 == 1, 1, 1'b0, 40, 3);
        post_recv_ok(1, FIRST_QP + i, 1);
      end

      // Credit ACKs first. The sender's priority is then paused while the failing writes are
      // posted, so they leave back to back when it resumes. The write-with-immediates are
      // posted once the writes are on their way. Posted together, each immediate follows
      // its write in the same turn, and at three events a pair the responder's 24 event
      // slots fill after eight QPs, which holds the last failing writes back by one memory
      // latency.
      //
      // With pairs, each failing write and its write-with-immediate are posted together
      // under the pause, as the array posts them, and leave back to back.
      tsh_ref_tests::wait_us(5.0);
      tb_env::mac[0].pause(0);
      for (int i = 0; i < QPS; i++) begin
        tb_wqe early = tsh_ref_tests::make_wr(0, WRITE_BYTES, 1'b0, 0);
        bit [47:0] failing = early.remote_addr[47:0];
        tb_env::mem[1].slverr_add_range(failing, failing + 48'(WRITE_BYTES - 1), 1'b1);
        tsh_ref_tests::fw[0].write_wqe(FIRST_QP + i, early);
        if (pairs) begin
          tb_wqe late = tsh_ref_tests::make_wr(0, IMM_BYTES, 1'b1, 32'h5E16_0000 | 32'(i));
          tsh_ref_tests::fw[0].write_wqe(FIRST_QP + i, late);
        end
      end
      ring_all(FIRST_QP, QPS);
      tsh_ref_tests::wait_us(3.0);
      tb_env::mac[0].resume(0);
      if (!pairs) begin
        tsh_ref_tests::wait_us(IMM_DELAY_US);
        for (int i = 0; i < QPS; i++) begin
          tb_wqe late = tsh_ref_tests::make_wr(0, IMM_BYTES, 1'b1, 32'h5E16_0000 | 32'(i));
          tsh_ref_tests::fw[0].write_wqe(FIRST_QP + i, late);
        end
        ring_all(FIRST_QP, QPS);
      end
      tsh_ref_tests::finish(400.0);

      foreach (tb_env::mem[1].writes[i]) begin
        tb_mem_write write = tb_env::mem[1].writes[i];
        if (write.slverr_injected && write.done) begin
          slverrs++;
          if (first_error < 0 || write.b_time < first_error) begin
            first_error = write.b_time;
          end
          if (write.b_time > last_error) begin
            last_error = write.b_time;
          end
        end
      end
      // The failing writes' own spread at the responder, which the errors cannot undercut
      for (int i = 0; i < QPS; i++) begin
        realtime arrival = tsh_ref_tests::first_on_path(1, TB_DIR_RX, FIRST_QP + i, -1, 0,
                                                        int'(tsh_ref_tests::cfgs[0][FIRST_QP + i].sq_psn));
        if (first_arrival < 0 || arrival < first_arrival) begin
          first_arrival = arrival;
        end
        if (arrival > last_arrival) begin
          last_arrival = arrival;
        end
      end
      $display("slverr_16qp: %0d error responses from %0.3f to %0.3f us, failing writes reached the responder from %0.3f to %0.3f us",
               slverrs, first_error / 1.0e6, last_error / 1.0e6, first_arrival / 1.0e6, last_arrival / 1.0e6);
      tb_env::check(slverrs == QPS, $sformatf("%0d error responses for %0d failing writes", slverrs, QPS));
      tb_env::check(slverrs > 0 && (last_error - first_error) / 1.0e6 <= SPREAD_US,
                    $sformatf("error responses spread over %0.3f us, the case needs them within %0.1f us (the failing writes reached the responder over %0.3f us)",
                              (last_error - first_error) / 1.0e6, SPREAD_US,
                              (last_arrival - first_arrival) / 1.0e6));

      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        bit [23:0] first_psn = tsh_ref_tests::cfgs[0][qp].sq_psn;
        realtime immediate = tsh_ref_tests::first_on_path(1, TB_DIR_RX, qp, -1, 0, int'(24'(first_psn + 24'd1)));
        $display("slverr_16qp: QP %0d write reached the responder at %0.3f us, the immediate at %0.3f us",
                 qp, tsh_ref_tests::first_on_path(1, TB_DIR_RX, qp, -1, 0, int'(first_psn)) / 1.0e6,
                 immediate / 1.0e6);
        tb_env::check(immediate >= 0 && immediate < first_error,
                      $sformatf("QP %0d: the immediate reached the responder at %0.3f us, not before the first error response",
                                qp, immediate / 1.0e6));
        $display("slverr_16qp: QP %0d sender %0d ok, %0d remote operation error, %0d flushed; responder %0d ok and %0d failed receive CQEs, %0d QP error CQEs",
                 qp, model().count_status(0, qp, ST_OK), model().count_status(0, qp, ST_REMOTE_OP_ERR),
                 model().count_status(0, qp, ST_FLUSHED), log.count(1, qp, CQE_WRITE_IMM_RECV, ST_OK),
                 log.count(1, qp, CQE_WRITE_IMM_RECV, -1) - log.count(1, qp, CQE_WRITE_IMM_RECV, ST_OK),
                 log.count(1, qp, CQE_QP_ERROR, -1));
        tb_env::check(log.count(1, qp, CQE_WRITE_IMM_RECV, ST_OK) == 0,
                      $sformatf("QP %0d: the responder reported the write-with-immediate received ok after the earlier write failed",
                                qp));
        tb_env::check(model().count_status(0, qp, ST_REMOTE_OP_ERR) == 1 &&
                      model().count_status(0, qp, ST_FLUSHED) == 1,
                      $sformatf("QP %0d: send completions were not a remote operation error and a flush", qp));
        tb_env::check(log.count(1, qp, CQE_QP_ERROR, -1) == 1 && log.count(0, qp, CQE_QP_ERROR, -1) == 1,
                      $sformatf("QP %0d: %0d QP error CQEs at the sender and %0d at the responder, expected 1 each",
                                qp, log.count(0, qp, CQE_QP_ERROR, -1), log.count(1, qp, CQE_QP_ERROR, -1)));
      end
      counter(0, CNT_QP_ERROR, errors_a);
      counter(1, CNT_QP_ERROR, errors_b);
      counter(1, CNT_NAK_SENT, naks_b);
      tb_env::check(errors_a == QPS && errors_b == QPS,
                    $sformatf("%0d QPs moved to ERROR at the sender and %0d at the responder, expected %0d",
                              errors_a, errors_b, QPS));
      tb_env::check(naks_b >= QPS, $sformatf("the responder sent %0d NAKs for %0d failed writes", naks_b, QPS));
      for (int i = 0; i < QPS; i++) begin
        tsh_ref_tests::release_qp(0, FIRST_QP + i);
        tsh_ref_tests::release_qp(1, FIRST_QP + i);
      end
    endtask

    // 384 QPs, twelve times the context cache, send in waves while their short RTOs expire.
    // The last packet of every WR loses its first copy and 2% of all data is lost, so the
    // timer wheel and ACK processing touch contexts that the sends keep pushing out of the
    // cache. QP numbers are spread over the whole range.
    static task test_evict_expiry();
      localparam int QPS = 384;
      localparam int WAVES = 4;
      localparam int MAX_BYTES = 8192;
      int qps[$];
      int expiries;
      int resent;
      int migrations;
      int errors;

      tsh_ref_tests::setup_pair(12, 12);
      for (int i = 0; i < QPS; i++) begin
        int qp = (i * 37 + 5) % 1024;
        int rto_us = int'(tsh_ref_tests::rng.range(6, 20));
        connect_pair(qp, int'(tsh_ref_tests::rng.range(0, 2)), i % 2 == 1, 2, i % 8 == 7, rto_us, 7);
        post_recv_ok(1, qp, WAVES);
        qps.push_back(qp);
      end
      tb_env::fabric.drop_ppm[0] = 20_000;

      // Each wave visits the QPs in a new order, with a pause that lets some RTOs run out
      for (int wave = 0; wave < WAVES; wave++) begin
        qps.shuffle();
        foreach (qps[i]) begin
          tb_wqe wqes[$];
          tsh_ref_qp q;
          tsh_ref_wr wr;
          wqes.push_back(tsh_ref_tests::make_wr(0, int'(tsh_ref_tests::rng.range(0, MAX_BYTES)),
                                                tsh_ref_tests::rng.range(0, 1) == 1,
                                                32'hE0C0_0000 | 32'(qps[i] * 16 + wave), 1'b1));
          post_ok(0, qps[i], wqes);
          q = model().find_qp(0, qps[i]);
          wr = q.sends[q.sends.size() - 1];
          tsh_ref_tests::faults.drop(0, qps[i], wr.last_psn, 1);
        end
        tsh_ref_tests::wait_us(real'(tsh_ref_tests::rng.range(3, 15)));
      end
      tsh_ref_tests::finish(2000.0);

      counter(0, CNT_RTO_EXPIRY, expiries);
      counter(0, CNT_TX_RETX_PKTS, resent);
      counter(0, CNT_MIGRATION, migrations);
      counter(0, CNT_QP_ERROR, errors);
      $display("evict_expiry: %0d timer expiries, %0d packets resent, %0d migrations, %0d data frames lost",
               expiries, resent, migrations, tb_env::fabric.dropped(0));
      tb_env::check(tsh_ref_tests::faults.dropped == QPS * WAVES,
                    $sformatf("%0d of %0d last packets lost on purpose", tsh_ref_tests::faults.dropped,
                              QPS * WAVES));
      tb_env::check(expiries >= QPS, $sformatf("%0d timer expiries for %0d QPs that each lost a tail",
                                               expiries, QPS));
      tb_env::check(errors == 0, $sformatf("%0d QPs moved to ERROR", errors));
    endtask

    // Sets of 36 to 96 QPs, a little over the cache's 32 lines, send short writes in rounds.
    // With this few QPs a line reaches the end of the cache at about the time its own
    // timer or ACK comes back, which the 384 QPs of case_evict_expiry pass far too quickly.
    // Half of the writes lose their last packet's first copy, and 2% of all data is lost.
    static task test_evict_sets();
      localparam int QPS = 192;
      localparam int RTO_US = 10;
      localparam int SET_SIZES[8] = '{36, 40, 44, 48, 56, 64, 80, 96};
      localparam int ROUNDS = 3;
      localparam int MAX_BYTES = 4096;
      int qps[$];
      int planned = 0;
      int expiries;
      int migrations;
      int errors;

      tsh_ref_tests::setup_pair(12, 12);
      for (int i = 0; i < QPS; i++) begin
        int qp = (i * 37 + 5) % 1024;
        connect_pair(qp, int'(tsh_ref_tests::rng.range(0, 2)), i % 2 == 1, 2, i % 8 == 7, RTO_US, 7);
        qps.push_back(qp);
      end
      tb_env::fabric.drop_ppm[0] = 20_000;

      foreach (SET_SIZES[k]) begin
        qps.shuffle();
        $display("evict_sets: set of %0d QPs from %0.2f us", SET_SIZES[k], $realtime / 1.0e6);
        for (int round = 0; round < ROUNDS; round++) begin
          for (int i = 0; i < SET_SIZES[k]; i++) begin
            tb_wqe wqes[$];
            tsh_ref_qp q;
            wqes.push_back(tsh_ref_tests::make_wr(0, int'(tsh_ref_tests::rng.range(0, MAX_BYTES)), 1'b0, 0,
                                                  1'b1));
            post_ok(0, qps[i], wqes);
            if (tsh_ref_tests::rng.range(0, 1) == 1) begin
              q = model().find_qp(0, qps[i]);
              tsh_ref_tests::faults.drop(0, qps[i], q.sends[q.sends.size() - 1].last_psn, 1);
              planned++;
            end
          end
          tsh_ref_tests::wait_us(real'(tsh_ref_tests::rng.range(2, 10)));
        end
        tsh_ref_tests::wait_us(25.0);
      end

      tsh_ref_tests::finish(1000.0);

      counter(0, CNT_RTO_EXPIRY, expiries);
      counter(0, CNT_MIGRATION, migrations);
      counter(0, CNT_QP_ERROR, errors);
      $display("evict_sets: %0d timer expiries, %0d migrations, %0d data frames lost, %0d of them on purpose",
               expiries, migrations, tb_env::fabric.dropped(0), planned);
      tb_env::check(tsh_ref_tests::faults.dropped == planned,
                    $sformatf("%0d of %0d last packets lost on purpose", tsh_ref_tests::faults.dropped,
                              planned));
      tb_env::check(expiries > 0, "no timer expiry");
      tb_env::check(errors == 0, $sformatf("%0d QPs moved to ERROR", errors));
    endtask

    // In each step two groups of QPs lose the first copy of a one-packet write, so the
    // RTO visits of each group come together a known time after its sends, and a burst of
    // short writes over a pool of other QPs thrashes the context cache around that time.
    // The burst start moves against the visits by a fixed step over a span much wider than
    // a wheel bucket, so the thrash pushes a group's lines out as they are visited in some
    // of the steps whatever the exact timing of the visit. Both engines run the sweep at
    // once, each with QPs of its own.
    static task test_evict_sweep();
      localparam int STEPS = 32;
      localparam int GROUP = 12;
      localparam int TIMERS = 2 * GROUP;
      localparam int POOL = 64;
      localparam int RTO_US = 10;
      localparam int MAX_BYTES = 1024;
      localparam int POOL_BYTES = 512;
      localparam real GROUP_GAP_US = 0.75;
      localparam real FIRST_OFFSET_US = -4.0;
      localparam real OFFSET_STEP_US = 0.15;
      localparam int PER_ENGINE = TIMERS + POOL;
      int timer_qps[2][TIMERS];
      int pool_qps[2][$];
      bit [23:0] lost_psn[2][STEPS][TIMERS];
      realtime sent[2][STEPS][TIMERS];
      int unsent[2];
      int late[2];
      real worst_us[2];
      int expiries[2];
      int migrations[2];
      int errors[2];

      tsh_ref_tests::setup_pair(12, 12);
      for (int i = 0; i < 2 * PER_ENGINE; i++) begin
        int qp = (i * 37 + 11) % 1024;
        int engine = i / PER_ENGINE;
        int index = i % PER_ENGINE;
        connect_pair(qp, int'(tsh_ref_tests::rng.range(0, 2)), i % 2 == 1, 2, 1'b0, RTO_US, 3);
        if (index < TIMERS) begin
          timer_qps[engine][index] = qp;
        end else begin
          pool_qps[engine].push_back(qp);
        end
      end

      for (int engine = 0; engine < 2; engine++) begin
        automatic int e = engine;
        fork
          for (int step = 0; step < STEPS; step++) begin
            real offset_us = FIRST_OFFSET_US + OFFSET_STEP_US * real'(step);
            realtime last_sent = 0;
            realtime thrash_start;

            // Two timer groups, every packet lost once. The timer QPs of one step have
            // recovered before the next, so each step reuses them.
            for (int i = 0; i < TIMERS; i++) begin
              tb_wqe wqes[$];
              int qp = timer_qps[e][i];
              if (i == GROUP) begin
                tsh_ref_tests::wait_us(GROUP_GAP_US);
              end
              lost_psn[e][step][i] = model().find_qp(e, qp).next_psn;
              tsh_ref_tests::faults.drop(e, qp, lost_psn[e][step][i], 1);
              wqes.push_back(tsh_ref_tests::make_wr(e, int'(tsh_ref_tests::rng.range(1, MAX_BYTES)), 1'b0, 0,
                                                    1'b1));
              post_ok(e, qp, wqes);
            end
            for (int i = 0; i < TIMERS; i++) begin
              int qp = timer_qps[e][i];
              real limit = tsh_ref_tests::sys.now_ns() + 20_000.0;
              sent[e][step][i] = -1;
              while (sent[e][step][i] < 0 && tsh_ref_tests::sys.now_ns() < limit) begin
                sent[e][step][i] = tsh_ref_tests::first_on_path(e, TB_DIR_TX, qp, -1, 0, int'(lost_psn[e][step][i]));
                if (sent[e][step][i] < 0) begin
                  tsh_ref_tests::sys.wait_cycles(24);
                end
              end
              tb_env::check(sent[e][step][i] >= 0, $sformatf("engine %s QP %0d sent nothing within 20 us",
                                                             tb_env::engine_name(e), qp));
              if (sent[e][step][i] > last_sent) begin
                last_sent = sent[e][step][i];
              end
            end

            // Thrash burst at the swept offset from the last send's deadline less RTO_LEAD
            thrash_start = last_sent + (real'(RTO_US) - tsh_ref_tests::RTO_LEAD_US + offset_us) * 1.0e6;
            if (thrash_start > $realtime) begin
              tsh_ref_tests::wait_us((thrash_start - $realtime) / 1.0e6);
            end
            $display("evict_sweep: engine %s step %0d, last timer packet at %0.3f us, burst from %0.3f us (offset %0.2f us)",
                     tb_env::engine_name(e), step, last_sent / 1.0e6, $realtime / 1.0e6, offset_us);
            pool_qps[e].shuffle();
            for (int i = 0; i < POOL; i++) begin
              tb_wqe wqes[$];
              wqes.push_back(tsh_ref_tests::make_wr(e, int'(tsh_ref_tests::rng.range(0, POOL_BYTES)), 1'b0, 0,
                                                    1'b1));
              post_ok(e, pool_qps[e][i], wqes);
            end

            // The pool's own visits come RTO_LEAD before their deadlines and must be over
            // before the next groups are sent, or they stir the cache in its quiet spell.
            tsh_ref_tests::wait_us(real'(RTO_US) + 2.0);
          end
        join_none
      end
      wait fork;

      tsh_ref_tests::finish(1000.0);

      // Resend of every lost packet against its deadline, the send plus RTO, since nothing
      // was outstanding before it
      for (int engine = 0; engine < 2; engine++) begin
        worst_us[engine] = -1.0e9;
        for (int step = 0; step < STEPS; step++) begin
          for (int i = 0; i < TIMERS; i++) begin
            int qp = timer_qps[engine][i];
            realtime deadline = sent[engine][step][i] + real'(RTO_US) * 1.0e6;
            realtime resent = tsh_ref_tests::first_on_path(engine, TB_DIR_TX, qp, -1, sent[engine][step][i] + 1.0,
                                                           int'(lost_psn[engine][step][i]));
            if (resent < 0) begin
              unsent[engine]++;
              continue;
            end
            if ((resent - deadline) / 1.0e6 > worst_us[engine]) begin
              worst_us[engine] = (resent - deadline) / 1.0e6;
            end
            if (resent > deadline) begin
              late[engine]++;
              $display("evict_sweep: engine %s QP %0d sent at %0.3f us, resent at %0.3f us, %0.3f us past its deadline",
                       tb_env::engine_name(engine), qp, sent[engine][step][i] / 1.0e6, resent / 1.0e6,
                       (resent - deadline) / 1.0e6);
            end
          end
        end
        counter(engine, CNT_RTO_EXPIRY, expiries[engine]);
        counter(engine, CNT_MIGRATION, migrations[engine]);
        counter(engine, CNT_QP_ERROR, errors[engine]);
        $display("evict_sweep: engine %s %0d timer expiries, %0d migrations, latest resend %0.3f us from its deadline",
                 tb_env::engine_name(engine), expiries[engine], migrations[engine], worst_us[engine]);
        tb_env::check(unsent[engine] == 0, $sformatf("engine %s: %0d of %0d lost packets never resent",
                                                     tb_env::engine_name(engine), unsent[engine], STEPS * TIMERS));
        tb_env::check(late[engine] == 0, $sformatf("engine %s: %0d lost packets resent after their deadline",
                                                   tb_env::engine_name(engine), late[engine]));
        tb_env::check(expiries[engine] >= STEPS * TIMERS,
                      $sformatf("engine %s: %0d timer expiries for %0d lost packets", tb_env::engine_name(engine),
                                expiries[engine], STEPS * TIMERS));
        tb_env::check(migrations[engine] == 0, $sformatf("engine %s: %0d path migrations",
                                                         tb_env::engine_name(engine), migrations[engine]));
        tb_env::check(errors[engine] == 0, $sformatf("engine %s: %0d QPs moved to ERROR",
                                                     tb_env::engine_name(engine), errors[engine]));
      end
      tb_env::check(tsh_ref_tests::faults.dropped == 2 * STEPS * TIMERS,
                    $sformatf("%0d of %0d packets lost on purpose", tsh_ref_tests::faults.dropped,
                              2 * STEPS * TIMERS));
    endtask

    // Every QP is open at once on two paths and posts a few small writes and
    // write-with-immediates, and every fourth QP sends back as well. Both directions lose 1%
    // of their data frames and mark 1% of all frames with ECN. Each sender may resend at most
    // 1.05 data frames of its selective QPs per frame of theirs lost.
    static task test_scale_1024();
      localparam int QPS = 1024;
      localparam int MAX_WRS = 3;
      localparam int MAX_BYTES = 6144;
      tb_wqe wqes[2][QPS][$];
      int imms[2][QPS];
      real gbps[2];
      longint bytes[2];
      int errors[2];
      int marked;

      tsh_ref_tests::setup_pair(12, 12);
      for (int qp = 0; qp < QPS; qp++) begin
        connect_pair(qp, int'(tsh_ref_tests::rng.range(0, 2)), qp % 3 == 0, 2, qp % 16 == 5, 40, 3);
      end

      // Messages and the receive slots their immediates need
      for (int qp = 0; qp < QPS; qp++) begin
        for (int engine = 0; engine < 2; engine++) begin
          int count = engine == 0 ? int'(tsh_ref_tests::rng.range(1, MAX_WRS)) :
                      qp % 4 == 0 ? int'(tsh_ref_tests::rng.range(1, 2)) : 0;
          for (int w = 0; w < count; w++) begin
            bit imm = tsh_ref_tests::rng.range(0, 1) == 1;
            wqes[engine][qp].push_back(tsh_ref_tests::make_wr(engine, int'(tsh_ref_tests::rng.range(0, MAX_BYTES)),
                                                               imm, 32'h5CA1_0000 | 32'(qp * 8 + engine * 4 + w),
                                                               1'b1));
            imms[engine][qp] += imm ? 1 : 0;
          end
          if (imms[engine][qp] > 0) begin
            post_recv_ok(1 - engine, qp, imms[engine][qp]);
          end
        end
      end

      for (int direction = 0; direction < 2; direction++) begin
        tb_env::fabric.drop_ppm[direction] = 10_000;
        tb_env::fabric.ecn_ppm[direction] = 10_000;
      end
      for (int qp = 0; qp < QPS; qp++) begin
        for (int engine = 0; engine < 2; engine++) begin
          if (wqes[engine][qp].size() > 0) begin
            post_ok(engine, qp, wqes[engine][qp]);
          end
        end
      end
      tsh_ref_tests::finish(4000.0);

      for (int engine = 0; engine < 2; engine++) begin
        gbps[engine] = steady_gbps(engine, bytes[engine]);
        counter(engine, CNT_QP_ERROR, errors[engine]);
      end
      counter(1, CNT_RX_ECN, marked);
      $display("PERF scale1024_payload_gbps=%0.1f", gbps[1]);
      $display("scale_1024: A to B %0d payload bytes at %0.1f Gb/s, B to A %0d bytes at %0.1f Gb/s",
               bytes[1], gbps[1], bytes[0], gbps[0]);
      $display("scale_1024: %0d and %0d data frames lost, %0d and %0d resent, %0d ECN marks counted at B",
               tb_env::fabric.dropped(0), tb_env::fabric.dropped(1), tsh_ref_tests::sb.tx_repeats[0],
               tsh_ref_tests::sb.tx_repeats[1], marked);
      tb_env::check(tb_env::fabric.dropped(0) > 0 && tb_env::fabric.dropped(1) > 0,
                    "a direction lost no data frame");
      tb_env::check(marked > 0, "engine B counted no ECN-marked frame");
      tb_env::check(errors[0] == 0 && errors[1] == 0,
                    $sformatf("%0d and %0d QPs moved to ERROR", errors[0], errors[1]));

      // Resend ratio of each sender. The target is for selective recovery. A go-back-N
      // partner drops every packet behind a gap, so those QPs resend more by design and
      // are counted apart.
      for (int engine = 0; engine < 2; engine++) begin
        int gbn_lost;
        int gbn_resent;
        int lost;
        int resent;
        real ratio;
        count_gbn_frames(engine, gbn_lost, gbn_resent);
        lost = tb_env::fabric.dropped(engine) - gbn_lost;
        resent = tsh_ref_tests::sb.tx_repeats[engine] - gbn_resent;
        ratio = lost > 0 ? real'(resent) / real'(lost) : 0.0;
        $display("scale_1024: engine %s go-back-N QPs lost %0d data frames and resent %0d",
                 tb_env::engine_name(engine), gbn_lost, gbn_resent);
        $display("PERF scale1024_retx_ratio_%s=%0.3f target=%0.2f", tb_env::engine_name(engine), ratio,
                 TARGET_RETX_RATIO);
        tb_env::check(ratio <= TARGET_RETX_RATIO,
                      $sformatf("engine %s resent %0d data frames of selective QPs for %0d lost, ratio %0.3f, target %0.2f",
                                tb_env::engine_name(engine), resent, lost, ratio, TARGET_RETX_RATIO));
        if (ratio > TARGET_RETX_RATIO) begin
          show_needless_resends(engine);
        end
      end
    endtask

    // Data frames of the go-back-N QPs of test_scale_1024 that the fabric lost, and the
    // copies that the sender sent more than once
    static function void count_gbn_frames(int engine, output int lost, output int resent);
      int sent[longint];
      int copies = 0;
      int arrived = 0;
      foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        longint key = (longint'(item.dest_qp()) << 24) | longint'(item.psn());
        if (item.has_transport() && item.is_data() && item.dest_qp() % 16 == 5) begin
          copies++;
          sent[key] = 1;
        end
      end
      foreach (tb_env::frames[1 - engine][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1 - engine][TB_DIR_RX][i];
        if (item.has_transport() && item.is_data() && !item.corrupted && !item.tuser && item.dest_qp() % 16 == 5) begin
          arrived++;
        end
      end
      lost = copies - arrived;
      resent = copies - sent.num();
    endfunction

    // Resends of packets whose earlier copy had already reached the partner, for the owner
    // of a missed resend ratio
    static function void show_needless_resends(int engine);
      realtime arrived[longint];
      int copies[longint];
      int shown = 0;
      int needless = 0;
      foreach (tb_env::frames[1 - engine][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1 - engine][TB_DIR_RX][i];
        longint key = (longint'(item.dest_qp()) << 24) | longint'(item.psn());
        if (item.has_transport() && item.is_data() && !item.corrupted && !item.tuser && !arrived.exists(key)) begin
          arrived[key] = item.t_end;
        end
      end
      foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        longint key = (longint'(item.dest_qp()) << 24) | longint'(item.psn());
        if (!item.has_transport() || !item.is_data()) begin
          continue;
        end
        copies[key] = copies.exists(key) ? copies[key] + 1 : 1;
        if (copies[key] > 1 && arrived.exists(key) && arrived[key] < item.t_start) begin
          needless++;
          if (shown < 8) begin
            $display("scale_1024: engine %s resent QP %0d PSN %0d (copy %0d) at %0.2f us, %0.2f us after its first copy reached the partner",
                     tb_env::engine_name(engine), item.dest_qp(), item.psn(), copies[key], item.t_start / 1.0e6,
                     (item.t_start - arrived[key]) / 1.0e6);
            shown++;
          end
        end
      end
      $display("scale_1024: engine %s sent %0d resends of packets the partner already had", tb_env::engine_name(engine),
               needless);
    endfunction

    // The stimulus of ref_loss_perf (16 QPs, 64 KB write-with-immediates, 10 us round trip,
    // 1% data loss), run long enough to lose at least 500 data frames. The resend ratio
    // counts every data frame that reached MAC transmit again, also one an ACK had covered.
    static task test_loss_long();
      localparam int QPS = 16;
      localparam int FIRST_QP = 900;
      localparam int WR_BYTES = 64 * 1024;
      localparam int MIN_LOST = 500;
      int wrs_per_qp = 224;
      bit [47:0] sources[QPS];
      real gbps;
      longint delivered;
      real ratio;
      int lost;
      int resent;

      void'($value$plusargs("LOSS_WRS_PER_QP=%d", wrs_per_qp));

      // Frames, memory logs and captures would hold gigabytes; the checks need none of them
      tb_env::keep_frames = 0;
      for (int engine = 0; engine < 2; engine++) begin
        tsh_ref_tests::mem[engine].keep_log = 0;
      end
      tb_env::fabric.set_delay(0, 5000.0);
      tb_env::fabric.set_delay(1, 5000.0);
      tsh_ref_tests::setup_pair(12, 12);
      for (int i = 0; i < QPS; i++) begin
        connect_pair(FIRST_QP + i, MTU_4096, 1'b0, 2, 1'b0, 40, 3);
        post_recv_ok(1, FIRST_QP + i, wrs_per_qp);
      end
      tb_env::fabric.drop_ppm[0] = 10_000;

      // One source buffer per QP; every WR has a destination of its own
      for (int i = 0; i < QPS; i++) begin
        tb_wqe first = tsh_ref_tests::make_wr(0, WR_BYTES, 1'b1, 32'h1066_0000 | 32'(i * 256));
        tb_wqe wqes[$];
        sources[i] = first.local_addr[47:0];
        wqes.push_back(first);
        for (int w = 1; w < wrs_per_qp; w++) begin
          tb_wqe wqe = new();
          bit [47:0] dst = tsh_ref_tests::next_dst[1] + 48'(REF_GUARD_BYTES);
          tsh_ref_tests::next_dst[1] = tsh_ref_tests::round_up_4k(dst + 48'(WR_BYTES + REF_GUARD_BYTES)) + 48'h1000;
          wqe.opcode = WR_WRITE_IMM;
          wqe.imm = 32'h1066_0000 | 32'(i * 256 + w);
          wqe.local_addr = 64'(sources[i]);
          wqe.remote_addr = 64'(dst);
          wqe.rkey = tsh_ref_tests::RKEY;
          wqe.length = 32'(WR_BYTES);
          wqes.push_back(wqe);
        end
        post_ok(0, FIRST_QP + i, wqes);
      end
      tsh_ref_tests::finish(20_000.0);

      gbps = steady_gbps(1, delivered);
      lost = tb_env::fabric.dropped(0);
      resent = tsh_ref_tests::sb.tx_repeats[0];
      ratio = lost > 0 ? real'(resent) / real'(lost) : 0.0;
      $display("PERF loss_long_payload_gbps=%0.1f target=%0d", gbps, int'(TARGET_LOSS_GBPS));
      $display("PERF loss_long_retx_ratio=%0.3f target=%0.2f", ratio, TARGET_RETX_RATIO);
      $display("loss_long: %0d data frames lost, %0d resent, %0d sent in all, %0d payload bytes delivered",
               lost, resent, tsh_ref_tests::sb.tx_data_frames[0], delivered);
      tb_env::check(lost >= MIN_LOST, $sformatf("%0d data frames lost, the measurement needs %0d", lost, MIN_LOST));
      tb_env::check(gbps >= TARGET_LOSS_GBPS, $sformatf("payload rate %0.1f Gb/s under 1%% loss, target %0.0f",
                                                        gbps, TARGET_LOSS_GBPS));
      tb_env::check(ratio <= TARGET_RETX_RATIO, $sformatf("%0d frames resent for %0d lost, ratio %0.3f, target %0.2f",
                                                          resent, lost, ratio, TARGET_RETX_RATIO));
    endtask
  endclass
endpackage
