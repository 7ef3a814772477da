// In-flight tracker test: appends, frees, loss ranges and flushes against a reference list per QP
module tb_tsh_inflight;
  import tsh_pkg::*;

  localparam int TEST_QPS = 6;
  localparam int WRS_PER_QP = 150;
  localparam int WATCHDOG_CYCLES = 400000;

  logic i_clk;
  logic i_rst_n;

  logic ctx_req_valid;
  logic ctx_req_ready;
  ctx_req_t ctx_req;
  logic ctx_rsp_valid;
  ctx_t ctx_rsp_data;
  logic ctx_wr_valid;
  logic ctx_wr_ready;
  ctx_wr_t ctx_wr;
  logic append_valid;
  logic [APPEND_COUNT_W-1:0] append_queued;
  logic append_ready;
  append_req_t append;
  logic free_valid;
  logic free_ready;
  logic [QP_W-1:0] free_qp;
  logic range_valid;
  logic range_ready;
  loss_range_t range;
  logic piece_valid;
  logic piece_ready;
  retx_piece_t piece;
  logic cmpl_valid;
  logic cmpl_ready;
  send_cmpl_t cmpl;
  logic flush_valid;
  logic flush_ready;
  err_req_t flush;
  cnt_vec_t cnt;

  tsh_inflight u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .i_append_valid(append_valid),
    .o_append_ready(append_ready),
    .i_append(append),
    .i_append_queued(append_queued),
    .i_free_valid(free_valid),
    .o_free_ready(free_ready),
    .i_free_qp(free_qp),
    .i_range_valid(range_valid),
    .o_range_ready(range_ready),
    .i_range(range),
    .o_piece_valid(piece_valid),
    .i_piece_ready(piece_ready),
    .o_piece(piece),
    .o_send_cmpl_valid(cmpl_valid),
    .i_send_cmpl_ready(cmpl_ready),
    .o_send_cmpl(cmpl),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush(flush),
    .o_cnt(cnt)
  );

  int cycle;
  int errors;
  int checks;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bit serial_le(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    logic [PSN_W-1:0] d;
    d = b - a;
    return !d[PSN_W-1];
  endfunction

  // Context model: behavioral array, one port, random latency
  ctx_t ctx_mem [NUM_QP];
  bit locked [NUM_QP];
  int lock_cycle;
  typedef struct {
    ctx_req_t req;
    int due;
  } ctx_pending_t;
  ctx_pending_t ctx_q[$];
  int locked_qp;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_req_ready <= 1'b0;
      ctx_rsp_valid <= 1'b0;
      ctx_wr_ready <= 1'b0;
      ctx_q.delete();
      locked_qp = -1;
    end else begin
      ctx_rsp_valid <= 1'b0;
      if (ctx_req_valid && ctx_req_ready) begin
        ctx_pending_t p;
        p.req = ctx_req;
        p.due = cycle + $urandom_range(2, 8);
        ctx_q.push_back(p);
      end
      ctx_req_ready <= ($urandom_range(0, 3) != 0);
      if (ctx_q.size() > 0 && ctx_q[0].due <= cycle && !ctx_rsp_valid) begin
        ctx_pending_t p;
        p = ctx_q.pop_front();
        ctx_rsp_valid <= 1'b1;
        ctx_rsp_data <= ctx_mem[p.req.qp];
        if (p.req.lock) begin
          check(locked_qp < 0, "one lock at a time");
          locked[p.req.qp] = 1'b1;
          locked_qp = int'(p.req.qp);
          lock_cycle = cycle;
        end
      end
      if (ctx_wr_valid && ctx_wr_ready) begin
        check(locked_qp == int'(ctx_wr.qp), "write-back of the locked QP");
        check((ctx_wr.mask & ~CTX_MASK_INFLIGHT) == '0, "write-back touches the in-flight group only");
        check(cycle - lock_cycle <= 9, "lock returned within 8 cycles");
        for (int b = 0; b < CTX_BYTES; b++) begin
          if (ctx_wr.mask[b]) begin
            ctx_mem[ctx_wr.qp][8*b+:8] = ctx_wr.data[8*b+:8];
          end
        end
        locked[ctx_wr.qp] = 1'b0;
        locked_qp = -1;
      end
      ctx_wr_ready <= 1'b1;
    end
  end

  // Changes made by other units, applied only while the QP is unlocked
  task automatic wait_unlocked(input int qp);
    @(negedge i_clk);
    while (locked[qp]) @(negedge i_clk);
  endtask

  // Reference model
  typedef struct {
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] end_psn;
    logic imm;
    logic [SQ_IDX_W-1:0] sq_idx;
    bit started;
  } wr_t;

  wr_t ref_wrs [TEST_QPS][$];
  logic [SQ_IDX_W-1:0] ref_done [TEST_QPS];
  logic [SQ_IDX_W-1:0] ref_next_idx [TEST_QPS];
  logic [PSN_W-1:0] next_psn [TEST_QPS];
  logic [PSN_W-1:0] acked [TEST_QPS];
  status_e flush_status [TEST_QPS];
  bit flushing [TEST_QPS];
  bit flush_first [TEST_QPS];
  int completions;

  function automatic int qp_index(input logic [QP_W-1:0] qp);
    return int'(qp) / 37;
  endfunction

  function automatic logic [QP_W-1:0] qp_of(input int q);
    return QP_W'(q * 37);
  endfunction

  // Completion checker
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmpl_ready <= 1'b0;
    end else begin
      if (cmpl_valid && cmpl_ready) begin
        int q;
        q = qp_index(cmpl.qp);
        completions++;
        if (q >= TEST_QPS || ref_wrs[q].size() == 0) begin
          check(1'b0, $sformatf("completion for qp %0d with nothing in flight", cmpl.qp));
        end else begin
          wr_t w;
          w = ref_wrs[q].pop_front();
          check(cmpl.sq_idx == w.sq_idx && cmpl.sq_idx == ref_done[q],
                $sformatf("qp %0d completes sq %0d, expected %0d", cmpl.qp, cmpl.sq_idx, w.sq_idx));
          check(cmpl.imm == w.imm, "immediate flag of the WR");
          // A flush completes a WR that acked_psn covers with success, and
          // gives the error status to the first one it does not cover
          if (flushing[q] && w.started && serial_le(w.end_psn, acked[q])) begin
            check(cmpl.status == ST_OK, $sformatf("qp %0d WR %0d acknowledged before the flush has status %0d",
                                                  cmpl.qp, w.sq_idx, cmpl.status));
          end else if (flushing[q]) begin
            check(cmpl.status == (flush_first[q] ? flush_status[q] : ST_FLUSHED),
                  $sformatf("qp %0d WR %0d flush status %0d", cmpl.qp, w.sq_idx, cmpl.status));
            flush_first[q] = 1'b0;
          end else begin
            check(cmpl.status == ST_OK, "status OK on acknowledgment");
            check(serial_le(w.end_psn, acked[q]),
                  $sformatf("qp %0d WR %0d completed before it was acknowledged", cmpl.qp, w.sq_idx));
          end
          ref_done[q] = ref_done[q] + 1'b1;
        end
      end
      cmpl_ready <= ($urandom_range(0, 9) < 7);
    end
  end

  // Appends, frees and ranges are driven through mailboxes
  // Appends keep their order; some are released late, after their WR has been sent
  append_req_t append_q[$];
  int append_due_q[$];
  logic [QP_W-1:0] free_q[$];
  loss_range_t range_q[$];
  retx_piece_t exp_piece_q[$];
  retx_piece_t exp_urgent_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_valid <= 1'b0;
      append_queued <= '0;
      free_valid <= 1'b0;
      range_valid <= 1'b0;
    end else begin
      if (append_valid && append_ready) begin
        void'(append_q.pop_front());
        void'(append_due_q.pop_front());
        append_valid <= 1'b0;
      end
      if ((!append_valid || append_ready) && append_q.size() > 0 && append_due_q[0] <= cycle
          && $urandom_range(0, 2) == 0) begin
        append_valid <= 1'b1;
        append <= append_q[0];
      end
      // The scheduler's append queue, as the tracker sees its count
      append_queued <= APPEND_COUNT_W'((append_q.size() > APPEND_DEPTH) ? APPEND_DEPTH : append_q.size());
      if (free_valid && free_ready) begin
        void'(free_q.pop_front());
        free_valid <= 1'b0;
      end
      if ((!free_valid || free_ready) && free_q.size() > 0 && $urandom_range(0, 2) == 0) begin
        free_valid <= 1'b1;
        free_qp <= free_q[0];
      end
      if (range_valid && range_ready) begin
        void'(range_q.pop_front());
        range_valid <= 1'b0;
      end
      if ((!range_valid || range_ready) && range_q.size() > 0) begin
        range_valid <= 1'b1;
        range <= range_q[0];
      end
    end
  end

  // Piece checker. Urgent pieces may pass ordinary ones, so each kind keeps
  // its own order.
  int pieces;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_ready <= 1'b0;
    end else begin
      if (piece_valid && piece_ready) begin
        pieces++;
        if ((piece.urgent ? exp_urgent_q.size() : exp_piece_q.size()) == 0) begin
          check(1'b0, "piece not expected");
        end else begin
          retx_piece_t e;
          e = piece.urgent ? exp_urgent_q.pop_front() : exp_piece_q.pop_front();
          check(piece == e, $sformatf("piece qp %0d sq %0d psn %h n %0d, expected sq %0d psn %h n %0d",
                                      piece.qp, piece.sq_idx, piece.psn, piece.npkts,
                                      e.sq_idx, e.psn, e.npkts));
        end
      end
      piece_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // One QP's sender: WRs start, finish and are acknowledged in random steps
  task automatic run_qp(input int q);
    for (int n = 0; n < WRS_PER_QP; n++) begin
      wr_t w;
      int npkts;
      logic [PSN_W-1:0] start;
      append_req_t a;
      npkts = $urandom_range(1, 5);
      while ((next_psn[q] - acked[q]) > 200) begin
        repeat ($urandom_range(1, 20)) @(posedge i_clk);
        ack_some(q);
      end
      start = next_psn[q];
      w.psn = start;
      w.end_psn = start + PSN_W'(npkts);
      w.imm = ($urandom_range(0, 2) == 0);
      w.sq_idx = ref_next_idx[q];
      w.started = 1'b1;
      ref_next_idx[q] = ref_next_idx[q] + 1'b1;
      ref_wrs[q].push_back(w);

      // WR starts: the scheduler's fields move first, the append follows
      wait_unlocked(q);
      ctx_mem[qp_of(q)].sched.wr_active = 1'b1;
      ctx_mem[qp_of(q)].sched.wr_psn = start;
      ctx_mem[qp_of(q)].sched.next_psn = start + 1'b1;
      next_psn[q] = start + 1'b1;
      a.qp = qp_of(q);
      a.psn = start;
      a.imm = w.imm;
      append_q.push_back(a);
      append_due_q.push_back(($urandom_range(0, 3) == 0) ? cycle + $urandom_range(5, 60) : cycle);
      repeat ($urandom_range(0, 10)) @(posedge i_clk);

      // WR ends
      wait_unlocked(q);
      ctx_mem[qp_of(q)].sched.next_psn = w.end_psn;
      ctx_mem[qp_of(q)].sched.wr_active = 1'b0;
      next_psn[q] = w.end_psn;
      if ($urandom_range(0, 2) == 0) ack_some(q);
      repeat ($urandom_range(0, 10)) @(posedge i_clk);
    end
  endtask

  task automatic ack_some(input int q);
    logic [PSN_W-1:0] span;
    logic [PSN_W-1:0] new_acked;
    span = next_psn[q] - acked[q];
    new_acked = acked[q] + PSN_W'($urandom_range(0, int'(span)));
    ack_to(q, new_acked);
  endtask

  // The retransmit manager writes acked_psn, then asks for a free, which
  // carries the QP alone
  task automatic ack_to(input int q, input logic [PSN_W-1:0] new_acked);
    wait_unlocked(q);
    acked[q] = new_acked;
    ctx_mem[qp_of(q)].retx.acked_psn = new_acked;
    free_q.push_back(qp_of(q));
  endtask

  task automatic wait_quiet();
    int idle;
    idle = 0;
    while (idle < 100) begin
      @(posedge i_clk);
      if (append_q.size() == 0 && free_q.size() == 0 && range_q.size() == 0 && !append_valid
          && !free_valid && !range_valid && !cmpl_valid && !piece_valid
          && u_dut.state_r == tsh_inflight_pkg::S_IDLE && !u_dut.requeue_valid
          && !u_dut.append_held_r && !u_dut.free_held_r && !u_dut.flush_held_r
          && !u_dut.urgent_held_r && !u_dut.ordinary_held_r) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // Expected pieces of a range from the reference list
  task automatic send_range(input int q, input logic [PSN_W-1:0] lo, input logic [PSN_W-1:0] hi,
                            input bit go_back);
    loss_range_t r;
    if (go_back) begin
      ctx_mem[qp_of(q)].path.path_idx = 2'(q + 1);
    end
    for (int i = 0; i < ref_wrs[q].size(); i++) begin
      wr_t w;
      logic [PSN_W-1:0] s;
      logic [PSN_W-1:0] e;
      w = ref_wrs[q][i];
      s = serial_le(lo, w.psn) ? w.psn : lo;
      e = serial_le(w.end_psn, hi + 1'b1) ? w.end_psn : hi + 1'b1;
      // One piece per WR and at most 4 packets
      while (serial_le(s, e) && s != e) begin
        retx_piece_t p;
        logic [PSN_W-1:0] cut;
        cut = serial_le(e, s + PSN_W'(4)) ? e : s + PSN_W'(4);
        p.qp = qp_of(q);
        p.probe = 1'b0;
        p.urgent = go_back;
        p.path_idx = go_back ? ctx_mem[qp_of(q)].path.path_idx : 2'(q);
        p.sq_idx = w.sq_idx;
        p.wr_psn = w.psn;
        p.psn = s;
        p.npkts = 16'(cut - s);
        if (go_back) begin
          exp_urgent_q.push_back(p);
        end else begin
          exp_piece_q.push_back(p);
        end
        s = cut;
      end
    end
    r.qp = qp_of(q);
    r.probe = 1'b0;
    r.go_back = go_back;
    // A go-back range stands for a migration resend: urgent, and tagged
    // with the path of the context when it is split
    r.urgent = go_back;
    r.path_known = !go_back;
    r.path_idx = 2'(q);
    r.psn_lo = lo;
    r.psn_hi = hi;
    range_q.push_back(r);
  endtask

  task automatic append_now(input int q, input int npkts, input bit imm);
    wr_t w;
    append_req_t a;
    w.psn = next_psn[q];
    w.end_psn = next_psn[q] + PSN_W'(npkts);
    w.imm = imm;
    w.sq_idx = ref_next_idx[q];
    w.started = 1'b1;
    ref_next_idx[q] = ref_next_idx[q] + 1'b1;
    ref_wrs[q].push_back(w);
    wait_unlocked(q);
    ctx_mem[qp_of(q)].sched.next_psn = w.end_psn;
    ctx_mem[qp_of(q)].sched.wr_active = 1'b0;
    ctx_mem[qp_of(q)].sched.wr_psn = w.psn;
    next_psn[q] = w.end_psn;
    a.qp = qp_of(q);
    a.psn = w.psn;
    a.imm = imm;
    append_q.push_back(a);
    append_due_q.push_back(cycle);
  endtask

  // Flush requests, counted as the tracker takes them
  int flush_taken;
  int unstarted_count [TEST_QPS] = '{3, 5, 0, 0, 40, 2};

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_taken <= 0;
    end else if (flush_valid && flush_ready) begin
      flush_taken <= flush_taken + 1;
    end
  end

  task automatic flush_qp(input int q);
    int taken_before;
    taken_before = flush_taken;
    @(negedge i_clk);
    flush_valid = 1'b1;
    flush.qp = qp_of(q);
    flush.status = flush_status[q];
    while (flush_taken == taken_before) @(negedge i_clk);
    flush_valid = 1'b0;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    completions = 0;
    pieces = 0;
    i_rst_n = 1'b0;
    append_valid = 1'b0;
    free_valid = 1'b0;
    range_valid = 1'b0;
    flush_valid = 1'b0;
    piece_ready = 1'b0;
    cmpl_ready = 1'b0;
    ctx_req_ready = 1'b0;
    ctx_rsp_valid = 1'b0;
    ctx_wr_ready = 1'b0;
    append = '0;
    free_qp = '0;
    range = '0;
    flush = '0;
    for (int i = 0; i < NUM_QP; i++) begin
      ctx_mem[i] = '0;
      ctx_mem[i].db.state = QPS_RTS;
      locked[i] = 1'b0;
    end
    for (int q = 0; q < TEST_QPS; q++) begin
      logic [PSN_W-1:0] init_psn;
      init_psn = (q % 2 == 0) ? 24'hFFFF00 + 24'(q) : 24'($urandom);
      next_psn[q] = init_psn;
      acked[q] = init_psn;
      ctx_mem[qp_of(q)].sched.next_psn = init_psn;
      ctx_mem[qp_of(q)].retx.acked_psn = init_psn;
      ref_done[q] = SQ_IDX_W'(q * 1000);
      ref_next_idx[q] = SQ_IDX_W'(q * 1000);
      ctx_mem[qp_of(q)].inflight.sq_done = SQ_IDX_W'(q * 1000);
      flushing[q] = 1'b0;
    end
    repeat (5) @(posedge i_clk);
    check(!append_ready && !free_ready && !range_ready && !piece_valid && !cmpl_valid
          && !flush_ready && !ctx_req_valid && !ctx_wr_valid, "outputs idle in reset");
    i_rst_n <= 1'b1;
    repeat (3) @(posedge i_clk);
    check(!append_ready && !free_ready && !range_ready, "no request taken while the table is swept");

    // Random appends and frees on every QP
    for (int q = 0; q < TEST_QPS; q++) begin
      fork
        automatic int qq = q;
        run_qp(qq);
      join_none
    end
    wait fork;

    // Ranges on a quiet table: forward steps use the cursor, then a lower start and a go-back
    wait_quiet();
    for (int q = 0; q < TEST_QPS; q++) begin
      logic [PSN_W-1:0] span;
      logic [PSN_W-1:0] lo;
      span = next_psn[q] - acked[q];
      if (span > 4) begin
        lo = acked[q] + 1'b1;
        send_range(q, lo, lo + 1'b1, 1'b0);
        send_range(q, lo + 2'd3, next_psn[q] - 1'b1, 1'b0);
        send_range(q, acked[q], acked[q] + 2'd2, 1'b0);
        send_range(q, acked[q], next_psn[q] - 1'b1, 1'b1);
      end
      wait_quiet();

      // Frees that pass the cursor move it to the new head
      if (ref_wrs[q].size() >= 4) begin
        send_range(q, acked[q], acked[q], 1'b0);
        wait_quiet();
        ack_to(q, ref_wrs[q][1].end_psn);
        wait_quiet();
        send_range(q, acked[q], next_psn[q] - 1'b1, 1'b0);
      end
      begin
        loss_range_t probe_range;
        retx_piece_t p;
        probe_range = '0;
        probe_range.qp = qp_of(q);
        probe_range.probe = 1'b1;
        probe_range.psn_lo = next_psn[q];
        probe_range.psn_hi = next_psn[q];
        p = '0;
        p.qp = qp_of(q);
        p.probe = 1'b1;
        p.psn = next_psn[q];
        p.npkts = 16'd1;
        exp_piece_q.push_back(p);
        range_q.push_back(probe_range);
      end
      wait_quiet();
    end
    check(exp_piece_q.size() == 0 && exp_urgent_q.size() == 0, "every expected piece seen");

    // Acknowledge everything
    for (int q = 0; q < TEST_QPS; q++) begin
      ack_to(q, next_psn[q]);
    end
    wait_quiet();
    for (int q = 0; q < TEST_QPS; q++) begin
      check(ref_wrs[q].size() == 0, $sformatf("qp %0d has %0d WRs left", qp_of(q), ref_wrs[q].size()));
    end

    // Flush: started WRs on half the QPs and posted WRs that never started on
    // most, then an error flush of every QP, all queued at once
    for (int q = 0; q < TEST_QPS; q += 2) begin
      for (int n = 0; n < 4 + q; n++) append_now(q, (n == 2) ? 3 : $urandom_range(1, 3), n[0]);
    end
    wait_quiet();

    // The retransmit manager has applied ACKs that the tracker has not freed
    // yet: on QP 0 one covering two WRs, and on QP 2 one (a NAK's ackPSN)
    // that ends inside the third WR, which must take the error status
    for (int q = 0; q <= 2; q += 2) begin
      logic [PSN_W-1:0] covered_psn;
      covered_psn = (q == 0) ? ref_wrs[q][1].end_psn : ref_wrs[q][2].psn + 1'b1;
      wait_unlocked(q);
      acked[q] = covered_psn;
      ctx_mem[qp_of(q)].retx.acked_psn = covered_psn;
    end
    for (int q = 0; q < TEST_QPS; q++) begin
      for (int n = 0; n < unstarted_count[q]; n++) begin
        wr_t w;
        w = '{psn: '0, end_psn: '0, imm: 1'b0, sq_idx: ref_next_idx[q], started: 1'b0};
        ref_next_idx[q] = ref_next_idx[q] + 1'b1;
        ref_wrs[q].push_back(w);
      end
      wait_unlocked(q);
      ctx_mem[qp_of(q)].db.sq_pi = ref_next_idx[q];
      ctx_mem[qp_of(q)].db.state = QPS_ERROR;
      flushing[q] = 1'b1;
      flush_first[q] = 1'b1;
      flush_status[q] = (q % 2 == 0) ? ST_REMOTE_ACCESS_ERR : ST_RETRY_EXCEEDED;
    end
    for (int q = 0; q < TEST_QPS; q++) begin
      flush_qp(q);
    end
    wait_quiet();
    for (int q = 0; q < TEST_QPS; q++) begin
      check(ref_wrs[q].size() == 0,
            $sformatf("qp %0d flushed, %0d WRs without completion", qp_of(q), ref_wrs[q].size()));
      check(ctx_mem[qp_of(q)].inflight.nonempty == 1'b0, "context list empty after flush");
      check(ctx_mem[qp_of(q)].inflight.sq_done == ctx_mem[qp_of(q)].db.sq_pi,
            $sformatf("qp %0d sq_done %0d reaches sq_pi %0d", qp_of(q),
                      ctx_mem[qp_of(q)].inflight.sq_done, ctx_mem[qp_of(q)].db.sq_pi));
      check(flush_first[q] == (q % 2 == 1 && unstarted_count[q] == 0),
            $sformatf("qp %0d error status given to its first flushed WR", qp_of(q)));
    end
    check(u_dut.free_count_r == 12'(INFLIGHT_DEPTH), "every table entry free after the flush");

    // A flush that arrives while an append of its QP is still queued waits
    // for it. QP 5 is opened again and starts two WRs, the second append is
    // held back, and an ACK covers both, so both complete with success.
    begin
      wait_unlocked(5);
      ctx_mem[qp_of(5)].db.state = QPS_RTS;
      flushing[5] = 1'b0;
      append_now(5, 1, 1'b0);
      append_now(5, 2, 1'b0);
      append_due_q[append_due_q.size() - 1] = cycle + 300;
      wait_unlocked(5);
      acked[5] = next_psn[5];
      ctx_mem[qp_of(5)].retx.acked_psn = next_psn[5];
      ctx_mem[qp_of(5)].db.sq_pi = ref_next_idx[5];
      ctx_mem[qp_of(5)].db.state = QPS_ERROR;
      flushing[5] = 1'b1;
      flush_first[5] = 1'b1;
      flush_status[5] = ST_FIRMWARE;
      flush_qp(5);
      wait_quiet();
      check(ref_wrs[5].size() == 0, $sformatf("qp %0d: %0d WRs without completion after a flush behind its append",
                                             qp_of(5), ref_wrs[5].size()));
      check(ctx_mem[qp_of(5)].inflight.nonempty == 1'b0, "list empty after a flush behind an append");
    end

    // An append or a free of a QP in ERROR changes nothing
    begin
      append_req_t a;
      a.qp = qp_of(1);
      a.psn = next_psn[1];
      a.imm = 1'b0;
      append_q.push_back(a);
      append_due_q.push_back(cycle);
      ctx_mem[qp_of(1)].retx.acked_psn = next_psn[1] + 24'd5;
      free_q.push_back(qp_of(1));
    end
    wait_quiet();
    check(ctx_mem[qp_of(1)].inflight.nonempty == 1'b0, "append to a QP in ERROR dropped");
    check(u_dut.free_count_r == 12'(INFLIGHT_DEPTH), "every table entry free at the end");

    if (errors == 0 && checks > 500) begin
      $display("TEST PASSED (%0d checks, %0d completions, %0d pieces)", checks, completions, pieces);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
