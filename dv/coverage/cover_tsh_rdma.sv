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
  .i_rx_ecn(i_rx_ecn)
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
  input logic                i_rx_ecn
);

  logic tx_in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_in_frame_r <= 1'b0;
    end else if (i_tx_tvalid && i_tx_tready) begin
      tx_in_frame_r <= !i_tx_tlast;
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
  c_rx_backpressure : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_tvalid && !i_rx_tready);
  c_rx_ecn_marked_last : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_tvalid && i_rx_tready && i_rx_tlast && i_rx_ecn);

endmodule
