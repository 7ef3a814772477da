// Top-level tests of the RNR wait and of timers kept across a QP's reset
`timescale 1ps / 1ps
package tsh_tests_rnr_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;
  import tsh_tests_cases_pkg::*;
  import tsh_tests_flow_pkg::*;

  localparam bit [19:0] REG_RTO_LEAD = 20'h00044;
  localparam bit [19:0] REG_RNR_DELAY = 20'h00048;
  localparam bit [7:0] SYNDROME_RNR = 8'd4;
  localparam bit [7:0] ANY_DATA = 8'hFF;

  class tsh_rnr_tests;
    localparam real US = 1.0e6;
    localparam real TICK_US = 0.125;
    localparam int RTO_LEAD_RESET = 24;
    localparam int RNR_DELAY_RESET = 80;

    // The sender's timers run in whole microseconds, so a wait can end up to 1 us past
    // its due time. The resend then needs a WQE read and a payload read, each under
    // 0.15 us in this testbench's memory, which we allow 1 us with the transmit builder.
    localparam real GRANULARITY_US = 1.0;
    localparam real RESEND_PATH_US = 1.0;

    // Resends wait for one of the 8 WQE slots kept for them, and we allow each round of
    // 8 the two reads at 0.15 us each
    localparam int RESEND_SLOTS = 8;
    localparam real RESEND_ROUND_US = 0.3;

    static tb_rng rng;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "rnr_least_wait",
        "rnr_storm",
        "reopen_timer": begin
        end
        default: begin
          known = 0;
          return;
        end
      endcase

      tsh_ref_tests::start();
      rng = new(tb_env::seed ^ 64'h0A4E_0001);
      repeat (8) begin
        void'(rng.next());
      end
      tsh_flow_tests::builder = new();
      tsh_flow_tests::builder.src_mac = tsh_ref_tests::MAC_A;
      tsh_flow_tests::builder.dst_mac = tsh_ref_tests::MAC_B;
      tsh_flow_tests::builder.src_ipv4 = tsh_ref_tests::IPV4_A;
      tsh_flow_tests::builder.dst_ipv4 = tsh_ref_tests::IPV4_B;
      case (name)
        "rnr_least_wait": test_rnr_least_wait();
        "rnr_storm": test_rnr_storm();
        "reopen_timer": test_reopen_timer();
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

    static function real resend_allowance_us(int resends);
      real queued = real'((resends + RESEND_SLOTS - 1) / RESEND_SLOTS) * RESEND_ROUND_US;
      return GRANULARITY_US + (queued > RESEND_PATH_US ? queued : RESEND_PATH_US);
    endfunction

    static task plusarg_int(string name, int fallback, output int value);
      value = fallback;
      void'($value$plusargs({name, "=%d"}, value));
    endtask

    // A QP whose first write-with-immediate from engine A finds no receive slot. Engine B
    // posts one slot and a packet played as engine A at engine B's ePSN takes it, while
    // engine A's QP starts one PSN later and so sees a credit that is already used.
    static task open_refusing(int qp, int rto_us, int retry_limit, output bit [23:0] first_psn);
      bit [23:0] played_psn = tsh_ref_tests::default_psn(0, qp);
      first_psn = 24'(played_psn + 24'd1);
      tsh_case_tests::connect_one(0, qp, QPS_RTS, 1, rto_us, retry_limit, 0, int'(first_psn), -1);
      tsh_case_tests::connect_one(1, qp, QPS_RTS, 1, rto_us, retry_limit, 0, -1, -1);
      tsh_ref_tests::post_recv(1, qp, 1);
      tsh_flow_tests::inject(tsh_flow_tests::data_frame(qp, OP_WRITE_ONLY_IMM, played_psn, 64,
                                                        32'h5200_0000 | 32'(qp)));
    endtask

    // First data frame of a PSN that engine A starts at or after a time, or null
    static function tb_frame first_send(int qp, bit [23:0] psn, realtime after);
      foreach (tb_env::frames[0][TB_DIR_TX][i]) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == qp && item.psn() == psn && item.t_start >= after) begin
          return item;
        end
      end
      return null;
    endfunction

    static function bit is_rnr_nak(tb_frame item, bit [23:0] psn);
      return item != null && item.syndrome() == SYNDROME_RNR && item.ack_epsn() == psn;
    endfunction

    // ----------------------------------------------------------------------------------------
    // One QP, one RNR_DELAY after another

    // Each round posts a 100-byte write-with-immediate on QP 23 (RTO 60 us, RTO_LEAD at
    // its reset value), engine B refuses it with an RNR NAK, and firmware posts the slot
    // at once. The resend must not start on engine A's transmit port before RNR_DELAY has
    // passed since the NAK's last beat reached its receive port, and it must start within
    // the allowance after that. Because the played packet used engine B's first slot,
    // engine A is one write-with-immediate ahead of the slots in every round.
    static task test_rnr_least_wait();
      localparam int QP = 23;
      localparam int RTO_US = 60;
      int delays[4] = '{10, 28, 31, RNR_DELAY_RESET};
      real allowance_us = resend_allowance_us(1);
      bit [31:0] value;
      bit [23:0] psn;
      realtime after = 0;

      tsh_ref_tests::setup_pair();
      tsh_ref_tests::fw[0].read_ok(REG_RTO_LEAD, value);
      tb_env::check(value == RTO_LEAD_RESET, $sformatf("RTO_LEAD reads %0d after reset, expected %0d",
                                                        value, RTO_LEAD_RESET));
      tsh_ref_tests::fw[0].read_ok(REG_RNR_DELAY, value);
      tb_env::check(value == RNR_DELAY_RESET, $sformatf("RNR_DELAY reads %0d after reset, expected %0d",
                                                         value, RNR_DELAY_RESET));
      open_refusing(QP, RTO_US, 3, psn);
      tsh_ref_tests::wait_us(4.0);
      tsh_case_tests::poll_except();

      foreach (delays[round]) begin
        real delay_us = real'(delays[round]) * TICK_US;
        tb_frame nak;
        tb_frame resend;
        real gap_us;

        tsh_ref_tests::fw[0].write_ok(REG_RNR_DELAY, 32'(delays[round]));
        tsh_ref_tests::post_one(0, QP, 100, 1'b1, 32'h5A00_2300 | 32'(round));
        tsh_flow_tests::wait_frame(0, TB_DIR_RX, QP, OP_NAK, -1, after, 20.0, nak);
        if (!is_rnr_nak(nak, psn)) begin
          tb_env::error($sformatf("RNR_DELAY %0d ticks: no RNR NAK for PSN %0d reached engine A",
                                  delays[round], psn));
          tsh_ref_tests::post_recv(1, QP, 1);
          break;
        end
        tsh_ref_tests::post_recv(1, QP, 1);
        tsh_flow_tests::wait_frame(0, TB_DIR_TX, QP, ANY_DATA, int'(psn), nak.t_end,
                                   delay_us + RTO_US, resend);
        gap_us = resend == null ? -1.0 : to_us(resend.t_start - nak.t_end);
        $display("rnr_least_wait: RNR_DELAY %0d ticks (%0.3f us), RNR NAK at %0.2f us, resend %s",
                 delays[round], delay_us, to_us(nak.t_end),
                 resend == null ? "not seen" : $sformatf("%0.3f us (%0d cycles) after it", gap_us,
                                                        int'((resend.t_start - nak.t_end) / real'(CLOCK_PERIOD_PS))));
        tb_env::check(resend != null && gap_us >= delay_us && gap_us <= delay_us + allowance_us,
                      $sformatf("RNR_DELAY %0d ticks: resend of PSN %0d %s after the RNR NAK, expected %0.3f us to %0.3f us",
                                delays[round], psn,
                                resend == null ? "not seen" : $sformatf("%0.3f us", gap_us),
                                delay_us, delay_us + allowance_us));
        tsh_case_tests::wait_sends(0, QP, round + 1, 40.0);
        after = resend == null ? $realtime : resend.t_start;
        psn = 24'(psn + 24'd1);
      end
      tsh_ref_tests::fw[0].write_ok(REG_RNR_DELAY, RNR_DELAY_RESET);
      tsh_case_tests::finish(RTO_US * 2.0);
    endtask

    // ----------------------------------------------------------------------------------------
    // Many QPs refused at once

    // +RNR_QPS QPs (12 unless given) with RTO 200 us and RTO_LEAD 8 ticks each post one
    // write-with-immediate, and engine B refuses every one with an RNR NAK. RNR_DELAY is
    // drawn from 40 to 80 ticks. Firmware posts each QP's slot as its NAK reaches engine A,
    // and every QP must resend within the same window after its own NAK as one QP alone.
    static task test_rnr_storm();
      localparam int FIRST_QP = 160;
      localparam int STORM_TOGETHER = 12;
      localparam int RTO_US = 200;
      localparam int RTO_LEAD_TICKS = 8;
      int count;
      int delay_ticks = int'(rng.range(40, 80));
      real delay_us = real'(delay_ticks) * TICK_US;
      real allowance_us;
      bit [23:0] psn[int];
      tb_frame naks[int];
      realtime t_doorbells;
      realtime first_nak = -1;
      realtime last_nak = -1;
      realtime t_stop;
      int together = 0;
      int late = 0;
      int early = 0;

      plusarg_int("RNR_QPS", 12, count);
      allowance_us = resend_allowance_us(count);
      tsh_ref_tests::setup_pair();
      tsh_ref_tests::fw[0].write_ok(REG_RTO_LEAD, RTO_LEAD_TICKS);
      tsh_ref_tests::fw[0].write_ok(REG_RNR_DELAY, 32'(delay_ticks));
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        bit [23:0] first;
        open_refusing(qp, RTO_US, 3, first);
        psn[qp] = first;
      end
      tsh_ref_tests::wait_us(5.0);
      tsh_case_tests::poll_except();

      t_doorbells = $realtime;
      fork
        for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
          tsh_ref_tests::post_one(0, qp, 100, 1'b1, 32'h5A00_0000 | 32'(qp));
        end
        begin
          int next = 0;
          realtime deadline = $realtime + 40.0 * US;
          while (naks.size() < count && $realtime < deadline) begin
            while (next < tb_env::frames[0][TB_DIR_RX].size()) begin
              tb_frame item = tb_env::frames[0][TB_DIR_RX][next];
              int qp;
              next++;
              if (!item.has_transport() || item.opcode() != OP_NAK) begin
                continue;
              end
              qp = item.dest_qp();
              if (psn.exists(qp) && !naks.exists(qp) && is_rnr_nak(item, psn[qp])) begin
                naks[qp] = item;
                tsh_ref_tests::post_recv(1, qp, 1);
              end
            end
            tsh_ref_tests::sys.wait_cycles(1);
          end
        end
      join

      foreach (naks[qp]) begin
        if (first_nak < 0 || naks[qp].t_end < first_nak) begin
          first_nak = naks[qp].t_end;
        end
        if (naks[qp].t_end > last_nak) begin
          last_nak = naks[qp].t_end;
        end
      end
      foreach (naks[qp]) begin
        together += naks[qp].t_end < first_nak + delay_us * US;
      end
      tb_env::check(naks.size() == count, $sformatf("%0d of %0d QPs got an RNR NAK", naks.size(), count));
      if (naks.size() > 0) begin
        $display("rnr_storm: %0d QPs, RNR_DELAY %0d ticks (%0.3f us), RTO_LEAD %0d ticks, RNR NAKs %0.2f to %0.2f us after the first doorbell, %0d within RNR_DELAY of the first",
                 count, delay_ticks, delay_us, RTO_LEAD_TICKS, to_us(first_nak - t_doorbells),
                 to_us(last_nak - t_doorbells), together);
        tb_env::check(together >= (count < STORM_TOGETHER ? count : STORM_TOGETHER),
                      $sformatf("only %0d RNR NAKs came within RNR_DELAY of the first, so fewer than %0d QPs waited together",
                                together, STORM_TOGETHER));
      end

      // Waits for every resend, or for the RTO of the last NAK, to show where a late one goes
      t_stop = (last_nak < 0 ? $realtime : last_nak) + real'(RTO_US + 10) * US;
      forever begin
        int resent = 0;
        foreach (naks[qp]) begin
          resent += first_send(qp, psn[qp], naks[qp].t_end) != null;
        end
        if (resent == naks.size() || $realtime >= t_stop) begin
          break;
        end
        tsh_ref_tests::wait_us(1.0);
        tsh_case_tests::poll_except();
      end

      foreach (naks[qp]) begin
        tb_frame resend = first_send(qp, psn[qp], naks[qp].t_end);
        real gap_us = resend == null ? -1.0 : to_us(resend.t_start - naks[qp].t_end);
        $display("rnr_storm: QP %0d RNR NAK %0.2f us after the first doorbell, resend %s",
                 qp, to_us(naks[qp].t_end - t_doorbells),
                 resend == null ? "not seen" : $sformatf("%0.3f us after it", gap_us));
        early += resend != null && gap_us < delay_us;
        late += resend == null || gap_us > delay_us + allowance_us;
        tb_env::check(resend != null && gap_us >= delay_us && gap_us <= delay_us + allowance_us,
                      $sformatf("QP %0d: resend of PSN %0d %s after its RNR NAK, expected %0.3f us to %0.3f us (RNR_DELAY %0d ticks)",
                                qp, psn[qp], resend == null ? "not seen" : $sformatf("%0.3f us", gap_us),
                                delay_us, delay_us + allowance_us, delay_ticks));
      end
      $display("rnr_storm: %0d resends before RNR_DELAY, %0d after the allowance of %0.1f us",
               early, late, allowance_us);
      tsh_case_tests::finish(real'(RTO_US) * 3.0);
    endtask

    // ----------------------------------------------------------------------------------------
    // QPs opened again with an old timer entry pending

    // +REOPEN_QPS QPs (12 unless given) with RTO +REOPEN_OLD_RTO_US (200 us unless given)
    // each lose their first 1 KB write, so each has an expiry pending that far ahead.
    // Firmware moves them to ERROR, takes them to RESET once their flush is done, and
    // opens them again with RTO 40 us at the PSN that engine B still expects. Each then
    // loses its first write again, and its resend must come at its new RTO, RTO_LEAD
    // before the send plus RTO, with the timer's granularity either way and the resend
    // path on top.
    static task test_reopen_timer();
      localparam int FIRST_QP = 100;
      localparam int RTO_US = 40;
      int count;
      int old_rto_us;
      bit [23:0] psn[int];
      realtime t_send[int];
      realtime t_old_send = 0;
      realtime t_stop;
      real expected_us = real'(RTO_US) - real'(RTO_LEAD_RESET) * TICK_US;
      real earliest_us = expected_us - GRANULARITY_US;
      real latest_us = expected_us + GRANULARITY_US + RESEND_PATH_US;
      int late = 0;

      plusarg_int("REOPEN_QPS", 12, count);
      plusarg_int("REOPEN_OLD_RTO_US", 200, old_rto_us);
      tsh_ref_tests::setup_pair();

      // First life: one lost packet each, expiries far ahead
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        tsh_ref_tests::connect(qp, MTU_4096, 1'b0, 1, 1'b0, old_rto_us, 3);
        psn[qp] = tsh_ref_tests::cfgs[0][qp].sq_psn;
        tsh_ref_tests::faults.drop(0, qp, psn[qp], 1);
      end
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        tsh_ref_tests::post_one(0, qp, 1024, 1'b0, 0);
      end
      tsh_ref_tests::wait_us(5.0);
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        realtime sent = tsh_case_tests::nth_frame(0, TB_DIR_TX, qp, OP_WRITE_ONLY, 1);
        tb_env::check(sent >= 0, $sformatf("QP %0d: its first write never left engine A", qp));
        if (sent > t_old_send) begin
          t_old_send = sent;
        end
      end

      // Flush, reset and open again
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        int result;
        tsh_ref_tests::fw[0].qp_modify(qp, QPS_ERROR, null, result);
        tb_env::check(result == MOD_OK, $sformatf("QP %0d: RTS to ERROR gave %0d", qp, result));
      end
      tsh_case_tests::poll_except();
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        tsh_ref_tests::release_qp(0, qp);
        tsh_case_tests::poll_except();
      end
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        tsh_case_tests::connect_one(0, qp, QPS_RTS, 1, RTO_US, 3, 0, int'(psn[qp]), -1);
      end
      $display("reopen_timer: %0d QPs opened again %0.2f us after their last first-life send, whose expiries fall about %0d us after it",
               count, to_us($realtime - t_old_send), old_rto_us);

      // Second life: the first copy of the same PSN is lost again
      for (int qp = FIRST_QP; qp < FIRST_QP + count; qp++) begin
        tsh_ref_tests::faults.drop(0, qp, psn[qp], 2);
        tsh_ref_tests::post_one(0, qp, 1024, 1'b0, 0);
      end
      tsh_ref_tests::wait_us(2.0);
      foreach (psn[qp]) begin
        tb_frame sent = first_send(qp, psn[qp], t_old_send + 1.0);
        t_send[qp] = sent == null ? -1 : sent.t_start;
        tb_env::check(sent != null, $sformatf("QP %0d: no write left engine A after it was opened again", qp));
      end

      // Waits for every resend, or for the old expiries plus a margin
      t_stop = t_old_send + real'(old_rto_us + 20) * US;
      forever begin
        int resent = 0;
        foreach (t_send[qp]) begin
          resent += t_send[qp] < 0 || first_send(qp, psn[qp], t_send[qp] + 1.0) != null;
        end
        if (resent == count || $realtime >= t_stop) begin
          break;
        end
        tsh_ref_tests::wait_us(2.0);
        tsh_case_tests::poll_except();
      end

      foreach (t_send[qp]) begin
        tb_frame resend;
        real gap_us;
        if (t_send[qp] < 0) begin
          continue;
        end
        resend = first_send(qp, psn[qp], t_send[qp] + 1.0);
        gap_us = resend == null ? -1.0 : to_us(resend.t_start - t_send[qp]);
        late += resend == null || gap_us > latest_us;
        $display("reopen_timer: QP %0d sent PSN %0d at %0.2f us, resend %s",
                 qp, psn[qp], to_us(t_send[qp]),
                 resend == null ? "not seen" : $sformatf("%0.2f us after the send", gap_us));
        tb_env::check(resend != null && gap_us >= earliest_us && gap_us <= latest_us,
                      $sformatf("QP %0d opened again: resend %s after the lost send, expected %0.2f us to %0.2f us (RTO %0d us)",
                                qp, resend == null ? "not seen" : $sformatf("%0.2f us", gap_us),
                                earliest_us, latest_us, RTO_US));
      end
      $display("reopen_timer: %0d of %0d QPs resent later than %0.2f us after the send", late, count,
               latest_us);
      tsh_case_tests::finish(real'(old_rto_us) * 2.0);
    endtask
  endclass
endpackage
