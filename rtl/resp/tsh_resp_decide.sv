// Responder decision pipeline. The memory region check runs two stages
// after the region read, while the locked context and the bitmap row arrive.
// Stage 1 measures the PSN against ePSN and scans the bitmap in 16-bit
// groups, stage 2 picks the action, and stage 3 builds the new responder
// group, the bitmap write, the held-immediate entry and what the job emits.
module tsh_resp_decide
  import tsh_pkg::*;
  import tsh_resp_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_mr_rd,
  input  rx_desc_t                   i_desc,
  input  mr_t                        i_mr_rd_data,
  input  ctx_t                       i_ctx,
  input  logic [BITMAP_W-1:0]        i_bm_rdata,
  input  logic                       i_pick_valid,
  input  logic [BITMAP_IDX_W-1:0]    i_pick_idx,
  input  logic                       i_held_pick_valid,
  input  logic                       i_check,
  input  logic                       i_decide,
  input  logic                       i_update,

  output logic                       o_mr_done,
  output logic                       o_imm_last,
  output action_e                    o_act,
  output advance_t                   o_advance,

  output ctx_resp_t                  o_new_resp,
  output logic                       o_wr_mask,
  output logic                       o_drop,
  output logic                       o_report,
  output report_kind_e               o_report_kind,
  output logic                       o_err,
  output logic                       o_free_after,
  output logic                       o_alloc_after,
  output logic                       o_hold_imm,
  output cnt_vec_t                   o_cnt,

  output logic                       o_wr_bm,
  output logic [BITMAP_IDX_W-1:0]    o_wr_idx,
  output logic [BITMAP_W-1:0]        o_bm_wdata
);

  // Memory region check. The read leaves a cycle after the descriptor is
  // taken, from registers, so we add the length to the address in that cycle
  // and check the region in the two cycles after it, done in time for the
  // decide stage as before.
  logic [1:0]        mr_step_r;
  logic              mr_done_r;
  logic [ADDR_W:0]   mr_addr_end_r;
  logic [ADDR_W:0]   mr_off_r;
  logic [ADDR_W+1:0] mr_end_r;
  logic              mr_key_ok_r;
  logic              mr_high_ok_r;
  logic [31:0]       mr_length_r;
  logic              mr_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mr_step_r <= '0;
      mr_done_r <= 1'b0;
    end else if (i_mr_rd) begin
      mr_step_r <= 2'd1;
      mr_done_r <= 1'b0;
    end else if (mr_step_r != '0) begin
      mr_step_r <= (mr_step_r == 2'd2) ? 2'd0 : mr_step_r + 2'd1;
      mr_done_r <= (mr_step_r == 2'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mr_rd) begin
      mr_addr_end_r <= {1'b0, i_desc.remote_addr[ADDR_W-1:0]} + (ADDR_W + 1)'(i_desc.length);
    end
    if (mr_step_r == 2'd1) begin
      mr_off_r     <= {1'b0, i_desc.remote_addr[ADDR_W-1:0]} - {1'b0, i_mr_rd_data.base};
      mr_end_r     <= {1'b0, mr_addr_end_r} - {2'b0, i_mr_rd_data.base};
      mr_key_ok_r  <= i_mr_rd_data.valid && i_mr_rd_data.write_enable
                      && (i_mr_rd_data.key_tag == i_desc.rkey[31:8]);
      mr_high_ok_r <= (i_desc.remote_addr[63:ADDR_W] == '0);
      mr_length_r  <= i_mr_rd_data.length;
    end
    if (mr_step_r == 2'd2) begin
      mr_ok_r <= mr_key_ok_r && mr_high_ok_r && !mr_off_r[ADDR_W] && (mr_off_r[ADDR_W-1:32] == '0)
                 && (mr_end_r[ADDR_W+1:33] == '0) && (mr_end_r[32:0] <= {1'b0, mr_length_r});
    end
  end

  // Stage 1: PSN distance, slot, group scans of the bitmap
  logic [BITMAP_W-1:0]                    s1_bm_r;
  psn_t                                   s1_dist_r;
  logic [BIT_IDX_W-1:0]                   s1_dist_m1_r;
  logic                                   s1_state_ok_r;
  logic                                   s1_rq_ok_r;
  logic                                   s1_imm_last_r;
  logic                                   s1_probe_r;
  logic [GROUPS-1:0]                      s1_full_r;
  logic [GROUPS-1:0][$clog2(GROUP_BITS)-1:0] s1_zero_r;
  logic [GROUPS-1:0]                      s1_any_r;
  logic [GROUPS-1:0][$clog2(GROUP_BITS)-1:0] s1_top_r;

  always_ff @(posedge i_clk) begin
    logic [BITMAP_W-1:0] bm;
    logic [BITMAP_W-1:0] bm_in;
    if (i_check) begin
      bm    = i_ctx.resp.bitmap_valid ? i_bm_rdata : '0;
      bm_in = bm | BITMAP_W'(1);

      s1_bm_r       <= bm;
      s1_dist_r     <= i_desc.psn - i_ctx.resp.epsn;
      s1_dist_m1_r  <= i_desc.psn[BIT_IDX_W-1:0] + ~i_ctx.resp.epsn[BIT_IDX_W-1:0];
      s1_state_ok_r <= (i_ctx.db.state == QPS_RTR) || (i_ctx.db.state == QPS_RTS);
      s1_rq_ok_r    <= (i_ctx.resp.rq_consumed != i_ctx.db.rq_posted);
      s1_imm_last_r <= (i_desc.opcode == OP_WRITE_LAST_IMM) || (i_desc.opcode == OP_WRITE_ONLY_IMM);
      s1_probe_r    <= (i_desc.opcode == OP_PROBE);
      for (int g = 0; g < GROUPS; g++) begin
        s1_full_r[g] <= &bm_in[GROUP_BITS*g+:GROUP_BITS];
        s1_any_r[g]  <= |bm[GROUP_BITS*g+:GROUP_BITS];
        s1_zero_r[g] <= '0;
        s1_top_r[g]  <= '0;
        for (int b = GROUP_BITS - 1; b >= 0; b--) begin
          if (!bm_in[GROUP_BITS*g+b]) begin
            s1_zero_r[g] <= 4'(b);
          end
        end
        for (int b = 0; b < GROUP_BITS; b++) begin
          if (bm[GROUP_BITS*g+b]) begin
            s1_top_r[g] <= 4'(b);
          end
        end
      end
    end
  end

  // Stage 2: first zero, highest bit, decision
  action_e                s2_act_r;
  advance_t               s2_advance_r;
  logic [BIT_IDX_W-1:0]   s2_top_r;
  logic                   s2_any_r;
  logic                   s2_new_gap_r;

  always_ff @(posedge i_clk) begin
    advance_t              advance;
    logic [BIT_IDX_W-1:0]  top;
    logic                  any;
    logic                  in_order;
    logic                  duplicate;
    logic                  window;
    logic                  bit_set;
    logic                  bm_valid;
    if (i_decide && mr_done_r) begin
      advance = advance_t'(BITMAP_W);
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (!s1_full_r[g]) begin
          advance = advance_t'({GROUP_IDX_W'(g), s1_zero_r[g]});
        end
      end
      top = '0;
      any = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        if (s1_any_r[g]) begin
          top = {GROUP_IDX_W'(g), s1_top_r[g]};
          any = 1'b1;
        end
      end
      bm_valid  = i_ctx.resp.bitmap_valid;
      in_order  = (s1_dist_r == '0);
      duplicate = s1_dist_r[PSN_W-1];
      window    = !in_order && !duplicate && (s1_dist_r[PSN_W-1:BIT_IDX_W] == '0);
      bit_set   = s1_bm_r[s1_dist_r[BIT_IDX_W-1:0]];

      if (!s1_state_ok_r) begin
        s2_act_r <= ACT_STATE_DROP;
      end else if (s1_probe_r) begin
        s2_act_r <= ACT_PROBE;
      end else if (duplicate || (window && bit_set)) begin
        s2_act_r <= ACT_DUPLICATE;
      end else if (in_order || (window && !i_ctx.cfg.gbn)) begin
        if (!mr_ok_r) begin
          s2_act_r <= ACT_MR_FAIL;
        end else if (s1_imm_last_r && !s1_rq_ok_r) begin
          s2_act_r <= ACT_RNR;
        end else if (in_order) begin
          s2_act_r <= ACT_IN_ORDER;
        end else if (!bm_valid && !i_pick_valid) begin
          s2_act_r <= ACT_NO_BITMAP;
        end else if (s1_imm_last_r && !i_held_pick_valid) begin
          s2_act_r <= ACT_NO_IMM;
        end else begin
          s2_act_r <= ACT_OUT_OF_ORDER;
        end
      end else if (i_ctx.resp.nak_gap) begin
        s2_act_r <= ACT_SEQUENCE_DROP;
      end else begin
        s2_act_r <= ACT_NAK_SEQUENCE;
      end

      s2_advance_r <= advance;
      s2_top_r     <= top;
      s2_any_r     <= any;
      s2_new_gap_r <= !bm_valid || (s1_dist_m1_r[BIT_IDX_W-1:0] > top);
    end
  end

  // Stage 3: new responder group, stores and outputs
  ctx_resp_t              new_resp_r;
  logic                   wr_mask_r;
  logic                   emit_drop_r;
  logic                   emit_report_r;
  logic                   emit_err_r;
  report_kind_e           report_kind_r;
  logic                   free_after_r;
  logic                   alloc_after_r;
  logic                   hold_imm_r;
  cnt_vec_t               cnt_r;
  logic                   wr_bm_r;
  logic [BITMAP_IDX_W-1:0] wr_idx_r;
  logic [BITMAP_W-1:0]    bm_wdata_r;

  always_ff @(posedge i_clk) begin
    ctx_resp_t            resp;
    logic                 accept;
    logic                 empty;
    logic [BITMAP_W-1:0]  onehot;
    if (i_update) begin
      resp   = i_ctx.resp;
      accept = (s2_act_r == ACT_IN_ORDER) || (s2_act_r == ACT_OUT_OF_ORDER);
      empty  = !s2_any_r || (s2_advance_r > advance_t'(s2_top_r));
      onehot = BITMAP_W'(1) << s1_dist_r[BIT_IDX_W-1:0];

      if (s2_act_r != ACT_STATE_DROP) begin
        resp.ack_path = i_desc.path_idx;
      end

      wr_bm_r       <= 1'b0;
      free_after_r  <= 1'b0;
      alloc_after_r <= 1'b0;
      hold_imm_r    <= 1'b0;
      wr_idx_r      <= i_ctx.resp.bitmap_idx;

      case (s2_act_r)
        ACT_IN_ORDER: begin
          resp.epsn    = i_ctx.resp.epsn + psn_t'(s2_advance_r);
          resp.nak_gap = 1'b0;
          if (s1_imm_last_r) begin
            resp.rq_consumed = i_ctx.resp.rq_consumed + RQ_CNT_W'(1);
          end
          if (i_ctx.resp.bitmap_valid) begin
            if (empty) begin
              resp.bitmap_valid = 1'b0;
              free_after_r <= 1'b1;
            end else begin
              wr_bm_r <= 1'b1;
            end
          end
          bm_wdata_r <= s1_bm_r >> s2_advance_r;
        end
        ACT_OUT_OF_ORDER: begin
          wr_bm_r    <= 1'b1;
          bm_wdata_r <= s1_bm_r | onehot;
          if (!i_ctx.resp.bitmap_valid) begin
            resp.bitmap_valid = 1'b1;
            resp.bitmap_idx   = i_pick_idx;
            wr_idx_r          <= i_pick_idx;
            alloc_after_r     <= 1'b1;
          end
          if (s1_imm_last_r) begin
            resp.rq_consumed = i_ctx.resp.rq_consumed + RQ_CNT_W'(1);
            hold_imm_r <= 1'b1;
          end
        end
        ACT_NAK_SEQUENCE: begin
          resp.nak_gap = 1'b1;
        end
        default: begin
        end
      endcase

      new_resp_r <= resp;
      wr_mask_r  <= (s2_act_r != ACT_STATE_DROP);

      emit_drop_r     <= !accept;
      emit_report_r   <= (s2_act_r != ACT_STATE_DROP);
      emit_err_r      <= (s2_act_r == ACT_MR_FAIL);

      case (s2_act_r)
        ACT_IN_ORDER:      report_kind_r <= RPT_ACCEPT;
        ACT_OUT_OF_ORDER:  report_kind_r <= s2_new_gap_r ? RPT_NEW_GAP : RPT_ACCEPT;
        ACT_DUPLICATE:     report_kind_r <= RPT_DUPLICATE;
        ACT_MR_FAIL:       report_kind_r <= RPT_NAK_ACCESS;
        ACT_RNR:           report_kind_r <= RPT_NAK_RNR;
        ACT_NAK_SEQUENCE:  report_kind_r <= RPT_NAK_SEQUENCE;
        ACT_PROBE:         report_kind_r <= RPT_PROBE;
        default:           report_kind_r <= RPT_DROP;
      endcase

      cnt_r                        <= '0;
      cnt_r[CNT_RX_DROP_QP_STATE]  <= (s2_act_r == ACT_STATE_DROP);
      cnt_r[CNT_RX_DUPLICATE]      <= (s2_act_r == ACT_DUPLICATE);
      cnt_r[CNT_RX_DROP_NO_BITMAP] <= (s2_act_r == ACT_NO_BITMAP);
      cnt_r[CNT_RX_DROP_NO_IMM]    <= (s2_act_r == ACT_NO_IMM);
    end
  end

  // Outputs
  assign o_mr_done     = mr_done_r;
  assign o_imm_last    = s1_imm_last_r;
  assign o_act         = s2_act_r;
  assign o_advance     = s2_advance_r;
  assign o_new_resp    = new_resp_r;
  assign o_wr_mask     = wr_mask_r;
  assign o_drop        = emit_drop_r;
  assign o_report      = emit_report_r;
  assign o_report_kind = report_kind_r;
  assign o_err         = emit_err_r;
  assign o_free_after  = free_after_r;
  assign o_alloc_after = alloc_after_r;
  assign o_hold_imm    = hold_imm_r;
  assign o_cnt         = cnt_r;
  assign o_wr_bm       = wr_bm_r;
  assign o_wr_idx      = wr_idx_r;
  assign o_bm_wdata    = bm_wdata_r;

  // Assertions
  a_held_entry_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_update && (s2_act_r == ACT_OUT_OF_ORDER) && s1_imm_last_r) |-> i_held_pick_valid);

  a_pool_drop_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_update && (s2_act_r == ACT_NO_IMM)) |-> !i_held_pick_valid);

endmodule
