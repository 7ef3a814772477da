// Top-level tests of deficit round robin, pacing and AIMD rate control, chosen with +TEST=sched_<name>
`timescale 1ps / 1ps
package tsh_tests_sched_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;

  localparam bit [19:0] REG_DRR_QUANTUM = 20'h00040;
  localparam bit [19:0] REG_AIMD_DEC_SHIFT = 20'h00054;
  localparam bit [19:0] REG_AIMD_INC_STEP = 20'h00058;
  localparam bit [19:0] REG_AIMD_DEC_INTERVAL = 20'h0005C;
  localparam bit [19:0] REG_AIMD_INC_INTERVAL = 20'h00060;
  localparam bit [19:0] REG_RATE_MIN = 20'h00064;
  localparam bit [19:0] REG_CTX_READ0 = 20'h01080;
  localparam bit [19:0] REG_CTX_READ4 = 20'h01090;

  // Drops a share of the first copies of one QP's data frames; resends always pass
  class tsh_sched_first_copy_loss extends tb_frame_filter;
    int qp;
    int ppm;
    tb_rng rng;
    bit seen[int];
    int dropped;

    function new(int lossy_qp, int loss_ppm, bit [63:0] seed);
      qp = lossy_qp;
      ppm = loss_ppm;
      rng = new(seed);
    endfunction

    virtual function bit drop(int direction, tb_frame item);
      int psn;
      if (direction != 0 || !item.is_data() || item.dest_qp() != qp) begin
        return 0;
      end
      psn = int'(item.psn());
      if (seen.exists(psn)) begin
        return 0;
      end
      seen[psn] = 1;
      if (rng.chance_ppm(ppm)) begin
        dropped++;
        return 1;
      end
      return 0;
    endfunction
  endclass

  // Cycles of every access at one register port, from the edge at which its address is
  // taken to the edge of its response handshake
  class tsh_sched_access_timer;
    virtual tb_axil_if vif;
    bit running;
    int write_cycles[$];
    bit [19:0] write_addr[$];
    int read_cycles[$];
    bit [19:0] read_addr[$];

    function new(virtual tb_axil_if axil_vif);
      vif = axil_vif;
    endfunction

    task watch();
      int write_age = -1;
      int read_age = -1;
      bit [19:0] write_at;
      bit [19:0] read_at;
      running = 1;
      while (running) begin
        @(posedge vif.clk);
        if (write_age >= 0) begin
          write_age++;
        end
        if (write_age < 0 && vif.awvalid && vif.awready) begin
          write_age = 0;
          write_at = vif.awaddr;
        end
        if (write_age >= 0 && vif.bvalid && vif.bready) begin
          write_cycles.push_back(write_age);
          write_addr.push_back(write_at);
          write_age = -1;
        end
        if (read_age >= 0) begin
          read_age++;
        end
        if (read_age < 0 && vif.arvalid && vif.arready) begin
          read_age = 0;
          read_at = vif.araddr;
        end
        if (read_age >= 0 && vif.rvalid && vif.rready) begin
          read_cycles.push_back(read_age);
          read_addr.push_back(read_at);
          read_age = -1;
        end
      end
    endtask
  endclass

  class tsh_sched_tests;
    localparam real CYCLES_PER_US = 480.0;
    localparam real US = 1.0e6;
    localparam int FRAME_OVERHEAD_BYTES = 82;
    localparam bit [15:0] NOT_PACED = 16'hFFFF;

    // Tolerances of the work item
    localparam real SHARE_TOLERANCE = 0.05;
    localparam real RATE_TOLERANCE = 0.03;
    localparam int MIN_RATE_PACKETS = 100;
    localparam real LINE_SHARE_TARGET = 0.95;

    // Requirement target without loss
    localparam real TARGET_PAYLOAD_GBPS = 190.0;

    static tb_fw fw[2];
    static tb_memory mem[2];
    static tb_sys sys;
    static tb_rng rng;
    static tb_wire_meter meter;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "sched_drr_fair",
        "sched_drr_fair_loss",
        "sched_pace_200g",
        "sched_pace_100g",
        "sched_pace_256",
        "sched_aimd",
        "sched_xoff_paced",
        "sched_perf_mtu1024",
        "sched_perf_mtu2048",
        "sched_drr_mixed",
        "sched_rate_ceiling",
        "sched_doorbell_pause",
        "sched_flush_parked",
        "sched_perf_imm_4k",
        "sched_perf_imm_64k",
        "sched_perf_imm_4k_1024qp": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      start();
      case (name)
        "sched_drr_fair": test_drr_fair(1'b0);
        "sched_drr_fair_loss": test_drr_fair(1'b1);
        "sched_pace_200g": test_pace(1'b1);
        "sched_pace_100g": test_pace(1'b0);
        "sched_pace_256": test_pace_256();
        "sched_aimd": test_aimd();
        "sched_xoff_paced": test_xoff_paced();
        "sched_perf_mtu1024": test_perf_mtu(MTU_1024);
        "sched_perf_mtu2048": test_perf_mtu(MTU_2048);
        "sched_drr_mixed": test_drr_mixed();
        "sched_rate_ceiling": test_rate_ceiling();
        "sched_doorbell_pause": test_doorbell_pause();
        "sched_flush_parked": test_flush_parked();
        "sched_perf_imm_4k": test_perf_imm(64, 4096, 32, TARGET_PAYLOAD_GBPS, 1'b0);
        "sched_perf_imm_64k": test_perf_imm(64, 65536, 4, TARGET_PAYLOAD_GBPS, 1'b0);
        "sched_perf_imm_4k_1024qp": test_perf_imm(1024, 4096, 4, 0.0, 1'b1);
        default: begin
        end
      endcase
      tsh_ref_tests::sb.final_check();
    endtask

    // The reference tests' model, scoreboard and set-up, plus a wire meter on engine A
    static function void start();
      tsh_ref_tests::start();
      for (int engine = 0; engine < 2; engine++) begin
        fw[engine] = tb_env::fw[engine];
        mem[engine] = tb_env::mem[engine];
      end
      sys = tb_env::sys;
      rng = new(tb_env::seed ^ 64'h5C4E_D001);
      meter = new(0);
      tb_hooks::add_observer(meter);

      // Frames are measured by the meter; keeping every byte of them only costs memory
      tb_env::keep_frames = 0;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Set-up

    static task setup(int send_log2, bit pace_200g);
      tsh_ref_tests::setup_pair(send_log2, 10);
      if (!pace_200g) begin
        fw[0].write_ok(REG_CTRL, CTRL_ENABLE);
        fw[1].write_ok(REG_CTRL, CTRL_ENABLE);
      end
    endtask

    // Both ends of one QP, RESET to RTS, with its own rate, priority and UDP source ports
    static task connect(int qp, int mtu_code, bit ipv6, bit [15:0] rate, int prio = 0,
                        bit [15:0] sport = 16'hC101, int rto_us = 40, int only_engine = -1);
      for (int engine = 0; engine < 2; engine++) begin
        tb_qp_cfg cfg = new();
        int result;
        if (only_engine >= 0 && engine != only_engine) begin
          continue;
        end
        cfg.mtu_code = mtu_code;
        cfg.ipv6 = ipv6;
        cfg.prio = prio;
        cfg.num_paths = 2;
        cfg.sq_log2 = 8;
        cfg.rto_us = rto_us;
        cfg.retry_limit = 3;
        cfg.send_cq = tsh_ref_tests::SEND_CQ;
        cfg.recv_cq = tsh_ref_tests::RECV_CQ;
        cfg.dest_qp = qp;
        cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
        for (int path = 0; path < 4; path++) begin
          cfg.sport[path] = sport + 16'(path);
          cfg.route[path] = (ipv6 ? 2 : 0) + (path % 2);
        end
        cfg.sq_psn = tsh_ref_tests::default_psn(engine, qp);
        cfg.rq_psn = tsh_ref_tests::default_psn(1 - engine, qp);
        cfg.rate = rate;
        fw[engine].qp_modify(qp, QPS_RTS, cfg, result);
        tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: RESET to RTS gave %0d",
                                                  tb_env::engine_name(engine), qp, result));
        tsh_ref_tests::cfgs[engine][qp] = cfg;
      end
    endtask

    // Every ACK interval without an echo raises a rate by AIMD_INC_STEP, up to 0xFFFF
    // whatever QP_RATE was, so a step of 0 is the only way to hold QPs at their QP_RATE
    static task hold_rates();
      fw[0].write_ok(REG_AIMD_INC_STEP, 0);
    endtask

    // Plain writes from engine A of random lengths in [low, high] until total bytes are posted
    static task post_bytes(int qp, longint total, int low, int high);
      tb_wqe wqes[$];
      bit [1:0] resp;
      longint posted = 0;
      while (posted < total) begin
        int length = int'(rng.range(low, high));
        wqes.push_back(tsh_ref_tests::make_wr(0, length, 1'b0, 0));
        posted += length;
      end
      tsh_ref_tests::post(0, qp, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell for %0d WRs answered %0d", qp,
                                                 wqes.size(), resp));
    endtask

    // A length in [low, high] that is not a whole number of MTUs, so the last packet is short
    static function int short_tail_length(int mtu, int low_packets, int high_packets);
      int length = int'(rng.range(low_packets * mtu + 1, high_packets * mtu - 1));
      if (length % mtu == 0) begin
        length++;
      end
      return length;
    endfunction

    // Payload rate of a rate field by the specification's token arithmetic: rate / 128
    // tokens a tick at the 200 Gb/s base (rate / 256 at 100 Gb/s), each token 128/21 bytes,
    // which is rate / 65,536 of the base less 0.14%
    static function real paced_gbps(bit [15:0] rate, bit pace_200g);
      real bytes_per_tick = real'(rate) / (pace_200g ? 128.0 : 256.0) * 128.0 / 21.0;
      return bytes_per_tick * 8.0 / 125.0;
    endfunction

    // Payload that the 200 Gb/s line carries at one MTU over IPv4, from the frame length
    static function real line_payload_gbps(int mtu);
      return 200.0 * real'(mtu) / real'(mtu + FRAME_OVERHEAD_BYTES + WIRE_OVERHEAD_BYTES);
    endfunction

    static function real to_us(realtime value);
      return value / US;
    endfunction

    // One QP's payload rate over a window against an expected rate; returns 1 if checked
    // A paced QP may send its bucket cap above its rate over any stretch, so where the cap
    // is more than the tolerance of a short window, the window may run over by the cap
    static function bit check_rate(string what, int qp, realtime from, realtime stop,
                                   real expected_gbps, real cap_bytes = 0.0);
      int count = meter.packets(qp, from, stop);
      real measured = meter.gbps(qp, from, stop);
      real error = expected_gbps > 0.0 ? (measured - expected_gbps) / expected_gbps : 1.0;
      real cap_gbps = cap_bytes * 8.0 / (1000.0 * to_us(stop - from));
      bit under_cap = measured <= expected_gbps + cap_gbps;
      $display("SCHED %s qp=%0d window=%0.1f..%0.1f us packets=%0d measured_gbps=%0.3f expected_gbps=%0.3f error_pct=%0.2f cap_gbps=%0.3f",
               what, qp, to_us(from), to_us(stop), count, measured, expected_gbps, 100.0 * error,
               cap_gbps);
      tb_env::check(count >= MIN_RATE_PACKETS,
                    $sformatf("%s, QP %0d: the window holds %0d packets, fewer than %0d", what, qp,
                              count, MIN_RATE_PACKETS));
      tb_env::check((error <= RATE_TOLERANCE || under_cap) && error >= -RATE_TOLERANCE,
                    $sformatf("%s, QP %0d: %0.3f Gb/s, expected %0.3f within %0.0f%% (or at most the bucket cap of %0.0f bytes over)",
                              what, qp, measured, expected_gbps, 100.0 * RATE_TOLERANCE, cap_bytes));
      return count >= MIN_RATE_PACKETS;
    endfunction

    // Bucket cap of the specification: 1,344 + rate / 64 + rate / 128 tokens at the
    // 200 Gb/s base, half the refill terms at the 100 Gb/s base, in tokens of 128/21 bytes
    static function real bucket_cap_bytes(bit [15:0] rate, bit pace_200g);
      int tokens = pace_200g ? 1344 + int'(rate / 64) + int'(rate / 128) :
                               1344 + int'(rate / 128) + int'(rate / 256);
      return real'(tokens) * 128.0 / 21.0;
    endfunction

    // ----------------------------------------------------------------------------------------
    // Deficit round robin

    // Six backlogged QPs of the three MTUs, IPv4 and IPv6, each with WRs that end in a short
    // packet. Every QP must get the same payload bytes within 5% over the window in which all
    // of them have data. A job stops at the end of a WR, so every WR is at least one quantum
    // long, the case in which the specification keeps a QP within 3,584 bytes of its quanta.
    // With loss, the MTU 2,048 QP loses 5% of its first copies all along, and its resends
    // count toward its share.
    static task test_drr_fair(bit with_loss);
      localparam int QPS = 6;
      localparam int FIRST_QP = 400;
      localparam int LOSSY_QP = 401;
      localparam int LOSS_PPM = 50_000;
      localparam real WARMUP_US = 10.0;
      localparam real MIN_WINDOW_US = 50.0;
      int mtu_codes[QPS] = '{MTU_1024, MTU_2048, MTU_4096, MTU_1024, MTU_2048, MTU_4096};
      int quantum = 6000;
      int kb_per_qp = 768;
      longint share[QPS];
      longint total = 0;
      real mean;
      realtime from = 0;
      realtime stop = -1;
      tsh_sched_first_copy_loss loss;

      void'($value$plusargs("SCHED_QUANTUM=%d", quantum));
      void'($value$plusargs("SCHED_KB_PER_QP=%d", kb_per_qp));
      setup(10, 1'b1);
      fw[0].write_ok(REG_DRR_QUANTUM, 32'(quantum));
      begin
        bit [31:0] stored;
        fw[0].read_ok(REG_DRR_QUANTUM, stored);
        tb_env::check(stored == (32'(quantum < 4096 ? 4096 : quantum) & 32'h1FFFF),
                      $sformatf("DRR_QUANTUM reads 0x%05h after 0x%05h was written", stored, quantum));
      end
      for (int i = 0; i < QPS; i++) begin
        connect(FIRST_QP + i, mtu_codes[i], i >= 3, NOT_PACED);
      end
      if (with_loss) begin
        loss = new(LOSSY_QP, LOSS_PPM, tb_env::seed ^ 64'h1055);
        tb_env::fabric.filters.push_back(loss);
      end

      for (int i = 0; i < QPS; i++) begin
        int mtu = 1024 << mtu_codes[i];
        int used_quantum = quantum < 4096 ? 4096 : quantum / 512 * 512;
        int low_packets = (used_quantum + mtu - 1) / mtu > 2 ? (used_quantum + mtu - 1) / mtu : 2;
        tb_wqe wqes[$];
        bit [1:0] resp;
        longint posted = 0;
        while (posted < longint'(kb_per_qp) * 1024) begin
          int length = short_tail_length(mtu, low_packets, low_packets + 10);
          wqes.push_back(tsh_ref_tests::make_wr(0, length, 1'b0, 0));
          posted += length;
        end
        tsh_ref_tests::post(0, FIRST_QP + i, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", FIRST_QP + i, resp));
      end
      tsh_ref_tests::finish(3000.0);

      // Window: every QP has started and none has sent its last packet
      for (int i = 0; i < QPS; i++) begin
        realtime first = meter.first_start(FIRST_QP + i);
        realtime last = meter.last_start(FIRST_QP + i);
        if (first > from) begin
          from = first;
        end
        if (stop < 0 || last < stop) begin
          stop = last;
        end
      end
      from += WARMUP_US * US;
      $display("SCHED drr window=%0.1f..%0.1f us quantum=%0d", to_us(from), to_us(stop), quantum);
      if (stop - from < MIN_WINDOW_US * US) begin
        tb_env::error($sformatf("the window in which every QP has data is %0.1f us, under %0.0f us",
                                to_us(stop - from), MIN_WINDOW_US));
        return;
      end

      for (int i = 0; i < QPS; i++) begin
        share[i] = meter.payload(FIRST_QP + i, from, stop);
        total += share[i];
      end
      mean = real'(total) / real'(QPS);
      for (int i = 0; i < QPS; i++) begin
        real error = (real'(share[i]) - mean) / mean;
        $display("SCHED drr qp=%0d mtu=%0d payload_bytes=%0d packets=%0d resends=%0d share_error_pct=%0.2f",
                 FIRST_QP + i, 1024 << mtu_codes[i], share[i],
                 meter.packets(FIRST_QP + i, from, stop), meter.repeats(FIRST_QP + i, from, stop),
                 100.0 * error);
        tb_env::check(error <= SHARE_TOLERANCE && error >= -SHARE_TOLERANCE,
                      $sformatf("QP %0d (MTU %0d) sent %0d payload bytes in the window, %0.1f%% off the equal share",
                                FIRST_QP + i, 1024 << mtu_codes[i], share[i], 100.0 * error));
      end
      if (with_loss) begin
        int resent = meter.repeats(LOSSY_QP, from, stop);
        $display("SCHED drr lossy_qp=%0d dropped=%0d resends_in_window=%0d", LOSSY_QP,
                 loss.dropped, resent);
        tb_env::check(resent > 0, "the lossy QP resent nothing inside the window");
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Pacing

    // Four QPs at 1/2, 1/4, 1/10 and 1/50 of the base, each measured from 20 us after its
    // first packet to its last, which must hold at least 100 of its packets.
    static task test_pace(bit pace_200g);
      localparam int QPS = 4;
      localparam int FIRST_QP = 420;
      localparam real WARMUP_US = 20.0;
      bit [15:0] rates[QPS] = '{16'h8000, 16'h4000, 16'h199A, 16'h051F};
      int mtu_codes[QPS] = '{MTU_4096, MTU_4096, MTU_1024, MTU_1024};
      real run_us = pace_200g ? 300.0 : 560.0;

      setup(10, pace_200g);
      hold_rates();
      for (int i = 0; i < QPS; i++) begin
        connect(FIRST_QP + i, mtu_codes[i], 1'b0, rates[i]);
      end

      // Each QP gets what its rate carries in the run, so all stay backlogged to the end
      for (int i = 0; i < QPS; i++) begin
        int mtu = 1024 << mtu_codes[i];
        longint bytes = longint'(paced_gbps(rates[i], pace_200g) * run_us * 1000.0 / 8.0);
        post_bytes(FIRST_QP + i, bytes, 4 * mtu + 1, 16 * mtu - 1);
      end

      // Measured when the run should be over; a QP still sending is measured up to now
      sys.wait_cycles(int'((run_us + 20.0) * CYCLES_PER_US));
      for (int i = 0; i < QPS; i++) begin
        realtime from = meter.first_start(FIRST_QP + i) + WARMUP_US * US;
        realtime stop = meter.last_start(FIRST_QP + i);
        bit [15:0] field;
        bit ok;
        void'(check_rate($sformatf("pace base=%0d rate=0x%04h", pace_200g ? 200 : 100, rates[i]),
                         FIRST_QP + i, from, stop, paced_gbps(rates[i], pace_200g)));
        read_rate(FIRST_QP + i, field, ok);
        tb_env::check(ok && field == rates[i], $sformatf("QP %0d: rate field 0x%04h after the run, written 0x%04h",
                                                         FIRST_QP + i, field, rates[i]));
      end
      tsh_ref_tests::finish(run_us);
    endtask

    // 256 QPs paced at 192/65536 of the 200 Gb/s base (150 Gb/s together) beside four
    // unpaced QPs. Over the window in which every QP has data, each paced QP keeps its rate
    // and the unpaced ones fill the rest of the line.
    static task test_pace_256();
      localparam int PACED = 256;
      localparam int UNPACED = 4;
      localparam int FIRST_PACED = 512;
      localparam int FIRST_UNPACED = 480;
      localparam bit [15:0] RATE = 16'h00C0;
      localparam int PACED_WRS = 13;
      localparam int PACED_WR_BYTES = 10_000;
      localparam real WARMUP_US = 20.0;
      localparam longint UNPACED_BYTES = 2_600_000;
      localparam real RUN_US = 2100.0;
      int quantum = 4096;
      int started = 0;
      int stalled = 0;
      realtime from = 0;
      realtime stop = -1;
      realtime unpaced_until;
      real expected = paced_gbps(RATE, 1'b1);
      real paced_total_gbps;
      real expected_unpaced;
      longint paced_wire;
      longint unpaced_payload;
      int failed = 0;
      int checked = 0;

      // The smallest quantum keeps a round of the ready list far shorter than the time the
      // paced QPs' bucket cap covers, which the specification needs for them to keep rate
      void'($value$plusargs("SCHED_QUANTUM=%d", quantum));
      setup(13, 1'b1);
      fw[0].write_ok(REG_DRR_QUANTUM, 32'(quantum));
      hold_rates();
      for (int i = 0; i < UNPACED; i++) begin
        connect(FIRST_UNPACED + i, MTU_4096, 1'b0, NOT_PACED);
      end
      for (int i = 0; i < PACED; i++) begin
        connect(FIRST_PACED + i, MTU_1024, i % 2 == 1, RATE);
      end

      for (int i = 0; i < PACED; i++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < PACED_WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, PACED_WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, FIRST_PACED + i, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", FIRST_PACED + i, resp));
      end
      for (int i = 0; i < UNPACED; i++) begin
        post_bytes(FIRST_UNPACED + i, UNPACED_BYTES, 48 * 1024 + 1, 64 * 1024 - 1);
      end

      // Measured when the paced QPs should be done; one still sending is measured up to now
      sys.wait_cycles(int'(RUN_US * CYCLES_PER_US));

      for (int i = 0; i < PACED; i++) begin
        realtime first = meter.first_start(FIRST_PACED + i);
        realtime last = meter.last_start(FIRST_PACED + i);
        if (first > from) begin
          from = first;
        end
        if (stop < 0 || last < stop) begin
          stop = last;
        end
      end
      from += WARMUP_US * US;
      unpaced_until = stop;
      for (int i = 0; i < UNPACED; i++) begin
        realtime last = meter.last_start(FIRST_UNPACED + i);
        if (last < unpaced_until) begin
          unpaced_until = last;
        end
      end
      for (int i = 0; i < PACED; i++) begin
        if (meter.first_start(FIRST_PACED + i) >= 0) begin
          started++;
        end
      end
      $display("SCHED pace256 window=%0.1f..%0.1f us unpaced stop %0.1f us, %0d frames sent, the last at %0.1f us, %0d paced QPs started",
               to_us(from), to_us(stop), to_us(unpaced_until), meter.frame_start.size(),
               meter.frame_start.size() > 0 ? to_us(meter.frame_start[meter.frame_start.size() - 1]) : 0.0,
               started);

      // A paced QP that stopped short of its data leaves no window to measure
      for (int i = 0; i < PACED; i++) begin
        longint sent = meter.payload(FIRST_PACED + i, 0, $realtime);
        if (sent < longint'(PACED_WRS) * PACED_WR_BYTES &&
            meter.last_start(FIRST_PACED + i) < $realtime - 100.0 * US) begin
          stalled++;
          if (stalled <= 4) begin
            $display("SCHED pace256 paced QP %0d sent %0d of %0d bytes, the last packet at %0.1f us",
                     FIRST_PACED + i, sent, PACED_WRS * PACED_WR_BYTES,
                     to_us(meter.last_start(FIRST_PACED + i)));
          end
        end
      end
      if (stalled > 0 || stop - from < 100.0 * US) begin
        tb_env::error($sformatf("%0d paced QPs stopped sending for 100 us or more with data left, and the window is %0.1f us",
                                stalled, to_us(stop - from)));
        tsh_ref_tests::finish(500.0);
        return;
      end

      // Each paced QP, then all of them together
      for (int i = 0; i < PACED; i++) begin
        int count = meter.packets(FIRST_PACED + i, from, stop);
        real measured = meter.gbps(FIRST_PACED + i, from, stop);
        real error = (measured - expected) / expected;
        checked++;
        if (count < MIN_RATE_PACKETS || error > RATE_TOLERANCE || error < -RATE_TOLERANCE) begin
          failed++;
          if (failed <= 8) begin
            tb_env::error($sformatf("paced QP %0d: %0.3f Gb/s over %0d packets, expected %0.3f within %0.0f%% over at least %0d",
                                    FIRST_PACED + i, measured, count, expected,
                                    100.0 * RATE_TOLERANCE, MIN_RATE_PACKETS));
          end
        end
      end
      tb_env::check(failed == 0, $sformatf("%0d of %0d paced QPs off their rate", failed, checked));
      paced_total_gbps = 0.0;
      for (int i = 0; i < PACED; i++) begin
        paced_total_gbps += meter.gbps(FIRST_PACED + i, from, stop);
      end
      $display("SCHED pace256 paced_qps_off=%0d paced_total_gbps=%0.2f expected=%0.2f", failed,
               paced_total_gbps, expected * PACED);
      tb_env::check(paced_total_gbps <= expected * PACED * (1.0 + RATE_TOLERANCE) &&
                    paced_total_gbps >= expected * PACED * (1.0 - RATE_TOLERANCE),
                    $sformatf("paced QPs together %0.2f Gb/s, expected %0.2f", paced_total_gbps,
                              expected * PACED));

      // Unpaced: the line time the paced frames leave, at the MTU 4,096 payload share
      if (unpaced_until - from < 100.0 * US) begin
        tb_env::error($sformatf("the unpaced QPs ran out of data %0.1f us into the window",
                                to_us(unpaced_until - from)));
        tsh_ref_tests::finish(500.0);
        return;
      end
      paced_wire = 0;
      unpaced_payload = 0;
      for (int i = 0; i < PACED; i++) begin
        paced_wire += longint'(meter.packets(FIRST_PACED + i, from, unpaced_until)) *
                      (FRAME_OVERHEAD_BYTES + WIRE_OVERHEAD_BYTES) +
                      meter.payload(FIRST_PACED + i, from, unpaced_until);
      end
      for (int i = 0; i < PACED; i++) begin
        if (i % 2 == 1) begin
          paced_wire += 20 * longint'(meter.packets(FIRST_PACED + i, from, unpaced_until));
        end
      end
      for (int i = 0; i < UNPACED; i++) begin
        unpaced_payload += meter.payload(FIRST_UNPACED + i, from, unpaced_until);
      end
      expected_unpaced = (200.0 * to_us(unpaced_until - from) * 1000.0 / 8.0 - real'(paced_wire)) *
                         line_payload_gbps(4096) / 200.0;
      $display("SCHED pace256 unpaced_payload_bytes=%0d expected_bytes=%0.0f ratio=%0.4f",
               unpaced_payload, expected_unpaced, real'(unpaced_payload) / expected_unpaced);
      tb_env::check(real'(unpaced_payload) >= expected_unpaced * (1.0 - RATE_TOLERANCE),
                    $sformatf("unpaced QPs sent %0d payload bytes beside the paced ones, expected %0.0f within %0.0f%%",
                              unpaced_payload, expected_unpaced, 100.0 * RATE_TOLERANCE));
      tsh_ref_tests::finish(500.0);
    endtask

    // ----------------------------------------------------------------------------------------
    // AIMD

    static function bit [15:0] aimd_cut(bit [15:0] rate, int shift, bit [15:0] rate_min);
      return rate >> shift < rate_min ? rate_min : rate >> shift;
    endfunction

    static function bit [15:0] aimd_raise(bit [15:0] rate, bit [15:0] step);
      return int'(rate) + int'(step) > 16'hFFFF ? 16'hFFFF : rate + step;
    endfunction

    // Context read of a QP on engine A; the rate field is CTX_READ4 [26:11]
    static task read_rate(int qp, output bit [15:0] rate, output bit ok);
      bit [31:0] status;
      bit [31:0] word;
      int polls = 0;
      fw[0].write_ok(REG_QP_CMD, 32'(qp & 10'h3FF));
      do begin
        fw[0].read_ok(REG_QP_CMD_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      ok = !status[0] && status[7:4] == MOD_OK;
      fw[0].read_ok(REG_CTX_READ4, word);
      rate = word[26:11];
    endtask

    // QP 440 (MTU 1,024, not paced at first) has its data ECN-marked by the fabric for 100 us.
    // QP 441 (MTU 4,096, not paced, offered 40 Gb/s) uses another source port and is never
    // marked, so it must stay unpaced and send all it is offered. The
    // expected rate of QP 440 is worked out from the ACKs engine A receives, by the rate
    // control rules of the specification on 12-bit tick stamps that start at zero: an ACK
    // with the echo cuts to rate >> shift, floored at RATE_MIN, once DEC_INTERVAL ticks have
    // passed since the last cut, and one without it adds the step once INC_INTERVAL ticks
    // have passed since the last increase. Each stretch of constant expected rate, less a
    // guard at either end, is checked like a pacing rate, and the rate field read through
    // CTX_READ every few microseconds must equal the expected rate away from a change.
    static task test_aimd();
      localparam int MARKED_QP = 440;
      localparam int CLEAN_QP = 441;
      localparam bit [15:0] MARKED_SPORT = 16'hC440;
      localparam bit [15:0] CLEAN_SPORT = 16'hC441;
      localparam int DEC_SHIFT = 1;
      localparam bit [15:0] INC_STEP = 16'h1000;
      localparam int DEC_TICKS = 160;
      localparam int INC_TICKS = 960;
      localparam bit [15:0] RATE_MIN = 16'h3000;
      localparam int INC_STEPS_CHECKED = 3;
      localparam real TICK_PS = 125_000.0;
      localparam real MARK_AFTER_US = 50.0;
      localparam real MARK_US = 100.0;
      localparam real WARMUP_US = 10.0;
      localparam real GUARD_US = 3.0;
      localparam real SAMPLE_US = 4.0;
      localparam int CLEAN_WR_BYTES = 16384;
      localparam real CLEAN_OFFER_GBPS = 40.0;
      realtime mark_on;
      realtime horizon;
      realtime change_time[$];
      bit [15:0] change_rate[$];
      bit [15:0] rate = NOT_PACED;
      int last_cut_tick = 0;
      int last_inc_tick = 0;
      int cuts = 0;
      int increases = 0;
      int checked = 0;
      int clean_echoes = 0;
      int clean_cut = 0;
      int clean_posted = 0;
      realtime offer_start;
      realtime offer_until;
      realtime offer_period = real'(CLEAN_WR_BYTES) * 8.0 / CLEAN_OFFER_GBPS * 1000.0;
      realtime clean_from;
      realtime sample_time[$];
      bit [15:0] sample_rate[$];
      bit sample_ok[$];
      bit sampling = 1;
      int sample_mismatches = 0;
      int samples_compared = 0;
      realtime last_sampled_cut = -1;
      realtime last_sampled_increase = -1;

      // Smallest quantum, so the unmarked QP's turn comes round within its bucket cap
      setup(10, 1'b1);
      fw[0].write_ok(REG_DRR_QUANTUM, 4096);
      fw[0].write_ok(REG_AIMD_DEC_SHIFT, DEC_SHIFT);
      fw[0].write_ok(REG_AIMD_INC_STEP, 32'(INC_STEP));
      fw[0].write_ok(REG_AIMD_DEC_INTERVAL, DEC_TICKS);
      fw[0].write_ok(REG_AIMD_INC_INTERVAL, INC_TICKS);
      fw[0].write_ok(REG_RATE_MIN, 32'(RATE_MIN));
      connect(MARKED_QP, MTU_1024, 1'b0, NOT_PACED, 0, MARKED_SPORT);
      connect(CLEAN_QP, MTU_4096, 1'b0, NOT_PACED, 0, CLEAN_SPORT);

      post_bytes(MARKED_QP, 6_500_000, 20_001, 40_000);
      offer_start = $realtime;
      offer_until = offer_start + 720.0 * US;

      // The unmarked QP is offered 40 Gb/s, one 16 KB write every 3.28 us, so the line never
      // fills and queueing behind it cannot disturb the marked QP's measured rate
      fork
        while ($realtime < offer_until) begin
          tb_wqe wqes[$];
          bit [1:0] resp;
          wqes.push_back(tsh_ref_tests::make_wr(0, CLEAN_WR_BYTES, 1'b0, 0));
          tsh_ref_tests::post(0, CLEAN_QP, wqes, resp);
          clean_posted++;
          while ($realtime < offer_start + clean_posted * offer_period) begin
            sys.wait_cycles(1);
          end
        end
      join_none

      // Rate field samples through the context read, all through the run
      fork
        while (sampling) begin
          bit [15:0] value;
          bit ok;
          realtime at = $realtime;
          read_rate(MARKED_QP, value, ok);
          sample_time.push_back(at);
          sample_rate.push_back(value);
          sample_ok.push_back(ok);
          read_rate(CLEAN_QP, value, ok);
          if (!ok || value != NOT_PACED) begin
            clean_cut++;
          end
          sys.wait_cycles(int'(SAMPLE_US * CYCLES_PER_US));
        end
      join_none

      while (meter.first_start(MARKED_QP) < 0) begin
        sys.wait_cycles(100);
      end
      sys.wait_cycles(int'((meter.first_start(MARKED_QP) + MARK_AFTER_US * US - $realtime) / US *
                           CYCLES_PER_US));
      mark_on = $realtime;
      horizon = mark_on + (MARK_US + (INC_STEPS_CHECKED + 1) * INC_TICKS * TICK_PS / US) * US;
      tb_env::fabric.mark_sport(int'(MARKED_SPORT), mark_on, mark_on + MARK_US * US);
      sys.wait_cycles(int'((horizon - $realtime) / US * CYCLES_PER_US));
      sampling = 0;
      tsh_ref_tests::finish(3000.0);
      tb_env::check(tb_env::fabric.marked_in_window[0] > 0, "the fabric marked no frame");

      // Expected rate from the ACKs engine A received
      foreach (meter.ack_time[i]) begin
        int tick = int'((meter.ack_time[i] - 16 * CLOCK_PERIOD_PS) / TICK_PS);
        bit [15:0] previous = rate;
        if (meter.ack_qp[i] == CLEAN_QP && meter.ack_echo[i]) begin
          clean_echoes++;
        end
        if (meter.ack_qp[i] != MARKED_QP || meter.ack_is_nak[i]) begin
          continue;
        end
        if (meter.ack_echo[i]) begin
          if (((tick - last_cut_tick) & 12'hFFF) >= DEC_TICKS) begin
            rate = aimd_cut(rate, DEC_SHIFT, RATE_MIN);
            last_cut_tick = tick;
            cuts++;
          end
        end else if (((tick - last_inc_tick) & 12'hFFF) >= INC_TICKS) begin
          rate = aimd_raise(rate, INC_STEP);
          last_inc_tick = tick;
          if (meter.ack_time[i] > mark_on) begin
            increases++;
          end
        end
        if (rate != previous) begin
          change_time.push_back(meter.ack_time[i]);
          change_rate.push_back(rate);
        end
      end
      $display("SCHED aimd mark_on=%0.1f us horizon=%0.1f us cuts=%0d increases_after_marking=%0d rate_changes=%0d marked_frames=%0d",
               to_us(mark_on), to_us(horizon), cuts, increases, change_time.size(),
               tb_env::fabric.marked_in_window[0]);
      tb_env::check(clean_echoes == 0, $sformatf("QP %0d on the unmarked path got %0d ECN echoes",
                                                 CLEAN_QP, clean_echoes));
      if (cuts == 0) begin
        tb_env::error("engine A received no ECN echo for the marked QP");
        return;
      end
      change_time.push_back(horizon);
      change_rate.push_back(rate);

      // Wire rate over each stretch of constant expected rate
      for (int i = 0; i + 1 < change_time.size(); i++) begin
        realtime from = change_time[i] + GUARD_US * US;
        realtime stop = change_time[i+1] - GUARD_US * US;
        string what = $sformatf("aimd rate=0x%04h from %0.1f us", change_rate[i], to_us(change_time[i]));
        int count = meter.packets(MARKED_QP, from, stop);
        if (change_rate[i] == NOT_PACED || count < MIN_RATE_PACKETS) begin
          $display("SCHED %s: %s, not checked", what,
                   change_rate[i] == NOT_PACED ? "not paced" : $sformatf("%0d packets", count));
          continue;
        end
        void'(check_rate(what, MARKED_QP, from, stop, paced_gbps(change_rate[i], 1'b1),
                         bucket_cap_bytes(change_rate[i], 1'b1)));
        checked++;
      end
      tb_env::check(checked >= INC_STEPS_CHECKED + 2,
                    $sformatf("only %0d stretches of the marked QP were long enough to check", checked));
      tb_env::check(meter.last_start(MARKED_QP) >= horizon,
                    "the marked QP ran out of data before the checked increases ended");

      // Rate field read back, away from the expected changes
      foreach (sample_time[i]) begin
        int segment = -1;
        bit near_change = 0;
        foreach (change_time[c]) begin
          if (sample_time[i] > change_time[c] - GUARD_US * US &&
              sample_time[i] < change_time[c] + GUARD_US * US) begin
            near_change = 1;
          end
          if (change_time[c] <= sample_time[i]) begin
            segment = c;
          end
        end
        if (near_change || sample_time[i] >= horizon || sample_time[i] < mark_on) begin
          continue;
        end
        samples_compared++;
        if (!sample_ok[i] || segment < 0 || sample_rate[i] != change_rate[segment]) begin
          sample_mismatches++;
          if (sample_mismatches <= 6) begin
            tb_env::error($sformatf("rate field 0x%04h at %0.1f us (read %s), expected 0x%04h",
                                    sample_rate[i], to_us(sample_time[i]),
                                    sample_ok[i] ? "ok" : "failed",
                                    segment < 0 ? NOT_PACED : change_rate[segment]));
          end
        end
      end
      $display("SCHED aimd rate_field samples=%0d compared=%0d mismatches=%0d", sample_time.size(),
               samples_compared, sample_mismatches);

      // The same samples on their own. Samples are closer than either interval, so between
      // two of them the rate takes at most one cut and one step, in either order.
      for (int i = 1; i < sample_time.size(); i++) begin
        bit [15:0] was = sample_rate[i-1];
        bit [15:0] now_rate = sample_rate[i];
        bit [15:0] cut = aimd_cut(was, DEC_SHIFT, RATE_MIN);
        bit [15:0] raised = aimd_raise(was, INC_STEP);
        bit was_cut;
        bit was_raised;
        if (!sample_ok[i] || !sample_ok[i-1] || now_rate == was) begin
          continue;
        end
        // One change is taken before two, so a floored cut is not read as a step and a cut
        if (now_rate == cut) begin
          was_cut = 1;
          was_raised = 0;
        end else if (now_rate == raised) begin
          was_cut = 0;
          was_raised = 1;
        end else begin
          was_cut = now_rate == aimd_raise(cut, INC_STEP) ||
                    now_rate == aimd_cut(raised, DEC_SHIFT, RATE_MIN);
          was_raised = was_cut;
        end
        tb_env::check(was_cut || was_raised,
                      $sformatf("rate field went from 0x%04h to 0x%04h by %0.1f us, not one cut (0x%04h) or one step (0x%04h) or both",
                                was, now_rate, to_us(sample_time[i]), cut, raised));
        if (was_cut && last_sampled_cut >= 0) begin
          tb_env::check(sample_time[i] - last_sampled_cut > DEC_TICKS * TICK_PS - SAMPLE_US * US,
                        $sformatf("two cuts within %0.1f us, by %0.1f us",
                                  to_us(sample_time[i] - last_sampled_cut), to_us(sample_time[i])));
        end
        if (was_raised && last_sampled_increase >= 0) begin
          tb_env::check(sample_time[i] - last_sampled_increase > INC_TICKS * TICK_PS - SAMPLE_US * US,
                        $sformatf("two increases within %0.1f us, by %0.1f us",
                                  to_us(sample_time[i] - last_sampled_increase), to_us(sample_time[i])));
        end
        if (was_cut) begin
          last_sampled_cut = sample_time[i];
        end
        if (was_raised) begin
          last_sampled_increase = sample_time[i];
        end
        tb_env::check(now_rate >= RATE_MIN, $sformatf("rate field 0x%04h under RATE_MIN by %0.1f us",
                                                      now_rate, to_us(sample_time[i])));
      end

      // The unmarked QP stays unpaced and sends what it is offered
      tb_env::check(clean_cut == 0, $sformatf("the unmarked QP's rate field left 0xFFFF in %0d samples",
                                              clean_cut));
      clean_from = meter.first_start(CLEAN_QP) + WARMUP_US * US;
      void'(check_rate("aimd unmarked", CLEAN_QP, clean_from, horizon, CLEAN_OFFER_GBPS));
    endtask

    // ----------------------------------------------------------------------------------------
    // XOFF

    // Sixteen QPs of priority 3 paced at 1/64 of the base, so most of the time they wait on
    // the wheel, beside one unpaced QP of priority 5. Priority 3 is paused at random; the MAC
    // model fails any priority 3 frame that starts more than 4 cycles after the pause.
    static task test_xoff_paced();
      localparam int PACED = 16;
      localparam int FIRST_PACED = 450;
      localparam int OTHER_QP = 470;
      localparam int PAUSED_PRIO = 3;
      localparam int OTHER_PRIO = 5;
      localparam bit [15:0] RATE = 16'h0400;
      localparam int PACED_BYTES = 48 * 1024;
      localparam real RUN_LIMIT_US = 1000.0;
      tb_mac_ctrl mac = tb_env::mac[0];
      int pauses = 0;
      int busy_pauses = 0;
      int others_in_pause = 0;
      int backlogged_pauses = 0;
      bit complete = 0;
      realtime limit;

      setup(10, 1'b1);
      hold_rates();
      for (int i = 0; i < PACED; i++) begin
        connect(FIRST_PACED + i, MTU_4096, i % 2 == 1, RATE, PAUSED_PRIO);
      end
      connect(OTHER_QP, MTU_4096, 1'b0, NOT_PACED, OTHER_PRIO);
      for (int i = 0; i < PACED; i++) begin
        post_bytes(FIRST_PACED + i, PACED_BYTES, 8 * 1024 + 1, 16 * 1024 - 1);
      end
      post_bytes(OTHER_QP, 2_000_000, 48 * 1024 + 1, 64 * 1024 - 1);

      limit = $realtime + RUN_LIMIT_US * US;
      while (!complete && $realtime < limit) begin
        int paused_count = mac.frames_started[PAUSED_PRIO];
        int others_count;
        sys.wait_cycles(int'(rng.range(50, 400)));
        if (mac.frames_started[PAUSED_PRIO] > paused_count) begin
          busy_pauses++;
        end
        mac.pause(PAUSED_PRIO);
        pauses++;
        others_count = mac.frames_started[OTHER_PRIO];
        sys.wait_cycles(int'(rng.range(100, 600)));
        if (mac.frames_started[OTHER_PRIO] > others_count) begin
          others_in_pause++;
        end
        mac.resume(PAUSED_PRIO);

        // Paced data still to send means some paced QP was waiting through the pause
        complete = 1;
        for (int i = 0; i < PACED; i++) begin
          if (meter.payload(FIRST_PACED + i, 0, $realtime) < PACED_BYTES) begin
            complete = 0;
          end
        end
        if (!complete) begin
          backlogged_pauses++;
        end
      end
      $display("SCHED xoff pauses=%0d with_paced_backlog=%0d busy=%0d others_sent_in_pause=%0d violations=%0d",
               pauses, backlogged_pauses, busy_pauses, others_in_pause, mac.xoff_violations);
      tb_env::check(complete, "the paced QPs did not finish inside the run limit");
      tb_env::check(backlogged_pauses >= 20, $sformatf("only %0d pauses fell while paced QPs had data",
                                                       backlogged_pauses));
      tb_env::check(busy_pauses > 0, "no pause fell in the middle of paced traffic");
      tb_env::check(others_in_pause > 0, "the unpaced priority sent nothing during any pause");
      tb_env::check(mac.xoff_violations == 0,
                    $sformatf("%0d frames started after the pause reaction time", mac.xoff_violations));
      tsh_ref_tests::finish(2000.0);
    endtask

    // ----------------------------------------------------------------------------------------
    // Payload rate at the smaller MTUs

    // 64 QPs, four 16 KB WRs each, 1 us memory latency, no loss, as the MTU 4,096 target test.
    // The rate is measured between 10% and 90% of the payload leaving engine A, against 95% of
    // the payload that the line carries at this MTU. Payload reads outstanding at the memory
    // port are sampled in the window so a shortfall can be placed.
    static task test_perf_mtu(int mtu_code);
      localparam int QPS = 64;
      localparam int FIRST_QP = 100;
      localparam int WRS = 4;
      localparam int WR_BYTES = 16384;
      localparam int MAX_PAYLOAD_READS = 16;
      int mtu = 1024 << mtu_code;
      real target = LINE_SHARE_TARGET * line_payload_gbps(mtu);
      longint total = longint'(QPS) * WRS * WR_BYTES;
      realtime from = -1;
      realtime stop = -1;
      longint cumulative = 0;
      real gbps;
      byte unsigned outstanding[$];
      realtime trace_start = -1;
      longint samples = 0;
      longint full_samples = 0;
      longint outstanding_sum = 0;
      longint read_bytes = 0;
      int read_count = 0;
      bit sampling = 1;

      mem[0].latency_mean_ns = 1000;
      mem[1].latency_mean_ns = 1000;
      mem[0].latency_jitter_pct = 0;
      mem[1].latency_jitter_pct = 0;
      setup(12, 1'b1);
      for (int q = 0; q < QPS; q++) begin
        connect(FIRST_QP + q, mtu_code, 1'b0, NOT_PACED);
      end
      for (int q = 0; q < QPS; q++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, FIRST_QP + q, wqes, resp);
      end

      fork
        while (sampling) begin
          sys.wait_cycles(1);
          if (meter.frame_start.size() > 0) begin
            if (trace_start < 0) begin
              trace_start = $realtime;
            end
            outstanding.push_back(8'(mem[0].reads_outstanding[1]));
          end
        end
      join_none
      tsh_ref_tests::finish(2000.0);
      sampling = 0;

      foreach (meter.frame_start[i]) begin
        if (!meter.frame_is_data[i]) begin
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
      if (from < 0 || stop <= from) begin
        tb_env::error("throughput window not reached");
        return;
      end
      gbps = meter.gbps(-1, from, stop);
      foreach (outstanding[i]) begin
        realtime at = trace_start + i * CLOCK_PERIOD_PS;
        if (at >= from && at < stop) begin
          samples++;
          outstanding_sum += outstanding[i];
          if (outstanding[i] >= MAX_PAYLOAD_READS) begin
            full_samples++;
          end
        end
      end
      foreach (mem[0].reads[i]) begin
        if (mem[0].reads[i].id == 1 && mem[0].reads[i].ar_time >= from &&
            mem[0].reads[i].ar_time < stop) begin
          read_bytes += mem[0].reads[i].beats * BEAT_BYTES;
          read_count++;
        end
      end
      $display("PERF mtu=%0d payload_gbps=%0.1f line_payload_gbps=%0.1f target=%0.1f", mtu, gbps,
               line_payload_gbps(mtu), target);
      $display("SCHED perf payload reads in the window: %0d, %0.0f bytes each on average, %0.1f outstanding on average, 16 outstanding in %0.1f%% of cycles",
               read_count, read_count > 0 ? real'(read_bytes) / real'(read_count) : 0.0,
               samples > 0 ? real'(outstanding_sum) / real'(samples) : 0.0,
               samples > 0 ? 100.0 * real'(full_samples) / real'(samples) : 0.0);
      tb_env::check(gbps >= target, $sformatf("payload rate %0.1f Gb/s at MTU %0d, under %0.1f (95%% of the line's %0.1f)",
                                              gbps, mtu, target, line_payload_gbps(mtu)));
    endtask

    // ----------------------------------------------------------------------------------------
    // Payload rate with the array's write-with-immediates

    // Every QP posts its write-with-immediates of one size with a single doorbell, at MTU
    // 4,096, 1 us memory latency (no jitter) and no loss. Local and remote buffers start on
    // 4 KB boundaries, as the array's committed writes do. The rate is the first-copy payload
    // leaving engine A between 10% and 90% of the total, as in perf_64qp, and the reference
    // model checks every completion. A target of 0 only prints the figure.
    //
    // With all_misses each QP holds one WR at a time, posted in rounds over all QPs, and the
    // run checks that between two accesses of one QP's context that the wire shows (its sends
    // and the ACKs engine A receives) at least as many other QPs are touched as the cache
    // has lines.
    static task test_perf_imm(int qps, int wr_bytes, int wrs, real target, bit all_misses);
      localparam int FIRST_QP_64 = 100;
      localparam int CQ_LOG2 = 13;
      localparam int MAX_PAYLOAD_READS = 16;
      localparam int MAX_WQE_READS = 8;
      localparam int CACHE_LINES = 32;
      localparam int POST_LAG = 64;
      localparam real POST_WAIT_US = 500.0;
      int first_qp = qps > 64 ? 0 : FIRST_QP_64;
      longint total = longint'(qps) * wrs * wr_bytes;
      longint cumulative = 0;
      longint window_bytes = 0;
      realtime from = -1;
      realtime stop = -1;
      int resends = 0;
      real gbps;
      bit sampling = 1;
      realtime trace_start = -1;
      byte unsigned payload_reads[$];
      byte unsigned wqe_reads[$];
      longint samples = 0;
      longint payload_sum = 0;
      longint payload_full = 0;
      longint wqe_sum = 0;
      longint wqe_full = 0;
      real round_trip_us = 2.0;
      int send_reuse;
      int ack_reuse;

      void'($value$plusargs("PERF_ROUND_TRIP_US=%f", round_trip_us));
      for (int engine = 0; engine < 2; engine++) begin
        mem[engine].latency_mean_ns = 1000;
        mem[engine].latency_jitter_pct = 0;
        tb_env::fabric.set_delay(engine, round_trip_us * 1000.0 / 2.0);
      end
      tsh_ref_tests::setup_pair(CQ_LOG2, CQ_LOG2);

      // Both engines opened at once, which matters at 1,024 QPs
      fork
        for (int q = 0; q < qps; q++) begin
          connect(first_qp + q, MTU_4096, 1'b0, NOT_PACED, 0, 16'hC101, 40, 0);
        end
        for (int q = 0; q < qps; q++) begin
          connect(first_qp + q, MTU_4096, 1'b0, NOT_PACED, 0, 16'hC101, 40, 1);
        end
      join
      for (int q = 0; q < qps; q++) begin
        bit [1:0] resp;
        fw[1].post_recv(first_qp + q, wrs, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: receive post of %0d answered %0d",
                                                   first_qp + q, wrs, resp));
      end

      fork
        while (sampling) begin
          sys.wait_cycles(1);
          if (meter.frame_start.size() > 0) begin
            if (trace_start < 0) begin
              trace_start = $realtime;
            end
            payload_reads.push_back(8'(mem[0].reads_outstanding[1]));
            wqe_reads.push_back(8'(mem[0].reads_outstanding[0]));
          end
        end
      join_none

      if (!all_misses) begin
        for (int q = 0; q < qps; q++) begin
          post_imms(first_qp + q, wr_bytes, wrs, 0);
        end
      end else begin
        int sent_of[int];
        int last_sent_at[int];
        int scanned = 0;
        int sent = 0;

        // One WR a QP under the pause, then each QP's next WR once its last one is sent and
        // POST_LAG other packets have followed it. More WRs at once would be read ahead
        // and sent together in one visit of the QP.
        tb_env::mac[0].pause(0);
        for (int q = 0; q < qps; q++) begin
          post_imms(first_qp + q, wr_bytes, 1, 0);
        end
        tsh_ref_tests::wait_us(5.0);
        tb_env::mac[0].resume(0);
        for (int round = 1; round < wrs; round++) begin
          for (int q = 0; q < qps; q++) begin
            int qp = first_qp + q;
            realtime deadline = $realtime + POST_WAIT_US * US;
            forever begin
              for (; scanned < meter.frame_qp.size(); scanned++) begin
                if (meter.frame_is_data[scanned] && !meter.frame_is_repeat[scanned]) begin
                  sent++;
                  sent_of[meter.frame_qp[scanned]] = sent_of.exists(meter.frame_qp[scanned]) ?
                                                     sent_of[meter.frame_qp[scanned]] + 1 : 1;
                  last_sent_at[meter.frame_qp[scanned]] = sent;
                end
              end
              if ((sent_of.exists(qp) && sent_of[qp] >= round && sent - last_sent_at[qp] >= POST_LAG) ||
                  $realtime > deadline) begin
                break;
              end
              sys.wait_cycles(16);
            end
            if ($realtime > deadline) begin
              tb_env::error($sformatf("QP %0d: WR %0d not sent within %0.0f us", qp, round - 1,
                                      POST_WAIT_US));
              return;
            end
            post_imms(qp, wr_bytes, 1, round);
          end
        end
      end

      tsh_ref_tests::finish(4000.0);
      sampling = 0;

      // Window from 10% to 90% of the first-copy payload, by frame start
      foreach (meter.frame_start[i]) begin
        if (!meter.frame_is_data[i]) begin
          continue;
        end
        if (meter.frame_is_repeat[i]) begin
          resends++;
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
      if (from < 0 || stop <= from) begin
        tb_env::error("throughput window not reached");
        return;
      end
      foreach (meter.frame_start[i]) begin
        if (meter.frame_is_data[i] && !meter.frame_is_repeat[i] && meter.frame_start[i] >= from &&
            meter.frame_start[i] < stop) begin
          window_bytes += meter.frame_payload[i];
        end
      end
      gbps = real'(window_bytes) * 8.0 / ((stop - from) / 1000.0);

      foreach (payload_reads[i]) begin
        realtime at = trace_start + i * CLOCK_PERIOD_PS;
        if (at >= from && at < stop) begin
          samples++;
          payload_sum += payload_reads[i];
          wqe_sum += wqe_reads[i];
          if (payload_reads[i] >= MAX_PAYLOAD_READS) begin
            payload_full++;
          end
          if (wqe_reads[i] >= MAX_WQE_READS) begin
            wqe_full++;
          end
        end
      end
      if (all_misses) begin
        context_reuse(from, stop, send_reuse, ack_reuse);
        $display("SCHED perf_imm context reuse in the window: at least %0d other QPs between two sends of a QP, %0d between a send or ACK and the QP's next ACK",
                 send_reuse, ack_reuse);
        tb_env::check(send_reuse >= CACHE_LINES && ack_reuse >= CACHE_LINES,
                      $sformatf("only %0d other QPs between two sends and %0d before an ACK, so not every context access misses the %0d-line cache",
                                send_reuse, ack_reuse, CACHE_LINES));
      end
      $display("PERF qps=%0d wr_bytes=%0d payload_gbps=%0.1f target=%s", qps, wr_bytes, gbps,
               target > 0.0 ? $sformatf("%0.0f", target) : "none");
      $display("SCHED perf_imm window=%0.1f..%0.1f us resends=%0d payload reads %0.1f outstanding on average, 16 in %0.1f%% of cycles; WQE reads %0.1f outstanding on average, 8 in %0.1f%% of cycles",
               to_us(from), to_us(stop), resends,
               samples > 0 ? real'(payload_sum) / real'(samples) : 0.0,
               samples > 0 ? 100.0 * real'(payload_full) / real'(samples) : 0.0,
               samples > 0 ? real'(wqe_sum) / real'(samples) : 0.0,
               samples > 0 ? 100.0 * real'(wqe_full) / real'(samples) : 0.0);
      if (target > 0.0) begin
        tb_env::check(gbps >= target, $sformatf("payload rate %0.1f Gb/s with %0d QPs of %0d-byte write-with-immediates, under the target %0.0f",
                                                gbps, qps, wr_bytes, target));
      end
    endtask

    // Write-with-immediates of one size for engine A with one doorbell, each buffer on a
    // 4 KB boundary
    static task post_imms(int qp, int wr_bytes, int count, int first_index);
      tb_wqe wqes[$];
      bit [1:0] resp;
      for (int w = 0; w < count; w++) begin
        // Destination with the model's guard bytes just below the boundary
        tsh_ref_tests::next_dst[1] = tsh_ref_tests::round_up_4k(
            tsh_ref_tests::next_dst[1] + 48'(REF_GUARD_BYTES)) - 48'(REF_GUARD_BYTES);
        wqes.push_back(tsh_ref_tests::make_wr(0, wr_bytes, 1'b1,
                                              32'h9E00_0000 | 32'(qp * 256 + first_index + w)));
      end
      tsh_ref_tests::post(0, qp, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell of %0d WRs answered %0d", qp,
                                                 count, resp));
    endtask

    // Fewest other QPs touched before a QP's context is touched again, over engine A's data
    // frame starts and ACK arrivals in a window, kept apart for sends and ACKs. A QP's first
    // touch is not counted.
    static function void context_reuse(realtime from, realtime stop, output int send_min,
                                       output int ack_min);
      int recent[$];
      int send_at = 0;
      int ack_at = 0;
      send_min = -1;
      ack_min = -1;
      while (send_at < meter.frame_start.size() || ack_at < meter.ack_time.size()) begin
        bit is_ack;
        int qp;
        realtime at;
        int found[$];
        if (send_at < meter.frame_start.size() && !meter.frame_is_data[send_at]) begin
          send_at++;
          continue;
        end
        is_ack = send_at >= meter.frame_start.size() ||
                 (ack_at < meter.ack_time.size() && meter.ack_time[ack_at] < meter.frame_start[send_at]);
        qp = is_ack ? meter.ack_qp[ack_at] : meter.frame_qp[send_at];
        at = is_ack ? meter.ack_time[ack_at] : meter.frame_start[send_at];
        if (is_ack) begin
          ack_at++;
        end else begin
          send_at++;
        end
        found = recent.find_first_index(x) with (x == qp);
        if (found.size() > 0) begin
          if (at >= from && at < stop) begin
            if (is_ack && (ack_min < 0 || found[0] < ack_min)) begin
              ack_min = found[0];
            end
            if (!is_ack && (send_min < 0 || found[0] < send_min)) begin
              send_min = found[0];
            end
          end
          recent.delete(found[0]);
        end
        recent.push_front(qp);
      end
    endfunction

    // ----------------------------------------------------------------------------------------
    // Deficit round robin with short and long WRs

    // Four QPs post WRs of 1 to 8 KB and two post 1 MiB WRs, all at MTU 4,096, with the
    // memory latency of the throughput target (1 us). Over the window in which every QP has
    // data, each QP's payload must be within 5% of the equal share, measured as in
    // test_drr_fair. The quantum is that test's 6,000 bytes, because a window of n rounds
    // can be off by one quantum per QP, and at the reset quantum the window holds only
    // about 12 rounds.
    static task test_drr_mixed();
      localparam int SMALL_QPS = 4;
      localparam int LARGE_QPS = 2;
      localparam int QPS = SMALL_QPS + LARGE_QPS;
      localparam int FIRST_QP = 700;
      localparam int SMALL_WRS = 200;
      localparam int SMALL_MIN_BYTES = 1024;
      localparam int SMALL_MAX_BYTES = 8192;
      localparam int LARGE_WRS = 2;
      localparam int LARGE_WR_BYTES = 1 << 20;
      localparam real WARMUP_US = 10.0;
      localparam real MIN_WINDOW_US = 50.0;
      longint share[QPS];
      longint total = 0;
      real mean;
      realtime from = 0;
      realtime stop = -1;
      int quantum = 6000;

      void'($value$plusargs("SCHED_QUANTUM=%d", quantum));
      for (int engine = 0; engine < 2; engine++) begin
        mem[engine].latency_mean_ns = 1000;
        mem[engine].latency_jitter_pct = 0;
      end
      setup(10, 1'b1);
      fw[0].write_ok(REG_DRR_QUANTUM, 32'(quantum));
      for (int i = 0; i < QPS; i++) begin
        connect(FIRST_QP + i, MTU_4096, i % 2 == 1, NOT_PACED);
      end

      for (int i = 0; i < QPS; i++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        if (i < SMALL_QPS) begin
          for (int w = 0; w < SMALL_WRS; w++) begin
            wqes.push_back(tsh_ref_tests::make_wr(0, int'(rng.range(SMALL_MIN_BYTES, SMALL_MAX_BYTES)),
                                                  1'b0, 0));
          end
        end else begin
          for (int w = 0; w < LARGE_WRS; w++) begin
            wqes.push_back(tsh_ref_tests::make_wr(0, LARGE_WR_BYTES, 1'b0, 0));
          end
        end
        tsh_ref_tests::post(0, FIRST_QP + i, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", FIRST_QP + i, resp));
      end
      tsh_ref_tests::finish(3000.0);

      // Window: every QP has started and none has sent its last packet
      for (int i = 0; i < QPS; i++) begin
        realtime first = meter.first_start(FIRST_QP + i);
        realtime last = meter.last_start(FIRST_QP + i);
        if (first > from) begin
          from = first;
        end
        if (stop < 0 || last < stop) begin
          stop = last;
        end
      end
      from += WARMUP_US * US;
      $display("SCHED drr_mixed window=%0.1f..%0.1f us quantum=%0d", to_us(from), to_us(stop), quantum);
      if (stop - from < MIN_WINDOW_US * US) begin
        tb_env::error($sformatf("the window in which every QP has data is %0.1f us, under %0.0f us",
                                to_us(stop - from), MIN_WINDOW_US));
        return;
      end

      for (int i = 0; i < QPS; i++) begin
        share[i] = meter.payload(FIRST_QP + i, from, stop);
        total += share[i];
      end
      mean = real'(total) / real'(QPS);
      for (int i = 0; i < QPS; i++) begin
        real error = (real'(share[i]) - mean) / mean;
        string kind = i < SMALL_QPS ? "1 to 8 KB" : "1 MiB";
        $display("SCHED drr_mixed qp=%0d wrs=%s payload_bytes=%0d packets=%0d share_error_pct=%0.2f",
                 FIRST_QP + i, kind, share[i], meter.packets(FIRST_QP + i, from, stop), 100.0 * error);
        tb_env::check(error <= SHARE_TOLERANCE && error >= -SHARE_TOLERANCE,
                      $sformatf("QP %0d (WRs of %s) sent %0d payload bytes in the window, %0.1f%% off the equal share",
                                FIRST_QP + i, kind, share[i], 100.0 * error));
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // QP_RATE as the ceiling of AIMD

    static function bit [15:0] aimd_raise_to(bit [15:0] rate, bit [15:0] step, bit [15:0] ceiling);
      return int'(rate) + int'(step) > int'(ceiling) ? ceiling : rate + step;
    endfunction

    static function bit [15:0] aimd_cut_to(bit [15:0] rate, int shift, bit [15:0] rate_min,
                                           bit [15:0] ceiling);
      bit [15:0] cut = aimd_cut(rate, shift, rate_min);
      return cut > ceiling ? ceiling : cut;
    endfunction

    // One QP written at a quarter of the 200 Gb/s base, with every AIMD register at its reset
    // value. It must send at that rate for 1 ms while unmarked ACKs keep coming, take at
    // least one cut while the fabric marks its frames, and climb back to QP_RATE and no
    // higher. The rate field is read through CTX_READ every few microseconds, and each change
    // between two reads must be one cut, one step capped at QP_RATE, or both.
    static task test_rate_ceiling();
      localparam int QP = 460;
      localparam bit [15:0] SPORT = 16'hC460;
      localparam bit [15:0] CEILING = 16'h4000;
      localparam int DEC_SHIFT = 1;
      localparam bit [15:0] INC_STEP = 16'h0400;
      localparam int DEC_TICKS = 80;
      localparam int INC_TICKS = 80;
      localparam bit [15:0] RATE_MIN = 16'h0400;
      localparam real TICK_US = 0.125;
      localparam real WARMUP_US = 20.0;
      localparam real HOLD_US = 1000.0;
      localparam real MARK_US = 15.0;
      localparam real RECOVERY_LIMIT_US = 400.0;
      localparam real SETTLED_US = 100.0;
      localparam real GUARD_US = 3.0;
      localparam real SAMPLE_US = 4.0;
      localparam real POSTED_US = 1700.0;
      localparam real ACK_GAP_US = 3.0;
      real expected = paced_gbps(CEILING, 1'b1);
      bit [31:0] value;
      realtime hold_from;
      realtime hold_to;
      realtime mark_on;
      realtime lowest_at = -1;
      realtime recovered_at = -1;
      realtime settled_to;
      real climb_us;
      bit [15:0] lowest = CEILING;
      realtime sample_time[$];
      bit [15:0] sample_rate[$];
      bit sample_ok[$];
      bit sampling = 1;
      int hold_mismatches = 0;
      int above = 0;
      realtime last_sampled_cut = -1;
      realtime last_sampled_increase = -1;

      setup(10, 1'b1);

      // AIMD registers at their reset values
      fw[0].read_ok(REG_AIMD_DEC_SHIFT, value);
      tb_env::check(value == DEC_SHIFT, $sformatf("AIMD_DEC_SHIFT reads %0d", value));
      fw[0].read_ok(REG_AIMD_INC_STEP, value);
      tb_env::check(value == 32'(INC_STEP), $sformatf("AIMD_INC_STEP reads 0x%04h", value));
      fw[0].read_ok(REG_AIMD_DEC_INTERVAL, value);
      tb_env::check(value == DEC_TICKS, $sformatf("AIMD_DEC_INTERVAL reads %0d", value));
      fw[0].read_ok(REG_AIMD_INC_INTERVAL, value);
      tb_env::check(value == INC_TICKS, $sformatf("AIMD_INC_INTERVAL reads %0d", value));
      fw[0].read_ok(REG_RATE_MIN, value);
      tb_env::check(value == 32'(RATE_MIN), $sformatf("RATE_MIN reads 0x%04h", value));

      connect(QP, MTU_4096, 1'b0, CEILING, 0, SPORT);
      post_bytes(QP, longint'(expected * POSTED_US * 1000.0 / 8.0), 40_001, 60_000);

      fork
        while (sampling) begin
          bit [15:0] rate;
          bit ok;
          realtime at = $realtime;
          read_rate(QP, rate, ok);
          sample_time.push_back(at);
          sample_rate.push_back(rate);
          sample_ok.push_back(ok);
          sys.wait_cycles(int'(SAMPLE_US * CYCLES_PER_US));
        end
      join_none

      // 1 ms at QP_RATE
      while (meter.first_start(QP) < 0) begin
        sys.wait_cycles(100);
      end
      hold_from = meter.first_start(QP) + WARMUP_US * US;
      hold_to = hold_from + HOLD_US * US;
      sys.wait_cycles(int'((hold_to - $realtime) / US * CYCLES_PER_US) + 1);
      void'(check_rate("rate_ceiling hold", QP, hold_from, hold_to, expected));
      foreach (sample_time[i]) begin
        if (sample_time[i] >= hold_from && sample_time[i] < hold_to &&
            (!sample_ok[i] || sample_rate[i] != CEILING)) begin
          hold_mismatches++;
          if (hold_mismatches <= 4) begin
            tb_env::error($sformatf("rate field 0x%04h at %0.1f us while held, QP_RATE is 0x%04h",
                                    sample_rate[i], to_us(sample_time[i]), CEILING));
          end
        end
      end
      $display("SCHED rate_ceiling hold %0.1f..%0.1f us, %0d rate field reads off QP_RATE",
               to_us(hold_from), to_us(hold_to), hold_mismatches);
      tb_env::check(hold_mismatches == 0, $sformatf("%0d rate field reads off QP_RATE in the hold",
                                                    hold_mismatches));

      // Marking, then the climb back
      mark_on = $realtime;
      tb_env::fabric.mark_sport(int'(SPORT), mark_on, mark_on + MARK_US * US);
      sys.wait_cycles(int'(MARK_US * CYCLES_PER_US));
      while (recovered_at < 0 && $realtime < mark_on + (MARK_US + RECOVERY_LIMIT_US) * US) begin
        sys.wait_cycles(int'(SAMPLE_US * CYCLES_PER_US));
        foreach (sample_time[i]) begin
          if (sample_time[i] < mark_on || !sample_ok[i]) begin
            continue;
          end
          if (sample_rate[i] < lowest) begin
            lowest = sample_rate[i];
            lowest_at = sample_time[i];
          end
          if (lowest_at >= 0 && sample_time[i] > lowest_at && sample_rate[i] == CEILING &&
              recovered_at < 0) begin
            recovered_at = sample_time[i];
          end
        end
      end
      tb_env::check(tb_env::fabric.marked_in_window[0] > 0, "the fabric marked no frame");
      $display("SCHED rate_ceiling mark_on=%0.1f us marked_frames=%0d lowest=0x%04h at %0.1f us, back at QP_RATE by %0.1f us",
               to_us(mark_on), tb_env::fabric.marked_in_window[0], lowest, to_us(lowest_at),
               to_us(recovered_at));
      if (lowest_at < 0) begin
        tb_env::error("the rate field never fell below QP_RATE while the frames were marked");
        sampling = 0;
        tsh_ref_tests::finish(3000.0);
        return;
      end
      if (recovered_at < 0) begin
        tb_env::error($sformatf("the rate field did not return to QP_RATE within %0.0f us of the marking",
                                RECOVERY_LIMIT_US));
        sampling = 0;
        tsh_ref_tests::finish(3000.0);
        return;
      end

      // Each step needs an increase interval and then an ACK, which comes within the ACK
      // timer of the last packet
      climb_us = real'((int'(CEILING) - int'(lowest) + int'(INC_STEP) - 1) / int'(INC_STEP)) *
                 (INC_TICKS * TICK_US + ACK_GAP_US) + 2.0 * SAMPLE_US;
      tb_env::check(recovered_at - lowest_at <= climb_us * US,
                    $sformatf("the rate field took %0.1f us to climb from 0x%04h to QP_RATE, bound %0.1f us",
                              to_us(recovered_at - lowest_at), lowest, climb_us));

      // Settled at QP_RATE
      settled_to = recovered_at + (GUARD_US + SETTLED_US) * US;
      sys.wait_cycles(int'((settled_to - $realtime) / US * CYCLES_PER_US) + 1);
      sampling = 0;
      void'(check_rate("rate_ceiling after recovery", QP, recovered_at + GUARD_US * US, settled_to,
                       expected));

      // Every read at or under QP_RATE, every change a cut or a capped step
      foreach (sample_time[i]) begin
        if (sample_ok[i] && sample_rate[i] > CEILING) begin
          above++;
          if (above <= 4) begin
            tb_env::error($sformatf("rate field 0x%04h at %0.1f us, above QP_RATE 0x%04h",
                                    sample_rate[i], to_us(sample_time[i]), CEILING));
          end
        end
      end
      tb_env::check(above == 0, $sformatf("%0d rate field reads above QP_RATE", above));
      for (int i = 1; i < sample_time.size(); i++) begin
        bit [15:0] was = sample_rate[i-1];
        bit [15:0] now_rate = sample_rate[i];
        bit [15:0] cut = aimd_cut_to(was, DEC_SHIFT, RATE_MIN, CEILING);
        bit [15:0] raised = aimd_raise_to(was, INC_STEP, CEILING);
        bit was_cut;
        bit was_raised;
        if (!sample_ok[i] || !sample_ok[i-1] || now_rate == was) begin
          continue;
        end
        if (now_rate == cut) begin
          was_cut = 1;
          was_raised = 0;
        end else if (now_rate == raised) begin
          was_cut = 0;
          was_raised = 1;
        end else begin
          was_cut = now_rate == aimd_raise_to(cut, INC_STEP, CEILING) ||
                    now_rate == aimd_cut_to(raised, DEC_SHIFT, RATE_MIN, CEILING);
          was_raised = was_cut;
        end
        tb_env::check(was_cut || was_raised,
                      $sformatf("rate field went from 0x%04h to 0x%04h by %0.1f us, not one cut (0x%04h) or one capped step (0x%04h) or both",
                                was, now_rate, to_us(sample_time[i]), cut, raised));
        if (was_cut && last_sampled_cut >= 0) begin
          tb_env::check(sample_time[i] - last_sampled_cut > (DEC_TICKS * TICK_US - SAMPLE_US) * US,
                        $sformatf("two cuts within %0.1f us, by %0.1f us",
                                  to_us(sample_time[i] - last_sampled_cut), to_us(sample_time[i])));
        end
        if (was_raised && last_sampled_increase >= 0) begin
          tb_env::check(sample_time[i] - last_sampled_increase > (INC_TICKS * TICK_US - SAMPLE_US) * US,
                        $sformatf("two increases within %0.1f us, by %0.1f us",
                                  to_us(sample_time[i] - last_sampled_increase), to_us(sample_time[i])));
        end
        if (was_cut) begin
          last_sampled_cut = sample_time[i];
        end
        if (was_raised) begin
          last_sampled_increase = sample_time[i];
        end
      end
      tb_env::check(sample_ok[sample_ok.size() - 1] && sample_rate[sample_rate.size() - 1] == CEILING,
                    $sformatf("rate field 0x%04h at the end, QP_RATE is 0x%04h",
                              sample_rate[sample_rate.size() - 1], CEILING));
      tsh_ref_tests::finish(3000.0);
      tb_env::check(meter.last_start(QP) >= settled_to, "the QP ran out of data before the last check");
    endtask

    // ----------------------------------------------------------------------------------------
    // Register port under a pause

    // Register accesses that are not doorbells, taken in turn between the doorbells. The
    // written values are the ones the registers already hold, or clear a counter the test
    // does not use.
    static task other_access(int turn, int qp);
      bit [31:0] value;
      case (turn % 8)
        0: fw[0].read_ok(REG_STATUS, value);
        1: fw[0].write_ok(REG_DSCP, 0);
        2: fw[0].read_ok(REG_COUNTER + 20'(4 * CNT_TX_FRAMES), value);
        3: begin
          bit [15:0] rate;
          bit ok;
          read_rate(qp, rate, ok);
          tb_env::check(ok, $sformatf("context read of QP %0d did not finish", qp));
        end
        4: fw[0].write_ok(REG_DRR_QUANTUM, 32'h10000);
        5: fw[0].read_ok(REG_CQ + 20'(32 * tsh_ref_tests::SEND_CQ) + CQ_PI, value);
        6: fw[0].write_ok(REG_COUNTER + 20'(4 * 22), 0);
        default: fw[0].read_ok(REG_QP_CMD_STATUS, value);
      endcase
    endtask

    // 192 QPs of priority 0 get a WR each and are sending when priority 0 is paused. In the
    // pause 64 of them get a second WR, each doorbell followed by another register access,
    // a spare QP of priority 0 is opened and given a WR, another one that holds data is
    // moved to ERROR, and firmware goes on reading and writing until the pause ends. Every
    // access from the first doorbell on must be answered within 256 cycles of its address,
    // and once the pause ends every QP must send the rest of its data, with memory and
    // completions as the model predicts.
    static task test_doorbell_pause();
      localparam int QPS = 192;
      localparam int FIRST_QP = 600;
      localparam int SECOND_WRS = 64;
      localparam int PRIO = 0;
      localparam int FIRST_MIN_BYTES = 24 * 1024;
      localparam int FIRST_MAX_BYTES = 64 * 1024;
      localparam int SECOND_MIN_BYTES = 4096;
      localparam int SECOND_MAX_BYTES = 16384;
      localparam real RUN_BEFORE_PAUSE_US = 10.0;
      localparam real PAUSE_BEFORE_DOORBELLS_US = 5.0;
      localparam real HOLD_US = 60.0;
      localparam int ACCESS_BOUND_CYCLES = 256;
      localparam int OPENED_QP = 880;
      localparam int FAILED_QP = 881;
      tb_mac_ctrl mac = tb_env::mac[0];
      tsh_sched_access_timer timer = new(fw[0].vif);
      int doorbells = 0;
      int others = 0;
      int worst_write = 0;
      int worst_read = 0;
      bit [19:0] worst_write_addr;
      bit [19:0] worst_read_addr;
      int late = 0;
      int short_qps = 0;
      int backlogged = 0;
      longint expected_bytes[int];
      realtime pause_from;
      realtime pause_to;

      setup(10, 1'b1);
      for (int i = 0; i < QPS; i++) begin
        connect(FIRST_QP + i, MTU_4096, i % 2 == 1, NOT_PACED, PRIO);
      end
      connect(FAILED_QP, MTU_4096, 1'b0, NOT_PACED, PRIO);
      post_bytes(FAILED_QP, 256 * 1024, FIRST_MIN_BYTES, FIRST_MAX_BYTES);
      fork
        timer.watch();
      join_none
      sys.wait_cycles(1);

      for (int i = 0; i < QPS; i++) begin
        int length = int'(rng.range(FIRST_MIN_BYTES, FIRST_MAX_BYTES));
        tb_wqe wqes[$];
        bit [1:0] resp;
        wqes.push_back(tsh_ref_tests::make_wr(0, length, 1'b0, 0));
        expected_bytes[FIRST_QP + i] = length;
        tsh_ref_tests::post(0, FIRST_QP + i, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", FIRST_QP + i, resp));
        doorbells++;
      end
      sys.wait_cycles(int'(RUN_BEFORE_PAUSE_US * CYCLES_PER_US));

      mac.pause(PRIO);
      pause_from = $realtime;
      sys.wait_cycles(int'(PAUSE_BEFORE_DOORBELLS_US * CYCLES_PER_US));

      // Doorbells between other accesses
      for (int i = 0; i < SECOND_WRS; i++) begin
        int qp = FIRST_QP + 3 * i;
        int length = int'(rng.range(SECOND_MIN_BYTES, SECOND_MAX_BYTES));
        tb_wqe wqes[$];
        bit [1:0] resp;
        wqes.push_back(tsh_ref_tests::make_wr(0, length, 1'b0, 0));
        expected_bytes[qp] += length;
        tsh_ref_tests::post(0, qp, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", qp, resp));
        doorbells++;
        other_access(others, qp);
        others++;

        // A QP opened and one failed in the middle of the doorbells
        if (i == SECOND_WRS / 4) begin
          connect(OPENED_QP, MTU_4096, 1'b0, NOT_PACED, PRIO);
          wqes.delete();
          wqes.push_back(tsh_ref_tests::make_wr(0, SECOND_MAX_BYTES, 1'b0, 0));
          expected_bytes[OPENED_QP] = SECOND_MAX_BYTES;
          tsh_ref_tests::post(0, OPENED_QP, wqes, resp);
          tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", OPENED_QP, resp));
          doorbells++;
        end
        if (i == SECOND_WRS / 2) begin
          int result;
          fw[0].qp_modify(FAILED_QP, QPS_ERROR, null, result);
          tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", FAILED_QP, result));
        end
      end

      // The pause holds with firmware still busy
      while ($realtime < pause_from + HOLD_US * US) begin
        other_access(others, FIRST_QP + others % QPS);
        others++;
      end
      pause_to = $realtime;
      timer.running = 0;
      mac.resume(PRIO);
      tsh_ref_tests::finish(2000.0);
      tsh_ref_tests::release_qp(0, FAILED_QP);

      foreach (timer.write_cycles[i]) begin
        if (timer.write_cycles[i] > worst_write) begin
          worst_write = timer.write_cycles[i];
          worst_write_addr = timer.write_addr[i];
        end
        if (timer.write_cycles[i] > ACCESS_BOUND_CYCLES) begin
          late++;
          if (late <= 6) begin
            tb_env::error($sformatf("write to 0x%05h answered after %0d cycles, bound %0d",
                                    timer.write_addr[i], timer.write_cycles[i], ACCESS_BOUND_CYCLES));
          end
        end
      end
      foreach (timer.read_cycles[i]) begin
        if (timer.read_cycles[i] > worst_read) begin
          worst_read = timer.read_cycles[i];
          worst_read_addr = timer.read_addr[i];
        end
        if (timer.read_cycles[i] > ACCESS_BOUND_CYCLES) begin
          late++;
          if (late <= 6) begin
            tb_env::error($sformatf("read of 0x%05h answered after %0d cycles, bound %0d",
                                    timer.read_addr[i], timer.read_cycles[i], ACCESS_BOUND_CYCLES));
          end
        end
      end
      $display("SCHED doorbell_pause doorbells=%0d other_calls=%0d writes=%0d reads=%0d worst_write=%0d cycles (0x%05h) worst_read=%0d cycles (0x%05h) bound=%0d late=%0d",
               doorbells, others, timer.write_cycles.size(), timer.read_cycles.size(), worst_write,
               worst_write_addr, worst_read, worst_read_addr, ACCESS_BOUND_CYCLES, late);
      tb_env::check(late == 0, $sformatf("%0d register accesses answered after %0d cycles", late,
                                         ACCESS_BOUND_CYCLES));

      // No priority 0 frame late into the pause, and every QP's data sent after it
      tb_env::check(mac.xoff_violations == 0,
                    $sformatf("%0d frames started after the pause reaction time", mac.xoff_violations));
      foreach (expected_bytes[qp]) begin
        longint sent_by_end = meter.payload(qp, 0, pause_to);
        longint sent_after = meter.payload(qp, pause_to, $realtime);
        if (sent_by_end < expected_bytes[qp]) begin
          backlogged++;
        end
        if (sent_by_end + sent_after < expected_bytes[qp] ||
            sent_by_end < expected_bytes[qp] && sent_after == 0) begin
          short_qps++;
          if (short_qps <= 6) begin
            tb_env::error($sformatf("QP %0d sent %0d payload bytes up to the end of the pause and %0d after it, posted %0d",
                                    qp, sent_by_end, sent_after, expected_bytes[qp]));
          end
        end
      end
      $display("SCHED doorbell_pause %0d of %0d QPs had data left when the pause ended", backlogged,
               expected_bytes.size());
      tb_env::check(backlogged >= QPS / 2, $sformatf("only %0d QPs had data left when the pause ended",
                                                     backlogged));
      tb_env::check(short_qps == 0, $sformatf("%0d QPs did not send all their data", short_qps));
    endtask

    // ----------------------------------------------------------------------------------------
    // Flush of a QP parked on the pacing wheel

    // One word of a QP's context, through a read command
    static task read_context(int qp, int word, output bit [31:0] value, output bit ok);
      bit [31:0] status;
      int polls = 0;
      fw[0].write_ok(REG_QP_CMD, 32'(qp & 10'h3FF));
      do begin
        fw[0].read_ok(REG_QP_CMD_STATUS, status);
        polls++;
      end while (status[0] && polls < 1000);
      ok = !status[0] && status[7:4] == MOD_OK;
      fw[0].read_ok(REG_CTX_READ0 + 20'(4 * word), value);
    endtask

    // A QP paced at 0x0040 with MTU 4,096 waits more than the wheel's 255 slots for each
    // packet after the first. Once it is parked and its first packets are acknowledged,
    // firmware moves it to ERROR and then to RESET. The scheduler must let go of it within
    // 1 us of the ERROR, so RESET is taken as soon as the flush completions are written and
    // the retransmit timer has let go, long before the QP's slot. The QP is then opened
    // again at both ends and must carry a new WR at once.
    static task test_flush_parked();
      localparam int QP = 300;
      localparam bit [15:0] SLOW_RATE = 16'h0040;
      localparam int LIST_WHEEL = 3;
      localparam real PARKED_US = 50.0;
      localparam int RTO_US = 10;
      localparam real RELEASE_US = 1.0;
      localparam real RESET_MARGIN_US = 1.0;
      localparam real RESET_POLL_US = 0.5;
      localparam real RESET_POLL_LIMIT_US = 300.0;
      localparam real REUSE_START_US = 20.0;
      // No bound is stated for the flush completions themselves
      localparam real FLUSH_BOUND_US = 10.0;
      tb_wqe wqes[$];
      bit [1:0] resp;
      bit [31:0] word;
      bit ok;
      int result;
      int sent_before;
      int tries = 0;
      tsh_ref_qp q;
      realtime parked_from;
      realtime error_at;
      realtime flushed_at = -1;
      realtime reset_due;
      realtime reset_at = -1;
      realtime reuse_posted;
      realtime reuse_first = -1;

      // A short RTO keeps the retransmit timer, which lets go of a QP only at its next visit,
      // well inside the wheel slot's wait
      setup(10, 1'b1);
      hold_rates();
      connect(QP, MTU_4096, 1'b0, SLOW_RATE, 0, 16'hC101, RTO_US);

      // The bucket holds two full packets at most, so a WR of four leaves the QP parked
      wqes.push_back(tsh_ref_tests::make_wr(0, 4 * 4096, 1'b0, 0));
      wqes.push_back(tsh_ref_tests::make_wr(0, 2 * 4096, 1'b0, 0));
      tsh_ref_tests::post(0, QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", QP, resp));
      while (meter.first_start(QP) < 0) begin
        sys.wait_cycles(100);
      end
      parked_from = meter.last_start(QP);
      sys.wait_cycles(int'(PARKED_US * CYCLES_PER_US));

      // Still parked: no packet since, and the context says wheel
      sent_before = meter.packets(QP, 0, $realtime);
      tb_env::check(meter.last_start(QP) == parked_from,
                    $sformatf("QP %0d sent again %0.1f us after its first packet", QP,
                              to_us(meter.last_start(QP) - meter.first_start(QP))));
      read_context(QP, 10, word, ok);
      tb_env::check(ok && word[27:26] == 2'(LIST_WHEEL),
                    $sformatf("QP %0d: context list field %0d before the flush, expected %0d (wheel)",
                              QP, word[27:26], LIST_WHEEL));

      // ERROR, flush completions, RESET
      error_at = $realtime;
      fw[0].qp_modify(QP, QPS_ERROR, null, result);
      tb_env::check(result == MOD_OK, $sformatf("RTS to ERROR gave %0d", result));
      q = tsh_ref_tests::model.find_qp(0, QP);
      while (flushed_at < 0 && $realtime < error_at + RESET_POLL_LIMIT_US * US) begin
        tsh_ref_tests::poll_all();
        if (q.done() && q.error_cqes == 1) begin
          flushed_at = $realtime;
        end else begin
          sys.wait_cycles(int'(RESET_POLL_US * CYCLES_PER_US));
        end
      end
      tb_env::check(flushed_at >= 0 && flushed_at - error_at <= FLUSH_BOUND_US * US,
                    $sformatf("flush completions %0.1f us after the move to ERROR, bound %0.1f us",
                              to_us(flushed_at - error_at), FLUSH_BOUND_US));
      if (flushed_at < 0) begin
        return;
      end
      reset_due = flushed_at > error_at + RELEASE_US * US ? flushed_at : error_at + RELEASE_US * US;
      if ($realtime < reset_due) begin
        sys.wait_cycles(int'((reset_due - $realtime) / US * CYCLES_PER_US) + 1);
      end
      while (reset_at < 0 && $realtime < error_at + RESET_POLL_LIMIT_US * US) begin
        fw[0].qp_modify(QP, QPS_RESET, null, result);
        tries++;
        if (result == MOD_OK) begin
          reset_at = $realtime;
        end else begin
          tb_env::check(result == MOD_FLUSH_PENDING, $sformatf("ERROR to RESET gave %0d", result));
          sys.wait_cycles(int'(RESET_POLL_US * CYCLES_PER_US));
        end
      end
      $display("SCHED flush_parked parked at %0.1f us, ERROR at %0.1f us, flush completions by %0.1f us, RESET by %0.1f us after %0d tries",
               to_us(parked_from), to_us(error_at), to_us(flushed_at), to_us(reset_at), tries);
      tb_env::check(meter.packets(QP, 0, $realtime) == sent_before,
                    $sformatf("QP %0d sent %0d packets after the move to ERROR", QP,
                              meter.packets(QP, 0, $realtime) - sent_before));
      tb_env::check(reset_at >= 0 && reset_at - reset_due <= (RTO_US + RESET_MARGIN_US) * US,
                    $sformatf("ERROR to RESET taken %0.1f us after the move to ERROR and %0.1f us after the flush completions, bound %0.1f us",
                              to_us(reset_at - error_at), to_us(reset_at - flushed_at),
                              RTO_US + RESET_MARGIN_US));
      if (reset_at < 0) begin
        return;
      end

      // Both ends opened again, and a new WR on the QP
      fw[1].qp_modify(QP, QPS_ERROR, null, result);
      tb_env::check(result == MOD_OK, $sformatf("partner RTS to ERROR gave %0d", result));
      tsh_ref_tests::release_qp(1, QP);
      connect(QP, MTU_4096, 1'b0, NOT_PACED);
      wqes.delete();
      wqes.push_back(tsh_ref_tests::make_wr(0, 64 * 1024, 1'b0, 0));
      reuse_posted = $realtime;
      tsh_ref_tests::post(0, QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell after the reset answered %0d", QP, resp));
      tsh_ref_tests::finish(500.0);
      foreach (meter.frame_start[i]) begin
        if (reuse_first < 0 && meter.frame_is_data[i] && meter.frame_qp[i] == QP &&
            meter.frame_start[i] >= reuse_posted) begin
          reuse_first = meter.frame_start[i];
        end
      end
      $display("SCHED flush_parked opened again at %0.1f us, first packet %0.1f us after the doorbell",
               to_us(reuse_posted), to_us(reuse_first - reuse_posted));
      tb_env::check(reuse_first >= 0 && reuse_first - reuse_posted <= REUSE_START_US * US,
                    $sformatf("the QP's first packet after it was opened again left %0.1f us after the doorbell, bound %0.1f us",
                              to_us(reuse_first - reuse_posted), REUSE_START_US));
    endtask
  endclass
endpackage
