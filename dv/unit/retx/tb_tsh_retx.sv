// Retransmit manager test on a fast time base: ACK advance, the expiry
// rules, migration held for the path write, NAKs, SACK, probes, RNR, local
// loss, expiries under pause, frees held back, the ACK fence and long RTOs.
module tb_tsh_retx;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 700000;
  localparam int TICK_CYCLES = 2;
  localparam int US_CYCLES = 8 * TICK_CYCLES;
  localparam int RTO_US = 40;
  localparam int LEAD_TICKS = 24;
  localparam int LEAD_US = LEAD_TICKS / 8;
  // The migrating expiry's lead, never more than a quarter of the RTO
  localparam int MIGRATE_LEAD_US = (4 * LEAD_US < RTO_US / 4) ? 4 * LEAD_US : RTO_US / 4;
  localparam int PROMPT_CYCLES = 60;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;
  int unsigned rng;

  port_cfg_t         cfg;
  logic              tick;
  logic [TIME_W-1:0] now;
  logic [NUM_PRIO-1:0] xoff;
  logic              ctrl_valid;
  logic              ctrl_ready;
  rx_ctrl_t          ctrl;
  logic              arm_valid;
  logic              arm_ready;
  logic [QP_W-1:0]   arm_qp;
  logic              loss_valid;
  logic              loss_ready;
  local_loss_t       loss;
  logic              aside_valid;
  logic              aside_ready;
  loss_range_t       aside;
  logic              aside_drop;
  logic [QP_W-1:0]   aside_query_qp;
  logic              aside_query_hit;
  logic              aside_hit_on;
  logic [QP_W-1:0]   aside_hit_qp;

  // The scheduler's answer: one QP has a set-aside resend while aside_hit_on
  always_ff @(posedge clk) begin
    aside_query_hit <= aside_hit_on && (aside_query_qp == aside_hit_qp);
  end
  logic              ctx_req_valid;
  logic              ctx_req_ready;
  ctx_req_t          ctx_req;
  logic              ctx_rsp_valid;
  ctx_t              ctx_rsp_data;
  logic              ctx_wr_valid;
  logic              ctx_wr_ready;
  ctx_wr_t           ctx_wr;
  logic              free_valid;
  logic              free_ready;
  logic [QP_W-1:0]   free_qp;
  logic              acked_valid;
  free_req_t         acked;
  logic              fence_valid;
  logic              fence_done;
  logic              range_valid;
  logic              range_ready;
  loss_range_t       range;
  logic              wake_valid;
  logic              wake_ready;
  logic [QP_W-1:0]   wake_qp;
  logic              path_valid;
  logic              path_ready;
  path_event_t       path;
  logic              err_valid;
  logic              err_ready;
  err_req_t          err;
  cnt_vec_t          cnt;
  int                ctx_errors;
  logic              migrate_done;

  tsh_retx u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(xoff),
    .i_ctrl_valid(ctrl_valid),
    .o_ctrl_ready(ctrl_ready),
    .i_ctrl(ctrl),
    .i_arm_valid(arm_valid),
    .o_arm_ready(arm_ready),
    .i_arm_qp(arm_qp),
    .i_loss_valid(loss_valid),
    .o_loss_ready(loss_ready),
    .i_loss(loss),
    .i_aside_valid(aside_valid),
    .o_aside_ready(aside_ready),
    .i_aside(aside),
    .i_aside_drop(aside_drop),
    .o_aside_query_qp(aside_query_qp),
    .i_aside_query_hit(aside_query_hit),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_free_valid(free_valid),
    .i_free_ready(free_ready),
    .o_free_qp(free_qp),
    .o_acked_valid(acked_valid),
    .o_acked(acked),
    .o_range_valid(range_valid),
    .i_range_ready(range_ready),
    .o_range(range),
    .o_wake_valid(wake_valid),
    .i_wake_ready(wake_ready),
    .o_wake_qp(wake_qp),
    .o_path_valid(path_valid),
    .i_path_ready(path_ready),
    .o_path(path),
    .o_err_valid(err_valid),
    .i_err_ready(err_ready),
    .o_err(err),
    .i_migrate_done(migrate_done),
    .i_fence_valid(fence_valid),
    .o_fence_done(fence_done),
    .o_cnt(cnt)
  );

  tb_ctx_model #(
    .ALLOWED_MASK(CTX_MASK_RETX),
    .SEED(23)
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

  // Fake time base
  int div;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      div <= 0;
      now <= 32'd5000;
      tick <= 1'b0;
    end else begin
      tick <= (div == TICK_CYCLES - 1);
      div <= (div == TICK_CYCLES - 1) ? 0 : div + 1;
      if (div == TICK_CYCLES - 1) begin
        now <= now + 1;
      end
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic int now_us();
    return int'(now >> 3);
  endfunction

  // Path manager stand-in: each retry-limit event is answered after a delay,
  // standing for its context write
  int done_delay;
  int done_due [$];
  int done_cycles [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      migrate_done <= 1'b0;
      done_due.delete();
    end else begin
      migrate_done <= 1'b0;
      if (path_valid && path_ready && path.retry_exceeded) begin
        done_due.push_back(cycle + done_delay);
      end
      if (done_due.size() > 0 && cycle >= done_due[0]) begin
        void'(done_due.pop_front());
        migrate_done <= 1'b1;
        done_cycles.push_back(cycle + 1);
      end
    end
  end

  // Output capture with backpressure
  loss_range_t ranges [$];
  int          range_us [$];
  int          range_cycles [$];
  int          last_range_cycle;
  loss_range_t last_range;
  logic [QP_W-1:0] frees [$];
  free_req_t   ackeds [$];
  logic        free_hold;
  logic        free_one;
  logic [QP_W-1:0] wakes [$];
  path_event_t paths [$];
  err_req_t    errs [$];
  int          expiries;
  logic        range_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ready <= 1'b0;
      range_ready <= 1'b0;
      wake_ready <= 1'b0;
      path_ready <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      if (range_valid && range_ready) begin
        ranges.push_back(range);
        range_us.push_back(now_us());
        range_cycles.push_back(cycle);
      end
      // With free_one set, one free is taken and the port is held again
      if (free_valid && free_ready) begin
        frees.push_back(free_qp);
        if (free_one) free_hold = 1'b1;
      end
      if (acked_valid) ackeds.push_back(acked);
      if (wake_valid && wake_ready) wakes.push_back(wake_qp);
      if (path_valid && path_ready) paths.push_back(path);
      if (err_valid && err_ready) errs.push_back(err);
      expiries += int'(cnt[CNT_RTO_EXPIRY]);
      free_ready <= !free_hold && ((urand() % 3) != 0);
      range_ready <= ((urand() % 3) != 0) && !range_hold;
      wake_ready <= (urand() % 3) != 0;
      path_ready <= (urand() % 3) != 0;
      err_ready <= (urand() % 3) != 0;
    end
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      check(!(free_valid || range_valid || wake_valid || path_valid || err_valid || ctx_req_valid || ctx_wr_valid
              || ctrl_ready || arm_ready || loss_ready), "an output is active in reset");
    end
  end

  task automatic set_qp(input logic [QP_W-1:0] qp, input logic gbn, input logic [PSN_W-1:0] acked,
                        input logic [PSN_W-1:0] next);
    ctx_t c;
    c = '0;
    c.db.state = QPS_RTS;
    c.cfg.gbn = gbn;
    c.cfg.rto_us = 12'(RTO_US);
    c.cfg.retry_limit = 3'd3;
    c.retx.acked_psn = acked;
    c.retx.credit_limit = 12'd100;
    c.sched.next_psn = next;
    u_ctx.mem[qp] = c;
  endtask

  task automatic send_ctrl(input logic [QP_W-1:0] qp, input opcode_e opcode, input syndrome_e syndrome,
                           input logic [PSN_W-1:0] ack_psn, input logic [PSN_W-1:0] epsn,
                           input logic [15:0] credit, input logic ecn, input logic [BITMAP_W-1:0] bitmap);
    @(negedge clk);
    ctrl = '0;
    ctrl.qp = qp;
    ctrl.opcode = opcode;
    ctrl.syndrome = syndrome;
    ctrl.ack_psn = ack_psn;
    ctrl.epsn = epsn;
    ctrl.credit_limit = credit;
    ctrl.ecn_echo = ecn;
    ctrl.bitmap = bitmap;
    ctrl_valid = 1'b1;
    #1;
    while (!ctrl_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    ctrl_valid = 1'b0;
  endtask

  // An arm follows the scheduler's job, which stamps token_time. The
  // scheduler sends only for a QP in RTS.
  task automatic send_arm(input logic [QP_W-1:0] qp);
    @(negedge clk);
    if (u_ctx.mem[qp].db.state == QPS_RTS) begin
      u_ctx.mem[qp].sched.token_time = now[11:0];
    end
    arm_qp = qp;
    arm_valid = 1'b1;
    #1;
    while (!arm_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    arm_valid = 1'b0;
  endtask

  task automatic expect_range(input string what, input logic [QP_W-1:0] qp, input logic probe, input logic go_back,
                              input logic [PSN_W-1:0] lo, input logic [PSN_W-1:0] hi, input int within_cycles,
                              output int at_us);
    int waited;
    loss_range_t r;
    waited = 0;
    at_us = -1;
    while (ranges.size() == 0 && waited < within_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (ranges.size() == 0) begin
      check(1'b0, $sformatf("%s: no range within %0d cycles", what, within_cycles));
      return;
    end
    r = ranges.pop_front();
    last_range = r;
    at_us = range_us.pop_front();
    last_range_cycle = range_cycles.pop_front();
    check(r.qp == qp && r.probe == probe && r.go_back == go_back && r.psn_lo == lo && r.psn_hi == hi,
          $sformatf("%s: range qp %0d probe %0d go_back %0d [%0d, %0d], expected qp %0d probe %0d go_back %0d [%0d, %0d]",
                    what, r.qp, r.probe, r.go_back, r.psn_lo, r.psn_hi, qp, probe, go_back, lo, hi));
  endtask

  // Path tag and urgency of the range taken last
  task automatic expect_tag(input string what, input logic urgent, input logic path_known,
                            input logic [PATH_W-1:0] path_idx);
    check(last_range.urgent == urgent && last_range.path_known == path_known
          && (!path_known || last_range.path_idx == path_idx),
          $sformatf("%s: urgent %0d path_known %0d path %0d, expected %0d %0d %0d", what, last_range.urgent,
                    last_range.path_known, last_range.path_idx, urgent, path_known, path_idx));
  endtask

  // Scheduler's record of its last new-data job, sent just now
  task automatic set_last_job(input logic [QP_W-1:0] qp, input int npkts);
    ctx_t c;
    c = u_ctx.mem[qp];
    c.sched.last_job_npkts = 8'(npkts);
    c.sched.token_time = now[11:0];
    u_ctx.mem[qp] = c;
  endtask

  task automatic send_loss(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] psn, input logic [7:0] npkts);
    @(negedge clk);
    loss.qp = qp;
    loss.psn = psn;
    loss.npkts = npkts;
    loss_valid = 1'b1;
    #1;
    while (!loss_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    loss_valid = 1'b0;
  endtask

  // A resend that the scheduler set aside under a pause and hands back
  task automatic send_aside(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] lo, input logic [PSN_W-1:0] hi,
                            input logic probe, input logic [PATH_W-1:0] path_idx, input logic drop = 1'b0);
    @(negedge clk);
    aside_drop = drop;
    aside = '0;
    aside.qp = qp;
    aside.probe = probe;
    aside.path_known = 1'b1;
    aside.path_idx = path_idx;
    aside.psn_lo = lo;
    aside.psn_hi = hi;
    aside_valid = 1'b1;
    #1;
    while (!aside_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    aside_valid = 1'b0;
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Both SACK runs are lost and the probe after them is answered. The next
  // expiry resends the whole run at ePSN, and after the ACK that this run
  // brings, the first expiry resends the next run, which SACK recovery does
  // not send twice.
  task automatic answered_probe_case();
    logic [BITMAP_W-1:0] bm;
    int t_exp;

    // The wheel clears its buckets and catches up with the time after reset
    while (u_dut.wheel_clearing) begin
      @(posedge clk);
    end
    settle(1000);

    // ePSN 20002: 20002-20004 and 20007-20008 missing, 20005, 20006 and 20009-20012 received
    set_qp(10'd50, 1'b0, 24'd20000, 24'd20024);
    send_arm(10'd50);
    bm = '0;
    bm[4:3] = 2'b11;
    bm[10:7] = 4'hF;
    send_ctrl(10'd50, OP_ACK, SYN_NONE, 24'd20002, 24'd20002, 16'd100, 1'b0, bm);
    expect_range("answered probe: SACK run 1", 10'd50, 1'b0, 1'b0, 24'd20002, 24'd20004, PROMPT_CYCLES, t_exp);
    expect_range("answered probe: SACK run 2", 10'd50, 1'b0, 1'b0, 24'd20007, 24'd20008, PROMPT_CYCLES, t_exp);

    // SACK has resent the whole run since the ACK, so the first expiry probes
    expect_range("answered probe: first expiry", 10'd50, 1'b1, 1'b0, 24'd20024, 24'd20024,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    send_ctrl(10'd50, OP_ACK, SYN_NONE, 24'd20002, 24'd20002, 16'd100, 1'b0, bm);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd50].retx.retry_count == 3'd0,
          $sformatf("answered probe: retry count %0d after the answer", u_ctx.mem[10'd50].retx.retry_count));
    expect_range("answered probe: expiry after the answer", 10'd50, 1'b0, 1'b0, 24'd20002, 24'd20004,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);

    // The run arrives: ePSN 20007 with 20009-20012 received
    bm = '0;
    bm[5:2] = 4'hF;
    send_ctrl(10'd50, OP_ACK, SYN_NONE, 24'd20007, 24'd20007, 16'd100, 1'b0, bm);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "answered probe: SACK resent run 2 again after the advance");
    expect_range("answered probe: first expiry after the advance", 10'd50, 1'b0, 1'b0, 24'd20007, 24'd20008,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    send_ctrl(10'd50, OP_ACK, SYN_NONE, 24'd20024, 24'd20024, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, $sformatf("answered probe: %0d ranges left", ranges.size()));
  endtask

  initial begin
    int t_ack;
    int d_ack;
    int t_exp;
    int t_prev;
    ctx_t c;
    free_req_t f;
    logic [QP_W-1:0] fq;
    int rtos [4];
    path_event_t p;
    err_req_t e;
    logic [BITMAP_W-1:0] bm;
    rng = 32'h5EED_0001;
    rtos = '{1, 300, 520, 4095};
    range_hold = 1'b0;
    free_hold = 1'b0;
    free_one = 1'b0;
    fence_valid = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    expiries = 0;
    rst_n = 1'b0;
    xoff = '0;
    ctrl_valid = 1'b0;
    arm_valid = 1'b0;
    loss_valid = 1'b0;
    aside_valid = 1'b0;
    aside = '0;
    aside_drop = 1'b0;
    aside_hit_on = 1'b0;
    aside_hit_qp = '0;
    ctrl = '0;
    arm_qp = '0;
    loss = '0;
    cfg = '0;
    cfg.rto_lead_ticks = 16'(LEAD_TICKS);
    cfg.rnr_delay_ticks = 16'd80;
    done_delay = 6;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    settle(300);

    // One case alone, with its own summary line
    if ($test$plusargs("ANSWERED_PROBE")) begin
      answered_probe_case();
      errors += ctx_errors;
      $display("checks %0d, errors %0d", checks, errors);
      if (errors == 0) begin
        $display("TEST PASSED (%0d checks)", checks);
      end else begin
        $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
      end
      $finish;
    end

    // ACK advance, then expiries every RTO until the retry limit. The first
    // expiry resends every old PSN, the unanswered ones after it the packet
    // at ePSN, and the migrating one, visited MIGRATE_LEAD early, resends the
    // acknowledged PSN alone as urgent. The first ACK after it resends the
    // rest of the window.
    set_qp(10'd12, 1'b0, 24'd1000, 24'd1010);
    u_ctx.mem[10'd12].path.path_idx = 2'd2;
    send_arm(10'd12);
    settle(5 * US_CYCLES);
    send_ctrl(10'd12, OP_ACK, SYN_NONE, 24'd1005, 24'd1005, 16'd20, 1'b0, '0);
    t_ack = now_us();  // when the ACK was taken
    settle(PROMPT_CYCLES);
    check(frees.size() == 1 && ackeds.size() == 1 && wakes.size() == 1 && paths.size() == 1, "ACK outputs");
    if (frees.size() > 0) begin
      fq = frees.pop_front();
      check(fq == 10'd12, $sformatf("free of QP %0d", fq));
    end
    if (ackeds.size() > 0) begin
      f = ackeds.pop_front();
      check(f.qp == 10'd12 && f.acked_psn == 24'd1005, $sformatf("acknowledged PSN {%0d, %0d}", f.qp, f.acked_psn));
    end
    if (wakes.size() > 0) check(wakes.pop_front() == 10'd12, "wake QP");
    if (paths.size() > 0) begin
      p = paths.pop_front();
      check(p.qp == 10'd12 && p.progress && !p.ecn_echo && !p.retry_exceeded, "path event of an advancing ACK");
    end
    c = u_ctx.mem[10'd12];
    check(c.retx.acked_psn == 24'd1005 && c.retx.credit_limit == 12'd20 && c.retx.on_wheel,
          "retransmit fields after the ACK");
    d_ack = int'(c.retx.rto_deadline);
    check(d_ack >= t_ack + RTO_US && d_ack <= t_ack + RTO_US + 1,
          $sformatf("deadline %0d us after an ACK at %0d us", d_ack, t_ack));
    check(ranges.size() == 0, "range before any expiry");

    t_prev = t_ack;
    for (int k = 1; k <= 4; k++) begin
      expect_range($sformatf("expiry %0d", k), 10'd12, 1'b0, (k == 4), 24'd1005, (k == 1) ? 24'd1009 : 24'd1005,
                   (RTO_US + 4) * US_CYCLES, t_exp);
      expect_tag($sformatf("expiry %0d", k), (k == 4), (k != 4), 2'd2);
      check(t_exp >= d_ack + (k - 1) * RTO_US - ((k == 4) ? MIGRATE_LEAD_US : LEAD_US)
            && t_exp <= d_ack + (k - 1) * RTO_US - ((k == 4) ? MIGRATE_LEAD_US : LEAD_US) + 2,
            $sformatf("expiry %0d at %0d us, ACK's deadline %0d us", k, t_exp, d_ack));
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd12];
      check(c.retx.retry_count == 3'((k == 4) ? 0 : k), $sformatf("retry count %0d after expiry %0d", c.retx.retry_count, k));
      if (k == 4) begin
        check(done_cycles.size() == 1 && last_range_cycle > done_cycles[0],
              "migration resend left before the path write was answered");
        done_cycles.delete();
        check(u_ctx.mem[10'd12].retx.catch_up, "catch_up after the migration");
        check(paths.size() == 1, "retry limit event");
        if (paths.size() > 0) begin
          p = paths.pop_front();
          check(p.qp == 10'd12 && p.retry_exceeded, "retry_exceeded on the fourth expiry");
        end
      end else begin
        check(paths.size() == 0, "path event before the retry limit");
      end
    end
    check(expiries == 4, $sformatf("%0d expiries counted", expiries));

    // A cumulative ACK for everything takes the QP off the wheel at its next visit
    send_ctrl(10'd12, OP_ACK, SYN_NONE, 24'd1010, 24'd1010, 16'd20, 1'b1, '0);
    settle(PROMPT_CYCLES);
    if (paths.size() > 0) begin
      p = paths.pop_front();
      check(p.ecn_echo && p.progress, "ECN echo passed to rate control");
    end
    void'(frees.pop_front());
    void'(wakes.pop_front());
    settle((RTO_US + 4) * US_CYCLES);
    check(ranges.size() == 0 && !u_ctx.mem[10'd12].retx.on_wheel, "idle QP left the wheel");

    // Go-back-N sequence NAK, then an access NAK
    set_qp(10'd13, 1'b1, 24'd1990, 24'd2000);
    send_ctrl(10'd13, OP_NAK, SYN_SEQUENCE, 24'd1993, 24'd1993, 16'd100, 1'b0, '0);
    expect_range("sequence NAK", 10'd13, 1'b0, 1'b1, 24'd1993, 24'd1999, PROMPT_CYCLES, t_exp);
    send_ctrl(10'd13, OP_NAK, SYN_REMOTE_ACCESS, 24'd1993, 24'd1993, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(errs.size() == 1, "access NAK error request");
    if (errs.size() > 0) begin
      e = errs.pop_front();
      check(e.qp == 10'd13 && e.status == ST_REMOTE_ACCESS_ERR, "access NAK status");
    end
    frees.delete();
    wakes.delete();

    // SACK: lost runs between ePSN and the highest SACKed PSN, once per episode
    set_qp(10'd14, 1'b0, 24'd3000, 24'd3020);
    bm = '0;
    bm[2] = 1'b1;
    bm[3] = 1'b1;
    bm[6] = 1'b1;
    send_ctrl(10'd14, OP_ACK, SYN_NONE, 24'd3002, 24'd3004, 16'd100, 1'b0, bm);
    expect_range("SACK run 1", 10'd14, 1'b0, 1'b0, 24'd3004, 24'd3005, PROMPT_CYCLES, t_exp);
    expect_tag("SACK run 1", 1'b0, 1'b1, 2'd0);
    expect_range("SACK run 2", 10'd14, 1'b0, 1'b0, 24'd3008, 24'd3009, PROMPT_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "extra SACK range");
    check(u_ctx.mem[10'd14].retx.mark_offset == 9'd9, $sformatf("mark offset %0d", u_ctx.mem[10'd14].retx.mark_offset));
    bm[9] = 1'b1;
    send_ctrl(10'd14, OP_ACK, SYN_NONE, 24'd3002, 24'd3004, 16'd100, 1'b0, bm);
    expect_range("SACK above the mark", 10'd14, 1'b0, 1'b0, 24'd3011, 24'd3012, PROMPT_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "SACK range below the mark");

    // Everything acknowledged on QPs 13 and 14, so their wheel places lapse quietly
    send_ctrl(10'd13, OP_ACK, SYN_NONE, 24'd2000, 24'd2000, 16'd100, 1'b0, '0);
    send_ctrl(10'd14, OP_ACK, SYN_NONE, 24'd3020, 24'd3020, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "range after the full ACKs");
    frees.delete();
    wakes.delete();
    paths.delete();

    // Rule 1: old PSNs from ePSN, the young PSNs of the last job stay
    set_qp(10'd20, 1'b0, 24'd5000, 24'd5020);
    send_arm(10'd20);
    send_ctrl(10'd20, OP_ACK, SYN_NONE, 24'd5002, 24'd5004, 16'd100, 1'b0, '0);
    t_ack = now_us();  // when the ACK was taken
    settle((RTO_US * 3 / 4) * US_CYCLES);
    set_last_job(10'd20, 8);
    expect_range("old PSNs only", 10'd20, 1'b0, 1'b0, 24'd5004, 24'd5011, (RTO_US / 2 + 4) * US_CYCLES, t_exp);
    // A microsecond is 16 cycles here, so the arm and the ACK behind it are
    // applied up to two microseconds after the ACK is taken
    check(t_exp >= t_ack + RTO_US - LEAD_US && t_exp <= t_ack + RTO_US - LEAD_US + 3,
          $sformatf("expiry at %0d us, ACK at %0d us", t_exp, t_ack));
    settle(PROMPT_CYCLES);
    c = u_ctx.mem[10'd20];
    check(c.retx.retry_count == 3'd1 && c.retx.mark_offset == 9'd10,
          $sformatf("rule 1: retry %0d, mark offset %0d", c.retx.retry_count, c.retx.mark_offset));
    send_ctrl(10'd20, OP_ACK, SYN_NONE, 24'd5020, 24'd5020, 16'd100, 1'b0, '0);

    // Rule 3: all young moves the deadline only, to an RTO after the young
    // job. The visit there finds the job old and resends it.
    begin
      int t_job;
      int gap;
      set_qp(10'd21, 1'b0, 24'd6000, 24'd6008);
      send_arm(10'd21);
      settle(PROMPT_CYCLES);
      settle((RTO_US * 3 / 4) * US_CYCLES);
      set_last_job(10'd21, 8);
      t_job = now_us();
      settle((RTO_US / 2) * US_CYCLES);
      c = u_ctx.mem[10'd21];
      gap = (int'(c.retx.rto_deadline) - t_job) & 16'h3FFF;
      check(ranges.size() == 0, "range for young PSNs");
      check(c.retx.retry_count == 3'd0 && c.retx.on_wheel && !c.retx.job_old
            && gap >= RTO_US - 1 && gap <= RTO_US,
            $sformatf("rule 3: retry %0d, deadline %0d us, job at %0d us", c.retx.retry_count,
                      c.retx.rto_deadline, t_job));
      expect_range("old one RTO after the young job", 10'd21, 1'b0, 1'b0, 24'd6000, 24'd6007, (RTO_US + 4) * US_CYCLES,
                   t_exp);
      check(t_exp >= t_job + RTO_US - LEAD_US - 1 && t_exp <= t_job + RTO_US - LEAD_US + 2,
            $sformatf("second expiry at %0d us, young job at %0d us", t_exp, t_job));
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd21];
      check(c.retx.retry_count == 3'd1, "rule 1 after the young verdict");
      send_ctrl(10'd21, OP_ACK, SYN_NONE, 24'd6008, 24'd6008, 16'd100, 1'b0, '0);
    end

    // Lost tail: one expiry resends all 64, not one quantum
    set_qp(10'd22, 1'b0, 24'd7000, 24'd7064);
    send_arm(10'd22);
    expect_range("lost tail", 10'd22, 1'b0, 1'b0, 24'd7000, 24'd7063, (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd22].retx.mark_offset == 9'd64, "mark after the lost tail");
    send_ctrl(10'd22, OP_ACK, SYN_NONE, 24'd7064, 24'd7064, 16'd100, 1'b0, '0);

    // Go-back-N: after an unanswered expiry only the packet at ePSN goes, and
    // the ACK that answers it resends the rest of the window
    set_qp(10'd33, 1'b1, 24'd7200, 24'd7216);
    send_arm(10'd33);
    expect_range("go-back-N first expiry", 10'd33, 1'b0, 1'b1, 24'd7200, 24'd7215, (RTO_US + 4) * US_CYCLES, t_exp);
    expect_range("go-back-N second expiry", 10'd33, 1'b0, 1'b1, 24'd7200, 24'd7200, (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    send_ctrl(10'd33, OP_ACK, SYN_NONE, 24'd7201, 24'd7201, 16'd100, 1'b0, '0);
    expect_range("go-back-N rest after the answer", 10'd33, 1'b0, 1'b1, 24'd7201, 24'd7215, PROMPT_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(!u_ctx.mem[10'd33].retx.catch_up && u_ctx.mem[10'd33].retx.retry_count == 3'd0,
          "go-back-N catch-up left set");
    send_ctrl(10'd33, OP_ACK, SYN_NONE, 24'd7216, 24'd7216, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "range after the go-back-N window was acknowledged");

    // RTO 16 us: the migrating expiry comes a quarter of the RTO early, so
    // the retry before it still waits three quarters of an RTO
    begin
      int t_prev16;
      set_qp(10'd34, 1'b0, 24'd7300, 24'd7304);
      u_ctx.mem[10'd34].cfg.rto_us = 12'd16;
      send_arm(10'd34);
      settle(PROMPT_CYCLES);
      d_ack = int'(u_ctx.mem[10'd34].retx.rto_deadline);
      t_prev16 = now_us();
      for (int k = 1; k <= 4; k++) begin
        expect_range($sformatf("RTO 16 expiry %0d", k), 10'd34, 1'b0, (k == 4), 24'd7300,
                     (k == 1) ? 24'd7303 : 24'd7300, 20 * US_CYCLES, t_exp);
        check(t_exp >= d_ack + (k - 1) * 16 - ((k == 4) ? 4 : LEAD_US)
              && t_exp <= d_ack + (k - 1) * 16 - ((k == 4) ? 4 : LEAD_US) + 2
              && (k == 1 || t_exp - t_prev16 >= 12),
              $sformatf("RTO 16 expiry %0d at %0d us, previous at %0d us, deadline %0d us", k, t_exp, t_prev16, d_ack));
        t_prev16 = t_exp;
        settle(PROMPT_CYCLES);
      end
      done_cycles.delete();
      paths.delete();
      send_ctrl(10'd34, OP_ACK, SYN_NONE, 24'd7304, 24'd7304, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      ranges.delete();
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // The expiry ends at the lowest PSN the bitmap shows received
    set_qp(10'd23, 1'b0, 24'd7100, 24'd7130);
    send_arm(10'd23);
    bm = '0;
    bm[6] = 1'b1;
    send_ctrl(10'd23, OP_ACK, SYN_NONE, 24'd7100, 24'd7100, 16'd100, 1'b0, bm);
    expect_range("SACK run", 10'd23, 1'b0, 1'b0, 24'd7100, 24'd7105, PROMPT_CYCLES, t_exp);
    // The first expiry leaves out what SACK has just resent and probes; the
    // unanswered one after it resends the packet at ePSN, mark or not
    expect_range("expiry after a SACK resend", 10'd23, 1'b1, 1'b0, 24'd7130, 24'd7130, (RTO_US + 4) * US_CYCLES,
                 t_exp);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd23].retx.retry_count == 3'd1, "the probe after a SACK resend counted no retry");
    expect_range("packet at ePSN after the probe", 10'd23, 1'b0, 1'b0, 24'd7100, 24'd7100, (RTO_US + 4) * US_CYCLES,
                 t_exp);
    settle(PROMPT_CYCLES);
    send_ctrl(10'd23, OP_ACK, SYN_NONE, 24'd7130, 24'd7130, 16'd100, 1'b0, '0);

    // Rule 2: everything received, ackPSN behind: a probe and a retry
    set_qp(10'd24, 1'b0, 24'd8000, 24'd8004);
    send_arm(10'd24);
    send_ctrl(10'd24, OP_ACK, SYN_NONE, 24'd8000, 24'd8004, 16'd100, 1'b0, '0);
    expect_range("probe with everything received", 10'd24, 1'b1, 1'b0, 24'd8004, 24'd8004,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    c = u_ctx.mem[10'd24];
    check(c.retx.retry_count == 3'd1 && c.retx.probe_pending, "rule 2 counts a retry");
    send_ctrl(10'd24, OP_ACK, SYN_NONE, 24'd8004, 24'd8004, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(!u_ctx.mem[10'd24].retx.probe_pending && u_ctx.mem[10'd24].retx.retry_count == 3'd0,
          "the probe's answer left it pending");

    // A send with nothing outstanding keeps the last ACK's deadline
    set_qp(10'd25, 1'b0, 24'd8990, 24'd9000);
    send_arm(10'd25);
    send_ctrl(10'd25, OP_ACK, SYN_NONE, 24'd9000, 24'd9000, 16'd100, 1'b0, '0);
    t_ack = now_us();  // when the ACK was taken
    settle(10 * US_CYCLES);
    c = u_ctx.mem[10'd25];
    c.sched.next_psn = 24'd9004;
    u_ctx.mem[10'd25] = c;
    send_arm(10'd25);
    expect_range("expiry on the ACK's deadline", 10'd25, 1'b0, 1'b0, 24'd9000, 24'd9003, (RTO_US + 4) * US_CYCLES,
                 t_exp);
    check(t_exp >= t_ack + RTO_US - LEAD_US && t_exp <= t_ack + RTO_US - LEAD_US + 2,
          $sformatf("expiry at %0d us, last ACK at %0d us", t_exp, t_ack));
    settle(PROMPT_CYCLES);
    send_ctrl(10'd25, OP_ACK, SYN_NONE, 24'd9004, 24'd9004, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    frees.delete();
    wakes.delete();
    paths.delete();

    // A send late in the ACK's RTO restarts the deadline. The scheduler counted
    // only the second of its two jobs as the last one, so a visit at the ACK's
    // deadline would have resent the first job.
    begin
      int t_arm;
      int gap;
      set_qp(10'd32, 1'b0, 24'd9990, 24'd10000);
      send_arm(10'd32);
      send_ctrl(10'd32, OP_ACK, SYN_NONE, 24'd10000, 24'd10000, 16'd100, 1'b0, '0);
      t_ack = now_us();
      settle((RTO_US - 10) * US_CYCLES);
      c = u_ctx.mem[10'd32];
      c.sched.next_psn = 24'd10004;
      u_ctx.mem[10'd32] = c;
      set_last_job(10'd32, 2);
      send_arm(10'd32);
      t_arm = now_us();
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd32];
      gap = (int'(c.retx.rto_deadline) - t_arm) & 16'h3FFF;
      check(gap >= RTO_US - 1 && gap <= RTO_US + 1,
            $sformatf("late send: deadline %0d us, send at %0d us, ACK at %0d us", c.retx.rto_deadline, t_arm,
                      t_ack));
      settle((t_ack + RTO_US + 2 - now_us()) * US_CYCLES);
      check(ranges.size() == 0, "late send resent at the ACK's deadline");
      send_ctrl(10'd32, OP_ACK, SYN_NONE, 24'd10004, 24'd10004, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      check(ranges.size() == 0, "late send: range after its ACK");
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // The migration resend waits for the path write while ACKs go on
    begin
      int waited;
      done_delay = 25 * US_CYCLES;
      set_qp(10'd26, 1'b0, 24'd9500, 24'd9503);
      c = u_ctx.mem[10'd26];
      c.cfg.retry_limit = 3'd0;
      u_ctx.mem[10'd26] = c;
      send_arm(10'd26);
      waited = 0;
      while (paths.size() == 0 && waited < (RTO_US + 4) * US_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      check(paths.size() == 1 && paths[0].qp == 10'd26 && paths[0].retry_exceeded, "retry limit at the first expiry");
      paths.delete();
      settle(PROMPT_CYCLES);
      check(ranges.size() == 0, "migration resend before the path write");
      set_qp(10'd27, 1'b0, 24'd9600, 24'd9610);
      send_ctrl(10'd27, OP_ACK, SYN_NONE, 24'd9610, 24'd9610, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      check(frees.size() == 1 && frees[0] == 10'd27, "ACK held up behind a migration");
      expect_range("migration resend", 10'd26, 1'b0, 1'b1, 24'd9500, 24'd9500, 30 * US_CYCLES, t_exp);
      check(done_cycles.size() == 1 && last_range_cycle > done_cycles[0],
            "migration resend left before the path write was answered");
      done_cycles.delete();
      done_delay = 6;

      // The first ACK on the new path resends the rest of the window from its ePSN
      check(u_ctx.mem[10'd26].retx.catch_up, "catch_up after the migration");
      send_ctrl(10'd26, OP_ACK, SYN_NONE, 24'd9501, 24'd9501, 16'd100, 1'b0, '0);
      expect_range("catch-up", 10'd26, 1'b0, 1'b1, 24'd9501, 24'd9502, PROMPT_CYCLES, t_exp);
      expect_tag("catch-up", 1'b0, 1'b1, 2'd0);
      settle(PROMPT_CYCLES);
      check(!u_ctx.mem[10'd26].retx.catch_up, "catch_up left set by the first ACK");
      send_ctrl(10'd26, OP_ACK, SYN_NONE, 24'd9503, 24'd9503, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // Credit-blocked QP: probes at expiry, leaves the wheel once credit arrives
    set_qp(10'd15, 1'b0, 24'd400, 24'd400);
    c = u_ctx.mem[10'd15];
    c.db.sq_pi = 16'd3;
    c.sched.sq_ci = 16'd2;
    c.sched.imm_started = 12'd100;
    c.sched_ext.credit_wait = 1'b1;
    u_ctx.mem[10'd15] = c;
    t_ack = now_us();
    send_ctrl(10'd15, OP_ACK, SYN_NONE, 24'd400, 24'd400, 16'd100, 1'b0, '0);
    expect_range("credit probe", 10'd15, 1'b1, 1'b0, 24'd400, 24'd400, (RTO_US + 4) * US_CYCLES, t_exp);
    check(t_exp >= t_ack + RTO_US - LEAD_US && t_exp <= t_ack + RTO_US - LEAD_US + 2,
          $sformatf("probe at %0d us, ACK at %0d us", t_exp, t_ack));
    settle(PROMPT_CYCLES);
    c = u_ctx.mem[10'd15];
    check(c.retx.retry_count == 3'd0 && c.retx.probe_pending, "the first credit probe counted a retry");
    // A credit probe restarts the deadline, so the next one comes RTO_LEAD
    // inside an RTO of it
    t_ack = t_exp;
    expect_range("second credit probe", 10'd15, 1'b1, 1'b0, 24'd400, 24'd400, (RTO_US + 4) * US_CYCLES, t_exp);
    check(t_exp >= t_ack + RTO_US - LEAD_US && t_exp <= t_ack + RTO_US - LEAD_US + 2,
          $sformatf("second probe at %0d us, first at %0d us", t_exp, t_ack));
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd15].retx.retry_count == 3'd1, "a probe after an unanswered one counts no retry");
    wakes.delete();
    paths.delete();
    send_ctrl(10'd15, OP_ACK, SYN_NONE, 24'd400, 24'd400, 16'd101, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(wakes.size() == 1 && u_ctx.mem[10'd15].retx.retry_count == 3'd0, "credit rise wakes the QP");
    check(!u_ctx.mem[10'd15].retx.probe_pending, "an accepted ACK left the probe pending");
    check(paths.size() == 1 && paths[0].progress, "an answered probe is not reported as progress");
    wakes.delete();
    c = u_ctx.mem[10'd15];
    c.sched.imm_started = 12'd100;
    c.sched.sq_ci = 16'd3;
    u_ctx.mem[10'd15] = c;
    settle((RTO_US + 4) * US_CYCLES);
    check(ranges.size() == 0 && !u_ctx.mem[10'd15].retx.on_wheel, "unblocked QP left the wheel");
    paths.delete();

    // No credit left, but the next WR is a plain write: not blocked, no probe
    c = u_ctx.mem[10'd15];
    c.sched.imm_started = 12'd101;
    c.sched.sq_ci = 16'd2;
    c.sched_ext.credit_wait = 1'b0;
    u_ctx.mem[10'd15] = c;
    send_ctrl(10'd15, OP_ACK, SYN_NONE, 24'd400, 24'd400, 16'd101, 1'b0, '0);
    settle((RTO_US + 4) * US_CYCLES);
    check(ranges.size() == 0 && !u_ctx.mem[10'd15].retx.on_wheel,
          "a QP whose next WR is a plain write was kept for credit probes");
    paths.delete();
    wakes.delete();

    // Local loss goes straight to a range
    @(negedge clk);
    loss.qp = 10'd16;
    loss.psn = 24'hFFFFFF;
    loss.npkts = 8'd3;
    loss_valid = 1'b1;
    #1;
    while (!loss_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    loss_valid = 1'b0;
    expect_range("local loss", 10'd16, 1'b0, 1'b0, 24'hFFFFFF, 24'd1, PROMPT_CYCLES, t_exp);

    // RNR NAK: resend from the NAK's ePSN without a retry, queued RTO_LEAD
    // before RNR_DELAY has passed as an expiry is, although the arm has
    // linked the QP at its RTO already
    begin
      int t_nak;
      int t_resend;
      // A microsecond is 16 cycles here, so the bound allows PROMPT_CYCLES
      // for the visit and the range queue on top of the 2 us of the wheel
      set_qp(10'd17, 1'b0, 24'd690, 24'd700);
      send_arm(10'd17);
      settle(PROMPT_CYCLES);
      send_ctrl(10'd17, OP_NAK, SYN_RNR, 24'd690, 24'd695, 16'd100, 1'b0, '0);
      t_nak = int'(now);
      expect_range("RNR resend", 10'd17, 1'b0, 1'b1, 24'd695, 24'd699, (RTO_US + 4) * US_CYCLES, t_exp);
      t_resend = int'(now) - (cycle - last_range_cycle) / TICK_CYCLES;
      check(t_resend >= t_nak + 80 - LEAD_TICKS && t_resend <= t_nak + 80 - LEAD_TICKS + 2 * 8 + PROMPT_CYCLES / TICK_CYCLES,
            $sformatf("RNR resend %0d ticks after the NAK, RNR_DELAY 80", t_resend - t_nak));
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd17];
      check(c.retx.retry_count == 3'd0 && !c.retx.rnr_wait, "RNR resend counted as a retry");
      send_ctrl(10'd17, OP_ACK, SYN_NONE, 24'd700, 24'd700, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
    end

    // An RNR NAK just before the QP's expiry is due, at RTO 40 and 200 us and
    // at RNR_DELAY 10 ticks, each answered with RNR again. RNR_DELAY is below
    // RTO_LEAD, so every resend is queued at once, not at the RTO, and no
    // retry is counted.
    begin
      int t_nak;
      int t_resend;
      cfg.rnr_delay_ticks = 16'd10;
      // A QP of its own for each RTO, because the context is written here
      // while the old one may still be visited
      for (int rto = 40; rto <= 200; rto += 160) begin
        logic [QP_W-1:0] qp;
        qp = (rto == 40) ? 10'd19 : 10'd36;
        set_qp(qp, 1'b0, 24'd800, 24'd804);
        u_ctx.mem[qp].cfg.rto_us = 12'(rto);
        send_arm(qp);
        settle((rto - LEAD_US - 2) * US_CYCLES);
        for (int k = 0; k < 3; k++) begin
          send_ctrl(qp, OP_NAK, SYN_RNR, 24'd800, 24'd801, 16'd100, 1'b0, '0);
          t_nak = int'(now);
          expect_range($sformatf("RTO %0d: RNR resend %0d", rto, k), qp, 1'b0, 1'b1, 24'd801, 24'd803,
                       (rto + 4) * US_CYCLES, t_exp);
          t_resend = int'(now) - (cycle - last_range_cycle) / TICK_CYCLES;
          check(t_resend >= t_nak && t_resend <= t_nak + 2 * 8 + PROMPT_CYCLES / TICK_CYCLES,
                $sformatf("RTO %0d: RNR resend %0d came %0d ticks after the NAK, RNR_DELAY 10", rto, k,
                          t_resend - t_nak));
          settle(PROMPT_CYCLES);
          check(u_ctx.mem[qp].retx.retry_count == 3'd0, "RNR resend counted a retry");
        end
        send_ctrl(qp, OP_ACK, SYN_NONE, 24'd804, 24'd804, 16'd100, 1'b0, '0);
        settle(PROMPT_CYCLES);
        check(ranges.size() == 0, "range after the RNR resends were acknowledged");
      end
      cfg.rnr_delay_ticks = 16'd80;
      // The QPs stay orphans, visited every microsecond, until the walk
      // reaches their old links. At 16 cycles a microsecond those visits
      // would crowd out the local losses of the tests below.
      settle(260 * US_CYCLES);
      frees.delete();
      ackeds.delete();
      wakes.delete();
      paths.delete();
    end

    // Expiries under pause wait unchanged on the priority's list. At XON they
    // are taken at once, oldest first, and the late deadline moves to an RTO
    // after the expiry. A pause of another priority changes nothing.
    begin
      int d0;
      int d1;
      int t_xon;
      int expiries_before;
      send_ctrl(10'd17, OP_ACK, SYN_NONE, 24'd700, 24'd700, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      frees.delete();
      wakes.delete();
      paths.delete();
      set_qp(10'd19, 1'b0, 24'd800, 24'd810);
      set_qp(10'd21, 1'b0, 24'd850, 24'd852);
      c = u_ctx.mem[10'd19];
      c.cfg.prio = 3'd5;
      u_ctx.mem[10'd19] = c;
      c = u_ctx.mem[10'd21];
      c.cfg.prio = 3'd5;
      u_ctx.mem[10'd21] = c;
      @(negedge clk);
      xoff = 8'b0010_0000;
      send_arm(10'd19);
      settle(2 * US_CYCLES);
      send_arm(10'd21);
      settle(PROMPT_CYCLES);
      d0 = int'(u_ctx.mem[10'd19].retx.rto_deadline);
      expiries_before = expiries;
      settle((2 * RTO_US + RTO_US / 2) * US_CYCLES);
      c = u_ctx.mem[10'd19];
      d1 = int'(c.retx.rto_deadline);
      check(ranges.size() == 0, "range sent while the priority is paused");
      check(c.retx.retry_count == 3'd0 && expiries == expiries_before,
            $sformatf("paused expiry counted: retry %0d, %0d expiries", c.retx.retry_count, expiries - expiries_before));
      check(c.retx.on_wheel && d1 == d0, $sformatf("deadline moved from %0d to %0d us under pause", d0, d1));
      check(paths.size() == 0 && errs.size() == 0, "path event while paused");
      // XON is set at the start of a microsecond, so the check below does not
      // depend on where in the microsecond the test happens to be.
      do @(negedge clk); while (now[2:0] != 3'd0);
      xoff = 8'b1101_1111;
      t_xon = now_us();
      expect_range("expiry after the pause", 10'd19, 1'b0, 1'b0, 24'd800, 24'd809, 2 * US_CYCLES, t_exp);
      check(t_exp <= t_xon + 1, $sformatf("expiry at %0d us, XON at %0d us", t_exp, t_xon));
      expect_range("second QP after the pause", 10'd21, 1'b0, 1'b0, 24'd850, 24'd851, 2 * US_CYCLES, t_exp);
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd19];
      check(c.retx.retry_count == 3'd1 && expiries == expiries_before + 2, "expiry after the pause counts a retry");
      check(((int'(c.retx.rto_deadline) - (t_xon + RTO_US * 3 / 4)) & 16'h3FFF) <= 2,
            $sformatf("deadline %0d us after an expiry at XON %0d us", c.retx.rto_deadline, t_xon));
      xoff = '0;
      send_ctrl(10'd19, OP_ACK, SYN_NONE, 24'd810, 24'd810, 16'd100, 1'b0, '0);
      send_ctrl(10'd21, OP_ACK, SYN_NONE, 24'd852, 24'd852, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // A full range queue: three QPs due in one bucket wait without a retry
    // and resend once there is room; a wait past half an RTO still counts
    // nothing until the resend goes.
    begin
      int d0;
      int expiries_before;
      range_hold = 1'b1;
      set_qp(10'd40, 1'b0, 24'd100, 24'd102);
      set_qp(10'd41, 1'b0, 24'd200, 24'd202);
      set_qp(10'd42, 1'b0, 24'd300, 24'd302);
      send_arm(10'd40);
      send_arm(10'd41);
      send_arm(10'd42);
      for (int i = 0; i < 8; i++) begin
        send_loss(10'd16, 24'(i * 16), 8'd1);
      end
      d0 = int'(u_ctx.mem[10'd41].retx.rto_deadline);
      expiries_before = expiries;
      settle((RTO_US + 4) * US_CYCLES);
      check(ranges.size() == 0, "range left a held queue");
      check(u_ctx.mem[10'd40].retx.retry_count == 3'd0 && u_ctx.mem[10'd41].retx.retry_count == 3'd0
            && u_ctx.mem[10'd42].retx.retry_count == 3'd0 && expiries == expiries_before,
            "a visit that found the range queue full counted a retry");
      check(int'(u_ctx.mem[10'd41].retx.rto_deadline) == d0, "a waiting visit moved its deadline");
      range_hold = 1'b0;
      for (int i = 0; i < 8; i++) begin
        expect_range("queued local loss", 10'd16, 1'b0, 1'b0, 24'(i * 16), 24'(i * 16), 4 * US_CYCLES, t_exp);
      end
      // Bucket order is free, so the three resends are matched by QP
      begin
        logic [2:0] seen;
        seen = '0;
        for (int i = 0; i < 3; i++) begin
          int k;
          loss_range_t r;
          for (int w = 0; w < 4 * US_CYCLES && ranges.size() == 0; w++) begin
            @(posedge clk);
          end
          if (ranges.size() > 0) begin
            r = ranges.pop_front();
            void'(range_us.pop_front());
            void'(range_cycles.pop_front());
            k = int'(r.qp) - 40;
            if (k >= 0 && k < 3 && !r.probe && r.psn_lo == 24'(100 * (k + 1)) && r.psn_hi == 24'(100 * (k + 1) + 1)) begin
              seen[k] = 1'b1;
            end
          end
        end
        check(seen == 3'b111, $sformatf("resends after the wait for QPs 40 to 42: %b", seen));
      end
      settle(PROMPT_CYCLES);
      check(u_ctx.mem[10'd41].retx.retry_count == 3'd1 && expiries == expiries_before + 3,
            "the resend after the wait counted no retry");
      for (int i = 0; i < 3; i++) begin
        send_ctrl(10'(40 + i), OP_ACK, SYN_NONE, 24'(100 * (i + 1) + 2), 24'(100 * (i + 1) + 2), 16'd100, 1'b0, '0);
      end
      settle(PROMPT_CYCLES);

      // Past half an RTO nothing is counted either. The resend goes once
      // there is room, and the late expiry moves the deadline to now plus RTO.
      range_hold = 1'b1;
      set_qp(10'd43, 1'b0, 24'd400, 24'd402);
      send_arm(10'd43);
      for (int i = 0; i < 8; i++) begin
        send_loss(10'd16, 24'(i * 16), 8'd1);
      end
      d0 = int'(u_ctx.mem[10'd43].retx.rto_deadline);
      expiries_before = expiries;
      settle((RTO_US + RTO_US / 2 + 4) * US_CYCLES);
      c = u_ctx.mem[10'd43];
      check(c.retx.retry_count == 3'd0 && int'(c.retx.rto_deadline) == d0 && expiries == expiries_before,
            $sformatf("long wait: retry %0d, deadline %0d after %0d, %0d expiries", c.retx.retry_count,
                      c.retx.rto_deadline, d0, expiries - expiries_before));
      range_hold = 1'b0;
      for (int i = 0; i < 8; i++) begin
        expect_range("queued local loss", 10'd16, 1'b0, 1'b0, 24'(i * 16), 24'(i * 16), 4 * US_CYCLES, t_exp);
      end
      expect_range("resend after a long wait", 10'd43, 1'b0, 1'b0, 24'd400, 24'd401, 4 * US_CYCLES, t_exp);
      settle(PROMPT_CYCLES);
      c = u_ctx.mem[10'd43];
      check(c.retx.retry_count == 3'd1 && expiries == expiries_before + 1,
            $sformatf("the resend after a long wait counted retry %0d, %0d expiries", c.retx.retry_count,
                      expiries - expiries_before));
      check(((int'(c.retx.rto_deadline) - t_exp) & 16'h3FFF) >= RTO_US * 3 / 4 - 1
            && ((int'(c.retx.rto_deadline) - t_exp) & 16'h3FFF) <= RTO_US * 3 / 4 + 1,
            $sformatf("late expiry at %0d us moved the deadline to %0d", t_exp, c.retx.rto_deadline));
      send_ctrl(10'd43, OP_ACK, SYN_NONE, 24'd402, 24'd402, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // A resend that the scheduler set aside goes into the range queue as it
    // came, on its own path
    send_aside(10'd16, 24'd900, 24'd903, 1'b0, 2'd1);
    expect_range("set-aside resend", 10'd16, 1'b0, 1'b0, 24'd900, 24'd903, PROMPT_CYCLES, t_exp);
    expect_tag("set-aside resend", 1'b0, 1'b1, 2'd1);
    send_aside(10'd16, 24'd950, 24'd950, 1'b1, 2'd0);
    expect_range("set-aside probe", 10'd16, 1'b1, 1'b0, 24'd950, 24'd950, PROMPT_CYCLES, t_exp);

    // One the scheduler dropped for a full table moves the mark back to its
    // PSN and queues nothing; a dropped probe is no longer pending
    set_qp(10'd46, 1'b0, 24'd700, 24'd720);
    c = u_ctx.mem[10'd46];
    c.retx.mark_offset = 9'd12;
    c.retx.probe_pending = 1'b1;
    u_ctx.mem[10'd46] = c;
    send_aside(10'd46, 24'd705, 24'd705, 1'b0, 2'd0, 1'b1);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd46].retx.mark_offset == 9'd5, $sformatf("dropped resend left the mark at %0d",
                                                              u_ctx.mem[10'd46].retx.mark_offset));
    send_aside(10'd46, 24'd715, 24'd715, 1'b0, 2'd0, 1'b1);
    send_aside(10'd46, 24'd690, 24'd690, 1'b0, 2'd0, 1'b1);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd46].retx.mark_offset == 9'd5 && u_ctx.mem[10'd46].retx.probe_pending,
          "a dropped resend above the mark or below acked_psn moved it");
    send_aside(10'd46, 24'd720, 24'd720, 1'b1, 2'd0, 1'b1);
    settle(PROMPT_CYCLES);
    check(!u_ctx.mem[10'd46].retx.probe_pending && ranges.size() == 0,
          "a dropped probe left probe_pending set, or a drop queued a range");
    u_ctx.mem[10'd46] = '0;

    // An expiry whose QP still has a set-aside resend to go sends nothing and
    // counts no retry, and its deadline moves on by RTO
    begin
      int d_held;
      int expiries_held;
      set_qp(10'd47, 1'b0, 24'd800, 24'd802);
      send_arm(10'd47);
      settle(PROMPT_CYCLES);
      d_held = int'(u_ctx.mem[10'd47].retx.rto_deadline);
      aside_hit_qp = 10'd47;
      aside_hit_on = 1'b1;
      expiries_held = expiries;
      settle((RTO_US + 2) * US_CYCLES);
      c = u_ctx.mem[10'd47];
      check(ranges.size() == 0 && c.retx.retry_count == 3'd0 && expiries == expiries_held
            && int'(c.retx.rto_deadline) == ((d_held + RTO_US) & 16'h3FFF),
            $sformatf("expiry with a set-aside resend: %0d ranges, retry %0d, deadline %0d after %0d",
                      ranges.size(), c.retx.retry_count, c.retx.rto_deadline, d_held));
      aside_hit_on = 1'b0;
      expect_range("expiry after the set-aside resend went", 10'd47, 1'b0, 1'b0, 24'd800, 24'd801,
                   (RTO_US + 4) * US_CYCLES, t_exp);
      send_ctrl(10'd47, OP_ACK, SYN_NONE, 24'd802, 24'd802, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      frees.delete();
      wakes.delete();
      paths.delete();
    end

    // A QP reset and opened again while its old link is still in a bucket
    // 200 us out: the new arm's link is dropped, which would trip
    // a_linked_once in the wheel, and the QP is visited as an orphan once a
    // microsecond, so its expiry comes at the new RTO.
    set_qp(10'd45, 1'b0, 24'd600, 24'd602);
    c = u_ctx.mem[10'd45];
    c.cfg.rto_us = 12'd200;
    u_ctx.mem[10'd45] = c;
    send_arm(10'd45);
    settle(2 * US_CYCLES);
    set_qp(10'd45, 1'b0, 24'd600, 24'd602);
    send_arm(10'd45);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd45].retx.on_wheel, "QP opened again is on the wheel");
    expect_range("expiry of a QP opened again", 10'd45, 1'b0, 1'b0, 24'd600, 24'd601, (RTO_US + 4) * US_CYCLES, t_exp);
    send_ctrl(10'd45, OP_ACK, SYN_NONE, 24'd602, 24'd602, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    frees.delete();
    wakes.delete();
    paths.delete();

    // Old PSNs all received but not yet acknowledged, a young job behind
    // them: a probe and a retry, not a young verdict
    set_qp(10'd44, 1'b0, 24'd500, 24'd510);
    send_arm(10'd44);
    send_ctrl(10'd44, OP_ACK, SYN_NONE, 24'd500, 24'd505, 16'd100, 1'b0, '0);
    settle((RTO_US - RTO_US / 2 + 2) * US_CYCLES);
    set_last_job(10'd44, 5);
    expect_range("old PSNs received, young job outstanding", 10'd44, 1'b1, 1'b0, 24'd510, 24'd510,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd44].retx.retry_count == 3'd1,
          "received old PSNs with a young job behind took a young verdict");
    send_ctrl(10'd44, OP_ACK, SYN_NONE, 24'd510, 24'd510, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    frees.delete();
    wakes.delete();
    paths.delete();

    // Go-back-N: the first expiry goes back over everything, the unanswered
    // one after it resends the packet at ePSN only
    set_qp(10'd28, 1'b1, 24'd7200, 24'd7220);
    send_arm(10'd28);
    expect_range("go-back-N expiry 1", 10'd28, 1'b0, 1'b1, 24'd7200, 24'd7219, (RTO_US + 4) * US_CYCLES, t_exp);
    expect_range("go-back-N expiry 2", 10'd28, 1'b0, 1'b1, 24'd7200, 24'd7200, (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    send_ctrl(10'd28, OP_ACK, SYN_NONE, 24'd7220, 24'd7220, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    frees.delete();
    wakes.delete();
    paths.delete();

    // Everything received but the ACK lost: the first ACK after the
    // migration finds ePSN at next_psn and resends nothing
    set_qp(10'd29, 1'b0, 24'd9700, 24'd9704);
    c = u_ctx.mem[10'd29];
    c.cfg.retry_limit = 3'd0;
    u_ctx.mem[10'd29] = c;
    send_arm(10'd29);
    expect_range("migration with everything received", 10'd29, 1'b0, 1'b1, 24'd9700, 24'd9700,
                 (RTO_US + 4) * US_CYCLES, t_exp);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd29].retx.catch_up && u_ctx.mem[10'd29].retx.retry_count == 3'd0,
          "catch_up set and retry count cleared by the migration");
    send_ctrl(10'd29, OP_ACK, SYN_NONE, 24'd9704, 24'd9704, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    check(ranges.size() == 0, "range from a catch-up ACK with ePSN at next_psn");
    check(!u_ctx.mem[10'd29].retx.catch_up, "catch_up left set");
    frees.delete();
    wakes.delete();
    paths.delete();

    // A paused priority holds ordinary expiries but not the migrating one
    set_qp(10'd30, 1'b0, 24'd9800, 24'd9802);
    c = u_ctx.mem[10'd30];
    c.cfg.retry_limit = 3'd0;
    u_ctx.mem[10'd30] = c;
    send_arm(10'd30);
    xoff = '1;
    expect_range("migration under pause", 10'd30, 1'b0, 1'b1, 24'd9800, 24'd9800, (RTO_US + 4) * US_CYCLES, t_exp);
    expect_tag("migration under pause", 1'b1, 1'b0, 2'd0);
    xoff = '0;
    settle(PROMPT_CYCLES);
    send_ctrl(10'd30, OP_ACK, SYN_NONE, 24'd9802, 24'd9802, 16'd100, 1'b0, '0);
    settle(PROMPT_CYCLES);
    frees.delete();
    wakes.delete();
    paths.delete();

    // Frees held back by the in-flight tracker do not hold back ACKs. While
    // the free port is held, 40 QPs take an ACK each (QP 100 two), and every
    // context and acknowledged PSN is updated at once. Then each QP gets
    // exactly one free.
    begin
      int t_start;
      logic [QP_W-1:0] seen [$];
      free_hold = 1'b1;
      settle(4);
      frees.delete();
      ackeds.delete();
      // Every ACK leaves nothing outstanding but QP 100's first, so no
      // expiry comes while the test runs
      for (int i = 0; i < 40; i++) begin
        set_qp(10'(100 + 23 * i), 1'b0, 24'd50, 24'd60);
      end
      t_start = cycle;
      send_ctrl(10'd100, OP_ACK, SYN_NONE, 24'd55, 24'd55, 16'd100, 1'b0, '0);
      for (int i = 0; i < 40; i++) begin
        send_ctrl(10'(100 + 23 * i), OP_ACK, SYN_NONE, 24'd60, 24'd60, 16'd100, 1'b0, '0);
      end
      settle(PROMPT_CYCLES);
      check(cycle - t_start < 41 * 40, $sformatf("41 ACKs took %0d cycles with frees held", cycle - t_start));
      check(frees.size() <= 1 && ackeds.size() == 41,
            $sformatf("frees held: %0d frees, %0d acknowledged PSNs", frees.size(), ackeds.size()));
      for (int i = 0; i < 40; i++) begin
        check(u_ctx.mem[10'(100 + 23 * i)].retx.acked_psn == 24'd60,
              $sformatf("QP %0d not updated while frees were held", 100 + 23 * i));
      end
      free_hold = 1'b0;
      settle(200);
      check(frees.size() == 40, $sformatf("%0d frees for 40 QPs", frees.size()));
      foreach (frees[i]) begin
        check(((int'(frees[i]) - 100) % 23 == 0) && (int'(frees[i]) >= 100) && (int'(frees[i]) < 100 + 23 * 40),
              $sformatf("free of QP %0d, which took no ACK", frees[i]));
        foreach (seen[j]) begin
          check(seen[j] != frees[i], $sformatf("two frees for QP %0d", frees[i]));
        end
        seen.push_back(frees[i]);
      end
      for (int i = 0; i < 40; i++) begin
        u_ctx.mem[10'(100 + 23 * i)] = '0;
      end
      frees.delete();
      ackeds.delete();
      wakes.delete();
      paths.delete();
    end

    // Frees take turns: QPs 60, 61 and 900 wait, the first one freed is
    // acknowledged again, and the other two go before its second free. A
    // fixed priority would free 60 first and again ahead of 61.
    begin
      free_hold = 1'b1;
      settle(4);
      set_qp(10'd60, 1'b0, 24'd50, 24'd60);
      set_qp(10'd61, 1'b0, 24'd50, 24'd60);
      set_qp(10'd900, 1'b0, 24'd50, 24'd60);
      send_ctrl(10'd60, OP_ACK, SYN_NONE, 24'd52, 24'd52, 16'd100, 1'b0, '0);
      send_ctrl(10'd61, OP_ACK, SYN_NONE, 24'd52, 24'd52, 16'd100, 1'b0, '0);
      send_ctrl(10'd900, OP_ACK, SYN_NONE, 24'd52, 24'd52, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      free_one = 1'b1;
      free_hold = 1'b0;
      while (frees.size() == 0) @(posedge clk);
      free_one = 1'b0;
      fq = frees.pop_front();
      check(fq == 10'd60 || fq == 10'd61 || fq == 10'd900, $sformatf("first free of QP %0d", fq));
      send_ctrl(fq, OP_ACK, SYN_NONE, 24'd60, 24'd60, 16'd100, 1'b0, '0);
      settle(PROMPT_CYCLES);
      free_hold = 1'b0;
      settle(100);
      check(frees.size() == 3 && frees[2] == fq && frees[0] != fq && frees[1] != fq && frees[0] != frees[1],
            $sformatf("round robin after QP %0d: %0d frees, the last of QP %0d", fq, frees.size(),
                      (frees.size() > 0) ? frees[frees.size() - 1] : 0));
      for (int i = 0; i < 3; i++) begin
        send_ctrl((i == 0) ? 10'd60 : (i == 1) ? 10'd61 : 10'd900, OP_ACK, SYN_NONE, 24'd60, 24'd60, 16'd100, 1'b0,
                  '0);
      end
      settle(PROMPT_CYCLES);
      check(ranges.size() == 0, "range during the round robin test");
      frees.delete();
      ackeds.delete();
      wakes.delete();
      paths.delete();
    end

    // ACK fence: raised while an ACK waits in the intake, it ends only once
    // that ACK is written back, and at once when no ACK waits.
    begin
      int waited;
      set_qp(10'd62, 1'b0, 24'd50, 24'd60);
      fork
        send_ctrl(10'd62, OP_ACK, SYN_NONE, 24'd57, 24'd57, 16'd100, 1'b0, '0);
        begin
          @(posedge clk iff (ctrl_valid && ctrl_ready));
          fence_valid = 1'b1;
        end
      join
      waited = 0;
      while (!fence_done && waited < PROMPT_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      check(fence_done && u_ctx.mem[10'd62].retx.acked_psn == 24'd57,
            $sformatf("fence done %0d with acked_psn %0d", fence_done, u_ctx.mem[10'd62].retx.acked_psn));
      fence_valid = 1'b0;
      settle(4);
      check(!fence_done, "fence done without a fence");
      fence_valid = 1'b1;
      settle(4);
      check(fence_done, "fence with no ACK waiting did not end at once");
      fence_valid = 1'b0;
      settle(PROMPT_CYCLES);
      u_ctx.mem[10'd62] = '0;
      frees.delete();
      ackeds.delete();
      wakes.delete();
      paths.delete();
    end

    // Long and short RTOs: the expiry comes RTO_LEAD before the deadline and
    // moves it by exactly RTO. At RTO 520 us the send is 517 us old at the
    // expiry, which its 12-bit stamp shows as 5 us. At RTO 1 us the expiry
    // comes at once and then every microsecond, so only its first is timed.
    begin
      int d_arm;
      int t_arm;
      logic [QP_W-1:0] qp;
      foreach (rtos[i]) begin
        qp = 10'(63 + i);
        set_qp(qp, 1'b0, 24'd50, 24'd54);
        u_ctx.mem[qp].cfg.rto_us = 12'(rtos[i]);
        set_last_job(qp, 4);
        t_arm = now_us();
        send_arm(qp);
        settle((rtos[i] == 1) ? 2 : PROMPT_CYCLES);
        d_arm = (rtos[i] == 1) ? t_arm + 1 : int'(u_ctx.mem[qp].retx.rto_deadline);
        expect_range($sformatf("RTO %0d first expiry", rtos[i]), qp, 1'b0, 1'b0, 24'd50, 24'd53,
                     (rtos[i] + 4) * US_CYCLES, t_exp);
        check(((t_exp - (d_arm - ((rtos[i] > LEAD_US) ? LEAD_US : rtos[i]))) & 16'h3FFF) <= 3,
              $sformatf("RTO %0d: expiry at %0d us, deadline %0d us", rtos[i], t_exp, d_arm));
        if (rtos[i] != 1) begin
          settle(PROMPT_CYCLES);
          c = u_ctx.mem[qp];
          check(c.retx.retry_count == 3'd1 && (int'(c.retx.rto_deadline) == ((d_arm + rtos[i]) & 16'h3FFF)),
                $sformatf("RTO %0d: retry %0d, deadline %0d after %0d", rtos[i], c.retx.retry_count,
                          c.retx.rto_deadline, d_arm));
        end
        if (rtos[i] == 520) begin
          expect_range("RTO 520 second expiry", qp, 1'b0, 1'b0, 24'd50, 24'd50, (rtos[i] + 4) * US_CYCLES, t_exp);
          check(((t_exp - (d_arm + 520 - LEAD_US)) & 16'h3FFF) <= 2,
                $sformatf("RTO 520: second expiry at %0d us, first deadline %0d us", t_exp, d_arm));
        end
        send_ctrl(qp, OP_ACK, SYN_NONE, 24'd54, 24'd54, 16'd100, 1'b0, '0);
        settle(PROMPT_CYCLES);
        if (rtos[i] == 1) begin
          ranges.delete();
          range_us.delete();
          range_cycles.delete();
          paths.delete();
          done_cycles.delete();
          settle(PROMPT_CYCLES);
        end
        check(ranges.size() == 0, $sformatf("RTO %0d: range after the ACK", rtos[i]));
        frees.delete();
        ackeds.delete();
        wakes.delete();
        paths.delete();
      end
    end

    // A QP out of RTS is not touched
    frees.delete();
    wakes.delete();
    paths.delete();
    c = '0;
    c.db.state = QPS_RESET;
    u_ctx.mem[10'd18] = c;
    send_ctrl(10'd18, OP_ACK, SYN_NONE, 24'd5, 24'd5, 16'd1, 1'b0, '0);
    send_arm(10'd18);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd18] == c, "context of a QP in RESET changed");
    check(frees.size() == 0 && ackeds.size() == 0 && wakes.size() == 0 && paths.size() == 0,
          $sformatf("QP in RESET gave %0d frees, %0d wakes, %0d path events", frees.size(), wakes.size(),
                    paths.size()));

    // A QP in ERROR takes no ACK or arm, so flushed WRs are not freed twice
    ackeds.delete();
    set_qp(10'd31, 1'b0, 24'd300, 24'd310);
    u_ctx.mem[10'd31].db.state = QPS_ERROR;
    c = u_ctx.mem[10'd31];
    send_ctrl(10'd31, OP_ACK, SYN_NONE, 24'd305, 24'd305, 16'd100, 1'b0, '0);
    send_arm(10'd31);
    settle(PROMPT_CYCLES);
    check(u_ctx.mem[10'd31] == c, "context of a QP in ERROR changed by an ACK or arm");
    check(frees.size() == 0 && ackeds.size() == 0 && wakes.size() == 0 && paths.size() == 0,
          $sformatf("QP in ERROR gave %0d frees, %0d wakes, %0d path events", frees.size(), wakes.size(),
                    paths.size()));

    settle(PROMPT_CYCLES);
    check(ranges.size() == 0 && errs.size() == 0, "unexpected outputs at the end");
    errors += ctx_errors;
    if (errors == 0 && checks > 40) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
