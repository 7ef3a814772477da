// Top-level tests of small write-with-immediates under loss, held immediates and CQE bursts
`timescale 1ps / 1ps
package tsh_tests_imm_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam int CNT_HELD_IMM_DROPPED = 26;
  localparam bit [31:0] STICKY_CQE = 32'h1;
  localparam bit [31:0] STICKY_MSI = 32'h2;

  localparam int MAX_CQE_BEATS = 8;
  localparam bit [63:0] LOWER_HALF = 64'h0000_0000_FFFF_FFFF;
  localparam bit [63:0] UPPER_HALF = 64'hFFFF_FFFF_0000_0000;

  // Every CQE and MSI as it lands, and CQE bursts that break the burst rules
  class tsh_imm_log extends tb_observer;
    int cqe_engine[$];
    int cqe_cq[$];
    tb_cqe cqes[$];
    tb_mem_write cqe_writes[$];
    int msi_engine[$];
    int msi_cq[$];
    tb_mem_write msi_writes[$];
    int outside_ring;
    string first_outside = "";
    int bad_shape;
    string first_bad_shape = "";
    int multi_entry;

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      cqe_engine.push_back(engine);
      cqe_cq.push_back(cq);
      cqes.push_back(cqe);
      cqe_writes.push_back(write);
    endfunction

    virtual function void msi_write(int engine, int cq, bit [31:0] value, tb_mem_write write);
      msi_engine.push_back(engine);
      msi_cq.push_back(cq);
      msi_writes.push_back(write);
    endfunction

    virtual function void mem_write_data(int engine, tb_mem_write write);
      bit [47:0] last = write.addr + 48'(write.beats * BEAT_BYTES) - 1;

      // Up to 8 beats of two entries, only the first and last beat with one half strobed
      if (write.cqe) begin
        bit shape_ok = write.beats <= MAX_CQE_BEATS;
        multi_entry += write.byte_count() > CQE_BYTES;
        foreach (write.strb[beat]) begin
          bit [63:0] strobes = write.strb[beat];
          shape_ok &= strobes == '1 || beat == 0 && strobes == UPPER_HALF ||
                      beat == write.beats - 1 && strobes == LOWER_HALF;
        end
        if (!shape_ok) begin
          if (bad_shape == 0) begin
            first_bad_shape = $sformatf("engine %s: %0d-beat CQE burst at 0x%012h, first beat strobes 0x%016h",
                                        tb_env::engine_name(engine), write.beats, write.addr,
                                        write.strb[0]);
          end
          bad_shape++;
        end
      end
      for (int cq = 0; cq < NUM_CQ; cq++) begin
        bit [47:0] base;
        bit [47:0] ring_end;
        if (!tb_hooks::cq_valid[engine][cq]) begin
          continue;
        end
        base = tb_hooks::cq_base[engine][cq];
        ring_end = base + (48'(CQE_BYTES) << tb_hooks::cq_log2[engine][cq]) - 1;
        if (write.overlaps(base, ring_end) && (write.addr < base || last > ring_end)) begin
          if (outside_ring == 0) begin
            first_outside = $sformatf("engine %s CQ %0d: %0d-beat burst at 0x%012h, ring 0x%012h to 0x%012h",
                                      tb_env::engine_name(engine), cq, write.beats, write.addr,
                                      base, ring_end);
          end
          outside_ring++;
        end
      end
    endfunction

    // Positions in the log of the CQEs of one CQ, in the order they landed
    function void of_cq(int engine, int cq, output int positions[$]);
      positions.delete();
      foreach (cqes[i]) begin
        if (cqe_engine[i] == engine && cqe_cq[i] == cq) begin
          positions.push_back(i);
        end
      end
    endfunction

    function int msi_count(int engine, int cq);
      int count = 0;
      foreach (msi_writes[i]) begin
        count += msi_engine[i] == engine && msi_cq[i] == cq;
      end
      return count;
    endfunction

    function tb_mem_write last_msi(int engine, int cq);
      for (int i = msi_writes.size() - 1; i >= 0; i--) begin
        if (msi_engine[i] == engine && msi_cq[i] == cq) begin
          return msi_writes[i];
        end
      end
      return null;
    endfunction
  endclass

  // Completions, placement and frames of the 1,024-QP run, where the reference model would
  // keep too much history. WR w of QP q is one packet with PSN first_psn[q] + w, immediate
  // imm_of(q, w) and a 4 KB destination of its own. The destinations are packed one after
  // another from the base, and sources are shared between QPs.
  class tsh_imm_meter extends tb_observer;
    bit [47:0] destination;
    bit [47:0] source;
    int qps;
    int wrs;
    int wr_bytes;
    int sources;
    int first_qp;
    bit [23:0] first_psn[int];
    int send_next[int];
    int recv_next[int];
    int cq_count[2][NUM_CQ];
    int wrong_cqes;
    string first_wrong = "";
    longint placed[int];
    int wrong_bytes;
    int stray_beats;
    int sends[longint];
    int data_frames;
    int repeats;
    bit arrived[longint];
    realtime arrival_time[$];
    int arrival_bytes[$];

    static function bit [31:0] imm_of(int qp, int wr);
      return 32'h4A00_0000 | (32'(qp) << 8) | 32'(wr & 8'hFF);
    endfunction

    function bit [47:0] source_of(int qp, int wr);
      return source + 48'(((qp % sources) * wrs + wr) * wr_bytes);
    endfunction

    function bit [47:0] destination_of(int qp, int wr);
      return destination + 48'(longint'((qp - first_qp) * wrs + wr) * wr_bytes);
    endfunction

    function longint destination_bytes();
      return longint'(qps) * wrs * wr_bytes;
    endfunction

    function void wrong(int engine, tb_cqe cqe, string why);
      if (wrong_cqes == 0) begin
        first_wrong = $sformatf("engine %s %s (%s)", tb_env::engine_name(engine), cqe.describe(), why);
      end
      wrong_cqes++;
    endfunction

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      int count = cq_count[engine][cq];
      int size = 1 << tb_hooks::cq_log2[engine][cq];
      int qp = int'(cqe.qp);
      cq_count[engine][cq]++;
      if (index != count % size || cqe.phase != ((count / size) % 2 == 0) || !cqe.reserved_clear) begin
        wrong(engine, cqe, $sformatf("CQE number %0d, expected entry %0d phase %0d and clear reserved bytes",
                                     count, count % size, (count / size) % 2 == 0));
        return;
      end
      if (!send_next.exists(qp)) begin
        wrong(engine, cqe, "QP not in the run");
        return;
      end
      if (engine == 0) begin
        if (cqe.opcode != CQE_WRITE_IMM_SENT || cqe.status != ST_OK || send_next[qp] >= wrs ||
            cqe.sq_index != 16'(send_next[qp]) || cqe.imm != 0 || cqe.byte_len != 0 || cqe.psn != 0) begin
          wrong(engine, cqe, $sformatf("expected send completion of WR %0d", send_next[qp]));
          return;
        end
        send_next[qp]++;
        return;
      end
      if (cqe.opcode != CQE_WRITE_IMM_RECV || cqe.status != ST_OK || recv_next[qp] >= wrs ||
          cqe.imm != imm_of(qp, recv_next[qp]) || cqe.byte_len != 32'(wr_bytes) ||
          cqe.psn != 32'(24'(first_psn[qp] + 24'(recv_next[qp]))) || cqe.sq_index != 0) begin
        wrong(engine, cqe, $sformatf("expected receive completion of WR %0d", recv_next[qp]));
        return;
      end
      recv_next[qp]++;
    endfunction

    // Placement beats are compared with their source as they land
    virtual function void mem_write_data(int engine, tb_mem_write write);
      bit [47:0] high = destination + 48'(destination_bytes() - 1);
      if (engine != 1 || !write.overlaps(destination, high)) begin
        return;
      end
      for (int beat = 0; beat < write.strb.size(); beat++) begin
        bit [47:0] address = write.addr + 48'(beat * BEAT_BYTES);
        longint offset = longint'(address - destination);
        int index = int'(offset / wr_bytes);
        bit [511:0] expected;
        if (write.strb[beat] == 0) begin
          continue;
        end
        if (address < destination || address > high) begin
          stray_beats++;
          continue;
        end
        expected = tb_env::mem[0].read_line(source_of(first_qp + index / wrs, index % wrs) +
                                            48'(offset % wr_bytes));
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (write.strb[beat][lane] && write.data[beat][lane*8+:8] != expected[lane*8+:8]) begin
            wrong_bytes++;
          end
        end
        placed[index] = (placed.exists(index) ? placed[index] : 0) + longint'($countones(write.strb[beat]));
      end
    endfunction

    virtual function void frame(int engine, int dir, tb_frame captured);
      longint key;
      if (!captured.has_transport() || !captured.is_data()) begin
        return;
      end
      key = (longint'(captured.dest_qp()) << 24) | longint'(captured.psn());
      if (engine == 0 && dir == TB_DIR_TX) begin
        data_frames++;
        if (sends.exists(key)) begin
          repeats++;
          sends[key]++;
        end else begin
          sends[key] = 1;
        end
      end else if (engine == 1 && dir == TB_DIR_RX && !captured.corrupted && !captured.tuser &&
                   !arrived.exists(key)) begin
        arrived[key] = 1;
        arrival_time.push_back(captured.t_end);
        arrival_bytes.push_back(captured.payload_len());
      end
    endfunction

    function bit complete();
      foreach (send_next[qp]) begin
        if (send_next[qp] < wrs || recv_next[qp] < wrs) begin
          return 0;
        end
      end
      return 1;
    endfunction
  endclass

  class tsh_imm_tests;
    localparam real US = 1.0e6;

    // Requirement targets
    localparam real TARGET_LOSS_GBPS = 180.0;
    localparam real TARGET_RETX_RATIO = 1.05;

    // From a gap-filling resend's last beat at the receive port to the beat of the last
    // receive CQE on the memory port: the write latency plus this
    localparam real TARGET_GAP_FILL_OVER_LATENCY_US = 0.75;

    localparam int IMM_POOL_ENTRIES = 256;

    localparam int WR_BYTES_4K = 4096;
    localparam int LOSS_WRS = 2048;
    localparam int LOSS_WRS_1024 = 8;
    localparam int MIN_LOST = 10;

    static tsh_imm_log log;
    static tsh_imm_meter meter;

    static task run(string name, inout bit known);
      bit metered;
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ref_loss_imm_4k",
        "case_gap_fill_100",
        "case_imm_pool_exhaust",
        "case_cqe_burst_wrap": begin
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
        "ref_loss_imm_4k": test_loss_imm_4k(metered);
        "case_gap_fill_100": test_gap_fill_100();
        "case_imm_pool_exhaust": test_imm_pool_exhaust();
        "case_cqe_burst_wrap": test_cqe_burst_wrap();
        default: begin
        end
      endcase
      if (!metered) begin
        tsh_ref_tests::sb.final_check();
        tb_env::check(log.bad_shape == 0 && log.outside_ring == 0,
                      $sformatf("%0d CQE bursts of the wrong length or strobes (first %s), %0d outside their ring (first %s)",
                                log.bad_shape, log.first_bad_shape, log.outside_ring, log.first_outside));
      end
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

    static function int ceil_log2(int value);
      int bits = 0;
      while ((1 << bits) < value) begin
        bits++;
      end
      return bits;
    endfunction

    // Both ends of a QP from RESET to RTS, in the reference tests' layout with a ring size
    // and CQs of the test's choosing
    static task connect(int qp, int sq_log2, int send_cq = 0, int recv_cq = 1, int rto_us = 40);
      for (int engine = 0; engine < 2; engine++) begin
        automatic int e = engine;
        fork
          begin
            tb_qp_cfg cfg = new();
            int result;
            cfg.mtu_code = MTU_4096;
            cfg.num_paths = 2;
            cfg.sq_log2 = sq_log2;
            cfg.rto_us = rto_us;
            cfg.retry_limit = 3;
            cfg.send_cq = send_cq;
            cfg.recv_cq = recv_cq;
            cfg.dest_qp = qp;
            cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
            for (int path = 0; path < 4; path++) begin
              cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
              cfg.route[path] = path % 2;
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

    // A WR from engine A whose destination starts on a 4 KB boundary, with the model's guard
    // bytes just below it
    static function tb_wqe aligned_wr(int length, bit imm, bit [31:0] imm_value);
      tsh_ref_tests::next_dst[1] = tsh_ref_tests::round_up_4k(
          tsh_ref_tests::next_dst[1] + 48'(REF_GUARD_BYTES)) - 48'(REF_GUARD_BYTES);
      return tsh_ref_tests::make_wr(0, length, imm, imm_value);
    endfunction

    // Unique payload between the 10% and 90% points of all that arrived, in Gb/s
    static function real steady_gbps(realtime times[$], int bytes[$], output longint total);
      longint cumulative = 0;
      realtime t_low = -1;
      realtime t_high = -1;
      total = 0;
      foreach (bytes[i]) begin
        total += bytes[i];
      end
      foreach (bytes[i]) begin
        cumulative += bytes[i];
        if (t_low < 0 && cumulative >= total / 10) begin
          t_low = times[i];
        end
        if (t_high < 0 && cumulative >= total - total / 10) begin
          t_high = times[i];
        end
      end
      return t_high > t_low ? 0.8 * real'(total) * 8.0 / ((t_high - t_low) / 1000.0) : 0.0;
    endfunction

    // First arrival at engine B of a QP's PSN, or null
    static function tb_frame first_arrival(int qp, bit [23:0] psn);
      foreach (tb_env::frames[1][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_RX][i];
        if (item.is_data() && item.dest_qp() == qp && item.psn() == psn && !item.corrupted &&
            !item.tuser) begin
          return item;
        end
      end
      return null;
    endfunction

    // Firmware's recovery from a failed CQE burst: with the engine quiesced every entry below
    // PI has had its response, so the ones still in the old phase are stepped over
    static task skip_to_producer(int engine, int cq, output int producer);
      tb_fw fw = tsh_ref_tests::fw[engine];
      bit [31:0] value;
      bit idle;
      int size = 1 << fw.cq_log2[cq];
      fw.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_PACE_200G | CTRL_QUIESCE);
      fw.wait_idle(20_000, idle);
      tb_env::check(idle, $sformatf("engine %s not idle 20,000 cycles after quiesce", tb_env::engine_name(engine)));
      fw.read_ok(REG_CQ + 20'(32 * cq) + CQ_PI, value);
      producer = int'(value[15:0]);
      fw.cq_ci[cq] = 16'(producer);
      fw.cq_phase[cq] = ((producer / size) % 2) == 0;
      fw.write_ok(REG_CQ + 20'(32 * cq) + CQ_CI, 32'(producer));
      foreach (tb_hooks::observers[i]) begin
        tb_hooks::observers[i].cq_consumed(engine, cq, producer);
      end
      fw.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_PACE_200G);
    endtask

    // ----------------------------------------------------------------------------------------
    // 4 KB write-with-immediates under 1% loss

    // Every WR is one packet, and a QP's WRs are posted at once. Firmware keeps up to 1,024
    // receive slots posted ahead of the completions it has read (+IMM_RECV_DEPTH), far more
    // than the 256-PSN window can start, so the QPs never wait on firmware. The memory model
    // keeps its default latency, as in ref_loss_perf. Up to 64 QPs the reference model
    // checks everything, and above that the meter does. +IMM_QPS picks the count.
    static task test_loss_imm_4k(output bit metered);
      int qps = 1;
      int wrs;
      int first_qp;
      int sq_log2;
      int cq_log2;
      longint delivered;
      real gbps;
      real ratio;
      int lost;
      int resent;
      int counted_resends;
      int no_entry_drops;
      int buffer_drops;
      int pool_drops;
      bit complete;
      int recv_depth = 1024;
      int posted[int];
      int loss_ppm = 10_000;

      void'($value$plusargs("IMM_QPS=%d", qps));
      void'($value$plusargs("IMM_RECV_DEPTH=%d", recv_depth));
      void'($value$plusargs("IMM_LOSS_PPM=%d", loss_ppm));
      metered = qps > 64;
      wrs = metered ? LOSS_WRS_1024 : LOSS_WRS / qps;
      void'($value$plusargs("IMM_WRS=%d", wrs));
      first_qp = metered ? 0 : 600;
      sq_log2 = ceil_log2(wrs) < 8 ? 8 : ceil_log2(wrs);
      cq_log2 = ceil_log2(qps * wrs + qps);
      if (cq_log2 < 10) begin
        cq_log2 = 10;
      end
      if (metered) begin
        meter = new();
        tb_hooks::observers.delete();
        tb_hooks::add_observer(meter);
        tb_env::keep_frames = 0;
        for (int engine = 0; engine < 2; engine++) begin
          tsh_ref_tests::mem[engine].keep_log = 0;
        end
      end

      tb_env::fabric.set_delay(0, 5000.0);
      tb_env::fabric.set_delay(1, 5000.0);
      tsh_ref_tests::setup_pair(cq_log2, cq_log2);
      for (int i = 0; i < qps; i++) begin
        connect(first_qp + i, sq_log2);
        posted[first_qp + i] = wrs < recv_depth ? wrs : recv_depth;
        post_recv_ok(1, first_qp + i, posted[first_qp + i]);
      end
      tb_env::fabric.drop_ppm[0] = loss_ppm;

      if (metered) begin
        meter.qps = qps;
        meter.wrs = wrs;
        meter.wr_bytes = WR_BYTES_4K;
        meter.first_qp = first_qp;
        meter.sources = 16;
        meter.source = tsh_ref_tests::SRC_REGION;
        meter.destination = tsh_ref_tests::DST_REGION + 48'h1000;
        tsh_ref_tests::mem[0].fill_random(meter.source, meter.sources * wrs * WR_BYTES_4K,
                                          tb_env::seed ^ 64'h4A4B);
        tsh_ref_tests::mem[1].fill(meter.destination - 48'(REF_GUARD_BYTES), REF_GUARD_BYTES, 8'hEE);
        tsh_ref_tests::mem[1].fill(meter.destination + 48'(meter.destination_bytes()),
                                   REF_GUARD_BYTES, 8'hEE);
        for (int i = 0; i < qps; i++) begin
          int qp = first_qp + i;
          meter.first_psn[qp] = tsh_ref_tests::cfgs[0][qp].sq_psn;
          meter.send_next[qp] = 0;
          meter.recv_next[qp] = 0;
        end
      end

      for (int i = 0; i < qps; i++) begin
        int qp = first_qp + i;
        tb_wqe wqes[$];
        for (int w = 0; w < wrs; w++) begin
          if (metered) begin
            tb_wqe wqe = new();
            wqe.opcode = WR_WRITE_IMM;
            wqe.imm = tsh_imm_meter::imm_of(qp, w);
            wqe.local_addr = 64'(meter.source_of(qp, w));
            wqe.remote_addr = 64'(meter.destination_of(qp, w));
            wqe.rkey = tsh_ref_tests::RKEY;
            wqe.length = 32'(WR_BYTES_4K);
            wqes.push_back(wqe);
          end else begin
            wqes.push_back(aligned_wr(WR_BYTES_4K, 1'b1, 32'h4A00_0000 | 32'(i * 4096 + w)));
          end
        end
        post_ok(0, qp, wqes);
      end

      if (metered) begin
        real deadline = tsh_ref_tests::sys.now_ns() + 20_000_000.0;
        while (!meter.complete() && tsh_ref_tests::sys.now_ns() < deadline) begin
          tsh_ref_tests::poll_all();
          tsh_ref_tests::wait_us(10.0);
        end
        tsh_ref_tests::wait_us(20.0);
        tsh_ref_tests::poll_all();
        complete = meter.complete();
        tb_env::check(complete, "the 1,024-QP run did not complete within 20 ms");
        gbps = steady_gbps(meter.arrival_time, meter.arrival_bytes, delivered);
        resent = meter.repeats;
      end else begin
        real deadline = tsh_ref_tests::sys.now_ns() + 3_000_000.0;
        while (!model().all_complete() && tsh_ref_tests::sys.now_ns() < deadline) begin
          tsh_ref_tests::poll_all();
          foreach (posted[qp]) begin
            tsh_ref_qp q = model().find_qp(1, qp);
            int more = q.recv_completed + recv_depth - posted[qp];
            if (more > wrs - posted[qp]) begin
              more = wrs - posted[qp];
            end
            if (more >= 64 || more > 0 && posted[qp] + more == wrs) begin
              post_recv_ok(1, qp, more);
              posted[qp] += more;
            end
          end
          tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
        end
        tb_env::check(model().all_complete(),
                      $sformatf("%0d send and %0d receive completions still missing after 3,000 us",
                                model().send_cqes_missing(), model().recv_cqes_missing()));
        tsh_ref_tests::wait_us(10.0);
        tsh_ref_tests::poll_all();
        gbps = steady_gbps(tsh_ref_tests::sb.rx_first_time[1], tsh_ref_tests::sb.rx_first_bytes[1],
                           delivered);
        resent = tsh_ref_tests::sb.tx_repeats[0];
      end

      lost = tb_env::fabric.dropped(0);
      ratio = lost > 0 ? real'(resent) / real'(lost) : 0.0;
      counter(0, CNT_TX_RETX_PKTS, counted_resends);
      counter(1, CNT_RX_DROP_NO_BITMAP, no_entry_drops);
      counter(1, CNT_RX_DROP_FULL, buffer_drops);
      counter(1, CNT_HELD_IMM_DROPPED, pool_drops);
      $display("PERF loss_imm_4k_%0dqp_payload_gbps=%0.1f target=%0d", qps, gbps, int'(TARGET_LOSS_GBPS));
      $display("PERF loss_imm_4k_%0dqp_retx_ratio=%0.3f target=%0.2f", qps, ratio, TARGET_RETX_RATIO);
      $display("loss_imm_4k: %0d QPs of %0d WRs, %0d data frames lost, %0d resent (counter 11 reads %0d), %0d payload bytes by %0.1f us; responder dropped %0d for no entry, %0d for a full buffer, %0d held immediates",
               qps, wrs, lost, resent, counted_resends, delivered, $realtime / US, no_entry_drops,
               buffer_drops, pool_drops);

      if (metered) begin
        int wrong_wrs = 0;
        int wrong_lines = 0;
        int guard_bad = 0;
        for (int i = 0; i < qps * wrs; i++) begin
          if (!meter.placed.exists(i) || meter.placed[i] != longint'(WR_BYTES_4K)) begin
            wrong_wrs++;
          end
        end
        for (int i = 0; i < qps; i++) begin
          for (int w = 0; w < wrs; w++) begin
            for (int line = 0; line < WR_BYTES_4K / BEAT_BYTES; line++) begin
              bit [47:0] offset = 48'(line * BEAT_BYTES);
              if (tsh_ref_tests::mem[1].read_line(meter.destination_of(first_qp + i, w) + offset) !=
                  tsh_ref_tests::mem[0].read_line(meter.source_of(first_qp + i, w) + offset)) begin
                wrong_lines++;
              end
            end
          end
        end
        for (int i = 1; i <= REF_GUARD_BYTES; i++) begin
          if (tsh_ref_tests::mem[1].read_byte(meter.destination - 48'(i)) != 8'hEE ||
              tsh_ref_tests::mem[1].read_byte(meter.destination + 48'(meter.destination_bytes() - 1 + i)) != 8'hEE) begin
            guard_bad++;
          end
        end
        tb_env::check(meter.wrong_cqes == 0, $sformatf("%0d CQEs out of order or wrong, first %s",
                                                       meter.wrong_cqes, meter.first_wrong));
        tb_env::check(meter.wrong_bytes == 0 && meter.stray_beats == 0 && wrong_wrs == 0,
                      $sformatf("%0d placed bytes differ from their source, %0d beats outside the destinations, %0d WRs not placed exactly once",
                                meter.wrong_bytes, meter.stray_beats, wrong_wrs));
        tb_env::check(wrong_lines == 0 && guard_bad == 0,
                      $sformatf("at the end %0d destination lines differ from their source and %0d guard bytes changed",
                                wrong_lines, guard_bad));
      end
      tb_env::check(lost >= MIN_LOST, $sformatf("%0d data frames lost, the measurement needs %0d", lost, MIN_LOST));
      tb_env::check(loss_ppm == 10_000, $sformatf("the fabric lost %0d ppm of the data frames, not the 1%% of the target",
                                                  loss_ppm));
      tb_env::check(gbps >= TARGET_LOSS_GBPS,
                    $sformatf("payload rate %0.1f Gb/s with %0d QPs of 4 KB write-with-immediates under 1%% loss, target %0.0f",
                              gbps, qps, TARGET_LOSS_GBPS));
      tb_env::check(ratio <= TARGET_RETX_RATIO,
                    $sformatf("%0d packets resent for %0d lost, ratio %0.3f, target %0.2f", resent, lost,
                              ratio, TARGET_RETX_RATIO));
    endtask

    // ----------------------------------------------------------------------------------------
    // Gap fill

    // One QP's first packet is lost and 100 write-with-immediates of 1 KB follow it. A QP
    // sends a write-with-immediate about every 150 ns whatever its size, because each one
    // ends the QP's turn, so the 100 take about 15 us. A 25 us round trip brings the resend
    // about 35 us after the loss, when all 100 have been held for 8 us or more, and 1 KB
    // keeps the 100 off the line's limit. The RTO is 100 us, because the first expiry may
    // come RTO/2 + 3 us after the first send, and at 40 us it would resend the whole window
    // before the first ACK is back. The responder's memory answers in exactly 1 us, the
    // latency of the requirements' throughput target, unless +GAP_MEM_NS says otherwise.
    //
    // The architecture's target, that latency plus 0.75 us, is stated for a fill with
    // nothing queued behind it, so QP 33 sends nothing more. QP 34 then does the same with
    // 128 plain 4 KB writes behind the 100, which arrive at line rate around the resend, so
    // a placement stall while the held completions are written shows as receive-buffer
    // drops. Its fill time is reported only. With +GAP_BUSY_ONLY the fill with writes behind
    // it runs alone on QP 33, first thing after set-up.
    static task test_gap_fill_100();
      int responder_latency_ns = 1000;
      bit busy_only = $test$plusargs("GAP_BUSY_ONLY");
      int fills = busy_only ? 1 : 2;
      real target_us;
      real quiet_us = -1.0;
      real busy_us;
      int buffer_drops;
      int no_entry_drops;
      int pool_drops;
      int counted_resends;

      void'($value$plusargs("GAP_MEM_NS=%d", responder_latency_ns));
      tb_env::fabric.set_delay(0, 12_500.0);
      tb_env::fabric.set_delay(1, 12_500.0);
      tsh_ref_tests::mem[1].latency_mean_ns = responder_latency_ns;
      tsh_ref_tests::mem[1].latency_jitter_pct = 0;
      target_us = real'(responder_latency_ns) / 1000.0 + TARGET_GAP_FILL_OVER_LATENCY_US;
      tsh_ref_tests::setup_pair(10, 10);
      if (busy_only) begin
        gap_fill(33, 128, busy_us);
      end else begin
        gap_fill(33, 0, quiet_us);
        gap_fill(34, 128, busy_us);
      end

      counter(1, CNT_RX_DROP_FULL, buffer_drops);
      counter(1, CNT_RX_DROP_NO_BITMAP, no_entry_drops);
      counter(1, CNT_HELD_IMM_DROPPED, pool_drops);
      counter(0, CNT_TX_RETX_PKTS, counted_resends);
      if (!busy_only) begin
        $display("PERF gap_fill_100_us=%0.2f target=%0.2f", quiet_us, target_us);
      end
      $display("gap_fill_100: last CQE %s%0.2f us after the resend with line-rate writes behind it, responder memory %0d ns; %0d packets resent (counter 11 reads %0d); responder dropped %0d for a full buffer, %0d for no entry, %0d held immediates",
               busy_only ? "" : $sformatf("%0.2f us after the resend with nothing behind it, ", quiet_us),
               busy_us, responder_latency_ns, tsh_ref_tests::sb.tx_repeats[0], counted_resends,
               buffer_drops, no_entry_drops, pool_drops);
      tb_env::check(buffer_drops == 0, $sformatf("the receive buffer dropped %0d frames (counter 1)", buffer_drops));
      tb_env::check(no_entry_drops == 0 && pool_drops == 0,
                    $sformatf("the responder dropped %0d packets for no entry (counter 8) and %0d held immediates (counter 26)",
                              no_entry_drops, pool_drops));
      tb_env::check(tsh_ref_tests::sb.tx_repeats[0] == fills,
                    $sformatf("%0d packets resent for the %0d lost", tsh_ref_tests::sb.tx_repeats[0], fills));
      if (!busy_only) begin
        tb_env::check(quiet_us >= 0.0 && quiet_us <= target_us,
                      $sformatf("gap fill took %0.2f us from the resend's arrival to the last CQE, target %0.2f",
                                quiet_us, target_us));
      end
    endtask

    // One fill of 100 held completions on a QP, with tail_wrs plain 4 KB writes behind
    // them, timed from the resend's last beat at engine B to the last receive CQE's beat
    static task gap_fill(int qp, int tail_wrs, output real fill_us);
      localparam int HELD = 100;
      localparam int IMM_BYTES = 1024;
      bit [23:0] start_psn;
      tb_wqe wqes[$];
      tb_frame resend;
      realtime t_resend;
      realtime t_last = -1;
      int held_before = 0;
      int positions[$];
      int in_order = 0;
      int receive_cqes = 0;
      int after_resend = 0;
      int dropped_before = tsh_ref_tests::faults.dropped;

      fill_us = -1.0;
      connect(qp, 8, tsh_ref_tests::SEND_CQ, tsh_ref_tests::RECV_CQ, 100);
      post_recv_ok(1, qp, HELD + 1);
      start_psn = tsh_ref_tests::cfgs[0][qp].sq_psn;
      tsh_ref_tests::faults.drop(0, qp, start_psn, 1);
      for (int i = 0; i <= HELD; i++) begin
        wqes.push_back(aligned_wr(IMM_BYTES, 1'b1, 32'h6A70_0000 | 32'(qp * 256 + i)));
      end
      for (int i = 0; i < tail_wrs; i++) begin
        wqes.push_back(aligned_wr(WR_BYTES_4K, 1'b0, 0));
      end
      post_ok(0, qp, wqes);
      tsh_case_tests::finish(1000.0);

      // The resend is the first copy of the lost PSN to reach the responder
      resend = first_arrival(qp, start_psn);
      tb_env::check(tsh_ref_tests::faults.dropped == dropped_before + 1 && resend != null,
                    $sformatf("QP %0d: %0d copies of PSN %0d dropped on purpose, resend %s", qp,
                              tsh_ref_tests::faults.dropped - dropped_before, start_psn,
                              resend == null ? "never arrived" : "arrived"));
      if (resend == null) begin
        return;
      end
      t_resend = resend.t_end;
      for (int i = 1; i <= HELD; i++) begin
        tb_frame held = first_arrival(qp, 24'(start_psn + 24'(i)));
        if (held != null && held.t_end < resend.t_start) begin
          held_before++;
        end
      end
      tb_env::check(held_before == HELD,
                    $sformatf("QP %0d: only %0d of the %0d write-with-immediates above the gap arrived before the resend, so the stimulus did not hold them",
                              qp, held_before, HELD));

      // Receive CQEs of the QP in PSN order, all after the resend
      log.of_cq(1, tsh_ref_tests::RECV_CQ, positions);
      foreach (positions[i]) begin
        tb_cqe cqe = log.cqes[positions[i]];
        tb_mem_write write = log.cqe_writes[positions[i]];
        if (int'(cqe.qp) != qp || cqe.opcode != CQE_WRITE_IMM_RECV) begin
          continue;
        end
        in_order += cqe.psn == 32'(24'(start_psn + 24'(receive_cqes))) && cqe.status == ST_OK;
        receive_cqes++;
        after_resend += write.aw_time >= t_resend;
        if (write.w_time > t_last) begin
          t_last = write.w_time;
        end
      end
      tb_env::check(receive_cqes == HELD + 1 && in_order == HELD + 1 && after_resend == HELD + 1,
                    $sformatf("QP %0d: %0d receive CQEs, %0d of them good and in PSN order, %0d issued after the resend arrived; expected %0d",
                              qp, receive_cqes, in_order, after_resend, HELD + 1));
      if (t_last >= 0) begin
        fill_us = (t_last - t_resend) / US;
      end
      $display("gap_fill_100: QP %0d with %0d writes behind, resend at %0.2f us, last of %0d receive CQEs in memory at %0.2f us",
               qp, tail_wrs, t_resend / US, receive_cqes, t_last / US);
    endtask

    // ----------------------------------------------------------------------------------------
    // Pool exhaustion

    // Replays the data frames that reached engine B, in arrival order, through the receive
    // rules with a pool of held immediates, and returns the drops for an empty pool. The
    // responder takes packets in arrival order and frees a QP's entries when ePSN passes
    // them, so the count is exact as long as the receive buffer dropped nothing.
    static function int replay_pool(int pool, bit [23:0] first_psn[int]);
      bit [23:0] epsn[int];
      bit held[longint];
      int in_pool = 0;
      int drops = 0;
      foreach (first_psn[qp]) begin
        epsn[qp] = first_psn[qp];
      end
      foreach (tb_env::frames[1][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_RX][i];
        int qp = item.dest_qp();
        bit [23:0] offset;
        longint key;
        if (!item.is_data() || item.corrupted || item.tuser || !epsn.exists(qp)) begin
          continue;
        end
        offset = 24'(item.psn() - epsn[qp]);
        key = (longint'(qp) << 24) | longint'(item.psn());
        if (offset >= 24'(REF_WINDOW) || held.exists(key)) begin
          continue;
        end
        if (offset != 0) begin
          if (in_pool >= pool) begin
            drops++;
          end else begin
            held[key] = 1;
            in_pool++;
          end
          continue;
        end
        epsn[qp] = 24'(epsn[qp] + 24'd1);
        forever begin
          longint next = (longint'(qp) << 24) | longint'(epsn[qp]);
          if (!held.exists(next)) begin
            break;
          end
          held.delete(next);
          in_pool--;
          epsn[qp] = 24'(epsn[qp] + 24'd1);
        end
      end
      return drops;
    endfunction

    // 48 QPs each lose their first packet and send 12 write-with-immediates of 256 bytes
    // behind it, 576 to hold against the pool. The engine sends one such WR about every
    // 70 ns, so a 50 us round trip keeps every resend behind the first copies, and an RTO
    // of 200 us keeps the timer out of it. Before the first gap is filled no held entry is
    // freed, so of the N write-with-immediates that arrive above a gap by then, at least N
    // less the pool are dropped, less any the receive buffer dropped first. Every such drop
    // costs one more transmission, so the drops cannot exceed the resends beyond the
    // fabric's losses. No bitmap runs short, because 48 of the 64 are in use. Every packet
    // here is a one-packet write-with-immediate, so replaying the arrivals predicts counter
    // 26 exactly while the receive buffer drops nothing.
    static task test_imm_pool_exhaust();
      localparam int QPS = 48;
      localparam int FIRST_QP = 700;
      localparam int ABOVE = 12;
      localparam int BYTES = 256;
      int pool = IMM_POOL_ENTRIES;
      bit [23:0] lost_psn[int];
      realtime t_first_fill = -1;
      int candidate_qp[$];
      bit [23:0] candidate_psn[$];
      bit seen[longint];
      int held_resent = 0;
      int predicted;
      int buffer_drops;
      int no_entry_drops;
      int pool_drops;
      int lost;
      int resent;
      int bound;

      void'($value$plusargs("IMM_POOL_ENTRIES=%d", pool));
      tb_env::fabric.set_delay(0, 25_000.0);
      tb_env::fabric.set_delay(1, 25_000.0);
      tsh_ref_tests::setup_pair(10, 10);
      for (int i = 0; i < QPS; i++) begin
        connect(FIRST_QP + i, 8, tsh_ref_tests::SEND_CQ, tsh_ref_tests::RECV_CQ, 200);
        post_recv_ok(1, FIRST_QP + i, ABOVE + 1);
      end
      for (int i = 0; i < QPS; i++) begin
        int qp = FIRST_QP + i;
        tb_wqe wqes[$];
        lost_psn[qp] = tsh_ref_tests::cfgs[0][qp].sq_psn;
        tsh_ref_tests::faults.drop(0, qp, lost_psn[qp], 1);
        for (int w = 0; w <= ABOVE; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, BYTES, 1'b1, 32'h7E00_0000 | 32'(i * 256 + w)));
        end
        post_ok(0, qp, wqes);
      end
      tsh_case_tests::finish(3000.0);

      // First fill, and the write-with-immediates held above a gap before it
      foreach (lost_psn[qp]) begin
        tb_frame fill = first_arrival(qp, lost_psn[qp]);
        if (fill != null && (t_first_fill < 0 || fill.t_start < t_first_fill)) begin
          t_first_fill = fill.t_start;
        end
      end
      foreach (tb_env::frames[1][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[1][TB_DIR_RX][i];
        longint key;
        if (!item.is_data() || !lost_psn.exists(item.dest_qp()) || item.psn() == lost_psn[item.dest_qp()] ||
            item.t_end > t_first_fill) begin
          continue;
        end
        key = (longint'(item.dest_qp()) << 24) | longint'(item.psn());
        if (seen.exists(key)) begin
          continue;
        end
        seen[key] = 1;
        candidate_qp.push_back(item.dest_qp());
        candidate_psn.push_back(item.psn());
      end

      counter(1, CNT_RX_DROP_FULL, buffer_drops);
      counter(1, CNT_RX_DROP_NO_BITMAP, no_entry_drops);
      counter(1, CNT_HELD_IMM_DROPPED, pool_drops);
      lost = tb_env::fabric.dropped(0);
      resent = tsh_ref_tests::sb.tx_repeats[0];
      bound = candidate_qp.size() - pool - buffer_drops;
      predicted = replay_pool(pool, lost_psn);
      for (int i = 0; i < pool && i < candidate_qp.size(); i++) begin
        held_resent += tsh_ref_tests::faults.copies_sent(0, candidate_qp[i], candidate_psn[i]) > 1;
      end
      $display("imm_pool_exhaust: %0d write-with-immediates above a gap before the first fill at %0.2f us, pool of %0d; counter 26 reads %0d (replay %0d, at least %0d), counter 8 %0d, counter 1 %0d; %0d lost, %0d resent",
               candidate_qp.size(), t_first_fill / US, pool, pool_drops, predicted, bound,
               no_entry_drops, buffer_drops, lost, resent);
      tb_env::check(lost == QPS && tsh_ref_tests::faults.dropped == QPS,
                    $sformatf("%0d data frames lost, expected the %0d chosen", lost, QPS));
      tb_env::check(candidate_qp.size() > pool,
                    $sformatf("only %0d write-with-immediates arrived above a gap before the first fill, the pool holds %0d",
                              candidate_qp.size(), pool));
      tb_env::check(pool_drops >= bound && pool_drops > 0,
                    $sformatf("counter 26 reads %0d, at least %0d held immediates had no entry",
                              pool_drops, bound));
      tb_env::check(no_entry_drops == 0, $sformatf("counter 8 reads %0d with 48 bitmaps in use", no_entry_drops));
      tb_env::check(pool_drops + buffer_drops + no_entry_drops <= resent - lost,
                    $sformatf("counters 26, 1 and 8 (%0d, %0d, %0d) count more drops than the %0d resends beyond the %0d losses",
                              pool_drops, buffer_drops, no_entry_drops, resent, lost));
      if (buffer_drops == 0) begin
        tb_env::check(pool_drops == predicted,
                      $sformatf("counter 26 reads %0d, the replay of the arrivals through a pool of %0d gives %0d",
                                pool_drops, pool, predicted));
        tb_env::check(held_resent == 0,
                      $sformatf("%0d of the first %0d write-with-immediates held above a gap were resent, so they were dropped with the pool not yet full",
                                held_resent, pool));
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // CQE bursts on small rings

    static task send_pair(int qp, int bytes, inout int sent);
      tb_wqe wqes[$];
      for (int w = 0; w < 2; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, bytes, 1'b0, 0));
      end
      post_ok(0, qp, wqes);
      sent += 2;
    endtask

    // Until a CQ has count CQEs in the log, each with its write response
    static task wait_cqes(int engine, int cq, int count, real timeout_us);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      bit done;
      do begin
        int positions[$];
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
        log.of_cq(engine, cq, positions);
        done = positions.size() >= count;
        foreach (positions[i]) begin
          done &= log.cqe_writes[positions[i]].done;
        end
      end while (!done && tsh_ref_tests::sys.now_ns() < deadline);
    endtask

    // Engine A's send CQ 0 has 2 entries, the smallest size, and engine B's receive CQ 1 has
    // 4, the smallest that one QP can fill past its error entry. QP 90 sends plain writes on
    // CQ 0, one in every third round and two in the others, so pairs of send CQEs start on
    // either entry and half of them wrap the ring. QP 91 sends three write-with-immediates a
    // round with the first one lost, so the resend releases three receive CQEs at once, and
    // they wrap the ring in three rounds of four. Each round arms the CQ and waits for its
    // MSI. Last, CQ 0's ring fails every write while two
    // more WRs complete into it, and two more follow once it takes writes again. Both
    // memories take a write address in 5% of the cycles only, so that CQEs queue behind
    // earlier writes and gather into bursts.
    static task test_cqe_burst_wrap();
      localparam int SEND_QP = 90;
      localparam int RECV_QP = 91;
      localparam int SMALL_SEND_LOG2 = 1;
      localparam int SMALL_RECV_LOG2 = 2;
      localparam int LARGE_CQ = 2;
      localparam int LARGE_RECV_CQ = 3;
      localparam int SEND_ROUNDS = 24;
      localparam int RECV_ROUNDS = 12;
      localparam int BYTES = 512;
      tb_fw fw_a = tsh_ref_tests::fw[0];
      tb_fw fw_b = tsh_ref_tests::fw[1];
      bit [47:0] ring_a;
      int sent = 0;
      int received = 0;
      int late_msis = 0;
      int missing_msis = 0;
      int unread = 0;
      bit [31:0] sticky;
      int producer;
      int qp_errors;
      int written;
      int msis_before;

      tsh_ref_tests::mem[0].ready_pct[0] = 5;
      tsh_ref_tests::mem[1].ready_pct[0] = 5;
      tsh_ref_tests::setup_pair(SMALL_SEND_LOG2, SMALL_RECV_LOG2);
      for (int engine = 0; engine < 2; engine++) begin
        bit [47:0] base = tsh_ref_tests::CQ_REGION + tsh_ref_tests::CQ_STRIDE * 48'(2 * engine + 8);
        tsh_ref_tests::fw[engine].cq_setup(LARGE_CQ, base, 10, tsh_ref_tests::MSI_REGION + 48'(64 * LARGE_CQ), 1'b0);
        tsh_ref_tests::fw[engine].cq_setup(LARGE_RECV_CQ, base + tsh_ref_tests::CQ_STRIDE, 10,
                                           tsh_ref_tests::MSI_REGION + 48'(64 * LARGE_RECV_CQ), 1'b0);
      end
      connect(SEND_QP, 8, tsh_ref_tests::SEND_CQ, LARGE_RECV_CQ);
      connect(RECV_QP, 8, LARGE_CQ, tsh_ref_tests::RECV_CQ);
      ring_a = tb_hooks::cq_base[0][tsh_ref_tests::SEND_CQ];

      // Send CQEs on the 2-entry ring
      for (int round = 0; round < SEND_ROUNDS; round++) begin
        int count = round % 3 == 0 ? 1 : 2;
        tb_wqe wqes[$];
        tb_cqe cqes[$];
        int positions[$];
        int msis = log.msi_count(0, tsh_ref_tests::SEND_CQ);
        real deadline;
        fw_a.cq_arm(tsh_ref_tests::SEND_CQ);
        for (int w = 0; w < count; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, BYTES, 1'b0, 0));
        end
        post_ok(0, SEND_QP, wqes);
        sent += count;
        deadline = tsh_ref_tests::sys.now_ns() + 100_000.0;
        do begin
          tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
          log.of_cq(0, tsh_ref_tests::SEND_CQ, positions);
        end while ((positions.size() < sent || log.msi_count(0, tsh_ref_tests::SEND_CQ) == msis) &&
                   tsh_ref_tests::sys.now_ns() < deadline);
        if (log.msi_count(0, tsh_ref_tests::SEND_CQ) != msis + 1 || positions.size() < sent) begin
          missing_msis++;
        end else begin
          tb_mem_write first = log.cqe_writes[positions[sent - count]];
          tb_mem_write msi = log.last_msi(0, tsh_ref_tests::SEND_CQ);
          late_msis += !first.done || msi.aw_time < first.b_time;
        end
        fw_a.cq_poll(tsh_ref_tests::SEND_CQ, cqes);
        unread += count - cqes.size();
        tsh_case_tests::poll_except(0, tsh_ref_tests::SEND_CQ);
      end

      // Receive CQEs on the 4-entry ring, three released by each gap fill
      for (int round = 0; round < RECV_ROUNDS; round++) begin
        tb_wqe wqes[$];
        tb_cqe cqes[$];
        int positions[$];
        int msis = log.msi_count(1, tsh_ref_tests::RECV_CQ);
        real deadline;
        bit [23:0] psn = 24'(tsh_ref_tests::cfgs[0][RECV_QP].sq_psn + 24'(3 * round));
        post_recv_ok(1, RECV_QP, 3);
        fw_b.cq_arm(tsh_ref_tests::RECV_CQ);
        tsh_ref_tests::faults.drop(0, RECV_QP, psn, 1);
        for (int w = 0; w < 3; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, BYTES, 1'b1, 32'h9100_0000 | 32'(round * 4 + w)));
        end
        post_ok(0, RECV_QP, wqes);
        received += 3;
        deadline = tsh_ref_tests::sys.now_ns() + 200_000.0;
        do begin
          tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
          log.of_cq(1, tsh_ref_tests::RECV_CQ, positions);
        end while ((positions.size() < received || log.msi_count(1, tsh_ref_tests::RECV_CQ) == msis) &&
                   tsh_ref_tests::sys.now_ns() < deadline);
        if (log.msi_count(1, tsh_ref_tests::RECV_CQ) != msis + 1 || positions.size() < received) begin
          missing_msis++;
        end else begin
          tb_mem_write first = log.cqe_writes[positions[received - 3]];
          tb_mem_write msi = log.last_msi(1, tsh_ref_tests::RECV_CQ);
          late_msis += !first.done || msi.aw_time < first.b_time;
        end
        fw_b.cq_poll(tsh_ref_tests::RECV_CQ, cqes);
        unread += 3 - cqes.size();
        tsh_case_tests::poll_except(1, tsh_ref_tests::RECV_CQ);
      end
      tsh_case_tests::finish(200.0);
      tb_env::check(missing_msis == 0 && late_msis == 0,
                    $sformatf("%0d rounds without exactly one MSI, %0d MSIs before the B response of the round's first CQE",
                              missing_msis, late_msis));
      tb_env::check(unread == 0, $sformatf("firmware found %0d CQEs missing by their phase bit", unread));

      tb_env::check(log.multi_entry > 0, "no CQE burst held more than one entry, so nothing was gathered");

      // Every write to CQ 0's ring fails. The burst counts as written, sends no MSI and
      // leaves the arm bit set.
      fw_a.write_ok(REG_ERR_STICKY, STICKY_CQE | STICKY_MSI);
      fw_a.read_ok(REG_ERR_STICKY, sticky);
      tb_env::check(sticky == 0, $sformatf("ERR_STICKY reads 0x%0h before the errors", sticky));
      tsh_ref_tests::mem[0].slverr_add_range(ring_a, ring_a + 48'((CQE_BYTES << SMALL_SEND_LOG2) - 1), 1'b1);
      msis_before = log.msi_count(0, tsh_ref_tests::SEND_CQ);
      fw_a.cq_arm(tsh_ref_tests::SEND_CQ);
      send_pair(SEND_QP, BYTES, sent);
      wait_cqes(0, tsh_ref_tests::SEND_CQ, sent, 100.0);
      tsh_ref_tests::wait_us(5.0);
      begin
        int positions[$];
        bit all_failed = 1;
        log.of_cq(0, tsh_ref_tests::SEND_CQ, positions);
        tb_env::check(positions.size() == sent,
                      $sformatf("%0d CQEs written into the failing ring, expected 2", positions.size() - (sent - 2)));
        for (int i = sent - 2; i < positions.size(); i++) begin
          all_failed &= log.cqe_writes[positions[i]].slverr_injected && log.cqe_writes[positions[i]].done;
        end
        tb_env::check(all_failed, "a CQE write into the failing ring was not answered with SLVERR");
      end
      tb_env::check(log.msi_count(0, tsh_ref_tests::SEND_CQ) == msis_before,
                    $sformatf("%0d MSIs after CQE bursts that failed, expected none",
                              log.msi_count(0, tsh_ref_tests::SEND_CQ) - msis_before));
      fw_a.read_ok(REG_ERR_STICKY, sticky);
      tb_env::check(sticky == STICKY_CQE, $sformatf("ERR_STICKY reads 0x%0h after failed CQE writes, expected 0x1", sticky));
      skip_to_producer(0, tsh_ref_tests::SEND_CQ, producer);
      tb_env::check(producer == sent, $sformatf("CQ 0 producer index %0d after %0d CQEs, the failed ones included",
                                                producer, sent));
      fw_a.write_ok(REG_ERR_STICKY, STICKY_CQE);
      fw_a.read_ok(REG_ERR_STICKY, sticky);
      tb_env::check(sticky == 0, $sformatf("ERR_STICKY reads 0x%0h after clearing bit 0", sticky));

      // With the ring writable again the next burst sends the MSI that is still armed
      tsh_ref_tests::mem[0].slverr_clear();
      send_pair(SEND_QP, BYTES, sent);
      wait_cqes(0, tsh_ref_tests::SEND_CQ, sent, 100.0);
      tsh_ref_tests::wait_us(5.0);
      tb_env::check(log.msi_count(0, tsh_ref_tests::SEND_CQ) == msis_before + 1,
                    $sformatf("%0d MSIs for the first good burst after the failed one, expected 1",
                              log.msi_count(0, tsh_ref_tests::SEND_CQ) - msis_before));
      if (log.msi_count(0, tsh_ref_tests::SEND_CQ) == msis_before + 1) begin
        int positions[$];
        tb_mem_write msi = log.last_msi(0, tsh_ref_tests::SEND_CQ);
        log.of_cq(0, tsh_ref_tests::SEND_CQ, positions);
        if (positions.size() == sent) begin
          tb_mem_write first = log.cqe_writes[positions[sent - 2]];
          tb_env::check(first.done && first.resp == RESP_OKAY && msi.aw_time >= first.b_time,
                        "the MSI left before the OKAY response of the first good burst");
        end
      end
      tsh_case_tests::finish(200.0);

      // The QPs kept running, and the failed burst counts as written
      counter(0, CNT_QP_ERROR, qp_errors);
      counter(0, CNT_CQE_WRITTEN, written);
      begin
        int positions[$];
        int on_a = 0;
        for (int cq = 0; cq < NUM_CQ; cq++) begin
          log.of_cq(0, cq, positions);
          on_a += positions.size();
        end
        $display("cqe_burst_wrap: %0d send and %0d receive CQEs on the small rings, %0d CQEs on engine A (counter 20 reads %0d), %0d MSIs, %0d CQE bursts of more than one entry",
                 sent, received, on_a, written, log.msi_writes.size(), log.multi_entry);
        tb_env::check(written == on_a, $sformatf("counter 20 reads %0d on engine A, which wrote %0d CQEs, 2 of them failed",
                                                 written, on_a));
      end
      tb_env::check(qp_errors == 0 && model().count_status(0, SEND_QP, ST_OK) == sent,
                    $sformatf("%0d QPs moved to ERROR, %0d of %0d send completions good on QP %0d",
                              qp_errors, model().count_status(0, SEND_QP, ST_OK), sent, SEND_QP));
    endtask
  endclass
endpackage
