// Formal harness of the responder bitmap: two QPs, PSNs around ePSN and the window edge
module fv_resp
  import tsh_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_offer_desc,
  input logic                 i_desc_qp,
  input opcode_e              i_desc_opcode,
  input logic [9:0]           i_desc_delta,
  input logic [12:0]          i_desc_length,
  input logic                 i_offer_flush,
  input logic                 i_flush_qp,
  input logic                 i_ctx_req_ready,
  input logic                 i_ctx_rsp_now,
  input logic                 i_ctx_wr_ready,
  input logic                 i_item_ready,
  input logic                 i_report_ready,
  input logic                 i_err_ready,
  input logic                 i_bm_rd_valid,
  input logic [BITMAP_IDX_W-1:0] i_bm_rd_idx
);

  localparam int SPAN_W = 9;
  localparam int EDGE = BITMAP_W - 8;

  typedef logic [SPAN_W-1:0] offset_t;

  // Reset for one cycle, then free running
  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n      <= 1'b1;
    past_valid <= 1'b1;
  end

  // Free constants
  qp_state_e [1:0]  start_state;
  logic [1:0]       start_gbn;
  logic [PSN_W-1:0] start_epsn [2];

  always_ff @(posedge i_clk) begin
    start_state <= start_state;
    start_gbn   <= start_gbn;
    start_epsn  <= start_epsn;
  end

  // Fields the unit does not look at are held at zero
  port_cfg_t  cfg;
  ctx_t [1:0] ctx_start;

  always_comb begin
    cfg = '0;
    for (int q = 0; q < 2; q++) begin
      ctx_start[q]              = '0;
      ctx_start[q].cfg.gbn      = start_gbn[q];
      ctx_start[q].db.state     = start_state[q];
      ctx_start[q].db.rq_posted = RQ_CNT_W'(64);
      ctx_start[q].resp.epsn    = start_epsn[q];
    end
  end

  // Design under test
  logic        desc_valid;
  logic        desc_ready;
  rx_desc_t    desc;
  logic        ctx_req_valid;
  ctx_req_t    ctx_req;
  logic        ctx_rsp_valid;
  ctx_t        ctx_rsp_data;
  logic        ctx_wr_valid;
  ctx_wr_t     ctx_wr;
  mr_t         mr;
  logic        item_valid;
  place_item_t item;
  logic        report_valid;
  logic        err_valid;
  logic        flush_valid;
  logic        flush_ready;
  err_req_t    flush;

  tsh_resp u_dut (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_desc_valid(desc_valid),
    .o_desc_ready(desc_ready),
    .i_desc(desc),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(i_ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_mr_rd_valid(),
    .o_mr_rd_idx(),
    .i_mr_rd_data(mr),
    .o_item_valid(item_valid),
    .i_item_ready(i_item_ready),
    .o_item(item),
    .o_report_valid(report_valid),
    .i_report_ready(i_report_ready),
    .o_report(),
    .i_bm_rd_valid(i_bm_rd_valid),
    .o_bm_rd_ready(),
    .i_bm_rd_idx(i_bm_rd_idx),
    .o_bm_rd_data(),
    .o_err_valid(err_valid),
    .i_err_ready(i_err_ready),
    .o_err(),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush(flush),
    .o_cnt()
  );

  // Every region check passes, so placement depends on PSN alone
  always_comb begin
    mr              = '0;
    mr.valid        = 1'b1;
    mr.write_enable = 1'b1;
    mr.length       = '1;
  end

  // Descriptors, held until taken. The remote address carries QP and PSN offset.
  logic       desc_r;
  logic [1:0] flushed;
  logic       locked;

  assign desc_valid = desc_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      desc_r <= 1'b0;
    end else if (desc_r && desc_ready) begin
      desc_r <= 1'b0;
    end else if (!desc_r && i_offer_desc) begin
      desc_r           <= 1'b1;
      desc             <= '0;
      desc.qp          <= QP_W'(i_desc_qp);
      desc.opcode      <= i_desc_opcode;
      desc.psn         <= ctx_start[i_desc_qp].resp.epsn + PSN_W'(signed'(i_desc_delta));
      desc.remote_addr <= 64'({i_desc_qp, i_desc_delta[SPAN_W-1:0]});
      desc.length      <= i_desc_length;
      desc.imm         <= 32'(i_desc_delta);
    end
  end

  // Flushes, after the path manager has put the QP in error
  logic flush_r;

  assign flush_valid = flush_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      flush_r <= 1'b0;
    end else if (flush_r && flush_ready) begin
      flush_r <= 1'b0;
    end else if (!flush_r && i_offer_flush && !locked) begin
      flush_r      <= 1'b1;
      flush        <= '0;
      flush.qp     <= QP_W'(i_flush_qp);
      flush.status <= ST_FLUSHED;
    end
  end

  // Context store of two QPs. Only the responder's own group and the QP state
  // are kept, the rest of each context stays at its start value.
  ctx_resp_t [1:0] resp_of;
  qp_state_e [1:0] state_of;
  logic            rsp_due;
  logic            rsp_qp;

  assign ctx_rsp_valid = rsp_due && i_ctx_rsp_now;

  always_comb begin
    ctx_rsp_data          = ctx_start[rsp_qp];
    ctx_rsp_data.resp     = resp_of[rsp_qp];
    ctx_rsp_data.db.state = state_of[rsp_qp];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      resp_of[0]  <= ctx_start[0].resp;
      resp_of[1]  <= ctx_start[1].resp;
      state_of[0] <= start_state[0];
      state_of[1] <= start_state[1];
      rsp_due     <= 1'b0;
      locked      <= 1'b0;
      flushed     <= '0;
    end else begin
      if (ctx_req_valid && i_ctx_req_ready) begin
        rsp_due <= 1'b1;
        locked  <= 1'b1;
        rsp_qp  <= ctx_req.qp[0];
      end else if (ctx_rsp_valid) begin
        rsp_due <= 1'b0;
      end
      if (ctx_wr_valid && i_ctx_wr_ready) begin
        locked <= 1'b0;
        if (ctx_wr.mask[CTX_RESP_LO]) begin
          resp_of[ctx_wr.qp[0]] <= ctx_wr.data.resp;
        end
      end
      if (!flush_r && i_offer_flush && !locked) begin
        state_of[i_flush_qp] <= QPS_ERROR;
        flushed[i_flush_qp]  <= 1'b1;
      end
    end
  end

  // Environment
  logic ctx_req_stall_r;
  logic ctx_rsp_stall_r;
  logic ctx_wr_stall_r;
  logic item_stall_r;
  logic report_stall_r;
  logic err_stall_r;

  always_ff @(posedge i_clk) begin
    ctx_req_stall_r <= ctx_req_valid && !i_ctx_req_ready;
    ctx_rsp_stall_r <= rsp_due && !i_ctx_rsp_now;
    ctx_wr_stall_r  <= ctx_wr_valid && !i_ctx_wr_ready;
    item_stall_r    <= item_valid && !i_item_ready;
    report_stall_r  <= report_valid && !i_report_ready;
    err_stall_r     <= err_valid && !i_err_ready;
  end

  always_comb begin
    // ePSN starts in the last 256 PSNs before the wrap
    for (int q = 0; q < 2; q++) begin
      assume (start_state[q] inside {QPS_RTR, QPS_RTS});
      assume (start_epsn[q][PSN_W-1:8] == '1);
    end
    assume (signed'(i_desc_delta) >= -10'sd4);
    assume ((signed'(i_desc_delta) <= 10'sd8)
            || ((i_desc_delta >= 10'(EDGE)) && (i_desc_delta <= 10'(EDGE + 12))));
    assume (i_desc_opcode inside {OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_ONLY,
                                  OP_WRITE_LAST_IMM, OP_WRITE_ONLY_IMM, OP_PROBE});
    assume (i_desc_length <= 13'd4096);
`ifdef COVER_READY
    assume (i_ctx_req_ready && i_ctx_wr_ready && i_item_ready && i_report_ready && i_err_ready);
    assume (i_ctx_rsp_now == rsp_due);
    assume (!i_offer_flush && !i_bm_rd_valid && (i_desc_opcode inside {OP_WRITE_ONLY, OP_WRITE_ONLY_IMM})
            && (i_desc_length == 13'd64));
`endif
    if (!rsp_due) begin
      assume (!i_ctx_rsp_now);
    end
    if (past_valid && rst_n) begin
      if (ctx_req_stall_r) assume (i_ctx_req_ready);
      if (ctx_rsp_stall_r) assume (i_ctx_rsp_now || !rsp_due);
      if (ctx_wr_stall_r) assume (i_ctx_wr_ready);
      if (item_stall_r) assume (i_item_ready);
      if (report_stall_r) assume (i_report_ready);
      if (err_stall_r) assume (i_err_ready);
    end
  end

  // Reference: received PSNs per QP, by offset from the starting ePSN. Only the
  // offsets that the harness sends get a slot: -4 to -1 (slots 0 to 3, counted
  // as received long ago), 0 to 8 (slots 4 to 12) and the 13 offsets from 8
  // below the window edge (slots 13 to 25). Offset 9 is never sent, so ePSN
  // stays within offsets 0 to 9.
  localparam int SLOTS = 26;

  typedef logic [SLOTS-1:0] slots_t;

  function automatic logic [4:0] slot_of(input offset_t offset);
    if (offset >= 9'd508) begin
      return 5'(offset - 9'd508);
    end
    if (offset <= 9'd8) begin
      return 5'(offset + 9'd4);
    end
    return 5'(offset - offset_t'(EDGE - 13));
  endfunction

  function automatic logic sent_offset(input offset_t offset);
    return (offset <= 9'd8) || ((offset >= offset_t'(EDGE)) && (offset <= offset_t'(EDGE + 12)));
  endfunction

  // First offset at or after from that is not received
  function automatic logic [3:0] first_gap(input slots_t bits, input logic [3:0] from);
    logic [3:0] gap;
    gap = 4'd9;
    for (int k = 8; k >= 0; k--) begin
      if ((4'(k) >= from) && !bits[k + 4]) begin
        gap = 4'(k);
      end
    end
    return gap;
  endfunction

  // Any offset received beyond from, within the window
  function automatic logic any_beyond(input slots_t bits, input logic [3:0] from);
    logic any;
    any = 1'b0;
    for (int k = 0; k <= 8; k++) begin
      any = any || ((4'(k) > from) && bits[k + 4]);
    end
    for (int k = EDGE; k <= EDGE + 12; k++) begin
      any = any || ((k <= 32'(from) + BITMAP_W - 1) && bits[k - EDGE + 13]);
    end
    return any;
  endfunction

  slots_t     received [2];
  slots_t     placed [2];
  logic [3:0] advance [2];

  // Placement items leaving the unit
  logic    item_fire;
  logic    item_qp;
  offset_t item_offset;

  assign item_fire   = item_valid && i_item_ready && !item.is_event && !item.drop;
  assign item_qp     = item.addr[SPAN_W];
  assign item_offset = item.addr[SPAN_W-1:0];

  // Descriptor write-back inside the unit
  logic       job_write;
  logic       job_qp;
  offset_t    job_offset;
  offset_t    job_distance;
  logic       job_accept;
  slots_t     job_received;
  logic [3:0] job_new_advance;

  assign job_write    = ctx_wr_valid && i_ctx_wr_ready && (u_dut.state_r == 4'd6);
  assign job_qp       = u_dut.desc_r.qp[0];
  assign job_offset   = u_dut.desc_r.remote_addr[SPAN_W-1:0];
  assign job_distance = job_offset - offset_t'(advance[job_qp]);
  assign job_accept   = !u_dut.emit_drop_r;

  always_comb begin
    job_received = received[job_qp];
    if (job_accept) begin
      job_received[slot_of(job_offset)] = 1'b1;
    end
    job_new_advance = first_gap(job_received, advance[job_qp]);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 2; q++) begin
        received[q] <= slots_t'(4'hf);
        placed[q]   <= '0;
        advance[q]  <= '0;
      end
    end else begin
      if (job_write && job_accept) begin
        received[job_qp] <= job_received;
        advance[job_qp]  <= job_new_advance;
      end
      if (item_fire) begin
        placed[item_qp][slot_of(item_offset)] <= 1'b1;
      end
    end
  end

  // Every held immediate belongs to a bitmap that a QP's context holds
  logic held_owned_ok;

  always_comb begin
    held_owned_ok = 1'b1;
    for (int e = 0; e < HELD_ENTRIES; e++) begin
      if (u_dut.u_held.valid_r[e]
          && !(resp_of[0].bitmap_valid && (resp_of[0].bitmap_idx == u_dut.u_held.bitmap_r[e]))
          && !(resp_of[1].bitmap_valid && (resp_of[1].bitmap_idx == u_dut.u_held.bitmap_r[e]))) begin
        held_owned_ok = 1'b0;
      end
    end
  end

  // Properties, each with a cover of the case that can break it
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // ePSN moves past exactly the received PSNs
      if (job_write && !flushed[job_qp]) begin
        epsn_advance : assert (ctx_wr.data.resp.epsn == ctx_start[job_qp].resp.epsn + PSN_W'(job_new_advance));
      end
      epsn_advance_c : cover (job_write && job_accept && (job_new_advance > advance[job_qp] + 4'd1));

      // Only PSNs inside the window and not yet received are accepted
      if (job_write && job_accept) begin
        accept_in_window : assert (job_distance < offset_t'(BITMAP_W));
        accept_once : assert (!received[job_qp][slot_of(job_offset)]);
      end
      accept_in_window_c : cover (job_write && job_accept && (job_distance >= offset_t'(EDGE)));
      accept_once_c : cover (job_write && received[job_qp][slot_of(job_offset)] && sent_offset(job_offset));

      // Each PSN is placed at most once
      if (item_fire) begin
        placed_once : assert (!placed[item_qp][slot_of(item_offset)] && sent_offset(item_offset));
      end
      placed_once_c : cover (job_write && (job_offset >= 9'd508));

      // Pool credit, and a bitmap held exactly while PSNs beyond ePSN wait
      pool_credit : assert (($countones(u_dut.free_mask_r) + 32'(u_dut.in_use_r)) == NUM_BITMAPS);
      pool_credit_c : cover (u_dut.pool_free);
      // The pool and the context change in the write state, so they are compared outside it
      if (!(u_dut.state_r inside {4'd6, 4'd8})) begin
        pool_in_use : assert (32'(u_dut.in_use_r) == 32'(resp_of[0].bitmap_valid) + 32'(resp_of[1].bitmap_valid));
        bitmap_held : assert ((flushed[0] || (resp_of[0].bitmap_valid == any_beyond(received[0], advance[0])))
                              && (flushed[1] || (resp_of[1].bitmap_valid == any_beyond(received[1], advance[1]))));
      end
      pool_in_use_c : cover (u_dut.in_use_r == 7'd2);
      bitmap_held_c : cover (u_dut.pool_free && !u_dut.flush_free);

      // Held immediates: owned by a held bitmap between jobs, and free plus used is the pool
      if (u_dut.state_r inside {4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd5}) begin
        held_owned : assert (held_owned_ok);
      end
      held_owned_c : cover ((u_dut.state_r == 4'd0) && (u_dut.u_held.valid_r != '0));
      held_count : assert (($countones(~u_dut.u_held.valid_r) + 32'(u_dut.u_held.o_used)) == HELD_ENTRIES);
      held_count_c : cover (u_dut.u_held.o_used == 3'd2);
    end
  end

endmodule
