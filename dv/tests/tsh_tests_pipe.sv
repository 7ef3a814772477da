// Top-level tests of single-packet WRs through the scheduler, chosen with +TEST=sched_<name>
`timescale 1ps / 1ps
package tsh_tests_pipe_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;

  // Every WQE read lies inside the send ring of a QP that firmware opened on that engine
  class tsh_pipe_ring_check extends tb_observer;
    int reads[2];
    int beats[2];

    virtual function void mem_read(int engine, tb_mem_read read);
      tb_fw firmware = tb_env::fw[engine];
      bit [47:0] last;
      bit in_ring = 0;
      if (read.id != 0) begin
        return;
      end
      reads[engine]++;
      beats[engine] += read.beats;
      last = read.addr + 48'(read.beats * BEAT_BYTES) - 1;
      foreach (firmware.sq_base[qp]) begin
        bit [47:0] base = firmware.sq_base[qp];
        bit [47:0] ring_end = base + (48'(WQE_BYTES) << firmware.sq_log2[qp]) - 1;
        if (read.addr >= base && last <= ring_end) begin
          in_ring = 1;
          break;
        end
      end
      if (!in_ring) begin
        tb_env::error($sformatf("engine %s: WQE read of %0d beats at 0x%012h lies outside every send ring",
                                tb_env::engine_name(engine), read.beats, read.addr));
      end
    endfunction
  endclass

  // New data of each QP leaves in PSN order at its engine, and a packet below the next new
  // PSN is a resend. Two ops of one QP overlapped by mistake show up here first.
  class tsh_pipe_psn_order extends tb_observer;
    bit [23:0] next_psn[longint];
    tb_qp_cfg opened[longint];
    int first_copies;
    int resends;
    int faults;

    virtual function void frame(int engine, int dir, tb_frame captured);
      tsh_ref_qp q;
      longint key;
      bit [23:0] ahead;
      if (dir != TB_DIR_TX || !captured.has_transport() || !captured.is_data()) begin
        return;
      end
      q = tsh_ref_tests::model.find_qp(engine, captured.dest_qp());
      if (q == null) begin
        return;
      end
      key = (longint'(engine) << 32) | longint'(captured.dest_qp());
      if (!opened.exists(key) || opened[key] != q.cfg) begin
        opened[key] = q.cfg;
        next_psn[key] = q.cfg.sq_psn;
      end
      ahead = 24'(captured.psn() - next_psn[key]);
      if (ahead == 0) begin
        first_copies++;
        next_psn[key] = 24'(next_psn[key] + 24'd1);
      end else if (ahead[23]) begin
        resends++;
      end else begin
        faults++;
        tb_env::error($sformatf("engine %s QP %0d sent new PSN %0d while PSN %0d had not been sent",
                                tb_env::engine_name(engine), captured.dest_qp(), captured.psn(),
                                next_psn[key]));
        next_psn[key] = 24'(captured.psn() + 24'd1);
      end
    endfunction
  endclass

  class tsh_pipe_tests;
    localparam real CYCLES_PER_US = 480.0;
    localparam real US = 1.0e6;
    localparam int FRAME_OVERHEAD_BYTES = 82;
    localparam bit [15:0] NOT_PACED = 16'hFFFF;
    localparam real LINE_SHARE_TARGET = 0.95;
    localparam int MAX_WQE_READS = 8;
    localparam int MAX_PAYLOAD_READS = 16;
    localparam int CNT_CONTROL_DROPS = 22;

    static tb_fw fw[2];
    static tb_memory mem[2];
    static tb_sys sys;
    static tb_rng rng;
    static tb_wire_meter meter;
    static tsh_pipe_ring_check ring_check;
    static tsh_pipe_psn_order psn_order;

    // Port samples of engine A's outstanding reads, one per cycle once traffic starts
    static bit sampling;
    static realtime trace_start;
    static byte unsigned wqe_reads[$];
    static byte unsigned payload_reads[$];

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "sched_perf_imm_1k",
        "sched_perf_write_1k",
        "sched_one_qp_small",
        "sched_small_wr_mix": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      start();
      case (name)
        "sched_perf_imm_1k": test_perf_1k(1'b1);
        "sched_perf_write_1k": test_perf_1k(1'b0);
        "sched_one_qp_small": test_one_qp_small();
        "sched_small_wr_mix": test_small_wr_mix();
        default: begin
        end
      endcase
      tb_env::check(ring_check.reads[0] > 0, "engine A made no WQE read");
      tb_env::check(psn_order.first_copies > 0 && psn_order.faults == 0,
                    $sformatf("%0d new packets in PSN order and %0d out of it", psn_order.first_copies,
                              psn_order.faults));
      $display("SCHED PSN order: %0d new packets in order, %0d resends", psn_order.first_copies,
               psn_order.resends);
      $display("SCHED WQE reads: %0d at engine A in %0d beats, %0d at engine B in %0d beats",
               ring_check.reads[0], ring_check.beats[0], ring_check.reads[1], ring_check.beats[1]);
      tsh_ref_tests::sb.final_check();
    endtask

    static function void start();
      tsh_ref_tests::start();
      for (int engine = 0; engine < 2; engine++) begin
        fw[engine] = tb_env::fw[engine];
        mem[engine] = tb_env::mem[engine];
      end
      sys = tb_env::sys;
      rng = new(tb_env::seed ^ 64'h919E_0001);
      meter = new(0);
      tb_hooks::add_observer(meter);
      ring_check = new();
      tb_hooks::add_observer(ring_check);
      psn_order = new();
      tb_hooks::add_observer(psn_order);
      tb_env::keep_frames = 0;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Set-up

    // One end of a QP from RESET to RTS
    static task connect(int engine, int qp, int mtu_code, bit ipv6, int prio, int sq_log2,
                        bit [23:0] sq_psn, bit [23:0] rq_psn);
      tb_qp_cfg cfg = new();
      int result;
      cfg.mtu_code = mtu_code;
      cfg.ipv6 = ipv6;
      cfg.prio = prio;
      cfg.num_paths = 2;
      cfg.sq_log2 = sq_log2;
      cfg.rto_us = 40;
      cfg.retry_limit = 3;
      cfg.send_cq = tsh_ref_tests::SEND_CQ;
      cfg.recv_cq = tsh_ref_tests::RECV_CQ;
      cfg.dest_qp = qp;
      cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
      for (int path = 0; path < 4; path++) begin
        cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
        cfg.route[path] = (ipv6 ? 2 : 0) + (path % 2);
      end
      cfg.sq_psn = sq_psn;
      cfg.rq_psn = rq_psn;
      cfg.rate = NOT_PACED;
      fw[engine].qp_modify(qp, QPS_RTS, cfg, result);
      tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: RESET to RTS gave %0d",
                                                tb_env::engine_name(engine), qp, result));
      tsh_ref_tests::cfgs[engine][qp] = cfg;
    endtask

    static task connect_pair(int qp, int mtu_code, bit ipv6, int prio, int sq_log2,
                             bit [23:0] psn_offset = 0);
      bit [23:0] psn_a = 24'(tsh_ref_tests::default_psn(0, qp) + psn_offset);
      bit [23:0] psn_b = 24'(tsh_ref_tests::default_psn(1, qp) + psn_offset);
      connect(1, qp, mtu_code, ipv6, prio, sq_log2, psn_b, psn_a);
      connect(0, qp, mtu_code, ipv6, prio, sq_log2, psn_a, psn_b);
    endtask

    static task post_recv(int engine, int qp, int count);
      bit [1:0] resp;
      fw[engine].post_recv(qp, count, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: receive post of %0d answered %0d",
                                                 tb_env::engine_name(engine), qp, count, resp));
    endtask

    static task post(int engine, int qp, tb_wqe wqes[$]);
      bit [1:0] resp;
      tsh_ref_tests::post(engine, qp, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: doorbell of %0d WRs answered %0d",
                                                 tb_env::engine_name(engine), qp, wqes.size(), resp));
    endtask

    static function tb_wqe make_wr(int engine, int qp, int length, bit imm, int index,
                                   bit unaligned = 0);
      return tsh_ref_tests::make_wr(engine, length, imm,
                                    imm ? 32'h51_000000 | 32'(qp << 12) | 32'(index & 12'hFFF) : 0,
                                    unaligned);
    endfunction

    static function real line_payload_gbps(int mtu);
      return 200.0 * real'(mtu) / real'(mtu + FRAME_OVERHEAD_BYTES + WIRE_OVERHEAD_BYTES);
    endfunction

    static function real to_us(realtime value);
      return value / US;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Measurement

    static task start_sampling();
      sampling = 1;
      trace_start = -1;
      wqe_reads.delete();
      payload_reads.delete();
      fork
        while (sampling) begin
          sys.wait_cycles(1);
          if (meter.frame_start.size() > 0) begin
            if (trace_start < 0) begin
              trace_start = $realtime;
            end
            wqe_reads.push_back(8'(mem[0].reads_outstanding[0]));
            payload_reads.push_back(8'(mem[0].reads_outstanding[1]));
          end
        end
      join_none
    endtask

    // Window from 10% to 90% of engine A's first-copy payload, by frame start
    static function bit steady_window(longint total, output realtime from, output realtime stop);
      longint cumulative = 0;
      from = -1;
      stop = -1;
      foreach (meter.frame_start[i]) begin
        if (!meter.frame_is_data[i] || meter.frame_is_repeat[i]) begin
          continue;
        end
        cumulative += meter.frame_payload[i];
        if (from < 0 && cumulative >= total / 10) begin
          from = meter.frame_start[i];
        end
        if (stop < 0 && cumulative >= total * 9 / 10) begin
          stop = meter.frame_start[i];
        end
      end
      return from >= 0 && stop > from;
    endfunction

    // First-copy payload and first copies in the window
    static function void window_traffic(realtime from, realtime stop, output longint bytes,
                                        output int frames, output int repeats);
      bytes = 0;
      frames = 0;
      repeats = 0;
      foreach (meter.frame_start[i]) begin
        if (meter.frame_is_data[i] && meter.frame_start[i] >= from && meter.frame_start[i] < stop) begin
          if (meter.frame_is_repeat[i]) begin
            repeats++;
          end else begin
            bytes += meter.frame_payload[i];
            frames++;
          end
        end
      end
    endfunction

    static function void print_reads(string what, realtime from, realtime stop);
      longint samples = 0;
      longint wqe_sum = 0;
      longint wqe_full = 0;
      longint payload_sum = 0;
      longint payload_full = 0;
      foreach (wqe_reads[i]) begin
        realtime at = trace_start + i * CLOCK_PERIOD_PS;
        if (at >= from && at < stop) begin
          samples++;
          wqe_sum += wqe_reads[i];
          payload_sum += payload_reads[i];
          wqe_full += wqe_reads[i] >= MAX_WQE_READS;
          payload_full += payload_reads[i] >= MAX_PAYLOAD_READS;
        end
      end
      $display("SCHED %s reads in the window: WQE %0.1f outstanding on average, 8 in %0.1f%% of cycles; payload %0.1f on average, 16 in %0.1f%% of cycles",
               what, samples > 0 ? real'(wqe_sum) / real'(samples) : 0.0,
               samples > 0 ? 100.0 * real'(wqe_full) / real'(samples) : 0.0,
               samples > 0 ? real'(payload_sum) / real'(samples) : 0.0,
               samples > 0 ? 100.0 * real'(payload_full) / real'(samples) : 0.0);
    endfunction

    static task print_counters(string what);
      bit [31:0] resent;
      bit [31:0] full_drops;
      bit [31:0] duplicates;
      bit [31:0] expiries;
      bit [31:0] control_drops;
      fw[0].counter_read(CNT_TX_RETX_PKTS, resent);
      fw[0].counter_read(CNT_RTO_EXPIRY, expiries);
      fw[1].counter_read(CNT_RX_DROP_FULL, full_drops);
      fw[1].counter_read(CNT_RX_DUPLICATE, duplicates);
      fw[1].counter_read(CNT_CONTROL_DROPS, control_drops);
      $display("SCHED %s counters: engine A resent %0d packets after %0d expiries, engine B dropped %0d frames for a full receive buffer, %0d duplicates and %0d ACK or NAK frames for a full control queue",
               what, resent, expiries, full_drops, duplicates, control_drops);
    endtask

    // Every WR of the QP completed with success at the sender, and its write-with-immediates
    // at the receiver
    static function void expect_done(int engine, int qp, int wrs, int imms);
      tsh_ref_qp receiver = tsh_ref_tests::model.find_qp(1 - engine, qp);
      int good = tsh_ref_tests::model.count_status(engine, qp, ST_OK);
      tb_env::check(good == wrs, $sformatf("engine %s QP %0d: %0d of %0d WRs completed with success",
                                           tb_env::engine_name(engine), qp, good, wrs));
      tb_env::check(receiver != null && receiver.recv_completed == imms,
                    $sformatf("engine %s QP %0d: %0d of %0d receive completions written",
                              tb_env::engine_name(1 - engine), qp,
                              receiver == null ? -1 : receiver.recv_completed, imms));
    endfunction

    // ----------------------------------------------------------------------------------------
    // Line rate with 1 KB WRs

    // 64 QPs at MTU 1,024, each WR one full packet, 1 us memory latency without jitter and
    // no loss. The rate is engine A's first-copy payload between 10% and 90% of the total,
    // against 95% of what the line carries at MTU 1,024, as sched_perf_mtu1024 takes it.
    // Every WR, its receive slot and both CQEs are posted and reserved before the first
    // doorbell, so neither firmware's polling nor a credit ACK can hold a QP back, and each
    // QP has all 64 of its WRs in its ring from the start.
    static task test_perf_1k(bit imm);
      localparam int QPS = 64;
      localparam int FIRST_QP = 100;
      localparam int WRS = 64;
      localparam int WR_BYTES = 1024;
      localparam int SQ_LOG2 = 8;
      localparam int CQ_LOG2 = 13;
      string what = imm ? "perf_imm_1k" : "perf_write_1k";
      real target = LINE_SHARE_TARGET * line_payload_gbps(WR_BYTES);
      longint total = longint'(QPS) * WRS * WR_BYTES;
      realtime from;
      realtime stop;
      longint bytes;
      int frames;
      int repeats;
      real gbps;
      real wr_rate;

      for (int engine = 0; engine < 2; engine++) begin
        mem[engine].latency_mean_ns = 1000;
        mem[engine].latency_jitter_pct = 0;
      end
      tsh_ref_tests::setup_pair(CQ_LOG2, CQ_LOG2);
      for (int q = 0; q < QPS; q++) begin
        connect_pair(FIRST_QP + q, MTU_1024, 1'b0, 0, SQ_LOG2);
      end
      if (imm) begin
        for (int q = 0; q < QPS; q++) begin
          post_recv(1, FIRST_QP + q, WRS);
        end
      end

      start_sampling();
      for (int q = 0; q < QPS; q++) begin
        tb_wqe wqes[$];
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(make_wr(0, FIRST_QP + q, WR_BYTES, imm, w));
        end
        post(0, FIRST_QP + q, wqes);
      end
      tsh_ref_tests::finish(2000.0);
      sampling = 0;

      for (int q = 0; q < QPS; q++) begin
        expect_done(0, FIRST_QP + q, WRS, imm ? WRS : 0);
      end
      tb_env::check(tsh_ref_tests::sb.cq_written[0][tsh_ref_tests::SEND_CQ] == QPS * WRS &&
                    tsh_ref_tests::sb.cq_written[1][tsh_ref_tests::RECV_CQ] == (imm ? QPS * WRS : 0),
                    $sformatf("%0d send and %0d receive CQEs written, expected %0d and %0d",
                              tsh_ref_tests::sb.cq_written[0][tsh_ref_tests::SEND_CQ],
                              tsh_ref_tests::sb.cq_written[1][tsh_ref_tests::RECV_CQ], QPS * WRS,
                              imm ? QPS * WRS : 0));

      if (!steady_window(total, from, stop)) begin
        tb_env::error("throughput window not reached");
        return;
      end
      window_traffic(from, stop, bytes, frames, repeats);
      gbps = real'(bytes) * 8.0 / ((stop - from) / 1000.0);
      wr_rate = real'(frames) / to_us(stop - from);
      $display("PERF %s qps=%0d wr_bytes=%0d payload_gbps=%0.1f wrs_per_us=%0.1f line_payload_gbps=%0.1f target=%0.1f",
               what, QPS, WR_BYTES, gbps, wr_rate, line_payload_gbps(WR_BYTES), target);
      $display("SCHED %s window=%0.1f..%0.1f us, %0d first copies and %0d resends in it", what,
               to_us(from), to_us(stop), frames, repeats);
      print_reads(what, from, stop);
      print_counters(what);
      tb_env::check(gbps >= target, $sformatf("payload rate %0.1f Gb/s with 1 KB %s, under %0.1f (95%% of the line's %0.1f at MTU 1,024)",
                                              gbps, imm ? "write-with-immediates" : "writes",
                                              target, line_payload_gbps(WR_BYTES)));
    endtask

    // ----------------------------------------------------------------------------------------
    // One QP

    // One QP's 1 KB write-with-immediates back to back, with 1 us memory latency. Only one op
    // of a QP runs at a time, so this shows a QP's own rate. No figure is set for it.
    static task test_one_qp_small();
      localparam int QP = 17;
      localparam int WRS = 512;
      localparam int WR_BYTES = 1024;
      localparam int SQ_LOG2 = 10;
      localparam int CQ_LOG2 = 11;
      realtime from;
      realtime stop;
      longint bytes;
      int frames;
      int repeats;
      real gbps;
      tb_wqe wqes[$];

      for (int engine = 0; engine < 2; engine++) begin
        mem[engine].latency_mean_ns = 1000;
        mem[engine].latency_jitter_pct = 0;
      end
      tsh_ref_tests::setup_pair(CQ_LOG2, CQ_LOG2);
      connect_pair(QP, MTU_1024, 1'b0, 0, SQ_LOG2);
      post_recv(1, QP, WRS);
      start_sampling();
      for (int w = 0; w < WRS; w++) begin
        wqes.push_back(make_wr(0, QP, WR_BYTES, 1'b1, w));
      end
      post(0, QP, wqes);
      tsh_ref_tests::finish(2000.0);
      sampling = 0;

      expect_done(0, QP, WRS, WRS);
      tb_env::check(tsh_ref_tests::sb.cq_written[0][tsh_ref_tests::SEND_CQ] == WRS &&
                    tsh_ref_tests::sb.cq_written[1][tsh_ref_tests::RECV_CQ] == WRS,
                    $sformatf("%0d send and %0d receive CQEs written, expected %0d each",
                              tsh_ref_tests::sb.cq_written[0][tsh_ref_tests::SEND_CQ],
                              tsh_ref_tests::sb.cq_written[1][tsh_ref_tests::RECV_CQ], WRS));
      if (!steady_window(longint'(WRS) * WR_BYTES, from, stop)) begin
        tb_env::error("throughput window not reached");
        return;
      end
      window_traffic(from, stop, bytes, frames, repeats);
      gbps = real'(bytes) * 8.0 / ((stop - from) / 1000.0);
      $display("PERF one_qp_small qp=%0d wr_bytes=%0d payload_gbps=%0.1f wrs_per_us=%0.2f target=none",
               QP, WR_BYTES, gbps, real'(frames) / to_us(stop - from));
      $display("SCHED one_qp_small window=%0.1f..%0.1f us, %0d first copies and %0d resends in it",
               to_us(from), to_us(stop), frames, repeats);
      print_reads("one_qp_small", from, stop);
    endtask

    // ----------------------------------------------------------------------------------------
    // Random small WRs

    // WRs of 64 bytes to 2 KB on 256 QPs
    static function int small_length(int mtu);
      if (rng.chance_pct(80)) begin
        return int'(rng.range(64, mtu < 2048 ? mtu : 1024));
      end
      return int'(rng.range(1025, 2048));
    endfunction

    // 256 QPs of MTU 1,024 and 2,048, four priorities, IPv4 and IPv6, send writes and
    // write-with-immediates of 64 bytes to 2 KB from engine A, and every fifth QP also from
    // engine B. WRs are posted in doorbells of 1 to 4 at random times, each after its receive
    // slots, so doorbells keep landing on QPs whose ops are in flight. Meanwhile XOFF pulses
    // hit priorities 0 to 3 at both MACs, and the memories answer after 0.3 to 1.1 us with
    // ready and valid gaps. One QP with a long backlog is moved to ERROR by firmware while
    // it sends, reset once its flush is done, and opened again at both ends to carry new WRs.
    // Another has a WQE in the middle of its ring that reads back with SLVERR.
    static task test_small_wr_mix();
      localparam int QPS = 256;
      localparam int FIRST_QP = 512;
      localparam int FAILED = FIRST_QP + 6;
      localparam int FAILED_WRS = 48;
      localparam int BAD_WQE_QP = FIRST_QP + 9;
      localparam int BAD_WQE_WRS = 16;
      localparam int BAD_WQE_POSITION = 5;
      localparam int REOPEN_WRS = 16;
      localparam int SQ_LOG2 = 8;
      localparam int CQ_LOG2 = 14;
      localparam int SENDS_BEFORE_ERROR = 8;
      localparam int LEFT_AT_ERROR = 12;
      localparam real FLUSH_LIMIT_US = 200.0;
      localparam real RECV_LIMIT_US = 200.0;
      localparam real ERROR_LIMIT_US = 3000.0;
      localparam int MIN_PAUSES = 20;
      tb_wqe plan[2][int][$];
      int planned[2][int];
      int planned_imms[2][int];
      int pending[$];
      int loss_ppm = 0;
      bit traffic_on = 1;
      bit error_finished = 0;
      int pauses = 0;
      int paused_at_b = 0;
      realtime error_written = -1;
      realtime error_done = -1;
      realtime flush_done = -1;
      int late_frames = 0;
      int good_before = 0;
      int firmware_status = 0;
      int flushed_status = 0;
      int out_of_order = 0;
      tsh_ref_qp failed_qp;
      bit [47:0] bad_slot;
      realtime from;
      realtime stop;
      longint bytes;
      int frames;
      int repeats;
      longint total = 0;

      void'($value$plusargs("MIX_LOSS_PPM=%d", loss_ppm));
      for (int engine = 0; engine < 2; engine++) begin
        mem[engine].latency_mean_ns = 700;
        mem[engine].latency_jitter_pct = 57;
        mem[engine].ready_pct = '{70, 75, 70};
        mem[engine].rvalid_pct = 85;
        mem[engine].bvalid_pct = 85;
      end
      tb_env::fabric.drop_ppm[0] = loss_ppm;
      tsh_ref_tests::setup_pair(CQ_LOG2, CQ_LOG2);
      for (int q = 0; q < QPS; q++) begin
        connect_pair(FIRST_QP + q, q % 2 == 0 ? MTU_1024 : MTU_2048, q % 3 == 2, q % 4, SQ_LOG2);
      end

      // The plan: every WR of every QP, drawn before any is posted
      for (int q = 0; q < QPS; q++) begin
        int qp = FIRST_QP + q;
        int mtu = q % 2 == 0 ? 1024 : 2048;
        for (int engine = 0; engine < 2; engine++) begin
          int count = engine == 0 ? int'(rng.range(6, 14)) : (q % 5 == 0 ? int'(rng.range(4, 8)) : 0);
          if (engine == 0 && qp == FAILED) begin
            count = FAILED_WRS;
          end
          if (engine == 0 && qp == BAD_WQE_QP) begin
            count = BAD_WQE_WRS;
          end
          planned[engine][qp] = 0;
          planned_imms[engine][qp] = 0;
          for (int w = 0; w < count; w++) begin
            int length = small_length(mtu);
            bit imm = rng.chance_pct(50);
            plan[engine][qp].push_back(make_wr(engine, qp, length, imm, w, rng.chance_pct(25)));
            planned[engine][qp]++;
            planned_imms[engine][qp] += imm;
            total += engine == 0 ? length : 0;
          end
        end
      end

      // The failed QP's whole backlog goes first, in one doorbell, and so does that of a QP
      // whose sixth WQE cannot be read. Later doorbells on either would race the engine's
      // move to ERROR, which the model cannot see in time.
      post_recv(1, FAILED, planned_imms[0][FAILED]);
      post(0, FAILED, plan[0][FAILED]);
      bad_slot = tsh_ref_tests::cfgs[0][BAD_WQE_QP].sq_base + 48'(BAD_WQE_POSITION * WQE_BYTES);
      mem[0].slverr_add_range(bad_slot, bad_slot + 48'(WQE_BYTES - 1), 1'b0);
      post_recv(1, BAD_WQE_QP, planned_imms[0][BAD_WQE_QP]);
      post(0, BAD_WQE_QP, plan[0][BAD_WQE_QP]);
      start_sampling();

      fork
        // Doorbells of 1 to 4 WRs on random QPs, each after its receive slots
        begin
          for (int q = 0; q < QPS; q++) begin
            for (int engine = 0; engine < 2; engine++) begin
              if (planned[engine][FIRST_QP + q] > 0 && FIRST_QP + q != FAILED &&
                  FIRST_QP + q != BAD_WQE_QP) begin
                pending.push_back(engine * 4096 + FIRST_QP + q);
              end
            end
          end
          while (pending.size() > 0) begin
            int pick = int'(rng.range(0, pending.size() - 1));
            int engine = pending[pick] / 4096;
            int qp = pending[pick] % 4096;
            int count = int'(rng.range(1, 4));
            int imms = 0;
            tb_wqe batch[$];
            while (count > 0 && plan[engine][qp].size() > 0) begin
              tb_wqe wqe = plan[engine][qp].pop_front();
              imms += wqe.opcode == WR_WRITE_IMM;
              batch.push_back(wqe);
              count--;
            end
            if (imms > 0) begin
              post_recv(1 - engine, qp, imms);
            end
            post(engine, qp, batch);
            if (plan[engine][qp].size() == 0) begin
              pending.delete(pick);
            end
            sys.wait_cycles(int'(rng.range(0, 160)));
          end
        end

        // Firmware moves the failed QP to ERROR while it still has a backlog
        begin
          failed_qp = tsh_ref_tests::model.find_qp(0, FAILED);
          while (!(failed_qp.send_next >= SENDS_BEFORE_ERROR &&
                   failed_qp.sends.size() - failed_qp.send_next >= LEFT_AT_ERROR) &&
                 failed_qp.send_next < failed_qp.sends.size() &&
                 sys.now_ns() < ERROR_LIMIT_US * 1000.0) begin
            sys.wait_cycles(24);
          end
          tb_env::check(failed_qp.send_next >= SENDS_BEFORE_ERROR &&
                        failed_qp.sends.size() - failed_qp.send_next >= LEFT_AT_ERROR,
                        $sformatf("QP %0d had %0d of %0d WRs completed when it was to be moved to ERROR",
                                  FAILED, failed_qp.send_next, failed_qp.sends.size()));
          error_flow(FAILED, failed_qp, REOPEN_WRS, FLUSH_LIMIT_US, RECV_LIMIT_US, error_written,
                     error_done, flush_done);
          error_finished = 1;
        end

        // Firmware takes completions every 2 us, as it would
        begin
          while (traffic_on) begin
            tsh_ref_tests::poll_all();
            sys.wait_cycles(960);
          end
        end

        // XOFF pulses of 0.2 to 4 us every 1 to 12 us, on priorities 0 to 3
        begin
          while (traffic_on) begin
            int prio = int'(rng.range(0, 3));
            int engine = rng.chance_pct(75) ? 0 : 1;
            sys.wait_cycles(int'(rng.range(480, 5760)));
            if (!traffic_on) begin
              break;
            end
            tb_env::mac[engine].pause(prio);
            sys.wait_cycles(int'(rng.range(96, 1920)));
            tb_env::mac[engine].resume(prio);
            pauses++;
            paused_at_b += engine;
          end
        end

        // Pulses and polls end once every WR is posted and the failed QP is open again
        begin
          while (pending.size() > 0 || !error_finished) begin
            sys.wait_cycles(48);
          end
          tsh_ref_tests::wait_us(20.0);
          traffic_on = 0;
        end
      join
      for (int engine = 0; engine < 2; engine++) begin
        for (int prio = 0; prio < NUM_PRIO; prio++) begin
          tb_env::mac[engine].resume(prio);
        end
      end
      tsh_ref_tests::finish(2000.0);
      sampling = 0;

      // Every other QP completed all of its traffic, in both directions
      for (int q = 0; q < QPS; q++) begin
        int qp = FIRST_QP + q;
        if (qp == FAILED || qp == BAD_WQE_QP) begin
          continue;
        end
        for (int engine = 0; engine < 2; engine++) begin
          if (planned[engine][qp] > 0) begin
            expect_done(engine, qp, planned[engine][qp], planned_imms[engine][qp]);
          end
        end
      end
      if (flush_done >= 0) begin
        expect_done(0, FAILED, REOPEN_WRS, tsh_ref_tests::model.find_qp(1, FAILED).recv_posted);
      end

      // The QP with the unreadable WQE: that WR fails with status 1, and the scoreboard holds
      // the WRs around it to the error rules
      tb_env::check(tsh_ref_tests::model.count_status(0, BAD_WQE_QP, ST_LOCAL_READ_ERR) == 1 &&
                    tsh_ref_tests::model.find_qp(0, BAD_WQE_QP).send_next == BAD_WQE_WRS,
                    $sformatf("QP %0d: %0d of %0d WRs completed, %0d with status 1, expected exactly one",
                              BAD_WQE_QP, tsh_ref_tests::model.find_qp(0, BAD_WQE_QP).send_next,
                              BAD_WQE_WRS,
                              tsh_ref_tests::model.count_status(0, BAD_WQE_QP, ST_LOCAL_READ_ERR)));

      // The flushed QP: successes, one completion with status 8 at the oldest WR left, then
      // status 6 for every later WR, in ring order, and no packet after the move
      foreach (failed_qp.sends[i]) begin
        bit [7:0] status = failed_qp.sends[i].send_status;
        if (!failed_qp.sends[i].send_done) begin
          continue;
        end
        if (status == ST_OK && firmware_status == 0 && flushed_status == 0) begin
          good_before++;
        end else if (status == ST_FIRMWARE && firmware_status == 0 && flushed_status == 0) begin
          firmware_status++;
        end else if (status == ST_FLUSHED && firmware_status == 1) begin
          flushed_status++;
        end else begin
          out_of_order++;
        end
      end
      tb_env::check(failed_qp.send_next == FAILED_WRS && firmware_status == 1 && out_of_order == 0 &&
                    good_before + 1 + flushed_status == FAILED_WRS,
                    $sformatf("QP %0d after its move to ERROR: %0d of %0d WRs completed, %0d with success, then %0d with status 8 and %0d with status 6, %0d out of that order",
                              FAILED, failed_qp.send_next, FAILED_WRS, good_before, firmware_status,
                              flushed_status, out_of_order));
      foreach (meter.frame_start[i]) begin
        if (meter.frame_is_data[i] && meter.frame_qp[i] == FAILED && meter.frame_start[i] > error_done &&
            (flush_done < 0 || meter.frame_start[i] < flush_done)) begin
          late_frames++;
        end
      end
      tb_env::check(error_done >= 0 && late_frames == 0,
                    $sformatf("QP %0d sent %0d data packets after its move to ERROR was done", FAILED,
                              late_frames));
      tb_env::check(tb_env::mac[0].xoff_violations == 0 && tb_env::mac[1].xoff_violations == 0,
                    $sformatf("%0d and %0d frames started after the pause reaction time",
                              tb_env::mac[0].xoff_violations, tb_env::mac[1].xoff_violations));
      tb_env::check(pauses >= MIN_PAUSES, $sformatf("only %0d XOFF pulses during the traffic", pauses));

      $display("SCHED small_wr_mix QP %0d: moved to ERROR at %0.1f us with %0d WRs completed, %0d with status 8 and %0d with status 6, flush done and opened again by %0.1f us",
               FAILED, to_us(error_written), good_before, firmware_status, flushed_status,
               to_us(flush_done));
      $display("SCHED small_wr_mix %0d XOFF pulses (%0d at engine B), loss %0d ppm, %0d frames dropped by the fabric",
               pauses, paused_at_b, loss_ppm, tb_env::fabric.dropped(0));
      if (steady_window(total, from, stop)) begin
        window_traffic(from, stop, bytes, frames, repeats);
        $display("PERF small_wr_mix payload_gbps=%0.1f wrs_per_us=%0.1f window=%0.1f..%0.1f us resends=%0d target=none",
                 real'(bytes) * 8.0 / ((stop - from) / 1000.0), real'(frames) / to_us(stop - from),
                 to_us(from), to_us(stop), repeats);
        print_reads("small_wr_mix", from, stop);
      end
      print_counters("small_wr_mix");
    endtask

    // Firmware's move of a sending QP to ERROR, its flush, the partner's reset and both ends
    // opened again with a fresh PSN range and new WRs
    static task error_flow(int qp, tsh_ref_qp failed_qp, int reopen_wrs, real flush_limit_us,
                           real recv_limit_us, output realtime error_written,
                           output realtime error_done, output realtime flush_done);
      localparam bit [23:0] REOPEN_PSN_OFFSET = 24'h40_0000;
      int result;
      realtime deadline;
      tsh_ref_qp partner;
      tb_wqe wqes[$];
      int imms = 0;
      real partner_wait_us = 0.0;

      void'($value$plusargs("MIX_PARTNER_RESET_WAIT_US=%f", partner_wait_us));
      error_written = $realtime;
      fw[0].qp_modify(qp, QPS_ERROR, null, result);
      error_done = $realtime;
      flush_done = -1;
      tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", qp, result));

      // Flush completions and the QP error entry
      deadline = $realtime + flush_limit_us * US;
      while (!(failed_qp.done() && failed_qp.error_cqes == 1) && $realtime < deadline) begin
        tsh_ref_tests::poll_all();
        sys.wait_cycles(240);
      end
      tb_env::check(failed_qp.done() && failed_qp.error_cqes == 1,
                    $sformatf("QP %0d: %0d of %0d completions and %0d error entries %0.0f us after the move to ERROR",
                              qp, failed_qp.send_next, failed_qp.sends.size(), failed_qp.error_cqes,
                              flush_limit_us));
      if (!failed_qp.done()) begin
        return;
      end
      tsh_ref_tests::release_qp(0, qp);

      // The partner writes every receive completion it owes before its own reset
      partner = tsh_ref_tests::model.find_qp(1, qp);
      deadline = $realtime + recv_limit_us * US;
      while ($realtime < deadline) begin
        int owed = 0;
        for (int i = partner.recv_next; i < partner.recvs.size(); i++) begin
          owed += partner.recvs[i].recv_required;
        end
        if (owed == 0) begin
          break;
        end
        tsh_ref_tests::poll_all();
        sys.wait_cycles(240);
      end
      // Partner reset, at once or after a wait
      fw[1].qp_modify(qp, QPS_ERROR, null, result);
      tb_env::check(result == MOD_OK, $sformatf("partner QP %0d: RTS to ERROR gave %0d", qp, result));
      if (partner_wait_us > 0.0) begin
        tsh_ref_tests::wait_us(partner_wait_us);
      end
      tsh_ref_tests::release_qp(1, qp);

      // Opened again, with PSNs far from the old ones
      connect_pair(qp, MTU_1024, 1'b0, 2, 8, REOPEN_PSN_OFFSET);
      for (int w = 0; w < reopen_wrs; w++) begin
        bit imm = w % 2 == 0;
        wqes.push_back(make_wr(0, qp, int'(rng.range(64, 2048)), imm, 256 + w));
        imms += imm;
      end
      post_recv(1, qp, imms);
      post(0, qp, wqes);
      flush_done = $realtime;
    endtask
  endclass
endpackage
