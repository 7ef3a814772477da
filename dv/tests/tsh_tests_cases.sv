// Directed top-level tests for corner cases of the design review and the protocol models
`timescale 1ps / 1ps
package tsh_tests_cases_pkg;
  import tb_pkg::*;
  import tsh_ref_pkg::*;
  import tsh_tests_ref_pkg::*;

  localparam bit [19:0] REG_DRR_QUANTUM = 20'h00040;

  // Every CQE as it lands in memory
  class tsh_case_log extends tb_observer;
    int engine_of[$];
    tb_cqe cqes[$];
    realtime times[$];

    virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
      engine_of.push_back(engine);
      cqes.push_back(cqe);
      times.push_back(write.aw_time);
    endfunction

    function int count(int engine, int qp, int opcode, int status);
      int found = 0;
      foreach (cqes[i]) begin
        if (engine_of[i] == engine && int'(cqes[i].qp) == qp &&
            (opcode < 0 || int'(cqes[i].opcode) == opcode) &&
            (status < 0 || int'(cqes[i].status) == status)) begin
          found++;
        end
      end
      return found;
    endfunction
  endclass

  // Drops ACKs of one QP on one path. With need_cover set, only an ACK whose ackPSN has
  // passed covers_psn is taken; with after_probe set, only an ACK that follows a probe not
  // yet matched by a dropped ACK. Probes are counted from the other direction.
  class tsh_case_ack_filter extends tb_frame_filter;
    int ack_direction = 1;
    int qp = -1;
    int path;
    int limit;
    bit need_cover;
    bit [23:0] covers_psn;
    bit after_probe;
    int probes;
    int dropped;
    realtime drop_time[$];
    bit [23:0] dropped_ack_psn[$];
    int probes_at_drop[$];

    virtual function bit drop(int direction, tb_frame item);
      if (!item.has_transport() || item.dest_qp() != qp || item.path() != path) begin
        return 0;
      end
      if (direction != ack_direction) begin
        if (item.opcode() == OP_PROBE) begin
          probes++;
        end
        return 0;
      end
      if (item.opcode() != OP_ACK || dropped >= limit) begin
        return 0;
      end

      // ackPSN is the first PSN not yet written, so it covers covers_psn once it is past it
      if (need_cover && 24'(item.ack_psn() - covers_psn - 24'd1) >= 24'h80_0000) begin
        return 0;
      end
      if (after_probe && probes <= dropped) begin
        return 0;
      end
      dropped++;
      drop_time.push_back($realtime);
      dropped_ack_psn.push_back(item.ack_psn());
      probes_at_drop.push_back(probes);
      return 1;
    endfunction
  endclass

  class tsh_case_tests;
    static tsh_case_log log;
    static tsh_case_ack_filter ack_filter;

    static task run(string name, inout bit known);
      if (known) begin
        return;
      end
      known = 1;
      case (name)
        "case_late_b_ack",
        "case_slverr_then_imm",
        "case_blocked_slots",
        "case_held_imm_cq",
        "case_flush_unstarted",
        "case_lost_tail",
        "case_empty_expiry_probe",
        "case_probe_retry": begin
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
        "case_late_b_ack": test_late_b_ack();
        "case_slverr_then_imm": test_slverr_then_imm();
        "case_blocked_slots": test_blocked_slots();
        "case_held_imm_cq": test_held_imm_cq();
        "case_flush_unstarted": test_flush_unstarted();
        "case_lost_tail": test_lost_tail();
        "case_empty_expiry_probe": test_empty_expiry_probe();
        "case_probe_retry": test_probe_retry();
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

    static task expect_counter(int engine, int index, int expected, string what);
      int value;
      counter(engine, index, value);
      tb_env::check(value == expected, $sformatf("engine %s counter %0d (%s) is %0d, expected %0d",
                                                 tb_env::engine_name(engine), index, what, value,
                                                 expected));
    endtask

    // One end of a QP from RESET to a state, with the reference tests' layout
    static task connect_one(int engine, int qp, int state, int num_paths = 1, int rto_us = 40,
                            int retry_limit = 3, int send_cq = 0, int psn = -1, int peer_psn = -1);
      tb_qp_cfg cfg = new();
      int result;
      cfg.mtu_code = MTU_4096;
      cfg.num_paths = num_paths;
      cfg.sq_log2 = 8;
      cfg.rto_us = rto_us;
      cfg.retry_limit = retry_limit;
      cfg.send_cq = send_cq;
      cfg.recv_cq = tsh_ref_tests::RECV_CQ;
      cfg.dest_qp = qp;
      cfg.sq_base = tsh_ref_tests::SQ_REGION + tsh_ref_tests::SQ_STRIDE * 48'(qp);
      for (int path = 0; path < 4; path++) begin
        cfg.sport[path] = tsh_ref_tests::SPORT_BASE + 16'(path);
        cfg.route[path] = path % 2;
      end
      cfg.sq_psn = psn < 0 ? tsh_ref_tests::default_psn(engine, qp) : 24'(psn);
      cfg.rq_psn = peer_psn < 0 ? tsh_ref_tests::default_psn(1 - engine, qp) : 24'(peer_psn);
      tsh_ref_tests::fw[engine].qp_modify(qp, state, cfg, result);
      tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: RESET to %0d gave %0d",
                                                tb_env::engine_name(engine), qp, state, result));
      tsh_ref_tests::cfgs[engine][qp] = cfg;
    endtask

    static task poll_cq(int engine, int cq);
      tb_cqe cqes[$];
      if (tb_hooks::cq_valid[engine][cq]) begin
        tsh_ref_tests::fw[engine].cq_poll(cq, cqes);
      end
    endtask

    // Reads every CQ of both engines but the one left unread, if any
    static task poll_except(int skip_engine = -1, int skip_cq = -1);
      for (int engine = 0; engine < 2; engine++) begin
        for (int cq = 0; cq < NUM_CQ; cq++) begin
          if (!(engine == skip_engine && cq == skip_cq)) begin
            poll_cq(engine, cq);
          end
        end
      end
    endtask

    // Waits for every predicted completion, then a quiet spell, reading every CQ
    static task finish(real timeout_us, real settle_us = 10.0);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      while (!model().all_complete() && tsh_ref_tests::sys.now_ns() < deadline) begin
        poll_except();
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
      poll_except();
      tb_env::check(model().all_complete(),
                    $sformatf("%0d send, %0d receive and %0d QP error completions still missing after %0.1f us",
                              model().send_cqes_missing(), model().recv_cqes_missing(),
                              model().error_cqes_missing(), timeout_us));
      tsh_ref_tests::wait_us(settle_us);
      poll_except();
    endtask

    // Data frames of a QP at an engine's MAC, optionally for one PSN
    static function int count_data(int engine, int dir, int qp, int psn = -1,
                                   realtime from_time = 0, realtime to_time = -1);
      int found = 0;
      for (int i = 0; i < tb_env::frames[engine][dir].size(); i++) begin
        tb_frame item = tb_env::frames[engine][dir][i];
        if (item.is_data() && item.dest_qp() == qp && (psn < 0 || item.psn() == 24'(psn)) &&
            item.t_start >= from_time && (to_time < 0 || item.t_start < to_time)) begin
          found++;
        end
      end
      return found;
    endfunction

    // Start time of the n-th (from 1) frame of an opcode for a QP, or -1
    static function realtime nth_frame(int engine, int dir, int qp, bit [7:0] opcode, int n,
                                       int path = -1);
      int seen = 0;
      for (int i = 0; i < tb_env::frames[engine][dir].size(); i++) begin
        tb_frame item = tb_env::frames[engine][dir][i];
        if (item.has_transport() && item.opcode() == opcode && item.dest_qp() == qp &&
            (path < 0 || item.path() == path)) begin
          seen++;
          if (seen == n) begin
            return item.t_start;
          end
        end
      end
      return -1;
    endfunction

    static function tb_frame nth_frame_item(int engine, int dir, int qp, bit [7:0] opcode, int n);
      int seen = 0;
      for (int i = 0; i < tb_env::frames[engine][dir].size(); i++) begin
        tb_frame item = tb_env::frames[engine][dir][i];
        if (item.has_transport() && item.opcode() == opcode && item.dest_qp() == qp) begin
          seen++;
          if (seen == n) begin
            return item;
          end
        end
      end
      return null;
    endfunction

    // Every transport frame of a QP that left either engine, in time order per engine
    static function void show_timeline(string test, int qp);
      for (int engine = 0; engine < 2; engine++) begin
        for (int i = 0; i < tb_env::frames[engine][TB_DIR_TX].size(); i++) begin
          tb_frame item = tb_env::frames[engine][TB_DIR_TX][i];
          if (item.has_transport() && item.dest_qp() == qp) begin
            $display("%s: %8.2f us engine %s sent op 0x%02h path %0d psn %0d epsn %0d", test,
                     item.t_start / 1.0e6, tb_env::engine_name(engine), item.opcode(), item.path(),
                     item.psn(), item.is_ack_or_nak() ? int'(item.ack_epsn()) : -1);
          end
        end
      end
    endfunction

    static task wait_sends(int engine, int qp, int count, real timeout_us, int skip_cq = -1);
      tsh_ref_qp q = model().find_qp(engine, qp);
      real deadline = tsh_ref_tests::sys.now_ns() + timeout_us * 1000.0;
      while (q.send_next < count && tsh_ref_tests::sys.now_ns() < deadline) begin
        poll_except(engine, skip_cq);
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
    endtask

    // ----------------------------------------------------------------------------------------
    // Tests

    // One 8-packet write on a QP that then goes idle, with 1 us placement writes at the
    // responder. The 8-packet ACK leaves before the writes are done, so only the ACK timer
    // can report them, and the sender must complete without its RTO.
    static task test_late_b_ack();
      localparam int QP = 45;
      tsh_ref_wr wr;
      realtime last_response = 0;
      realtime first_packet;
      real bound_us;
      real taken_us;
      tb_env::mem[1].latency_mean_ns = 1000;
      tb_env::mem[1].latency_jitter_pct = 0;
      tsh_ref_tests::setup_pair();
      tsh_ref_tests::connect(QP, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      tsh_ref_tests::post_one(0, QP, 8 * 4096, 1'b0, 0);
      finish(300.0);

      wr = tsh_ref_tests::wr_of(0, QP, 0);
      for (int i = 0; i < tb_env::mem[1].writes.size(); i++) begin
        tb_mem_write write = tb_env::mem[1].writes[i];
        if (write.overlaps(wr.remote_addr, wr.remote_addr + 48'(wr.length) - 1) &&
            write.b_time > last_response) begin
          last_response = write.b_time;
        end
      end
      first_packet = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, 0);

      // ACK timer after the last write response, then the way back; the CQE write itself
      // is allowed the way out as slack
      bound_us = tsh_ref_tests::ACK_TIMER_US + (tb_env::fabric.delay_ns[0][0] +
                 tb_env::fabric.delay_ns[1][0]) / 1000.0;
      taken_us = (wr.send_time - last_response) / 1.0e6;
      $display("late_b_ack: send completion %0.2f us after the last write response, %0.2f us after the first packet",
               taken_us, (wr.send_time - first_packet) / 1.0e6);
      tb_env::check(last_response > 0, "no placement write response seen for the WR");
      tb_env::check(wr.send_done && wr.send_status == ST_OK, "the write did not complete with success");
      tb_env::check(wr.send_done && taken_us <= bound_us,
                    $sformatf("send completion %0.2f us after the last write response, bound %0.2f us",
                              taken_us, bound_us));
      tb_env::check(wr.send_done && (wr.send_time - first_packet) / 1.0e6 < 40.0 - tsh_ref_tests::RTO_LEAD_US,
                    $sformatf("send completion %0.2f us after the first packet, past the RTO",
                              (wr.send_time - first_packet) / 1.0e6));
      tb_env::check(tsh_ref_tests::sb.tx_repeats[0] == 0,
                    $sformatf("%0d packets resent on a lossless link", tsh_ref_tests::sb.tx_repeats[0]));
      expect_counter(0, CNT_RTO_EXPIRY, 0, "RTO expiries");
      expect_counter(0, CNT_TX_RETX_PKTS, 0, "retransmitted packets");
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
    endtask

    // PSN n meets an error response at the responder and PSN n+1, which carries the
    // immediate, is written fine. QP 17 sends both as one 2-packet write-with-immediate,
    // QP 18 as a 1-packet write followed by a 1-packet write-with-immediate.
    static task test_slverr_then_imm();
      int qps[2] = '{17, 18};
      tsh_ref_tests::setup_pair();
      foreach (qps[i]) begin
        tsh_ref_tests::connect(qps[i], MTU_4096, 1'b0, 1, 1'b0, 40, 3);
        tsh_ref_tests::post_recv(1, qps[i], 4);
      end

      begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        bit [47:0] failing;
        wqes.push_back(tsh_ref_tests::make_wr(0, 2 * 4096, 1'b1, 32'h5E17_0001));
        failing = wqes[0].remote_addr[47:0];
        tb_env::mem[1].slverr_add_range(failing, failing + 48'h0FFF, 1'b1);
        tsh_ref_tests::post(0, 17, wqes, resp);
      end
      begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        bit [47:0] failing;
        wqes.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b0, 0));
        wqes.push_back(tsh_ref_tests::make_wr(0, 4096, 1'b1, 32'h5E18_0002));
        failing = wqes[0].remote_addr[47:0];
        tb_env::mem[1].slverr_add_range(failing, failing + 48'h0FFF, 1'b1);
        tsh_ref_tests::post(0, 18, wqes, resp);
      end
      finish(300.0);

      foreach (qps[i]) begin
        tb_env::check(log.count(1, qps[i], CQE_WRITE_IMM_RECV, ST_OK) == 0,
                      $sformatf("QP %0d: the responder reported the write-with-immediate received ok",
                                qps[i]));
        tb_env::check(log.count(0, qps[i], -1, ST_OK) == 0,
                      $sformatf("QP %0d: the sender wrote a successful send completion", qps[i]));
        tb_env::check(model().count_status(0, qps[i], ST_REMOTE_OP_ERR) == 1,
                      $sformatf("QP %0d: %0d send completions with a remote operation error, expected 1",
                                qps[i], model().count_status(0, qps[i], ST_REMOTE_OP_ERR)));
        tb_env::check(log.count(1, qps[i], CQE_QP_ERROR, -1) == 1,
                      $sformatf("QP %0d: %0d QP error CQEs at the responder, expected 1", qps[i],
                                log.count(1, qps[i], CQE_QP_ERROR, -1)));
      end
      tb_env::check(model().count_status(0, 18, ST_FLUSHED) == 1,
                    "QP 18: the write-with-immediate after the failed write was not flushed");
      foreach (qps[i]) begin
        tsh_ref_tests::release_qp(0, qps[i]);
        tsh_ref_tests::release_qp(1, qps[i]);
      end
    endtask

    // 60 QPs wait for receive slots with one write-with-immediate each, while another QP
    // must go on sending plain writes
    static task test_blocked_slots();
      localparam int BLOCKED = 60;
      localparam int FIRST = 500;
      localparam int FREE_QP = 600;
      localparam int FREE_WRS = 16;
      tsh_ref_qp free_qp;
      int started = 0;
      int finished = 0;
      tsh_ref_tests::setup_pair();
      for (int i = 0; i < BLOCKED; i++) begin
        tsh_ref_tests::connect(FIRST + i, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      end
      tsh_ref_tests::connect(FREE_QP, MTU_4096, 1'b0, 1, 1'b0, 40, 3);
      for (int i = 0; i < BLOCKED; i++) begin
        tsh_ref_tests::post_one(0, FIRST + i, 4096, 1'b1, 32'hB10C_0000 | 32'(i));
      end
      begin
        tb_wqe wqes[$];
        bit [1:0] resp;
        for (int w = 0; w < FREE_WRS; w++) begin
          wqes.push_back(tsh_ref_tests::make_wr(0, 16 * 1024, 1'b0, 0));
        end
        tsh_ref_tests::post(0, FREE_QP, wqes, resp);
      end
      wait_sends(0, FREE_QP, FREE_WRS, 400.0);

      free_qp = model().find_qp(0, FREE_QP);
      tb_env::check(free_qp.send_next == FREE_WRS,
                    $sformatf("QP %0d completed %0d of %0d writes beside %0d blocked QPs", FREE_QP,
                              free_qp.send_next, FREE_WRS, BLOCKED));
      for (int i = 0; i < BLOCKED; i++) begin
        started += count_data(0, TB_DIR_TX, FIRST + i);
        finished += model().find_qp(0, FIRST + i).send_next;
      end
      tb_env::check(started == 0 && finished == 0,
                    $sformatf("with no receive slot, %0d data packets sent and %0d WRs completed on the blocked QPs",
                              started, finished));

      for (int i = 0; i < BLOCKED; i++) begin
        tsh_ref_tests::post_recv(1, FIRST + i, 1);
      end
      finish(600.0);
      for (int i = 0; i < BLOCKED; i++) begin
        if (model().count_status(0, FIRST + i, ST_OK) != 1) begin
          tb_env::error($sformatf("QP %0d did not complete its write-with-immediate after the post",
                                  FIRST + i));
        end
      end
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
    endtask

    // A 4-entry receive CQ at the responder. The QP's error entry takes one at the move out
    // of RESET, so at most three slots can be posted and a fourth post is refused. The
    // sender posts five 1-packet write-with-immediates from PSN 0, PSN 0 is lost once, and
    // firmware posts more slots only as it reads entries.
    static task test_held_imm_cq();
      localparam int QP = 21;
      localparam int MESSAGES = 5;
      localparam int CQ_ENTRIES = 4;
      bit [1:0] resp;
      int posted = 0;
      int read_entries = 0;
      realtime post_time[$];
      real deadline;
      tb_wqe wqes[$];

      tsh_ref_tests::setup_pair(10, 2);
      tsh_ref_tests::connect(QP, MTU_4096, 1'b0, 1, 1'b0, 40, 3, 0, 0);

      // Posts of one slot each until the CQ is out of entries
      for (int i = 0; i < CQ_ENTRIES; i++) begin
        tsh_ref_tests::fw[1].post_recv(QP, 1, resp);
        if (resp == RESP_OKAY) begin
          posted++;
          post_time.push_back($realtime);
        end
      end
      tb_env::check(posted == CQ_ENTRIES - 1,
                    $sformatf("%0d one-slot posts taken on a %0d-entry receive CQ, expected %0d",
                              posted, CQ_ENTRIES, CQ_ENTRIES - 1));

      tsh_ref_tests::faults.drop(0, QP, 24'd0, 1);
      for (int i = 0; i < MESSAGES; i++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, 2048, 1'b1, 32'h4E1D_0000 | 32'(i)));
      end
      tsh_ref_tests::post(0, QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, "five WRs on a large send CQ were refused");

      // Firmware reads the receive CQ and posts as many slots as the space read allows
      deadline = tsh_ref_tests::sys.now_ns() + 600_000.0;
      while (!model().all_complete() && tsh_ref_tests::sys.now_ns() < deadline) begin
        tb_cqe cqes[$];
        int room;
        poll_except(1, tsh_ref_tests::RECV_CQ);
        tsh_ref_tests::fw[1].cq_poll(tsh_ref_tests::RECV_CQ, cqes);
        read_entries += cqes.size();
        room = CQ_ENTRIES - 1 - (posted - read_entries);
        if (room > MESSAGES - posted) begin
          room = MESSAGES - posted;
        end
        if (room > 0) begin
          tsh_ref_tests::fw[1].post_recv(QP, room, resp);
          tb_env::check(resp == RESP_OKAY, $sformatf("post of %0d slots with room on the CQ refused", room));
          if (resp == RESP_OKAY) begin
            repeat (room) begin
              post_time.push_back($realtime);
            end
            posted += room;
          end
        end
        tsh_ref_tests::sys.wait_cycles(tsh_ref_tests::POLL_CYCLES);
      end
      finish(50.0);

      tb_env::check(tsh_ref_tests::faults.copies_sent(0, QP, 24'd0) >= 2, "PSN 0 was never resent");
      tb_env::check(model().count_status(0, QP, ST_OK) == MESSAGES,
                    $sformatf("%0d of %0d write-with-immediates completed ok at the sender",
                              model().count_status(0, QP, ST_OK), MESSAGES));
      tb_env::check(log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK) == MESSAGES,
                    $sformatf("%0d of %0d receive completions ok", log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK),
                              MESSAGES));

      // Write-with-immediate k starts only after slot k is posted
      for (int k = 0; k < MESSAGES; k++) begin
        realtime sent = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, 0, k);
        tb_env::check(k < post_time.size() && sent > post_time[k],
                      $sformatf("write-with-immediate %0d left at %0t, before its receive slot was posted", k, sent));
      end
    endtask

    // A 64-entry send CQ holds 54 unread CQEs of QP 30. QP 31 posts ten WRs, which
    // reserve the rest, and a further doorbell is refused. Firmware moves QP 31 to ERROR
    // while some of its WRs are on the wire and others have not started. QP 32 runs on
    // send CQ 2 beside it.
    static task test_flush_unstarted();
      localparam int FILL_QP = 30;
      localparam int ERR_QP = 31;
      localparam int SIDE_QP = 32;
      localparam int SIDE_CQ = 2;
      localparam int CQ_ENTRIES = 64;
      localparam int FILL_WRS = 54;
      localparam int ERR_WRS = CQ_ENTRIES - FILL_WRS;
      localparam int ERR_PACKETS = 16;
      bit [1:0] resp;
      int result;
      int started_wrs = 0;
      realtime error_start;
      realtime error_done;
      realtime late_packets[$];
      realtime first_failed_cqe = -1;
      real deadline;
      tsh_ref_qp err;
      tb_wqe wqes[$];

      tsh_ref_tests::setup_pair(6, 10);
      tsh_ref_tests::fw[0].cq_setup(SIDE_CQ, tsh_ref_tests::CQ_REGION + 48'h80_0000, 10,
                                    tsh_ref_tests::MSI_REGION + 48'(64 * SIDE_CQ), 1'b0);
      for (int engine = 0; engine < 2; engine++) begin
        connect_one(engine, FILL_QP, QPS_RTS);
        connect_one(engine, ERR_QP, QPS_RTS);
        connect_one(engine, SIDE_QP, QPS_RTS, 1, 40, 3, engine == 0 ? SIDE_CQ : 0);
      end
      tsh_ref_tests::post_recv(1, SIDE_QP, 8);

      // 54 completions land on send CQ 0 and stay unread
      for (int w = 0; w < FILL_WRS; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, 1024, 1'b0, 0));
      end
      tsh_ref_tests::post(0, FILL_QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, "54 WRs on an empty 64-entry send CQ were refused");
      wait_sends(0, FILL_QP, FILL_WRS, 200.0, 0);
      tb_env::check(model().find_qp(0, FILL_QP).send_next == FILL_WRS,
                    $sformatf("%0d of %0d filler completions written", model().find_qp(0, FILL_QP).send_next,
                              FILL_WRS));

      wqes.delete();
      for (int w = 0; w < 8; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, 32 * 1024, 1'b1, 32'h5D00_0000 | 32'(w)));
      end
      tsh_ref_tests::post(0, SIDE_QP, wqes, resp);

      wqes.delete();
      for (int w = 0; w < ERR_WRS; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, ERR_PACKETS * 4096, 1'b0, 0));
      end
      tsh_ref_tests::post(0, ERR_QP, wqes, resp);
      tb_env::check(resp == RESP_OKAY, "ten WRs that exactly fill the send CQ were refused");
      tsh_ref_tests::fw[0].write_wqe(ERR_QP, tsh_ref_tests::make_wr(0, 4096, 1'b0, 0));
      tsh_ref_tests::fw[0].doorbell(ERR_QP, resp);
      tb_env::check(resp == RESP_SLVERR, "a doorbell past the send CQ's last free entry was taken");

      // Move to ERROR once the fourth WR is on the wire
      err = model().find_qp(0, ERR_QP);
      deadline = tsh_ref_tests::sys.now_ns() + 100_000.0;
      while (count_data(0, TB_DIR_TX, ERR_QP, int'(24'(err.sends[3].first_psn))) == 0 &&
             tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(20);
      end
      error_start = $realtime;
      tsh_ref_tests::fw[0].qp_modify(ERR_QP, QPS_ERROR, null, result);
      error_done = $realtime;
      tb_env::check(result == MOD_OK, $sformatf("RTS to ERROR gave %0d", result));
      for (int w = 0; w < ERR_WRS; w++) begin
        for (int p = 0; p < ERR_PACKETS; p++) begin
          if (count_data(0, TB_DIR_TX, ERR_QP, int'(24'(err.sends[w].first_psn + 24'(p))), 0,
                         error_start) > 0) begin
            started_wrs++;
            break;
          end
        end
      end
      tb_env::check(started_wrs > 0 && started_wrs < ERR_WRS,
                    $sformatf("%0d of %0d WRs had started when the QP was moved to ERROR, expected some but not all",
                              started_wrs, ERR_WRS));

      // Every WR completes while the filler entries stay unread
      wait_sends(0, ERR_QP, ERR_WRS, 200.0, 0);
      tb_env::check(err.send_next == ERR_WRS,
                    $sformatf("%0d of %0d WRs of the failed QP completed", err.send_next, ERR_WRS));
      tb_env::check(tsh_ref_tests::sb.cq_written[0][0] == CQ_ENTRIES,
                    $sformatf("%0d CQEs on send CQ 0, expected exactly %0d", tsh_ref_tests::sb.cq_written[0][0],
                              CQ_ENTRIES));
      for (int i = 0; i < tb_env::frames[0][TB_DIR_TX].size(); i++) begin
        tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
        if (item.is_data() && item.dest_qp() == ERR_QP && item.t_start >= error_done) begin
          $display("flush_unstarted: PSN %0d left %0.3f us after the move to ERROR returned (%0.3f us after it was written)",
                   item.psn(), (item.t_start - error_done) / 1.0e6, (item.t_start - error_start) / 1.0e6);
          late_packets.push_back(item.t_start);
        end
      end
      tb_env::check(count_data(0, TB_DIR_TX, ERR_QP, -1, error_done) == 0,
                    $sformatf("%0d data packets of the failed QP started after the move to ERROR",
                              count_data(0, TB_DIR_TX, ERR_QP, -1, error_done)));
      foreach (err.sends[w]) begin
        if (err.sends[w].send_done && err.sends[w].send_status != ST_OK && first_failed_cqe < 0) begin
          first_failed_cqe = err.sends[w].send_time;
        end
      end
      foreach (late_packets[i]) begin
        tb_env::check(late_packets[i] < first_failed_cqe,
                      $sformatf("a packet of the failed QP left %0.3f us after its first error CQE was written",
                                (late_packets[i] - first_failed_cqe) / 1.0e6));
      end
      finish(300.0);

      tb_env::check(model().count_status(0, FILL_QP, ST_OK) == FILL_WRS &&
                    model().count_status(0, SIDE_QP, ST_OK) == 8,
                    "the other QPs did not complete every WR with success");
      tb_env::check(log.count(0, ERR_QP, CQE_QP_ERROR, -1) == 1, "no single QP error CQE for the failed QP");
      $display("flush_unstarted: %0d WRs started, %0d ok, %0d firmware error, %0d flushed", started_wrs,
               model().count_status(0, ERR_QP, ST_OK), model().count_status(0, ERR_QP, ST_FIRMWARE),
               model().count_status(0, ERR_QP, ST_FLUSHED));
      tsh_ref_tests::release_qp(0, ERR_QP);
    endtask

    // The last 64 packets of a QP are lost together. The fabric loses exactly those first
    // copies, which stands for a burst drop without depending on where a random burst
    // starts. A second QP keeps the scheduler turning while they are resent.
    static task test_lost_tail();
      localparam int QP = 33;
      localparam int OTHER_QP = 34;
      localparam int PACKETS = 128;
      localparam int LOST = 64;
      localparam real RTO_US = 40.0;
      bit [31:0] quantum;
      bit [23:0] first_psn;
      realtime first_resend = -1;
      realtime last_resend = -1;
      int missing = 0;
      real deadline;
      tb_wqe wqes[$];
      bit [1:0] resp;

      tsh_ref_tests::setup_pair();
      for (int engine = 0; engine < 2; engine++) begin
        tsh_ref_tests::fw[engine].write_ok(REG_DRR_QUANTUM, 32'd16384);
      end
      tsh_ref_tests::fw[0].read_ok(REG_DRR_QUANTUM, quantum);
      tb_env::check(quantum == 32'd16384, $sformatf("DRR_QUANTUM reads %0d after writing 16,384", quantum));
      tsh_ref_tests::connect(QP, MTU_4096, 1'b0, 1, 1'b0, int'(RTO_US), 3);
      tsh_ref_tests::connect(OTHER_QP, MTU_4096, 1'b0, 1, 1'b0, int'(RTO_US), 3);
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;
      for (int p = PACKETS - LOST; p < PACKETS; p++) begin
        tsh_ref_tests::faults.drop(0, QP, 24'(first_psn + 24'(p)), 1);
      end
      for (int w = 0; w < 8; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, PACKETS / 8 * 4096, 1'b0, 0));
      end
      tsh_ref_tests::post(0, QP, wqes, resp);

      // The other QP starts once the tail is gone and is still sending at the expiry
      deadline = tsh_ref_tests::sys.now_ns() + 100_000.0;
      while (tsh_ref_tests::faults.dropped < LOST && tsh_ref_tests::sys.now_ns() < deadline) begin
        tsh_ref_tests::sys.wait_cycles(100);
      end
      tb_env::check(tsh_ref_tests::faults.dropped == LOST,
                    $sformatf("%0d of %0d tail packets lost", tsh_ref_tests::faults.dropped, LOST));
      wqes.delete();
      for (int w = 0; w < 4; w++) begin
        wqes.push_back(tsh_ref_tests::make_wr(0, 256 * 1024, 1'b0, 0));
      end
      tsh_ref_tests::post(0, OTHER_QP, wqes, resp);
      finish(800.0);

      // First resend of every lost PSN, against the first resend of all, which is the first
      // expiry because nothing above the lost PSNs arrives to be acknowledged selectively
      for (int p = PACKETS - LOST; p < PACKETS; p++) begin
        tb_frame copies[$];
        for (int i = 0; i < tb_env::frames[0][TB_DIR_TX].size(); i++) begin
          tb_frame item = tb_env::frames[0][TB_DIR_TX][i];
          if (item.is_data() && item.dest_qp() == QP && item.psn() == 24'(first_psn + 24'(p))) begin
            copies.push_back(item);
          end
        end
        if (copies.size() < 2) begin
          missing++;
          continue;
        end
        if (first_resend < 0 || copies[1].t_start < first_resend) begin
          first_resend = copies[1].t_start;
        end
        if (copies[1].t_start > last_resend) begin
          last_resend = copies[1].t_start;
        end
      end
      for (int p = PACKETS - LOST; p < PACKETS; p++) begin
        int copies = count_data(0, TB_DIR_TX, QP, int'(24'(first_psn + 24'(p))));
        realtime resent = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, first_resend,
                                                      int'(24'(first_psn + 24'(p))));
        if (p % 8 == 0 || p == PACKETS - 1) begin
          $display("lost_tail: PSN offset %0d first resent %0.2f us after the first expiry, %0d copies",
                   p, (resent - first_resend) / 1.0e6, copies);
        end
      end
      $display("lost_tail: first resend at %0.2f us, last at %0.2f us, spread %0.2f us",
               first_resend / 1.0e6, last_resend / 1.0e6, (last_resend - first_resend) / 1.0e6);
      tb_env::check(missing == 0, $sformatf("%0d of %0d lost PSNs never resent", missing, LOST));
      tb_env::check(missing == 0 && (last_resend - first_resend) / 1.0e6 <= RTO_US,
                    $sformatf("the last lost PSN was resent %0.2f us after the first expiry, bound %0.0f us",
                              (last_resend - first_resend) / 1.0e6, RTO_US));
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
    endtask

    // Path B is dead from the start. Placement writes take 5 us, so the first ACK of a
    // 2-packet write-with-immediate has ePSN past the message and ackPSN behind it. The
    // ACK whose ackPSN covers the message is lost, so the first expiry finds nothing to
    // resend and must probe on path A.
    static task test_empty_expiry_probe();
      localparam int QP = 17;
      bit [23:0] first_psn;
      tb_frame first_ack;
      tb_frame probe;
      tsh_ref_qp sender;
      tb_env::mem[1].latency_mean_ns = 5000;
      tb_env::mem[1].latency_jitter_pct = 0;
      tb_env::fabric.dead_path[1] = 1'b1;
      tsh_ref_tests::setup_pair();
      tsh_ref_tests::connect(QP, MTU_4096, 1'b0, 2, 1'b0, 40, 3);
      tsh_ref_tests::post_recv(1, QP, 4);
      first_psn = tsh_ref_tests::cfgs[0][QP].sq_psn;

      ack_filter = new();
      ack_filter.qp = QP;
      ack_filter.path = 0;
      ack_filter.limit = 1;
      ack_filter.need_cover = 1;
      ack_filter.covers_psn = 24'(first_psn + 24'd1);
      tb_env::fabric.filters.push_back(ack_filter);

      tsh_ref_tests::post_one(0, QP, 2 * 4096, 1'b1, 32'hE0E0_0001);
      finish(300.0);

      // The scenario: the first ACK after the data reports both packets received, not written
      for (int i = 0; i < tb_env::frames[1][TB_DIR_TX].size(); i++) begin
        tb_frame item = tb_env::frames[1][TB_DIR_TX][i];
        if (first_ack == null && item.opcode() == OP_ACK && item.dest_qp() == QP &&
            item.t_start > tsh_ref_tests::first_on_path(1, TB_DIR_RX, QP, -1, 0)) begin
          first_ack = item;
        end
      end
      tb_env::check(first_ack != null && first_ack.ack_epsn() == 24'(first_psn + 24'd2) &&
                    first_ack.ack_psn() != first_ack.ack_epsn(),
                    first_ack == null ? "the responder sent no ACK after the data" :
                    $sformatf("first ACK after the data has ackPSN %0d ePSN %0d, expected ePSN %0d ahead of ackPSN",
                              first_ack.ack_psn(), first_ack.ack_epsn(), 24'(first_psn + 24'd2)));
      tb_env::check(ack_filter.dropped == 1, $sformatf("%0d covering ACKs lost, expected 1", ack_filter.dropped));

      show_timeline("empty_expiry_probe", QP);
      probe = nth_frame_item(0, TB_DIR_TX, QP, OP_PROBE, 1);
      tb_env::check(probe != null && probe.path() == 0 && probe.psn() == 24'(first_psn + 24'd2),
                    probe == null ? "the sender never sent a probe" :
                    $sformatf("first probe %s, expected path 0 and PSN %0d", probe.describe(),
                              24'(first_psn + 24'd2)));
      tb_env::check(tsh_ref_tests::sb.tx_repeats[0] == 0,
                    $sformatf("%0d data packets resent although the responder had both",
                              tsh_ref_tests::sb.tx_repeats[0]));
      tb_env::check(model().count_status(0, QP, ST_OK) == 1 &&
                    log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK) == 1,
                    "one ok send CQE and one ok receive CQE were not both written");
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");

      // Still in RTS on path A: a further write completes there
      if (model().count_status(0, QP, ST_OK) != 1) begin
        return;
      end
      tsh_ref_tests::mem[1].latency_mean_ns = 100;
      tsh_ref_tests::post_one(0, QP, 4096, 1'b0, 0);
      finish(100.0);
      sender = model().find_qp(0, QP);
      tb_env::check(sender.send_next == 2 && model().count_status(0, QP, ST_OK) == 2,
                    "the write after the probe did not complete ok");
      tb_env::check(count_data(0, TB_DIR_TX, QP) == 3 &&
                    tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, 1, 0) < 0,
                    "the QP sent data on path B or resent data");
    endtask

    // The sender starts with credit limit 0 and never sees the credit ACK of the slot
    // posted before it left RESET. Path B is dead, and the answers to the first three
    // probes on A are lost. The fourth probe's answer brings the credit.
    static task test_probe_retry();
      localparam int QP = 17;
      tb_frame credit_ack;
      realtime sender_ready;
      realtime first_data;
      realtime fourth_probe;
      tb_env::fabric.dead_path[1] = 1'b1;
      tsh_ref_tests::setup_pair();
      connect_one(1, QP, QPS_RTS, 2);
      tsh_ref_tests::post_recv(1, QP, 1);
      tsh_ref_tests::wait_us(5.0);
      credit_ack = nth_frame_item(0, TB_DIR_RX, QP, OP_ACK, 1);
      tb_env::check(credit_ack != null, "the credit ACK did not reach the sender before its QP left RESET");
      connect_one(0, QP, QPS_RTS, 2);
      sender_ready = $realtime;

      ack_filter = new();
      ack_filter.qp = QP;
      ack_filter.path = 0;
      ack_filter.limit = 3;
      ack_filter.after_probe = 1;
      tb_env::fabric.filters.push_back(ack_filter);

      tsh_ref_tests::post_one(0, QP, 4096, 1'b1, 32'hC4ED_0001);
      finish(400.0);

      show_timeline("probe_retry", QP);
      fourth_probe = nth_frame(0, TB_DIR_TX, QP, OP_PROBE, 4);
      first_data = tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, -1, sender_ready);
      $display("probe_retry: probes at %0.1f, %0.1f, %0.1f, %0.1f us, data at %0.1f us",
               nth_frame(0, TB_DIR_TX, QP, OP_PROBE, 1) / 1.0e6,
               nth_frame(0, TB_DIR_TX, QP, OP_PROBE, 2) / 1.0e6,
               nth_frame(0, TB_DIR_TX, QP, OP_PROBE, 3) / 1.0e6, fourth_probe / 1.0e6,
               first_data / 1.0e6);
      tb_env::check(ack_filter.dropped == 3, $sformatf("%0d probe answers lost, expected 3", ack_filter.dropped));
      tb_env::check(fourth_probe >= 0 && nth_frame(0, TB_DIR_TX, QP, OP_PROBE, 4, 0) == fourth_probe,
                    "the fourth probe was not sent on path A");
      tb_env::check(first_data > fourth_probe && fourth_probe >= 0,
                    $sformatf("the write-with-immediate left at %0t, the fourth probe at %0t", first_data,
                              fourth_probe));
      tb_env::check(tsh_ref_tests::first_on_path(0, TB_DIR_TX, QP, 1, 0) < 0, "data was sent on path B");
      tb_env::check(model().count_status(0, QP, ST_OK) == 1 &&
                    log.count(1, QP, CQE_WRITE_IMM_RECV, ST_OK) == 1,
                    "the write-with-immediate did not complete ok on both sides");
      expect_counter(0, CNT_MIGRATION, 0, "path migrations");
      expect_counter(0, CNT_QP_ERROR, 0, "QPs moved to ERROR");
    endtask
  endclass
endpackage
