// Responder bitmap properties as concurrent SVA, bound into tsh_resp
module fv_resp_sva
  import tsh_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic [3:0]             state_r,
  input logic                   ctx_wr_fire,
  input logic                   job_flush_r,
  input rx_desc_t               desc_r,
  input err_req_t               flush_r,
  input ctx_t                   ctx_r,
  input ctx_resp_t              new_resp_r,
  input logic                   emit_drop_r,
  input logic [NUM_BITMAPS-1:0] free_mask_r,
  input logic [BITMAP_IDX_W:0]  in_use_r,
  input logic                   push_fire,
  input place_item_t            item_push,
  input ctx_wr_t                o_ctx_wr,
  input logic [HELD_ENTRIES-1:0] held_valid,
  input logic [BITMAP_IDX_W-1:0] held_bitmap [HELD_ENTRIES],
  input logic [HELD_ENTRY_W:0] held_used
);

  localparam logic [3:0] ST_WRITE = 4'd6;
  localparam logic [3:0] ST_EMIT = 4'd7;
  localparam logic [3:0] ST_FLUSH_WRITE = 4'd8;
  localparam logic [3:0] ST_FLUSH_EMIT = 4'd9;

  typedef logic [PSN_W-1:0] psn_t;

  // PSNs accepted ahead of ePSN and PSNs placed, per QP, and the QPs holding a bitmap
  logic             ahead [NUM_QP][psn_t];
  logic             placed [NUM_QP][psn_t];
  logic             holds [NUM_QP];
  logic [BITMAP_IDX_W-1:0] hold_idx [NUM_QP];
  int unsigned      owners [NUM_BITMAPS];
  int unsigned      holders;
  logic             placing;
  logic             job;
  logic             flush_job;
  logic [QP_W-1:0]  qp;
  logic             accept;
  psn_t             distance;
  logic             seen_before;
  psn_t             expect_epsn;
  logic             expect_bitmap;

  assign job       = ctx_wr_fire && (state_r == ST_WRITE) && !job_flush_r;
  assign flush_job = ctx_wr_fire && (state_r == ST_FLUSH_WRITE);
  assign qp        = desc_r.qp;
  assign accept    = !emit_drop_r;
  assign distance  = desc_r.psn - ctx_r.resp.epsn;
  assign placing   = push_fire && !item_push.is_event && !item_push.drop;

  // Reference ePSN and bitmap state after this packet
  always_comb begin
    seen_before   = ctx_r.resp.bitmap_valid && ahead[qp].exists(desc_r.psn);
    expect_epsn   = ctx_r.resp.epsn;
    expect_bitmap = 1'b0;
    if (job) begin
      if (accept && (distance == '0)) begin
        expect_epsn = expect_epsn + psn_t'(1);
        while (ctx_r.resp.bitmap_valid && ahead[qp].exists(expect_epsn)) begin
          expect_epsn = expect_epsn + psn_t'(1);
        end
      end
      for (int k = 1; k < WINDOW; k++) begin
        psn_t psn;
        psn = ctx_r.resp.epsn + psn_t'(k);
        if (psn_lt(expect_epsn, psn) && ((ctx_r.resp.bitmap_valid && ahead[qp].exists(psn))
                                         || (accept && (psn == desc_r.psn)))) begin
          expect_bitmap = 1'b1;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      holders = 0;
      for (int q = 0; q < NUM_QP; q++) begin
        placed[q].delete();
        holds[q] = 1'b0;
      end
      for (int b = 0; b < NUM_BITMAPS; b++) begin
        owners[b] = 0;
      end
    end else begin
      if (placing) begin
        placed[qp][desc_r.psn] = 1'b1;
      end
      if (flush_job) begin
        placed[flush_r.qp].delete();
      end
      if (ctx_wr_fire && (o_ctx_wr.mask[CTX_RESP_LO])) begin
        holders = holders + 32'(o_ctx_wr.data.resp.bitmap_valid) - 32'(holds[o_ctx_wr.qp]);
        if (holds[o_ctx_wr.qp]) begin
          owners[hold_idx[o_ctx_wr.qp]]--;
        end
        if (o_ctx_wr.data.resp.bitmap_valid) begin
          owners[o_ctx_wr.data.resp.bitmap_idx]++;
        end
        holds[o_ctx_wr.qp]    = o_ctx_wr.data.resp.bitmap_valid;
        hold_idx[o_ctx_wr.qp] = o_ctx_wr.data.resp.bitmap_idx;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QP; q++) begin
        ahead[q].delete();
      end
    end else if (flush_job) begin
      ahead[flush_r.qp].delete();
    end else if (job) begin
      if (!ctx_r.resp.bitmap_valid) begin
        ahead[qp].delete();
      end
      if (accept && (distance != '0)) begin
        ahead[qp][desc_r.psn] = 1'b1;
      end
      foreach (ahead[qp][psn]) begin
        if (!psn_lt(new_resp_r.epsn, psn)) begin
          ahead[qp].delete(psn);
        end
      end
    end
  end

  // ePSN moves past exactly the received PSNs
  a_fv_epsn_advance : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job && (new_resp_r != ctx_r.resp)) |-> (new_resp_r.epsn == expect_epsn));

  // Only PSNs inside the window and not yet received are accepted
  a_fv_accept_in_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job && accept) |-> (distance < psn_t'(WINDOW)));

  a_fv_accept_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job && accept) |-> !seen_before);

  // A bitmap is held exactly while PSNs beyond ePSN wait, and the pool adds up
  a_fv_bitmap_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (job && (new_resp_r != ctx_r.resp)) |-> (new_resp_r.bitmap_valid == expect_bitmap));

  a_fv_pool_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ($countones(free_mask_r) + 32'(in_use_r)) == NUM_BITMAPS);

  a_fv_pool_in_use : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state_r inside {ST_WRITE, ST_FLUSH_WRITE}) |-> (32'(in_use_r) == holders));

  // Held immediates: owned by a held bitmap between jobs, and free plus used is the pool
  logic held_owned_ok;

  always_comb begin
    held_owned_ok = 1'b1;
    for (int e = 0; e < HELD_ENTRIES; e++) begin
      if (held_valid[e] && (owners[held_bitmap[e]] == 0)) begin
        held_owned_ok = 1'b0;
      end
    end
  end

  a_fv_held_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state_r inside {ST_WRITE, ST_EMIT, ST_FLUSH_WRITE, ST_FLUSH_EMIT}) |-> held_owned_ok);

  a_fv_held_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ($countones(~held_valid) + 32'(held_used)) == HELD_ENTRIES);

  // Each PSN is placed at most once
  a_fv_placed_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    placing |-> !placed[qp].exists(desc_r.psn));

endmodule

bind tsh_resp fv_resp_sva u_fv_resp_sva (
  .*,
  .state_r    ({state_r}),
  .held_valid (u_held.valid_r),
  .held_bitmap(u_held.bitmap_r),
  .held_used  (u_held.o_used)
);
