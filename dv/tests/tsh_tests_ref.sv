// Top-level tests checked by the reference model, chosen with +TEST=ref_<name>
`timescale 1ps / 1ps
package tsh_tests_ref_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;

  // Faults aimed at single frames: a chosen data packet copy, the next ACK, or a path
  class tsh_ref_faults extends tb_observer;
    int drop_engine[$];
    int drop_qp[$];
    bit [23:0] drop_psn[$];
    int drop_copy[$];
    int copies[longint];
    int dropped;

    // Losing an ACK, armed when a chosen data packet copy is sent
    int arm_engine = -1;
    int arm_qp;
    bit [23:0] arm_psn;
    int arm_copy;
    int ack_engine = -1;
    int ack_qp;
    int acks_to_lose;
    int acks_lost;

    // Killing a path when a chosen packet reaches the responder
    int kill_engine = -1;
    int kill_qp;
    bit [23:0] kill_psn;
    int kill_path;
    realtime kill_time = -1;

    function longint key(int engine, int qp, bit [23:0] psn);
      return (longint'(engine) << 40) | (longint'(qp) << 24) | longint'(psn);
    endfunction

    function void drop(int engine, int qp, bit [23:0] psn, int copy);
      drop_engine.push_back(engine);
      drop_qp.push_back(qp);
      drop_psn.push_back(psn);
      drop_copy.push_back(copy);
    endfunction

    function int copies_sent(int engine, int qp, bit [23:0] psn);
      longint index = key(engine, qp, psn);
      return copies.exists(index) ? copies[index] : 0;
    endfunction

    virtual function void frame(int engine, int dir, tb_frame captured);
      longint index;
      if (!captured.has_transport()) begin
        return;
      end
      index = key(engine, captured.dest_qp(), captured.psn());

      // The fabric takes this frame right after the callbacks, so a drop set now hits it
      if (dir == TB_DIR_TX && captured.is_data()) begin
        copies[index] = copies_sent(engine, captured.dest_qp(), captured.psn()) + 1;
        foreach (drop_engine[i]) begin
          if (drop_engine[i] == engine && drop_qp[i] == captured.dest_qp() &&
              drop_psn[i] == captured.psn() && drop_copy[i] == copies[index]) begin
            tb_env::fabric.drop_next_data[engine]++;
            dropped++;
          end
        end
        if (arm_engine == engine && arm_qp == captured.dest_qp() && arm_psn == captured.psn() &&
            arm_copy == copies[index]) begin
          ack_engine = 1 - engine;
          ack_qp = arm_qp;
          acks_to_lose = 1;
          arm_engine = -1;
        end
      end

      // The fabric has no drop for control frames, so the ACK arrives with a MAC error
      if (dir == TB_DIR_TX && captured.opcode() == OP_ACK && engine == ack_engine &&
          captured.dest_qp() == ack_qp && acks_to_lose > 0) begin
        captured.tuser = 1'b1;
        acks_to_lose--;
        acks_lost++;
      end

      if (dir == TB_DIR_RX && captured.is_data() && engine == kill_engine &&
          captured.dest_qp() == kill_qp && captured.psn() == kill_psn && kill_time < 0) begin
        tb_env::fabric.dead_path[kill_path] = 1'b1;
        kill_time = $realtime;
      end
    endfunction
  endclass

  class tsh_ref_tests;
    // Identities and the host memory map, the same on both engines
    localparam bit [47:0] MAC_A = 48'h02_00_00_00_10_0A;
    localparam bit [47:0] MAC_B = 48'h02_00_00_00_10_0B;
    localparam bit [31:0] IPV4_A = 32'h0A00_0102;
    localparam bit [31:0] IPV4_B = 32'h0A00_0202;
    localparam bit [127:0] IPV6_A = 128'hFD00_0000_0000_0000_0000_0000_0002_0001;
    localparam bit [127:0] IPV6_B = 128'hFD00_0000_0000_0000_0000_0000_0002_0002;
    localparam bit [47:0] SQ_REGION = 48'h1_0000_0000;
    localparam bit [47:0] SQ_STRIDE = 48'h4_0000;
    localparam bit [47:0] CQ_REGION = 48'h2_0000_0000;
    localparam bit [47:0] CQ_STRIDE = 48'h10_0000;
    localparam bit [47:0] MSI_REGION = 48'h3_0000_0000;
    localparam bit [47:0] SRC_REGION = 48'h8000_0000;
    localparam bit [47:0] DST_REGION = 48'h2_4000_0000;
    localparam bit [31:0] MR_BYTES = 32'h4000_0000;
    localparam int MR_INDEX = 8'h31;
    localparam bit [31:0] RKEY = 32'h0000_0031;
    localparam bit [31:0] BAD_RKEY = 32'h0000_0131;
    localparam int SEND_CQ = 0;
    localparam int RECV_CQ = 1;
    localparam bit [15:0] SPORT_BASE = 16'hC101;
    localparam int POLL_CYCLES = 480;
    localparam real CYCLES_PER_US = 480.0;

    // Requirement targets
    localparam real TARGET_LOSS_GBPS = 180.0;
    localparam real TARGET_RETX_RATIO = 1.05;
    localparam real TARGET_FAILOVER_US = 161.0;

    // Specification timing used as bounds
    localparam real ACK_TIMER_US = 2.0;
    localparam real RTO_LEAD_US = 3.0;

    static tsh_ref_model model;
    static tsh_scoreboard sb;
    static tsh_ref_faults faults;
    static tb_fw fw[2];
    static tb_memory mem[2];
    static tb_sys sys;
    static tb_rng rng;
    static tb_qp_cfg cfgs[2][int];
    static bit [47:0] next_src[2];
    static bit [47:0] next_dst[2];
    static int fill_count;

    static task run(string name, output bit known);
      known = 1;
      case (name)
        "ref_one_qp_1mib",
        "ref_mixed_qps",
        "ref_loss_perf",
        "ref_failover",
        "ref_psn_wrap_loss",
        "ref_imm_before_loss_migrate",
        "ref_lost_ack_retx",
        "ref_last_path_exhausted",
        "ref_late_write_ack",
        "ref_bad_key",
        "ref_slverr_write",
        "ref_recv_credit",
        "ref_cq_small",
        "ref_duplicates",
        "ref_local_errors",
        "ref_fw_error": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      start();
      case (name)
        "ref_one_qp_1mib": test_one_qp_1mib();
        "ref_mixed_qps": test_mixed_qps();
        "ref_loss_perf": test_loss_perf();
        "ref_failover": test_failover();
        "ref_psn_wrap_loss": test_psn_wrap_loss();
        "ref_imm_before_loss_migrate": test_imm_before_loss_migrate();
        "ref_lost_ack_retx": test_lost_ack_retx();
        "ref_last_path_exhausted": test_last_path_exhausted();
        "ref_late_write_ack": test_late_write_ack();
        "ref_bad_key": test_bad_key();
        "ref_slverr_write": test_slverr_write();
        "ref_recv_credit": test_recv_credit();
        "ref_cq_small": test_cq_small();
        "ref_duplicates": test_duplicates();
        "ref_local_errors": test_local_errors();
        "ref_fw_error": test_fw_error();
        default: begin
        end
      endcase
      sb.final_check();
    endtask

    static function void start();
      model = new();
      sb = new(model);
      faults = new();
      tb_hooks::add_observer(model);
      tb_hooks::add_observer(sb);
      tb_hooks::add_observer(faults);
      for (int engine = 0; engine < 2; engine++) begin
        fw[engine] = tb_env::fw[engine];
        mem[engine] = tb_env::mem[engine];
        next_src[engine] = SRC_REGION;
        next_dst[engine] = DST_REGION - 48'(REF_GUARD_BYTES);
      end
      sys = tb_env::sys;
      rng = new(tb_env::seed ^ 64'h5EF0_0001);
    endfunction

    // ----------------------------------------------------------------------------------------
    // Set-up

    static task setup_engine(int engine, int send_log2, int recv_log2);
      bit [47:0] peer_mac = engine == 0 ? MAC_B : MAC_A;
      bit [31:0] peer_ipv4 = engine == 0 ? IPV4_B : IPV4_A;
      bit [127:0] peer_ipv6 = engine == 0 ? IPV6_B : IPV6_A;
      bit [47:0] cq_base = CQ_REGION + CQ_STRIDE * 48'(2 * engine);

      fw[engine].wait_clear_done();
      fw[engine].port_setup(engine == 0 ? MAC_A : MAC_B, engine == 0 ? IPV4_A : IPV4_B,
                            engine == 0 ? IPV6_A : IPV6_B, 1'b1);

      // Routes 0 and 1 reach the partner over IPv4, 2 and 3 over IPv6
      fw[engine].route_setup(0, peer_mac, {96'h0, peer_ipv4});
      fw[engine].route_setup(1, peer_mac, {96'h0, peer_ipv4});
      fw[engine].route_setup(2, peer_mac, peer_ipv6);
      fw[engine].route_setup(3, peer_mac, peer_ipv6);

      fw[engine].cq_setup(SEND_CQ, cq_base, send_log2, MSI_REGION + 48'(64 * SEND_CQ), 1'b0);
      fw[engine].cq_setup(RECV_CQ, cq_base + CQ_STRIDE, recv_log2, MSI_REGION + 48'(64 * RECV_CQ), 1'b1);
      fw[engine].mr_setup(MR_INDEX, DST_REGION, MR_BYTES, 24'h0, 1'b1);
    endtask

    static task setup_pair(int send_log2 = 10, int recv_log2 = 10);
      fork
        setup_engine(0, send_log2, recv_log2);
        setup_engine(1, send_log2, recv_log2);
      join
    endtask

    static function bit [23:0] default_psn(int engine, int qp);
      return 24'(qp * 24'h01_0203 + engine * 24'h40_0000);
    endfunction

    // Both ends of one QP from RESET to RTS; a PSN below zero picks the default
    static task connect(int qp, int mtu_code, bit ipv6, int num_paths = 2, bit gbn = 0,
                        int rto_us = 40, int retry_limit = 3, int psn_a = -1, int psn_b = -1);
      bit [23:0] psn[2];
      psn[0] = psn_a < 0 ? default_psn(0, qp) : 24'(psn_a);
      psn[1] = psn_b < 0 ? default_psn(1, qp) : 24'(psn_b);
      for (int engine = 0; engine < 2; engine++) begin
        tb_qp_cfg cfg = new();
        int result;
        cfg.mtu_code = mtu_code;
        cfg.ipv6 = ipv6;
        cfg.gbn = gbn;
        cfg.num_paths = num_paths;
        cfg.sq_log2 = 8;
        cfg.rto_us = rto_us;
        cfg.retry_limit = retry_limit;
        cfg.send_cq = SEND_CQ;
        cfg.recv_cq = RECV_CQ;
        cfg.dest_qp = qp;
        cfg.sq_base = SQ_REGION + SQ_STRIDE * 48'(qp);
        for (int path = 0; path < 4; path++) begin
          cfg.sport[path] = SPORT_BASE + 16'(path);
          cfg.route[path] = (ipv6 ? 2 : 0) + (path % 2);
        end
        cfg.sq_psn = psn[engine];
        cfg.rq_psn = psn[1-engine];
        fw[engine].qp_modify(qp, QPS_RTS, cfg, result);
        cfgs[engine][qp] = cfg;
      end
    endtask

    static task post_recv(int engine, int qp, int count);
      bit [1:0] resp;
      fw[engine].post_recv(qp, count, resp);
    endtask

    static function bit [47:0] round_up_4k(bit [47:0] value);
      return (value + 48'hFFF) & ~48'hFFF;
    endfunction

    // Source filled with random bytes; each destination gets pages of its own
    static function tb_wqe make_wr(int engine, int length, bit imm, bit [31:0] imm_value,
                                   bit unaligned = 0);
      tb_wqe wqe = new();
      int receiver = 1 - engine;
      bit [47:0] src = next_src[engine] + 48'(unaligned ? rng.range(0, 63) : 0);
      bit [47:0] dst = next_dst[receiver] + 48'(REF_GUARD_BYTES) + 48'(unaligned ? rng.range(0, 63) : 0);
      next_src[engine] = round_up_4k(src + 48'(length)) + 48'h1000;
      next_dst[receiver] = round_up_4k(dst + 48'(length + REF_GUARD_BYTES)) + 48'h1000;
      fill_count++;
      mem[engine].fill_random(src, length, tb_env::seed ^ 64'(fill_count * 7919));
      wqe.opcode = imm ? WR_WRITE_IMM : WR_WRITE;
      wqe.imm = imm ? imm_value : 0;
      wqe.local_addr = 64'(src);
      wqe.remote_addr = 64'(dst);
      wqe.rkey = RKEY;
      wqe.length = 32'(length);
      return wqe;
    endfunction

    static task post(int engine, int qp, tb_wqe wqes[$], output bit [1:0] resp);
      fw[engine].post_wrs(qp, wqes, resp);
    endtask

    static task post_one(int engine, int qp, int length, bit imm, bit [31:0] imm_value,
                         bit unaligned = 0);
      tb_wqe wqes[$];
      bit [1:0] resp;
      wqes.push_back(make_wr(engine, length, imm, imm_value, unaligned));
      post(engine, qp, wqes, resp);
    endtask

    // Random lengths from 0 to 64 KB, most of them medium
    static function int random_length();
      int pick = int'(rng.range(0, 3));
      if (pick == 0) begin
        return int'(rng.range(0, 256));
      end
      if (pick == 3) begin
        return int'(rng.range(16385, 65536));
      end
      return int'(rng.range(257, 16384));
    endfunction

    // ----------------------------------------------------------------------------------------
    // Completion

    static task poll_all();
      tb_cqe cqes[$];
      for (int engine = 0; engine < 2; engine++) begin
        for (int cq = 0; cq < 2; cq++) begin
          if (tb_hooks::cq_valid[engine][cq]) begin
            fw[engine].cq_poll(cq, cqes);
          end
        end
      end
    endtask

    static task wait_all(real timeout_us, output bit complete);
      real deadline = sys.now_ns() + timeout_us * 1000.0;
      complete = 0;
      while (sys.now_ns() < deadline) begin
        poll_all();
        if (model.all_complete()) begin
          complete = 1;
          return;
        end
        sys.wait_cycles(POLL_CYCLES);
      end
    endtask

    // Waits for every prediction, then a quiet spell in which nothing more may complete
    static task finish(real timeout_us, real settle_us = 10.0);
      bit complete;
      wait_all(timeout_us, complete);
      tb_env::check(complete, $sformatf("%0d send, %0d receive and %0d QP error completions still missing after %0.1f us",
                                        model.send_cqes_missing(), model.recv_cqes_missing(),
                                        model.error_cqes_missing(), timeout_us));
      sys.wait_cycles(int'(settle_us * CYCLES_PER_US));
      poll_all();
    endtask

    static task wait_us(real duration_us);
      sys.wait_cycles(int'(duration_us * CYCLES_PER_US));
    endtask

    // ERROR to RESET is refused while the flush runs; the model checks the flush was complete
    static task release_qp(int engine, int qp);
      int result = MOD_FLUSH_PENDING;
      int tries = 0;
      while (result == MOD_FLUSH_PENDING && tries < 100) begin
        fw[engine].qp_modify(qp, QPS_RESET, null, result);
        tries++;
        if (result == MOD_FLUSH_PENDING) begin
          sys.wait_cycles(1000);
        end
      end
      tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: ERROR to RESET gave %0d after %0d tries",
                                                engine == 0 ? "A" : "B", qp, result, tries));
    endtask

    static function tsh_ref_wr wr_of(int engine, int qp, int position);
      tsh_ref_qp q = model.find_qp(engine, qp);
      if (q == null || position >= q.wrs.size()) begin
        return null;
      end
      return q.wrs[position];
    endfunction

    // First data frame of a QP on a path at an engine's MAC, at or after a time; -1 if none
    static function realtime first_on_path(int engine, int dir, int qp, int path, realtime after,
                                           int psn = -1);
      for (int i = 0; i < tb_env::frames[engine][dir].size(); i++) begin
        tb_frame captured = tb_env::frames[engine][dir][i];
        if (captured.t_start >= after && captured.is_data() && captured.dest_qp() == qp &&
            (path < 0 || captured.path() == path) && (psn < 0 || captured.psn() == 24'(psn))) begin
          return captured.t_start;
        end
      end
      return -1;
    endfunction

    // Per-QP failover figures, from the start of the bound and from the path's death
    static function int report_failover(string test, int first_qp, int count, real rto_us,
                                        realtime t_dead, output real worst_start_us,
                                        output real worst_death_us);
      tsh_failover_timing timings[$];
      for (int i = 0; i < count; i++) begin
        tsh_failover_timing timing = new(0, first_qp + i, rto_us, t_dead);
        timing.measure(cfgs[0][first_qp + i].sq_psn, 1);
        timings.push_back(timing);
      end
      return tsh_failover_timing::report(test, timings, worst_start_us, worst_death_us);
    endfunction

    // ----------------------------------------------------------------------------------------
    // Tests

    // The customer's example: QP 17, 1 MiB write-with-immediate 0x5A01
    static task test_one_qp_1mib();
      tb_wqe wqes[$];
      bit [1:0] resp;
      setup_pair();
      connect(17, MTU_4096, 1'b0);
      post_recv(1, 17, 64);
      wqes.push_back(make_wr(0, 1 << 20, 1'b1, 32'h5A01));
      tb_env::check(wqes[0].local_addr == 64'h8000_0000 && wqes[0].remote_addr == 64'h2_4000_0000,
                    "the 1 MiB WR is not at the customer's addresses");
      post(0, 17, wqes, resp);
      finish(600.0);
    endtask

    // Many QPs, both directions, mixed opcodes, lengths, alignments, MTUs and IP versions
    static task test_mixed_qps();
      localparam int QPS = 12;
      localparam int BATCHES = 2;
      localparam int PER_BATCH = 3;
      setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect(100 + i, int'(rng.range(0, 2)), i % 2 == 1, 2, i % 4 == 3);
        post_recv(0, 100 + i, 32);
        post_recv(1, 100 + i, 32);
      end
      for (int batch = 0; batch < BATCHES; batch++) begin
        for (int i = 0; i < QPS; i++) begin
          int engine = (i + batch) % 3 == 0 ? 1 : 0;
          tb_wqe wqes[$];
          bit [1:0] resp;
          for (int w = 0; w < PER_BATCH; w++) begin
            wqes.push_back(make_wr(engine, random_length(), rng.range(0, 1) == 1,
                                   32'h4D00_0000 | 32'(i * 256 + batch * 16 + w), 1'b1));
          end
          post(engine, 100 + i, wqes, resp);
        end
      end
      finish(1500.0);
    endtask

    // 1% random loss of data frames, 10 us round trip
    static task test_loss_perf();
      localparam int QPS = 16;
      localparam int WR_BYTES = 64 * 1024;
      int kb_per_qp = 256;
      int total_bytes = 0;
      int cumulative = 0;
      realtime t_low = -1;
      realtime t_high = -1;
      real gbps;
      real ratio;
      int lost;
      int resent;

      void'($value$plusargs("REF_KB_PER_QP=%d", kb_per_qp));
      tb_env::fabric.set_delay(0, 5000.0);
      tb_env::fabric.set_delay(1, 5000.0);
      setup_pair(10, 11);
      for (int i = 0; i < QPS; i++) begin
        connect(300 + i, MTU_4096, 1'b0, 2);
        post_recv(1, 300 + i, 64);
      end
      tb_env::fabric.drop_ppm[0] = 10_000;
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < kb_per_qp * 1024 / WR_BYTES; w++) begin
          wqes.push_back(make_wr(0, WR_BYTES, 1'b1, 32'h1055_0000 | 32'(i * 64 + w)));
        end
        post(0, 300 + i, wqes, resp);
      end
      finish(4000.0);

      // Steady-state payload rate: unique payload arriving at the responder between the
      // 10% and 90% points, which leaves out the start-up and the last loss's timeout.
      for (int i = 0; i < sb.rx_first_bytes[1].size(); i++) begin
        total_bytes += sb.rx_first_bytes[1][i];
      end
      for (int i = 0; i < sb.rx_first_bytes[1].size(); i++) begin
        cumulative += sb.rx_first_bytes[1][i];
        if (t_low < 0 && cumulative >= total_bytes / 10) begin
          t_low = sb.rx_first_time[1][i];
        end
        if (t_high < 0 && cumulative >= total_bytes - total_bytes / 10) begin
          t_high = sb.rx_first_time[1][i];
        end
      end
      gbps = t_high > t_low ? 0.8 * real'(total_bytes) * 8.0 / ((t_high - t_low) / 1000.0) : 0.0;
      lost = tb_env::fabric.dropped(0);
      resent = sb.tx_repeats[0];
      ratio = lost > 0 ? real'(resent) / real'(lost) : 0.0;
      $display("PERF loss_payload_gbps=%0.1f target=%0d", gbps, int'(TARGET_LOSS_GBPS));
      $display("PERF retx_ratio=%0.3f target=%0.2f", ratio, TARGET_RETX_RATIO);
      $display("loss: %0d data frames lost, %0d resent, %0d payload bytes delivered", lost, resent,
               total_bytes);
      tb_env::check(lost > 0, "the fabric lost no data frame, so the test measured nothing");
      tb_env::check(gbps >= TARGET_LOSS_GBPS, $sformatf("payload rate %0.1f Gb/s under 1%% loss, target %0.0f",
                                                        gbps, TARGET_LOSS_GBPS));
      tb_env::check(ratio <= TARGET_RETX_RATIO, $sformatf("%0d packets resent for %0d lost, ratio %0.3f, target %0.2f",
                                                          resent, lost, ratio, TARGET_RETX_RATIO));
    endtask

    // The active path dies under traffic; every QP must resume on path 1
    static task test_failover();
      localparam int QPS = 8;
      localparam int WRS = 8;
      realtime t_dead;
      real worst_us = 0.0;
      int moved = 0;
      setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect(200 + i, MTU_4096, i % 2 == 1, 2, 1'b0, 40, 3);
        post_recv(1, 200 + i, 64);
      end
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(make_wr(0, 64 * 1024, w % 2 == 1, 32'hFA00_0000 | 32'(i * 16 + w)));
        end
        post(0, 200 + i, wqes, resp);
      end
      wait_us(20.0);
      tb_env::fabric.dead_path[0] = 1'b1;
      t_dead = $realtime;
      finish(3000.0);

      for (int i = 0; i < QPS; i++) begin
        realtime resumed = first_on_path(0, TB_DIR_TX, 200 + i, 1, t_dead);
        tsh_ref_qp q = model.find_qp(0, 200 + i);
        if (resumed < 0) begin
          tb_env::check(q.sends[q.sends.size() - 1].send_time < t_dead,
                        $sformatf("QP %0d never sent on path 1 after path 0 died", 200 + i));
          continue;
        end
        moved++;
        if ((resumed - t_dead) / 1.0e6 > worst_us) begin
          worst_us = (resumed - t_dead) / 1.0e6;
        end
      end
      $display("PERF failover_us=%0.1f target=%0d", worst_us, int'(TARGET_FAILOVER_US));
      begin
        real worst_start_us;
        real worst_death_us;
        int over = report_failover("ref_failover", 200, QPS, 40.0, t_dead, worst_start_us,
                                   worst_death_us);
        $display("ref_failover: worst %0.1f us from the start of the bound, %0d of %0d QPs over %0.0f us",
                 worst_start_us, over, QPS, TARGET_FAILOVER_US);
        tb_env::check(over == 0, $sformatf("%0d QPs resumed later than %0.0f us after the start of their bound, worst %0.1f us",
                                           over, TARGET_FAILOVER_US, worst_start_us));
      end
      tb_env::check(moved > 0, "no QP moved to path 1");
      tb_env::check(worst_us <= TARGET_FAILOVER_US, $sformatf("traffic resumed %0.1f us after the path died, target %0.0f",
                                                              worst_us, TARGET_FAILOVER_US));
    endtask

    // PSNs wrap inside a burst of four lost packets, in selective and in go-back-N mode
    static task test_psn_wrap_loss();
      int qps[2] = '{42, 43};
      setup_pair();
      connect(42, MTU_4096, 1'b0, 1, 1'b0, 40, 7, 24'hFF_FFF8, 24'h00_1000);
      connect(43, MTU_4096, 1'b1, 1, 1'b1, 40, 7, 24'hFF_FFFA, 24'h00_2000);
      foreach (qps[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        post_recv(1, qps[i], 4);
        for (int psn = -2; psn < 2; psn++) begin
          faults.drop(0, qps[i], 24'(psn), 1);
        end
        wqes.push_back(make_wr(0, 64 * 1024, 1'b0, 0));
        wqes.push_back(make_wr(0, 32 * 1024, 1'b1, 32'h3A00_0000 | 32'(qps[i]), 1'b1));
        post(0, qps[i], wqes, resp);
      end

      // The resent PSN 0 of the selective QP is lost again
      faults.drop(0, 42, 24'h0, 2);
      finish(1000.0);
      tb_env::check(faults.dropped == 9, $sformatf("%0d packets dropped on purpose, expected 9", faults.dropped));
    endtask

    // The last packet of a write-with-immediate overtakes a lost one, and the loss is
    // repaired only after the QP has moved to path 1
    static task test_imm_before_loss_migrate();
      bit [23:0] start_psn;
      tb_wqe wqes[$];
      bit [1:0] resp;
      realtime imm_arrival;
      realtime repair_arrival;
      setup_pair();
      connect(40, MTU_4096, 1'b0, 2, 1'b0, 10, 3);
      post_recv(1, 40, 4);
      start_psn = cfgs[0][40].sq_psn;
      faults.drop(0, 40, 24'(start_psn + 1), 1);
      faults.kill_engine = 1;
      faults.kill_qp = 40;
      faults.kill_psn = 24'(start_psn + 4);
      faults.kill_path = 0;
      wqes.push_back(make_wr(0, 16 * 1024, 1'b0, 0));
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'h1440_0001));
      post(0, 40, wqes, resp);
      finish(600.0);

      imm_arrival = first_on_path(1, TB_DIR_RX, 40, -1, 0, int'(24'(start_psn + 4)));
      repair_arrival = first_on_path(1, TB_DIR_RX, 40, -1, 0, int'(24'(start_psn + 1)));
      tb_env::check(faults.kill_time >= 0, "the immediate never reached the responder on path 0");
      tb_env::check(repair_arrival > imm_arrival && imm_arrival >= 0,
                    $sformatf("lost PSN arrived at %0t, the immediate at %0t", repair_arrival, imm_arrival));
      tb_env::check(first_on_path(1, TB_DIR_RX, 40, 1, 0, int'(24'(start_psn + 1))) == repair_arrival,
                    "the lost packet was not repaired on path 1");
    endtask

    // The ACK that follows a retransmission is lost
    static task test_lost_ack_retx();
      bit [23:0] start_psn;
      setup_pair();
      connect(41, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      post_recv(1, 41, 4);
      start_psn = cfgs[0][41].sq_psn;
      faults.drop(0, 41, 24'(start_psn + 5), 1);
      faults.arm_engine = 0;
      faults.arm_qp = 41;
      faults.arm_psn = 24'(start_psn + 5);
      faults.arm_copy = 2;
      post_one(0, 41, 64 * 1024, 1'b1, 32'h1441_0001);
      post_one(0, 41, 8 * 1024, 1'b1, 32'h1441_0002);
      finish(600.0);
      tb_env::check(faults.copies_sent(0, 41, 24'(start_psn + 5)) >= 2, "the lost packet was never resent");
      tb_env::check(faults.acks_lost == 1, $sformatf("%0d ACKs lost on purpose, expected 1", faults.acks_lost));
    endtask

    // QP 60 has one path and fails when it dies; the others move to path 1 and finish
    static task test_last_path_exhausted();
      localparam int WRS = 8;
      int qps[5] = '{50, 51, 52, 53, 60};
      realtime t_dead;
      setup_pair();
      foreach (qps[i]) begin
        connect(qps[i], MTU_4096, 1'b0, qps[i] == 60 ? 1 : 2, 1'b0, 10, 3);
        post_recv(1, qps[i], 16);
      end
      foreach (qps[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(make_wr(0, 32 * 1024, 1'b1, 32'h6000_0000 | 32'(qps[i] * 16 + w)));
        end
        post(0, qps[i], wqes, resp);
      end
      wait_us(10.0);
      tb_env::fabric.dead_path[0] = 1'b1;
      t_dead = $realtime;
      finish(1500.0);
      tb_env::check(model.count_status(0, 60, ST_RETRY_EXCEEDED) == 1,
                    $sformatf("QP 60: %0d completions with retry exceeded, expected 1",
                              model.count_status(0, 60, ST_RETRY_EXCEEDED)));
      for (int i = 0; i < 4; i++) begin
        tb_env::check(model.count_status(0, qps[i], ST_OK) == WRS,
                      $sformatf("QP %0d: %0d good completions beside the failed QP, expected %0d",
                                qps[i], model.count_status(0, qps[i], ST_OK), WRS));
      end
      release_qp(0, 60);
    endtask

    // Placement writes take about 1 us, so the writes finish after the last packet
    static task test_late_write_ack();
      tsh_ref_wr wr;
      realtime last_response = 0;
      realtime first_packet;
      real bound_us;
      mem[1].latency_mean_ns = 1000;
      setup_pair();
      connect(44, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      post_recv(1, 44, 4);
      post_one(0, 44, 8 * 4096, 1'b1, 32'h1444_0001);
      finish(300.0);

      wr = wr_of(0, 44, 0);
      foreach (mem[1].writes[i]) begin
        tb_mem_write write = mem[1].writes[i];
        if (write.overlaps(wr.remote_addr, wr.remote_addr + 48'(wr.length) - 1) && write.b_time > last_response) begin
          last_response = write.b_time;
        end
      end
      first_packet = first_on_path(0, TB_DIR_TX, 44, -1, 0);
      bound_us = ACK_TIMER_US + tb_env::fabric.delay_ns[1][0] / 1000.0 + 1.0;
      tb_env::check(sb.tx_repeats[0] == 0, $sformatf("%0d packets resent with no loss", sb.tx_repeats[0]));
      tb_env::check(wr.send_done && (wr.send_time - last_response) / 1.0e6 <= bound_us,
                    $sformatf("send completion %0.2f us after the last write response, bound %0.2f us",
                              (wr.send_time - last_response) / 1.0e6, bound_us));
      tb_env::check(wr.send_done && (wr.send_time - first_packet) / 1.0e6 < 40.0 - RTO_LEAD_US,
                    $sformatf("send completion %0.2f us after the first packet, the RTO would have fired",
                              (wr.send_time - first_packet) / 1.0e6));
    endtask

    // A bad key in the middle WR of three; another QP runs beside it
    static task test_bad_key();
      tb_wqe wqes[$];
      bit [1:0] resp;
      setup_pair();
      connect(17, MTU_4096, 1'b0);
      connect(18, MTU_2048, 1'b0);
      post_recv(1, 17, 8);
      post_recv(1, 18, 8);
      wqes.push_back(make_wr(0, 8192, 1'b1, 32'hB0B0_0001));
      wqes.push_back(make_wr(0, 8192, 1'b1, 32'hB0B0_0002));
      wqes[1].rkey = BAD_RKEY;
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'hB0B0_0003));
      post(0, 17, wqes, resp);
      post_one(0, 18, 64 * 1024, 1'b1, 32'hB0B0_0018, 1'b1);
      finish(400.0);
      tb_env::check(model.count_status(0, 17, ST_REMOTE_ACCESS_ERR) == 1 &&
                    model.count_status(0, 17, ST_FLUSHED) == 1 && model.count_status(0, 17, ST_OK) == 1,
                    "QP 17 did not complete as good, remote access error, flushed");
      release_qp(0, 17);
      release_qp(1, 17);
    endtask

    // The third packet of the middle WR meets an error response at the responder
    static task test_slverr_write();
      tb_wqe wqes[$];
      bit [1:0] resp;
      bit [47:0] failing;
      setup_pair();
      connect(17, MTU_4096, 1'b0);
      connect(19, MTU_4096, 1'b0);
      post_recv(1, 17, 8);
      post_recv(1, 19, 8);
      wqes.push_back(make_wr(0, 16 * 1024, 1'b1, 32'h5E00_0001));
      wqes.push_back(make_wr(0, 64 * 1024, 1'b1, 32'h5E00_0002));
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'h5E00_0003));
      failing = wqes[1].remote_addr[47:0] + 48'(2 * 4096);
      mem[1].slverr_add_range(failing, failing + 48'(4096 - 1), 1'b1);
      post(0, 17, wqes, resp);
      post_one(0, 19, 32 * 1024, 1'b1, 32'h5E00_0019);
      finish(400.0);
      tb_env::check(model.count_status(0, 17, ST_REMOTE_OP_ERR) == 1 &&
                    model.count_status(0, 17, ST_FLUSHED) == 1,
                    "QP 17 did not complete with a remote operation error and a flush");
      release_qp(0, 17);
      release_qp(1, 17);
    endtask

    // No receive slot at first: the sender holds the write-with-immediate until a post
    static task test_recv_credit();
      tb_wqe wqes[$];
      bit [1:0] resp;
      tsh_ref_qp sender;
      tsh_ref_qp responder;
      setup_pair();
      connect(17, MTU_4096, 1'b0, 1, 1'b0, 10, 3);
      post_recv(1, 17, 0);
      wqes.push_back(make_wr(0, 16 * 1024, 1'b1, 32'hC0C0_0001));
      wqes.push_back(make_wr(0, 8 * 1024, 1'b0, 0));
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'hC0C0_0003));
      post(0, 17, wqes, resp);
      wait_us(60.0);
      poll_all();
      sender = model.find_qp(0, 17);
      responder = model.find_qp(1, 17);
      tb_env::check(sender.sends.size() == 3 && sender.send_next == 0 && responder.recv_next == 0,
                    $sformatf("with no receive slot %0d of %0d WRs completed and %0d received",
                              sender.send_next, sender.sends.size(), responder.recv_next));
      tb_env::check(!sender.sends[0].imm_started, "the write-with-immediate started with no receive slot");
      post_recv(1, 17, 2);
      finish(400.0);
    endtask

    // A four-entry send CQ refuses the fifth WR until firmware consumes entries
    static task test_cq_small();
      tb_wqe wqes[$];
      bit [1:0] resp;
      tb_cqe cqes[$];
      tsh_ref_qp q;
      real deadline;
      setup_pair(2, 10);
      connect(17, MTU_4096, 1'b0);
      for (int w = 0; w < 4; w++) begin
        wqes.push_back(make_wr(0, 4096, 1'b0, 0));
      end
      post(0, 17, wqes, resp);
      tb_env::check(resp == RESP_OKAY, "four WRs on a four-entry CQ were refused");
      fw[0].write_wqe(17, make_wr(0, 4096, 1'b0, 0));
      fw[0].doorbell(17, resp);
      tb_env::check(resp == RESP_SLVERR, "the fifth WR on a full send CQ was taken");

      // Wait for the four completions without reading them
      q = model.find_qp(0, 17);
      deadline = sys.now_ns() + 200_000.0;
      while (q.send_next < 4 && sys.now_ns() < deadline) begin
        sys.wait_cycles(POLL_CYCLES);
      end
      tb_env::check(q.send_next == 4, $sformatf("%0d of 4 completions written", q.send_next));
      fw[0].doorbell(17, resp);
      tb_env::check(resp == RESP_SLVERR, "a doorbell on a CQ full of unread entries was taken");

      fw[0].cq_poll(SEND_CQ, cqes);
      tb_env::check(cqes.size() == 4, $sformatf("firmware read %0d entries, expected 4", cqes.size()));
      fw[0].doorbell(17, resp);
      tb_env::check(resp == RESP_OKAY, "the doorbell after consuming was refused");
      finish(200.0);
    endtask

    // The fabric duplicates one frame in ten each way and loses a few data frames
    static task test_duplicates();
      localparam int QPS = 6;
      setup_pair();
      for (int i = 0; i < QPS; i++) begin
        connect(400 + i, int'(rng.range(0, 2)), i % 2 == 1, 2, i == 2);
        post_recv(1, 400 + i, 32);
      end
      tb_env::fabric.dup_ppm[0] = 100_000;
      tb_env::fabric.dup_ppm[1] = 100_000;
      tb_env::fabric.drop_ppm[0] = 5_000;
      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < 5; w++) begin
          wqes.push_back(make_wr(0, random_length(), rng.range(0, 1) == 1,
                                 32'hD000_0000 | 32'(i * 16 + w), 1'b1));
        end
        post(0, 400 + i, wqes, resp);
      end
      finish(1500.0);
      tb_env::check(tb_env::fabric.duplicated[0] > 0 && tb_env::fabric.duplicated[1] > 0,
                    $sformatf("the fabric duplicated %0d and %0d frames", tb_env::fabric.duplicated[0],
                              tb_env::fabric.duplicated[1]));
    endtask
    // Errors found at the sender: a payload read error, a malformed WQE and a WQE read error
    static task test_local_errors();
      tb_wqe wqes[$];
      bit [1:0] resp;
      bit [47:0] failing;
      setup_pair();
      connect(17, MTU_4096, 1'b0);
      connect(18, MTU_4096, 1'b0);
      connect(19, MTU_4096, 1'b0);
      connect(20, MTU_4096, 1'b0);
      for (int qp = 17; qp <= 20; qp++) begin
        post_recv(1, qp, 8);
      end

      // QP 17: the second packet of the middle WR cannot be read
      wqes.push_back(make_wr(0, 8192, 1'b1, 32'h1E00_0001));
      wqes.push_back(make_wr(0, 16 * 1024, 1'b1, 32'h1E00_0002));
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'h1E00_0003));
      failing = wqes[1].local_addr[47:0] + 48'h1000;
      mem[0].slverr_add_range(failing, failing + 48'hFFF, 1'b0);
      post(0, 17, wqes, resp);

      // QP 18: an opcode the engine does not know
      wqes.delete();
      wqes.push_back(make_wr(0, 4096, 1'b0, 0));
      wqes[0].opcode = 8'h07;
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'h1E00_0018));
      post(0, 18, wqes, resp);

      // QP 19: its first WQE cannot be read
      mem[0].slverr_add_range(cfgs[0][19].sq_base, cfgs[0][19].sq_base + 48'(WQE_BYTES - 1), 1'b0);
      wqes.delete();
      wqes.push_back(make_wr(0, 4096, 1'b1, 32'h1E00_0019));
      post(0, 19, wqes, resp);

      // QP 20 runs beside them
      post_one(0, 20, 32 * 1024, 1'b1, 32'h1E00_0020, 1'b1);
      finish(400.0);
      tb_env::check(model.count_status(0, 17, ST_LOCAL_READ_ERR) == 1 &&
                    model.count_status(0, 18, ST_MALFORMED_WQE) == 1 &&
                    model.count_status(0, 19, ST_LOCAL_READ_ERR) == 1 &&
                    model.count_status(0, 20, ST_OK) == 1,
                    "the local errors did not complete with statuses 1, 2 and 1 beside a good QP");
      release_qp(0, 17);
      release_qp(0, 18);
      release_qp(0, 19);
    endtask

    // Firmware moves a sending QP to ERROR with traffic in flight
    static task test_fw_error();
      localparam int WRS = 8;
      tb_wqe wqes[$];
      bit [1:0] resp;
      int result;
      tsh_ref_qp q;
      setup_pair();
      connect(17, MTU_4096, 1'b0);
      connect(18, MTU_4096, 1'b0);
      post_recv(1, 17, 16);
      post_recv(1, 18, 16);
      for (int w = 0; w < WRS; w++) begin
        wqes.push_back(make_wr(0, 64 * 1024, w % 2 == 0, 32'hF1E0_0000 | 32'(w)));
      end
      post(0, 17, wqes, resp);
      post_one(0, 18, 128 * 1024, 1'b1, 32'hF1E0_0018);
      wait_us(8.0);
      fw[0].qp_modify(17, QPS_ERROR, null, result);
      tb_env::check(result == MOD_OK, $sformatf("RTS to ERROR gave %0d", result));
      finish(400.0);
      q = model.find_qp(0, 17);
      tb_env::check(q.send_next == WRS && model.count_status(0, 17, ST_OK) < WRS,
                    $sformatf("QP 17: %0d of %0d WRs completed, %0d of them good", q.send_next, WRS,
                              model.count_status(0, 17, ST_OK)));
      release_qp(0, 17);
    endtask
  endclass
endpackage
