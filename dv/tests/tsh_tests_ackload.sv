// Top-level tests of the ACK timer while other QPs keep the acknowledgment unit busy
`timescale 1ps / 1ps
package tsh_tests_ackload_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;

  localparam bit [19:0] REG_ACK_COUNT = 20'h0004C;
  localparam bit [19:0] REG_ACK_TIMER = 20'h00050;

  // Engine A's ACKs of packets played as engine B are dropped on the way, because engine B
  // never sent those PSNs and its own QPs must not see them acknowledged.
  class tsh_ackload_filter extends tb_frame_filter;
    bit played[int];

    virtual function bit drop(int direction, tb_frame item);
      return direction == 0 && item.has_transport() && item.is_ack_or_nak() &&
             played.exists(item.dest_qp());
    endfunction
  endclass

  class tsh_ackload_tests;
    localparam real US = 1.0e6;
    localparam real TICK_US = 0.125;
    localparam int ACK_TIMER_TICKS = 16;
    localparam real ACK_TIMER_US = real'(ACK_TIMER_TICKS) * TICK_US;

    // The timer counts whole ticks, and the ACK then passes the transmit builder and can
    // wait behind a data frame on the port. We allow both half a microsecond, as the other
    // ACK tests do, and an ACK that falls due at once 0.3 us.
    localparam real ACK_SLACK_US = 0.5;
    localparam real AT_ONCE_US = 0.3;

    // Played packets land in 1 KB slots, 1 MB per QP modulo 64, far above the WRs of the
    // engines and inside the memory region
    localparam bit [47:0] PLAYED_REGION = tsh_ref_tests::DST_REGION + 48'h3800_0000;
    localparam bit [47:0] PLAYED_QP_BYTES = 48'h10_0000;
    localparam int PLAYED_QP_AREAS = 64;
    localparam int PLAYED_SLOT_BYTES = 1024;
    localparam int PLAYED_SLOTS = 1024;

    static tsh_ackload_filter filter;
    static tb_frame_builder builder;
    static tb_rng rng;
    static bit [23:0] played_psn[int];
    static int played_slot[int];

    // Placement writes of each engine by 4 KB page, built once the traffic is over
    static int page_writes[2][longint][$];

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "ack_timer_under_load",
        "ack_timer_bidir_6qp",
        "ack_timer_many_due": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      filter = new();
      tb_env::fabric.filters.push_back(filter);
      builder = new();
      builder.src_mac = tsh_ref_tests::MAC_B;
      builder.dst_mac = tsh_ref_tests::MAC_A;
      builder.src_ipv4 = tsh_ref_tests::IPV4_B;
      builder.dst_ipv4 = tsh_ref_tests::IPV4_A;
      rng = new(tb_env::seed ^ 64'hAC4_0001);
      repeat (8) begin
        void'(rng.next());
      end
      case (name)
        "ack_timer_under_load": test_ack_timer_under_load();
        "ack_timer_bidir_6qp": test_ack_timer_bidir_6qp();
        "ack_timer_many_due": test_ack_timer_many_due();
        default: begin
        end
      endcase
      tsh_ref_tests::sb.final_check();
    endtask

    // ----------------------------------------------------------------------------------------
    // Helpers

    static function real to_us(realtime value);
      return value / US;
    endfunction

    static task set_ack_registers(int count);
      for (int engine = 0; engine < 2; engine++) begin
        bit [31:0] value;
        tsh_ref_tests::fw[engine].write_ok(REG_ACK_COUNT, 32'(count));
        tsh_ref_tests::fw[engine].write_ok(REG_ACK_TIMER, 32'(ACK_TIMER_TICKS));
        tsh_ref_tests::fw[engine].read_ok(REG_ACK_COUNT, value);
        tb_env::check(value == 32'(count), $sformatf("engine %s ACK_COUNT reads %0d, written %0d",
                                                     tb_env::engine_name(engine), value, count));
      end
    endtask

    // A single-packet write played as engine B into engine A's receive port at a time,
    // in order on its QP. Returns the frame's time on the wire.
    static function realtime play(int qp, int length, realtime when);
      int index = played_slot.exists(qp) ? played_slot[qp] % PLAYED_SLOTS : 0;
      bit [23:0] psn = played_psn[qp];
      bit [47:0] remote = PLAYED_REGION + 48'(qp % PLAYED_QP_AREAS) * PLAYED_QP_BYTES + 48'(index * PLAYED_SLOT_BYTES);
      tb_frame item = builder.data_packet(1'b0, 0, tsh_ref_tests::SPORT_BASE, OP_WRITE_ONLY, 0, qp,
                                          psn, remote, tsh_ref_tests::RKEY, 32'(length), 0, length,
                                          tb_env::seed ^ 64'(qp) ^ (64'(psn) << 32));
      played_psn[qp] = 24'(psn + 24'd1);
      played_slot[qp] = index + 1;
      item.dir = TB_DIR_RX;
      item.engine = 0;
      tsh_ref_tests::model.played_packet(0, item);
      tb_env::fabric.insert(1, item, when);
      return realtime'((item.len() + WIRE_OVERHEAD_BYTES) * WIRE_PS_PER_BYTE);
    endfunction

    static function bit bitmap_bit(tb_frame ack, int index);
      return ack.data[ack.transport_offset() + TRANSPORT_HEADER_BYTES + index / 8][index % 8];
    endfunction

    // An ACK covers a PSN that ePSN has passed or that its bitmap shows received
    static function bit covers(tb_frame ack, bit [23:0] psn);
      int behind = int'(24'(ack.ack_epsn() - psn));
      int ahead = int'(24'(psn - ack.ack_epsn()));
      if (behind > 0 && behind <= 256) begin
        return 1;
      end
      return ahead < 256 && bitmap_bit(ack, ahead);
    endfunction

    static function void index_writes(int engine);
      page_writes[engine].delete();
      foreach (tb_env::mem[engine].writes[i]) begin
        tb_mem_write write = tb_env::mem[engine].writes[i];
        longint first = longint'(write.addr >> 12);
        longint last = longint'((write.addr + 48'(write.beats * BEAT_BYTES) - 1) >> 12);
        for (longint page = first; page <= last; page++) begin
          page_writes[engine][page].push_back(i);
        end
      end
    endfunction

    // The responder has taken a packet by the time its placement write starts, so that
    // time bounds the take from above. Returns -1 when no placement write is seen.
    static function realtime placed_at(int engine, tb_frame packet);
      bit [47:0] low = packet.remote_addr();
      bit [47:0] high = low + 48'(packet.payload_len()) - 1;
      longint page = longint'(low >> 12);
      realtime best = -1;
      if (!page_writes[engine].exists(page)) begin
        return -1;
      end
      foreach (page_writes[engine][page][i]) begin
        tb_mem_write write = tb_env::mem[engine].writes[page_writes[engine][page][i]];
        if (write.overlaps(low, high) && write.aw_time >= packet.t_start &&
            (best < 0 || write.aw_time < best)) begin
          best = write.aw_time;
        end
      end
      return best;
    endfunction

    // Data packets of a QP into an engine, and the ACKs it sent for the QP, in time order
    static function void qp_frames(int engine, int qp, ref tb_frame arrivals[$], ref tb_frame acks[$]);
      arrivals.delete();
      acks.delete();
      foreach (tb_env::frames[engine][TB_DIR_RX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_RX][i];
        if (item.is_data() && item.dest_qp() == qp && !item.corrupted && !item.tuser) begin
          arrivals.push_back(item);
        end
      end
      foreach (tb_env::frames[engine][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
        if (item.has_transport() && item.opcode() == OP_ACK && item.dest_qp() == qp) begin
          acks.push_back(item);
        end
      end
    endfunction

    static function tb_frame first_cover(tb_frame acks[$], tb_frame packet);
      foreach (acks[i]) begin
        if (acks[i].t_start >= packet.t_start && covers(acks[i], packet.psn())) begin
          return acks[i];
        end
      end
      return null;
    endfunction

    // ----------------------------------------------------------------------------------------
    // One QP's timer behind a stream of small writes to other QPs

    // QP A sits in RTR at engine A and takes 1 to 3 64-byte writes, fewer than ACK_COUNT
    // (4 to 7), so only its timer can acknowledge them. Right behind them 7 or 8 QPs in RTS
    // get single-packet writes of 256 to 600 bytes for 10 to 20 us, while engine A sends 1 KB
    // writes on the same QPs. The first ACK that covers A's last packet must leave engine A
    // within ACK_TIMER of that packet's take, which its placement write bounds.
    //
    // The stream runs at +LOAD_PCT of the line rate (80 unless given). We keep it below the
    // line because at 90% engine A's receive buffer already dropped some of the played
    // packets, which are never resent, and the model cannot follow that.
    static task test_ack_timer_under_load();
      localparam int QP_A = 300;
      localparam int FIRST_LOAD_QP = 310;
      localparam int OWN_WR_BYTES = 1024;
      int count = int'(rng.range(4, 7));
      int load_qps = int'(rng.range(7, 8));
      int a_packets = int'(rng.range(1, 3));
      real load_us = real'(rng.range(10, 20));
      int own_wrs = (int'(load_us) * 8 + load_qps - 1) / load_qps;
      realtime when;
      realtime load_end;
      int played_load = 0;
      tb_frame arrivals[$];
      tb_frame acks[$];
      tb_frame last;
      tb_frame ack;
      realtime taken;
      real gap_us;
      real wait_us;
      real bound_us;
      int dropped;
      int load_pct = 80;

      void'($value$plusargs("LOAD_PCT=%d", load_pct));
      tsh_ref_tests::setup_pair();
      set_ack_registers(count);

      tsh_case_tests::connect_one(0, QP_A, QPS_RTR);
      played_psn[QP_A] = tsh_ref_tests::cfgs[0][QP_A].rq_psn;
      filter.played[QP_A] = 1;
      for (int qp = FIRST_LOAD_QP; qp < FIRST_LOAD_QP + load_qps; qp++) begin
        tsh_ref_tests::connect(qp, MTU_1024, 1'b0, 1);
        played_psn[qp] = tsh_ref_tests::cfgs[0][qp].rq_psn;
        filter.played[qp] = 1;
      end

      // Engine A's own 1 KB writes first, so they run under the whole stream
      for (int qp = FIRST_LOAD_QP; qp < FIRST_LOAD_QP + load_qps; qp++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int i = 0; i < own_wrs; i++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, OWN_WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, qp, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", qp, resp));
      end
      tsh_ref_tests::wait_us(1.0);

      // QP A's packets, then the stream round robin over the load QPs
      when = $realtime;
      for (int i = 0; i < a_packets; i++) begin
        when += play(QP_A, 64, when);
      end
      load_end = when + load_us * US;
      while (when < load_end) begin
        int qp = FIRST_LOAD_QP + played_load % load_qps;
        when += play(qp, int'(rng.range(256, 600)), when) * 100.0 / real'(load_pct);
        played_load++;
      end
      $display("ack_timer_under_load: ACK_COUNT %0d, ACK_TIMER %0d ticks, QP %0d takes %0d packets, then %0d writes to %0d QPs over %0.1f us at %0d%% of the line, with %0d own 1 KB writes per QP",
               count, ACK_TIMER_TICKS, QP_A, a_packets, played_load, load_qps, load_us, load_pct, own_wrs);
      while ($realtime < load_end + 5.0 * US) begin
        tsh_ref_tests::wait_us(2.0);
        tsh_case_tests::poll_except();
      end

      // QP A's figure
      index_writes(0);
      qp_frames(0, QP_A, arrivals, acks);
      tb_env::check(arrivals.size() == a_packets,
                    $sformatf("QP %0d: %0d of its %0d packets reached engine A", QP_A, arrivals.size(),
                              a_packets));
      if (arrivals.size() > 0) begin
        last = arrivals[arrivals.size()-1];
        taken = placed_at(0, last);
        ack = first_cover(acks, last);
        tb_env::check(taken >= 0, $sformatf("QP %0d: no placement write of PSN %0d at engine A", QP_A,
                                            last.psn()));
        tb_env::check(ack != null, $sformatf("QP %0d: no ACK covers its last packet, PSN %0d", QP_A,
                                             last.psn()));
        if (taken >= 0 && ack != null) begin
          wait_us = to_us(taken - last.t_end);
          bound_us = ACK_TIMER_US + ACK_SLACK_US + wait_us;
          gap_us = to_us(ack.t_start - last.t_end);
          $display("ack_timer_under_load: QP %0d ACK %0.3f us after its last packet, bound %0.3f us",
                   QP_A, gap_us, bound_us);
          $display("ack_timer_under_load: QP %0d sent %0d ACKs in all, the first %0.3f us after its last packet",
                   QP_A, acks.size(), acks.size() == 0 ? -1.0 : to_us(acks[0].t_start - last.t_end));
          tb_env::check(gap_us <= bound_us,
                        $sformatf("QP %0d: first ACK %0.3f us after its last packet, bound %0.3f us (ACK_TIMER %0.3f us, placement write %0.3f us after arrival)",
                                  QP_A, gap_us, bound_us, ACK_TIMER_US, wait_us));
        end
      end
      tsh_case_tests::counter(0, CNT_RX_DROP_FULL, dropped);
      tb_env::check(dropped == 0, $sformatf("engine A dropped %0d frames for a full receive buffer",
                                            dropped));
      tsh_case_tests::finish(100.0);
    endtask

    // ----------------------------------------------------------------------------------------
    // Both engines sending on 6 QPs

    // Engine A posts WRs of up to 12 KB and engine B writes of up to 9 KB on the same 6 QPs
    // (MTU 1,024), so each engine's acknowledgment unit takes reports and ackPSN advances of
    // the other QPs while a QP's timer runs. At each engine, every stretch of a QP's packets
    // followed by more than ACK_TIMER of silence must be acknowledged within ACK_TIMER of its
    // last packet, and no ACK_COUNT packets may go unacknowledged past the ACK they call for.
    static task test_ack_timer_bidir_6qp();
      localparam int FIRST_QP = 400;
      localparam int QPS = 6;
      localparam int WRS_PER_QP = 14;
      int count = int'(rng.range(4, 7));
      int max_bytes[2] = '{12 * 1024, 9 * 1024};
      real timer_bound_us = ACK_TIMER_US + ACK_SLACK_US;
      real worst_timer_us = -1.0;
      real worst_count_us = -1.0;
      string worst_timer_at = "none";
      string worst_count_at = "none";
      int stretches = 0;
      int windows = 0;
      int unplaced = 0;
      int uncovered = 0;

      tsh_ref_tests::setup_pair();
      set_ack_registers(count);
      for (int qp = FIRST_QP; qp < FIRST_QP + QPS; qp++) begin
        tsh_ref_tests::connect(qp, MTU_1024, 1'b0, 1);
      end

      // Two rounds of WRs, the second while the first still runs
      for (int round = 0; round < 2; round++) begin
        for (int qp = FIRST_QP; qp < FIRST_QP + QPS; qp++) begin
          for (int engine = 0; engine < 2; engine++) begin
            tb_wqe wqes[$];
            bit [1:0] resp;
            for (int i = 0; i < WRS_PER_QP / 2; i++) begin
              wqes.push_back(tsh_ref_tests::make_wr(engine, int'(rng.range(64, max_bytes[engine])),
                                                    1'b0, 0));
            end
            tsh_ref_tests::post(engine, qp, wqes, resp);
            tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: doorbell answered %0d",
                                                       tb_env::engine_name(engine), qp, resp));
          end
        end
        tsh_ref_tests::wait_us(real'(rng.range(4, 12)));
      end
      tsh_case_tests::finish(300.0);

      for (int engine = 0; engine < 2; engine++) begin
        index_writes(engine);
        for (int qp = FIRST_QP; qp < FIRST_QP + QPS; qp++) begin
          tb_frame arrivals[$];
          tb_frame acks[$];
          realtime taken[$];
          real qp_timer_us = -1.0;
          real qp_count_us = -1.0;
          int qp_stretches = 0;

          qp_frames(engine, qp, arrivals, acks);
          foreach (arrivals[i]) begin
            taken.push_back(placed_at(engine, arrivals[i]));
            unplaced += taken[i] < 0;
          end

          // Stretches followed by more than ACK_TIMER without a packet
          foreach (arrivals[i]) begin
            tb_frame ack;
            real late_us;
            if (taken[i] < 0 || i + 1 < arrivals.size() &&
                to_us(arrivals[i+1].t_end - arrivals[i].t_end) <= ACK_TIMER_US) begin
              continue;
            end
            ack = first_cover(acks, arrivals[i]);
            qp_stretches++;
            if (ack == null) begin
              uncovered++;
              continue;
            end
            late_us = to_us(ack.t_start - taken[i]);
            if (late_us > qp_timer_us) begin
              qp_timer_us = late_us;
            end
            if (late_us > worst_timer_us) begin
              worst_timer_us = late_us;
              worst_timer_at = $sformatf("engine %s QP %0d PSN %0d at %0.2f us",
                                         tb_env::engine_name(engine), qp, arrivals[i].psn(),
                                         to_us(arrivals[i].t_end));
            end
          end
          stretches += qp_stretches;
          tb_env::check(qp_timer_us <= timer_bound_us,
                        $sformatf("engine %s QP %0d: timer ACK up to %0.3f us after the last packet's placement write in %0d stretches, bound %0.3f us",
                                  tb_env::engine_name(engine), qp, qp_timer_us, qp_stretches,
                                  timer_bound_us));

          // Every ACK_COUNT packets in a row: the oldest is covered once the last is taken
          for (int i = 0; i + count - 1 < arrivals.size(); i++) begin
            tb_frame ack;
            realtime filled = taken[i + count - 1];
            real late_us;
            if (filled < 0) begin
              continue;
            end
            ack = first_cover(acks, arrivals[i]);
            windows++;
            if (ack == null) begin
              uncovered++;
              continue;
            end
            late_us = to_us(ack.t_start - filled);
            if (late_us > qp_count_us) begin
              qp_count_us = late_us;
            end
            if (late_us > worst_count_us) begin
              worst_count_us = late_us;
              worst_count_at = $sformatf("engine %s QP %0d PSN %0d", tb_env::engine_name(engine), qp,
                                         arrivals[i].psn());
            end
          end
          tb_env::check(qp_count_us <= AT_ONCE_US,
                        $sformatf("engine %s QP %0d: ACK of %0d packets up to %0.3f us after the last one's placement write, bound %0.3f us",
                                  tb_env::engine_name(engine), qp, count, qp_count_us, AT_ONCE_US));
        end
      end
      $display("ack_timer_bidir_6qp: ACK_COUNT %0d, %0d stretches, worst timer ACK %0.3f us after the last packet's placement write (%s), bound %0.3f us, %0d cycles past ACK_TIMER",
               count, stretches, worst_timer_us, worst_timer_at, timer_bound_us,
               int'((worst_timer_us - ACK_TIMER_US) * tsh_ref_tests::CYCLES_PER_US));
      $display("ack_timer_bidir_6qp: %0d windows of ACK_COUNT packets, worst ACK %0.3f us after the placement write of the packet that filled the count (%s), bound %0.3f us",
               windows, worst_count_us, worst_count_at, AT_ONCE_US);
      tb_env::check(uncovered == 0, $sformatf("%0d stretches and windows of ACK_COUNT packets were never acknowledged",
                                              uncovered));
      tb_env::check(unplaced == 0, $sformatf("%0d data packets had no placement write", unplaced));
      tb_env::check(stretches >= 2 * QPS, $sformatf("only %0d stretches ended in silence, expected at least %0d",
                                                    stretches, 2 * QPS));
    endtask

    // ----------------------------------------------------------------------------------------
    // Many timers falling due together under load

    // 32 to 48 QPs in RTR at engine A take one 64-byte write each, spread over 1 us, so their
    // timers fall due together while 8 QPs in RTS get single-packet writes of 256 to 600 bytes
    // and send 1 KB writes of their own. Each of the many QPs must see its first ACK within
    // ACK_TIMER plus the slack of its packet's placement write, plus MANY_DUE_CYCLES for
    // every one of them whose packet arrived ahead of it.
    //
    // The stream runs at 70% of the line unless +LOAD_PCT says otherwise. At 80% engine A's
    // receive buffer dropped about 20 of the played packets around the time the timers fell
    // due, and those are never resent.
    static task test_ack_timer_many_due();
      localparam int FIRST_MANY_QP = 640;
      localparam int FIRST_LOAD_QP = 560;
      localparam int LOAD_QPS = 8;
      localparam int OWN_WR_BYTES = 1024;
      localparam int MANY_DUE_CYCLES = 30;
      localparam real LEAD_US = 2.0;
      localparam real SPREAD_US = 1.0;
      localparam real TAIL_US = 8.0;
      int count = int'(rng.range(4, 7));
      int many = int'(rng.range(32, 48));
      int load_pct = 70;
      int order[$];
      realtime many_start;
      realtime load_end;
      realtime when;
      int next_many = 0;
      int played_load = 0;
      int own_wrs;
      tb_frame packet[int];
      realtime taken[int];
      tb_frame first_ack[int];
      real worst_excess_us = -1.0e9;
      string worst_at = "none";
      real least_delay_us = 1.0e9;
      real most_delay_us = -1.0;
      realtime first_ack_at = -1;
      realtime last_ack_at = -1;
      realtime first_taken_at = -1;
      realtime last_taken_at = -1;
      int repeated = 0;
      int beyond_base = 0;
      int most_ahead_used = 0;
      int dropped;

      void'($value$plusargs("LOAD_PCT=%d", load_pct));
      tsh_ref_tests::setup_pair();
      set_ack_registers(count);

      // QP numbers apart modulo 64, so no two played QPs share an area of the played region
      for (int qp = FIRST_MANY_QP; qp < FIRST_MANY_QP + many; qp++) begin
        tsh_case_tests::connect_one(0, qp, QPS_RTR);
        played_psn[qp] = tsh_ref_tests::cfgs[0][qp].rq_psn;
        filter.played[qp] = 1;
        order.push_back(qp);
      end
      for (int qp = FIRST_LOAD_QP; qp < FIRST_LOAD_QP + LOAD_QPS; qp++) begin
        tsh_ref_tests::connect(qp, MTU_1024, 1'b0, 1);
        played_psn[qp] = tsh_ref_tests::cfgs[0][qp].rq_psn;
        filter.played[qp] = 1;
      end

      // The many QPs arrive in random order
      for (int i = order.size() - 1; i > 0; i--) begin
        int pick = int'(rng.range(0, i));
        int held = order[i];
        order[i] = order[pick];
        order[pick] = held;
      end

      own_wrs = (int'(LEAD_US + SPREAD_US + TAIL_US) * 8 + LOAD_QPS - 1) / LOAD_QPS;
      for (int qp = FIRST_LOAD_QP; qp < FIRST_LOAD_QP + LOAD_QPS; qp++) begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int i = 0; i < own_wrs; i++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, OWN_WR_BYTES, 1'b0, 0));
        end
        tsh_ref_tests::post(0, qp, wqes, resp);
        tb_env::check(resp == RESP_OKAY, $sformatf("QP %0d: doorbell answered %0d", qp, resp));
      end
      tsh_ref_tests::wait_us(1.0);

      // The stream, with the many QPs' packets slipped in at even steps over SPREAD_US
      when = $realtime;
      many_start = when + LEAD_US * US;
      load_end = many_start + (SPREAD_US + TAIL_US) * US;
      while (when < load_end) begin
        if (next_many < many && when >= many_start + real'(next_many) * SPREAD_US * US / real'(many)) begin
          when += play(order[next_many], 64, when) * 100.0 / real'(load_pct);
          next_many++;
        end else begin
          int qp = FIRST_LOAD_QP + played_load % LOAD_QPS;
          when += play(qp, int'(rng.range(256, 600)), when) * 100.0 / real'(load_pct);
          played_load++;
        end
      end
      $display("ack_timer_many_due: ACK_COUNT %0d, ACK_TIMER %0d ticks, %0d QPs take one 64-byte write each over %0.1f us, among %0d writes to %0d QPs over %0.1f us at %0d%% of the line, with %0d own 1 KB writes per QP",
               count, ACK_TIMER_TICKS, many, SPREAD_US, played_load, LOAD_QPS,
               LEAD_US + SPREAD_US + TAIL_US, load_pct, own_wrs);
      while ($realtime < load_end + 5.0 * US) begin
        tsh_ref_tests::wait_us(2.0);
        tsh_case_tests::poll_except();
      end

      // Arrival, placement and first ACK of each of the many QPs
      index_writes(0);
      foreach (order[i]) begin
        int qp = order[i];
        tb_frame arrivals[$];
        tb_frame acks[$];
        qp_frames(0, qp, arrivals, acks);
        tb_env::check(arrivals.size() == 1, $sformatf("QP %0d: %0d packets reached engine A, expected 1",
                                                      qp, arrivals.size()));
        if (arrivals.size() == 0) begin
          continue;
        end
        packet[qp] = arrivals[0];
        taken[qp] = placed_at(0, arrivals[0]);
        first_ack[qp] = first_cover(acks, arrivals[0]);
        repeated += acks.size() > 1;
        tb_env::check(taken[qp] >= 0, $sformatf("QP %0d: no placement write of PSN %0d at engine A", qp,
                                                arrivals[0].psn()));
        tb_env::check(first_ack[qp] != null, $sformatf("QP %0d: no ACK covers its packet, PSN %0d", qp,
                                                       arrivals[0].psn()));
      end

      // Each QP against the bound of its place in arrival order
      foreach (packet[qp]) begin
        int ahead = 0;
        real delay_us;
        real bound_us;
        if (taken[qp] < 0 || first_ack[qp] == null) begin
          continue;
        end
        foreach (packet[other]) begin
          ahead += packet[other].t_end < packet[qp].t_end;
        end
        delay_us = to_us(first_ack[qp].t_start - taken[qp]);
        bound_us = ACK_TIMER_US + ACK_SLACK_US +
                   real'(ahead * MANY_DUE_CYCLES) / tsh_ref_tests::CYCLES_PER_US;
        tb_env::check(delay_us <= bound_us,
                      $sformatf("QP %0d: first ACK %0.3f us after its placement write, bound %0.3f us with %0d QPs ahead",
                                qp, delay_us, bound_us, ahead));
        if (delay_us - bound_us > worst_excess_us) begin
          worst_excess_us = delay_us - bound_us;
          worst_at = $sformatf("QP %0d, place %0d of %0d, packet at %0.3f us, placement write %0.3f us later, first ACK %0.3f us after that against %0.3f us",
                               qp, ahead, many, to_us(packet[qp].t_end),
                               to_us(taken[qp] - packet[qp].t_end), delay_us, bound_us);
        end
        if (delay_us > ACK_TIMER_US + ACK_SLACK_US) begin
          beyond_base++;
          most_ahead_used = ahead > most_ahead_used ? ahead : most_ahead_used;
        end
        least_delay_us = delay_us < least_delay_us ? delay_us : least_delay_us;
        most_delay_us = delay_us > most_delay_us ? delay_us : most_delay_us;
        if (first_ack_at < 0 || first_ack[qp].t_start < first_ack_at) begin
          first_ack_at = first_ack[qp].t_start;
        end
        if (first_ack[qp].t_start > last_ack_at) begin
          last_ack_at = first_ack[qp].t_start;
        end
        if (first_taken_at < 0 || taken[qp] < first_taken_at) begin
          first_taken_at = taken[qp];
        end
        if (taken[qp] > last_taken_at) begin
          last_taken_at = taken[qp];
        end
      end
      $display("ack_timer_many_due: worst %s, %0.3f us to spare", worst_at, -worst_excess_us);
      $display("ack_timer_many_due: first ACKs %0.3f to %0.3f us after the placement write, over %0.3f us from the first to the last, whose placement writes spread over %0.3f us",
               least_delay_us, most_delay_us, to_us(last_ack_at - first_ack_at),
               to_us(last_taken_at - first_taken_at));
      $display("ack_timer_many_due: %0d QPs took their first ACK past ACK_TIMER plus %0.1f us%s",
               beyond_base, ACK_SLACK_US,
               beyond_base == 0 ? "" : $sformatf(", the furthest back in place %0d", most_ahead_used));
      $display("ack_timer_many_due: %0d of %0d QPs sent more than one ACK", repeated, many);
      tb_env::check(packet.size() == many, $sformatf("%0d of the %0d QPs got their packet", packet.size(),
                                                     many));

      tsh_case_tests::counter(0, CNT_RX_DROP_FULL, dropped);
      tb_env::check(dropped == 0, $sformatf("engine A dropped %0d frames for a full receive buffer",
                                            dropped));
      tsh_case_tests::finish(100.0);
    endtask
  endclass
endpackage
