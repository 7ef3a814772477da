// Path manager test: error entry and the flush fork, round robin between
// error sources, migration across paths, ERROR after the last path, the AIMD
// rate steps, clamps and the QP_RATE ceiling, path events during a held
// flush, and the ACK fence before a firmware move.
module tb_tsh_path;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 50000;
  localparam int SETTLE_CYCLES = 80;
  localparam ctx_mask_t ALLOWED = CTX_MASK_PATH | (ctx_mask_t'(1) << CTX_DB_LO);

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;
  int unsigned rng;

  port_cfg_t                    cfg;
  logic [TIME_W-1:0]            now;
  logic [NUM_ERR_SRC-1:0]       err_valid;
  logic [NUM_ERR_SRC-1:0]       err_ready;
  err_req_t [NUM_ERR_SRC-1:0]   err;
  logic                         event_valid;
  logic                         event_ready;
  path_event_t                  ev;
  logic                         ctx_req_valid;
  logic                         ctx_req_ready;
  ctx_req_t                     ctx_req;
  logic                         ctx_rsp_valid;
  ctx_t                         ctx_rsp_data;
  logic                         ctx_wr_valid;
  logic                         ctx_wr_ready;
  ctx_wr_t                      ctx_wr;
  logic [NUM_FLUSH_DST-1:0]     flush_valid;
  logic [NUM_FLUSH_DST-1:0]     flush_ready;
  err_req_t                     flush;
  cnt_vec_t                     cnt;
  logic                         migrate_done;
  logic                         regs_err_done;
  logic                         fence_valid;
  logic                         fence_done;
  int                           ctx_errors;

  tsh_path u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_time(now),
    .i_err_valid(err_valid),
    .o_err_ready(err_ready),
    .i_err(err),
    .o_regs_err_done(regs_err_done),
    .i_event_valid(event_valid),
    .o_event_ready(event_ready),
    .i_event(ev),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_flush_valid(flush_valid),
    .i_flush_ready(flush_ready),
    .o_flush(flush),
    .o_migrate_done(migrate_done),
    .o_fence_valid(fence_valid),
    .i_fence_done(fence_done),
    .o_cnt(cnt)
  );

  tb_ctx_model #(
    .ALLOWED_MASK(ALLOWED),
    .SEED(31)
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Flush consumers, each with its own random ready
  err_req_t flushes [NUM_FLUSH_DST][$];
  int       qp_errors;
  int       covered_errors;
  int       migrations;
  int       retry_answers;
  int       regs_done_count;
  logic     hold_consumers;
  logic     wr_taken_last;
  logic [QP_W-1:0] wr_qp_last;

  always @(posedge clk) begin
    wr_taken_last <= rst_n && ctx_wr_valid && ctx_wr_ready;
    wr_qp_last <= ctx_wr.qp;
    if (!rst_n) begin
      flush_ready <= '0;
    end else begin
      for (int d = 0; d < NUM_FLUSH_DST; d++) begin
        if (flush_valid[d] && flush_ready[d]) begin
          flushes[d].push_back(flush);
        end
        flush_ready[d] <= !hold_consumers && ((urand() % (d + 2)) == 0);
      end
      qp_errors += int'(cnt[CNT_QP_ERROR]);
      covered_errors += int'(cnt[CNT_RETX_READ_ERR_COVERED]);
      migrations += int'(cnt[CNT_MIGRATION]);
      if (regs_err_done) begin
        regs_done_count++;
        check(wr_taken_last, "firmware error reported done before its context write was taken");
      end
      if (migrate_done) begin
        retry_answers++;
        check(wr_taken_last && wr_qp_last == ev.qp,
              "retry-limit answer not in the cycle after the context write of its QP");
      end
    end
  end

  // Retransmit manager stand-in for the ACK fence: done fence_delay cycles
  // after the fence is raised, for as long as it stays raised
  int       fence_delay;
  int       fence_up;
  int       fences;
  int       fence_done_cycle;
  logic     regs_write_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      fence_done <= 1'b0;
      fence_up   <= 0;
    end else begin
      fence_up   <= fence_valid ? fence_up + 1 : 0;
      fence_done <= fence_valid && (fence_up + 1 >= fence_delay);
      if (fence_valid && fence_up == 0) fences++;
      if (fence_done && !$past(fence_done)) fence_done_cycle = cycle;
    end
  end

  // A firmware move writes ERROR only after its fence ended
  always @(posedge clk) begin
    if (rst_n && ctx_wr_valid && ctx_wr_ready && ctx_wr.mask[CTX_DB_LO] && u_dut.op_from_regs_r) begin
      check(fence_done_cycle >= 0 && fence_done_cycle < cycle, "firmware move written before its ACK fence ended");
      fence_done_cycle = -1;
    end
  end

  // Synchronous reset: outputs are low from the first edge inside reset on
  logic rst_seen;
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen && cycle > 1) begin
      check(!(flush_valid != '0 || ctx_req_valid || ctx_wr_valid || err_ready != '0 || event_ready
              || regs_err_done),
            "an output is active in reset");
    end
  end

  task automatic set_qp(input logic [QP_W-1:0] qp, input qp_state_e state, input logic [1:0] path_count_m1,
                        input logic [15:0] rate);
    ctx_t c;
    c = '0;
    c.db.state = state;
    c.db.rq_posted = 12'hABC;
    c.db.err_cqe_reserved = 1'b1;
    c.cfg.path_count_m1 = path_count_m1;
    c.path.rate = rate;
    u_ctx.mem[qp] = c;
  endtask

  task automatic raise_err(input int src, input logic [QP_W-1:0] qp, input status_e status);
    @(negedge clk);
    err[src].qp = qp;
    err[src].status = status;
    err_valid[src] = 1'b1;
    #1;
    while (!err_ready[src]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    err_valid[src] = 1'b0;
  endtask

  task automatic raise_resend_err(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] psn);
    @(negedge clk);
    err[ERR_SRC_TX].resend = 1'b1;
    err[ERR_SRC_TX].psn = psn;
    raise_err(ERR_SRC_TX, qp, ST_LOCAL_READ_ERR);
    err[ERR_SRC_TX].resend = 1'b0;
    err[ERR_SRC_TX].psn = '0;
  endtask

  task automatic send_event(input logic [QP_W-1:0] qp, input logic ecn, input logic progress, input logic exceeded);
    @(negedge clk);
    ev.qp = qp;
    ev.ecn_echo = ecn;
    ev.progress = progress;
    ev.retry_exceeded = exceeded;
    event_valid = 1'b1;
    #1;
    while (!event_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    event_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // One QP opened at start_rate gets a run of echoes and clean ACKs at random
  // times. The model keeps the rate between the cut floor and start_rate. The
  // run ends with clean ACKs, one per increase interval, until the model is
  // back at start_rate and three more, and the rate must then equal start_rate.
  task automatic check_ceiling(input logic [QP_W-1:0] qp, input logic [15:0] start_rate, input int events);
    int          model_rate;
    logic [11:0] last_cut;
    logic [11:0] last_raise;
    int          highest;
    set_qp(qp, QPS_RTS, 2'd0, start_rate);
    model_rate = int'(start_rate);
    last_cut   = '0;
    last_raise = '0;
    highest    = 0;
    for (int i = 0; (i < events) || (model_rate != int'(start_rate)) || (i < events + 3); i++) begin
      logic ecn;
      ecn = (i < events) && ((urand() % 3) == 0);
      now = now + ((i < events) ? 32'(urand() % 120) : 32'(cfg.aimd_inc_interval) + 32'(urand() % 40));
      send_event(qp, ecn, 1'b1, 1'b0);
      settle();
      if (ecn) begin
        if (12'(now[11:0] - last_cut) >= cfg.aimd_dec_interval) begin
          model_rate = model_rate >> cfg.aimd_dec_shift;
          if (model_rate < int'(cfg.rate_min)) model_rate = int'(cfg.rate_min);
          if (model_rate > int'(start_rate)) model_rate = int'(start_rate);
          last_cut = now[11:0];
        end
      end else if (12'(now[11:0] - last_raise) >= cfg.aimd_inc_interval) begin
        model_rate = model_rate + int'(cfg.aimd_inc_step);
        if (model_rate > int'(start_rate)) model_rate = int'(start_rate);
        last_raise = now[11:0];
      end
      if (int'(u_ctx.mem[qp].path.rate) > highest) highest = int'(u_ctx.mem[qp].path.rate);
      check(int'(u_ctx.mem[qp].path.rate) == model_rate,
            $sformatf("QP %0d opened at %h: rate %h after event %0d, model %h", qp, start_rate,
                      u_ctx.mem[qp].path.rate, i, 16'(model_rate)));
    end
    check(highest <= int'(start_rate), $sformatf("QP %0d rose to %h over its ceiling %h", qp, 16'(highest), start_rate));
    check(u_ctx.mem[qp].path.rate == start_rate,
          $sformatf("QP %0d ended at %h, not back at %h", qp, u_ctx.mem[qp].path.rate, start_rate));
  endtask

  // Every destination got exactly the given flushes, in any order across QPs
  task automatic expect_flushes(input string what, input err_req_t expected [$]);
    for (int d = 0; d < NUM_FLUSH_DST; d++) begin
      check(flushes[d].size() == expected.size(),
            $sformatf("%s: destination %0d got %0d flushes, expected %0d", what, d, flushes[d].size(), expected.size()));
      foreach (expected[i]) begin
        int hits;
        hits = 0;
        for (int j = 0; j < flushes[d].size(); j++) begin
          if (flushes[d][j] == expected[i]) hits++;
        end
        check(hits == 1, $sformatf("%s: destination %0d has flush {%0d, %0d} %0d times", what, d,
                                   expected[i].qp, expected[i].status, hits));
      end
      flushes[d].delete();
    end
  endtask

  initial begin
    err_req_t exp [$];
    ctx_t c;
    ctx_mask_t db_byte;
    rng = 32'h00C0_FFEE;
    cycle = 0;
    errors = 0;
    checks = 0;
    qp_errors = 0;
    migrations = 0;
    retry_answers = 0;
    hold_consumers = 1'b0;
    fence_delay = 3;
    fences = 0;
    fence_done_cycle = -1;
    rst_n = 1'b0;
    err_valid = '0;
    err = '0;
    event_valid = 1'b0;
    ev = '0;
    now = 32'd1000;
    cfg = '0;
    cfg.aimd_dec_shift = 4'd1;
    cfg.aimd_inc_step = 16'h0400;
    cfg.aimd_dec_interval = 12'd80;
    cfg.aimd_inc_interval = 12'd80;
    cfg.rate_min = 16'h0400;
    repeat (8) @(posedge clk);
    set_qp(10'd20, QPS_RTS, 2'd0, 16'hFFFF);
    set_qp(10'd21, QPS_INIT, 2'd0, 16'hFFFF);
    set_qp(10'd22, QPS_RTR, 2'd0, 16'hFFFF);
    set_qp(10'd23, QPS_RESET, 2'd0, 16'hFFFF);
    set_qp(10'd30, QPS_RTS, 2'd2, 16'hFFFF);
    set_qp(10'd31, QPS_RTS, 2'd0, 16'hFFFF);
    set_qp(10'd32, QPS_RTS, 2'd3, 16'h8000);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Error entry and the flush fork
    raise_err(ERR_SRC_RESP, 10'd20, ST_REMOTE_ACCESS_ERR);
    settle();
    c = u_ctx.mem[10'd20];
    check(c.db.state == QPS_ERROR && c.db.rq_posted == 12'hABC && c.db.err_cqe_reserved, "QP 20 state byte");
    exp = '{'{qp: 10'd20, status: ST_REMOTE_ACCESS_ERR, default: '0}};
    expect_flushes("first error", exp);
    check(qp_errors == 1, "QP error counted once");

    // A second error on an ERROR QP changes no state, and only the transmit
    // builder gets a flush, which releases its entry for the QP
    raise_err(ERR_SRC_REGS, 10'd20, ST_FIRMWARE);
    raise_err(ERR_SRC_TX, 10'd23, ST_LOCAL_READ_ERR);
    settle();
    exp = '{'{qp: 10'd20, status: ST_OK, default: '0}, '{qp: 10'd23, status: ST_OK, default: '0}};
    check(flushes[FLUSH_DST_TX].size() == 2, "transmit builder flushes for errors on ERROR and RESET QPs");
    foreach (exp[i]) begin
      check(exp[i] inside {flushes[FLUSH_DST_TX]}, $sformatf("transmit builder flush for QP %0d", exp[i].qp));
    end
    flushes[FLUSH_DST_TX].delete();
    exp = {};
    expect_flushes("errors on ERROR and RESET QPs", exp);
    check(u_ctx.mem[10'd23].db.state == QPS_RESET, "RESET QP changed state");
    check(qp_errors == 1, "no count for a QP already failed");
    check(regs_done_count == 1, $sformatf("%0d firmware errors reported done, expected 1", regs_done_count));

    // Two sources at once, both served
    fork
      raise_err(ERR_SRC_WQE, 10'd21, ST_MALFORMED_WQE);
      raise_err(ERR_SRC_RETX, 10'd22, ST_REMOTE_OP_ERR);
    join
    settle();
    check(u_ctx.mem[10'd21].db.state == QPS_ERROR && u_ctx.mem[10'd22].db.state == QPS_ERROR, "INIT and RTR to ERROR");
    exp = '{'{qp: 10'd21, status: ST_MALFORMED_WQE, default: '0}, '{qp: 10'd22, status: ST_REMOTE_OP_ERR, default: '0}};
    expect_flushes("two sources", exp);
    check(qp_errors == 3, $sformatf("%0d QP errors counted", qp_errors));
    check(regs_done_count == 1, "a done report for an error of another source");

    // A bad resend below the QP's acknowledged PSN (here across the wrap) is
    // only counted. One at the acknowledged PSN fails the QP, and one on a QP
    // already in ERROR is dropped without a flush.
    set_qp(10'd24, QPS_RTS, 2'd1, 16'h4000);
    u_ctx.mem[10'd24].retx.acked_psn = 24'd2;
    raise_resend_err(10'd24, 24'hFFFFFF);
    settle();
    check(u_ctx.mem[10'd24].db.state == QPS_RTS && covered_errors == 1 && qp_errors == 3,
          "a covered bad resend changed the QP or was not counted");
    exp = {};
    expect_flushes("covered bad resend", exp);
    raise_resend_err(10'd24, 24'd2);
    settle();
    check(u_ctx.mem[10'd24].db.state == QPS_ERROR && covered_errors == 1 && qp_errors == 4,
          "a bad resend that is not covered did not fail the QP");
    exp = '{'{qp: 10'd24, status: ST_LOCAL_READ_ERR, default: '0}};
    expect_flushes("bad resend not covered", exp);
    raise_resend_err(10'd24, 24'd1);
    settle();
    check(covered_errors == 1 && qp_errors == 4, "a bad resend on a QP in ERROR was counted");
    exp = {};
    expect_flushes("bad resend on a QP in ERROR", exp);

    // Migration over three paths, progress resets the count, ERROR after the last
    send_event(10'd30, 1'b0, 1'b0, 1'b1);
    settle();
    c = u_ctx.mem[10'd30];
    check(c.path.path_idx == 2'd1 && c.path.paths_tried == 3'd1 && migrations == 1, "first migration");
    send_event(10'd30, 1'b0, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd30].path.paths_tried == 3'd0, "progress clears the tried count");
    send_event(10'd30, 1'b0, 1'b0, 1'b1);
    settle();
    c = u_ctx.mem[10'd30];
    check(c.path.path_idx == 2'd2 && c.path.paths_tried == 3'd1, "second migration");
    send_event(10'd30, 1'b0, 1'b0, 1'b1);
    settle();
    c = u_ctx.mem[10'd30];
    check(c.path.path_idx == 2'd0 && c.path.paths_tried == 3'd2 && c.db.state == QPS_RTS, "wrap to path 0");
    send_event(10'd30, 1'b0, 1'b0, 1'b1);
    settle();
    c = u_ctx.mem[10'd30];
    check(c.db.state == QPS_ERROR && c.path.path_idx == 2'd0, "ERROR after every path failed");
    check(migrations == 3, $sformatf("%0d migrations counted", migrations));
    exp = '{'{qp: 10'd30, status: ST_RETRY_EXCEEDED, default: '0}};
    expect_flushes("paths exhausted", exp);

    // One path: the first retry limit is the last
    send_event(10'd31, 1'b0, 1'b0, 1'b1);
    settle();
    check(u_ctx.mem[10'd31].db.state == QPS_ERROR && migrations == 3, "single path QP to ERROR");
    exp = '{'{qp: 10'd31, status: ST_RETRY_EXCEEDED, default: '0}};
    expect_flushes("single path", exp);
    check(qp_errors == 6, $sformatf("%0d QP errors counted", qp_errors));
    check(fences == 1, $sformatf("%0d ACK fences for one firmware move", fences));

    // Events for a QP out of RTS are ignored
    c = u_ctx.mem[10'd31];
    send_event(10'd31, 1'b1, 1'b1, 1'b1);
    settle();
    check(u_ctx.mem[10'd31] == c, "event changed a QP in ERROR");
    check(retry_answers == 6, $sformatf("%0d retry-limit events answered, expected 6", retry_answers));

    // AIMD: halve once per interval, raise once per interval, clamps
    send_event(10'd32, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h4000, $sformatf("rate %h after the first mark", u_ctx.mem[10'd32].path.rate));
    now = 32'd1010;
    send_event(10'd32, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h4000, "second cut inside the interval");
    now = 32'd1080;
    send_event(10'd32, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h2000, "cut after the interval");
    send_event(10'd32, 1'b0, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h2400, $sformatf("rate %h after a clean ACK", u_ctx.mem[10'd32].path.rate));
    now = 32'd1100;
    send_event(10'd32, 1'b0, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h2400, "second raise inside the interval");
    now = 32'd1160;
    send_event(10'd32, 1'b0, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h2800, "raise after the interval");
    c = u_ctx.mem[10'd32];
    c.path.rate = 16'h0500;
    u_ctx.mem[10'd32] = c;
    now = 32'd1300;
    send_event(10'd32, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd32].path.rate == 16'h0400, "cut clamped at the minimum rate");
    check(u_ctx.mem[10'd32].db.state == QPS_RTS && u_ctx.mem[10'd32].path.path_idx == 2'd0, "AIMD left state alone");
    set_qp(10'd33, QPS_RTS, 2'd0, 16'hFFFF);
    now = 32'd1400;
    send_event(10'd33, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd33].path.rate == 16'h7FFF, "an unpaced QP cut by an echo");
    c = u_ctx.mem[10'd33];
    c.path.rate = 16'hFE00;
    u_ctx.mem[10'd33] = c;
    send_event(10'd33, 1'b0, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd33].path.rate == 16'hFFFF, "raise clamped at full rate");

    // Ceiling: random starting rates and event runs against a model of the rule
    for (int run = 0; run < 6; run++) begin
      logic [15:0] start_rate;
      start_rate = (run == 0) ? 16'h4000 : (run == 1) ? 16'h0200 : 16'(urand() % 16'hF000) + 16'h0100;
      check_ceiling(10'd50 + 10'(run), start_rate, (run == 0) ? 60 : 30);
    end

    // A reopened QP takes its new rate as its ceiling, not the one saved before
    check_ceiling(10'd50, 16'h1234, 30);
    check_ceiling(10'd50, 16'h9000, 30);

    // Path events that cannot migrate go on while a flush is held; a
    // migrating one waits for the flush to be taken
    set_qp(10'd34, QPS_RTS, 2'd0, 16'hFFFF);
    set_qp(10'd35, QPS_RTS, 2'd0, 16'h8000);
    set_qp(10'd36, QPS_RTS, 2'd1, 16'hFFFF);
    hold_consumers = 1'b1;
    raise_err(ERR_SRC_RESP, 10'd34, ST_REMOTE_ACCESS_ERR);
    settle();
    check(flush_valid == '1, "flush held by the consumers");
    now = now + 32'd4000;
    send_event(10'd35, 1'b1, 1'b1, 1'b0);
    settle();
    check(u_ctx.mem[10'd35].path.rate == 16'h4000 && flush_valid == '1,
          $sformatf("ECN event during a held flush: rate %h", u_ctx.mem[10'd35].path.rate));
    fork
      send_event(10'd36, 1'b0, 1'b0, 1'b1);
    join_none
    settle();
    check(u_ctx.mem[10'd36].path.paths_tried == 3'd0 && migrations == 3, "migration taken during a held flush");
    hold_consumers = 1'b0;
    wait fork;
    settle();
    check(u_ctx.mem[10'd36].path.path_idx == 2'd1 && migrations == 4, "migration after the held flush");
    exp = '{'{qp: 10'd34, status: ST_REMOTE_ACCESS_ERR, default: '0}};
    expect_flushes("flush held over path events", exp);

    // A firmware move waits for a long ACK fence, and an error of another
    // source raised meanwhile goes first
    set_qp(10'd37, QPS_RTS, 2'd0, 16'hFFFF);
    set_qp(10'd38, QPS_RTS, 2'd0, 16'hFFFF);
    fence_delay = 200;
    begin
      int fences_before;
      int done_before;
      fences_before = fences;
      done_before = regs_done_count;
      raise_err(ERR_SRC_REGS, 10'd37, ST_FIRMWARE);
      raise_err(ERR_SRC_WQE, 10'd38, ST_MALFORMED_WQE);
      settle();
      check(u_ctx.mem[10'd38].db.state == QPS_ERROR && u_ctx.mem[10'd37].db.state == QPS_RTS,
            "firmware move taken before its fence ended, or another source held behind it");
      repeat (200) @(posedge clk);
      settle();
      check(u_ctx.mem[10'd37].db.state == QPS_ERROR && regs_done_count == done_before + 1
            && fences == fences_before + 1, "firmware move after its fence");
      exp = '{'{qp: 10'd37, status: ST_FIRMWARE, default: '0}, '{qp: 10'd38, status: ST_MALFORMED_WQE, default: '0}};
      expect_flushes("firmware move behind a fence", exp);
    end
    fence_delay = 3;

    // Reset while a flush is held by a slow consumer, then an error in the
    // first cycle after reset
    set_qp(10'd40, QPS_RTS, 2'd0, 16'hFFFF);
    set_qp(10'd41, QPS_RTS, 2'd0, 16'hFFFF);
    hold_consumers = 1'b1;
    raise_err(ERR_SRC_CMPL, 10'd40, ST_REMOTE_OP_ERR);
    settle();
    check(flush_valid == '1, "flush held by the consumers");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(flush_valid == '0 && err_ready == '0 && !ctx_req_valid, "outputs low in reset");
    hold_consumers = 1'b0;
    for (int d = 0; d < NUM_FLUSH_DST; d++) begin
      flushes[d].delete();
    end
    err[ERR_SRC_REGS].qp = 10'd41;
    err[ERR_SRC_REGS].status = ST_FIRMWARE;
    err_valid[ERR_SRC_REGS] = 1'b1;
    rst_n = 1'b1;
    #1;
    while (!err_ready[ERR_SRC_REGS]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    err_valid[ERR_SRC_REGS] = 1'b0;
    settle();
    check(u_ctx.mem[10'd41].db.state == QPS_ERROR, "error taken right after reset");
    check(regs_done_count == 3, $sformatf("%0d firmware errors reported done, expected 3", regs_done_count));
    exp = '{'{qp: 10'd41, status: ST_FIRMWARE, default: '0}};
    expect_flushes("after reset", exp);

    errors += ctx_errors;
    if (errors == 0 && checks > 40) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
