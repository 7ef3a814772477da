// In-flight tracker datapath. The entry table, its free stack and the
// registers of the request being served live here, and each step of the
// sequencer in tsh_inflight moves them as its state says. The table has one
// port, and the state picks the one access it makes each cycle.
module tsh_inflight_data
  import tsh_pkg::*;
  import tsh_inflight_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  state_e                  i_state,
  input  state_e                  i_state_nxt,
  input  logic                    i_start_flush,
  input  logic                    i_start_requeue,
  input  logic                    i_start_append,
  input  logic                    i_start_free,
  input  logic                    i_start_range,
  input  logic                    i_start_urgent,
  input  logic                    i_start_resume,
  input  err_req_t                i_flush,
  input  logic [QP_W-1:0]         i_free_qp,
  input  append_req_t             i_append,
  input  loss_range_t             i_range,
  input  requeue_t                i_requeue,
  input  logic [QP_W-1:0]         i_resume_qp,
  input  logic [PSN_W-1:0]        i_resume_psn,
  input  logic [PSN_W-1:0]        i_resume_hi_end,
  input  logic [PATH_W-1:0]       i_resume_path,
  input  logic                    i_ctx_rsp_valid,
  input  ctx_t                    i_ctx_rsp_data,
  output op_e                     o_op,
  output logic [QP_W-1:0]         o_qp,
  output logic [PSN_W-1:0]        o_psn,
  output logic [PSN_W-1:0]        o_psn_hi_end,
  output status_e                 o_status,
  output logic                    o_has_idx,
  output logic [SQ_IDX_W-1:0]     o_fail_idx,
  output logic                    o_go_back,
  output logic                    o_urgent,
  output logic [PATH_W-1:0]       o_path_idx,
  output logic                    o_flush_first,
  output logic                    o_flush_more,
  output logic                    o_lock,
  output logic                    o_fresh_turn,
  output ctx_inflight_t           o_inf,
  output ctx_inflight_t           o_inf_new,
  output logic [PSN_W-1:0]        o_acked,
  output ctx_mask_t               o_wr_mask,
  output count_t                  o_free_count,
  output entry_idx_t              o_sweep,
  output logic                    o_head_imm,
  output logic                    o_pop,
  output logic                    o_covered,
  output entry_idx_t              o_walk,
  output logic [SQ_IDX_W-1:0]     o_walk_idx,
  output entry_t                  o_walk_entry,
  output logic                    o_walk_skip,
  output logic                    o_walk_stop,
  output logic [PSN_W-1:0]        o_piece_start,
  output logic [PSN_W-1:0]        o_piece_end,
  output logic                    o_capped,
  output logic [PSN_W-1:0]        o_ram_psn,
  output logic                    o_rsp_skip,
  output logic                    o_unstarted
);

  // Request being served
  op_e op_r;
  logic [QP_W-1:0] qp_r;
  logic [PSN_W-1:0] psn_r;
  logic [PSN_W-1:0] psn_hi_end_r;
  logic imm_r;
  status_e status_r;
  logic has_idx_r;
  logic [SQ_IDX_W-1:0] fail_idx_r;
  logic go_back_r;
  logic urgent_r;
  logic path_known_r;
  logic [PATH_W-1:0] path_idx_r;
  logic flush_first_r;
  logic flush_more_r;
  logic lock_r;
  logic fresh_turn_r;

  // Context fields of the served QP
  ctx_inflight_t inf_r;
  ctx_inflight_t inf_new_r;
  logic [PSN_W-1:0] next_psn_r;
  logic [PSN_W-1:0] wr_psn_r;
  logic wr_active_r;
  logic [PSN_W-1:0] acked_r;
  logic [SQ_IDX_W-1:0] sq_pi_r;
  logic [SQ_IDX_W-1:0] sq_next_done;
  ctx_mask_t wr_mask_r;
  logic rsp_reset;
  logic rsp_skip;
  logic unstarted;

  // Free stack
  entry_idx_t free_head_r;
  entry_idx_t free_next_r;
  count_t free_count_r;
  count_t listed_count_r;
  entry_idx_t sweep_r;

  // Table walk
  entry_t head_entry_r;
  logic [PSN_W-1:0] end_psn_r;
  logic end_valid_r;
  logic pop_r;
  logic covered_r;
  entry_idx_t walk_r;
  logic [SQ_IDX_W-1:0] walk_idx_r;
  entry_t walk_entry_r;
  logic walk_open_r;
  logic walk_skip_r;
  logic walk_stop_r;
  logic [PSN_W-1:0] piece_start_r;
  logic [PSN_W-1:0] piece_end_r;
  logic [PSN_W-1:0] piece_cap_r;
  logic capped_r;

  // Table RAM
  logic ram_en;
  logic ram_we;
  entry_idx_t ram_addr;
  entry_t ram_wdata;
  entry_t ram_rdata;

  // Context response checks
  assign rsp_reset = (i_ctx_rsp_data.db.state == QPS_RESET);

  // Frees of a QP in ERROR are dropped and left to its flush, which
  // completes every index up to sq_pi in order. Appends reach the flush
  // first and are linked, so only one that finds the flush done
  // (sq_done at sq_pi) is dropped.
  assign rsp_skip = rsp_reset
                 || ((i_ctx_rsp_data.db.state == QPS_ERROR)
                     && ((op_r == OP_FREE)
                         || ((op_r == OP_APPEND) && (i_ctx_rsp_data.inflight.sq_done == i_ctx_rsp_data.db.sq_pi))));
  assign unstarted = (i_state == S_FLUSH_SQ) && (inf_r.sq_done != sq_pi_r);

  // More to flush after this pop: compared as sq_done + 1 against sq_pi, so
  // the sum is formed from registers and not on the context response.
  assign sq_next_done = inf_r.sq_done + SQ_IDX_W'(1);

  // Table port: one access a cycle, chosen by the state
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    case (i_state)
      S_SWEEP: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = sweep_r;
        ram_wdata.next = sweep_r + entry_idx_t'(1);
      end
      S_IDLE: begin
        ram_en = i_start_append;
        ram_addr = free_head_r;
      end
      S_RSP: begin
        if (i_ctx_rsp_valid && !rsp_skip && i_ctx_rsp_data.inflight.nonempty) begin
          case (op_r)
            OP_APPEND: begin
              ram_en = 1'b1;
              ram_addr = i_ctx_rsp_data.inflight.tail;
            end
            OP_RANGE: begin
              ram_en = 1'b1;
              ram_addr = (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid)
                       ? i_ctx_rsp_data.inflight.cursor : i_ctx_rsp_data.inflight.head;
            end
            default: begin
              ram_en = 1'b1;
              ram_addr = i_ctx_rsp_data.inflight.head;
            end
          endcase
        end
      end
      S_APP_LINK: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = inf_r.tail;
        ram_wdata = ram_rdata;
        ram_wdata.next = free_head_r;
      end
      S_APP_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = free_head_r;
        ram_wdata.psn = psn_r;
        ram_wdata.next = '0;
        ram_wdata.flags = imm_r ? FLAG_IMM : '0;
      end
      S_FREE_HEAD: begin
        ram_en = (inf_r.head != inf_r.tail);
        ram_addr = ram_rdata.next;
      end
      S_FREE_POP: begin
        ram_en = pop_r;
        ram_we = 1'b1;
        ram_addr = inf_r.head;
        ram_wdata = head_entry_r;
        ram_wdata.next = free_head_r;
      end
      S_RNG_READ: begin
        ram_en = 1'b1;
        ram_addr = walk_r;
      end
      S_RNG_HAVE: begin
        ram_en = (walk_r != inf_r.tail);
        ram_addr = ram_rdata.next;
      end
      default: begin
      end
    endcase
  end

  tsh_ram_sp #(
    .WIDTH($bits(entry_t)),
    .DEPTH(INFLIGHT_DEPTH)
  ) u_table (
    .i_clk(i_clk),
    .i_en(ram_en && i_rst_n),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  // Free stack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      free_head_r <= '0;
      free_count_r <= count_t'(INFLIGHT_DEPTH);
      listed_count_r <= '0;
    end else begin
      if (i_state == S_SWEEP) begin
        sweep_r <= sweep_r + entry_idx_t'(1);
      end
      if (i_state == S_APP_WRITE) begin
        free_head_r <= free_next_r;
        free_count_r <= free_count_r - count_t'(1);
        listed_count_r <= listed_count_r + count_t'(1);
      end
      if (i_state == S_FREE_POP && pop_r) begin
        free_head_r <= inf_r.head;
        free_count_r <= free_count_r + count_t'(1);
        listed_count_r <= listed_count_r - count_t'(1);
      end
    end
  end

  // Request capture and per-operation datapath
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= OP_APPEND;
      flush_first_r <= 1'b0;
      lock_r <= 1'b0;
      fresh_turn_r <= 1'b0;
    end else begin
      if (i_start_requeue) begin
        fresh_turn_r <= 1'b1;
      end else if (i_start_append || i_start_free || i_start_range || i_start_resume) begin
        fresh_turn_r <= 1'b0;
      end
      if (i_start_flush) begin
        op_r <= OP_FLUSH;
        flush_first_r <= 1'b1;
        lock_r <= 1'b1;
      end else if (i_start_requeue) begin
        op_r <= i_requeue.flush ? OP_FLUSH : OP_FREE;
        flush_first_r <= i_requeue.flush_first;
        lock_r <= 1'b1;
      end else if (i_start_free) begin
        op_r <= OP_FREE;
        lock_r <= 1'b1;
      end else if (i_start_append) begin
        op_r <= OP_APPEND;
        lock_r <= 1'b1;
      end else if (i_start_range || i_start_urgent || i_start_resume) begin
        op_r <= OP_RANGE;
        lock_r <= 1'b0;
      end else if (i_state == S_RNG_EMIT && i_state_nxt == S_RNG_LOCK) begin
        lock_r <= 1'b1;
      end
      if ((i_state == S_FREE_POP && pop_r && op_r == OP_FLUSH && !covered_r) || unstarted) begin
        flush_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_flush) begin
      qp_r <= i_flush.qp;
      status_r <= i_flush.status;
      has_idx_r <= i_flush.has_idx;
      fail_idx_r <= i_flush.sq_idx;
    end
    if (i_start_requeue) begin
      qp_r <= i_requeue.qp;
      status_r <= i_requeue.flush ? i_requeue.status : ST_OK;
      has_idx_r <= i_requeue.has_idx;
      fail_idx_r <= i_requeue.fail_idx;
    end
    if (i_start_free) begin
      qp_r <= i_free_qp;
      status_r <= ST_OK;
    end
    if (i_start_append) begin
      qp_r <= i_append.qp;
      psn_r <= i_append.psn;
      imm_r <= i_append.imm;
    end
    if (i_start_range || i_start_urgent) begin
      qp_r <= i_range.qp;
      psn_r <= i_range.psn_lo;
      psn_hi_end_r <= i_range.psn_hi + PSN_W'(1);
      go_back_r <= i_range.go_back;
      urgent_r <= i_range.urgent;
      path_known_r <= i_range.path_known;
      path_idx_r <= i_range.path_idx;
    end
    if (i_start_resume) begin
      qp_r <= i_resume_qp;
      psn_r <= i_resume_psn;
      psn_hi_end_r <= i_resume_hi_end;
      go_back_r <= 1'b0;
      urgent_r <= 1'b0;
      path_known_r <= 1'b1;
      path_idx_r <= i_resume_path;
    end

    // Free stack successor, read in the cycle after the append was taken
    if (i_state == S_REQ && op_r == OP_APPEND) begin
      free_next_r <= ram_rdata.next;
    end

    // Locked context
    if ((i_state == S_RSP || i_state == S_RNG_LOCK_RSP) && i_ctx_rsp_valid) begin
      inf_r <= i_ctx_rsp_data.inflight;
      inf_new_r <= i_ctx_rsp_data.inflight;
      next_psn_r <= i_ctx_rsp_data.sched.next_psn;
      wr_psn_r <= i_ctx_rsp_data.sched.wr_psn;
      wr_active_r <= i_ctx_rsp_data.sched.wr_active;
      acked_r <= i_ctx_rsp_data.retx.acked_psn;
      sq_pi_r <= i_ctx_rsp_data.db.sq_pi;
      pop_r <= 1'b0;
      covered_r <= 1'b0;
      if (rsp_reset) begin
        wr_mask_r <= '0;
      end else if (i_state == S_RNG_LOCK_RSP) begin
        wr_mask_r <= CTX_MASK_INFLIGHT;
        inf_new_r.cursor <= walk_r;
        inf_new_r.cursor_idx <= walk_idx_r;
        inf_new_r.cursor_valid <= 1'b1;
      end else begin
        wr_mask_r <= '0;
      end
      if (i_state == S_RSP) begin
        if (!path_known_r) begin
          path_idx_r <= i_ctx_rsp_data.path.path_idx;
        end
        walk_r <= i_ctx_rsp_data.inflight.head;
        walk_idx_r <= i_ctx_rsp_data.inflight.sq_done;
        if (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid) begin
          walk_r <= i_ctx_rsp_data.inflight.cursor;
          walk_idx_r <= i_ctx_rsp_data.inflight.cursor_idx;
        end
      end
    end

    // Append: link at the tail
    if (i_state == S_APP_WRITE) begin
      wr_mask_r <= CTX_MASK_INFLIGHT;
      inf_new_r.tail <= free_head_r;
      inf_new_r.nonempty <= 1'b1;
      if (!inf_r.nonempty) begin
        inf_new_r.head <= free_head_r;
        inf_new_r.cursor_valid <= 1'b0;
      end
    end

    // Free and flush: end of the head WR
    if (i_state == S_FREE_HEAD) begin
      head_entry_r <= ram_rdata;
      if (wr_active_r) begin
        end_psn_r <= wr_psn_r;
        end_valid_r <= (wr_psn_r != ram_rdata.psn);
      end else begin
        end_psn_r <= next_psn_r;
        end_valid_r <= 1'b1;
      end
    end
    if (i_state == S_FREE_NEXT) begin
      end_psn_r <= ram_rdata.psn;
      end_valid_r <= 1'b1;
    end
    // A flush pops every WR, and one that acked_psn covers completes as a free would
    if (i_state == S_FREE_CMP) begin
      covered_r <= end_valid_r && !psn_lt(acked_r, end_psn_r);
      pop_r <= (op_r == OP_FLUSH) || (end_valid_r && !psn_lt(acked_r, end_psn_r));
    end
    if (i_state == S_FREE_POP && pop_r) begin
      flush_more_r <= (inf_r.head != inf_r.tail) || (sq_next_done != sq_pi_r);
      wr_mask_r <= CTX_MASK_INFLIGHT;
      inf_new_r.head <= head_entry_r.next;
      inf_new_r.nonempty <= (inf_r.head != inf_r.tail);
      inf_new_r.sq_done <= inf_r.sq_done + SQ_IDX_W'(1);
      if (inf_r.head == inf_r.tail) begin
        inf_new_r.cursor_valid <= 1'b0;
      end else if (inf_r.cursor_valid && inf_r.cursor == inf_r.head) begin
        inf_new_r.cursor <= head_entry_r.next;
        inf_new_r.cursor_idx <= inf_r.sq_done + SQ_IDX_W'(1);
      end
    end

    // Flush: posted WRs that never started, one per lock
    if (i_state == S_FLUSH_SQ) begin
      pop_r <= unstarted;
      flush_more_r <= (sq_next_done != sq_pi_r);
      if (unstarted) begin
        wr_mask_r <= CTX_MASK_INFLIGHT;
        inf_new_r.sq_done <= inf_r.sq_done + SQ_IDX_W'(1);
      end
    end

    // Range walk
    if (i_state == S_RNG_CURSOR && psn_lt(psn_r, ram_rdata.psn)) begin
      walk_r <= inf_r.head;
      walk_idx_r <= inf_r.sq_done;
    end
    if (i_state == S_RNG_HAVE) begin
      walk_entry_r <= ram_rdata;
      walk_open_r <= (walk_r == inf_r.tail);
    end
    if (i_state == S_RNG_END) begin
      end_psn_r <= ram_rdata.psn;
    end
    if (i_state == S_RNG_CMP) begin
      walk_skip_r <= !walk_open_r && !psn_lt(psn_r, end_psn_r);
      walk_stop_r <= walk_open_r || !psn_lt(end_psn_r, psn_hi_end_r);
      piece_start_r <= psn_lt(psn_r, walk_entry_r.psn) ? walk_entry_r.psn : psn_r;
      piece_end_r <= (walk_open_r || !psn_lt(end_psn_r, psn_hi_end_r)) ? psn_hi_end_r : end_psn_r;
      piece_cap_r <= psn_lt(psn_r, walk_entry_r.psn) ? walk_entry_r.psn + PSN_W'(PIECE_PKTS)
                                                      : psn_r + PSN_W'(PIECE_PKTS);
    end

    // Cut at PIECE_PKTS, and walk on inside the WR from the cut
    if (i_state == S_RNG_CAP) begin
      capped_r <= !walk_skip_r && psn_lt(piece_cap_r, piece_end_r);
      if (!walk_skip_r && psn_lt(piece_cap_r, piece_end_r)) begin
        piece_end_r <= piece_cap_r;
      end
    end
    if (i_state == S_RNG_EMIT && i_state_nxt == S_RNG_CMP) begin
      psn_r <= piece_end_r;
    end
    if (i_state == S_RNG_EMIT && i_state_nxt == S_RNG_READ) begin
      walk_r <= walk_entry_r.next;
      walk_idx_r <= walk_idx_r + SQ_IDX_W'(1);
    end
  end

  // Outputs
  assign o_op = op_r;
  assign o_qp = qp_r;
  assign o_psn = psn_r;
  assign o_psn_hi_end = psn_hi_end_r;
  assign o_status = status_r;
  assign o_has_idx = has_idx_r;
  assign o_fail_idx = fail_idx_r;
  assign o_go_back = go_back_r;
  assign o_urgent = urgent_r;
  assign o_path_idx = path_idx_r;
  assign o_flush_first = flush_first_r;
  assign o_flush_more = flush_more_r;
  assign o_lock = lock_r;
  assign o_fresh_turn = fresh_turn_r;
  assign o_inf = inf_r;
  assign o_inf_new = inf_new_r;
  assign o_acked = acked_r;
  assign o_wr_mask = wr_mask_r;
  assign o_free_count = free_count_r;
  assign o_sweep = sweep_r;
  assign o_head_imm = head_entry_r.flags[0];
  assign o_pop = pop_r;
  assign o_covered = covered_r;
  assign o_walk = walk_r;
  assign o_walk_idx = walk_idx_r;
  assign o_walk_entry = walk_entry_r;
  assign o_walk_skip = walk_skip_r;
  assign o_walk_stop = walk_stop_r;
  assign o_piece_start = piece_start_r;
  assign o_piece_end = piece_end_r;
  assign o_capped = capped_r;
  assign o_ram_psn = ram_rdata.psn;
  assign o_rsp_skip = rsp_skip;
  assign o_unstarted = unstarted;

  // Assertions
`ifndef SYNTHESIS
  // Shadow ownership of every entry, for the list checks below
  logic [INFLIGHT_DEPTH-1:0] listed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      if (i_state == S_APP_WRITE) begin
        listed_r[free_head_r] <= 1'b1;
      end
      if (i_state == S_FREE_POP && pop_r) begin
        listed_r[inf_r.head] <= 1'b0;
      end
    end
  end

  a_alloc_unlisted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == S_APP_WRITE) |-> !listed_r[free_head_r]);

  a_pop_listed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == S_FREE_POP && pop_r) |-> listed_r[inf_r.head]);

  a_listed_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state != S_SWEEP) |-> ($countones(listed_r) == int'(listed_count_r)));
`endif

  a_entry_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(free_count_r) + int'(listed_count_r) == INFLIGHT_DEPTH));

endmodule
