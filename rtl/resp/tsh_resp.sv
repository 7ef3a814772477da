// Responder. One descriptor at a time: we lock the QP's context and read its
// memory region in parallel, then check state, PSN, region and receive slot
// in four short stages, write the context back and only then emit the
// placement items and the acknowledgment report from FIFOs reserved up
// front. Out-of-order packets of selective QPs set bits in a pooled bitmap
// (bit i = PSN ePSN+i); the in-order packet advances ePSN past every set bit.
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
  output cnt_vec_t                o_cnt
);

  localparam int ITEM_DEPTH = 16;
  localparam int ITEM_CNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int ITEMS_PER_PACKET = 3 + HELD;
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

  // Bitmap, tag and held-word stores
  logic                    my_rd;
  logic                    my_rd_due;
  logic                    my_rd_late_r;
  logic [BITMAP_IDX_W-1:0] my_rd_idx;
  logic                    bm_we;
  logic                    meta_we;
  logic                    held_we;
  logic [BITMAP_IDX_W-1:0] wr_idx_r;
  logic [BITMAP_W-1:0]     bm_wdata_r;
  held_meta_t              meta_wdata_r;
  held_row_t               held_wdata_r;
  logic                    wr_bm_r;
  logic                    wr_meta_r;
  logic                    wr_held_r;
  logic                    write_first_r;
  logic                    bm_rd_fire;
  logic                    bm_en;
  logic [BITMAP_IDX_W-1:0] bm_addr;
  logic [BITMAP_W-1:0]     bm_rdata;
  held_meta_t              meta_rdata;
  held_row_t               held_rdata;

  assign my_rd_due = rsp_fire && !job_flush_r;
  assign my_rd     = (my_rd_due && !bm_rd_fire) || my_rd_late_r;
  assign my_rd_idx = my_rd_late_r ? ctx_r.resp.bitmap_idx : i_ctx_rsp_data.resp.bitmap_idx;
  assign bm_we     = (state_r == ST_WRITE) && write_first_r && wr_bm_r;
  assign meta_we   = (state_r == ST_WRITE) && write_first_r && wr_meta_r;
  assign held_we   = (state_r == ST_WRITE) && write_first_r && wr_held_r;

  // The acknowledgment unit reads whenever we do not; data shows the next cycle.
  // Its ready comes from flops, so when its read meets the one of a context
  // response, our read moves a cycle later and the check stage waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      my_rd_late_r <= 1'b0;
    end else begin
      my_rd_late_r <= my_rd_due && bm_rd_fire;
    end
  end

  assign o_bm_rd_ready = ready_r && !my_rd_late_r && !bm_we;
  assign bm_rd_fire    = i_bm_rd_valid && o_bm_rd_ready;
  assign bm_en         = i_rst_n && (my_rd || bm_we || bm_rd_fire);
  assign bm_addr       = bm_we ? wr_idx_r : (my_rd ? my_rd_idx : i_bm_rd_idx);
  assign o_bm_rd_data  = bm_rdata;

  tsh_ram_sp #(
    .WIDTH(BITMAP_W),
    .DEPTH(NUM_BITMAPS)
  ) u_bitmaps (
    .i_clk  (i_clk),
    .i_en   (bm_en),
    .i_we   (bm_we),
    .i_addr (bm_addr),
    .i_wdata(bm_wdata_r),
    .o_rdata(bm_rdata)
  );

  tsh_ram_sp #(
    .WIDTH($bits(held_meta_t)),
    .DEPTH(NUM_BITMAPS)
  ) u_held_tags (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (my_rd || meta_we)),
    .i_we   (meta_we),
    .i_addr (meta_we ? wr_idx_r : my_rd_idx),
    .i_wdata(meta_wdata_r),
    .o_rdata(meta_rdata)
  );

  tsh_ram_sp #(
    .WIDTH($bits(held_row_t)),
    .DEPTH(NUM_BITMAPS)
  ) u_held_words (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (my_rd || held_we)),
    .i_we   (held_we),
    .i_addr (held_we ? wr_idx_r : my_rd_idx),
    .i_wdata(held_wdata_r),
    .o_rdata(held_rdata)
  );

  // Decision pipeline
  logic                       mr_done_r;
  held_row_t                  s1_held_r;
  logic [HELD-1:0][7:0]       s1_off_r;
  logic                       s1_imm_last_r;
  action_e                    s2_act_r;
  logic [HELD-1:0]            s2_release_r;
  ctx_resp_t                  new_resp_r;
  logic                       wr_mask_r;
  logic                       emit_drop_r;
  logic                       emit_report_r;
  logic                       emit_err_r;
  report_kind_e               report_kind_r;
  logic [HELD-1:0][PSN_W-1:0] release_psn_r;
  logic                       free_after_r;
  logic                       alloc_after_r;
  cnt_vec_t                   cnt_r;

  tsh_resp_decide u_decide (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mr_rd      (mr_rd_r),
    .i_desc       (desc_r),
    .i_mr_rd_data (i_mr_rd_data),
    .i_ctx        (ctx_r),
    .i_bm_rdata   (bm_rdata),
    .i_meta_rdata (meta_rdata),
    .i_held_rdata (held_rdata),
    .i_pick_valid (pick_valid_r),
    .i_pick_idx   (pick_idx_r),
    .i_check      ((state_r == ST_CHECK) && !my_rd_late_r),
    .i_decide     (state_r == ST_DECIDE),
    .i_update     (state_r == ST_UPDATE),
    .o_mr_done    (mr_done_r),
    .o_held       (s1_held_r),
    .o_off        (s1_off_r),
    .o_imm_last   (s1_imm_last_r),
    .o_act        (s2_act_r),
    .o_release    (s2_release_r),
    .o_new_resp   (new_resp_r),
    .o_wr_mask    (wr_mask_r),
    .o_drop       (emit_drop_r),
    .o_report     (emit_report_r),
    .o_report_kind(report_kind_r),
    .o_err        (emit_err_r),
    .o_release_psn(release_psn_r),
    .o_free_after (free_after_r),
    .o_alloc_after(alloc_after_r),
    .o_cnt        (cnt_r),
    .o_wr_bm      (wr_bm_r),
    .o_wr_meta    (wr_meta_r),
    .o_wr_held    (wr_held_r),
    .o_wr_idx     (wr_idx_r),
    .o_bm_wdata   (bm_wdata_r),
    .o_meta_wdata (meta_wdata_r),
    .o_held_wdata (held_wdata_r)
  );

  // Emission flags
  logic                       emit_main_r;
  logic                       emit_own_r;
  logic [HELD-1:0]            emit_release_r;
  logic                       emit_progress_r;
  logic                       emit_placed_r;

  // Stage 4: write back, then emit
  logic ctx_wr_fire;
  logic flush_free;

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
  logic                  emit_first_r;
  logic [HELD-1:0]       release_pick;
  logic                  any_release;
  resp_event_t           event_data;
  logic [HELD_IDX_W-1:0] release_idx;

  always_comb begin
    release_pick = '0;
    for (int e = 0; e < HELD; e++) begin
      logic lowest;
      lowest = emit_release_r[e];
      for (int o = 0; o < HELD; o++) begin
        if ((o != e) && emit_release_r[o] && (s1_off_r[o] < s1_off_r[e])) begin
          lowest = 1'b0;
        end
      end
      release_pick[e] = lowest;
    end
    any_release = |emit_release_r;
    release_idx = '0;
    for (int e = HELD - 1; e >= 0; e--) begin
      if (release_pick[e]) begin
        release_idx = HELD_IDX_W'(e);
      end
    end
  end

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
      end else if (any_release) begin
        event_data.kind       = EV_RECV_CQE;
        event_data.psn        = release_psn_r[release_idx];
        event_data.imm        = s1_held_r[release_idx].imm;
        event_data.msg_length = s1_held_r[release_idx].msg_length;
        item_push_valid       = 1'b1;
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
  logic            main_left;
  logic            own_left;
  logic [HELD-1:0] release_left;
  logic            progress_left;
  logic            placed_left;
  logic            push_fire;

  assign push_fire = (state_r == ST_EMIT) && item_push_valid && item_push_ready;

  always_comb begin
    main_left     = emit_main_r;
    own_left      = emit_own_r;
    release_left  = emit_release_r;
    progress_left = emit_progress_r;
    placed_left   = emit_placed_r;
    if (push_fire) begin
      if (emit_main_r) begin
        main_left = 1'b0;
      end else if (emit_own_r) begin
        own_left = 1'b0;
      end else if (any_release) begin
        release_left = emit_release_r & ~release_pick;
      end else if (emit_progress_r) begin
        progress_left = 1'b0;
      end else begin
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
      emit_release_r  <= (s2_act_r == ACT_IN_ORDER) ? s2_release_r : '0;
      emit_progress_r <= (s2_act_r == ACT_IN_ORDER);
      emit_placed_r   <= (s2_act_r == ACT_OUT_OF_ORDER);
    end else if (state_r == ST_EMIT) begin
      emit_main_r     <= main_left;
      emit_own_r      <= own_left;
      emit_release_r  <= release_left;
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
        if (!main_left && !own_left && (release_left == '0) && !progress_left && !placed_left) begin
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
    item_push_valid |-> item_push_ready);

  a_report_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_push_valid |-> report_push_ready);

  a_err_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_push_valid |-> err_push_ready);

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_bitmap_port_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({my_rd, bm_we, bm_rd_fire}));

  a_flush_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_offered_r |-> i_flush_valid);

  a_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> (!o_desc_ready && !o_bm_rd_ready && !o_flush_ready));

endmodule
