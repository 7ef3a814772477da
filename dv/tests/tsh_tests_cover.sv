// Directed top-level tests for the receive and doorbell cover points
`timescale 1ps / 1ps
package tsh_tests_cover_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam int CNT_FRAMES = 0;
  localparam int CNT_QP_RANGE = 5;
  localparam int CNT_NO_BITMAP = 8;
  localparam int CNT_ECN = 9;
  localparam int CNT_DB_IGNORE = 18;
  localparam int CNT_CTRL_DROP = 22;
  localparam int CNT_RNR_NAK = 23;
  localparam int CNT_NO_IMM = 26;
  localparam int BITMAP_POOL = 64;
  localparam bit [7:0] SYNDROME_RNR = 8'd4;

  class tsh_cover_tests;
    static tb_frame_builder builder;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      if (name != "cover_rx_events" && name != "cover_ack_eviction") begin
        return;
      end
      known = 1;
      tsh_ref_tests::start();
      tsh_case_tests::log = new();
      tb_hooks::add_observer(tsh_case_tests::log);
      builder = new();
      builder.src_mac = tsh_ref_tests::MAC_A;
      builder.dst_mac = tsh_ref_tests::MAC_B;
      builder.src_ipv4 = tsh_ref_tests::IPV4_A;
      builder.dst_ipv4 = tsh_ref_tests::IPV4_B;
      if (name == "cover_rx_events") begin
        test_rx_events();
      end else begin
        test_ack_eviction();
      end
      tsh_ref_tests::sb.final_check();
    endtask

    static task counter(int engine, int index, output int value);
      bit [31:0] raw;
      tb_env::fw[engine].counter_read(index, raw);
      value = int'(raw);
    endtask

    // Frames the testbench plays as engine A, straight into engine B's receive port. The
    // model predicts from the specification what engine B does with each one.
    static function void inject(tb_frame item);
      item.dir = TB_DIR_RX;
      item.engine = 1;
      tsh_ref_tests::model.played_packet(1, item);
      tb_env::fabric.insert(0, item, $realtime);
    endfunction

    // Each QP has a 4 KB page near the top of the memory region, and each PSN 256 bytes of it
    static function tb_frame data_frame(int qp, bit [7:0] opcode, bit [23:0] psn, int length,
                                        bit [31:0] imm);
      bit [47:0] remote = tsh_ref_tests::DST_REGION + 48'(tsh_ref_tests::MR_BYTES) - 48'h40_0000 +
                          48'(qp % 1024) * 48'h1000 + 48'(psn % 16) * 48'h100;
      return builder.data_packet(1'b0, 0, tsh_ref_tests::SPORT_BASE, opcode, 0, qp, psn, remote,
                                 tsh_ref_tests::RKEY, 32'(length), imm, length,
                                 tb_env::seed ^ 64'(qp) ^ (64'(psn) << 32));
    endfunction

    // An ACK as engine B would send it to engine A, with an empty bitmap
    static function tb_frame ack_frame(int qp, bit [23:0] ack_psn, bit [23:0] epsn, int credit);
      tb_frame built = new();
      tb_frame_builder reverse = new();
      byte unsigned transport[$];
      bit [31:0] crc = 0;
      reverse.src_mac = tsh_ref_tests::MAC_B;
      reverse.dst_mac = tsh_ref_tests::MAC_A;
      reverse.src_ipv4 = tsh_ref_tests::IPV4_B;
      reverse.dst_ipv4 = tsh_ref_tests::IPV4_A;
      builder.work.delete();
      builder.put8(OP_ACK);
      builder.put8(8'h01);
      builder.put16(16'h0);
      builder.put32(32'(qp));
      builder.put32(32'(ack_psn));
      builder.put32(32'(epsn));
      builder.put32(32'(credit));
      for (int i = 0; i < 12 + 32; i++) begin
        builder.put8(8'h0);
      end
      foreach (builder.work[i]) begin
        crc = tsh_zlib_crc32_byte(crc, builder.work[i]);
      end
      for (int i = 0; i < 4; i++) begin
        builder.put8(crc[i*8+:8]);
      end
      transport = builder.work;
      builder.work.delete();
      reverse.work.delete();
      reverse.headers(built, 1'b0, 0, tsh_ref_tests::SPORT_BASE, transport.size());
      foreach (transport[i]) begin
        reverse.put8(transport[i]);
      end
      built.data = reverse.work;
      return built;
    endfunction

    static task expect_delta(int engine, int index, int start_count, int expected, string what);
      int value;
      counter(engine, index, value);
      tb_env::check(value - start_count == expected,
                    $sformatf("engine %s counter %0d (%s) rose by %0d, expected %0d",
                              tb_env::engine_name(engine), index, what, value - start_count, expected));
    endtask

    static task test_rx_events();
      localparam int ECN_QP = 21;
      localparam int IDLE_QP = 22;
      localparam int RNR_QP = 23;
      localparam int HELD_QP = 24;
      localparam int POOL_FIRST = 300;
      localparam int ACK_BURST = 64;
      int start_count[int];
      int value;
      bit [1:0] resp;
      bit [23:0] epsn;

      tsh_ref_tests::setup_pair();

      // ECN marks by the IP header, then by the MAC pin
      tsh_ref_tests::connect(ECN_QP, MTU_4096, 1'b0, 1);
      counter(1, CNT_ECN, start_count[CNT_ECN]);
      tb_env::fabric.ecn_ppm[0] = 1_000_000;
      tb_env::fabric.ecn_by_pin = 0;
      tsh_ref_tests::post_one(0, ECN_QP, 4 * 4096, 1'b0, 0);
      tsh_cases_finish(100.0);
      tb_env::fabric.ecn_by_pin = 1;
      tsh_ref_tests::post_one(0, ECN_QP, 4 * 4096, 1'b0, 0);
      tsh_cases_finish(100.0);
      tb_env::fabric.ecn_ppm[0] = 0;
      tb_env::check(tb_env::fabric.marked[0] >= 8, $sformatf("only %0d frames marked by the fabric",
                                                              tb_env::fabric.marked[0]));
      expect_delta(1, CNT_ECN, start_count[CNT_ECN], tb_env::fabric.marked[0], "ECN-marked frames");

      // Send doorbell on a QP in RESET, then on one in RTR
      counter(0, CNT_DB_IGNORE, start_count[CNT_DB_IGNORE]);
      tb_env::fw[0].reg_write(20'h40000 + 20'(4 * IDLE_QP), 32'd1, resp);
      tb_env::check(resp == 2'b00, $sformatf("doorbell to a QP in RESET answered %0d", resp));
      tsh_case_tests::connect_one(0, IDLE_QP + 1, QPS_RTR);
      tb_env::fw[0].reg_write(20'h40000 + 20'(4 * (IDLE_QP + 1)), 32'd1, resp);
      tb_env::check(resp == 2'b00, $sformatf("doorbell to a QP in RTR answered %0d", resp));
      expect_delta(0, CNT_DB_IGNORE, start_count[CNT_DB_IGNORE], 2, "doorbells ignored");
      tb_env::check(tsh_case_tests::count_data(0, TB_DIR_TX, IDLE_QP) == 0 &&
                    tsh_case_tests::count_data(0, TB_DIR_TX, IDLE_QP + 1) == 0,
                    "an ignored doorbell sent data");

      // Destination QP 1,024 and above
      counter(1, CNT_QP_RANGE, start_count[CNT_QP_RANGE]);
      inject(data_frame(1024, OP_WRITE_ONLY, 24'h0, 64, 0));
      inject(data_frame(24'hFF_FFFF, OP_WRITE_ONLY, 24'h0, 64, 0));
      tsh_ref_tests::wait_us(5.0);
      expect_delta(1, CNT_QP_RANGE, start_count[CNT_QP_RANGE], 2, "frames to QP 1,024 or more");

      // Write-with-immediate with no posted slot at engine B, played as engine A. The
      // resend after a post must be accepted and give the receive completion.
      tsh_case_tests::connect_one(1, RNR_QP, QPS_RTS);
      epsn = tsh_ref_tests::default_psn(0, RNR_QP);
      counter(1, CNT_RNR_NAK, start_count[CNT_RNR_NAK]);
      inject(data_frame(RNR_QP, OP_WRITE_ONLY_IMM, epsn, 256, 32'hC0DE_0023));
      tsh_ref_tests::wait_us(5.0);
      expect_delta(1, CNT_RNR_NAK, start_count[CNT_RNR_NAK], 1, "RNR NAKs");
      begin
        tb_frame nak = tsh_case_tests::nth_frame_item(1, TB_DIR_TX, RNR_QP, OP_NAK, 1);
        tb_env::check(nak != null && nak.syndrome() == SYNDROME_RNR && nak.ack_epsn() == epsn,
                      "no RNR NAK carrying ePSN for the write-with-immediate");
      end
      tsh_ref_tests::post_recv(1, RNR_QP, 1);
      tsh_ref_tests::wait_us(tsh_ref_tests::ACK_TIMER_US);
      inject(data_frame(RNR_QP, OP_WRITE_ONLY_IMM, epsn, 256, 32'hC0DE_0023));
      tsh_ref_tests::wait_us(10.0);
      tsh_case_tests::poll_except();
      tb_env::check(tsh_case_tests::log.count(1, RNR_QP, CQE_WRITE_IMM_RECV, ST_OK) == 1,
                    "the resent write-with-immediate gave no receive completion");
      expect_delta(1, CNT_RNR_NAK, start_count[CNT_RNR_NAK], 1, "RNR NAKs after the resend");

      // Five out-of-order write-with-immediates above one gap are all held, as the
      // held-immediate pool has no limit per bitmap
      tsh_case_tests::connect_one(1, HELD_QP, QPS_RTS);
      tsh_ref_tests::post_recv(1, HELD_QP, 8);
      epsn = tsh_ref_tests::default_psn(0, HELD_QP);
      counter(1, CNT_NO_BITMAP, start_count[CNT_NO_BITMAP]);
      counter(1, CNT_NO_IMM, start_count[CNT_NO_IMM]);
      for (int i = 1; i <= 5; i++) begin
        inject(data_frame(HELD_QP, OP_WRITE_ONLY_IMM, epsn + 24'(i), 64, 32'(i)));
      end
      tsh_ref_tests::wait_us(5.0);
      expect_delta(1, CNT_NO_BITMAP, start_count[CNT_NO_BITMAP], 0, "five held immediates, no bitmap drop");
      expect_delta(1, CNT_NO_IMM, start_count[CNT_NO_IMM], 0, "five held immediates, no pool drop");

      // One out-of-order packet on each of 64 more QPs, one past the pool
      for (int i = 0; i < BITMAP_POOL; i++) begin
        tsh_case_tests::connect_one(1, POOL_FIRST + i, QPS_RTS);
      end
      counter(1, CNT_NO_BITMAP, start_count[CNT_NO_BITMAP]);
      // Spaced out, because each packet misses the context cache and 64 at line rate
      // would overflow the receive descriptor queue
      for (int i = 0; i < BITMAP_POOL; i++) begin
        inject(data_frame(POOL_FIRST + i, OP_WRITE_ONLY, tsh_ref_tests::default_psn(0, POOL_FIRST + i) + 24'd2,
                          64, 0));
        tsh_ref_tests::wait_us(0.1);
      end
      tsh_ref_tests::wait_us(10.0);
      expect_delta(1, CNT_NO_BITMAP, start_count[CNT_NO_BITMAP], 1, "bitmap pool empty");

      // Back-to-back ACKs into engine A, more than the control queue holds
      counter(0, CNT_FRAMES, start_count[CNT_FRAMES]);
      counter(0, CNT_CTRL_DROP, start_count[CNT_CTRL_DROP]);
      begin
        bit [23:0] next_psn = tsh_ref_tests::default_psn(0, ECN_QP) + 24'd8;
        for (int i = 0; i < ACK_BURST; i++) begin
          tb_frame ack = ack_frame(ECN_QP, next_psn, next_psn, 0);
          ack.engine = 0;
          ack.dir = TB_DIR_RX;
          tb_env::fabric.insert(1, ack, $realtime);
        end
      end
      tsh_ref_tests::wait_us(5.0);
      expect_delta(0, CNT_FRAMES, start_count[CNT_FRAMES], ACK_BURST, "frames received in the ACK burst");
      counter(0, CNT_CTRL_DROP, value);
      tb_env::check(value - start_count[CNT_CTRL_DROP] > 0 && value - start_count[CNT_CTRL_DROP] < ACK_BURST,
                    $sformatf("%0d of %0d back-to-back ACKs dropped for a full control queue",
                              value - start_count[CNT_CTRL_DROP], ACK_BURST));

      tsh_ref_tests::post_one(0, ECN_QP, 4096, 1'b0, 0);
      tsh_cases_finish(100.0);
    endtask

    // ACKs that come back while engine A's context cache is pushing their QPs' lines out.
    // In each step engine A sends a short write on each of the ACK QPs while the fabric
    // holds their ACKs. Once every ACK is held, short writes over the pool QPs stream misses
    // through the cache, and the held ACKs are released over and over in the same order,
    // a gap apart, as duplicates after the first round. Each ACK makes its QP's line the
    // newest again, so a line is pushed out at about the time its next ACK comes when the
    // misses of one round reach the cache size. The gap moves by GAP_STEP_NS a step, so
    // some steps land the ACKs on the evictions even when the miss rate moves.
    static task test_ack_eviction();
      localparam int STEPS = 40;
      localparam int GROUP = 16;
      localparam int POOL = 192;
      localparam int ROUNDS = 8;
      localparam int WRITE_BYTES = 64;
      localparam real FIRST_GAP_NS = 20.0;
      localparam real GAP_STEP_NS = 2.0;
      localparam real RELEASE_US = 1.0;
      localparam real HOLD_WAIT_US = 20.0;
      localparam real SETTLE_US = 12.0;
      int ack_qps[GROUP];
      int pool_qps[$];
      int released = 0;
      int unheld = 0;
      int start_drops;
      int drops;

      tsh_ref_tests::setup_pair(12, 12);
      for (int i = 0; i < GROUP + POOL; i++) begin
        int qp = (i * 37 + 11) % 1024;
        tsh_ref_tests::connect(qp, MTU_1024, 1'b0, 1);
        if (i < GROUP) begin
          ack_qps[i] = qp;
        end else begin
          pool_qps.push_back(qp);
        end
      end
      tsh_ref_tests::wait_us(5.0);
      counter(0, CNT_CTRL_DROP, start_drops);

      for (int step = 0; step < STEPS; step++) begin
        real gap_ns = FIRST_GAP_NS + GAP_STEP_NS * real'(step);
        realtime stream_start;
        realtime deadline;
        bit all_held = 0;

        // ACK QPs sent, their ACKs held
        foreach (ack_qps[i]) begin
          tb_env::fabric.hold_qp[1][ack_qps[i]] = 1'b1;
        end
        foreach (ack_qps[i]) begin
          tsh_ref_tests::post_one(0, ack_qps[i], WRITE_BYTES, 1'b0, 0);
        end
        deadline = $realtime + HOLD_WAIT_US * 1.0e6;
        while (!all_held && $realtime < deadline) begin
          bit seen[int];
          tsh_ref_tests::sys.wait_cycles(48);
          foreach (tb_env::fabric.held[1][i]) begin
            seen[tb_env::fabric.held[1][i].dest_qp()] = 1'b1;
          end
          all_held = seen.size() == GROUP;
        end
        if (!all_held) begin
          unheld++;
        end

        // Miss stream, and the ACK rounds from shortly after its start
        pool_qps.shuffle();
        stream_start = $realtime;
        fork
          begin
            tsh_ref_tests::wait_us(RELEASE_US);
            foreach (ack_qps[i]) begin
              tb_env::fabric.hold_qp[1].delete(ack_qps[i]);
            end
            released += tb_env::fabric.release_held(1, $realtime, gap_ns, ROUNDS);
          end
          foreach (pool_qps[i]) begin
            tsh_ref_tests::post_one(0, pool_qps[i], WRITE_BYTES, 1'b0, 0);
          end
        join
        $display("ack_eviction: step %0d, stream from %0.3f us, %0d rounds of ACKs, one every %0.0f ns, from %0.3f us",
                 step, stream_start / 1.0e6, ROUNDS, gap_ns, (stream_start + RELEASE_US * 1.0e6) / 1.0e6);
        tsh_ref_tests::wait_us(SETTLE_US);
        tsh_ref_tests::poll_all();
      end
      tsh_cases_finish(200.0);

      counter(0, CNT_CTRL_DROP, drops);
      $display("ack_eviction: %0d ACK frames held and released %0d times each over %0d steps, %0d control frames dropped at engine A",
               released, ROUNDS, STEPS, drops - start_drops);
      tb_env::check(unheld == 0, $sformatf("in %0d of %0d steps not every ACK QP had an ACK held within %0.0f us",
                                           unheld, STEPS, HOLD_WAIT_US));
      tb_env::check(released >= STEPS * GROUP, $sformatf("%0d ACK frames released, expected at least %0d",
                                                         released, STEPS * GROUP));
    endtask

    static task tsh_cases_finish(real timeout_us);
      tsh_case_tests::finish(timeout_us);
    endtask
  endclass
endpackage
