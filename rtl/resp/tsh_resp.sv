// Responder. One descriptor at a time: we lock the QP's context and read its
// memory region in parallel, then check state, PSN, region and receive slot
// in four short stages, write the context back and only then emit the
// placement items and the acknowledgment report. Out-of-order packets of
// selective QPs set bits in a pooled bitmap (bit i = PSN ePSN+i) and park
// their immediates in the held pool; the in-order packet advances ePSN past
// every set bit and streams the held completions it passes.
module tsh_resp
  import tsh_pkg::*;
  import tsh_resp_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  port_cfg_t               i_cfg,
  input  logic                    i_desc_valid,
  output logic                    o_desc_ready,
  input  rx_desc_t                i_desc,
  output logic                    o_ctx_req_valid,
  input  logic                    i_ctx_req_ready,
  output ctx_req_t                o_ctx_req,
  input  logic                    i_ctx_rsp_valid,
  input  ctx_t                    i_ctx_rsp_data,
  output logic                    o_ctx_wr_valid,
  input  logic                    i_ctx_wr_ready,
  output ctx_wr_t                 o_ctx_wr,
  output logic                    o_mr_rd_valid,
  output logic [MR_W-1:0]         o_mr_rd_idx,
  input  mr_t                     i_mr_rd_data,
  output logic                    o_item_valid,
  input  logic                    i_item_ready,
  output place_item_t             o_item,
  output logic                    o_report_valid,
  input  logic                    i_report_ready,
  output ack_report_t             o_report,
  input  logic                    i_bm_rd_valid,
  output logic                    o_bm_rd_ready,
  input  logic [BITMAP_IDX_W-1:0] i_bm_rd_idx,
  output logic [BITMAP_W-1:0]     o_bm_rd_data,
  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_req_t                o_err,
  input  logic                    i_flush_valid,
  output logic                    o_flush_ready,
  input  err_req_t                i_flush,
  output cnt_vec_t                o_cnt,
  output logic                    o_idle
);

  localparam int ITEM_DEPTH = 16;
  localparam int ITEM_CNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int ITEMS_PER_PACKET = 3;
  localparam int REPORT_DEPTH = 4;
  localparam int REPORT_CNT_W = $clog2(REPORT_DEPTH + 1);
  localparam int ERR_DEPTH = 2;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int LOCK_LIMIT = 8;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_REQ,
    ST_WAIT,
    ST_CHECK,
    ST_DECIDE,
    ST_UPDATE,
    ST_WRITE,
    ST_EMIT,
    ST_FLUSH_WRITE,
    ST_FLUSH_EMIT
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic   ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Output queues
  place_item_t             item_push;
  logic                    item_push_valid;
  logic                    item_push_ready;
  logic [ITEM_CNT_W-1:0]   item_count;
  ack_report_t             report_push;
  logic                    report_push_valid;
  logic                    report_push_ready;
  logic [REPORT_CNT_W-1:0] report_count;
  err_req_t                err_push;
  logic                    err_push_valid;
  logic                    err_push_ready;
  logic [ERR_CNT_W-1:0]    err_count;
  logic                    room;

  assign room = (item_count <= ITEM_CNT_W'(ITEM_DEPTH - ITEMS_PER_PACKET))
             && (report_count < REPORT_CNT_W'(REPORT_DEPTH))
             && (err_count < ERR_CNT_W'(ERR_DEPTH));

  // Job intake: a flush goes ahead of descriptors. A flush is held at the port
  // until it is done, so we look at the offer of the cycle before, which keeps
  // the descriptor ready off i_flush_valid.
  logic     start_flush;
  logic     start_desc;
  logic     job_flush_r;
  logic     flush_offered_r;
  rx_desc_t desc_r;
  err_req_t flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_offered_r <= 1'b0;
    end else begin
      flush_offered_r <= i_flush_valid && !o_flush_ready;
    end
  end

  assign start_flush  = ready_r && (state_r == ST_IDLE) && room && flush_offered_r;
  assign start_desc   = ready_r && (state_r == ST_IDLE) && room && !flush_offered_r && i_desc_valid;
  assign o_desc_ready = ready_r && (state_r == ST_IDLE) && room && !flush_offered_r;

  always_ff @(posedge i_clk) begin
    if (start_desc) begin
      desc_r <= i_desc;
    end
    if (start_flush) begin
      flush_r <= i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_flush_r <= 1'b0;
    end else if (start_flush || start_desc) begin
      job_flush_r <= start_flush;
    end
  end

  // Context request and response
  ctx_t ctx_r;
  logic rsp_fire;

  assign o_ctx_req_valid = (state_r == ST_REQ);
  assign o_ctx_req.qp    = job_flush_r ? flush_r.qp : desc_r.qp;
  assign o_ctx_req.lock  = 1'b1;
  assign rsp_fire        = (state_r == ST_WAIT) && i_ctx_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (rsp_fire) begin
      ctx_r <= i_ctx_rsp_data;
    end
  end

  // Region read, a cycle after the take so that it leaves from registers
  logic mr_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mr_rd_r <= 1'b0;
    end else begin
      mr_rd_r <= start_desc;
    end
  end

  assign o_mr_rd_valid = mr_rd_r;
  assign o_mr_rd_idx   = desc_r.rkey[MR_W-1:0];

  // Bitmap pool free list
  logic [NUM_BITMAPS-1:0]  free_mask_r;
  logic [BITMAP_IDX_W-1:0] pick_idx_r;
  logic                    pick_valid_r;
  logic [BITMAP_IDX_W:0]   in_use_r;
  logic                    pool_alloc;
  logic                    pool_free;
  logic [BITMAP_IDX_W-1:0] pool_free_idx;
  logic [BITMAP_IDX_W-1:0] pool_alloc_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_idx_r   <= '0;
    end else begin
      pick_valid_r <= 1'b0;
      pick_idx_r   <= '0;
      for (int i = NUM_BITMAPS - 1; i >= 0; i--) begin
        if (free_mask_r[i]) begin
          pick_valid_r <= 1'b1;
          pick_idx_r   <= BITMAP_IDX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_mask_r <= '1;
      in_use_r    <= '0;
    end else begin
      if (pool_alloc) begin
        free_mask_r[pool_alloc_idx] <= 1'b0;
      end
      if (pool_free) begin
        free_mask_r[pool_free_idx] <= 1'b1;
      end
      in_use_r <= in_use_r + (BITMAP_IDX_W + 1)'(pool_alloc) - (BITMAP_IDX_W + 1)'(pool_free);
    end
  end

  // Bitmap store
  logic                    my_rd_late_r;
  logic                    bm_we;
  logic [BITMAP_IDX_W-1:0] wr_idx_r;
  logic [BITMAP_W-1:0]     bm_wdata_r;
  logic                    wr_bm_r;
  logic                    write_first_r;
  logic [BITMAP_W-1:0]     bm_rdata;

  assign bm_we        = (state_r == ST_WRITE) && write_first_r && wr_bm_r;
  assign o_bm_rd_data = bm_rdata;

  tsh_resp_bitmaps u_bitmaps (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_open       (ready_r),
    .i_rd_due     (rsp_fire && !job_flush_r),
    .i_rd_idx_now (i_ctx_rsp_data.resp.bitmap_idx),
    .i_rd_idx_late(ctx_r.resp.bitmap_idx),
    .o_rd_late    (my_rd_late_r),
    .i_we         (bm_we),
    .i_wr_idx     (wr_idx_r),
    .i_wdata      (bm_wdata_r),
    .o_rdata      (bm_rdata),
    .i_bm_rd_valid(i_bm_rd_valid),
    .o_bm_rd_ready(o_bm_rd_ready),
    .i_bm_rd_idx  (i_bm_rd_idx)
  );

  // Decision pipeline
  logic         mr_done_r;
  logic         s1_imm_last_r;
  action_e      s2_act_r;
  advance_t     s2_advance_r;
  ctx_resp_t    new_resp_r;
  logic         wr_mask_r;
  logic         emit_drop_r;
  logic         emit_report_r;
  logic         emit_err_r;
  report_kind_e report_kind_r;
  logic         free_after_r;
  logic         alloc_after_r;
  logic         hold_imm_r;
  cnt_vec_t     cnt_r;
  logic         held_pick_valid;
  entry_t       held_pick_idx;

  tsh_resp_decide u_decide (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mr_rd      (mr_rd_r),
    .i_desc       (desc_r),
    .i_mr_rd_data (i_mr_rd_data),
    .i_ctx        (ctx_r),
    .i_bm_rdata       (bm_rdata),
    .i_pick_valid     (pick_valid_r),
    .i_pick_idx       (pick_idx_r),
    .i_held_pick_valid(held_pick_valid),
    .i_check          ((state_r == ST_CHECK) && !my_rd_late_r),
    .i_decide         (state_r == ST_DECIDE),
    .i_update         (state_r == ST_UPDATE),
    .o_mr_done        (mr_done_r),
    .o_imm_last       (s1_imm_last_r),
    .o_act            (s2_act_r),
    .o_advance        (s2_advance_r),
    .o_new_resp       (new_resp_r),
    .o_wr_mask    (wr_mask_r),
    .o_drop       (emit_drop_r),
    .o_report     (emit_report_r),
    .o_report_kind(report_kind_r),
    .o_err        (emit_err_r),
    .o_free_after (free_after_r),
    .o_alloc_after(alloc_after_r),
    .o_hold_imm   (hold_imm_r),
    .o_cnt        (cnt_r),
    .o_wr_bm      (wr_bm_r),
    .o_wr_idx     (wr_idx_r),
    .o_bm_wdata   (bm_wdata_r)
  );

  // Held-immediate pool. A release is loaded as the decision ends and walks
  // only in the emit state, behind the packet's own items.
  logic       held_valid;
  logic       held_ready;
  psn_t       held_psn;
  held_word_t held_word;
  logic       held_busy;
  held_word_t hold_word;
  logic       flush_free;
  logic       release_load;

  assign release_load = (state_r == ST_UPDATE) && (s2_act_r == ACT_IN_ORDER) && ctx_r.resp.bitmap_valid;

  assign hold_word.imm        = desc_r.imm;
  assign hold_word.msg_length = desc_r.msg_length;

  tsh_resp_held u_held (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .o_pick_valid     (held_pick_valid),
    .o_pick_idx       (held_pick_idx),
    .i_alloc          ((state_r == ST_WRITE) && write_first_r && hold_imm_r),
    .i_alloc_idx      (held_pick_idx),
    .i_alloc_bitmap   (wr_idx_r),
    .i_alloc_psn      (desc_r.psn[7:0]),
    .i_alloc_word     (hold_word),
    .i_release_load   (release_load),
    .i_release_bitmap (ctx_r.resp.bitmap_idx),
    .i_release_epsn   (ctx_r.resp.epsn),
    .i_release_advance(s2_advance_r),
    .i_release_run    (state_r == ST_EMIT),
    .o_release_valid  (held_valid),
    .i_release_ready  (held_ready),
    .o_release_psn    (held_psn),
    .o_release_word   (held_word),
    .o_release_busy   (held_busy),
    .i_flush          (flush_free),
    .i_flush_bitmap   (ctx_r.resp.bitmap_idx),
    .o_used           ()
  );

  // Emission flags
  logic emit_main_r;
  logic emit_own_r;
  logic emit_progress_r;
  logic emit_placed_r;

  // Stage 4: write back, then emit
  logic ctx_wr_fire;

  assign ctx_wr_fire = o_ctx_wr_valid && i_ctx_wr_ready;

  always_comb begin
    o_ctx_wr_valid = (state_r == ST_WRITE) || (state_r == ST_FLUSH_WRITE);
    o_ctx_wr.qp    = job_flush_r ? flush_r.qp : desc_r.qp;
    o_ctx_wr.data  = ctx_r;
    o_ctx_wr.mask  = '0;
    if (state_r == ST_FLUSH_WRITE) begin
      o_ctx_wr.data.resp.bitmap_valid = 1'b0;
      o_ctx_wr.mask                   = CTX_MASK_RESP;
    end else begin
      o_ctx_wr.data.resp = new_resp_r;
      o_ctx_wr.mask      = wr_mask_r ? CTX_MASK_RESP : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_first_r <= 1'b0;
    end else begin
      write_first_r <= ((state_nxt == ST_WRITE) && (state_r != ST_WRITE))
                       || ((state_nxt == ST_FLUSH_WRITE) && (state_r != ST_FLUSH_WRITE));
    end
  end

  assign flush_free     = (state_r == ST_FLUSH_WRITE) && write_first_r && ctx_r.resp.bitmap_valid;
  assign pool_alloc     = (state_r == ST_WRITE) && write_first_r && alloc_after_r;
  assign pool_alloc_idx = wr_idx_r;
  assign pool_free      = ((state_r == ST_WRITE) && write_first_r && free_after_r) || flush_free;
  assign pool_free_idx  = ctx_r.resp.bitmap_idx;

  // Emission order: packet item, own completion, held completions by PSN, progress
  logic        emit_first_r;
  logic        releasing;
  resp_event_t event_data;

  assign releasing  = !emit_main_r && !emit_own_r && held_busy;
  assign held_ready = (state_r == ST_EMIT) && releasing && item_push_ready;

  always_comb begin
    event_data            = '0;
    event_data.qp         = job_flush_r ? flush_r.qp : desc_r.qp;
    event_data.status     = ST_OK;
    item_push             = '0;
    item_push_valid       = 1'b0;
    if (state_r == ST_FLUSH_EMIT) begin
      event_data.kind   = EV_QP_ERROR;
      event_data.psn    = ctx_r.resp.epsn;
      event_data.status = flush_r.status;
      item_push_valid   = 1'b1;
    end else if (state_r == ST_EMIT) begin
      if (emit_main_r) begin
        item_push_valid = 1'b1;
      end else if (emit_own_r) begin
        event_data.kind       = EV_RECV_CQE;
        event_data.psn        = desc_r.psn;
        event_data.imm        = desc_r.imm;
        event_data.msg_length = desc_r.msg_length;
        item_push_valid       = 1'b1;
      end else if (releasing) begin
        event_data.kind       = EV_RECV_CQE;
        event_data.psn        = held_psn;
        event_data.imm        = held_word.imm;
        event_data.msg_length = held_word.msg_length;
        item_push_valid       = held_valid;
      end else if (emit_progress_r) begin
        event_data.kind = EV_PROGRESS;
        event_data.psn  = new_resp_r.epsn;
        item_push_valid = 1'b1;
      end else if (emit_placed_r) begin
        // Only lets the completion unit charge an SLVERR on this write to its QP
        event_data.kind = EV_PLACED;
        event_data.psn  = desc_r.psn;
        item_push_valid = 1'b1;
      end
    end
    if ((state_r == ST_EMIT) && emit_main_r) begin
      item_push.is_event = 1'b0;
      item_push.drop     = emit_drop_r;
      item_push.addr     = emit_drop_r ? '0 : desc_r.remote_addr[ADDR_W-1:0];
      item_push.length   = desc_r.length;
      item_push.buf_beat = desc_r.buf_beat;
    end else begin
      item_push.is_event   = 1'b1;
      item_push.event_data = event_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_first_r <= 1'b0;
    end else begin
      emit_first_r <= (state_nxt == ST_EMIT) && (state_r != ST_EMIT);
    end
  end

  // Pending emissions after this cycle's push
  logic main_left;
  logic own_left;
  logic progress_left;
  logic placed_left;
  logic push_fire;

  assign push_fire = (state_r == ST_EMIT) && item_push_valid && item_push_ready;

  always_comb begin
    main_left     = emit_main_r;
    own_left      = emit_own_r;
    progress_left = emit_progress_r;
    placed_left   = emit_placed_r;
    if (push_fire) begin
      if (emit_main_r) begin
        main_left = 1'b0;
      end else if (emit_own_r) begin
        own_left = 1'b0;
      end else if (emit_progress_r && !releasing) begin
        progress_left = 1'b0;
      end else if (!releasing) begin
        placed_left = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_UPDATE) begin
      emit_main_r     <= (s2_act_r != ACT_PROBE)
                         && ((s2_act_r == ACT_IN_ORDER) || (s2_act_r == ACT_OUT_OF_ORDER)
                             || (desc_r.length != '0));
      emit_own_r      <= (s2_act_r == ACT_IN_ORDER) && s1_imm_last_r;
      emit_progress_r <= (s2_act_r == ACT_IN_ORDER);
      emit_placed_r   <= (s2_act_r == ACT_OUT_OF_ORDER);
    end else if (state_r == ST_EMIT) begin
      emit_main_r     <= main_left;
      emit_own_r      <= own_left;
      emit_progress_r <= progress_left;
      emit_placed_r   <= placed_left;
    end
  end

  // Report and error leave with the first emission cycle
  assign report_push_valid    = (state_r == ST_EMIT) && emit_first_r && emit_report_r;
  assign report_push.qp       = desc_r.qp;
  assign report_push.kind     = report_kind_r;
  assign report_push.psn      = desc_r.psn;
  assign report_push.epsn     = new_resp_r.epsn;
  assign report_push.path_idx = desc_r.path_idx;
  assign report_push.ecn      = desc_r.ecn;
  assign err_push_valid       = (state_r == ST_EMIT) && emit_first_r && emit_err_r;
  assign err_push.qp          = desc_r.qp;
  assign err_push.status      = ST_REMOTE_ACCESS_ERR;
  assign err_push.has_idx     = 1'b0;
  assign err_push.sq_idx      = '0;
  assign err_push.resend      = 1'b0;
  assign err_push.psn         = '0;

  // Control
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (start_flush || start_desc) begin
          state_nxt = ST_REQ;
        end
      end
      ST_REQ: begin
        if (i_ctx_req_ready) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = job_flush_r ? ST_FLUSH_WRITE : ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (!my_rd_late_r) begin
          state_nxt = ST_DECIDE;
        end
      end
      ST_DECIDE: begin
        if (mr_done_r) begin
          state_nxt = ST_UPDATE;
        end
      end
      ST_UPDATE: begin
        state_nxt = ST_WRITE;
      end
      ST_WRITE: begin
        if (i_ctx_wr_ready) begin
          state_nxt = ST_EMIT;
        end
      end
      ST_EMIT: begin
        if (!main_left && !own_left && !held_busy && !progress_left && !placed_left) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_FLUSH_WRITE: begin
        if (i_ctx_wr_ready) begin
          state_nxt = ST_FLUSH_EMIT;
        end
      end
      ST_FLUSH_EMIT: begin
        if (item_push_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_flush_ready = (state_r == ST_FLUSH_EMIT) && item_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt <= '0;
    end else begin
      o_cnt <= ((state_r == ST_WRITE) && write_first_r) ? cnt_r : '0;
    end
  end

  // Output FIFOs
  tsh_fifo #(
    .WIDTH($bits(place_item_t)),
    .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(item_push_valid),
    .o_push_ready(item_push_ready),
    .i_push_data (item_push),
    .o_pop_valid (o_item_valid),
    .i_pop_ready (i_item_ready),
    .o_pop_data  (o_item),
    .o_count     (item_count)
  );

  tsh_fifo #(
    .WIDTH($bits(ack_report_t)),
    .DEPTH(REPORT_DEPTH)
  ) u_report_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(report_push_valid),
    .o_push_ready(report_push_ready),
    .i_push_data (report_push),
    .o_pop_valid (o_report_valid),
    .i_pop_ready (i_report_ready),
    .o_pop_data  (o_report),
    .o_count     (report_count)
  );

  tsh_fifo #(
    .WIDTH($bits(err_req_t)),
    .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(err_push_valid),
    .o_push_ready(err_push_ready),
    .i_push_data (err_push),
    .o_pop_valid (o_err_valid),
    .i_pop_ready (i_err_ready),
    .o_pop_data  (o_err),
    .o_count     (err_count)
  );

  // Lock age: from the response until the write-back is presented, the rule the
  // context store checks. The wait for the store's grant is not counted,
  // because up to seven other write-backs can be ahead of ours.
  logic [3:0] lock_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_age_r <= '0;
    end else if (rsp_fire) begin
      lock_age_r <= 4'd1;
    end else if (o_ctx_wr_valid) begin
      lock_age_r <= '0;
    end else if (lock_age_r != '0) begin
      lock_age_r <= lock_age_r + 4'd1;
    end
  end

  // Idle: no descriptor or flush in hand, no release walk, every item and
  // error request taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= (state_r == ST_IDLE) && !held_busy && !o_item_valid && !o_err_valid;
    end
  end

  // Assertions
  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_age_r <= 4'(LOCK_LIMIT));

  a_write_back_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !ctx_wr_fire) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_pool_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ($countones(free_mask_r) + 32'(in_use_r)) == NUM_BITMAPS);

  a_alloc_from_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pool_alloc |-> free_mask_r[pool_alloc_idx]);

  a_free_of_used : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pool_free |-> !free_mask_r[pool_free_idx]);

  a_item_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (item_push_valid && (emit_main_r || emit_own_r || (state_r == ST_FLUSH_EMIT)))
      |-> item_push_ready);

  a_report_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_push_valid |-> report_push_ready);

  a_err_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_push_valid |-> err_push_ready);

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_flush_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_offered_r |-> i_flush_valid);

  a_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> (!o_desc_ready && !o_bm_rd_ready && !o_flush_ready));

endmodule
