// Test plan cover points, bound into every engine instance
bind tsh_rdma tsh_rdma_cover u_cover (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_cnt(cnt_all),
  .i_xoff(i_xoff),
  .i_tx_tvalid(o_tx_tvalid),
  .i_tx_tready(i_tx_tready),
  .i_tx_tlast(o_tx_tlast),
  .i_rx_tvalid(i_rx_tvalid),
  .i_rx_tready(o_rx_tready),
  .i_rx_tlast(i_rx_tlast),
  .i_rx_ecn(i_rx_ecn),
  .i_ack_valid(rx_ctrl_valid),
  .i_ack_ready(rx_ctrl_ready),
  .i_ack(rx_ctrl),
  .i_retx_req_valid(u_ctx.req_pend_valid[CTX_PORT_RETX]),
  .i_retx_req_qp(u_ctx.req_pend[CTX_PORT_RETX].qp),
  .i_retx_wr_valid(ctx_wr_valid[CTX_PORT_RETX]),
  .i_retx_wr_ready(ctx_wr_ready[CTX_PORT_RETX]),
  .i_retx_range_wait(u_retx.range_wait),
  .i_ctx_state(u_ctx.state_r),
  .i_ctx_victim_valid(u_ctx.line_valid_r[u_ctx.victim_r]),
  .i_ctx_victim_qp(u_ctx.victim_qp),
  .i_ctx_evb_valid(u_ctx.evb_valid_r),
  .i_ctx_evb_qp(u_ctx.evb_qp_r)
);

module tsh_rdma_cover
  import tsh_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input cnt_vec_t            i_cnt,
  input logic [NUM_PRIO-1:0] i_xoff,
  input logic                i_tx_tvalid,
  input logic                i_tx_tready,
  input logic                i_tx_tlast,
  input logic                i_rx_tvalid,
  input logic                i_rx_tready,
  input logic                i_rx_tlast,
  input logic                i_rx_ecn,
  input logic                i_ack_valid,
  input logic                i_ack_ready,
  input rx_ctrl_t            i_ack,
  input logic                i_retx_req_valid,
  input logic [QP_W-1:0]     i_retx_req_qp,
  input logic                i_retx_wr_valid,
  input logic                i_retx_wr_ready,
  input logic                i_retx_range_wait,
  input logic [1:0]          i_ctx_state,
  input logic                i_ctx_victim_valid,
  input logic [QP_W-1:0]     i_ctx_victim_qp,
  input logic                i_ctx_evb_valid,
  input logic [QP_W-1:0]     i_ctx_evb_qp
);

  // Miss states of the context store, READ then FILL
  localparam logic [1:0] CTX_ST_READ = 2'd2;
  localparam logic [1:0] CTX_ST_FILL = 2'd3;

  logic tx_in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_in_frame_r <= 1'b0;
    end else if (i_tx_tvalid && i_tx_tready) begin
      tx_in_frame_r <= !i_tx_tlast;
    end
  end

  // Retransmit manager operations against the context cache. The manager runs one
  // locked operation at a time, and an operation ends with its context write.
  logic retx_wr_fire;
  logic retx_evicting;
  logic retx_in_buffer;
  logic ack_op_r;
  logic op_met_eviction_r;
  logic op_met_written_r;

  assign retx_wr_fire = i_retx_wr_valid && i_retx_wr_ready;
  assign retx_evicting = ((i_ctx_state == CTX_ST_READ) || (i_ctx_state == CTX_ST_FILL)) &&
                         i_ctx_victim_valid && (i_ctx_victim_qp == i_retx_req_qp);
  assign retx_in_buffer = i_ctx_evb_valid && (i_ctx_evb_qp == i_retx_req_qp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_op_r <= 1'b0;
      op_met_eviction_r <= 1'b0;
      op_met_written_r <= 1'b0;
    end else begin
      op_met_written_r <= retx_wr_fire && op_met_eviction_r;
      if (i_ack_valid && i_ack_ready) begin
        ack_op_r <= (i_ack.opcode == OP_ACK);
      end else if (retx_wr_fire) begin
        ack_op_r <= 1'b0;
      end
      if (retx_wr_fire) begin
        op_met_eviction_r <= 1'b0;
      end else if (i_retx_req_valid && (retx_evicting || retx_in_buffer)) begin
        op_met_eviction_r <= 1'b1;
      end
    end
  end

  // Receive drops, one per cause
  c_rx_drop_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_FULL]);
  c_rx_drop_mac_err : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_MAC_ERR]);
  c_rx_drop_header : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_HEADER]);
  c_rx_drop_crc : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_CRC]);
  c_rx_drop_qp_range : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_QP_RANGE]);
  c_rx_drop_qp_state : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_QP_STATE]);
  c_rx_drop_no_bitmap : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DROP_NO_BITMAP]);
  c_rx_ctrl_drop : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_CTRL_DROP]);
  c_rx_duplicate : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_DUPLICATE]);
  c_rx_ecn : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RX_ECN]);

  // Acknowledgment and recovery
  c_nak_sent : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_NAK_SENT]);
  c_rnr_nak_sent : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RNR_NAK_SENT]);
  c_tx_retx : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_TX_RETX_PKTS]);
  c_tx_local_loss : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_TX_LOCAL_LOSS]);
  c_rto_expiry : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_RTO_EXPIRY]);
  c_expiry_range_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_retx_range_wait);

  // Timer and ACK against an eviction of their own QP's line. The expiry strobe
  // comes a cycle after the operation's write, so the mark is kept for that cycle.
  c_expiry_meets_eviction : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cnt[CNT_RTO_EXPIRY] && op_met_written_r);
  c_ack_meets_eviction_buffer : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_op_r && i_retx_req_valid && retx_in_buffer);
  c_migration : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_MIGRATION]);
  c_qp_error : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_QP_ERROR]);

  // Firmware side
  c_db_ignored : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_DB_IGNORED]);
  c_db_refused : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_DB_REFUSED]);
  c_msi_sent : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt[CNT_MSI_SENT]);

  // MAC side
  c_xoff_in_frame : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_in_frame_r && (i_xoff != '0));
  c_tx_stall_in_frame : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_in_frame_r && i_tx_tvalid && !i_tx_tready);
  c_rx_ecn_marked_last : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_tvalid && i_rx_tready && i_rx_tlast && i_rx_ecn);

endmodule
