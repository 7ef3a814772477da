// Job pipeline of the scheduler. Each response is captured into the op's entry
// of a capture table, four stages then size the job by window, deficit,
// quantum, tokens and the end of the WR, and a fifth forms the deficit and
// bucket that the job leaves. Ops follow each other in consecutive cycles, so
// every stage carries its own op's record and reads the captured context by
// the op's tag. Three more stages, from the decision on, turn the bucket's
// shortfall against the wake target into a wheel slot for a parked QP.
module tsh_sched_job
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  port_cfg_t                 i_cfg,
  input  logic [TIME_W-1:0]         i_time,

  input  logic                      i_capture,
  input  logic [OP_TAG_W-1:0]       i_capture_tag,
  input  op_e                       i_capture_op,
  input  logic [SQ_IDX_W-1:0]       i_capture_piece_sq_idx,
  input  logic [DEFICIT_W-DEFICIT_HI_W-1:0] i_capture_deficit_lo,
  input  ctx_t                      i_ctx,
  input  retx_entry_t               i_retx_piece,
  input  logic [PSN_W-1:0]          i_retx_psn,

  output sched_cap_t                o_stage_cap,
  input  logic                      i_stage_add_quantum,
  input  logic [AHEAD_W:0]          i_stage_ahead_offset,
  input  logic [2:0]                i_stage_burst_max,
  input  wqe_t                      i_wqe,

  output logic                      o_decide,
  output logic [OP_TAG_W-1:0]       o_decide_tag,
  input  logic                      i_job,
  output sched_cap_t                o_cap,
  output sched_job_t                o_job,
  output logic [WHEEL_W-1:0]        o_wake_slots
);

  localparam int STAGES = 6;

  typedef struct packed {
    // Stage 1
    logic [PSN_W-1:0] start;
    logic [PSN_W-1:0] base;
    logic window_ok;
    logic [8:0] room;
    logic [27:0] refill_prod;
    budget_t budget;
    budget_t carry_max;
    logic [7:0] quantum_pkts;
    logic [12:0] cap;
    logic [3:0] rate_exp;
    logic [SQ_IDX_W-1:0] sq_ci_inc;
    logic [SQ_IDX_W-1:0] ring_idx;
    logic [SQ_IDX_W-1:0] fetch_avail;
    logic [6:0] page_left;
    logic [2:0] burst_max;
    // Stage 2
    wqe_t wqe;
    pkts_t total;
    logic [12:0] last_len;
    logic [15:0] local_hi_inc;
    logic [31:0] remote_hi_inc;
    logic [PSN_W-1:0] sent;
    logic [PSN_W-1:0] retx_avail;
    logic retx_done;
    logic [TOKEN_W-1:0] balance;
    logic [7:0] deficit_pkts;
    logic [7:0] lim_room;
    logic [6:0] rate_index;
    logic more_work;
    logic [ADDR_W-1:0] addr;
    logic [1:0] burst_m1;
    // Stage 3
    pkts_t left;
    logic [LEN_W-1:0] offset;
    logic [15:0] token_bytes;
    logic tokens_short;
    budget_t budget_less_last;
    logic [9:0] last_tokens;
    logic [9:0] recip;
    // Stage 4
    logic fits;
    logic [7:0] count;
    logic deficit_short;
    logic [BUDGET_W-1:0] byte_charge;
    logic [15:0] token_charge;
    logic [LEN_W-1:0] bytes_left;
    logic [32:0] local_lo;
    logic [32:0] remote_lo;
    // Stage 5
    budget_t deficit_kept;
    budget_t deficit_charged;
    logic turn;
    logic [TOKEN_W-1:0] tokens_left;
    logic [TOKEN_W-1:0] tokens_charged;
    logic park_after;
  } stage_t;

  // Capture table and stage tags
  sched_cap_t cap_r[OPS];
  logic [STAGES:1] valid_r;
  logic [OP_TAG_W-1:0] tag_r[STAGES+1];
  sched_cap_t c1;
  sched_cap_t c2;
  sched_cap_t c3;
  sched_cap_t c4;
  sched_cap_t c5;
  sched_cap_t cd;

  stage_t s1_r;
  stage_t s2_r;
  stage_t s3_r;
  stage_t s4_r;
  stage_t s5_r;
  stage_t s1;
  stage_t s2;
  stage_t s3;
  stage_t s4;
  stage_t s5;

  // Stage 0: context capture
  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      cap_r[i_capture_tag].op <= i_capture_op;
      cap_r[i_capture_tag].piece_sq_idx <= i_capture_piece_sq_idx;
      cap_r[i_capture_tag].rts <= (i_ctx.db.state == QPS_RTS);
      cap_r[i_capture_tag].sched <= i_ctx.sched;
      cap_r[i_capture_tag].sq_pi <= i_ctx.db.sq_pi;
      cap_r[i_capture_tag].acked <= i_ctx.retx.acked_psn;
      cap_r[i_capture_tag].rate <= i_ctx.path.rate;
      cap_r[i_capture_tag].path_idx <= i_ctx.path.path_idx;
      cap_r[i_capture_tag].mtu <= i_ctx.cfg.mtu;
      cap_r[i_capture_tag].ipv6 <= i_ctx.cfg.ipv6;
      cap_r[i_capture_tag].prio <= i_ctx.cfg.prio;
      cap_r[i_capture_tag].dest_qp <= i_ctx.cfg.dest_qp;
      cap_r[i_capture_tag].route <= i_ctx.cfg.paths[i_ctx.path.path_idx].route;
      cap_r[i_capture_tag].sport <= i_ctx.cfg.paths[i_ctx.path.path_idx].sport;
      cap_r[i_capture_tag].sq_base <= i_ctx.cfg.sq_base;
      cap_r[i_capture_tag].sq_log_size <= i_ctx.cfg.sq_log_size;
      cap_r[i_capture_tag].win_used <= i_ctx.sched.next_psn - i_ctx.retx.acked_psn;
      cap_r[i_capture_tag].elapsed <= i_time[11:0] - i_ctx.sched.token_time;
      cap_r[i_capture_tag].now <= i_time[11:0];
      cap_r[i_capture_tag].credit_ok <= i_ctx.sched.wr_active
          || (i_ctx.sched.imm_started - i_ctx.retx.credit_limit) >= 12'h800;
      cap_r[i_capture_tag].idle <= (i_ctx.sched.next_psn == i_ctx.retx.acked_psn);
      cap_r[i_capture_tag].has_work <= i_ctx.sched.wr_active
          || (i_ctx.sched.sq_ci != i_ctx.db.sq_pi);
      cap_r[i_capture_tag].retx_behind <= psn_lt(i_retx_psn, i_ctx.retx.acked_psn);
      cap_r[i_capture_tag].paced <= (i_ctx.path.rate != RATE_FULL);
      cap_r[i_capture_tag].deficit <= i_ctx.sched_ext.deficit_valid
          ? budget_t'({i_ctx.sched_ext.deficit_hi, i_capture_deficit_lo}) - budget_t'(DEFICIT_BIAS) : '0;
      cap_r[i_capture_tag].ext <= i_ctx.sched_ext;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_capture};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= i_capture_tag;
    for (int k = 2; k <= STAGES; k++) begin
      tag_r[k] <= tag_r[k-1];
    end
  end

  assign c1 = cap_r[tag_r[1]];
  assign c2 = cap_r[tag_r[2]];
  assign c3 = cap_r[tag_r[3]];
  assign c4 = cap_r[tag_r[4]];
  assign c5 = cap_r[tag_r[5]];
  assign cd = cap_r[tag_r[6]];
  assign o_stage_cap = c1;
  assign o_decide = valid_r[STAGES];
  assign o_decide_tag = tag_r[STAGES];

  // Stage 1: first subtractions done, refill product alone in its stage
  logic [SQ_IDX_W-1:0] ring_mask;
  logic [SQ_IDX_W-1:0] ring_src;
  logic [6:0] page_mask;
  logic [3:0] rate_exp;

  assign ring_mask = SQ_IDX_W'((17'd1 << c1.sq_log_size) - 17'd1);
  assign page_mask = (c1.sq_log_size < 4'd6) ? 7'(ring_mask) : 7'd63;

  always_comb begin
    case (c1.op)
      OP_PIECE: ring_src = c1.piece_sq_idx;
      OP_PICK: ring_src = c1.sched.sq_ci + SQ_IDX_W'(i_stage_ahead_offset);
      default: ring_src = c1.sched.sq_ci;
    endcase
  end

  always_comb begin
    rate_exp = '0;
    for (int b = 0; b < 16; b++) begin
      if (c1.rate[b]) rate_exp = 4'(b);
    end
  end

  always_comb begin
    s1 = s1_r;
    if (c1.op == OP_PICK) begin
      s1.start = c1.sched.next_psn;
      s1.base = c1.sched.wr_active ? c1.sched.wr_psn : c1.sched.next_psn;
    end else begin
      s1.start = c1.retx_behind ? c1.acked : i_retx_psn;
      s1.base = i_retx_piece.wr_psn;
    end
    s1.window_ok = (c1.win_used[PSN_W-1:8] == '0);
    s1.room = 9'd256 - {1'b0, c1.win_used[7:0]};
    s1.refill_prod = c1.rate * c1.elapsed;
    s1.budget = c1.deficit + (i_stage_add_quantum ? budget_t'({1'b0, i_cfg.drr_quantum}) : '0);
    s1.carry_max = budget_t'({1'b0, i_cfg.drr_quantum}) + (budget_t'(1024) << c1.mtu) - budget_t'(1);
    s1.quantum_pkts = 8'(i_cfg.drr_quantum >> (10 + int'(c1.mtu)));
    s1.cap = 13'd1344 + (i_cfg.pace_200g ? 13'(c1.rate >> 6) + 13'(c1.rate >> 7)
                                         : 13'(c1.rate >> 7) + 13'(c1.rate >> 8));
    s1.rate_exp = rate_exp;
    s1.sq_ci_inc = c1.sched.sq_ci + SQ_IDX_W'(1);
    s1.ring_idx = ring_src & ring_mask;
    s1.fetch_avail = c1.sq_pi - ring_src;
    s1.page_left = (page_mask - (7'(ring_src) & page_mask)) + 7'd1;
    s1.burst_max = i_stage_burst_max;
  end

  always_ff @(posedge i_clk) begin
    s1_r <= s1;
  end

  // Stage 2: WQE in, token balance, full packets the deficit covers. The
  // slot read leaves a cycle after the context response, from a register, so
  // the WQE arrives here and its packet count is formed in one step.
  logic [LEN_W-1:0] len_low_mask;
  logic [LEN_W-1:0] len_low;
  logic [20:0] refill;
  logic [TOKEN_W:0] balance_sum;
  logic [7:0] deficit_pkts;
  logic [BUDGET_W-1:0] budget_pkts;
  logic [7:0] lim_room;
  logic [2:0] burst;

  assign len_low_mask = LEN_W'((33'd1 << (10 + int'(c2.mtu))) - 33'd1);
  assign len_low = i_wqe.length & len_low_mask;
  assign refill = i_cfg.pace_200g ? s1_r.refill_prod[27:7] : {1'b0, s1_r.refill_prod[27:8]};
  assign balance_sum = {1'b0, c2.sched.tokens}
                     + ((refill[20:TOKEN_W] != '0) ? {1'b0, {TOKEN_W{1'b1}}} : {1'b0, refill[TOKEN_W-1:0]});

  // A job holds at most the quantum's worth of full packets, like a resend
  always_comb begin
    budget_pkts = BUDGET_W'(s1_r.budget) >> (10 + int'(c2.mtu));
    if (s1_r.budget <= 0) begin
      deficit_pkts = '0;
    end else if (budget_pkts > BUDGET_W'(255)) begin
      deficit_pkts = 8'd255;
    end else begin
      deficit_pkts = 8'(budget_pkts);
    end
    if (c2.op == OP_PICK && s1_r.room < {1'b0, s1_r.quantum_pkts}) begin
      lim_room = s1_r.room[7:0];
    end else begin
      lim_room = s1_r.quantum_pkts;
    end
  end

  // Burst: up to 4 posted WQEs (fewer to top up a chain), within the ring and
  // its 4 KB page
  always_comb begin
    burst = s1_r.burst_max;
    if (s1_r.fetch_avail < SQ_IDX_W'(burst)) begin
      burst = 3'(s1_r.fetch_avail);
    end
    if (s1_r.page_left < 7'(burst)) begin
      burst = 3'(s1_r.page_left);
    end
    if (burst == '0) begin
      burst = 3'd1;
    end
  end

  always_comb begin
    s2 = s1_r;
    s2.wqe = i_wqe;
    s2.total = pkts_t'(i_wqe.length >> (10 + int'(c2.mtu)))
             + pkts_t'((len_low != '0) || (i_wqe.length == '0));
    if (len_low != '0) begin
      s2.last_len = 13'(len_low);
    end else begin
      s2.last_len = (i_wqe.length == '0) ? 13'd0 : (13'd1024 << c2.mtu);
    end
    s2.local_hi_inc = i_wqe.local_addr[47:32] + 16'd1;
    s2.remote_hi_inc = i_wqe.remote_addr[63:32] + 32'd1;
    s2.sent = s1_r.start - s1_r.base;
    s2.retx_avail = i_retx_piece.psn_end - s1_r.start;
    s2.retx_done = !psn_lt(s1_r.start, i_retx_piece.psn_end);
    s2.balance = (balance_sum > (TOKEN_W + 1)'(s1_r.cap)) ? TOKEN_W'(s1_r.cap) : balance_sum[TOKEN_W-1:0];
    s2.deficit_pkts = deficit_pkts;
    s2.lim_room = lim_room;
    s2.rate_index = 7'((c2.rate << (4'd15 - s1_r.rate_exp)) >> 8);
    s2.more_work = (s1_r.sq_ci_inc != c2.sq_pi);
    s2.addr = {c2.sq_base + 36'(s1_r.ring_idx[SQ_IDX_W-1:6]), s1_r.ring_idx[5:0], 6'b0};
    s2.burst_m1 = 2'(burst - 3'd1);
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s2;
  end

  // Stage 3: bytes the tokens cover, product alone in its stage
  logic [TOKEN_W-1:0] need3;
  logic [9:0] recip;

  assign need3 = (TOKENS_PER_KB << c3.mtu) + TOKEN_W'(1);

  tsh_sched_recip u_recip (
    .i_index(s2_r.rate_index),
    .o_value(recip)
  );

  always_comb begin
    s3 = s2_r;
    s3.left = s2_r.total - s2_r.sent[LEN_PKTS_W-1:0];
    s3.offset = LEN_W'(s2_r.sent) << (10 + int'(c3.mtu));
    s3.token_bytes = 16'((24'(s2_r.balance) * 24'd195) >> 5);
    s3.tokens_short = (s2_r.balance < need3);
    s3.budget_less_last = s2_r.budget - budget_t'(s2_r.last_len);
    s3.last_tokens = 10'((17'(s2_r.last_len) * 17'd21 + 17'd127) >> 7);
    s3.recip = recip;
  end

  always_ff @(posedge i_clk) begin
    s3_r <= s3;
  end

  // Stage 4: packet count and its charges. A packet that ends its WR is
  // charged its own bytes, every other one a full MTU. A count cut short of the
  // WR's end never holds its last packet, so both charges are formed at once
  // and the fit picks one.
  logic [PSN_W-1:0] avail;
  logic [7:0] token_pkts;
  logic [7:0] lim_tokens;
  logic [7:0] lim_cut;
  logic in_limit;
  logic deficit_ok;
  logic fits;
  logic avail_last;
  logic [7:0] avail_full;
  budget_t full_bytes;
  logic [BUDGET_W-1:0] bytes_fit;
  logic [BUDGET_W-1:0] bytes_cut;
  logic [15:0] tokens_fit;
  logic [15:0] tokens_cut;

  assign avail = (c4.op == OP_RETX) ? s3_r.retx_avail : PSN_W'(s3_r.left);
  assign token_pkts = 8'(s3_r.token_bytes >> (10 + int'(c4.mtu)));
  assign lim_tokens = (c4.paced && c4.op == OP_PICK && token_pkts < s3_r.lim_room) ? token_pkts : s3_r.lim_room;
  assign lim_cut = (c4.op == OP_PICK && s3_r.deficit_pkts < lim_tokens) ? s3_r.deficit_pkts : lim_tokens;
  assign in_limit = (avail[PSN_W-1:8] == '0) && (avail[7:0] <= lim_tokens);
  assign avail_last = (s3_r.left == pkts_t'(avail));
  assign avail_full = avail[7:0] - 8'(avail_last);
  assign full_bytes = budget_t'(avail_full) << (10 + int'(c4.mtu));
  assign deficit_ok = avail_last ? (full_bytes <= s3_r.budget_less_last) : (full_bytes <= s3_r.budget);
  assign fits = in_limit && (c4.op != OP_PICK || deficit_ok);
  assign bytes_fit = BUDGET_W'(full_bytes) + (avail_last ? BUDGET_W'(s3_r.last_len) : '0);
  assign bytes_cut = BUDGET_W'(lim_cut) << (10 + int'(c4.mtu));
  assign tokens_fit = (((16'(avail_full) << 7) + (16'(avail_full) << 5) + (16'(avail_full) << 3)) << c4.mtu)
                    + (avail_last ? 16'(s3_r.last_tokens) : '0);
  assign tokens_cut = ((16'(lim_cut) << 7) + (16'(lim_cut) << 5) + (16'(lim_cut) << 3)) << c4.mtu;

  always_comb begin
    s4 = s3_r;
    s4.fits = fits;
    s4.count = fits ? avail[7:0] : lim_cut;
    s4.deficit_short = (c4.op == OP_PICK) && !fits && (lim_cut == '0);
    s4.byte_charge = fits ? bytes_fit : bytes_cut;
    s4.token_charge = fits ? tokens_fit : tokens_cut;
    s4.bytes_left = s3_r.wqe.length - s3_r.offset;
    s4.local_lo = {1'b0, s3_r.wqe.local_addr[31:0]} + {1'b0, s3_r.offset};
    s4.remote_lo = {1'b0, s3_r.wqe.remote_addr[31:0]} + {1'b0, s3_r.offset};
  end

  always_ff @(posedge i_clk) begin
    s4_r <= s4;
  end

  // Stage 5: deficit and bucket after the job. Resends go down to the floor,
  // and a turn goes on while a full packet of deficit is left. A turn ends with
  // a write-with-immediate, so the partner can release its completion before
  // more packets of the QP arrive. The retransmit manager resends the
  // immediate's packet when the partner's ePSN runs ahead of its ackPSN.
  localparam budget_t DEFICIT_FLOOR = -budget_t'(DEFICIT_BIAS);
  logic [TOKEN_W-1:0] need5;
  budget_t deficit_left;
  budget_t deficit_charged;
  logic [TOKEN_W-1:0] tokens_left;

  assign need5 = (TOKENS_PER_KB << c5.mtu) + TOKEN_W'(1);
  assign deficit_left = s4_r.budget - budget_t'(s4_r.byte_charge);
  assign deficit_charged = c5.deficit - budget_t'(s4_r.byte_charge);
  assign tokens_left = s4_r.balance - TOKEN_W'(s4_r.token_charge);

  always_comb begin
    s5 = s4_r;
    s5.deficit_kept = (deficit_left > s4_r.carry_max) ? s4_r.carry_max : deficit_left;
    s5.deficit_charged = (deficit_charged < DEFICIT_FLOOR) ? DEFICIT_FLOOR : deficit_charged;
    s5.turn = (deficit_left >= (budget_t'(1024) << c5.mtu))
            && !(s4_r.fits && s4_r.wqe.opcode == WR_WRITE_IMM);
    s5.tokens_left = tokens_left;
    s5.tokens_charged = (16'(c5.sched.tokens) > s4_r.token_charge)
                      ? c5.sched.tokens - TOKEN_W'(s4_r.token_charge) : '0;
    s5.park_after = c5.paced && (tokens_left < need5);
  end

  always_ff @(posedge i_clk) begin
    s5_r <= s5;
  end

  // Stages 6 to 8, from the decision on: shortfall against the wake target of
  // the bucket that the QP is parked with, the product with the reciprocal,
  // and the wake slot. Each stage keeps the rate terms of its own op.
  logic [TOKEN_W-1:0] park_tokens;
  logic [9:0] wake_short_r;
  logic [9:0] wake_recip_r;
  logic [3:0] wake_exp6_r;
  logic wake_stop6_r;
  logic [19:0] wake_prod_r;
  logic [3:0] wake_exp7_r;
  logic wake_stop7_r;
  logic [19:0] wake_slots;
  logic [WHEEL_W-1:0] wake_slots_r;

  assign park_tokens = i_job ? s5_r.tokens_left : s5_r.balance;
  assign wake_slots = wake_prod_r >> ({1'b0, wake_exp7_r} + (i_cfg.pace_200g ? 5'd4 : 5'd3));

  always_ff @(posedge i_clk) begin
    if (o_decide) begin
      wake_short_r <= (park_tokens >= WAKE_TARGET) ? '0 : 10'(WAKE_TARGET - park_tokens);
      wake_recip_r <= s5_r.recip;
      wake_exp6_r <= s5_r.rate_exp;
      wake_stop6_r <= (cd.rate == '0);
    end
    wake_prod_r <= wake_short_r * wake_recip_r;
    wake_exp7_r <= wake_exp6_r;
    wake_stop7_r <= wake_stop6_r;
    if (wake_stop7_r || wake_slots >= 20'(WAKE_SLOTS_MAX)) begin
      wake_slots_r <= WAKE_SLOTS_MAX + WHEEL_W'(1);
    end else begin
      wake_slots_r <= WHEEL_W'(wake_slots) + WHEEL_W'(1);
    end
  end

  assign o_wake_slots = wake_slots_r;

  // Decision inputs
  logic [15:0] local_hi;
  logic [31:0] remote_hi;

  assign local_hi = s5_r.local_lo[32] ? s5_r.local_hi_inc : s5_r.wqe.local_addr[47:32];
  assign remote_hi = s5_r.remote_lo[32] ? s5_r.remote_hi_inc : s5_r.wqe.remote_addr[63:32];
  assign o_cap = cd;

  always_comb begin
    o_job.wqe = s5_r.wqe;
    o_job.start = s5_r.start;
    o_job.sent = s5_r.sent;
    o_job.window_ok = s5_r.window_ok;
    o_job.budget = s5_r.budget;
    o_job.deficit_short = s5_r.deficit_short;
    o_job.tokens_short = s5_r.tokens_short;
    o_job.balance = s5_r.balance;
    o_job.fits = s5_r.fits;
    o_job.npkts = s5_r.count;
    o_job.sq_ci_inc = s5_r.sq_ci_inc;
    o_job.more_work = s5_r.more_work;
    o_job.addr = s5_r.addr;
    o_job.burst_m1 = s5_r.burst_m1;
    o_job.retx_done = s5_r.retx_done;
    o_job.bytes_left = s5_r.bytes_left;
    o_job.local_addr = {local_hi, s5_r.local_lo[31:0]};
    o_job.remote_addr = {remote_hi, s5_r.remote_lo[31:0]};
    o_job.need = (TOKENS_PER_KB << cd.mtu) + TOKEN_W'(1);
    o_job.deficit_kept = s5_r.deficit_kept;
    o_job.deficit_charged = s5_r.deficit_charged;
    o_job.turn_goes_on = s5_r.turn;
    o_job.park_after = s5_r.park_after;
    o_job.tokens_left = s5_r.tokens_left;
    o_job.tokens_charged = s5_r.tokens_charged;
    o_job.park_fold = (cd.elapsed[11:10] != 2'b00);
    o_job.wake_slots = wake_slots_r;
  end

  a_capture_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_capture && valid_r[1]) |-> (i_capture_tag == tag_r[1] + OP_TAG_W'(1)));

endmodule
