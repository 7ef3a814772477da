// Top-level tests of register answer times with the receive path under load
`timescale 1ps / 1ps
package tsh_tests_dbload_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam bit [19:0] REG_ACK_COUNT = 20'h0004C;
  localparam int CNT_CTRL_QUEUE_DROP = 22;

  class tsh_dbload_tests;
    localparam real US = 1.0e6;
    localparam int ANSWER_BOUND_CYCLES = 256;
    localparam int FIRST_QP = 176;
    localparam real STREAM_US = 29.0;
    localparam int CREDIT_MASK = 12'hFFF;
    localparam int LATE_SHOWN = 8;

    // Receive doorbells come in rounds of 5 to 8 QPs, 2 to 3 us apart
    localparam int ROUND_MIN_POSTS = 5;
    localparam int ROUND_MAX_POSTS = 8;
    localparam int ROUND_MIN_NS = 2000;
    localparam int ROUND_MAX_NS = 3000;
    localparam int POST_MIN = 1;
    localparam int POST_MAX = 16;

    // Ethernet, IPv4, UDP and transport headers and the CRC of a data frame
    localparam int DATA_FRAME_OVERHEAD_BYTES = 82;

    // Room left in a send ring of 256 WQEs for the closing write-with-immediates
    localparam int STREAM_RING_WRS = 240;
    localparam int CLOSING_WRS = 2;

    static tb_rng rng;
    static tb_axil_monitor monitor;

    // One run's shape
    static string test;
    static int qps;
    static int credit;
    static int stream_min_bytes;
    static int stream_max_bytes;
    static int stream_imm_pct;
    static int send_wrs;
    static int send_min_bytes;
    static int send_max_bytes;
    static int tx_ready_pct;

    static int qp_list[$];
    static tb_wqe stream_wrs[int][$];
    static int stream_total;
    static longint stream_bytes;
    static int posted[int];
    static int doorbells;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "regs_db_answer_under_load",
        "regs_db_answer_mixed_64qp": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      rng = new(tb_env::seed ^ 64'hDB10_AD01);
      test = name;
      // Eight QPs of 297-byte writes, or 40 to 64 QPs with mixed traffic
      if (name == "regs_db_answer_under_load") begin
        qps = 8;
        credit = 1000;
        stream_min_bytes = 297;
        stream_max_bytes = 297;
        stream_imm_pct = 0;
        send_wrs = 12;
        send_min_bytes = 16384;
        send_max_bytes = 16384;
        tx_ready_pct = 100;
      end else begin
        qps = int'(rng.range(40, 64));

        // Fewer slots per QP, so that the reservations of 64 QPs fit the receive CQ of
        // 16,384 entries
        credit = 200;
        stream_min_bytes = 64;
        stream_max_bytes = 1500;
        stream_imm_pct = 50;
        send_wrs = 3;
        send_min_bytes = 1024;
        send_max_bytes = 32768;
        tx_ready_pct = 70;
      end
      test_answer_under_load();
      tsh_ref_tests::sb.final_check();
    endtask

    // ----------------------------------------------------------------------------------------
    // Helpers

    static function real to_us(realtime value);
      return value / US;
    endfunction

    static function int credit_limit(tb_frame item);
      return int'(item.get32(item.transport_offset() + 16)) & CREDIT_MASK;
    endfunction

    static function string describe(tb_axil_monitor::access_t item);
      if (item.write && item.addr >= REG_RQ_DOORBELL && item.addr < REG_RQ_DOORBELL + 20'h1000) begin
        return $sformatf("doorbell QP %0d", (item.addr - REG_RQ_DOORBELL) >> 2);
      end
      if (item.write && item.addr >= REG_SQ_DOORBELL && item.addr < REG_SQ_DOORBELL + 20'h1000) begin
        return $sformatf("send doorbell QP %0d", (item.addr - REG_SQ_DOORBELL) >> 2);
      end
      return $sformatf("%s 0x%05h", item.write ? "write to" : "read of", item.addr);
    endfunction

    // Engine A's single-packet writes on QPs drawn at random, as many as would fill the
    // stream time back to back on the wire
    static function void build_stream();
      realtime elapsed = 0;
      stream_total = 0;
      stream_bytes = 0;
      stream_wrs.delete();
      while (elapsed < STREAM_US * US && stream_total < qps * STREAM_RING_WRS) begin
        int qp = qp_list[rng.range(0, qps - 1)];
        int length = int'(rng.range(stream_min_bytes, stream_max_bytes));
        bit imm = rng.chance_pct(stream_imm_pct);
        if (stream_wrs.exists(qp) && stream_wrs[qp].size() >= STREAM_RING_WRS) begin
          continue;
        end
        stream_wrs[qp].push_back(tsh_ref_tests::make_wr(0, length, imm,
                                                        32'hDB00_0000 | 32'(stream_total)));
        stream_total++;
        stream_bytes += length;
        elapsed += realtime'((length + DATA_FRAME_OVERHEAD_BYTES + WIRE_OVERHEAD_BYTES) *
                             WIRE_PS_PER_BYTE);
      end
    endfunction

    static task post_rounds(realtime stream_end);
      realtime next_round = $realtime + real'(rng.range(ROUND_MIN_NS, ROUND_MAX_NS)) * 1000.0;
      forever begin
        int order[$];
        int posts = int'(rng.range(ROUND_MIN_POSTS, ROUND_MAX_POSTS));
        while ($realtime < next_round) begin
          tsh_ref_tests::sys.wait_cycles(1);
        end
        if ($realtime >= stream_end) begin
          break;
        end
        order = qp_list;
        for (int i = order.size() - 1; i > 0; i--) begin
          int pick = int'(rng.range(0, i));
          int held = order[i];
          order[i] = order[pick];
          order[pick] = held;
        end
        for (int i = 0; i < posts; i++) begin
          int count = int'(rng.range(POST_MIN, POST_MAX));
          bit [1:0] resp;
          tb_env::fw[1].post_recv(order[i], count, resp);
          tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: receive post of %0d answered %0d",
                                                    order[i], count, resp));
          if (resp == RESP_OKAY) begin
            posted[order[i]] += count;
          end
          doorbells++;
        end
        next_round += real'(rng.range(ROUND_MIN_NS, ROUND_MAX_NS)) * 1000.0;
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Receive doorbells while engine B takes a stream of small writes and sends at line rate

    // Engine B has the QPs in RTS with ACK_COUNT 1, 1,000 receive slots posted on each (200
    // in the mixed run) and a backlog of plain writes to engine A. Engine A is then given
    // single-packet writes on the same QPs, as many as would fill 29 us back to back at
    // line rate, and sends them as fast as it can, so engine B sends one ACK per packet
    // beside its own data. We play no frames into engine B here, because it drops some of
    // them with its receive buffer full and only engine A's own resends keep memory and
    // completions predictable. From 2 to 3 us into the stream, and every 2 to 3 us after
    // that for 29 us, firmware of engine B writes 5 to 8 receive doorbells of 1 to 16 slots
    // to distinct QPs. Every access at engine B's register port from the end of its set-up
    // on must be answered within 256 cycles of its address. Engine A closes with two
    // write-with-immediates on every QP, and the last ACK of each QP to reach engine A must
    // carry every slot posted.
    static task test_answer_under_load();
      int late = 0;
      int unheld = 0;
      int worst = -1;
      string worst_what = "no access";
      int worst_doorbell = -1;
      int worst_doorbell_qp = -1;
      int answered = 0;
      int counts[int];
      int shown[$] = '{CNT_RX_FRAMES, CNT_RX_DROP_FULL, CNT_RX_DUPLICATE, CNT_TX_FRAMES,
                       CNT_ACK_SENT, CNT_CTRL_QUEUE_DROP};
      string counter_line = "";
      realtime stream_start;
      realtime stream_end;
      longint send_bytes = 0;
      int sent_in_stream = 0;

      qp_list.delete();
      posted.delete();
      doorbells = 0;
      for (int i = 0; i < qps; i++) begin
        qp_list.push_back(FIRST_QP + i);
      end

      tsh_ref_tests::setup_pair(12, 14);
      monitor = new(tb_env::fw[1].vif);
      fork
        monitor.watch();
      join_none
      tb_env::mac[1].tx_ready_pct = tx_ready_pct;
      tb_env::fw[1].write_ok(REG_ACK_COUNT, 32'd1);
      foreach (qp_list[i]) begin
        tsh_case_tests::connect_one(0, qp_list[i], QPS_RTS);
        tsh_case_tests::connect_one(1, qp_list[i], QPS_RTS);
        tsh_ref_tests::post_recv(1, qp_list[i], credit);
        posted[qp_list[i]] = credit;
      end

      // Engine B's backlog
      foreach (qp_list[i]) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < send_wrs; w++) begin
          int length = int'(rng.range(send_min_bytes, send_max_bytes));
          wqes.push_back(tsh_ref_tests::make_wr(1, length, 1'b0, 0));
          send_bytes += length;
        end
        tsh_ref_tests::post(1, qp_list[i], wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("engine B QP %0d: doorbell answered %0d",
                                                  qp_list[i], resp));
      end
      tsh_ref_tests::wait_us(1.0);

      // The stream, with receive doorbells in it
      build_stream();
      stream_start = $realtime;
      stream_end = stream_start + STREAM_US * US;
      $display("%s: %0d QPs, %0d writes of %0d to %0d bytes from engine A (%0d KB), %0d KB backlog at engine B, MAC ready %0d%%",
               test, qps, stream_total, stream_min_bytes, stream_max_bytes, stream_bytes / 1024,
               send_bytes / 1024, tx_ready_pct);
      foreach (stream_wrs[qp]) begin
        bit [1:0] resp;
        tsh_ref_tests::post(0, qp, stream_wrs[qp], resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("engine A QP %0d: doorbell answered %0d", qp, resp));
      end
      post_rounds(stream_end);
      foreach (tb_env::frames[0][TB_DIR_TX][f]) begin
        sent_in_stream += tb_env::frames[0][TB_DIR_TX][f].is_data();
      end
      $display("%s: %0d receive doorbells from %0.2f to %0.2f us, %0d data frames sent by engine A by then",
               test, doorbells, to_us(stream_start), to_us(stream_end), sent_in_stream);

      // Engine A's closing write-with-immediates use the posted slots
      foreach (qp_list[i]) begin
        for (int w = 0; w < CLOSING_WRS; w++) begin
          tsh_ref_tests::post_one(0, qp_list[i], int'(rng.range(1, 4096)), 1'b1,
                                  32'hDBC0_0000 | (32'(qp_list[i]) << 4) | 32'(w));
        end
      end
      tsh_case_tests::finish(1000.0);

      foreach (shown[i]) begin
        tsh_case_tests::counter(1, shown[i], counts[shown[i]]);
        counter_line = {counter_line, $sformatf(" %0d:%0d", shown[i], counts[shown[i]])};
      end
      $display("%s: engine B counters (index:value)%s", test, counter_line);

      // The last ACK of each QP at engine A carries every slot posted
      foreach (qp_list[i]) begin
        int qp = qp_list[i];
        tb_frame last = null;
        foreach (tb_env::frames[0][TB_DIR_RX][f]) begin
          tb_frame item = tb_env::frames[0][TB_DIR_RX][f];
          if (item.has_transport() && item.is_ack_or_nak() && item.dest_qp() == qp) begin
            last = item;
          end
        end
        tb_env::check(last != null && credit_limit(last) == (posted[qp] & CREDIT_MASK),
                      $sformatf("QP %0d: last ACK at engine A %s, %0d slots posted (%0d modulo 4,096)",
                                qp, last == null ? "never came" :
                                $sformatf("advertises credit limit %0d", credit_limit(last)),
                                posted[qp], posted[qp] & CREDIT_MASK));
      end

      // Answer times of every access since set-up
      monitor.stop();
      foreach (monitor.accesses[i]) begin
        tb_axil_monitor::access_t item = monitor.accesses[i];
        bit doorbell = item.write && item.addr >= REG_RQ_DOORBELL &&
                       item.addr < REG_RQ_DOORBELL + 20'h1000;
        answered += item.answered;
        unheld += !item.ready_held;
        if (item.cycles > worst) begin
          worst = item.cycles;
          worst_what = describe(item);
        end
        if (doorbell && item.cycles > worst_doorbell) begin
          worst_doorbell = item.cycles;
          worst_doorbell_qp = int'((item.addr - REG_RQ_DOORBELL) >> 2);
        end
        if (item.cycles > ANSWER_BOUND_CYCLES || !item.answered) begin
          late++;
          if (late <= LATE_SHOWN) begin
            $display("%s: %s (0x%08h) %s %0d cycles after its address at %0.2f us", test,
                     describe(item), item.data, item.answered ? "answered" : "still unanswered",
                     item.cycles, to_us(item.accepted_time));
          end
        end
      end
      $display("%s: %0d accesses, %0d answered, %0d later than %0d cycles, worst %0d cycles (%s), worst receive doorbell %0d cycles (QP %0d)",
               test, monitor.accesses.size(), answered, late, ANSWER_BOUND_CYCLES, worst,
               worst_what, worst_doorbell, worst_doorbell_qp);
      tb_env::check(doorbells > 0, "no receive doorbell was written in the stream");
      tb_env::check(unheld == 0, $sformatf("%0d accesses saw BREADY or RREADY low before their answer",
                                           unheld));
      tb_env::check(answered == monitor.accesses.size(),
                    $sformatf("%0d of %0d accesses answered", answered, monitor.accesses.size()));
      tb_env::check(late == 0, $sformatf("%s: worst answer %0d cycles (%s), bound %0d, %0d of %0d accesses late",
                                         test, worst, worst_what, ANSWER_BOUND_CYCLES, late,
                                         monitor.accesses.size()));
    endtask
  endclass
endpackage
