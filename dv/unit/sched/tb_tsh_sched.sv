// Scheduler test: doorbells, fetches and read-ahead, DRR jobs, window, credit, pacing wheel, flushes, XOFF and retransmit pieces
module tb_tsh_sched;
  import tsh_pkg::*;

  localparam int TEST_QPS = 6;
  localparam int WRS_PER_QP = 24;
  localparam int WATCHDOG_CYCLES = 900000;
  localparam int QUANTUM_BYTES = 13000;
  localparam int NEW_SLOTS = WQE_SLOTS - WQE_SLOTS_RETX;
  localparam int SLOW_QP = 1;
  localparam int CREDIT_QP = 2;
  localparam int PACED_QP = 3;
  localparam int PAUSE_QP = 4;
  localparam int BLOCKED_QPS = 60;
  localparam int BLOCKED_BASE = 600;
  localparam int LEAVE_QP = 700;
  localparam int DRR_QP = 810;
  localparam int WHEEL_QP = 820;
  localparam int SPAN_QP = 830;
  localparam int FLUSH_QP = 840;
  localparam int XOFF_QP = 850;
  localparam int RATE_QP = 860;
  localparam int AHEAD_QP = 870;
  localparam int BURST_QP = 880;
  localparam int QUEUE_PACED_QP = 890;
  localparam int QUEUE_UNPACED_QP = 910;
  localparam int QUEUE_PACED_QPS = 12;
  localparam int QUEUE_UNPACED_QPS = 8;
  localparam int QUEUE_HELD_QP = 930;
  localparam int PAUSE_AHEAD_QP = 940;
  localparam int ONE_QP = 950;
  localparam int ONE_WRS = 24;
  localparam int RELEASE_QP = 960;
  localparam int READ_CYCLES = 480;
  localparam int PACED_RUN = 8;
  localparam int AHEAD_RESERVE = 16;
  localparam int AHEAD_MAX_TB = 3;
  localparam real CLOCK_NS = 1000.0 / 480.0;
  localparam int TICKS_PER_SLOT = 4;
  localparam int WAKE_TARGET = 673;

  logic i_clk;
  logic i_rst_n;
  port_cfg_t cfg;
  logic tick;
  logic [TIME_W-1:0] now;
  logic [NUM_PRIO-1:0] xoff;

  logic ctx_req_valid;
  logic ctx_req_ready;
  ctx_req_t ctx_req;
  logic ctx_rsp_valid;
  ctx_t ctx_rsp_data;
  logic ctx_wr_valid;
  logic ctx_wr_ready;
  ctx_wr_t ctx_wr;
  logic wake_valid;
  logic wake_ready;
  logic [QP_W-1:0] wake_qp;
  logic flush_valid;
  logic flush_ready;
  err_req_t flush;
  logic ack_wake_valid;
  logic ack_wake_ready;
  logic [QP_W-1:0] ack_wake_qp;
  logic piece_valid;
  logic piece_ready;
  retx_piece_t piece;
  logic fetch_valid;
  logic fetch_ready;
  fetch_req_t fetch;
  logic fetched_valid;
  logic fetched_ready;
  fetch_done_t fetched;
  logic ahead_room;
  logic slot_rd_valid;
  logic [SLOT_W-1:0] slot_rd_slot;
  wqe_t slot_rd_data;
  logic slot_free_valid;
  logic [SLOT_W-1:0] slot_free_slot;
  logic append_valid;
  logic append_ready;
  append_req_t append;
  logic arm_valid;
  logic arm_ready;
  logic [QP_W-1:0] arm_qp;
  logic job_valid;
  logic job_ready;
  tx_job_t job;
  cnt_vec_t cnt;
  logic aside_valid;
  loss_range_t aside;
  logic aside_drop;
  logic [QP_W-1:0] aside_query_qp;
  logic aside_query_hit;
  loss_range_t aside_log[$];

  always @(posedge i_clk) begin
    if (i_rst_n && aside_valid) begin
      aside_log.push_back(aside);
    end
  end

  tsh_sched u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(xoff),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .i_wake_valid(wake_valid),
    .o_wake_ready(wake_ready),
    .i_wake_qp(wake_qp),
    .i_ack_wake_valid(ack_wake_valid),
    .o_ack_wake_ready(ack_wake_ready),
    .i_ack_wake_qp(ack_wake_qp),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush(flush),
    .i_piece_valid(piece_valid),
    .o_piece_ready(piece_ready),
    .i_piece(piece),
    .o_aside_valid(aside_valid),
    .i_aside_ready(1'b1),
    .o_aside(aside),
    .o_aside_drop(aside_drop),
    .i_aside_query_qp(aside_query_qp),
    .o_aside_query_hit(aside_query_hit),
    .o_fetch_valid(fetch_valid),
    .i_fetch_ready(fetch_ready),
    .o_fetch(fetch),
    .i_fetched_valid(fetched_valid),
    .o_fetched_ready(fetched_ready),
    .i_fetched(fetched),
    .i_ahead_room(ahead_room),
    .o_slot_rd_valid(slot_rd_valid),
    .o_slot_rd_slot(slot_rd_slot),
    .i_slot_rd_data(slot_rd_data),
    .o_slot_free_valid(slot_free_valid),
    .o_slot_free_slot(slot_free_slot),
    .o_append_valid(append_valid),
    .i_append_ready(append_ready),
    .o_append(append),
    .o_arm_valid(arm_valid),
    .i_arm_ready(arm_ready),
    .o_arm_qp(arm_qp),
    .o_job_valid(job_valid),
    .i_job_ready(job_ready),
    .o_job(job),
    .o_cnt(cnt)
  );

  int cycle;
  int errors;
  int checks;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  // Time base: a tick every 60 cycles. Wheel slots start every fourth tick
  // counted from reset.
  int ticks_seen;
  int boundaries;
  int boundary_cycle;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
    tick <= (cycle % CYCLES_PER_TICK == CYCLES_PER_TICK - 1);
    if (tick) now <= now + 1;
    if (tick && i_rst_n) begin
      ticks_seen++;
      if (ticks_seen % TICKS_PER_SLOT == 0) begin
        boundaries++;
        boundary_cycle = cycle;
        boundary_cycles.push_back(cycle);
      end
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [QP_W-1:0] qp_of(input int q);
    return QP_W'(100 + q * 53);
  endfunction

  function automatic int qp_index(input logic [QP_W-1:0] qp);
    return (int'(qp) - 100) / 53;
  endfunction

  // QPs with one write-with-immediate each and no receive credit
  function automatic bit is_blocked_qp(input logic [QP_W-1:0] qp);
    return int'(qp) >= BLOCKED_BASE && int'(qp) < BLOCKED_BASE + BLOCKED_QPS;
  endfunction


  ctx_t ctx_mem [NUM_QP];
  bit locked [NUM_QP];

  // Deficit and token model, written from the specification: deficits in
  // bytes, jobs of at most the quantum's worth of full packets, turns that go
  // on across WR ends, tokens of 128/21 bytes, the wheel in slots of four
  // ticks with the reciprocal ceil(65536 / m) and a wake target of 673 tokens
  int m_deficit [NUM_QP];
  bit m_turn_open [NUM_QP];
  bit m_turn_closed [NUM_QP];
  bit m_ahead_wr [NUM_QP][int];
  int m_tokens [NUM_QP];
  int m_token_time [NUM_QP];
  ctx_t seen_ctx [NUM_QP];
  logic [TIME_W-1:0] seen_now [NUM_QP];

  function automatic int quantum_bytes();
    return int'(cfg.drr_quantum);
  endfunction

  function automatic int tokens_of(input int bytes);
    return (bytes * 21 + 127) / 128;
  endfunction

  function automatic bit paced(input int qp);
    return seen_ctx[qp].path.rate != 16'hFFFF;
  endfunction

  // Bucket when the QP was last read: refill from the last job, then the cap
  function automatic int balance_at_read(input int qp);
    longint refill;
    int elapsed;
    int rate;
    int cap;
    int bal;
    rate = int'(seen_ctx[qp].path.rate);
    elapsed = (int'(seen_now[qp][11:0]) - m_token_time[qp]) & 12'hFFF;
    refill = (longint'(rate) * elapsed) >> (cfg.pace_200g ? 7 : 8);
    if (refill > 16383) refill = 16383;
    // 8 KB and three quarters of a slot of refill
    cap = cfg.pace_200g ? 1344 + rate / 64 + rate / 128 : 1344 + rate / 128 + rate / 256;
    bal = m_tokens[qp] + int'(refill);
    return (bal > cap) ? cap : bal;
  endfunction

  function automatic int need_tokens(input int qp);
    return (168 << int'(seen_ctx[qp].cfg.mtu)) + 1;
  endfunction

  function automatic int wake_slots(input int qp, input int shortfall);
    int rate;
    int e;
    int m;
    int recip;
    longint shifted;
    rate = int'(seen_ctx[qp].path.rate);
    if (rate == 0) return 255;
    e = 0;
    for (int b = 0; b < 16; b++) if (rate[b]) e = b;
    m = (e >= 7) ? (rate >> (e - 7)) : (rate << (7 - e));
    recip = (65536 + m - 1) / m;
    shifted = (longint'(shortfall) * recip) >> (e + (cfg.pace_200g ? 4 : 3));
    return 1 + ((shifted > 254) ? 254 : int'(shifted));
  endfunction

  // Bytes and tokens charged for npkts packets of which the last may end the WR
  function automatic int bytes_charged(input int mtu, input int npkts, input bit with_last, input int last_len);
    return (npkts - int'(with_last)) * (1024 << mtu) + (with_last ? last_len : 0);
  endfunction

  function automatic int tokens_charged(input int mtu, input int npkts, input bit with_last, input int last_len);
    return (npkts - int'(with_last)) * (168 << mtu) + (with_last ? tokens_of(last_len) : 0);
  endfunction

  function automatic int packets_of(input int length, input int mtu);
    return (length == 0) ? 1 : (length + (1024 << mtu) - 1) / (1024 << mtu);
  endfunction

  function automatic int last_len_of(input int length, input int mtu);
    int bytes;
    bytes = 1024 << mtu;
    if (length == 0) return 0;
    return length - ((length - 1) / bytes) * bytes;
  endfunction

  // Expected new-data job and the model's state after it. A job that goes on
  // with the QP's turn adds no quantum. Turns that a QP in debt takes without
  // a job come first.
  task automatic model_new_job(input int qp, input int left, input int length, input int sent_pkts,
                               input int npkts, input bit last_wr, input bit imm, output int budget,
                               output int expect_n);
    int mtu;
    int mtu_size;
    int token_pkts;
    int quantum_pkts;
    int bal;
    int tokens_after;
    bit with_last;
    bit cont;
    int last_len;
    mtu = int'(seen_ctx[qp].cfg.mtu);
    mtu_size = 1024 << mtu;
    last_len = last_len_of(length, mtu);
    cont = m_turn_open[qp] && !m_turn_closed[qp];
    budget = m_deficit[qp] + (cont ? 0 : quantum_bytes());
    while (budget < ((left == 1) ? last_len : mtu_size)) budget += quantum_bytes();
    token_pkts = 1 << 20;
    if (paced(qp)) begin
      bal = balance_at_read(qp);
      check(bal >= need_tokens(qp), $sformatf("qp %0d sent with %0d tokens", qp, bal));
      token_pkts = ((bal * 195) >> 5) >> (10 + mtu);
    end
    quantum_pkts = quantum_bytes() / mtu_size;
    expect_n = 0;
    for (int k = 1; k <= left; k++) begin
      if (k <= quantum_pkts && k <= token_pkts && bytes_charged(mtu, k, k == left, last_len) <= budget) begin
        expect_n = k;
      end
    end
    with_last = (npkts == left);
    m_deficit[qp] = budget - bytes_charged(mtu, npkts, with_last, last_len);
    if (m_deficit[qp] > quantum_bytes() + mtu_size - 1) m_deficit[qp] = quantum_bytes() + mtu_size - 1;
    tokens_after = 1 << 20;
    if (paced(qp)) begin
      m_tokens[qp] = bal - tokens_charged(mtu, npkts, with_last, last_len);
      m_token_time[qp] = int'(seen_now[qp][11:0]);
      tokens_after = m_tokens[qp];
    end
    // A write-with-immediate that ends ends the turn too
    m_turn_open[qp] = (m_deficit[qp] >= mtu_size) && (tokens_after >= need_tokens(qp)) && !(with_last && imm);
    m_turn_closed[qp] = 1'b0;
    if (with_last && last_wr) begin
      m_deficit[qp] = 0;
      m_turn_open[qp] = 1'b0;
    end
  endtask

  // A WR that ends a job goes on in the same turn only when its successor was
  // read ahead; a WQE read from the fetch queue starts a new turn
  task automatic model_next_wr(input int qp, input int idx);
    if (!m_ahead_wr[qp].exists(idx)) m_turn_open[qp] = 1'b0;
  endtask

  // A resend job is charged without a turn, down to the floor
  task automatic model_resend(input int qp, input int npkts, input bit with_last, input int length);
    int mtu;
    int last_len;
    mtu = int'(seen_ctx[qp].cfg.mtu);
    last_len = last_len_of(length, mtu);
    m_deficit[qp] -= bytes_charged(mtu, npkts, with_last, last_len);
    if (m_deficit[qp] < -65536) m_deficit[qp] = -65536;
    if (paced(qp)) begin
      m_tokens[qp] -= tokens_charged(mtu, npkts, with_last, last_len);
      if (m_tokens[qp] < 0) m_tokens[qp] = 0;
    end
  endtask

  // The write-back of a job reaches the store within a few cycles of the job
  typedef struct {
    int qp;
    int due;
  } state_check_t;
  state_check_t state_checks[$];

  task automatic expect_state(input int qp);
    state_check_t c;
    c.qp = qp;
    c.due = cycle + 6;
    state_checks.push_back(c);
  endtask

  task automatic check_state(input int qp);
    ctx_t c;
    c = ctx_mem[qp];
    // Only the deficit's top bits are in the context; job sizes check the rest
    if (c.sched_ext.deficit_valid) begin
      check(int'(c.sched_ext.deficit_hi) == (((m_deficit[qp] + 65536) >> 16) & 3),
            $sformatf("qp %0d deficit bits 17:16 %0d, model deficit %0d", qp, c.sched_ext.deficit_hi, m_deficit[qp]));
    end else begin
      check(m_deficit[qp] == 0, $sformatf("qp %0d deficit cleared, model %0d", qp, m_deficit[qp]));
    end
    if (paced(qp)) begin
      check(int'(c.sched.tokens) == m_tokens[qp] && int'(c.sched.token_time) == m_token_time[qp],
            $sformatf("qp %0d tokens %0d at %0d, model %0d at %0d", qp, c.sched.tokens, c.sched.token_time,
                      m_tokens[qp], m_token_time[qp]));
    end
  endtask

  // Parks seen in write-backs, with the slot the model expects
  typedef struct {
    int qp;
    int cycle;
    int boundary;
    int slots;
    int shortfall;
  } park_t;
  park_t parks[$];
  int fetch_cycles [NUM_QP][$];

  // Context model: behavioral array, one port, random latency
  int locked_qp;
  int lock_cycle;
  int wr_wait;
  typedef struct {
    ctx_req_t req;
    int due;
  } ctx_pending_t;
  ctx_pending_t ctx_q[$];
  ctx_req_t rsp_req;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_req_ready <= 1'b0;
      ctx_rsp_valid <= 1'b0;
      ctx_wr_ready <= 1'b0;
      ctx_q.delete();
      locked_qp = -1;
    end else begin
      // The scheduler takes the response and the time at this edge
      if (ctx_rsp_valid && rsp_req.lock) begin
        seen_ctx[rsp_req.qp] = ctx_rsp_data;
        seen_now[rsp_req.qp] = now;
        // A wake of a QP with nothing outstanding restarts its bucket
        if (ctx_rsp_data.sched.list == 2'd0 && ctx_rsp_data.db.state == QPS_RTS
            && (ctx_rsp_data.sched.wr_active || ctx_rsp_data.sched.sq_ci != ctx_rsp_data.db.sq_pi)
            && ctx_rsp_data.sched.next_psn == ctx_rsp_data.retx.acked_psn) begin
          m_tokens[rsp_req.qp] = need_tokens(int'(rsp_req.qp));
          m_token_time[rsp_req.qp] = int'(now[11:0]);
        end
      end
      while (state_checks.size() > 0 && state_checks[0].due <= cycle) begin
        check_state(state_checks[0].qp);
        void'(state_checks.pop_front());
      end
      ctx_rsp_valid <= 1'b0;
      if (ctx_req_valid && ctx_req_ready) begin
        ctx_pending_t p;
        p.req = ctx_req;
        p.due = cycle + $urandom_range(2, 7);
        ctx_q.push_back(p);
      end
      ctx_req_ready <= ($urandom_range(0, 3) != 0);
      if (ctx_q.size() > 0 && ctx_q[0].due <= cycle && !ctx_rsp_valid) begin
        ctx_pending_t p;
        p = ctx_q.pop_front();
        ctx_rsp_valid <= 1'b1;
        ctx_rsp_data <= ctx_mem[p.req.qp];
        rsp_req <= p.req;
        if (p.req.lock) begin
          check(locked_qp < 0, "one lock at a time");
          locked[p.req.qp] = 1'b1;
          locked_qp = int'(p.req.qp);
          lock_cycle = cycle;
        end
      end
      if (ctx_wr_valid && ctx_wr_ready) begin
        check(locked_qp == int'(ctx_wr.qp), "write-back of the locked QP");
        // A QP that leaves the ready list, other than to wait for a WQE read
        // ahead, ends its turn
        if (ctx_wr.mask != '0 && (ctx_wr.data.sched.list == 2'd0 || ctx_wr.data.sched.list == 2'd3
                                  || (ctx_wr.data.sched.list == 2'd1 && !ctx_wr.data.sched.slot_valid))) begin
          m_turn_closed[ctx_wr.qp] = 1'b1;
        end
        check((ctx_wr.mask & ~CTX_MASK_SCHED) == '0, "write-back touches the scheduler group only");
        if (ctx_wr.mask != '0 && ctx_wr.data.sched.list == 2'd3 && ctx_mem[ctx_wr.qp].sched.list != 2'd3) begin
          park_t k;
          int q;
          q = int'(ctx_wr.qp);
          k.qp = q;
          k.cycle = cycle;
          k.boundary = boundaries;
          // A park in a job's write-back counts from the bucket the job left,
          // which the job check compares with the model
          if (ctx_wr.data.sched.last_job_npkts != '0 && ctx_wr.data.sched.token_time == seen_now[q][11:0]) begin
            k.shortfall = WAKE_TARGET - int'(ctx_wr.data.sched.tokens);
            check(int'(ctx_wr.data.sched.tokens) < need_tokens(q),
                  $sformatf("qp %0d parked after a job with %0d tokens", q, ctx_wr.data.sched.tokens));
          end else begin
            k.shortfall = WAKE_TARGET - balance_at_read(q);
            check(balance_at_read(q) < need_tokens(q), $sformatf("qp %0d parked with %0d tokens", q, balance_at_read(q)));
          end
          k.slots = wake_slots(q, k.shortfall);
          check(!ctx_wr.data.sched.slot_valid, "a parked QP gives its WQE slot back");
          parks.push_back(k);
          if (((int'(seen_now[q][11:0]) - m_token_time[q]) & 12'hFFF) >= 1024) begin
            m_tokens[q] = balance_at_read(q);
            m_token_time[q] = int'(seen_now[q][11:0]);
          end
        end
        check(cycle - lock_cycle <= 9, "lock returned within 8 cycles");
        for (int b = 0; b < CTX_BYTES; b++) begin
          if (ctx_wr.mask[b]) begin
            ctx_mem[ctx_wr.qp][8*b+:8] = ctx_wr.data[8*b+:8];
          end
        end
        locked[ctx_wr.qp] = 1'b0;
        locked_qp = -1;
      end
      // The store takes a write-back within two cycles of the request
      wr_wait = ctx_wr_ready ? 0 : wr_wait + 1;
      ctx_wr_ready <= (wr_wait >= 2) || ($urandom_range(0, 4) != 0);
    end
  end

  task automatic wait_unlocked(input int qp);
    @(negedge i_clk);
    while (locked[qp]) @(negedge i_clk);
  endtask

  // Send rings and the reference of each QP
  typedef struct {
    wqe_t wqe;
    int total;
  } wr_t;

  wr_t ring [TEST_QPS][int];
  int ref_idx [TEST_QPS];
  int ref_sent [TEST_QPS];
  logic [PSN_W-1:0] ref_next [TEST_QPS];
  logic [PSN_W-1:0] acked [TEST_QPS];
  logic [PSN_W-1:0] acked_hist [TEST_QPS][$];
  int posted [TEST_QPS];
  int fetch_idx [TEST_QPS];
  int imm_started [TEST_QPS];
  int new_jobs [TEST_QPS];
  int retx_jobs;
  int window_jobs;
  int probe_jobs;
  bit armed [TEST_QPS];

  function automatic int mtu_of(input int q);
    return 1024 << int'(ctx_mem[qp_of(q)].cfg.mtu);
  endfunction

  function automatic logic [ADDR_W-1:0] ring_addr(input int q, input int idx);
    ctx_cfg_t c;
    c = ctx_mem[qp_of(q)].cfg;
    return {c.sq_base, 12'b0} + ADDR_W'((idx % (1 << int'(c.sq_log_size))) * WQE_BYTES);
  endfunction

  // A new-data job of the QP for WR idx, not yet counted by the job checker,
  // sends the last packet of its WR
  function automatic bit job_ends_wr(input logic [QP_W-1:0] qp, input int idx);
    return job_valid && job.qp == qp && !job.retx && !job.probe && int'(job.sq_idx) == idx
           && (int'(job.bytes_left) <= (int'(job.npkts) << (10 + int'(job.mtu))));
  endfunction

  // WQE fetch model
  typedef struct {
    fetch_done_t done;
    int due;
  } fetch_pending_t;

  fetch_pending_t fetch_q[$];
  wqe_t slot_mem [WQE_SLOTS];
  bit slot_used [WQE_SLOTS];
  int slot_owner [WQE_SLOTS];
  int fetch_latency;
  int retx_fetches;
  int refetches;
  int blocked_fetches;
  int blocked_jobs;
  bit blocked_released;
  wqe_t blocked_wqe;
  int leave_slot;
  int leave_frees[$];
  int retx_fetch_order[$];
  bit fetch_hold;
  bit result_hold;
  int ahead_fetches;
  int max_fetched [TEST_QPS];

  function automatic int free_new_slots();
    int n;
    n = 0;
    for (int s = 0; s < NEW_SLOTS; s++) n += int'(!slot_used[s]);
    return n;
  endfunction

  // Directed QPs: one long WR each, checked by the sections at the end
  wqe_t directed_ring [NUM_QP][int];
  bit directed [NUM_QP];
  int directed_retx_total [NUM_QP];
  logic [PSN_W-1:0] directed_retx_wr_psn [NUM_QP];
  int fetch_boundaries [NUM_QP][$];
  int boundary_cycles[$];
  int directed_sent [NUM_QP];
  int directed_jobs [NUM_QP][$];
  int directed_job_cycle [NUM_QP][$];
  logic [PSN_W-1:0] directed_next [NUM_QP];

  // Jobs and landings in order, and directed QPs whose every job is acknowledged at once
  bit directed_acked [NUM_QP];
  int job_log_qp[$];
  int landing_log_qp[$];
  int landing_log_jobs[$];

  always @(posedge i_clk) begin
    if (i_rst_n && fetched_valid && fetched_ready && !fetched.retx) begin
      landing_log_qp.push_back(int'(fetched.qp));
      landing_log_jobs.push_back(job_log_qp.size());
    end
  end

  function automatic int free_slot(input bit retx);
    for (int s = (retx ? NEW_SLOTS : 0); s < (retx ? WQE_SLOTS : NEW_SLOTS); s++) begin
      if (!slot_used[s]) return s;
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ready <= 1'b0;
      ahead_room <= 1'b0;
      fetched_valid <= 1'b0;
      fetch_q.delete();
      for (int s = 0; s < WQE_SLOTS; s++) slot_used[s] = 1'b0;
    end else begin
      if (fetch_valid && fetch_ready) begin
        int q;
        int count;
        int ring_wqes;
        q = qp_index(fetch.qp);
        count = fetch.retx ? 1 : int'(fetch.count_m1) + 1;
        ring_wqes = 1 << int'(ctx_mem[fetch.qp].cfg.sq_log_size);
        if (ring_wqes > 64) ring_wqes = 64;
        // Only a read-ahead reads more than one WQE, never past sq_pi, the
        // chain's three or the end of the ring or its page
        check(count == 1 || (fetch.ahead && count <= AHEAD_MAX_TB),
              $sformatf("qp %0d burst of %0d WQEs", fetch.qp, count));
        check((int'(fetch.sq_idx) % ring_wqes) + count <= ring_wqes,
              $sformatf("qp %0d burst of %0d from sq %0d crosses its page", fetch.qp, count, fetch.sq_idx));
        check(fetch.retx || SQ_IDX_W'(ctx_mem[fetch.qp].db.sq_pi - fetch.sq_idx) >= SQ_IDX_W'(count),
              $sformatf("qp %0d reads %0d WQEs from sq %0d past sq_pi %0d", fetch.qp, count, fetch.sq_idx,
                        ctx_mem[fetch.qp].db.sq_pi));
        if (fetch.ahead) begin
          check(free_new_slots() >= AHEAD_RESERVE - 2, $sformatf("read-ahead with %0d free slots", free_new_slots()));
        end
        for (int k = 0; k < count; k++) begin
          int s;
          int idx;
          fetch_pending_t p;
          idx = int'(fetch.sq_idx) + k;
          s = free_slot(fetch.retx);
          // The leaving QP gets the top new-data slot, so that a slot index
          // lost on its way back cannot pass for slot 0
          if (int'(fetch.qp) == LEAVE_QP) s = slot_used[NEW_SLOTS - 1] ? -1 : NEW_SLOTS - 1;
          check(s >= 0, "a slot is free for the fetch");
          if (directed[fetch.qp]) begin
            check(!fetch.retx || int'(fetch.qp) == DRR_QP, "directed QPs fetch new data");
            if (fetch.ahead) begin
              m_ahead_wr[fetch.qp][idx] = 1'b1;
            end else begin
              m_ahead_wr[fetch.qp].delete(idx);
            end
            fetch_cycles[fetch.qp].push_back(cycle);
            fetch_boundaries[fetch.qp].push_back(boundaries);
            slot_mem[s] = directed_ring[fetch.qp][idx];
          end else if (int'(fetch.qp) == LEAVE_QP) begin
            check(leave_slot < 0 && !fetch.retx, "one new-data fetch for the leaving QP");
            leave_slot = s;
            slot_mem[s] = blocked_wqe;
          end else if (is_blocked_qp(fetch.qp)) begin
            check(!fetch.retx && fetch.sq_idx == '0, "blocked QP fetches its one WR");
            blocked_fetches++;
            slot_mem[s] = blocked_wqe;
          end else begin
            check(q >= 0 && q < TEST_QPS, "fetch for a test QP");
            check(k > 0 || fetch.addr == ring_addr(q, idx), "fetch address from the send ring");
            if (fetch.retx) begin
              retx_fetches++;
              retx_fetch_order.push_back(int'(fetch.qp));
            end else if (fetch.ahead) begin
              // Up to three WRs beyond the one in use, which the job stream may
              // not have passed yet. A job still offered that ends its WR puts
              // the next WR in use.
              ahead_fetches++;
              check(idx > ref_idx[q] - 1 && idx <= ref_idx[q] + AHEAD_MAX_TB + int'(job_ends_wr(fetch.qp, ref_idx[q]))
                    && idx < posted[q],
                    $sformatf("qp %0d reads sq %0d ahead while sending sq %0d of %0d", fetch.qp, idx,
                              ref_idx[q], posted[q]));
              check(!paced(int'(fetch.qp)), "a paced QP reads no WQE ahead");
              m_ahead_wr[fetch.qp][idx] = 1'b1;
            end else begin
              // A QP that gave its slots back reads its unfinished WR again
              check(idx == ref_idx[q] || idx == ref_idx[q] + 1,
                    $sformatf("qp %0d fetches sq %0d, expected %0d", fetch.qp, idx, ref_idx[q]));
              if (idx <= max_fetched[q]) refetches++;
              m_ahead_wr[fetch.qp].delete(idx);
            end
            if (!fetch.retx && idx > max_fetched[q]) max_fetched[q] = idx;
            slot_mem[s] = ring[q][idx].wqe;
          end
          slot_used[s] = 1'b1;
          slot_owner[s] = int'(fetch.qp);
          p.done.qp = fetch.qp;
          p.done.slot = SLOT_W'(s);
          p.done.sq_idx = SQ_IDX_W'(idx);
          p.done.retx = fetch.retx;
          p.done.urgent = fetch.urgent;
          p.done.ahead = fetch.ahead;
          p.done.status = ST_OK;
          p.done.last = (k == count - 1);
          if (int'(fetch.qp) == LEAVE_QP) begin
            p.due = cycle + 200;
          end else if (fetch_latency > 0) begin
            p.due = cycle + fetch_latency;
          end else begin
            p.due = cycle + $urandom_range(4, 40);
          end
          fetch_q.push_back(p);
        end
      end
      if (fetched_valid && fetched_ready) begin
        void'(fetch_q.pop_front());
        fetched_valid <= 1'b0;
      end
      if ((!fetched_valid || fetched_ready) && fetch_q.size() > 0 && !result_hold) begin
        if (fetch_q[0].due <= cycle) begin
          fetched_valid <= 1'b1;
          fetched <= fetch_q[0].done;
        end
      end
      if (slot_rd_valid) begin
        check(slot_used[slot_rd_slot], "slot read of a held slot");
        slot_rd_data <= slot_mem[slot_rd_slot];
      end
      if (slot_free_valid) begin
        leave_frees.push_back(int'(slot_free_slot));
        check(slot_used[slot_free_slot], "slot freed once");
        slot_used[slot_free_slot] = 1'b0;
      end
      // Like the fetch unit, read-ahead room a cycle late, and a fetch taken
      // only while a slot of each kind is free
      ahead_room <= (free_new_slots() >= AHEAD_RESERVE);
      begin
        int need;
        need = (fetch_valid && !fetch_ready && !fetch.retx) ? int'(fetch.count_m1) + 1 : AHEAD_MAX_TB;
        fetch_ready <= !fetch_hold && ($urandom_range(0, 3) != 0) && (free_new_slots() >= need)
                       && (free_slot(1'b1) >= 0);
      end
    end
  end

  // Appends and arms
  append_req_t append_seen[$];
  append_req_t append_exp[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_ready <= 1'b0;
      arm_ready <= 1'b0;
    end else begin
      if (append_valid && append_ready) append_seen.push_back(append);
      if (arm_valid && arm_ready) begin
        int q;
        q = qp_index(arm_qp);
        if (!is_blocked_qp(arm_qp) && !directed[arm_qp]) begin
          check(q >= 0 && q < TEST_QPS, "arm for a test QP");
          armed[q] = 1'b1;
        end
      end
      append_ready <= ($urandom_range(0, 2) != 0);
      arm_ready <= ($urandom_range(0, 2) != 0);
    end
  end

  // Retransmit expectations
  typedef struct {
    int q;
    int idx;
    logic [PSN_W-1:0] wr_psn;
    logic [PSN_W-1:0] psn;
    int npkts;
  } retx_exp_t;
  retx_exp_t retx_exp[$];
  logic [PSN_W-1:0] probe_exp[$];
  int retx_order[$];
  bit job_hold;
  bit job_eager;
  int urgent_order[4] = '{2, 3, 4, 5};

  // Job checker
  logic [NUM_PRIO-1:0] xoff_prev;
  logic job_new;

  task automatic check_fields(input int q, input wr_t w, input int sent);
    ctx_t c;
    logic [31:0] offset;
    c = ctx_mem[qp_of(q)];
    offset = 32'(sent * mtu_of(q));
    check(job.wr_opcode == w.wqe.opcode && job.imm == w.wqe.imm && job.rkey == w.wqe.rkey
          && job.msg_length == w.wqe.length, "WR fields of the job");
    check(job.local_addr == w.wqe.local_addr + ADDR_W'(offset), "local address advanced by the offset");
    check(job.remote_addr == w.wqe.remote_addr + 64'(offset), "remote address advanced by the offset");
    check(job.bytes_left == w.wqe.length - offset, "bytes left after the offset");
    check(job.wr_first == (sent == 0), "first-packet flag");
    check(job.mtu == c.cfg.mtu && job.ipv6 == c.cfg.ipv6 && job.prio == c.cfg.prio
          && job.dest_qp == c.cfg.dest_qp, "QP configuration in the job");
    check(job.path_idx == c.path.path_idx && job.route == c.cfg.paths[c.path.path_idx].route
          && job.sport == c.cfg.paths[c.path.path_idx].sport, "path of the job");
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready <= 1'b0;
      job_new = 1'b1;
    end else begin
      if (job_valid && job_new) begin
        check(!xoff_prev[job.prio], $sformatf("job issued for paused priority %0d", job.prio));
      end
      job_new = 1'b0;
      if (job_valid && job_ready) begin
        int q;
        q = qp_index(job.qp);
        job_new = 1'b1;
        if (is_blocked_qp(job.qp)) begin
          blocked_jobs++;
          check(blocked_released, $sformatf("job for qp %0d without receive credit", job.qp));
          check(!job.retx && !job.probe && job.psn == '0 && job.npkts == 8'd1 && job.sq_idx == '0
                && job.wr_first && job.wr_opcode == WR_WRITE_IMM && job.bytes_left == blocked_wqe.length,
                "job of a blocked QP once credit arrives");
        end else if (directed[job.qp]) begin
          int qp;
          int budget;
          int expect_n;
          int idx;
          int total;
          wqe_t w;
          qp = int'(job.qp);
          idx = int'(job.sq_idx);
          w = directed_ring[qp][idx];
          total = packets_of(int'(w.length), int'(seen_ctx[qp].cfg.mtu));
          directed_jobs[qp].push_back(job.retx ? -int'(job.npkts) : int'(job.npkts));
          directed_job_cycle[qp].push_back(cycle);
          job_log_qp.push_back(qp);
          if (directed_acked[qp]) begin
            ctx_mem[qp].retx.acked_psn = job.psn + PSN_W'(job.npkts);
          end
          if (job.retx) begin
            model_resend(qp, int'(job.npkts), int'(job.psn - directed_retx_wr_psn[qp]) + int'(job.npkts)
                         == directed_retx_total[qp], int'(w.length));
          end else begin
            check(job.psn == directed_next[qp] && idx == int'(seen_ctx[qp].sched.sq_ci),
                  "directed QP job at its next PSN and WR");
            if (directed_sent[qp] == 0) model_next_wr(qp, idx);
            model_new_job(qp, total - directed_sent[qp], int'(w.length), directed_sent[qp], int'(job.npkts),
                          int'(seen_ctx[qp].db.sq_pi) == idx + 1, w.opcode == WR_WRITE_IMM, budget, expect_n);
            check(int'(job.npkts) == expect_n, $sformatf("directed qp %0d job of %0d packets, model %0d", qp,
                                                          job.npkts, expect_n));
            directed_sent[qp] += int'(job.npkts);
            directed_next[qp] = directed_next[qp] + PSN_W'(job.npkts);
            if (directed_sent[qp] == total) directed_sent[qp] = 0;
          end
          expect_state(qp);
        end else if (q < 0 || q >= TEST_QPS) begin
          check(1'b0, "job for a test QP");
        end else if (job.probe) begin
          probe_jobs++;
          check(probe_exp.size() > 0 && job.psn == probe_exp[0] && job.npkts == 8'd1 && !job.retx,
                "probe job at the next PSN");
          if (probe_exp.size() > 0) void'(probe_exp.pop_front());
        end else if (job.retx) begin
          retx_exp_t e;
          int n;
          int k;
          retx_jobs++;
          k = -1;
          for (int i = 0; i < retx_exp.size() && k < 0; i++) begin
            if (qp_of(retx_exp[i].q) == job.qp) k = i;
          end
          retx_order.push_back(q);
          if (k < 0) begin
            check(1'b0, $sformatf("retransmit job for qp %0d not expected", job.qp));
          end else begin
            e = retx_exp[k];
            n = QUANTUM_BYTES / mtu_of(e.q);
            if (e.npkts < n) n = e.npkts;
            check(job.qp == qp_of(e.q) && job.psn == e.psn && int'(job.npkts) == n
                  && int'(job.sq_idx) == e.idx,
                  $sformatf("retransmit job psn %h n %0d, expected psn %h n %0d", job.psn, job.npkts, e.psn, n));
            check_fields(e.q, ring[e.q][e.idx], int'(job.psn - e.wr_psn));
            model_resend(int'(job.qp), int'(job.npkts),
                         int'(job.psn - e.wr_psn) + int'(job.npkts) == ring[e.q][e.idx].total,
                         int'(ring[e.q][e.idx].wqe.length));
            expect_state(int'(job.qp));
            retx_exp[k].psn = e.psn + PSN_W'(n);
            retx_exp[k].npkts = e.npkts - n;
            if (retx_exp[k].npkts == 0) retx_exp.delete(k);
          end
        end else begin
          wr_t w;
          int remaining;
          int expect_n;
          bit window_full;
          int budget;
          w = ring[q][ref_idx[q]];
          remaining = w.total - ref_sent[q];
          if (ref_sent[q] == 0) model_next_wr(int'(job.qp), ref_idx[q]);
          model_new_job(int'(job.qp), remaining, int'(w.wqe.length), ref_sent[q], int'(job.npkts),
                        int'(seen_ctx[job.qp].db.sq_pi) == ref_idx[q] + 1, w.wqe.opcode == WR_WRITE_IMM,
                        budget, expect_n);
          expect_state(int'(job.qp));
          new_jobs[q]++;
          check(job.psn == ref_next[q] && int'(job.sq_idx) == ref_idx[q],
                $sformatf("qp %0d job psn %h sq %0d, expected psn %h sq %0d", job.qp, job.psn,
                          job.sq_idx, ref_next[q], ref_idx[q]));
          window_full = 1'b0;
          foreach (acked_hist[q][i]) begin
            if (job.psn + PSN_W'(job.npkts) - acked_hist[q][i] == PSN_W'(WINDOW)) window_full = 1'b1;
          end
          if (window_full) window_jobs++;
          check(int'(job.npkts) == expect_n || (window_full && int'(job.npkts) < expect_n),
                $sformatf("qp %0d job of %0d packets, expected %0d", job.qp, job.npkts, expect_n));
          check((job.psn + PSN_W'(job.npkts) - acked[q]) <= PSN_W'(WINDOW), "window kept");
          check_fields(q, w, ref_sent[q]);
          if (ref_sent[q] == 0) begin
            append_req_t a;
            a.qp = job.qp;
            a.psn = job.psn;
            a.imm = (w.wqe.opcode == WR_WRITE_IMM);
            append_exp.push_back(a);
            if (a.imm) begin
              check(imm_started[q] < int'(ctx_mem[qp_of(q)].retx.credit_limit),
                    "write-with-immediate started within credit");
              imm_started[q]++;
            end
          end
          ref_sent[q] += int'(job.npkts);
          ref_next[q] = ref_next[q] + PSN_W'(job.npkts);
          if (ref_sent[q] == w.total) begin
            ref_idx[q]++;
            ref_sent[q] = 0;
          end
        end
      end
      job_ready <= !job_hold && (job_eager || ($urandom_range(0, 9) < 8));
      xoff_prev <= xoff;
    end
  end

  // Firmware and peer models. A doorbell never waits: both wake ports are
  // ready in every cycle after the one in which reset ends.
  int wake_refusals;
  logic rst_n_d;

  always @(posedge i_clk) begin
    rst_n_d <= i_rst_n;
    if (i_rst_n && rst_n_d && !(wake_ready && ack_wake_ready)) wake_refusals++;
  end

  logic [QP_W-1:0] wake_q[$];
  logic [QP_W-1:0] ack_wake_q[$];
  retx_piece_t piece_q[$];
  logic [QP_W-1:0] flush_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_valid <= 1'b0;
      ack_wake_valid <= 1'b0;
      piece_valid <= 1'b0;
      flush_valid <= 1'b0;
    end else begin
      if (flush_valid && flush_ready) begin
        void'(flush_q.pop_front());
        flush_valid <= 1'b0;
      end
      if ((!flush_valid || flush_ready) && flush_q.size() > 0) begin
        flush_valid <= 1'b1;
        flush.qp <= flush_q[0];
        flush.status <= ST_FLUSHED;
      end
      if (wake_valid && wake_ready) begin
        void'(wake_q.pop_front());
        wake_valid <= 1'b0;
      end
      if ((!wake_valid || wake_ready) && wake_q.size() > 0 && $urandom_range(0, 1) == 0) begin
        wake_valid <= 1'b1;
        wake_qp <= wake_q[0];
      end
      if (ack_wake_valid && ack_wake_ready) begin
        void'(ack_wake_q.pop_front());
        ack_wake_valid <= 1'b0;
      end
      if ((!ack_wake_valid || ack_wake_ready) && ack_wake_q.size() > 0) begin
        ack_wake_valid <= 1'b1;
        ack_wake_qp <= ack_wake_q[0];
      end
      if (piece_valid && piece_ready) begin
        void'(piece_q.pop_front());
        piece_valid <= 1'b0;
      end
      if ((!piece_valid || piece_ready) && piece_q.size() > 0) begin
        piece_valid <= 1'b1;
        piece <= piece_q[0];
      end
    end
  end

  task automatic post_wrs(input int q, input int count);
    for (int n = 0; n < count; n++) begin
      wr_t w;
      int len;
      int kind;
      kind = $urandom_range(0, 9);
      if (kind == 0) len = 0;
      else if (kind < 4) len = $urandom_range(1, mtu_of(q));
      else len = $urandom_range(1, 12 * mtu_of(q));
      if (q == SLOW_QP) len = $urandom_range(20 * mtu_of(q), 40 * mtu_of(q));
      w.wqe.opcode = ($urandom_range(0, 2) == 0) ? WR_WRITE_IMM : WR_WRITE;
      if (q == CREDIT_QP) w.wqe.opcode = WR_WRITE_IMM;
      w.wqe.imm = $urandom;
      w.wqe.local_addr = {16'($urandom), 32'($urandom)};
      w.wqe.remote_addr = {32'($urandom), 32'($urandom)};
      w.wqe.rkey = $urandom;
      w.wqe.length = 32'(len);
      w.total = (len == 0) ? 1 : (len + mtu_of(q) - 1) / mtu_of(q);
      ring[q][posted[q]] = w;
      posted[q]++;
    end
    wait_unlocked(int'(qp_of(q)));
    ctx_mem[qp_of(q)].db.sq_pi = SQ_IDX_W'(posted[q]);
    wake_q.push_back(qp_of(q));
  endtask

  // Peer: acknowledges sent PSNs with some lag and wakes the QP
  // A piece for the WR three from the end of QP q, tagged with its path
  function automatic retx_piece_t make_piece(input int q);
    retx_piece_t p;
    int idx;
    logic [PSN_W-1:0] wr_psn;
    idx = posted[q] - 3;
    wr_psn = ref_next[q];
    for (int i = posted[q] - 1; i >= idx; i--) wr_psn = wr_psn - PSN_W'(ring[q][i].total);
    p = '0;
    p.qp = qp_of(q);
    p.path_idx = ctx_mem[qp_of(q)].path.path_idx;
    p.sq_idx = SQ_IDX_W'(idx);
    p.wr_psn = wr_psn;
    p.psn = wr_psn;
    p.npkts = 16'(ring[q][idx].total);
    return p;
  endfunction

  task automatic push_retx_exp(input int q, input retx_piece_t p);
    retx_exp_t e;
    e.q = q;
    e.idx = int'(p.sq_idx);
    e.wr_psn = p.wr_psn;
    e.psn = p.psn;
    e.npkts = int'(p.npkts);
    retx_exp.push_back(e);
  endtask

  task automatic ack_to(input int q, input logic [PSN_W-1:0] psn);
    wait_unlocked(int'(qp_of(q)));
    acked[q] = psn;
    acked_hist[q].push_back(psn);
    ctx_mem[qp_of(q)].retx.acked_psn = psn;
    ack_wake_q.push_back(qp_of(q));
  endtask

  bit acks_on;

  task automatic peer(input int q);
    while (acks_on) begin
      repeat ((q == SLOW_QP) ? $urandom_range(10000, 14000) : $urandom_range(20, 200)) @(posedge i_clk);
      if (ref_next[q] != acked[q]) begin
        logic [PSN_W-1:0] span;
        span = ref_next[q] - acked[q];
        ack_to(q, acked[q] + PSN_W'($urandom_range(1, int'(span))));
      end
    end
  endtask


  // Directed QPs start with an empty bucket stamped now
  task automatic start_directed(input int qp, input int mtu, input logic [15:0] rate, input int prio);
    ctx_t c;
    logic [11:0] stamp;
    stamp = now[11:0];
    c = '0;
    c.db.state = QPS_RTS;
    c.cfg.mtu = mtu_e'(mtu);
    c.cfg.prio = 3'(prio);
    c.cfg.sq_log_size = 4'd8;
    c.path.rate = rate;
    c.retx.credit_limit = 12'd2000;
    c.sched.next_psn = 24'h000100;
    c.retx.acked_psn = 24'h000100;
    c.sched.token_time = stamp;
    wait_unlocked(qp);
    ctx_mem[qp] = c;
    seen_ctx[qp] = c;
    directed[qp] = 1'b1;
    directed_sent[qp] = 0;
    directed_next[qp] = 24'h000100;
    m_deficit[qp] = 0;
    m_tokens[qp] = 0;
    m_token_time[qp] = int'(stamp);
  endtask

  task automatic post_directed(input int qp, input int length);
    wqe_t w;
    int idx;
    w = '0;
    w.opcode = WR_WRITE;
    w.length = 32'(length);
    w.local_addr = 48'h10_0000;
    w.remote_addr = 64'h20_0000;
    wait_unlocked(qp);
    idx = int'(ctx_mem[qp].db.sq_pi);
    directed_ring[qp][idx] = w;
    ctx_mem[qp].db.sq_pi = SQ_IDX_W'(idx + 1);
    wake_q.push_back(QP_W'(qp));
  endtask

  // Lets exactly one held WQE read land, the QP's next one
  task automatic land_one(input int qp);
    @(negedge i_clk);
    result_hold = 1'b0;
    wait (fetched_valid && int'(fetched.qp) == qp || cycle > 900000);
    @(negedge i_clk);
    result_hold = 1'b1;
    wait (!fetched_valid || cycle > 900000);
  endtask

  task automatic wait_directed_idle(input int qp, input int limit);
    int waited;
    waited = 0;
    while (waited < limit && !(ctx_mem[qp].sched.list == 2'd0 && !locked[qp]
                               && ctx_mem[qp].sched.sq_ci == ctx_mem[qp].db.sq_pi)) begin
      @(posedge i_clk);
      waited++;
    end
    repeat (60) @(posedge i_clk);
  endtask

  task automatic expect_jobs(input int qp, input int want[$], input string what);
    string got;
    got = "";
    foreach (directed_jobs[qp][i]) got = {got, $sformatf(" %0d", directed_jobs[qp][i])};
    check(directed_jobs[qp] == want, $sformatf("%s: jobs%s", what, got));
    directed_jobs[qp].delete();
  endtask

  // Every park of the QP is followed by its WQE read at the computed slot.
  // A park decided before the splice of the last boundary counts from the
  // slot before it.
  task automatic check_wakes(input int qp, input string what, output int count);
    count = 0;
    foreach (parks[i]) begin
      if (parks[i].qp == qp) begin
        int f;
        int due;
        bit recent;
        f = -1;
        foreach (fetch_cycles[qp][j]) if (f < 0 && fetch_cycles[qp][j] > parks[i].cycle) f = j;
        due = parks[i].boundary + parks[i].slots;
        recent = (parks[i].boundary > 0) && (parks[i].cycle - boundary_cycles[parks[i].boundary - 1] < 40);
        count++;
        check(f >= 0, $sformatf("%s: no wake after the park at cycle %0d", what, parks[i].cycle));
        if (f >= 0) begin
          check(fetch_boundaries[qp][f] == due || (recent && fetch_boundaries[qp][f] == due - 1),
                $sformatf("%s: parked at slot %0d for %0d slots (shortfall %0d), woken at slot %0d", what,
                          parks[i].boundary, parks[i].slots, parks[i].shortfall, fetch_boundaries[qp][f]));
          check(fetch_cycles[qp][f] - boundary_cycles[fetch_boundaries[qp][f] - 1] < 300,
                $sformatf("%s: wake %0d cycles after its slot", what,
                          fetch_cycles[qp][f] - boundary_cycles[fetch_boundaries[qp][f] - 1]));
        end
      end
    end
  endtask

  function automatic bit qp_done(input int q);
    return ref_idx[q] == posted[q];
  endfunction

  task automatic wait_all_sent(input int limit);
    int waited;
    bit all_done;
    waited = 0;
    all_done = 1'b0;
    while (!all_done && waited < limit) begin
      @(posedge i_clk);
      waited++;
      all_done = 1'b1;
      for (int q = 0; q < TEST_QPS; q++) if (!qp_done(q)) all_done = 1'b0;
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    retx_jobs = 0;
    window_jobs = 0;
    probe_jobs = 0;
    retx_fetches = 0;
    refetches = 0;
    blocked_fetches = 0;
    blocked_jobs = 0;
    blocked_released = 1'b0;
    blocked_wqe = '0;
    leave_slot = -1;
    now = 32'd5000;
    tick = 1'b0;
    xoff = '0;
    xoff_prev = '0;
    i_rst_n = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.pace_200g = 1'b1;
    cfg.drr_quantum = 17'(QUANTUM_BYTES);
    wake_valid = 1'b0;
    flush_valid = 1'b0;
    flush = '0;
    ack_wake_valid = 1'b0;
    piece_valid = 1'b0;
    fetched_valid = 1'b0;
    fetch_ready = 1'b0;
    append_ready = 1'b0;
    arm_ready = 1'b0;
    job_ready = 1'b0;
    job_hold = 1'b0;
    job_eager = 1'b0;
    fetch_hold = 1'b0;
    wake_refusals = 0;
    result_hold = 1'b0;
    ahead_fetches = 0;
    fetch_latency = 0;
    ahead_room = 1'b0;
    ctx_req_ready = 1'b0;
    ctx_rsp_valid = 1'b0;
    ctx_wr_ready = 1'b0;
    wake_qp = '0;
    ack_wake_qp = '0;
    piece = '0;
    aside_query_qp = '0;
    fetched = '0;
    for (int i = 0; i < NUM_QP; i++) begin
      ctx_mem[i] = '0;
      locked[i] = 1'b0;
    end
    for (int q = 0; q < TEST_QPS; q++) begin
      ctx_t c;
      logic [PSN_W-1:0] init_psn;
      c = '0;
      init_psn = (q % 2 == 0) ? 24'hFFFFC0 + 24'(q) : 24'($urandom);
      c.db.state = QPS_RTS;
      c.cfg.mtu = mtu_e'(q % 3);
      c.cfg.ipv6 = q[0];
      c.cfg.prio = 3'(q + 1);
      c.cfg.sq_log_size = 4'd8;
      c.cfg.sq_base = {4'h0, 32'($urandom)};
      c.cfg.dest_qp = 16'($urandom);
      for (int p = 0; p < NUM_PATH; p++) begin
        c.cfg.paths[p].route = 4'($urandom);
        c.cfg.paths[p].sport = 16'($urandom);
      end
      c.path.path_idx = 2'($urandom);
      c.path.rate = (q == PACED_QP) ? 16'h4000 : 16'hFFFF;
      c.sched.next_psn = init_psn;
      c.retx.acked_psn = init_psn;
      c.retx.credit_limit = (q == CREDIT_QP) ? 12'd3 : 12'd2000;
      ctx_mem[qp_of(q)] = c;
      ref_idx[q] = 0;
      ref_sent[q] = 0;
      ref_next[q] = init_psn;
      acked[q] = init_psn;
      acked_hist[q].push_back(init_psn);
      posted[q] = 0;
      fetch_idx[q] = 0;
      max_fetched[q] = -1;
      imm_started[q] = 0;
      new_jobs[q] = 0;
      armed[q] = 1'b0;
    end
    repeat (5) @(posedge i_clk);
    check(!job_valid && !fetch_valid && !append_valid && !arm_valid && !ctx_req_valid
          && !wake_ready && !ack_wake_ready && !piece_ready && !fetched_ready && !slot_free_valid,
          "outputs idle in reset");
    i_rst_n <= 1'b1;

    // New data on every QP, with slow acknowledgment on one and a low credit limit on another
    acks_on = 1'b1;
    for (int q = 0; q < TEST_QPS; q++) begin
      fork
        automatic int qq = q;
        peer(qq);
      join_none
    end
    for (int round = 0; round < 3; round++) begin
      for (int q = 0; q < TEST_QPS; q++) post_wrs(q, WRS_PER_QP / 3);
      repeat (3000) @(posedge i_clk);
    end

    // Pause one priority for a while; the other QPs must keep sending
    begin
      int jobs_before [TEST_QPS];
      int others;
      for (int q = 0; q < TEST_QPS; q++) post_wrs(q, 2);
      @(negedge i_clk);
      xoff[ctx_mem[qp_of(PAUSE_QP)].cfg.prio] = 1'b1;
      for (int q = 0; q < TEST_QPS; q++) jobs_before[q] = new_jobs[q];
      repeat (4000) @(posedge i_clk);
      others = 0;
      for (int q = 0; q < TEST_QPS; q++) if (q != PAUSE_QP) others += new_jobs[q] - jobs_before[q];
      check(new_jobs[PAUSE_QP] - jobs_before[PAUSE_QP] <= 1, "paused QP holds back");
      check(others > 0 || (qp_done(0) && qp_done(5)), "other QPs keep sending during the pause");
      @(negedge i_clk);
      xoff = '0;
    end

    // The credit-limited QP stops at its limit until credit is raised
    repeat (4000) @(posedge i_clk);
    check(imm_started[CREDIT_QP] == 3, $sformatf("credit-limited QP started %0d of 3", imm_started[CREDIT_QP]));
    wait_unlocked(int'(qp_of(CREDIT_QP)));
    ctx_mem[qp_of(CREDIT_QP)].retx.credit_limit = 12'd2000;
    ack_wake_q.push_back(qp_of(CREDIT_QP));

    wait_all_sent(200000);
    for (int q = 0; q < TEST_QPS; q++) begin
      check(qp_done(q), $sformatf("qp %0d sent %0d of %0d WRs", qp_of(q), ref_idx[q], posted[q]));
      check(armed[q], "arm on the first job");
    end
    acks_on = 1'b0;
    repeat (1500) @(posedge i_clk);
    for (int q = 0; q < TEST_QPS; q++) begin
      if (acked[q] != ref_next[q]) ack_to(q, ref_next[q]);
    end
    repeat (500) @(posedge i_clk);

    // Retransmit pieces of WRs already sent, one partly acknowledged, and a probe
    for (int q = 0; q < TEST_QPS; q++) begin
      int idx;
      logic [PSN_W-1:0] wr_psn;
      retx_piece_t p;
      retx_exp_t e;
      // Walk back to the start PSN of a WR a few from the end
      idx = posted[q] - 3;
      wr_psn = ref_next[q];
      for (int i = posted[q] - 1; i >= idx; i--) wr_psn = wr_psn - PSN_W'(ring[q][i].total);
      p = '0;
      p.qp = qp_of(q);
      p.sq_idx = SQ_IDX_W'(idx);
      p.wr_psn = wr_psn;
      p.psn = wr_psn;
      p.npkts = 16'(ring[q][idx].total);
      p.path_idx = ctx_mem[qp_of(q)].path.path_idx;
      // Rewind the acknowledged PSN so the piece is still outstanding
      wait_unlocked(int'(qp_of(q)));
      ctx_mem[qp_of(q)].retx.acked_psn = wr_psn;
      acked[q] = wr_psn;
      e.q = q;
      e.idx = idx;
      e.wr_psn = wr_psn;
      e.psn = wr_psn;
      e.npkts = ring[q][idx].total;
      retx_exp.push_back(e);
      piece_q.push_back(p);
    end
    begin
      retx_piece_t p;
      p = '0;
      p.qp = qp_of(0);
      p.probe = 1'b1;
      piece_q.push_back(p);
      probe_exp.push_back(ref_next[0]);
    end
    repeat (6000) @(posedge i_clk);
    check(retx_exp.size() == 0, $sformatf("%0d retransmit pieces not served", retx_exp.size()));
    check(probe_exp.size() == 0, "probe served");

    // A piece of a paused priority is set aside and gives its WQE slot back,
    // and a piece of another priority queued behind it is still sent. At XON
    // the set-aside piece comes back as a range on its own path.
    begin
      retx_piece_t held;
      retx_piece_t other;
      int free_retx;
      @(negedge i_clk);
      xoff[ctx_mem[qp_of(0)].cfg.prio] = 1'b1;
      held = make_piece(0);
      held.npkts = 16'd2;
      other = make_piece(1);
      for (int k = 0; k < 2; k++) begin
        wait_unlocked(int'(qp_of(k)));
        ctx_mem[qp_of(k)].retx.acked_psn = (k == 0) ? held.wr_psn : other.wr_psn;
        acked[k] = (k == 0) ? held.wr_psn : other.wr_psn;
      end
      push_retx_exp(1, other);
      aside_log.delete();
      piece_q.push_back(held);
      piece_q.push_back(other);
      aside_query_qp = held.qp;
      repeat (4000) @(posedge i_clk);
      check(aside_query_hit, "no set-aside resend found for the paused QP");
      free_retx = 0;
      for (int s = NEW_SLOTS; s < WQE_SLOTS; s++) free_retx += int'(!slot_used[s]);
      check(retx_exp.size() == 0, "a piece queued behind a paused one was not sent");
      check(aside_log.size() == 0, "a set-aside piece came back during the pause");
      check(free_retx == WQE_SLOTS_RETX, $sformatf("%0d retransmit slots free during the pause", free_retx));
      @(negedge i_clk);
      xoff = '0;
      repeat (200) @(posedge i_clk);
      check(!aside_query_hit, "the set-aside resend is still found after it went back");
      check(aside_log.size() == 1, $sformatf("%0d set-aside pieces came back at XON", aside_log.size()));
      if (aside_log.size() == 1) begin
        check(aside_log[0].qp == held.qp && aside_log[0].psn_lo == held.psn
              && aside_log[0].psn_hi == held.psn + PSN_W'(1) && aside_log[0].path_known
              && aside_log[0].path_idx == held.path_idx && !aside_log[0].probe && !aside_log[0].urgent,
              $sformatf("set-aside piece came back as QP %0d [%0d, %0d] path %0d", aside_log[0].qp,
                        aside_log[0].psn_lo, aside_log[0].psn_hi, aside_log[0].path_idx));
      end
    end

    // Pieces wholly below the acknowledged PSN give no job and return their slot
    for (int q = 0; q < 2; q++) begin
      retx_piece_t p;
      wait_unlocked(int'(qp_of(q)));
      ctx_mem[qp_of(q)].retx.acked_psn = ref_next[q];
      acked[q] = ref_next[q];
      p = '0;
      p.qp = qp_of(q);
      p.sq_idx = SQ_IDX_W'(posted[q] - 1);
      p.wr_psn = ref_next[q] - PSN_W'(ring[q][posted[q] - 1].total);
      p.psn = p.wr_psn;
      p.npkts = 16'(ring[q][posted[q] - 1].total);
      p.path_idx = ctx_mem[qp_of(q)].path.path_idx;
      piece_q.push_back(p);
    end
    repeat (3000) @(posedge i_clk);

    // A piece lost on another path than the QP's own is dropped before its
    // WQE is fetched, because the QP has migrated since
    begin
      retx_piece_t p;
      int fetches_before;
      int jobs_before;
      fetches_before = retx_fetches;
      jobs_before = retx_order.size();
      p = make_piece(2);
      p.path_idx = ctx_mem[qp_of(2)].path.path_idx + 2'd1;
      piece_q.push_back(p);
      repeat (1000) @(posedge i_clk);
      check(retx_fetches == fetches_before && retx_order.size() == jobs_before,
            "piece from before a migration fetched or sent");
    end

    // An urgent piece goes ahead of the ordinary ones queued before it, and a
    // queued piece of a QP that migrates meanwhile is dropped. Jobs are held
    // until every piece is fetched.
    begin
      int first_urgent;
      int last_other;
      job_hold = 1'b1;
      retx_order.delete();
      foreach (urgent_order[i]) begin
        retx_piece_t p;
        p = make_piece(urgent_order[i]);
        p.urgent = (i == 3);
        piece_q.push_back(p);
        if (i != 1) push_retx_exp(urgent_order[i], p);
      end
      repeat (2000) @(posedge i_clk);
      wait_unlocked(int'(qp_of(urgent_order[1])));
      ctx_mem[qp_of(urgent_order[1])].path.path_idx = ctx_mem[qp_of(urgent_order[1])].path.path_idx + 2'd1;
      job_hold = 1'b0;
      repeat (3000) @(posedge i_clk);
      first_urgent = -1;
      last_other = -1;
      foreach (retx_order[i]) begin
        if (retx_order[i] == urgent_order[3] && first_urgent < 0) first_urgent = i;
        if (retx_order[i] != urgent_order[3]) last_other = i;
        check(retx_order[i] != urgent_order[1], "job of a piece queued before its QP migrated");
      end
      check(first_urgent >= 0 && first_urgent <= 1 && first_urgent < last_other,
            $sformatf("urgent piece served as job %0d of %0d", first_urgent, retx_order.size()));
      check(retx_exp.size() == 0, $sformatf("%0d retransmit pieces not served", retx_exp.size()));
    end

    // An urgent piece is taken and its fetch offered while an ordinary
    // piece's fetch still waits, and the urgent fetch is taken first
    begin
      retx_piece_t p;
      bit offered;
      fetch_hold = 1'b1;
      retx_fetch_order.delete();
      p = make_piece(4);
      piece_q.push_back(p);
      push_retx_exp(4, p);
      repeat (300) @(posedge i_clk);
      p = make_piece(5);
      p.urgent = 1'b1;
      piece_q.push_back(p);
      push_retx_exp(5, p);
      offered = 1'b0;
      repeat (300) begin
        @(posedge i_clk);
        if (fetch_valid && fetch.urgent && fetch.retx && int'(fetch.qp) == int'(qp_of(5))) offered = 1'b1;
      end
      check(offered, "urgent fetch offered while an ordinary fetch waits");
      @(negedge i_clk);
      fetch_hold = 1'b0;
      repeat (3000) @(posedge i_clk);
      check(retx_fetch_order.size() == 2 && retx_fetch_order[0] == int'(qp_of(5))
            && retx_fetch_order[1] == int'(qp_of(4)), "urgent fetch taken before the ordinary one");
      check(retx_exp.size() == 0, $sformatf("%0d retransmit pieces not served", retx_exp.size()));
    end

    // Final state
    for (int s = 0; s < WQE_SLOTS; s++) check(!slot_used[s], $sformatf("slot %0d returned", s));
    check(append_seen.size() == append_exp.size(), "one append per started WR");
    for (int i = 0; i < append_seen.size() && i < append_exp.size(); i++) begin
      check(append_seen[i] == append_exp[i], "append matches the WR start");
    end
    // The two pieces of the pause case are fetched once each, the set-aside one
    // before it reaches the head
    check(retx_fetches == TEST_QPS + 4 + 2 + $size(urgent_order), "one retransmit fetch per piece");
    for (int q = 0; q < TEST_QPS; q++) begin
      check(ctx_mem[qp_of(q)].sched.list == 2'd0, "QP idle at the end");
      check(ctx_mem[qp_of(q)].sched.sq_ci == SQ_IDX_W'(posted[q]), "consumer index at the end");
    end

    check(window_jobs > 0, "the window was filled at least once");
    check(refetches > 0, "a blocked QP read its WR again");

    // More QPs blocked on receive credit than there are new-data slots; an
    // unblocked QP must still be served
    blocked_wqe = '0;
    blocked_wqe.opcode = WR_WRITE_IMM;
    blocked_wqe.length = 32'd100;
    blocked_wqe.local_addr = 48'h1000;
    blocked_wqe.remote_addr = 64'h2000;
    for (int k = 0; k < BLOCKED_QPS; k++) begin
      ctx_t c;
      c = '0;
      c.db.state = QPS_RTS;
      c.db.sq_pi = 16'd1;
      c.cfg.sq_log_size = 4'd4;
      c.path.rate = 16'hFFFF;
      wait_unlocked(BLOCKED_BASE + k);
      ctx_mem[BLOCKED_BASE + k] = c;
      wake_q.push_back(QP_W'(BLOCKED_BASE + k));
    end
    repeat (6000) @(posedge i_clk);
    check(blocked_fetches >= BLOCKED_QPS, $sformatf("%0d fetches for %0d blocked QPs", blocked_fetches, BLOCKED_QPS));
    begin
      int held;
      held = 0;
      for (int k = 0; k < BLOCKED_QPS; k++) if (ctx_mem[BLOCKED_BASE + k].sched.slot_valid) held++;
      check(held == 0, $sformatf("%0d QPs blocked on credit hold a WQE slot", held));
    end
    post_wrs(0, 3);
    wait_all_sent(30000);
    check(qp_done(0), $sformatf("unblocked qp %0d sent %0d of %0d WRs while %0d QPs wait for credit",
                                qp_of(0), ref_idx[0], posted[0], BLOCKED_QPS));

    // Credit for every blocked QP: each reads its WR again and sends it
    blocked_released = 1'b1;
    for (int k = 0; k < BLOCKED_QPS; k++) begin
      wait_unlocked(BLOCKED_BASE + k);
      ctx_mem[BLOCKED_BASE + k].retx.credit_limit = 12'd1;
      ack_wake_q.push_back(QP_W'(BLOCKED_BASE + k));
    end
    repeat (8000) @(posedge i_clk);
    check(blocked_jobs == BLOCKED_QPS, $sformatf("%0d of %0d blocked QPs sent once credit came", blocked_jobs,
                                                 BLOCKED_QPS));
    for (int s = 0; s < WQE_SLOTS; s++) check(!slot_used[s], $sformatf("slot %0d returned at the end", s));
    for (int k = 0; k < BLOCKED_QPS; k++) begin
      check(ctx_mem[BLOCKED_BASE + k].sched.sq_ci == 16'd1 && ctx_mem[BLOCKED_BASE + k].sched.imm_started == 12'd1,
            "blocked QP finished its WR");
    end

    // A QP taken out of RTS while its fetch is outstanding: the fetch
    // completes later and must return exactly its own slot
    begin
      ctx_t c;
      int waited;
      c = '0;
      c.db.state = QPS_RTS;
      c.db.sq_pi = 16'd1;
      c.cfg.sq_log_size = 4'd4;
      c.path.rate = 16'hFFFF;
      c.retx.credit_limit = 12'd1;
      wait_unlocked(LEAVE_QP);
      ctx_mem[LEAVE_QP] = c;
      leave_frees.delete();
      wake_q.push_back(QP_W'(LEAVE_QP));
      waited = 0;
      while (leave_slot < 0 && waited < 2000) begin
        @(posedge i_clk);
        waited++;
      end
      check(leave_slot > 0, "fetch issued for the leaving QP");
      wait_unlocked(LEAVE_QP);
      check(fetch_q.size() == 1, "the leaving QP's fetch is still outstanding");
      ctx_mem[LEAVE_QP].db.state = QPS_ERROR;
      repeat (1000) @(posedge i_clk);
      check(leave_frees.size() == 1 && leave_frees[0] == leave_slot,
            $sformatf("%0d slots freed (first %0d) after the fetch of a QP out of RTS, expected slot %0d",
                      leave_frees.size(), (leave_frees.size() > 0) ? leave_frees[0] : -1, leave_slot));
      check(!slot_used[leave_slot], "slot of the leaving QP returned");
      check(ctx_mem[LEAVE_QP].sched.list == 2'd0 && !ctx_mem[LEAVE_QP].sched.slot_valid,
            "QP out of RTS left the fetch list without a slot");
    end


    // Model state of every test QP, resend debts included
    repeat (20) @(posedge i_clk);
    for (int q = 0; q < TEST_QPS; q++) check_state(int'(qp_of(q)));

    // Deficit carry and loss: with a quantum of 13,000 bytes a job holds at
    // most 12 packets of 1 KB, and a turn that keeps a full packet of deficit
    // goes on in a job of its own. A WR that ends leaves nothing behind.
    begin
      int want[$];
      start_directed(DRR_QP, 0, 16'hFFFF, 2);
      post_directed(DRR_QP, 60 * 1024);
      wait_directed_idle(DRR_QP, 20000);
      want = '{12, 12, 1, 12, 1, 12, 10};
      expect_jobs(DRR_QP, want, "carry between turns");
      check(!ctx_mem[DRR_QP].sched_ext.deficit_valid, "deficit lost when the last WR ends");
      post_directed(DRR_QP, 60 * 1024);
      wait_directed_idle(DRR_QP, 20000);
      expect_jobs(DRR_QP, want, "deficit lost with the last WR");

      // A short WR reads the next one ahead, and the turn goes on into it
      // with the 9,928 bytes that it left
      post_directed(DRR_QP, 3 * 1024);
      post_directed(DRR_QP, 60 * 1024);
      wait_directed_idle(DRR_QP, 20000);
      want = '{3, 9, 12, 1, 12, 1, 12, 12, 1};
      expect_jobs(DRR_QP, want, "turn across a WR end");

      // The smallest quantum, one 4,096-byte packet
      @(negedge i_clk);
      cfg.drr_quantum = 17'd4096;
      post_directed(DRR_QP, 10 * 1024);
      wait_directed_idle(DRR_QP, 20000);
      want = '{4, 4, 2};
      expect_jobs(DRR_QP, want, "quantum of 4,096 bytes");
      @(negedge i_clk);
      cfg.drr_quantum = 17'(QUANTUM_BYTES);
    end

    // Resends charge the deficit: 20 packets in jobs of 12 and 8 leave
    // -20,480 bytes, so a turn without a job and the next one send 5 packets.
    begin
      int want[$];
      retx_piece_t p;
      wait_unlocked(DRR_QP);
      p = '0;
      p.qp = QP_W'(DRR_QP);
      p.sq_idx = 16'd4;
      p.wr_psn = ctx_mem[DRR_QP].sched.next_psn - 24'd10 - 24'd60;
      p.psn = p.wr_psn;
      p.npkts = 16'd20;
      p.path_idx = ctx_mem[DRR_QP].path.path_idx;
      ctx_mem[DRR_QP].retx.acked_psn = p.wr_psn;
      directed_retx_wr_psn[DRR_QP] = p.wr_psn;
      directed_retx_total[DRR_QP] = 60;
      piece_q.push_back(p);
      repeat (2000) @(posedge i_clk);
      want = '{-12, -8};
      expect_jobs(DRR_QP, want, "resend in quantum jobs");
      check(ctx_mem[DRR_QP].sched_ext.deficit_valid && ctx_mem[DRR_QP].sched_ext.deficit_hi == 2'd0
            && m_deficit[DRR_QP] == -20480, $sformatf("deficit bits 17:16 %0d after the resends, model %0d",
                                                      ctx_mem[DRR_QP].sched_ext.deficit_hi, m_deficit[DRR_QP]));
      wait_unlocked(DRR_QP);
      ctx_mem[DRR_QP].retx.acked_psn = ctx_mem[DRR_QP].sched.next_psn;
      post_directed(DRR_QP, 60 * 1024);
      wait_directed_idle(DRR_QP, 20000);
      want = '{5, 12, 1, 12, 12, 1, 12, 1, 4};
      expect_jobs(DRR_QP, want, "debt repaid by turns");
    end

    // Pacing wheel. WHEEL_QP waits about 22 slots a packet, and SPAN_QP's
    // first wait is past the span and is computed again at the far end.
    begin
      int wakes;
      start_directed(WHEEL_QP, 2, 16'h0400, 5);
      start_directed(SPAN_QP, 2, 16'd57, 4);
      post_directed(WHEEL_QP, 6 * 4096);
      post_directed(SPAN_QP, 2 * 4096);

      wait_directed_idle(WHEEL_QP, 200000);
      wait_directed_idle(SPAN_QP, 200000);
      repeat (400) @(posedge i_clk);

      check(directed_jobs[WHEEL_QP].size() >= 3, "paced QP sent in several jobs");
      check_wakes(WHEEL_QP, "wheel", wakes);
      check(wakes >= 3, $sformatf("%0d parks of the paced QP", wakes));
      directed_jobs[WHEEL_QP].delete();

      check_wakes(SPAN_QP, "span", wakes);
      check(wakes >= 2, $sformatf("%0d parks of the QP past the span", wakes));
      begin
        int first;
        int second;
        first = -1;
        second = -1;
        foreach (parks[i]) begin
          if (parks[i].qp == SPAN_QP && first < 0) first = i;
          else if (parks[i].qp == SPAN_QP && second < 0) second = i;
        end
        check(first >= 0 && parks[first].slots == 255, "a wait past the span parks at the far end");
        check(second >= 0 && parks[second].slots < 255, "the wait is computed again at the far end");
      end
      check(directed_jobs[SPAN_QP].size() == 2, "QP past the span sent both packets");
      directed_jobs[SPAN_QP].delete();
    end

    // FLUSH_QP is flushed while it is parked, beside WHEEL_QP parked for
    // about 22 slots. The flush sweeps the wheel, so WHEEL_QP is woken early
    // and parked again, and FLUSH_QP, opened again unpaced, sends at once.
    begin
      int fetches_at_park;
      int bystander_fetches;
      int flush_cycle;
      start_directed(WHEEL_QP, 2, 16'h0400, 5);
      start_directed(FLUSH_QP, 2, 16'h0100, 3);
      post_directed(WHEEL_QP, 2 * 4096);
      post_directed(FLUSH_QP, 2 * 4096);

      wait (parks.size() > 0 && parks[$].qp == FLUSH_QP || directed_jobs[FLUSH_QP].size() > 1 || cycle > 900000);
      // The job whose write-back parked the QP leaves a few cycles later
      repeat (40) @(posedge i_clk);
      wait (ctx_mem[WHEEL_QP].sched.list == 2'd3 || cycle > 900000);
      repeat (40) @(posedge i_clk);
      fetches_at_park = fetch_cycles[FLUSH_QP].size();
      bystander_fetches = fetch_cycles[WHEEL_QP].size();
      check(directed_jobs[FLUSH_QP].size() == 1, "flush QP parked after its first packet");
      check(directed_jobs[WHEEL_QP].size() == 1, "bystander parked after its first packet");
      wait_unlocked(FLUSH_QP);
      ctx_mem[FLUSH_QP].db.state = QPS_ERROR;
      flush_q.push_back(QP_W'(FLUSH_QP));
      flush_cycle = cycle;
      wait (flush_q.size() == 0 || cycle > 900000);
      check(cycle - flush_cycle < 480, "flush of a parked QP taken within 1 us");
      repeat (100) @(posedge i_clk);
      check(ctx_mem[FLUSH_QP].sched.list == 2'd0 && !ctx_mem[FLUSH_QP].sched.slot_valid && !locked[FLUSH_QP],
            $sformatf("parked QP off the wheel %0d cycles after its flush", cycle - flush_cycle));

      // The sweep reaches every bucket within 256 cycles and the wake queue
      // is read soon after
      wait (fetch_cycles[WHEEL_QP].size() > bystander_fetches || cycle - flush_cycle > 2000);
      check(fetch_cycles[WHEEL_QP].size() > bystander_fetches,
            $sformatf("parked bystander woken %0d cycles after the flush", cycle - flush_cycle));
      repeat (200) @(posedge i_clk);
      check(directed_jobs[FLUSH_QP].size() == 1, "no job for the flushed QP after its park");
      check(fetch_cycles[FLUSH_QP].size() == fetches_at_park, "no WQE read for the flushed QP after its park");
      check(ctx_mem[FLUSH_QP].sched.list == 2'd0 && !ctx_mem[FLUSH_QP].sched.slot_valid,
            "flushed QP stays off the lists");

      // Reset and opened again, not paced
      directed_jobs[FLUSH_QP].delete();
      start_directed(FLUSH_QP, 2, 16'hFFFF, 3);
      post_directed(FLUSH_QP, 4096);
      begin
        int ring_cycle;
        ring_cycle = cycle;
        wait (directed_jobs[FLUSH_QP].size() > 0 || cycle - ring_cycle > 4800);
        check(directed_jobs[FLUSH_QP].size() > 0,
              $sformatf("QP opened again after a flush on the wheel sent %0d cycles after its doorbell",
                        cycle - ring_cycle));
      end

      wait_directed_idle(WHEEL_QP, 200000);
      wait_directed_idle(FLUSH_QP, 200000);
      check(directed_jobs[WHEEL_QP].size() == 2, "bystander sent both packets after the sweep");
      directed_jobs[WHEEL_QP].delete();
      directed_jobs[FLUSH_QP].delete();
    end

    // XOFF with a QP on the wheel: it wakes at its slot but sends nothing
    // until its priority is released
    begin
      int wakes;
      int jobs_before;
      start_directed(XOFF_QP, 2, 16'h0800, 6);
      post_directed(XOFF_QP, 3 * 4096);
      wait (parks.size() > 0 && parks[$].qp == XOFF_QP || cycle > 900000);
      @(negedge i_clk);
      xoff[6] = 1'b1;
      // The job whose write-back parked the QP was decided before the pause
      repeat (40) @(posedge i_clk);
      jobs_before = directed_jobs[XOFF_QP].size();
      repeat (8000) @(posedge i_clk);
      check(directed_jobs[XOFF_QP].size() == jobs_before, "no job while the priority is paused");
      check(fetch_cycles[XOFF_QP].size() >= 2, "parked QP woke during the pause");
      @(negedge i_clk);
      xoff[6] = 1'b0;
      wait_directed_idle(XOFF_QP, 40000);
      check(directed_jobs[XOFF_QP].size() > jobs_before, $sformatf("QP sent after the pause (list %0d, slot %0d, sq %0d of %0d, tokens %0d)",
            ctx_mem[XOFF_QP].sched.list, ctx_mem[XOFF_QP].sched.slot_valid, ctx_mem[XOFF_QP].sched.sq_ci,
            ctx_mem[XOFF_QP].db.sq_pi, ctx_mem[XOFF_QP].sched.tokens));
      check_wakes(XOFF_QP, "xoff", wakes);
    end
    for (int s = 0; s < WQE_SLOTS; s++) check(!slot_used[s], $sformatf("slot %0d returned after the wheel", s));

    // The fetch queue and the wake queue share the fetch port in turns.
    // DRR_QP's fetch holds the port while WHEEL_QP wakes and RATE_QP joins
    // the fetch queue, and both are fetched one right after the other.
    begin
      int parks_before;
      int wheel_fetches;
      int due;
      parks_before = parks.size();
      start_directed(WHEEL_QP, 2, 16'h0400, 5);
      post_directed(WHEEL_QP, 2 * 4096);
      wait (parks.size() > parks_before && parks[$].qp == WHEEL_QP || cycle > 900000);
      due = parks[$].boundary + parks[$].slots;
      wheel_fetches = fetch_cycles[WHEEL_QP].size();
      @(negedge i_clk);
      fetch_hold = 1'b1;
      start_directed(DRR_QP, 0, 16'hFFFF, 2);
      post_directed(DRR_QP, 4 * 1024);
      wait (boundaries >= due || cycle > 900000);
      repeat (100) @(posedge i_clk);
      start_directed(RATE_QP, 2, 16'hFFFF, 1);
      post_directed(RATE_QP, 4096);
      repeat (200) @(posedge i_clk);
      check(fetch_cycles[WHEEL_QP].size() == wheel_fetches, "wheel QP not fetched while the port is held");
      @(negedge i_clk);
      fetch_hold = 1'b0;
      wait_directed_idle(WHEEL_QP, 40000);
      wait_directed_idle(RATE_QP, 40000);
      check(fetch_cycles[WHEEL_QP].size() > wheel_fetches && fetch_cycles[RATE_QP].size() > 0
            && fetch_cycles[RATE_QP][$] - fetch_cycles[WHEEL_QP][wheel_fetches] < 200
            && fetch_cycles[WHEEL_QP][wheel_fetches] - fetch_cycles[RATE_QP][$] < 200,
            "the fetch queue and the wake queue are fetched in turn");
      directed[RATE_QP] = 1'b0;
      directed_jobs[WHEEL_QP].delete();
      directed_jobs[DRR_QP].delete();
    end

    // A paced QP is woken when its bucket holds 4 KB, so at MTU 1,024 it
    // sends four packets a wake after the first
    begin
      int want[$];
      int wakes;
      start_directed(BURST_QP, 0, 16'h0400, 5);
      post_directed(BURST_QP, 20 * 1024);
      wait_directed_idle(BURST_QP, 200000);
      // A wake may come a slot early, when the bucket covers one packet less
      begin
        int fours;
        string got;
        fours = 0;
        got = "";
        foreach (directed_jobs[BURST_QP][i]) begin
          got = {got, $sformatf(" %0d", directed_jobs[BURST_QP][i])};
          if (directed_jobs[BURST_QP][i] == 4) fours++;
          check(directed_jobs[BURST_QP][i] <= 4 && (i == 0 || directed_jobs[BURST_QP][i] >= 3
                                                   || i == directed_jobs[BURST_QP].size() - 1),
                $sformatf("paced jobs of 4 KB:%s", got));
        end
        check(directed_jobs[BURST_QP][0] == 1 && fours >= 3, $sformatf("paced jobs of 4 KB:%s", got));
        directed_jobs[BURST_QP].delete();
      end
      check_wakes(BURST_QP, "wake target", wakes);
      check(wakes >= 5, $sformatf("%0d parks of the QP paced in 4 KB", wakes));
    end

    // A QP flushed while a WQE read ahead is in flight keeps its slots until
    // the read lands, and a doorbell after the flush does not keep them
    begin
      int held_slots;
      start_directed(AHEAD_QP, 0, 16'hFFFF, 2);
      post_directed(AHEAD_QP, 2 * 1024);
      post_directed(AHEAD_QP, 2 * 1024);
      post_directed(AHEAD_QP, 2 * 1024);
      wait (job_valid && int'(job.qp) == AHEAD_QP || cycle > 900000);
      result_hold = 1'b1;
      repeat (60) @(posedge i_clk);
      check(fetch_q.size() > 0 && fetch_q[0].done.ahead, "the next WQE is read ahead when the WR ends");
      wait_unlocked(AHEAD_QP);
      ctx_mem[AHEAD_QP].db.state = QPS_ERROR;
      flush_q.push_back(QP_W'(AHEAD_QP));
      wake_q.push_back(QP_W'(AHEAD_QP));
      repeat (400) @(posedge i_clk);
      check(ctx_mem[AHEAD_QP].sched.list == 2'd0 && ctx_mem[AHEAD_QP].sched.slot_valid,
            "flushed QP off the lists, its slot kept while its read is in flight");
      @(negedge i_clk);
      result_hold = 1'b0;
      repeat (400) @(posedge i_clk);
      check(ctx_mem[AHEAD_QP].sched.list == 2'd0 && !ctx_mem[AHEAD_QP].sched.slot_valid
            && !ctx_mem[AHEAD_QP].sched_ext.deficit_valid, "flushed QP gave its slots back when the read landed");
      held_slots = 0;
      for (int s = 0; s < WQE_SLOTS; s++) held_slots += int'(slot_used[s]);
      check(held_slots == 0, $sformatf("%0d slots held after the flush", held_slots));
      check(directed_jobs[AHEAD_QP].size() == 1, "no job for the flushed QP");
      directed_jobs[AHEAD_QP].delete();
    end

    // A QP blocked on credit gives its slots back while two WQEs read ahead
    // are in flight, and one of them lands before credit comes back. The wake
    // cancels the release, so the QP goes on from the chain it kept and must
    // still send every WR once the last read lands.
    begin
      int held_slots;
      int waited;
      start_directed(RELEASE_QP, 0, 16'hFFFF, 1);
      ctx_mem[RELEASE_QP].retx.credit_limit = '0;
      for (int w = 0; w < 4; w++) begin
        post_directed(RELEASE_QP, 512);
        directed_ring[RELEASE_QP][w].opcode = (w == 1) ? WR_WRITE_IMM : WR_WRITE;
      end

      // The first WR is sent and the next three are read ahead, all held
      wait (job_valid && int'(job.qp) == RELEASE_QP || cycle > 900000);
      result_hold = 1'b1;
      repeat (200) @(posedge i_clk);
      check(fetch_q.size() == 3 && fetch_q[0].done.ahead && fetch_q[2].done.sq_idx == 3,
            $sformatf("%0d WQE reads held after the first WR, three read ahead expected", fetch_q.size()));

      // The second WR lands and its pick finds no credit
      land_one(RELEASE_QP);
      waited = 0;
      while (waited < 2000 && !(ctx_mem[RELEASE_QP].sched_ext.credit_wait && ctx_mem[RELEASE_QP].sched.list == 2'd0
                                && !locked[RELEASE_QP])) begin
        @(posedge i_clk);
        waited++;
      end
      check(ctx_mem[RELEASE_QP].sched_ext.credit_wait && ctx_mem[RELEASE_QP].sched.slot_valid
            && directed_jobs[RELEASE_QP].size() == 1,
            "QP blocked on credit, its slots kept while two reads are in flight");

      // One read lands during the release, then credit comes back
      land_one(RELEASE_QP);
      repeat (100) @(posedge i_clk);
      wait_unlocked(RELEASE_QP);
      ctx_mem[RELEASE_QP].retx.credit_limit = 12'd1;
      ack_wake_q.push_back(QP_W'(RELEASE_QP));
      waited = 0;
      while (waited < 2000 && directed_jobs[RELEASE_QP].size() < 2) begin
        @(posedge i_clk);
        waited++;
      end
      @(negedge i_clk);
      result_hold = 1'b0;
      wait_directed_idle(RELEASE_QP, 20000);
      held_slots = 0;
      for (int s = 0; s < WQE_SLOTS; s++) held_slots += int'(slot_used[s]);
      check(held_slots == 0, $sformatf("%0d slots held after the QP sent its WRs", held_slots));
      expect_jobs(RELEASE_QP, '{1, 1, 1, 1}, "credit back while a released chain still reads");
    end

    // One unpaced QP with one-packet WRs and reads of 1 us keeps three WQE
    // reads ahead of the WR it sends, also once a WR ends with none landed, so
    // three WRs leave per read time. It never holds more than four slots.
    begin
      int reads_max;
      int held_max;
      int span;
      bit watching;
      start_directed(ONE_QP, 2, 16'hFFFF, 3);
      directed_acked[ONE_QP] = 1'b1;
      fetch_latency = READ_CYCLES;
      reads_max = 0;
      held_max = 0;
      watching = 1'b1;
      fork
        while (watching) begin
          int reads;
          int held;
          @(posedge i_clk);
          reads = 0;
          held = 0;
          foreach (fetch_q[i]) reads += int'(int'(fetch_q[i].done.qp) == ONE_QP);
          for (int slot = 0; slot < NEW_SLOTS; slot++) held += int'(slot_used[slot] && slot_owner[slot] == ONE_QP);
          if (reads > reads_max) reads_max = reads;
          if (held > held_max) held_max = held;
        end
      join_none
      for (int w = 0; w < ONE_WRS; w++) post_directed(ONE_QP, 4096);
      wait_directed_idle(ONE_QP, 200000);
      watching = 1'b0;
      fetch_latency = 0;
      check(reads_max == AHEAD_MAX_TB, $sformatf("one QP had up to %0d WQE reads outstanding, %0d expected",
                                                 reads_max, AHEAD_MAX_TB));
      check(held_max <= AHEAD_MAX_TB + 1, $sformatf("one QP held %0d new-data slots", held_max));
      check(directed_jobs[ONE_QP].size() == ONE_WRS, $sformatf("one QP sent %0d jobs for %0d WRs",
                                                             directed_jobs[ONE_QP].size(), ONE_WRS));
      // After the first WR, three WRs per read time, each read time allowed
      // 25% for the landings and picks
      if (directed_job_cycle[ONE_QP].size() == ONE_WRS) begin
        span = directed_job_cycle[ONE_QP][ONE_WRS - 1] - directed_job_cycle[ONE_QP][0];
        $display("one QP: %0d WQE reads outstanding at most, WRs 1 to %0d in %0d cycles with reads of %0d",
                 reads_max, ONE_WRS - 1, span, READ_CYCLES);
        check(span <= ((ONE_WRS - 1 + AHEAD_MAX_TB - 1) / AHEAD_MAX_TB) * READ_CYCLES * 5 / 4,
              $sformatf("one QP took %0d cycles for WRs 1 to %0d with reads of %0d cycles", span, ONE_WRS - 1,
                        READ_CYCLES));
      end
      directed_jobs[ONE_QP].delete();
    end

    // A paused QP reads one WQE ahead and no more. At XON its first WR ends
    // and the turn goes on into the second without a read, and the append of
    // the first job is offered only once the second pick has its context.
    begin
      int req_cycles[$];
      int offer_cycles[$];
      int pause_fetches;
      bit offered;
      bit watching;
      start_directed(PAUSE_AHEAD_QP, 0, 16'hFFFF, 7);
      @(negedge i_clk);
      xoff[7] = 1'b1;
      post_directed(PAUSE_AHEAD_QP, 512);
      post_directed(PAUSE_AHEAD_QP, 512);
      post_directed(PAUSE_AHEAD_QP, 512);
      repeat (3000) @(posedge i_clk);
      pause_fetches = fetch_cycles[PAUSE_AHEAD_QP].size();
      check(pause_fetches == 2 && m_ahead_wr[PAUSE_AHEAD_QP].exists(1) && !m_ahead_wr[PAUSE_AHEAD_QP].exists(2),
            $sformatf("paused QP read %0d WQEs, its head and one ahead expected", pause_fetches));
      check(directed_jobs[PAUSE_AHEAD_QP].size() == 0, "no job while the priority is paused");
      // The builder takes every job at once, so the second pick starts as soon
      // as the first one's push is done
      job_eager = 1'b1;
      offered = 1'b0;
      watching = 1'b1;
      fork
        begin
          while (watching) begin
            @(posedge i_clk);
            if (ctx_req_valid && ctx_req_ready && int'(ctx_req.qp) == PAUSE_AHEAD_QP) req_cycles.push_back(cycle);
            if (append_valid && int'(append.qp) == PAUSE_AHEAD_QP && !offered) offer_cycles.push_back(cycle);
            offered = append_valid && !append_ready && int'(append.qp) == PAUSE_AHEAD_QP;
          end
        end
      join_none
      @(negedge i_clk);
      xoff[7] = 1'b0;
      wait_directed_idle(PAUSE_AHEAD_QP, 40000);
      watching = 1'b0;
      job_eager = 1'b0;
      check(directed_job_cycle[PAUSE_AHEAD_QP].size() == 3 && fetch_cycles[PAUSE_AHEAD_QP].size() == pause_fetches + 1
            && fetch_cycles[PAUSE_AHEAD_QP][pause_fetches] >= directed_job_cycle[PAUSE_AHEAD_QP][0],
            "the second WR sent from the WQE read during the pause");
      // The first job's pick can take its context before XON, so the second
      // pick's request is the first one taken at or after the first job
      if (directed_job_cycle[PAUSE_AHEAD_QP].size() > 0) begin
        int repick_req;
        repick_req = -1;
        foreach (req_cycles[i]) begin
          if (repick_req < 0 && req_cycles[i] >= directed_job_cycle[PAUSE_AHEAD_QP][0]) repick_req = req_cycles[i];
        end
        check(repick_req >= 0 && offer_cycles.size() >= 1 && offer_cycles[0] > repick_req,
              $sformatf("first append offered at cycle %0d, second pick's context taken at cycle %0d",
                        (offer_cycles.size() > 0) ? offer_cycles[0] : -1, repick_req));
      end
      expect_jobs(PAUSE_AHEAD_QP, '{1, 1, 1}, "paused QP with three short WRs");
    end

    // Twelve paced QPs at half the line each and eight unpaced QPs, every job
    // acknowledged at once. A paced QP whose WQE lands is picked ahead of the
    // ready list, but the ready list gets a pick after every 8 paced picks in
    // a row while it holds QPs. A pick that parks a paced QP woken a slot
    // early sends no job, so a landing may see one unpaced job more than the
    // paced jobs before it allow.
    begin
      int paced_run;
      int longest_run;
      int late;
      int worst;
      int first_log;
      int first_landing;
      bit backlogged;
      first_log = job_log_qp.size();
      first_landing = landing_log_qp.size();
      for (int i = 0; i < QUEUE_UNPACED_QPS; i++) begin
        start_directed(QUEUE_UNPACED_QP + i, 2, 16'hFFFF, 1);
        directed_acked[QUEUE_UNPACED_QP + i] = 1'b1;
        post_directed(QUEUE_UNPACED_QP + i, 160 * 4096);
      end
      repeat (400) @(posedge i_clk);
      // Their first WQEs land together, so the paced queue holds more than a run
      @(negedge i_clk);
      result_hold = 1'b1;
      for (int i = 0; i < QUEUE_PACED_QPS; i++) begin
        start_directed(QUEUE_PACED_QP + i, 2, 16'h7FFF, 1);
        directed_acked[QUEUE_PACED_QP + i] = 1'b1;
        post_directed(QUEUE_PACED_QP + i, 24 * 4096);
      end
      repeat (600) @(posedge i_clk);
      @(negedge i_clk);
      result_hold = 1'b0;

      // A paced QP whose packets are never acknowledged lands on the ready
      // list after its first job, so the partner has a round to complete an
      // immediate
      start_directed(QUEUE_HELD_QP, 2, 16'h7FFF, 1);
      post_directed(QUEUE_HELD_QP, 12 * 4096);
      for (int i = 0; i < QUEUE_PACED_QPS; i++) wait_directed_idle(QUEUE_PACED_QP + i, 400000);
      wait_directed_idle(QUEUE_HELD_QP, 400000);
      backlogged = 1'b1;
      for (int i = 0; i < QUEUE_UNPACED_QPS; i++) begin
        if (ctx_mem[QUEUE_UNPACED_QP + i].sched.sq_ci == ctx_mem[QUEUE_UNPACED_QP + i].db.sq_pi) begin
          backlogged = 1'b0;
        end
      end
      check(backlogged, "unpaced QPs still backlogged when the paced QPs are done");

      paced_run = 0;
      longest_run = 0;
      for (int j = first_log; j < job_log_qp.size(); j++) begin
        if (job_log_qp[j] >= QUEUE_PACED_QP && job_log_qp[j] < QUEUE_PACED_QP + QUEUE_PACED_QPS) begin
          paced_run++;
          if (paced_run > longest_run) longest_run = paced_run;
        end else begin
          paced_run = 0;
        end
      end
      check(longest_run <= PACED_RUN, $sformatf("longest run of paced jobs %0d, expected at most %0d",
                                                longest_run, PACED_RUN));

      late = 0;
      worst = 0;
      for (int k = first_landing; k < landing_log_qp.size(); k++) begin
        int q;
        int unpaced_jobs;
        int paced_jobs;
        int next_landing;
        bit found;
        q = landing_log_qp[k];
        if (q < QUEUE_PACED_QP || q >= QUEUE_PACED_QP + QUEUE_PACED_QPS) continue;
        // A landing whose pick parks the QP again is followed by another
        // landing before the QP's next job
        next_landing = job_log_qp.size();
        for (int m = k + 1; m < landing_log_qp.size() && next_landing == job_log_qp.size(); m++) begin
          if (landing_log_qp[m] == q) next_landing = landing_log_jobs[m];
        end
        unpaced_jobs = 0;
        paced_jobs = 0;
        found = 1'b0;
        for (int j = landing_log_jobs[k]; j < next_landing; j++) begin
          if (job_log_qp[j] == q) begin
            found = 1'b1;
            break;
          end
          if (job_log_qp[j] >= QUEUE_UNPACED_QP && job_log_qp[j] < QUEUE_UNPACED_QP + QUEUE_UNPACED_QPS) begin
            unpaced_jobs++;
          end else begin
            paced_jobs++;
          end
        end
        if (found && unpaced_jobs > worst) worst = unpaced_jobs;
        if (found && unpaced_jobs > 2 + paced_jobs / PACED_RUN) late++;
      end
      check(late == 0, $sformatf("%0d landings of paced QPs waited for more than their turn", late));

      // Every landing of the held QP after its first job waits behind the
      // unpaced QPs on the ready list
      begin
        int held_jobs;
        int early;
        int landings;
        held_jobs = 0;
        early = 0;
        landings = 0;
        for (int k = first_landing; k < landing_log_qp.size(); k++) begin
          int unpaced_jobs;
          bit found;
          if (landing_log_qp[k] != QUEUE_HELD_QP) continue;
          held_jobs = 0;
          for (int j = first_log; j < landing_log_jobs[k]; j++) begin
            if (job_log_qp[j] == QUEUE_HELD_QP) held_jobs++;
          end
          if (held_jobs == 0) continue;
          landings++;
          unpaced_jobs = 0;
          found = 1'b0;
          for (int j = landing_log_jobs[k]; j < job_log_qp.size() && !found; j++) begin
            if (job_log_qp[j] == QUEUE_HELD_QP) begin
              found = 1'b1;
            end else if (job_log_qp[j] >= QUEUE_UNPACED_QP && job_log_qp[j] < QUEUE_UNPACED_QP + QUEUE_UNPACED_QPS) begin
              unpaced_jobs++;
            end
          end
          if (found && unpaced_jobs < QUEUE_UNPACED_QPS - 2) early++;
        end
        check(landings >= 3, $sformatf("%0d landings of the held paced QP after its first job", landings));
        check(early == 0, $sformatf("%0d landings of a paced QP with PSNs outstanding went ahead of the ready list",
                                    early));
      end
      $display("paced queue: %0d jobs, longest run of paced jobs %0d, at most %0d unpaced jobs between a paced QP's landing and its job",
               job_log_qp.size() - first_log, longest_run, worst);

      for (int i = 0; i < QUEUE_UNPACED_QPS; i++) wait_directed_idle(QUEUE_UNPACED_QP + i, 400000);
      for (int i = 0; i < QUEUE_UNPACED_QPS; i++) begin
        directed[QUEUE_UNPACED_QP + i] = 1'b0;
        directed_acked[QUEUE_UNPACED_QP + i] = 1'b0;
        directed_jobs[QUEUE_UNPACED_QP + i].delete();
      end
      for (int i = 0; i < QUEUE_PACED_QPS; i++) begin
        directed[QUEUE_PACED_QP + i] = 1'b0;
        directed_acked[QUEUE_PACED_QP + i] = 1'b0;
        directed_jobs[QUEUE_PACED_QP + i].delete();
      end
      directed[QUEUE_HELD_QP] = 1'b0;
      directed_jobs[QUEUE_HELD_QP].delete();
    end

    // Paced rate over 120 packets at both pacing bases, against the rate that
    // the specification gives (rate / 65,536 of the base, less 0.14%)
    for (int base = 0; base < 2; base++) begin
      int packets;
      real measured;
      real expected;
      logic [15:0] rate;
      @(negedge i_clk);
      cfg.pace_200g = (base == 0);
      rate = (base == 0) ? 16'h4000 : 16'h8000;
      expected = ((base == 0) ? 200.0 : 100.0) * real'(rate) / 65536.0 * (512.0 * 128.0 / 21.0) / 3125.0;
      start_directed(RATE_QP, 2, rate, 1);
      directed_jobs[RATE_QP].delete();
      directed_job_cycle[RATE_QP].delete();
      post_directed(RATE_QP, 121 * 4096);
      wait_directed_idle(RATE_QP, 120000);
      packets = 0;
      for (int i = 1; i < directed_jobs[RATE_QP].size(); i++) packets += directed_jobs[RATE_QP][i];
      measured = real'(packets) * 4096.0 * 8.0
               / (real'(directed_job_cycle[RATE_QP][$] - directed_job_cycle[RATE_QP][0]) * CLOCK_NS);
      $display("paced rate at the %0d Gb/s base: %0.2f Gb/s over %0d packets, expected %0.2f",
               (base == 0) ? 200 : 100, measured, packets, expected);
      check(packets >= 100, $sformatf("%0d packets in the rate window", packets));
      check(measured > expected * 0.97 && measured < expected * 1.03,
            $sformatf("paced rate %0.2f Gb/s, expected %0.2f within 3%%", measured, expected));
      directed[RATE_QP] = 1'b0;
    end
    @(negedge i_clk);
    cfg.pace_200g = 1'b1;


    check(wake_refusals == 0, $sformatf("wake ports not ready in %0d cycles after reset", wake_refusals));
    check(ahead_fetches > 0, "WQEs read ahead");
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED (%0d checks, %0d retransmit jobs, %0d probes, %0d jobs at a full window, %0d WQEs read ahead)",
               checks, retx_jobs, probe_jobs, window_jobs, ahead_fetches);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
