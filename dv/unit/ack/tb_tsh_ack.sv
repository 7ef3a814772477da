// Acknowledgment unit test: ACK every 8 packets, timer ACKs on the ACK path,
// immediate NAKs and ACKs, ECN echo, credit ACKs, bitmap reads, the ackPSN
// advance after the last packet, frames of a paused priority, a unit kept
// busy by other QPs' reports, and the picker of credit and ackPSN bits.
module tb_tsh_ack;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int TICK_CYCLES = 6;
  localparam int ACK_TIMER_TICKS = 40;
  localparam int PROMPT_CYCLES = 40;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;
  int unsigned rng;

  port_cfg_t               cfg;
  logic                    tick;
  logic [TIME_W-1:0]       now;
  logic                    report_valid;
  logic                    report_ready;
  ack_report_t             report;
  logic                    nak_valid;
  logic                    nak_ready;
  ack_report_t             nak;
  logic                    ackpsn_valid;
  logic                    ackpsn_ready;
  ackpsn_update_t          ackpsn;
  logic                    credit_valid;
  logic                    credit_ready;
  logic [QP_W-1:0]         credit_qp;
  logic                    ctx_req_valid;
  logic                    ctx_req_ready;
  ctx_req_t                ctx_req;
  logic                    ctx_rsp_valid;
  ctx_t                    ctx_rsp_data;
  logic                    ctx_wr_valid;
  logic                    ctx_wr_ready;
  ctx_wr_t                 ctx_wr;
  logic                    bm_rd_valid;
  logic                    bm_rd_ready;
  logic [BITMAP_IDX_W-1:0] bm_rd_idx;
  logic [BITMAP_W-1:0]     bm_rd_data;
  logic                    frame_valid;
  logic                    frame_ready;
  ack_frame_t              frame;
  logic [NUM_PRIO-1:0]     xoff;
  logic                    free_valid;
  logic [2:0]              free_prio;
  cnt_vec_t                cnt;
  int                      ctx_errors;

  tsh_ack u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(xoff),
    .i_report_valid(report_valid),
    .o_report_ready(report_ready),
    .i_report(report),
    .i_nak_valid(nak_valid),
    .o_nak_ready(nak_ready),
    .i_nak(nak),
    .i_ackpsn_valid(ackpsn_valid),
    .o_ackpsn_ready(ackpsn_ready),
    .i_ackpsn(ackpsn),
    .i_credit_valid(credit_valid),
    .o_credit_ready(credit_ready),
    .i_credit_qp(credit_qp),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_bm_rd_valid(bm_rd_valid),
    .i_bm_rd_ready(bm_rd_ready),
    .o_bm_rd_idx(bm_rd_idx),
    .i_bm_rd_data(bm_rd_data),
    .o_frame_valid(frame_valid),
    .i_frame_ready(frame_ready),
    .o_frame(frame),
    .i_frame_free_valid(free_valid),
    .i_frame_free_prio(free_prio),
    .o_cnt(cnt)
  );

  tb_ctx_model #(
    .ALLOWED_MASK(CTX_MASK_ACK),
    .SEED(11)
  ) u_ctx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_req_valid(ctx_req_valid),
    .o_req_ready(ctx_req_ready),
    .i_req(ctx_req),
    .o_rsp_valid(ctx_rsp_valid),
    .o_rsp_data(ctx_rsp_data),
    .i_wr_valid(ctx_wr_valid),
    .o_wr_ready(ctx_wr_ready),
    .i_wr(ctx_wr),
    .o_errors(ctx_errors)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int unsigned urand();
    rng = rng * 1664525 + 1013904223;
    return rng >> 8;
  endfunction

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      $error("%s", msg);
      errors++;
    end
  endtask

  // Fake time base, one tick every TICK_CYCLES
  int div;
  int skip_ticks;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      div <= 0;
      now <= 32'hFFFF_FFC0;
      tick <= 1'b0;
    end else begin
      tick <= (div == TICK_CYCLES - 1);
      div <= (div == TICK_CYCLES - 1) ? 0 : div + 1;
      if (skip_ticks != 0) begin
        now <= now + 32'(skip_ticks);
        skip_ticks = 0;
      end else if (div == TICK_CYCLES - 1) begin
        now <= now + 1;
      end
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Bitmap port: data the cycle after the handshake
  function automatic logic [BITMAP_W-1:0] bitmap_of(input logic [BITMAP_IDX_W-1:0] idx);
    return {8{32'hB175_0000 | 32'(idx) | (32'(idx) << 20)}};
  endfunction

  int bm_reads;
  always @(posedge clk) begin
    if (!rst_n) begin
      bm_rd_ready <= 1'b0;
    end else begin
      bm_rd_ready <= (urand() % 3) != 0;
      if (bm_rd_valid && bm_rd_ready) begin
        bm_rd_data <= bitmap_of(bm_rd_idx);
        bm_reads++;
      end else begin
        bm_rd_data <= 'x;
      end
    end
  end

  // Builder model: 2-entry queues per priority that send only while their
  // priority is not paused. A frame is captured as it leaves its queue.
  ack_frame_t frames [$];
  int         frame_cycle [$];
  ack_frame_t queued [NUM_PRIO][$];
  int         ack_pulses;
  int         nak_pulses;
  int         rnr_pulses;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_ready <= 1'b0;
      free_valid  <= 1'b0;
      for (int p = 0; p < NUM_PRIO; p++) begin
        queued[p].delete();
      end
    end else begin
      frame_ready <= (urand() % 4) != 0;
      free_valid  <= 1'b0;
      if (frame_valid && frame_ready) begin
        check(queued[frame.prio].size() < ACK_QUEUE_DEPTH,
              $sformatf("frame of QP %0d finds the queue of priority %0d full", frame.qp, frame.prio));
        queued[frame.prio].push_back(frame);
      end
      if ((urand() % 3) != 0) begin
        for (int p = NUM_PRIO - 1; p >= 0; p--) begin
          if (queued[p].size() > 0 && !xoff[p]) begin
            frames.push_back(queued[p].pop_front());
            frame_cycle.push_back(cycle);
            free_valid <= 1'b1;
            free_prio  <= 3'(p);
            break;
          end
        end
      end
      ack_pulses += int'(cnt[CNT_ACK_SENT]);
      nak_pulses += int'(cnt[CNT_NAK_SENT]);
      rnr_pulses += int'(cnt[CNT_RNR_NAK_SENT]);
    end
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      check(!(frame_valid || ctx_req_valid || ctx_wr_valid || bm_rd_valid || report_ready || nak_ready
              || ackpsn_ready || credit_ready), "an output is active in reset");
    end
  end

  // QP set-up: paths get distinct routes and ports
  task automatic set_qp(input logic [QP_W-1:0] qp, input qp_state_e state, input logic [PSN_W-1:0] epsn,
                        input logic [PSN_W-1:0] ack_psn, input logic [PATH_W-1:0] ack_path);
    ctx_t c;
    c = '0;
    c.db.state = state;
    c.db.rq_posted = 12'd40 + 12'(qp);
    c.cfg.dest_qp = 16'h0100 + 16'(qp);
    c.cfg.ipv6 = qp[0];
    c.cfg.prio = qp[2:0];
    for (int p = 0; p < NUM_PATH; p++) begin
      c.cfg.paths[p].route = 4'(p + 4);
      c.cfg.paths[p].sport = 16'hC100 + 16'(p) + (16'(qp) << 4);
    end
    c.resp.epsn = epsn;
    c.resp.ack_path = ack_path;
    c.cmpl.ack_psn = ack_psn;
    c.ack.ack_psn_sent = ack_psn;
    u_ctx.mem[qp] = c;
  endtask

  task automatic set_progress(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] epsn,
                              input logic [PSN_W-1:0] ack_psn);
    ctx_t c;
    c = u_ctx.mem[qp];
    c.resp.epsn = epsn;
    c.cmpl.ack_psn = ack_psn;
    u_ctx.mem[qp] = c;
  endtask

  task automatic send_report(input logic [QP_W-1:0] qp, input report_kind_e kind, input logic [PATH_W-1:0] path,
                             input logic ecn);
    @(negedge clk);
    report = '0;
    report.qp = qp;
    report.kind = kind;
    report.psn = u_ctx.mem[qp].resp.epsn;
    report.epsn = u_ctx.mem[qp].resp.epsn;
    report.path_idx = path;
    report.ecn = ecn;
    report_valid = 1'b1;
    #1;
    while (!report_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    report_valid = 1'b0;
  endtask

  task automatic send_nak(input logic [QP_W-1:0] qp);
    @(negedge clk);
    nak = '0;
    nak.qp = qp;
    nak.kind = RPT_NAK_REMOTE_OP;
    nak_valid = 1'b1;
    #1;
    while (!nak_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    nak_valid = 1'b0;
  endtask

  task automatic send_ackpsn(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] psn);
    @(negedge clk);
    ackpsn.qp = qp;
    ackpsn.ack_psn = psn;
    ackpsn_valid = 1'b1;
    #1;
    while (!ackpsn_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    ackpsn_valid = 1'b0;
  endtask

  task automatic send_credit(input logic [QP_W-1:0] qp);
    @(negedge clk);
    credit_qp = qp;
    credit_valid = 1'b1;
    #1;
    while (!credit_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    credit_valid = 1'b0;
  endtask

  // Wait for the next frame, then compare it with the context as the TB set it
  task automatic expect_frame(input string what, input logic [QP_W-1:0] qp, input opcode_e opcode,
                              input syndrome_e syndrome, input logic [PSN_W-1:0] ack_psn,
                              input logic [PSN_W-1:0] epsn, input logic [PATH_W-1:0] path, input logic ecn,
                              input logic with_bitmap, input logic [BITMAP_IDX_W-1:0] bm_idx,
                              input int within_cycles, output int at_cycle);
    int waited;
    ack_frame_t f;
    ctx_t c;
    waited = 0;
    while (frames.size() == 0 && waited < within_cycles) begin
      @(posedge clk);
      waited++;
    end
    at_cycle = -1;
    if (frames.size() == 0) begin
      check(1'b0, $sformatf("%s: no frame within %0d cycles", what, within_cycles));
      return;
    end
    f = frames.pop_front();
    at_cycle = frame_cycle.pop_front();
    c = u_ctx.mem[qp];
    check(f.qp == qp && f.opcode == opcode && f.syndrome == syndrome,
          $sformatf("%s: frame qp %0d opcode %h syndrome %h", what, f.qp, f.opcode, f.syndrome));
    check(f.ack_psn == ack_psn && f.epsn == epsn,
          $sformatf("%s: ackPSN %0d ePSN %0d, expected %0d %0d", what, f.ack_psn, f.epsn, ack_psn, epsn));
    check(f.path_idx == path && f.route == 4'(path + 4) && f.sport == 16'hC100 + 16'(path) + (16'(qp) << 4),
          $sformatf("%s: path %0d route %0d sport %h, expected path %0d", what, f.path_idx, f.route, f.sport, path));
    check(f.credit_limit == 16'(12'd40 + 12'(qp)) && f.dest_qp == 16'h0100 + 16'(qp) && f.ipv6 == qp[0]
          && f.prio == qp[2:0], $sformatf("%s: credit, destination or class fields", what));
    check(f.ecn_echo == ecn, $sformatf("%s: ECN echo %0d, expected %0d", what, f.ecn_echo, ecn));
    check(f.bitmap == (with_bitmap ? bitmap_of(bm_idx) : '0), $sformatf("%s: bitmap %h", what, f.bitmap));
    check(c.ack.ack_psn_sent == ack_psn, $sformatf("%s: ack_psn_sent %0d", what, c.ack.ack_psn_sent));
  endtask

  task automatic expect_no_frame(input string what, input int cycles);
    repeat (cycles) @(posedge clk);
    check(frames.size() == 0, $sformatf("%s: %0d unexpected frames", what, frames.size()));
    while (frames.size() > 0) begin
      ack_frame_t f;
      f = frames.pop_front();
      void'(frame_cycle.pop_front());
      $display("  unexpected frame qp %0d opcode %h ackPSN %0d ePSN %0d", f.qp, f.opcode, f.ack_psn, f.epsn);
    end
  endtask

  localparam int TIMER_CYCLES = ACK_TIMER_TICKS * TICK_CYCLES;

  // Busy unit. Under a stream of reports alone, a waiting input is passed over
  // by as many reports as its limit and then goes next. An expiry's limit is 1
  // and that of credits and ackPSN advances 4. One operation may already run
  // when the input arrives, and a request waits two cycles in its picker, so
  // one more can start first. A locked operation without a bitmap read takes
  // OP_CYCLES under the context model's fixed timing.
  localparam int PASS_LIMIT = 4;
  localparam int TIMER_PASS_LIMIT = 1;
  localparam int TIMER_WAIT_OPS = TIMER_PASS_LIMIT + 1;
  localparam int PICKED_WAIT_OPS = PASS_LIMIT + 2;
  localparam int OP_CYCLES = 6;
  localparam int STREAM_BASE = 512;
  localparam int STREAM_COUNT = 16;
  localparam int STREAM_CYCLES = 3000;
  localparam int TIMER_BUSY_CYCLES = (TIMER_WAIT_OPS + 1) * OP_CYCLES;
  localparam int PICKED_BUSY_CYCLES = (PICKED_WAIT_OPS + 1) * OP_CYCLES;
  localparam int CREDIT_GROUPS[6] = '{2, 3, 9, 17, 30, 31};

  // Picker cases. The first QP is offered alone, and the others are set while
  // it waits behind the stream, so they follow it in QP order from there on,
  // across the wrap from QP 1023 to QP 0.
  localparam int PICK_COUNT = 7;
  localparam logic [QP_W-1:0] PICK_POSTED[PICK_COUNT] = '{10'd1000, 10'd995, 10'd44, 10'd1023, 10'd0, 10'd700,
                                                          10'd1010};
  localparam logic [QP_W-1:0] PICK_ORDER[PICK_COUNT] = '{10'd1000, 10'd1010, 10'd1023, 10'd0, 10'd44, 10'd700,
                                                         10'd995};

  // Write-backs seen on the context port, and the operations of other QPs
  // between a start and the next write-back of the watched QP
  int              wb_count [NUM_QP];
  int              wb_cycle [NUM_QP];
  logic [TIME_W-1:0] wb_now [NUM_QP];
  logic            watch_on;
  logic [QP_W-1:0] watch_qp;
  int              watch_others;

  initial begin
    watch_on = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      wb_count[q] = 0;
    end
  end

  logic [QP_W-1:0] wb_order [$];
  logic [2:0]      wb_pkt_count [NUM_QP][$];

  always @(posedge clk) begin
    if (rst_n && ctx_wr_valid && ctx_wr_ready) begin
      wb_count[ctx_wr.qp]++;
      wb_cycle[ctx_wr.qp] = cycle;
      wb_now[ctx_wr.qp]   = now;
      wb_order.push_back(ctx_wr.qp);
      wb_pkt_count[ctx_wr.qp].push_back(ctx_wr.data.ack.pkt_count);
      if (watch_on && ctx_wr.qp == watch_qp) begin
        watch_on = 1'b0;
      end else if (watch_on) begin
        watch_others++;
      end
    end
  end

  // Cycle in which each QP's last ackPSN advance was taken, and cycles in which
  // an operation of each QP started its context request
  int land_cycle [NUM_QP];
  int req_cycles [NUM_QP][$];
  logic req_valid_last;

  always @(posedge clk) begin
    if (rst_n && ackpsn_valid && ackpsn_ready) begin
      land_cycle[ackpsn.qp] = cycle;
    end
    if (rst_n && ctx_req_valid && !req_valid_last) begin
      req_cycles[ctx_req.qp].push_back(cycle);
    end
    req_valid_last <= rst_n && ctx_req_valid && !ctx_req_ready;
  end

  task automatic watch_start(input logic [QP_W-1:0] qp);
    watch_qp = qp;
    watch_others = 0;
    watch_on = 1'b1;
  endtask

  task automatic watch_end(input string what, input int allowed, input int within_cycles);
    int waited;
    waited = 0;
    while (watch_on && waited < within_cycles) begin
      @(posedge clk);
      waited++;
    end
    check(!watch_on, $sformatf("%s: QP %0d not operated on within %0d cycles", what, watch_qp, within_cycles));
    check(watch_others <= allowed,
          $sformatf("%s: %0d operations of other QPs ahead, %0d allowed", what, watch_others, allowed));
    $display("  %s: %0d operations of other QPs ahead", what, watch_others);
    watch_on = 1'b0;
  endtask

  // Wait until the time base reaches a due tick
  task automatic wait_due(input logic [TIME_W-1:0] due);
    while ($signed(now - due) < 0) begin
      @(posedge clk);
    end
  endtask

  // Credit ready stays high while the unit runs
  logic credit_watch;
  int   credit_low;

  initial begin
    credit_watch = 1'b0;
    credit_low = 0;
  end

  always @(posedge clk) begin
    if (credit_watch && !credit_ready) begin
      credit_low++;
    end
  end

  // Take the first frame of one QP, wherever it is in the capture
  task automatic take_frame_of(input logic [QP_W-1:0] qp, input int within_cycles, output logic found,
                               output ack_frame_t f, output int at_cycle);
    int waited;
    waited = 0;
    found = 1'b0;
    at_cycle = -1;
    forever begin
      foreach (frames[i]) begin
        if (frames[i].qp == qp) begin
          f = frames[i];
          at_cycle = frame_cycle[i];
          frames.delete(i);
          frame_cycle.delete(i);
          found = 1'b1;
          return;
        end
      end
      if (waited >= within_cycles) begin
        return;
      end
      @(posedge clk);
      waited++;
    end
  endtask

  // Fields that follow from the QP as set up and the ACK's path
  task automatic check_ack(input string what, input ack_frame_t f, input logic [QP_W-1:0] qp,
                           input logic [PATH_W-1:0] path, input logic [15:0] credit_limit);
    ctx_t c;
    c = u_ctx.mem[qp];
    check(f.qp == qp && f.opcode == OP_ACK && f.syndrome == SYN_NONE,
          $sformatf("%s: frame qp %0d opcode %h syndrome %h", what, f.qp, f.opcode, f.syndrome));
    check(f.ack_psn == c.cmpl.ack_psn && f.epsn == c.resp.epsn,
          $sformatf("%s: ackPSN %0d ePSN %0d, expected %0d %0d", what, f.ack_psn, f.epsn, c.cmpl.ack_psn,
                    c.resp.epsn));
    check(f.path_idx == path && f.route == 4'(path + 4) && f.sport == 16'hC100 + 16'(path) + (16'(qp) << 4),
          $sformatf("%s: path %0d, expected %0d", what, f.path_idx, path));
    check(f.credit_limit == credit_limit && f.dest_qp == 16'h0100 + 16'(qp) && f.prio == qp[2:0],
          $sformatf("%s: credit limit %0d, expected %0d", what, f.credit_limit, credit_limit));
    check(!f.ecn_echo && f.bitmap == '0, $sformatf("%s: echo or bitmap", what));
  endtask

  // Report stream. Duplicates of 16 QPs go back to back, each on the next of
  // the four paths in turn, and each must come back as one ACK on its path. A
  // packet report of another QP can be slipped in between them.
  logic              stream_idle;
  int                stream_sent;
  logic [PATH_W-1:0] stream_paths [STREAM_COUNT][$];
  logic [QP_W-1:0]   stream_extra [$];

  initial begin
    stream_idle = 1'b1;
  end

  task automatic stream_setup();
    stream_extra.delete();
    for (int i = 0; i < STREAM_COUNT; i++) begin
      set_qp(QP_W'(STREAM_BASE + i), QPS_RTS, 24'(5000 + 16 * i), 24'(5000 + 16 * i), 2'(i));
      stream_paths[i].delete();
    end
    stream_sent = 0;
  endtask

  task automatic stream_start(input int cycles);
    int stop_cycle;
    stop_cycle = cycle + cycles;
    stream_idle = 1'b0;
    fork
      begin
        int i;
        i = 0;
        while (cycle < stop_cycle) begin
          if (stream_extra.size() > 0) begin
            send_report(stream_extra.pop_front(), RPT_ACCEPT, 2'd0, 1'b0);
            continue;
          end
          send_report(QP_W'(STREAM_BASE + i % STREAM_COUNT), RPT_DUPLICATE, 2'(i / STREAM_COUNT), 1'b0);
          stream_paths[i % STREAM_COUNT].push_back(2'(i / STREAM_COUNT));
          i++;
        end
        stream_sent = i;
        stream_idle = 1'b1;
      end
    join_none
  endtask

  task automatic stream_wait_end(input string what);
    wait (stream_idle);
    check(stream_sent >= STREAM_CYCLES / (2 * OP_CYCLES),
          $sformatf("%s: only %0d reports taken in %0d cycles", what, stream_sent, STREAM_CYCLES));
  endtask

  // Every duplicate of the stream was acknowledged once, in order, on its path
  task automatic stream_check(input string what);
    repeat (PROMPT_CYCLES) @(posedge clk);
    for (int i = 0; i < STREAM_COUNT; i++) begin
      logic [QP_W-1:0] qp;
      logic found;
      ack_frame_t f;
      int at;
      qp = QP_W'(STREAM_BASE + i);
      while (stream_paths[i].size() > 0) begin
        logic [PATH_W-1:0] path;
        path = stream_paths[i].pop_front();
        take_frame_of(qp, 0, found, f, at);
        check(found, $sformatf("%s: duplicate of QP %0d on path %0d has no ACK", what, qp, path));
        if (!found) begin
          break;
        end
        check_ack($sformatf("%s, QP %0d", what, qp), f, qp, path, 16'(12'd40 + 12'(qp)));
      end
      take_frame_of(qp, 0, found, f, at);
      check(!found, $sformatf("%s: QP %0d has more ACKs than duplicates", what, qp));
    end
  endtask

  // Credit posts or ackPSN advances of the picker QPs under the stream. The
  // QPs' first operations come in PICK_ORDER, and each QP gets one ACK. A
  // credit ACK leaves at once with the new total, and an ackPSN advance starts
  // the timer whose expiry sends the new ackPSN.
  task automatic pick_order_case(input string what, input logic advances);
    logic [QP_W-1:0] seen [$];
    logic found;
    ack_frame_t f;
    int at;
    int first;
    int bound;

    stream_setup();
    foreach (PICK_POSTED[i]) begin
      logic [QP_W-1:0] qp;
      ctx_t c;
      qp = PICK_POSTED[i];
      if (advances) begin
        set_qp(qp, QPS_RTS, 24'(3000 + 8 * i + 3), 24'(3000 + 8 * i), 2'(i));
      end else begin
        set_qp(qp, QPS_RTS, 24'(3000 + 8 * i), 24'(3000 + 8 * i), 2'(i));
        c = u_ctx.mem[qp];
        c.db.rq_posted = 12'(200 + i);
        u_ctx.mem[qp] = c;
      end
    end
    stream_start(STREAM_CYCLES);
    repeat (200) @(posedge clk);
    wb_order.delete();
    first = cycle;
    foreach (PICK_POSTED[i]) begin
      if (advances) begin
        set_progress(PICK_POSTED[i], 24'(3000 + 8 * i + 3), 24'(3000 + 8 * i + 3));
        send_ackpsn(PICK_POSTED[i], 24'(3000 + 8 * i + 3));
      end else begin
        send_credit(PICK_POSTED[i]);
      end
    end

    // Operation order: the first operation of each picker QP
    bound = PICK_COUNT * PICKED_BUSY_CYCLES + PROMPT_CYCLES;
    repeat (bound) @(posedge clk);
    foreach (wb_order[i]) begin
      if ((wb_order[i] inside {PICK_POSTED}) && !(wb_order[i] inside {seen})) begin
        seen.push_back(wb_order[i]);
      end
    end
    check(seen.size() == PICK_COUNT, $sformatf("%s: %0d of %0d QPs operated on", what, seen.size(), PICK_COUNT));
    foreach (seen[i]) begin
      check(seen[i] == PICK_ORDER[i], $sformatf("%s: operation %0d for QP %0d, expected QP %0d", what, i, seen[i],
                                                PICK_ORDER[i]));
    end

    // One ACK each, with the new total or the new ackPSN
    if (advances) begin
      repeat (TIMER_CYCLES + TICK_CYCLES + PICK_COUNT * TIMER_BUSY_CYCLES) @(posedge clk);
    end
    foreach (PICK_POSTED[i]) begin
      logic [QP_W-1:0] qp;
      qp = PICK_POSTED[i];
      take_frame_of(qp, PROMPT_CYCLES, found, f, at);
      check(found, $sformatf("%s: no ACK of QP %0d", what, qp));
      if (found) begin
        check_ack($sformatf("%s, QP %0d", what, qp), f, qp, 2'(i), advances ? 16'(12'd40 + 12'(qp)) : 16'(200 + i));
        check(at - first <= bound + (advances ? TIMER_CYCLES + TICK_CYCLES + PICK_COUNT * TIMER_BUSY_CYCLES : 0),
              $sformatf("%s: ACK of QP %0d after %0d cycles", what, qp, at - first));
      end
      take_frame_of(qp, 0, found, f, at);
      check(!found, $sformatf("%s: QP %0d has a second ACK", what, qp));
    end
    stream_wait_end(what);
    stream_check(what);
  endtask


  // An ackPSN advance of QP 45 is offered behind the stream when a packet
  // report of QP 45 slips in. The report takes the advance with it, so the QP
  // gets no ackPSN operation, and the expiry that the report queued sends the
  // new ackPSN.
  task automatic withdraw_case();
    string what;
    logic found;
    ack_frame_t f;
    int t0;
    int t1;
    int base;
    int bound;

    what = "advance taken by a report";
    stream_setup();
    set_qp(10'd45, QPS_RTS, 24'd1203, 24'd1200, 2'd3);
    stream_start(STREAM_CYCLES);
    repeat (200) @(posedge clk);
    base = wb_pkt_count[45].size();
    set_progress(10'd45, 24'd1203, 24'd1203);
    send_ackpsn(10'd45, 24'd1203);
    t0 = cycle;
    repeat (4) @(posedge clk);
    stream_extra.push_back(10'd45);

    bound = 2 * OP_CYCLES + PICKED_BUSY_CYCLES + TIMER_CYCLES + TICK_CYCLES + TIMER_BUSY_CYCLES + PROMPT_CYCLES;
    take_frame_of(10'd45, bound, found, f, t1);
    check(found, $sformatf("%s: no ACK within %0d cycles", what, bound));
    if (found) begin
      check_ack(what, f, 10'd45, 2'd3, 16'd85);
      $display("  %s: ACK after %0d cycles, at most %0d", what, t1 - t0, bound);
    end
    repeat (PROMPT_CYCLES) @(posedge clk);
    check(wb_pkt_count[45].size() - base == 2,
          $sformatf("%s: %0d operations of QP 45, expected the report and its expiry", what,
                    wb_pkt_count[45].size() - base));
    if (wb_pkt_count[45].size() - base == 2) begin
      check(wb_pkt_count[45][base] == 3'd1 && wb_pkt_count[45][base + 1] == 3'd0,
            $sformatf("%s: packet counts %0d, %0d after the operations", what, wb_pkt_count[45][base],
                      wb_pkt_count[45][base + 1]));
    end
    take_frame_of(10'd45, 0, found, f, t1);
    check(!found, $sformatf("%s: a second ACK", what));
    stream_wait_end(what);
    stream_check(what);
  endtask

  // An ackPSN advance of QP 46 lands from two cycles before to four after the
  // QP's packet report, on an otherwise idle unit. Whatever the operation of
  // the report read, the advance must be acknowledged by one timer ACK. One of
  // the offsets lands the advance in the cycle in which the report is taken.
  task automatic same_cycle_case();
    string what;
    logic found;
    ack_frame_t f;
    int at;
    int landed_on_take;
    logic [PSN_W-1:0] psn;

    landed_on_take = 0;
    for (int offset = -2; offset <= 4; offset++) begin
      what = $sformatf("advance %0d cycles after the report", offset);
      psn = 24'(1300 + 16 * (offset + 2));
      set_qp(10'd46, QPS_RTS, psn + 24'd1, psn, 2'd1);
      req_cycles[46].delete();
      fork
        begin
          repeat (offset < 0 ? -offset : 0) @(negedge clk);
          send_report(10'd46, RPT_ACCEPT, 2'd2, 1'b0);
        end
        begin
          repeat (offset > 0 ? offset : 0) @(negedge clk);
          set_progress(10'd46, psn + 24'd1, psn + 24'd1);
          send_ackpsn(10'd46, psn + 24'd1);
        end
      join
      take_frame_of(10'd46, TIMER_CYCLES + 2 * TICK_CYCLES + PICKED_BUSY_CYCLES + PROMPT_CYCLES, found, f, at);
      check(found, $sformatf("%s: no ACK", what));
      if (found) begin
        check_ack(what, f, 10'd46, 2'd1, 16'd86);
      end
      for (int i = 0; i < req_cycles[46].size(); i++) begin
        if (req_cycles[46][i] == land_cycle[46] + 1) begin
          landed_on_take++;
        end
      end
      expect_no_frame(what, 2 * TIMER_CYCLES);
    end
    check(landed_on_take > 0, "no advance landed in the cycle in which an operation of its QP was taken");
    $display("  advances landing as their QP's operation is taken: %0d", landed_on_take);
  endtask


  initial begin
    int t0;
    int t1;
    ctx_t c;
    ack_frame_t f;
    logic found;
    logic [TIME_W-1:0] due;
    logic [QP_W-1:0] credit_qps [$];
    logic [QP_W-1:0] posts [$];
    logic [11:0] credit_totals [int][$];
    rng = 32'h0BAD_F00D;
    cycle = 0;
    errors = 0;
    checks = 0;
    bm_reads = 0;
    ack_pulses = 0;
    nak_pulses = 0;
    rnr_pulses = 0;
    skip_ticks = 0;
    rst_n = 1'b0;
    report_valid = 1'b0;
    nak_valid = 1'b0;
    ackpsn_valid = 1'b0;
    credit_valid = 1'b0;
    report = '0;
    nak = '0;
    ackpsn = '0;
    credit_qp = '0;
    xoff = '0;
    cfg = '0;
    cfg.ack_count = 4'd8;
    cfg.ack_timer_ticks = 16'(ACK_TIMER_TICKS);
    repeat (8) @(posedge clk);
    set_qp(10'd3, QPS_RTS, 24'hFFFFFE, 24'hFFFFFE, 2'd0);
    set_qp(10'd4, QPS_RTS, 24'd500, 24'd500, 2'd2);
    set_qp(10'd5, QPS_RTR, 24'd77, 24'd77, 2'd1);
    set_qp(10'd6, QPS_RTS, 24'd100, 24'd100, 2'd0);
    set_qp(10'd7, QPS_RTS, 24'd9, 24'd9, 2'd3);
    set_qp(10'd8, QPS_RTS, 24'd300, 24'd300, 2'd1);
    set_qp(10'd9, QPS_RESET, 24'd0, 24'd0, 2'd0);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // One ACK per 8 packets, across the PSN wrap; none at the following timer expiry
    for (int i = 1; i <= 8; i++) begin
      set_progress(10'd3, 24'(24'hFFFFFE + i), 24'(24'hFFFFFE + i));
      send_report(10'd3, RPT_ACCEPT, 2'd1, 1'b0);
      if (i == 7) begin
        expect_no_frame("seven packets", 10);
      end
    end
    expect_frame("eighth packet", 10'd3, OP_ACK, SYN_NONE, 24'd6, 24'd6, 2'd1, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);
    expect_no_frame("timer after a full ACK", 3 * TIMER_CYCLES);
    check(!u_ctx.mem[10'd3].ack.timer_queued && u_ctx.mem[10'd3].ack.pkt_count == 3'd0, "QP 3 ACK state idle");

    // A programmed count of 3
    cfg.ack_count = 4'd3;
    set_qp(10'd10, QPS_RTS, 24'd50, 24'd50, 2'd0);
    for (int i = 1; i <= 3; i++) begin
      set_progress(10'd10, 24'(50 + i), 24'(50 + i));
      send_report(10'd10, RPT_ACCEPT, 2'd2, 1'b0);
      if (i == 2) begin
        expect_no_frame("two packets", 10);
      end
    end
    expect_frame("third packet", 10'd10, OP_ACK, SYN_NONE, 24'd53, 24'd53, 2'd2, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);
    cfg.ack_count = 4'd8;

    // Three packets, then the timer ACK on the QP's ACK path
    t0 = cycle;
    for (int i = 1; i <= 3; i++) begin
      set_progress(10'd4, 24'(500 + i), 24'(500 + i));
      send_report(10'd4, RPT_ACCEPT, 2'd1, 1'b0);
    end
    expect_frame("timer", 10'd4, OP_ACK, SYN_NONE, 24'd503, 24'd503, 2'd2, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 >= TIMER_CYCLES - 2 * TICK_CYCLES, $sformatf("timer ACK after only %0d cycles", t1 - t0));
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("timer ACK after %0d cycles", t1 - t0));
    expect_no_frame("nothing left to acknowledge", 2 * TIMER_CYCLES);

    // Immediate NAKs on the packet's path, completion NAK on the ACK path
    send_report(10'd5, RPT_NAK_SEQUENCE, 2'd3, 1'b0);
    expect_frame("sequence NAK", 10'd5, OP_NAK, SYN_SEQUENCE, 24'd77, 24'd77, 2'd3, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);
    send_report(10'd5, RPT_NAK_RNR, 2'd2, 1'b0);
    expect_frame("RNR NAK", 10'd5, OP_NAK, SYN_RNR, 24'd77, 24'd77, 2'd2, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);
    send_report(10'd5, RPT_NAK_ACCESS, 2'd0, 1'b0);
    expect_frame("access NAK", 10'd5, OP_NAK, SYN_REMOTE_ACCESS, 24'd77, 24'd77, 2'd0, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);
    send_nak(10'd5);
    expect_frame("remote-op NAK", 10'd5, OP_NAK, SYN_REMOTE_OP, 24'd77, 24'd77, 2'd1, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);

    // Duplicate: ACK at once on the duplicate's own path
    send_report(10'd5, RPT_DUPLICATE, 2'd3, 1'b0);
    expect_frame("duplicate", 10'd5, OP_ACK, SYN_NONE, 24'd77, 24'd77, 2'd3, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);

    // ackPSN lags ePSN at the eighth packet; its advance is acknowledged by the timer
    for (int i = 1; i <= 8; i++) begin
      set_progress(10'd6, 24'(100 + i), 24'(100 + (i > 4 ? 4 : i)));
      send_report(10'd6, RPT_ACCEPT, 2'd2, 1'b0);
    end
    expect_frame("eighth packet, writes pending", 10'd6, OP_ACK, SYN_NONE, 24'd104, 24'd108, 2'd2, 1'b0, 1'b0, '0,
                 PROMPT_CYCLES, t0);
    repeat (20) @(posedge clk);
    set_progress(10'd6, 24'd108, 24'd108);
    t0 = cycle;
    send_ackpsn(10'd6, 24'd108);
    expect_frame("ackPSN advance", 10'd6, OP_ACK, SYN_NONE, 24'd108, 24'd108, 2'd0, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("ackPSN ACK after %0d cycles", t1 - t0));
    expect_no_frame("after the ackPSN ACK", 2 * TIMER_CYCLES);

    // ECN: each mark is the first since the last ACK, so each is echoed at once,
    // and the timer ACK after them carries no echo
    set_progress(10'd7, 24'd10, 24'd10);
    send_report(10'd7, RPT_ACCEPT, 2'd1, 1'b1);
    expect_frame("ECN echo", 10'd7, OP_ACK, SYN_NONE, 24'd10, 24'd10, 2'd1, 1'b1, 1'b0, '0, PROMPT_CYCLES, t0);
    set_progress(10'd7, 24'd11, 24'd11);
    send_report(10'd7, RPT_ACCEPT, 2'd1, 1'b1);
    expect_frame("second mark", 10'd7, OP_ACK, SYN_NONE, 24'd11, 24'd11, 2'd1, 1'b1, 1'b0, '0, PROMPT_CYCLES, t0);
    set_progress(10'd7, 24'd12, 24'd12);
    send_report(10'd7, RPT_ACCEPT, 2'd1, 1'b0);
    expect_no_frame("unmarked packet", 10);
    expect_frame("timer ACK after the marks", 10'd7, OP_ACK, SYN_NONE, 24'd12, 24'd12, 2'd3, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t0);

    // Credit ACK on the ACK path
    send_credit(10'd7);
    expect_frame("credit", 10'd7, OP_ACK, SYN_NONE, 24'd12, 24'd12, 2'd3, 1'b0, 1'b0, '0, PROMPT_CYCLES, t0);

    // New gap with a bitmap: read through the responder's port
    c = u_ctx.mem[10'd8];
    c.resp.bitmap_valid = 1'b1;
    c.resp.bitmap_idx = 6'd13;
    u_ctx.mem[10'd8] = c;
    send_report(10'd8, RPT_NEW_GAP, 2'd0, 1'b0);
    expect_frame("new gap", 10'd8, OP_ACK, SYN_NONE, 24'd300, 24'd300, 2'd0, 1'b0, 1'b1, 6'd13, PROMPT_CYCLES, t0);
    send_report(10'd8, RPT_PROBE, 2'd2, 1'b0);
    expect_frame("probe", 10'd8, OP_ACK, SYN_NONE, 24'd300, 24'd300, 2'd2, 1'b0, 1'b1, 6'd13, PROMPT_CYCLES, t0);

    // A QP in RESET is left alone
    c = u_ctx.mem[10'd9];
    send_report(10'd9, RPT_NEW_GAP, 2'd0, 1'b0);
    send_credit(10'd9);
    expect_no_frame("QP in RESET", 2 * TIMER_CYCLES);
    check(u_ctx.mem[10'd9] == c, "context of a QP in RESET changed");

    // Out-of-order packets after the gap ACK: the timer ACK shows them
    set_qp(10'd14, QPS_RTS, 24'd400, 24'd400, 2'd0);
    c = u_ctx.mem[10'd14];
    c.resp.bitmap_valid = 1'b1;
    c.resp.bitmap_idx = 6'd21;
    u_ctx.mem[10'd14] = c;
    send_report(10'd14, RPT_NEW_GAP, 2'd1, 1'b0);
    expect_frame("gap", 10'd14, OP_ACK, SYN_NONE, 24'd400, 24'd400, 2'd1, 1'b0, 1'b1, 6'd21, PROMPT_CYCLES, t0);
    for (int i = 0; i < 3; i++) begin
      send_report(10'd14, RPT_ACCEPT, 2'd1, 1'b0);
    end
    t0 = cycle;
    expect_frame("out-of-order packets", 10'd14, OP_ACK, SYN_NONE, 24'd400, 24'd400, 2'd0, 1'b0, 1'b1, 6'd21,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("out-of-order ACK after %0d cycles", t1 - t0));
    expect_no_frame("after the out-of-order ACK", 2 * TIMER_CYCLES);

    // Writes outstanding and nothing new: expiries send nothing until ackPSN moves
    set_qp(10'd15, QPS_RTS, 24'd330, 24'd320, 2'd2);
    send_report(10'd15, RPT_ACCEPT, 2'd1, 1'b0);
    expect_frame("packet with writes outstanding", 10'd15, OP_ACK, SYN_NONE, 24'd320, 24'd330, 2'd2, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t0);
    expect_no_frame("expiries with nothing new", 4 * TIMER_CYCLES);
    check(u_ctx.mem[10'd15].ack.timer_queued, "QP 15 timer kept while writes are outstanding");
    set_progress(10'd15, 24'd330, 24'd330);
    t0 = cycle;
    send_ackpsn(10'd15, 24'd330);
    expect_frame("writes done", 10'd15, OP_ACK, SYN_NONE, 24'd330, 24'd330, 2'd2, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("writes-done ACK after %0d cycles", t1 - t0));

    // A QP in ERROR with a frozen ackPSN forms no ACK, for its packets, a
    // duplicate or a credit, and its NAK still leaves
    set_qp(10'd13, QPS_ERROR, 24'd220, 24'd210, 2'd1);
    send_report(10'd13, RPT_ACCEPT, 2'd2, 1'b1);
    send_report(10'd13, RPT_DUPLICATE, 2'd3, 1'b0);
    send_credit(10'd13);
    expect_no_frame("ERROR QP, frozen ackPSN", 5 * TIMER_CYCLES);
    check(!u_ctx.mem[10'd13].ack.timer_queued && u_ctx.mem[10'd13].ack.owed == OWED_NONE
          && !u_ctx.mem[10'd13].ack.ecn_pending, "QP 13 keeps no timer in ERROR");
    send_nak(10'd13);
    expect_frame("ERROR QP NAK", 10'd13, OP_NAK, SYN_REMOTE_OP, 24'd210, 24'd220, 2'd1, 1'b0, 1'b0, '0,
                 PROMPT_CYCLES, t0);
    expect_no_frame("after the NAK", 3 * TIMER_CYCLES);

    // Priority 3 paused with both of its queue slots taken. QP 27 then owes an
    // ACK with an echo and QP 35 a sequence NAK, while QP 12 on priority 4 goes on.
    set_qp(10'd11, QPS_RTS, 24'd600, 24'd600, 2'd0);
    set_qp(10'd19, QPS_RTS, 24'd610, 24'd610, 2'd0);
    set_qp(10'd27, QPS_RTS, 24'd620, 24'd620, 2'd3);
    set_qp(10'd35, QPS_RTS, 24'd630, 24'd630, 2'd2);
    set_qp(10'd12, QPS_RTS, 24'd640, 24'd640, 2'd1);
    xoff[3] = 1'b1;
    repeat (4) @(posedge clk);
    send_report(10'd11, RPT_DUPLICATE, 2'd1, 1'b0);
    send_report(10'd19, RPT_DUPLICATE, 2'd1, 1'b0);
    send_report(10'd27, RPT_DUPLICATE, 2'd2, 1'b1);
    send_report(10'd35, RPT_NAK_SEQUENCE, 2'd2, 1'b0);
    send_report(10'd35, RPT_DUPLICATE, 2'd1, 1'b0);
    send_report(10'd12, RPT_DUPLICATE, 2'd3, 1'b0);
    expect_frame("other priority under pause", 10'd12, OP_ACK, SYN_NONE, 24'd640, 24'd640, 2'd3, 1'b0, 1'b0, '0,
                 PROMPT_CYCLES, t0);
    check(u_ctx.mem[10'd27].ack.owed == OWED_ACK && u_ctx.mem[10'd27].ack.ecn_pending, "QP 27 owes an ACK with echo");
    check(u_ctx.mem[10'd35].ack.owed == OWED_NAK_SEQUENCE, "QP 35 owes a sequence NAK");
    expect_no_frame("paused priority", 3 * TIMER_CYCLES);
    send_report(10'd12, RPT_ACCEPT, 2'd3, 1'b0);
    expect_frame("other priority's timer under pause", 10'd12, OP_ACK, SYN_NONE, 24'd640, 24'd640, 2'd1, 1'b0, 1'b0,
                 '0, TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t0);
    check(u_ctx.mem[10'd27].ack.owed == OWED_ACK, "QP 27 still owes its ACK");
    t0 = cycle;
    xoff[3] = 1'b0;
    expect_frame("queued before XON", 10'd11, OP_ACK, SYN_NONE, 24'd600, 24'd600, 2'd1, 1'b0, 1'b0, '0,
                 PROMPT_CYCLES, t1);
    expect_frame("queued before XON", 10'd19, OP_ACK, SYN_NONE, 24'd610, 24'd610, 2'd1, 1'b0, 1'b0, '0,
                 PROMPT_CYCLES, t1);
    expect_frame("owed ACK", 10'd27, OP_ACK, SYN_NONE, 24'd620, 24'd620, 2'd3, 1'b1, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("owed ACK %0d cycles after XON", t1 - t0));
    expect_frame("owed NAK", 10'd35, OP_NAK, SYN_SEQUENCE, 24'd630, 24'd630, 2'd2, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t1);
    check(t1 - t0 <= TIMER_CYCLES + 2 * TICK_CYCLES + PROMPT_CYCLES, $sformatf("owed NAK %0d cycles after XON", t1 - t0));
    check(u_ctx.mem[10'd27].ack.owed == OWED_NONE && !u_ctx.mem[10'd27].ack.ecn_pending, "QP 27 owes nothing");
    expect_no_frame("after XON", 3 * TIMER_CYCLES);

    // The largest ACK_TIMER: no early expiry, and the ACK once the time has
    // passed. The clock is moved on, because 0xFFF0 ticks are 390,000 cycles here.
    cfg.ack_timer_ticks = 16'hFFF0;
    set_qp(10'd16, QPS_RTS, 24'd700, 24'd700, 2'd1);
    set_progress(10'd16, 24'd701, 24'd701);
    send_report(10'd16, RPT_ACCEPT, 2'd2, 1'b0);
    expect_no_frame("long ACK_TIMER", 3 * TIMER_CYCLES);
    @(negedge clk);
    skip_ticks = 32'hFFF0 - 2 * ACK_TIMER_TICKS;
    expect_frame("long ACK_TIMER", 10'd16, OP_ACK, SYN_NONE, 24'd701, 24'd701, 2'd1, 1'b0, 1'b0, '0,
                 TIMER_CYCLES + 4 * TICK_CYCLES + PROMPT_CYCLES, t0);
    cfg.ack_timer_ticks = 16'(ACK_TIMER_TICKS);

    // Busy unit: other QPs' duplicates are offered back to back, and the
    // context model answers with its fixed timing
    u_ctx.fixed_timing = 1'b1;

    // A timer expiry under the stream. QP 40 has one packet to acknowledge,
    // and its timer, queued with that packet, expires while the stream runs.
    stream_setup();
    set_qp(10'd40, QPS_RTS, 24'd900, 24'd900, 2'd3);
    set_progress(10'd40, 24'd901, 24'd901);
    send_report(10'd40, RPT_ACCEPT, 2'd1, 1'b0);
    wait (wb_count[40] == 1);
    t0 = wb_cycle[40];
    due = wb_now[40] + TIME_W'(ACK_TIMER_TICKS);
    stream_start(STREAM_CYCLES);
    wait_due(due);
    watch_start(10'd40);
    watch_end("expiry under reports", TIMER_WAIT_OPS, STREAM_CYCLES);
    take_frame_of(10'd40, STREAM_CYCLES, found, f, t1);
    check(found, "expiry under reports: no timer ACK");
    if (found) begin
      check_ack("expiry under reports", f, 10'd40, 2'd3, 16'd80);
      check(t1 - t0 <= TIMER_CYCLES + TICK_CYCLES + TIMER_BUSY_CYCLES + PROMPT_CYCLES,
            $sformatf("expiry under reports: timer ACK after %0d cycles", t1 - t0));
      $display("  expiry under reports: timer ACK after %0d cycles, at most %0d", t1 - t0,
               TIMER_CYCLES + TICK_CYCLES + TIMER_BUSY_CYCLES + PROMPT_CYCLES);
    end
    stream_wait_end("expiry under reports");
    stream_check("expiry under reports");

    // A credit request under the stream
    stream_setup();
    set_qp(10'd41, QPS_RTS, 24'd910, 24'd910, 2'd2);
    c = u_ctx.mem[10'd41];
    c.db.rq_posted = 12'd300;
    u_ctx.mem[10'd41] = c;
    stream_start(STREAM_CYCLES);
    repeat (200) @(posedge clk);
    send_credit(10'd41);
    t0 = cycle;
    watch_start(10'd41);
    watch_end("credit under reports", PICKED_WAIT_OPS, STREAM_CYCLES);
    take_frame_of(10'd41, STREAM_CYCLES, found, f, t1);
    check(found, "credit under reports: no credit ACK");
    if (found) begin
      check_ack("credit under reports", f, 10'd41, 2'd2, 16'd300);
      check(t1 - t0 <= PICKED_BUSY_CYCLES + PROMPT_CYCLES,
            $sformatf("credit under reports: credit ACK after %0d cycles", t1 - t0));
      $display("  credit under reports: credit ACK after %0d cycles, at most %0d", t1 - t0,
               PICKED_BUSY_CYCLES + PROMPT_CYCLES);
    end
    stream_wait_end("credit under reports");
    stream_check("credit under reports");

    // Receive posts of 40 QPs in six groups of 32, in random order and back to
    // back under the stream, 12 of them posted twice. The latest total of
    // every QP must reach the wire, and no post may wait for credit ready.
    stream_setup();
    credit_qps.delete();
    posts.delete();
    while (credit_qps.size() < 40) begin
      int group;
      logic [QP_W-1:0] qp;
      group = CREDIT_GROUPS[$urandom % 6];
      qp = QP_W'(group * 32 + $urandom % 32);
      if (!(qp inside {credit_qps})) begin
        credit_qps.push_back(qp);
        set_qp(qp, QPS_RTS, 24'(2000 + qp), 24'(2000 + qp), 2'($urandom % 4));
        credit_totals[qp] = {12'(100 + qp % 50)};
        posts.push_back(qp);
      end
    end
    for (int i = 0; i < 12; i++) begin
      posts.push_back(credit_qps[$urandom % 40]);
    end
    posts.shuffle();
    credit_low = 0;
    credit_watch = 1'b1;
    stream_start(STREAM_CYCLES);
    repeat (100) @(posedge clk);
    foreach (posts[i]) begin
      logic [11:0] total;
      total = credit_totals[posts[i]][$] + 12'(1 + $urandom % 8);
      credit_totals[posts[i]].push_back(total);
      c = u_ctx.mem[posts[i]];
      c.db.rq_posted = total;
      u_ctx.mem[posts[i]] = c;
      send_credit(posts[i]);
    end
    stream_wait_end("posts of 40 QPs");
    repeat (posts.size() * OP_CYCLES + PROMPT_CYCLES) @(posedge clk);
    credit_watch = 1'b0;
    check(credit_low == 0, $sformatf("posts of 40 QPs: credit ready low for %0d cycles", credit_low));
    foreach (credit_qps[k]) begin
      logic [QP_W-1:0] qp;
      logic [15:0] last;
      int acks;
      qp = credit_qps[k];
      last = '0;
      acks = 0;
      forever begin
        take_frame_of(qp, 0, found, f, t1);
        if (!found) begin
          break;
        end
        acks++;
        check(f.credit_limit[11:0] inside {credit_totals[qp]} && f.credit_limit >= last,
              $sformatf("posts of 40 QPs: QP %0d credit limit %0d after %0d", qp, f.credit_limit, last));
        check_ack($sformatf("posts of 40 QPs, QP %0d", qp), f, qp, u_ctx.mem[qp].resp.ack_path, f.credit_limit);
        last = f.credit_limit;
      end
      check(acks >= 1 && acks < credit_totals[qp].size(),
            $sformatf("posts of 40 QPs: QP %0d has %0d credit ACKs for %0d posts", qp, acks,
                      credit_totals[qp].size() - 1));
      check(last == 16'(credit_totals[qp][$]),
            $sformatf("posts of 40 QPs: QP %0d last credit limit %0d, latest total %0d", qp, last,
                      credit_totals[qp][$]));
    end
    stream_check("posts of 40 QPs");

    // An ackPSN advance under the stream. QP 42's writes complete after its
    // last packet, and the advance starts the timer whose expiry sends the ACK.
    stream_setup();
    set_qp(10'd42, QPS_RTS, 24'd950, 24'd940, 2'd1);
    stream_start(STREAM_CYCLES);
    repeat (200) @(posedge clk);
    set_progress(10'd42, 24'd950, 24'd950);
    send_ackpsn(10'd42, 24'd950);
    t0 = cycle;
    watch_start(10'd42);
    watch_end("ackPSN under reports", PICKED_WAIT_OPS, STREAM_CYCLES);
    due = wb_now[42] + TIME_W'(ACK_TIMER_TICKS);
    wait_due(due);
    watch_start(10'd42);
    watch_end("ackPSN expiry under reports", TIMER_WAIT_OPS, STREAM_CYCLES);
    take_frame_of(10'd42, STREAM_CYCLES, found, f, t1);
    check(found, "ackPSN under reports: no ACK");
    if (found) begin
      check_ack("ackPSN under reports", f, 10'd42, 2'd1, 16'd82);
      check(t1 - t0 <= PICKED_BUSY_CYCLES + TIMER_BUSY_CYCLES + TIMER_CYCLES + TICK_CYCLES + PROMPT_CYCLES,
            $sformatf("ackPSN under reports: ACK after %0d cycles", t1 - t0));
      $display("  ackPSN under reports: ACK after %0d cycles, at most %0d", t1 - t0,
               PICKED_BUSY_CYCLES + TIMER_BUSY_CYCLES + TIMER_CYCLES + TICK_CYCLES + PROMPT_CYCLES);
    end
    stream_wait_end("ackPSN under reports");
    stream_check("ackPSN under reports");

    // Picker order across groups and the wrap
    pick_order_case("credit posts in QP order", 1'b0);
    pick_order_case("ackPSN advances in QP order", 1'b1);

    // A withdrawn ackPSN offer, and an advance landing as its QP's report is
    // taken. They run in a row of their own, because the picker's
    // a_offer_stable assertion does not allow for the withdrawal.
    if ($test$plusargs("PICKER_DROP")) begin
      withdraw_case();
      same_cycle_case();
    end
    u_ctx.fixed_timing = 1'b0;

    // Totals. The builder counts ACK and NAK frames as they leave, so the unit
    // raises only the RNR NAK counter.
    check(ack_pulses == 0 && nak_pulses == 0 && rnr_pulses == 1,
          $sformatf("counters: %0d ACKs, %0d NAKs, %0d RNR NAKs", ack_pulses, nak_pulses, rnr_pulses));
    check(bm_reads == 4, $sformatf("%0d bitmap reads", bm_reads));
    errors += ctx_errors;
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 50) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
