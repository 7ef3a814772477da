// Job pipeline of the scheduler. The context of a pick or resend is captured
// in the response cycle, four stages then size the job by window, deficit,
// quantum, tokens and the end of the WR, and a fifth forms the deficit and
// bucket that the job leaves. Three more stages, from the decision on, turn the
// bucket's shortfall against the wake target into a wheel slot for a QP that
// is parked after the write-back.
module tsh_sched_job
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic              i_clk,
  input  port_cfg_t         i_cfg,
  input  logic [TIME_W-1:0] i_time,
  input  op_e               i_op,
  input  logic              i_capture,
  input  ctx_t              i_ctx,
  input  wqe_t              i_wqe,
  input  retx_entry_t       i_retx_piece,
  input  logic [PSN_W-1:0]  i_retx_psn,
  input  logic [SQ_IDX_W-1:0] i_piece_sq_idx,
  input  logic              i_add_quantum,
  input  logic [AHEAD_W:0]  i_ahead_offset,
  input  logic [DEFICIT_W-DEFICIT_HI_W-1:0] i_deficit_lo,
  input  logic              i_decide,
  input  logic              i_job,
  output sched_cap_t        o_cap,
  output sched_job_t        o_job,
  output sched_job_t        o_job_nxt
);

  // Context capture
  logic c_rts;
  ctx_sched_t c_sched;
  logic [SQ_IDX_W-1:0] c_sq_pi;
  logic [PSN_W-1:0] c_acked;
  logic [15:0] c_rate;
  logic [PATH_W-1:0] c_path_idx;
  mtu_e c_mtu;
  logic c_ipv6;
  logic [2:0] c_prio;
  logic [15:0] c_dest_qp;
  logic [ROUTE_W-1:0] c_route;
  logic [15:0] c_sport;
  logic [35:0] c_sq_base;
  logic [3:0] c_sq_log_size;
  logic [PSN_W-1:0] c_win_used;
  logic [11:0] c_elapsed;
  logic c_credit_ok;
  logic c_idle;
  logic c_has_work;
  logic c_retx_behind;
  logic c_paced;
  logic [11:0] c_now;
  budget_t c_deficit;
  ctx_sched_ext_t c_ext;

  // Stages
  wqe_t j_wqe_r;
  logic [PSN_W-1:0] j_start_r;
  logic [PSN_W-1:0] j_base_r;
  logic j_window_ok_r;
  logic [8:0] j_room_r;
  logic [27:0] j_refill_prod_r;
  budget_t j_budget_r;
  logic [12:0] j_last_len_r;
  budget_t j_carry_max_r;
  budget_t j_budget_less_last_r;
  logic [7:0] j_deficit_pkts_r;
  logic [BUDGET_W-1:0] j_byte_charge_r;
  logic [9:0] j_wake_short_r;
  budget_t j_deficit_kept_r;
  budget_t j_deficit_charged_r;
  logic j_turn_r;
  logic [TOKEN_W-1:0] j_tokens_left_r;
  logic [TOKEN_W-1:0] j_tokens_charged_r;
  logic j_park_after_r;
  logic [3:0] j_rate_exp_r;
  logic [12:0] j_cap_r;
  logic [7:0] j_quantum_pkts_r;
  logic [7:0] j_lim_room_r;
  logic j_deficit_short_r;
  logic [6:0] j_rate_index_r;
  logic [9:0] j_last_tokens_r;
  logic [TOKEN_W-1:0] j_balance_r;
  logic [9:0] j_recip_r;
  logic [15:0] j_token_bytes_r;
  logic [19:0] j_wake_prod_r;
  logic [15:0] j_token_charge_r;
  logic [WHEEL_W-1:0] j_wake_slots_r;
  logic j_tokens_short_r;
  logic [15:0] j_local_hi_inc_r;
  logic [31:0] j_remote_hi_inc_r;
  logic [SQ_IDX_W-1:0] j_sq_ci_inc_r;
  logic [SQ_IDX_W-1:0] j_ring_idx_r;
  pkts_t j_total_r;
  logic [PSN_W-1:0] j_sent_r;
  logic [PSN_W-1:0] j_retx_avail_r;
  logic j_retx_done_r;
  logic j_more_work_r;
  logic [ADDR_W-1:0] j_addr_r;
  logic [AHEAD_W-1:0] j_burst_room_r;
  pkts_t j_left_r;
  logic [LEN_W-1:0] j_offset_r;
  logic j_fits_r;
  logic [7:0] j_count_r;
  logic [LEN_W-1:0] j_bytes_left_r;
  logic [32:0] j_local_lo_r;
  logic [32:0] j_remote_lo_r;
  logic [15:0] local_hi;
  logic [31:0] remote_hi;

  // Stage 0: context capture
  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      c_rts <= (i_ctx.db.state == QPS_RTS);
      c_sched <= i_ctx.sched;
      c_sq_pi <= i_ctx.db.sq_pi;
      c_acked <= i_ctx.retx.acked_psn;
      c_rate <= i_ctx.path.rate;
      c_path_idx <= i_ctx.path.path_idx;
      c_mtu <= i_ctx.cfg.mtu;
      c_ipv6 <= i_ctx.cfg.ipv6;
      c_prio <= i_ctx.cfg.prio;
      c_dest_qp <= i_ctx.cfg.dest_qp;
      c_route <= i_ctx.cfg.paths[i_ctx.path.path_idx].route;
      c_sport <= i_ctx.cfg.paths[i_ctx.path.path_idx].sport;
      c_sq_base <= i_ctx.cfg.sq_base;
      c_sq_log_size <= i_ctx.cfg.sq_log_size;
      c_win_used <= i_ctx.sched.next_psn - i_ctx.retx.acked_psn;
      c_elapsed <= i_time[11:0] - i_ctx.sched.token_time;
      c_now <= i_time[11:0];
      c_credit_ok <= i_ctx.sched.wr_active
                  || (i_ctx.sched.imm_started - i_ctx.retx.credit_limit) >= 12'h800;
      c_idle <= (i_ctx.sched.next_psn == i_ctx.retx.acked_psn);
      c_has_work <= i_ctx.sched.wr_active
                 || (i_ctx.sched.sq_ci != i_ctx.db.sq_pi);
      c_retx_behind <= psn_lt(i_retx_psn, i_ctx.retx.acked_psn);
      c_paced <= (i_ctx.path.rate != RATE_FULL);
      c_deficit <= i_ctx.sched_ext.deficit_valid
                 ? budget_t'({i_ctx.sched_ext.deficit_hi, i_deficit_lo}) - budget_t'(DEFICIT_BIAS) : '0;
      c_ext <= i_ctx.sched_ext;
    end
  end

  // Stage 1: first subtractions done, refill product alone in its stage
  logic [SQ_IDX_W-1:0] ring_mask;
  logic [SQ_IDX_W-1:0] ring_src;
  logic [LEN_W-1:0] len_low_mask;
  logic [LEN_W-1:0] len_low;
  logic [3:0] rate_exp;

  assign ring_mask = SQ_IDX_W'((17'd1 << c_sq_log_size) - 17'd1);
  always_comb begin
    case (i_op)
      OP_PIECE: ring_src = i_piece_sq_idx;
      OP_PICK: ring_src = c_sched.sq_ci + SQ_IDX_W'(i_ahead_offset);
      default: ring_src = c_sched.sq_ci;
    endcase
  end

  always_comb begin
    rate_exp = '0;
    for (int b = 0; b < 16; b++) begin
      if (c_rate[b]) rate_exp = 4'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op == OP_PICK) begin
      j_start_r <= c_sched.next_psn;
      j_base_r <= c_sched.wr_active ? c_sched.wr_psn : c_sched.next_psn;
    end else begin
      j_start_r <= c_retx_behind ? c_acked : i_retx_psn;
      j_base_r <= i_retx_piece.wr_psn;
    end
    j_window_ok_r <= (c_win_used[PSN_W-1:8] == '0);
    j_room_r <= 9'd256 - {1'b0, c_win_used[7:0]};
    j_refill_prod_r <= c_rate * c_elapsed;
    j_budget_r <= c_deficit + (i_add_quantum ? budget_t'({1'b0, i_cfg.drr_quantum}) : '0);
    j_carry_max_r <= budget_t'({1'b0, i_cfg.drr_quantum}) + (budget_t'(1024) << c_mtu) - budget_t'(1);
    j_quantum_pkts_r <= 8'(i_cfg.drr_quantum >> (10 + int'(c_mtu)));
    j_cap_r <= 13'd1344 + (i_cfg.pace_200g ? 13'(c_rate >> 6) + 13'(c_rate >> 7)
                                           : 13'(c_rate >> 7) + 13'(c_rate >> 8));
    j_rate_exp_r <= rate_exp;
    j_sq_ci_inc_r <= c_sched.sq_ci + SQ_IDX_W'(1);
    j_ring_idx_r <= ring_src & ring_mask;
  end

  // Stage 2: WQE in, token balance, full packets the deficit covers. The
  // slot read leaves a cycle after the context response, from a register, so
  // the WQE arrives here and its packet count is formed in one step.
  assign len_low_mask = LEN_W'((33'd1 << (10 + int'(c_mtu))) - 33'd1);
  assign len_low = i_wqe.length & len_low_mask;

  logic [20:0] refill;
  logic [TOKEN_W:0] balance_sum;
  logic [7:0] deficit_pkts;
  logic [BUDGET_W-1:0] budget_pkts;
  logic [7:0] lim_room;
  logic [5:0] page_left;

  // WQEs after the read's first one before the end of the ring or its page
  assign page_left = ring_mask[5:0] - j_ring_idx_r[5:0];

  assign refill = i_cfg.pace_200g ? j_refill_prod_r[27:7] : {1'b0, j_refill_prod_r[27:8]};
  assign balance_sum = {1'b0, c_sched.tokens}
                     + ((refill[20:TOKEN_W] != '0) ? {1'b0, {TOKEN_W{1'b1}}} : {1'b0, refill[TOKEN_W-1:0]});

  // A job holds at most the quantum's worth of full packets, like a resend
  always_comb begin
    budget_pkts = BUDGET_W'(j_budget_r) >> (10 + int'(c_mtu));
    if (j_budget_r <= 0) begin
      deficit_pkts = '0;
    end else if (budget_pkts > BUDGET_W'(255)) begin
      deficit_pkts = 8'd255;
    end else begin
      deficit_pkts = 8'(budget_pkts);
    end
    if (i_op == OP_PICK && j_room_r < {1'b0, j_quantum_pkts_r}) begin
      lim_room = j_room_r[7:0];
    end else begin
      lim_room = j_quantum_pkts_r;
    end
  end

  always_ff @(posedge i_clk) begin
    j_wqe_r <= i_wqe;
    j_total_r <= pkts_t'(i_wqe.length >> (10 + int'(c_mtu)))
               + pkts_t'((len_low != '0) || (i_wqe.length == '0));
    if (len_low != '0) begin
      j_last_len_r <= 13'(len_low);
    end else begin
      j_last_len_r <= (i_wqe.length == '0) ? 13'd0 : (13'd1024 << c_mtu);
    end
    j_local_hi_inc_r <= i_wqe.local_addr[47:32] + 16'd1;
    j_remote_hi_inc_r <= i_wqe.remote_addr[63:32] + 32'd1;
    j_sent_r <= j_start_r - j_base_r;
    j_retx_avail_r <= i_retx_piece.psn_end - j_start_r;
    j_retx_done_r <= !psn_lt(j_start_r, i_retx_piece.psn_end);
    j_balance_r <= (balance_sum > (TOKEN_W + 1)'(j_cap_r)) ? TOKEN_W'(j_cap_r) : balance_sum[TOKEN_W-1:0];
    j_deficit_pkts_r <= deficit_pkts;
    j_lim_room_r <= lim_room;
    j_rate_index_r <= 7'((c_rate << (4'd15 - j_rate_exp_r)) >> 8);
    j_more_work_r <= (j_sq_ci_inc_r != c_sq_pi);
    j_addr_r <= {c_sq_base + 36'(j_ring_idx_r[SQ_IDX_W-1:6]), j_ring_idx_r[5:0], 6'b0};
    j_burst_room_r <= (page_left >= 6'(AHEAD_MAX - 1)) ? AHEAD_W'(AHEAD_MAX) : AHEAD_W'(page_left + 6'd1);
  end

  // Stage 3: bytes the tokens cover, product alone in its stage
  logic [TOKEN_W-1:0] need;
  logic [9:0] recip;

  assign need = (TOKENS_PER_KB << c_mtu) + TOKEN_W'(1);

  tsh_sched_recip u_recip (
    .i_index(j_rate_index_r),
    .o_value(recip)
  );

  always_ff @(posedge i_clk) begin
    j_left_r <= j_total_r - j_sent_r[LEN_PKTS_W-1:0];
    j_offset_r <= LEN_W'(j_sent_r) << (10 + int'(c_mtu));
    j_token_bytes_r <= 16'((24'(j_balance_r) * 24'd195) >> 5);
    j_tokens_short_r <= (j_balance_r < need);
    j_budget_less_last_r <= j_budget_r - budget_t'(j_last_len_r);
    j_last_tokens_r <= 10'((17'(j_last_len_r) * 17'd21 + 17'd127) >> 7);
    j_recip_r <= recip;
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
  logic [7:0] count;
  budget_t full_bytes;
  logic [BUDGET_W-1:0] bytes_fit;
  logic [BUDGET_W-1:0] bytes_cut;
  logic [15:0] tokens_fit;
  logic [15:0] tokens_cut;

  assign avail = (i_op == OP_RETX) ? j_retx_avail_r : PSN_W'(j_left_r);
  assign token_pkts = 8'(j_token_bytes_r >> (10 + int'(c_mtu)));
  assign lim_tokens = (c_paced && i_op == OP_PICK && token_pkts < j_lim_room_r) ? token_pkts : j_lim_room_r;
  assign lim_cut = (i_op == OP_PICK && j_deficit_pkts_r < lim_tokens) ? j_deficit_pkts_r : lim_tokens;
  assign in_limit = (avail[PSN_W-1:8] == '0) && (avail[7:0] <= lim_tokens);
  assign avail_last = (j_left_r == pkts_t'(avail));
  assign avail_full = avail[7:0] - 8'(avail_last);
  assign full_bytes = budget_t'(avail_full) << (10 + int'(c_mtu));
  assign deficit_ok = avail_last ? (full_bytes <= j_budget_less_last_r) : (full_bytes <= j_budget_r);
  assign fits = in_limit && (i_op != OP_PICK || deficit_ok);
  assign count = fits ? avail[7:0] : lim_cut;
  assign bytes_fit = BUDGET_W'(full_bytes) + (avail_last ? BUDGET_W'(j_last_len_r) : '0);
  assign bytes_cut = BUDGET_W'(lim_cut) << (10 + int'(c_mtu));
  assign tokens_fit = (((16'(avail_full) << 7) + (16'(avail_full) << 5) + (16'(avail_full) << 3)) << c_mtu)
                    + (avail_last ? 16'(j_last_tokens_r) : '0);
  assign tokens_cut = ((16'(lim_cut) << 7) + (16'(lim_cut) << 5) + (16'(lim_cut) << 3)) << c_mtu;

  always_ff @(posedge i_clk) begin
    j_fits_r <= fits;
    j_count_r <= count;
    j_deficit_short_r <= (i_op == OP_PICK) && !fits && (lim_cut == '0);
    j_byte_charge_r <= fits ? bytes_fit : bytes_cut;
    j_token_charge_r <= fits ? tokens_fit : tokens_cut;
    j_bytes_left_r <= j_wqe_r.length - j_offset_r;
    j_local_lo_r <= {1'b0, j_wqe_r.local_addr[31:0]} + {1'b0, j_offset_r};
    j_remote_lo_r <= {1'b0, j_wqe_r.remote_addr[31:0]} + {1'b0, j_offset_r};
  end

  // Stage 5: deficit and bucket after the job. Resends go down to the floor,
  // and a turn goes on while a full packet of deficit is left. A turn ends with
  // a write-with-immediate, so the partner can release its completion before
  // more packets of the QP arrive. The retransmit manager resends the
  // immediate's packet when the partner's ePSN runs ahead of its ackPSN.
  localparam budget_t DEFICIT_FLOOR = -budget_t'(DEFICIT_BIAS);
  budget_t deficit_left;
  budget_t deficit_charged;
  logic [TOKEN_W-1:0] tokens_left;
  budget_t deficit_kept;
  budget_t deficit_floored;
  logic turn_goes_on;
  logic [TOKEN_W-1:0] tokens_charged;
  logic park_after;

  assign deficit_left = j_budget_r - budget_t'(j_byte_charge_r);
  assign deficit_charged = c_deficit - budget_t'(j_byte_charge_r);
  assign tokens_left = j_balance_r - TOKEN_W'(j_token_charge_r);
  assign deficit_kept = (deficit_left > j_carry_max_r) ? j_carry_max_r : deficit_left;
  assign deficit_floored = (deficit_charged < DEFICIT_FLOOR) ? DEFICIT_FLOOR : deficit_charged;
  assign turn_goes_on = (deficit_left >= (budget_t'(1024) << c_mtu))
                     && !(j_fits_r && j_wqe_r.opcode == WR_WRITE_IMM);
  assign tokens_charged = (16'(c_sched.tokens) > j_token_charge_r)
                        ? c_sched.tokens - TOKEN_W'(j_token_charge_r) : '0;
  assign park_after = c_paced && (tokens_left < need);

  always_ff @(posedge i_clk) begin
    j_deficit_kept_r <= deficit_kept;
    j_deficit_charged_r <= deficit_floored;
    j_turn_r <= turn_goes_on;
    j_tokens_left_r <= tokens_left;
    j_tokens_charged_r <= tokens_charged;
    j_park_after_r <= park_after;
  end

  // Stages 6 to 8, from the decision on: shortfall against the wake target of
  // the bucket that the QP is parked with, the product with the reciprocal,
  // and the wake slot
  logic [TOKEN_W-1:0] park_tokens;
  logic [19:0] wake_slots;

  assign park_tokens = i_job ? j_tokens_left_r : j_balance_r;
  assign wake_slots = j_wake_prod_r >> ({1'b0, j_rate_exp_r} + (i_cfg.pace_200g ? 5'd4 : 5'd3));

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      j_wake_short_r <= (park_tokens >= WAKE_TARGET) ? '0 : 10'(WAKE_TARGET - park_tokens);
    end
    j_wake_prod_r <= j_wake_short_r * j_recip_r;
    if (c_rate == '0 || wake_slots >= 20'(WAKE_SLOTS_MAX)) begin
      j_wake_slots_r <= WAKE_SLOTS_MAX + WHEEL_W'(1);
    end else begin
      j_wake_slots_r <= WHEEL_W'(wake_slots) + WHEEL_W'(1);
    end
  end

  // Stage 4 results used directly; the high address halves pick their carry
  assign local_hi = j_local_lo_r[32] ? j_local_hi_inc_r : j_wqe_r.local_addr[47:32];
  assign remote_hi = j_remote_lo_r[32] ? j_remote_hi_inc_r : j_wqe_r.remote_addr[63:32];


  // Decision inputs
  logic [TOKEN_W-1:0] need_tokens;

  assign need_tokens = need;

  always_comb begin
    o_cap.rts = c_rts;
    o_cap.sched = c_sched;
    o_cap.sq_pi = c_sq_pi;
    o_cap.acked = c_acked;
    o_cap.rate = c_rate;
    o_cap.path_idx = c_path_idx;
    o_cap.mtu = c_mtu;
    o_cap.ipv6 = c_ipv6;
    o_cap.prio = c_prio;
    o_cap.dest_qp = c_dest_qp;
    o_cap.route = c_route;
    o_cap.sport = c_sport;
    o_cap.sq_base = c_sq_base;
    o_cap.sq_log_size = c_sq_log_size;
    o_cap.win_used = c_win_used;
    o_cap.elapsed = c_elapsed;
    o_cap.credit_ok = c_credit_ok;
    o_cap.idle = c_idle;
    o_cap.has_work = c_has_work;
    o_cap.retx_behind = c_retx_behind;
    o_cap.paced = c_paced;
    o_cap.now = c_now;
    o_cap.deficit = c_deficit;
    o_cap.ext = c_ext;

    o_job.wqe = j_wqe_r;
    o_job.start = j_start_r;
    o_job.sent = j_sent_r;
    o_job.window_ok = j_window_ok_r;
    o_job.budget = j_budget_r;
    o_job.deficit_short = j_deficit_short_r;
    o_job.tokens_short = j_tokens_short_r;
    o_job.balance = j_balance_r;
    o_job.fits = j_fits_r;
    o_job.npkts = j_count_r;
    o_job.sq_ci_inc = j_sq_ci_inc_r;
    o_job.more_work = j_more_work_r;
    o_job.addr = j_addr_r;
    o_job.burst_room = j_burst_room_r;
    o_job.retx_done = j_retx_done_r;
    o_job.bytes_left = j_bytes_left_r;
    o_job.local_addr = {local_hi, j_local_lo_r[31:0]};
    o_job.remote_addr = {remote_hi, j_remote_lo_r[31:0]};
    o_job.need = need_tokens;
    o_job.deficit_kept = j_deficit_kept_r;
    o_job.deficit_charged = j_deficit_charged_r;
    o_job.turn_goes_on = j_turn_r;
    o_job.park_after = j_park_after_r;
    o_job.tokens_left = j_tokens_left_r;
    o_job.tokens_charged = j_tokens_charged_r;
    o_job.park_fold = (c_elapsed[11:10] != 2'b00);
    o_job.wake_slots = j_wake_slots_r;
  end

  // The job as it reads a cycle later. In the last stage only the fifth
  // stage's results still differ, so the write-back can be decided from it a
  // cycle ahead of the rest of the decision.
  always_comb begin
    o_job_nxt = o_job;
    o_job_nxt.deficit_kept = deficit_kept;
    o_job_nxt.deficit_charged = deficit_floored;
    o_job_nxt.turn_goes_on = turn_goes_on;
    o_job_nxt.park_after = park_after;
    o_job_nxt.tokens_left = tokens_left;
    o_job_nxt.tokens_charged = tokens_charged;
  end

endmodule
