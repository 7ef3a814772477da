// In-flight tracker. Every started WR holds one entry of a 2,048-entry table
// (first PSN, next pointer, flags), linked per QP from the head and tail kept
// in the context; free entries form a stack threaded through the same next
// pointers. One sequencer serves appends, frees, loss ranges and flushes one
// at a time, and pops at most one WR per context lock, so a long free or flush
// is re-queued until the QP has nothing left to pop. Frees and flushes compare
// with the acked_psn read under the lock. A flush waits for the appends queued
// ahead of it, pops the started WRs, with success where acked_psn covers them,
// and then completes the posted WRs that never started, from sq_done up to
// the doorbell's sq_pi. A loss range becomes pieces of at most
// one WR and PIECE_PKTS packets; an urgent range (a migration resend) goes
// ahead of ordinary ones, stops an ordinary walk after its current piece and
// leaves through an output register of its own.
module tsh_inflight
  import tsh_pkg::*;
  import tsh_inflight_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,

  output logic          o_ctx_req_valid,
  input  logic          i_ctx_req_ready,
  output ctx_req_t      o_ctx_req,
  input  logic          i_ctx_rsp_valid,
  input  ctx_t          i_ctx_rsp_data,
  output logic          o_ctx_wr_valid,
  input  logic          i_ctx_wr_ready,
  output ctx_wr_t       o_ctx_wr,

  input  logic          i_append_valid,
  output logic          o_append_ready,
  input  append_req_t   i_append,
  input  logic [APPEND_COUNT_W-1:0] i_append_queued,

  input  logic          i_free_valid,
  output logic          o_free_ready,
  input  logic [QP_W-1:0] i_free_qp,

  input  logic          i_range_valid,
  output logic          o_range_ready,
  input  loss_range_t   i_range,

  output logic          o_piece_valid,
  input  logic          i_piece_ready,
  output retx_piece_t   o_piece,

  output logic          o_send_cmpl_valid,
  input  logic          i_send_cmpl_ready,
  output send_cmpl_t    o_send_cmpl,

  input  logic          i_flush_valid,
  output logic          o_flush_ready,
  input  err_req_t      i_flush,

  output cnt_vec_t      o_cnt,
  output logic          o_idle
);

  localparam int OUT_DEPTH = 4;
  localparam int LOCK_CYCLES = 8;

  // Sequencer
  state_e state_r;
  state_e state_nxt;
  op_e op_r;

  // Request being served
  logic [QP_W-1:0] qp_r;
  logic [PSN_W-1:0] psn_r;
  logic [PSN_W-1:0] psn_hi_end_r;
  status_e status_r;
  logic has_idx_r;
  logic [SQ_IDX_W-1:0] fail_idx_r;
  logic go_back_r;
  logic urgent_r;
  logic [PATH_W-1:0] path_idx_r;
  logic flush_first_r;
  logic flush_more_r;
  logic lock_r;

  // Context fields of the served QP
  ctx_inflight_t inf_r;
  ctx_inflight_t inf_new_r;
  logic [PSN_W-1:0] acked_r;
  ctx_mask_t wr_mask_r;

  // Free stack
  count_t free_count_r;
  entry_idx_t sweep_r;

  // Table walk
  logic head_imm;
  logic pop_r;
  logic covered_r;
  entry_idx_t walk_r;
  logic [SQ_IDX_W-1:0] walk_idx_r;
  entry_t walk_entry_r;
  logic walk_skip_r;
  logic walk_stop_r;
  logic [PSN_W-1:0] piece_start_r;
  logic [PSN_W-1:0] piece_end_r;
  logic capped_r;

  // Rest of an ordinary range whose walk gave way to an urgent one
  logic resume_valid_r;
  logic [QP_W-1:0] resume_qp_r;
  logic [PSN_W-1:0] resume_psn_r;
  logic [PSN_W-1:0] resume_hi_end_r;
  logic [PATH_W-1:0] resume_path_r;
  logic emit_ok;
  logic emit_more;
  logic urgent_waiting;
  logic walk_yield;

  // Table read data
  logic [PSN_W-1:0] ram_psn;

  // Queues
  logic requeue_push;
  logic requeue_push_ready;
  requeue_t requeue_push_data;
  logic requeue_valid;
  logic requeue_pop;
  requeue_t requeue_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] requeue_count;

  logic cmpl_push;
  logic cmpl_push_ready;
  send_cmpl_t cmpl_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] cmpl_count;

  logic piece_push;
  logic piece_push_ready;
  retx_piece_t piece_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] piece_count;
  logic piece_fifo_valid;
  logic piece_fifo_ready;
  retx_piece_t piece_fifo_data;
  logic piece_room;
  logic urgent_push;
  logic urgent_piece_valid_r;
  retx_piece_t urgent_piece_r;

  // Request holds
  logic table_ready;
  logic append_held_r;
  append_req_t append_held_data_r;
  logic append_valid;
  append_req_t append;
  logic free_held_r;
  logic [QP_W-1:0] free_held_qp_r;
  logic free_valid;
  logic [QP_W-1:0] free_qp;
  logic flush_held_r;
  err_req_t flush_held_data_r;
  logic flush_valid;
  err_req_t flush;
  logic [APPEND_COUNT_W:0] appends_ahead;
  logic [APPEND_COUNT_W:0] flush_wait_r;
  logic flush_clear;
  logic range_in;
  logic urgent_offered_r;
  logic urgent_held_r;
  loss_range_t urgent_held_data_r;
  logic urgent_valid;
  loss_range_t urgent_range;
  logic ordinary_held_r;
  loss_range_t ordinary_held_data_r;
  logic ordinary_valid;
  loss_range_t ordinary_range;
  loss_range_t range;

  // Request selection
  logic start_flush;
  logic start_requeue;
  logic start_append;
  logic start_free;
  logic start_range;
  logic start_urgent;
  logic start_resume;
  logic can_pop_ops;
  logic ctx_wr_fire;
  logic rsp_skip;
  logic fresh_pending;
  logic fresh_turn_r;
  logic unstarted;

  // Every input has a one-entry hold, and a port is ready whenever its hold
  // is empty, so the readies come from flops. A request that can be started
  // at once goes straight to the select. Nothing is taken before the table
  // sweep after reset is done.
  assign table_ready = (state_r != S_SWEEP);

  assign o_append_ready = table_ready && !append_held_r;
  assign append_valid = append_held_r || (i_append_valid && o_append_ready);
  assign append = append_held_r ? append_held_data_r : i_append;

  assign o_free_ready = table_ready && !free_held_r;
  assign free_valid = free_held_r || (i_free_valid && o_free_ready);
  assign free_qp = free_held_r ? free_held_qp_r : i_free_qp;

  assign o_flush_ready = table_ready && !flush_held_r;
  assign flush_valid = flush_held_r || (i_flush_valid && o_flush_ready);
  assign flush = flush_held_r ? flush_held_data_r : i_flush;

  // Appends ahead of a flush
  // Every append of a QP is queued before the QP is written to ERROR, but it
  // can wait behind flush steps for a long time. A flush therefore waits for
  // the appends queued when it arrived. Otherwise it would miss a started WR,
  // take the tail's end from next_psn and fail a WR that acked_psn covers.
  assign appends_ahead = (APPEND_COUNT_W + 1)'(i_append_queued) + (APPEND_COUNT_W + 1)'(append_held_r);
  assign flush_clear = flush_held_r ? (flush_wait_r == '0) : (appends_ahead == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
    end else if (!flush_held_r) begin
      flush_wait_r <= appends_ahead - (APPEND_COUNT_W + 1)'(start_append);
    end else if (start_append && (flush_wait_r != '0)) begin
      flush_wait_r <= flush_wait_r - 1'b1;
    end
  end

  // Urgent and ordinary ranges are held apart, so an urgent range still
  // passes an ordinary one that waits. The ready cannot look at the kind of
  // the range offered, so a held ordinary range would also keep out an
  // urgent one. We therefore note an urgent range that waits at the port and
  // open the ready for it in the next cycle. The retransmit manager holds an
  // offered urgent range until it is taken (a_urgent_offer_held).
  assign o_range_ready = table_ready && !urgent_held_r && (!ordinary_held_r || urgent_offered_r);
  assign range_in = i_range_valid && o_range_ready;
  assign urgent_valid = urgent_held_r || (range_in && i_range.urgent);
  assign urgent_range = urgent_held_r ? urgent_held_data_r : i_range;
  assign ordinary_valid = ordinary_held_r || (range_in && !i_range.urgent);
  assign ordinary_range = ordinary_held_r ? ordinary_held_data_r : i_range;
  assign range = start_urgent ? urgent_range : ordinary_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_held_r <= 1'b0;
      free_held_r <= 1'b0;
      flush_held_r <= 1'b0;
      urgent_held_r <= 1'b0;
      ordinary_held_r <= 1'b0;
      urgent_offered_r <= 1'b0;
    end else begin
      append_held_r <= append_valid && !start_append;
      free_held_r <= free_valid && !start_free;
      flush_held_r <= flush_valid && !start_flush;
      urgent_held_r <= urgent_valid && !start_urgent;
      ordinary_held_r <= ordinary_valid && !start_range;
      urgent_offered_r <= i_range_valid && i_range.urgent && !o_range_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!append_held_r) begin
      append_held_data_r <= i_append;
    end
    if (!free_held_r) begin
      free_held_qp_r <= i_free_qp;
    end
    if (!flush_held_r) begin
      flush_held_data_r <= i_flush;
    end
    if (!urgent_held_r) begin
      urgent_held_data_r <= i_range;
    end
    if (!ordinary_held_r) begin
      ordinary_held_data_r <= i_range;
    end
  end

  assign can_pop_ops = cmpl_push_ready && requeue_push_ready;

  // New requests alternate with re-queued steps, so a long flush does not
  // hold off appends and frees of other QPs.
  assign fresh_pending = (append_valid && (free_count_r != '0) && requeue_push_ready)
                      || (free_valid && can_pop_ops)
                      || ((urgent_valid || ordinary_valid) && piece_push_ready);

  // An urgent range goes first, and ordinary ranges wait for a parked rest.
  // An urgent range that waits at the port already stops an ordinary walk.
  assign urgent_waiting = urgent_held_r || (i_range_valid && i_range.urgent);

  always_comb begin
    start_flush = 1'b0;
    start_urgent = 1'b0;
    start_requeue = 1'b0;
    start_append = 1'b0;
    start_free = 1'b0;
    start_resume = 1'b0;
    start_range = 1'b0;
    if (state_r == S_IDLE) begin
      if (flush_valid && flush_clear && can_pop_ops) begin
        start_flush = 1'b1;
      end else if (urgent_valid && !urgent_piece_valid_r) begin
        start_urgent = 1'b1;
      end else if (requeue_valid && cmpl_push_ready && !(fresh_turn_r && fresh_pending)) begin
        start_requeue = 1'b1;
      end else if (append_valid && (free_count_r != '0) && requeue_push_ready) begin
        start_append = 1'b1;
      end else if (free_valid && can_pop_ops) begin
        start_free = 1'b1;
      end else if (resume_valid_r && piece_push_ready) begin
        start_resume = 1'b1;
      end else if (ordinary_valid && !resume_valid_r && piece_push_ready) begin
        start_range = 1'b1;
      end
    end
  end

  assign requeue_pop = start_requeue;

  // Table, free stack and request registers
  tsh_inflight_data u_data (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_state        (state_r),
    .i_state_nxt    (state_nxt),
    .i_start_flush  (start_flush),
    .i_start_requeue(start_requeue),
    .i_start_append (start_append),
    .i_start_free   (start_free),
    .i_start_range  (start_range),
    .i_start_urgent (start_urgent),
    .i_start_resume (start_resume),
    .i_flush        (flush),
    .i_free_qp      (free_qp),
    .i_append       (append),
    .i_range        (range),
    .i_requeue      (requeue_head),
    .i_resume_qp    (resume_qp_r),
    .i_resume_psn   (resume_psn_r),
    .i_resume_hi_end(resume_hi_end_r),
    .i_resume_path  (resume_path_r),
    .i_ctx_rsp_valid(i_ctx_rsp_valid),
    .i_ctx_rsp_data (i_ctx_rsp_data),
    .o_op           (op_r),
    .o_qp           (qp_r),
    .o_psn          (psn_r),
    .o_psn_hi_end   (psn_hi_end_r),
    .o_status       (status_r),
    .o_has_idx      (has_idx_r),
    .o_fail_idx     (fail_idx_r),
    .o_go_back      (go_back_r),
    .o_urgent       (urgent_r),
    .o_path_idx     (path_idx_r),
    .o_flush_first  (flush_first_r),
    .o_flush_more   (flush_more_r),
    .o_lock         (lock_r),
    .o_fresh_turn   (fresh_turn_r),
    .o_inf          (inf_r),
    .o_inf_new      (inf_new_r),
    .o_acked        (acked_r),
    .o_wr_mask      (wr_mask_r),
    .o_free_count   (free_count_r),
    .o_sweep        (sweep_r),
    .o_head_imm     (head_imm),
    .o_pop          (pop_r),
    .o_covered      (covered_r),
    .o_walk         (walk_r),
    .o_walk_idx     (walk_idx_r),
    .o_walk_entry   (walk_entry_r),
    .o_walk_skip    (walk_skip_r),
    .o_walk_stop    (walk_stop_r),
    .o_piece_start  (piece_start_r),
    .o_piece_end    (piece_end_r),
    .o_capped       (capped_r),
    .o_ram_psn      (ram_psn),
    .o_rsp_skip     (rsp_skip),
    .o_unstarted    (unstarted)
  );

  assign ctx_wr_fire = o_ctx_wr_valid && i_ctx_wr_ready;

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_SWEEP: begin
        if (sweep_r == entry_idx_t'(INFLIGHT_DEPTH - 1)) begin
          state_nxt = S_IDLE;
        end
      end
      S_IDLE: begin
        if (start_flush || start_requeue || start_append || start_free || start_resume) begin
          state_nxt = S_REQ;
        end else if (start_range || start_urgent) begin
          state_nxt = range.probe ? S_IDLE : S_REQ;
        end
      end
      S_REQ: begin
        if (o_ctx_req_valid && i_ctx_req_ready) begin
          state_nxt = S_RSP;
        end
      end
      S_RSP: begin
        if (i_ctx_rsp_valid) begin
          if (rsp_skip) begin
            state_nxt = (op_r == OP_RANGE) ? S_IDLE : S_CTX_WR;
          end else if (!i_ctx_rsp_data.inflight.nonempty) begin
            state_nxt = (op_r == OP_APPEND) ? S_APP_WRITE
                      : (op_r == OP_RANGE) ? S_IDLE
                      : (op_r == OP_FLUSH) ? S_FLUSH_SQ : S_CTX_WR;
          end else begin
            case (op_r)
              OP_APPEND: state_nxt = S_APP_LINK;
              OP_RANGE: begin
                state_nxt = (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid)
                          ? S_RNG_CURSOR : S_RNG_HAVE;
              end
              default: state_nxt = S_FREE_HEAD;
            endcase
          end
        end
      end
      S_APP_LINK: state_nxt = S_APP_WRITE;
      S_APP_WRITE: state_nxt = S_CTX_WR;
      S_FREE_HEAD: begin
        if (inf_r.head != inf_r.tail) begin
          state_nxt = S_FREE_NEXT;
        end else begin
          state_nxt = S_FREE_CMP;
        end
      end
      S_FREE_NEXT: state_nxt = S_FREE_CMP;
      S_FREE_CMP: state_nxt = S_FREE_POP;
      S_FREE_POP: state_nxt = S_CTX_WR;
      S_FLUSH_SQ: state_nxt = S_CTX_WR;
      S_CTX_WR: begin
        if (i_ctx_wr_ready) begin
          state_nxt = S_IDLE;
        end
      end
      S_RNG_CURSOR: begin
        state_nxt = psn_lt(psn_r, ram_psn) ? S_RNG_READ : S_RNG_HAVE;
      end
      S_RNG_READ: state_nxt = S_RNG_HAVE;
      S_RNG_HAVE: state_nxt = (walk_r != inf_r.tail) ? S_RNG_END : S_RNG_CMP;
      S_RNG_END: state_nxt = S_RNG_CMP;
      S_RNG_CMP: state_nxt = S_RNG_CAP;
      S_RNG_CAP: state_nxt = S_RNG_EMIT;
      S_RNG_EMIT: begin
        if (walk_yield) begin
          state_nxt = S_RNG_LOCK;
        end else if (emit_ok) begin
          state_nxt = capped_r ? S_RNG_CMP : walk_stop_r ? S_RNG_LOCK : S_RNG_READ;
        end
      end
      S_RNG_LOCK: begin
        if (i_ctx_req_ready) begin
          state_nxt = S_RNG_LOCK_RSP;
        end
      end
      S_RNG_LOCK_RSP: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = S_CTX_WR;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_SWEEP;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Context port
  // A flush waits for completion space before each further lock.
  assign o_ctx_req_valid = ((state_r == S_REQ) && (op_r != OP_FLUSH || cmpl_push_ready))
                        || (state_r == S_RNG_LOCK);
  assign o_ctx_req.qp = qp_r;
  assign o_ctx_req.lock = lock_r;

  assign o_ctx_wr_valid = (state_r == S_CTX_WR);
  always_comb begin
    o_ctx_wr.qp = qp_r;
    o_ctx_wr.mask = wr_mask_r;
    o_ctx_wr.data = '0;
    o_ctx_wr.data.inflight = inf_new_r;
  end

  // Re-queued frees, completions and pieces
  assign requeue_push = ctx_wr_fire && (op_r == OP_FREE) && pop_r && inf_new_r.nonempty
                     || ctx_wr_fire && (op_r == OP_FLUSH) && pop_r && flush_more_r
                     || (state_r == S_APP_WRITE) && psn_lt(psn_r, acked_r);
  assign requeue_push_data.qp = qp_r;
  assign requeue_push_data.flush = (op_r == OP_FLUSH);
  assign requeue_push_data.flush_first = flush_first_r;
  assign requeue_push_data.status = status_r;
  assign requeue_push_data.has_idx = has_idx_r;
  assign requeue_push_data.fail_idx = fail_idx_r;

  tsh_fifo #(
    .WIDTH($bits(requeue_t)),
    .DEPTH(OUT_DEPTH)
  ) u_requeue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(requeue_push),
    .o_push_ready(requeue_push_ready),
    .i_push_data(requeue_push_data),
    .o_pop_valid(requeue_valid),
    .i_pop_ready(requeue_pop),
    .o_pop_data(requeue_head),
    .o_count(requeue_count)
  );

  // The WQE of an unstarted WR was never read, so its immediate flag is unknown.
  // Its CQE says WRITE_SENT, and firmware tells the WR by the CQE's SQ index.
  assign cmpl_push = ((state_r == S_FREE_POP) && pop_r) || unstarted;
  assign cmpl_push_data.qp = qp_r;
  assign cmpl_push_data.sq_idx = inf_r.sq_done;
  assign cmpl_push_data.imm = unstarted ? 1'b0 : head_imm;
  // A flush completes a WR that acked_psn covers with success. It gives the
  // error status to the WR it names, or else to the first WR it completes
  // that acked_psn does not cover.
  always_comb begin
    cmpl_push_data.status = status_r;
    if (op_r == OP_FLUSH) begin
      if (covered_r && !unstarted) begin
        cmpl_push_data.status = ST_OK;
      end else if (has_idx_r ? (inf_r.sq_done != fail_idx_r) : !flush_first_r) begin
        cmpl_push_data.status = ST_FLUSHED;
      end
    end
  end

  tsh_fifo #(
    .WIDTH($bits(send_cmpl_t)),
    .DEPTH(OUT_DEPTH)
  ) u_cmpl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(cmpl_push),
    .o_push_ready(cmpl_push_ready),
    .i_push_data(cmpl_push_data),
    .o_pop_valid(o_send_cmpl_valid),
    .i_pop_ready(i_send_cmpl_ready),
    .o_pop_data(o_send_cmpl),
    .o_count(cmpl_count)
  );

  // Piece emit. An ordinary walk gives way to a waiting urgent range after its
  // current piece, or before it when the piece queue is full, and parks the
  // rest of its range; the cursor is written back as at the end of a walk.
  assign piece_room = urgent_r ? !urgent_piece_valid_r : piece_push_ready;
  assign emit_ok = walk_skip_r || !psn_lt(piece_start_r, piece_end_r) || piece_room;
  assign emit_more = capped_r || !walk_stop_r;
  assign walk_yield = (state_r == S_RNG_EMIT) && !urgent_r && urgent_waiting && (!emit_ok || emit_more);

  always_comb begin
    piece_push = 1'b0;
    urgent_push = 1'b0;
    piece_push_data = '0;
    if ((start_range || start_urgent) && range.probe) begin
      piece_push = !range.urgent;
      urgent_push = range.urgent;
      piece_push_data.qp = range.qp;
      piece_push_data.probe = 1'b1;
      piece_push_data.urgent = range.urgent;
      piece_push_data.path_idx = range.path_idx;
      piece_push_data.psn = range.psn_lo;
      piece_push_data.npkts = 16'd1;
    end else if (state_r == S_RNG_EMIT && !walk_skip_r && psn_lt(piece_start_r, piece_end_r)) begin
      piece_push = !urgent_r && piece_push_ready;
      urgent_push = urgent_r && !urgent_piece_valid_r;
      piece_push_data.qp = qp_r;
      piece_push_data.urgent = urgent_r;
      piece_push_data.path_idx = path_idx_r;
      piece_push_data.sq_idx = walk_idx_r;
      piece_push_data.wr_psn = walk_entry_r.psn;
      piece_push_data.psn = piece_start_r;
      piece_push_data.npkts = 16'(piece_end_r - piece_start_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_valid_r <= 1'b0;
    end else if (walk_yield) begin
      resume_valid_r <= 1'b1;
    end else if (start_resume) begin
      resume_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_yield) begin
      resume_qp_r <= qp_r;
      // A skipped WR ends below the walk's position, so its end is no place
      // to resume from.
      resume_psn_r <= walk_skip_r ? psn_r : emit_ok ? piece_end_r : piece_start_r;
      resume_hi_end_r <= psn_hi_end_r;
      resume_path_r <= path_idx_r;
    end
  end

  // Urgent pieces are offered ahead of the piece queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_piece_valid_r <= 1'b0;
    end else if (urgent_push) begin
      urgent_piece_valid_r <= 1'b1;
    end else if (i_piece_ready) begin
      urgent_piece_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (urgent_push) begin
      urgent_piece_r <= piece_push_data;
    end
  end

  assign o_piece_valid = urgent_piece_valid_r || piece_fifo_valid;
  assign o_piece = urgent_piece_valid_r ? urgent_piece_r : piece_fifo_data;
  assign piece_fifo_ready = i_piece_ready && !urgent_piece_valid_r;

  tsh_fifo #(
    .WIDTH($bits(retx_piece_t)),
    .DEPTH(OUT_DEPTH)
  ) u_piece (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(piece_push),
    .o_push_ready(piece_push_ready),
    .i_push_data(piece_push_data),
    .o_pop_valid(piece_fifo_valid),
    .i_pop_ready(piece_fifo_ready),
    .o_pop_data(piece_fifo_data),
    .o_count(piece_count)
  );

  assign o_cnt = '0;

  // Lock age
  logic [3:0] lock_age_r;
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_held_r <= 1'b0;
      lock_age_r <= '0;
    end else begin
      if (i_ctx_rsp_valid && lock_r) begin
        lock_held_r <= 1'b1;
        lock_age_r <= '0;
      end else if (ctx_wr_fire) begin
        lock_held_r <= 1'b0;
      end else if (lock_held_r) begin
        lock_age_r <= lock_age_r + 4'd1;
      end
    end
  end

  // Idle: no free or flush in hand or re-queued, every send completion
  // taken. Range walks only make resend pieces, so they do not count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !free_held_r && !flush_held_r && !requeue_valid && !o_send_cmpl_valid
                && ((state_r == S_IDLE) || (state_r == S_SWEEP) || (op_r == OP_RANGE));
    end
  end

  // The write-back is presented within LOCK_CYCLES of the response; the wait
  // for the cache to take it is the cache's own.
  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lock_held_r && !o_ctx_wr_valid) |-> (lock_age_r < 4'(LOCK_CYCLES)));

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_flush, start_urgent, start_requeue, start_append, start_free, start_resume, start_range}));

  a_piece_cut : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (piece_push || urgent_push) |-> (piece_push_data.npkts != '0) && (piece_push_data.npkts <= 16'(PIECE_PKTS)));

  a_urgent_one_source : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    urgent_push |-> !urgent_piece_valid_r && !piece_push);

  a_urgent_piece_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_piece_valid_r && !i_piece_ready) |=> (urgent_piece_valid_r && $stable(urgent_piece_r)));

  a_resume_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_yield |-> !resume_valid_r);

  a_urgent_offer_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    urgent_offered_r |-> (i_range_valid && i_range.urgent));

  a_range_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (range_in && !i_range.urgent) |-> !ordinary_held_r);

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_flush_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(flush_wait_r) <= APPEND_DEPTH + 1);

  a_queue_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(requeue_count) <= OUT_DEPTH) && (int'(cmpl_count) <= OUT_DEPTH)
    && (int'(piece_count) <= OUT_DEPTH));

endmodule
