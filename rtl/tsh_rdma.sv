// tussah-RDMA engine top: one Ethernet port, one memory master, one register slave
module tsh_rdma
  import tsh_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // MAC transmit
  output logic o_tx_tvalid,
  input logic i_tx_tready,
  output logic [DATA_W-1:0] o_tx_tdata,
  output logic [KEEP_W-1:0] o_tx_tkeep,
  output logic o_tx_tlast,

  // MAC receive
  input logic i_rx_tvalid,
  output logic o_rx_tready,
  input logic [DATA_W-1:0] i_rx_tdata,
  input logic [KEEP_W-1:0] i_rx_tkeep,
  input logic i_rx_tlast,
  input logic i_rx_tuser,
  input logic i_rx_ecn,

  // Pause, one level per priority
  input logic [NUM_PRIO-1:0] i_xoff,

  // Memory master
  output logic o_mem_awvalid,
  input logic i_mem_awready,
  output logic [AXI_ID_W-1:0] o_mem_awid,
  output logic [ADDR_W-1:0] o_mem_awaddr,
  output logic [7:0] o_mem_awlen,
  output logic [2:0] o_mem_awsize,
  output logic [1:0] o_mem_awburst,
  output logic o_mem_wvalid,
  input logic i_mem_wready,
  output logic [DATA_W-1:0] o_mem_wdata,
  output logic [KEEP_W-1:0] o_mem_wstrb,
  output logic o_mem_wlast,
  input logic i_mem_bvalid,
  output logic o_mem_bready,
  input logic [AXI_ID_W-1:0] i_mem_bid,
  input logic [1:0] i_mem_bresp,
  output logic o_mem_arvalid,
  input logic i_mem_arready,
  output logic [AXI_ID_W-1:0] o_mem_arid,
  output logic [ADDR_W-1:0] o_mem_araddr,
  output logic [7:0] o_mem_arlen,
  output logic [2:0] o_mem_arsize,
  output logic [1:0] o_mem_arburst,
  input logic i_mem_rvalid,
  output logic o_mem_rready,
  input logic [AXI_ID_W-1:0] i_mem_rid,
  input logic [DATA_W-1:0] i_mem_rdata,
  input logic [1:0] i_mem_rresp,
  input logic i_mem_rlast,

  // Firmware register slave
  input logic i_axil_awvalid,
  output logic o_axil_awready,
  input logic [19:0] i_axil_awaddr,
  input logic i_axil_wvalid,
  output logic o_axil_wready,
  input logic [31:0] i_axil_wdata,
  input logic [3:0] i_axil_wstrb,
  output logic o_axil_bvalid,
  input logic i_axil_bready,
  output logic [1:0] o_axil_bresp,
  input logic i_axil_arvalid,
  output logic o_axil_arready,
  input logic [19:0] i_axil_araddr,
  output logic o_axil_rvalid,
  input logic i_axil_rready,
  output logic [31:0] o_axil_rdata,
  output logic [1:0] o_axil_rresp
);

  // Shared configuration and time
  port_cfg_t cfg;
  route_t [NUM_ROUTE-1:0] routes;
  cq_cfg_t [NUM_CQ-1:0] cq_cfg;
  logic [NUM_CQ-1:0][15:0] cq_pi;
  logic tick;
  logic [TIME_W-1:0] now;

  // Context cache ports
  logic [NUM_CTX_PORTS-1:0] ctx_req_valid;
  logic [NUM_CTX_PORTS-1:0] ctx_req_ready;
  ctx_req_t [NUM_CTX_PORTS-1:0] ctx_req;
  logic [NUM_CTX_PORTS-1:0] ctx_rsp_valid;
  ctx_t ctx_rsp_data;
  logic [NUM_CTX_PORTS-1:0] ctx_wr_valid;
  logic [NUM_CTX_PORTS-1:0] ctx_wr_ready;
  ctx_wr_t [NUM_CTX_PORTS-1:0] ctx_wr;
  logic ctx_init_done;

  // Errors to the path manager
  logic [NUM_ERR_SRC-1:0] err_valid;
  logic [NUM_ERR_SRC-1:0] err_ready;
  logic regs_err_done;
  err_req_t [NUM_ERR_SRC-1:0] err;

  // QP flush from the path manager
  logic [NUM_FLUSH_DST-1:0] flush_valid;
  logic [NUM_FLUSH_DST-1:0] flush_ready;
  err_req_t flush;

  // Event counters
  cnt_vec_t cnt_regs;
  cnt_vec_t cnt_sched;
  cnt_vec_t cnt_wqe;
  cnt_vec_t cnt_inflight;
  cnt_vec_t cnt_tx;
  cnt_vec_t cnt_rx;
  cnt_vec_t cnt_resp;
  cnt_vec_t cnt_place;
  cnt_vec_t cnt_cmpl;
  cnt_vec_t cnt_ack;
  cnt_vec_t cnt_retx;
  cnt_vec_t cnt_path;
  cnt_vec_t cnt_all;

  // Register port to scheduler and acknowledgment
  logic db_wake_valid;
  logic db_wake_ready;
  logic [QP_W-1:0] db_wake_qp;
  logic credit_valid;
  logic credit_ready;
  logic [QP_W-1:0] credit_qp;

  // Scheduler, WQE fetch, in-flight tracker
  logic fetch_valid;
  logic fetch_ready;
  fetch_req_t fetch;
  logic fetched_valid;
  logic ahead_room;
  logic fetched_ready;
  fetch_done_t fetched;
  logic slot_rd_valid;
  logic [SLOT_W-1:0] slot_rd_slot;
  wqe_t slot_rd_data;
  logic slot_free_valid;
  logic [SLOT_W-1:0] slot_free_slot;
  logic append_valid;
  logic append_ready;
  append_req_t append;
  logic [APPEND_COUNT_W-1:0] append_count;
  logic piece_valid;
  logic piece_ready;
  retx_piece_t piece;
  logic arm_valid;
  logic arm_ready;
  logic [QP_W-1:0] arm_qp;

  // Scheduler to transmit builder
  logic job_valid;
  logic job_ready;
  tx_job_t job;

  // Acknowledgment to transmit builder
  logic ack_frame_valid;
  logic ack_frame_ready;
  ack_frame_t ack_frame;
  logic ack_free_valid;
  logic [2:0] ack_free_prio;

  // Transmit builder to retransmit manager
  logic loss_valid;
  logic loss_ready;
  local_loss_t loss;

  // Resends set aside under a pause, back to the retransmit manager at XON
  logic aside_valid;
  logic aside_ready;
  loss_range_t aside;
  logic aside_drop;
  logic [QP_W-1:0] aside_query_qp;
  logic aside_query_hit;

  // Receive parser outputs
  logic rx_ctrl_valid;
  logic rx_ctrl_ready;
  rx_ctrl_t rx_ctrl;
  logic rx_desc_valid;
  logic rx_desc_ready;
  rx_desc_t rx_desc;

  // Receive buffer read and free, from placement
  logic buf_rd_valid;
  logic buf_rd_ready;
  logic [RXBUF_BEAT_W-2:0] buf_rd_row;
  logic buf_rd_data_valid;
  logic [2*DATA_W-1:0] buf_rd_data;
  logic [1:0] buf_free_beats;

  // Responder
  logic mr_rd_valid;
  logic [MR_W-1:0] mr_rd_idx;
  mr_t mr_rd_data;
  logic item_valid;
  logic item_ready;
  place_item_t item;
  logic report_valid;
  logic report_ready;
  ack_report_t report;
  logic bm_rd_valid;
  logic bm_rd_ready;
  logic [BITMAP_IDX_W-1:0] bm_rd_idx;
  logic [BITMAP_W-1:0] bm_rd_data;

  // Placement to completion
  logic event_valid;
  logic event_ready;
  stamped_event_t stamped_event;

  // Completion outputs
  logic cqe_done_valid;
  cqe_done_t cqe_done;
  logic ackpsn_valid;
  logic ackpsn_ready;
  ackpsn_update_t ackpsn;
  logic cmpl_nak_valid;
  logic cmpl_nak_ready;
  ack_report_t cmpl_nak;
  logic send_cmpl_valid;
  logic send_cmpl_ready;
  send_cmpl_t send_cmpl;

  // Retransmit manager outputs
  logic free_valid;
  logic free_ready;
  logic [QP_W-1:0] free_qp;
  logic acked_valid;
  free_req_t acked;
  logic fence_valid;
  logic fence_done;
  logic range_valid;
  logic range_ready;
  loss_range_t range;
  logic retx_wake_valid;
  logic retx_wake_ready;
  logic [QP_W-1:0] retx_wake_qp;
  logic path_event_valid;
  logic path_event_ready;
  path_event_t path_event;
  logic migrate_done;

  // Memory clients
  logic wqe_ar_valid;
  logic wqe_ar_ready;
  mem_a_t wqe_ar;
  logic wqe_r_valid;
  logic wqe_r_ready;
  mem_r_t wqe_r;
  logic pay_ar_valid;
  logic pay_ar_ready;
  mem_a_t pay_ar;
  logic pay_r_valid;
  logic pay_r_ready;
  mem_r_t pay_r;
  logic place_aw_valid;
  logic place_aw_ready;
  mem_a_t place_aw;
  logic place_w_valid;
  logic place_w_ready;
  mem_w_t place_w;
  logic place_b_valid;
  logic [1:0] place_b_resp;
  logic cqe_aw_valid;
  logic cqe_aw_ready;
  mem_a_t cqe_aw;
  logic cqe_w_valid;
  logic cqe_w_ready;
  mem_w_t cqe_w;
  logic cqe_b_valid;
  logic [1:0] cqe_b_resp;
  logic msi_aw_valid;
  logic msi_aw_ready;
  mem_a_t msi_aw;
  logic msi_w_valid;
  logic msi_w_ready;
  mem_w_t msi_w;
  logic msi_b_valid;
  logic [1:0] msi_b_resp;
  logic mem_idle;
  logic tx_idle;
  logic place_idle;
  logic regs_idle;
  logic sched_idle;
  logic wqe_idle;
  logic inflight_idle;
  logic rx_idle;
  logic resp_idle;
  logic cmpl_idle;
  logic retx_idle;
  logic path_idle;
  logic engine_idle;
  logic [NUM_PRIO-1:0] retx_xoff;

  // Quiesce holds every retransmit expiry as a pause of every priority would
  assign retx_xoff = i_xoff | {NUM_PRIO{cfg.quiesce}};

  assign engine_idle = regs_idle && sched_idle && wqe_idle && inflight_idle && tx_idle && rx_idle
                    && resp_idle && place_idle && cmpl_idle && retx_idle && path_idle && mem_idle;

  assign cnt_all = cnt_regs | cnt_sched | cnt_wqe | cnt_inflight | cnt_tx | cnt_rx | cnt_resp
                 | cnt_place | cnt_cmpl | cnt_ack | cnt_retx | cnt_path;

  // Time base
  tsh_time u_time (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_tick(tick),
    .o_time(now)
  );

  // Register and doorbell port
  tsh_regs u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axil_awvalid(i_axil_awvalid),
    .o_axil_awready(o_axil_awready),
    .i_axil_awaddr(i_axil_awaddr),
    .i_axil_wvalid(i_axil_wvalid),
    .o_axil_wready(o_axil_wready),
    .i_axil_wdata(i_axil_wdata),
    .i_axil_wstrb(i_axil_wstrb),
    .o_axil_bvalid(o_axil_bvalid),
    .i_axil_bready(i_axil_bready),
    .o_axil_bresp(o_axil_bresp),
    .i_axil_arvalid(i_axil_arvalid),
    .o_axil_arready(o_axil_arready),
    .i_axil_araddr(i_axil_araddr),
    .o_axil_rvalid(o_axil_rvalid),
    .i_axil_rready(i_axil_rready),
    .o_axil_rdata(o_axil_rdata),
    .o_axil_rresp(o_axil_rresp),
    .o_cfg(cfg),
    .o_routes(routes),
    .o_cq_cfg(cq_cfg),
    .i_cq_pi(cq_pi),
    .i_mr_rd_valid(mr_rd_valid),
    .i_mr_rd_idx(mr_rd_idx),
    .o_mr_rd_data(mr_rd_data),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_REGS]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_REGS]),
    .o_ctx_req(ctx_req[CTX_PORT_REGS]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_REGS]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_REGS]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_REGS]),
    .o_ctx_wr(ctx_wr[CTX_PORT_REGS]),
    .o_wake_valid(db_wake_valid),
    .i_wake_ready(db_wake_ready),
    .o_wake_qp(db_wake_qp),
    .o_credit_valid(credit_valid),
    .i_credit_ready(credit_ready),
    .o_credit_qp(credit_qp),
    .o_err_valid(err_valid[ERR_SRC_REGS]),
    .i_err_ready(err_ready[ERR_SRC_REGS]),
    .o_err(err[ERR_SRC_REGS]),
    .i_err_done(regs_err_done),
    .i_cqe_done_valid(cqe_done_valid),
    .i_cqe_done(cqe_done),
    .o_msi_aw_valid(msi_aw_valid),
    .i_msi_aw_ready(msi_aw_ready),
    .o_msi_aw(msi_aw),
    .o_msi_w_valid(msi_w_valid),
    .i_msi_w_ready(msi_w_ready),
    .o_msi_w(msi_w),
    .i_msi_b_valid(msi_b_valid),
    .i_msi_b_resp(msi_b_resp),
    .i_cnt(cnt_all),
    .i_idle(engine_idle),
    .i_ctx_init_done(ctx_init_done),
    .o_cnt(cnt_regs),
    .o_idle(regs_idle)
  );

  // Context store
  tsh_ctx u_ctx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(ctx_req_valid),
    .o_req_ready(ctx_req_ready),
    .i_req(ctx_req),
    .o_rsp_valid(ctx_rsp_valid),
    .o_rsp_data(ctx_rsp_data),
    .i_wr_valid(ctx_wr_valid),
    .o_wr_ready(ctx_wr_ready),
    .i_wr(ctx_wr),
    .o_init_done(ctx_init_done)
  );

  // Scheduler
  tsh_sched u_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(i_xoff),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_SCHED]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_SCHED]),
    .o_ctx_req(ctx_req[CTX_PORT_SCHED]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_SCHED]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_SCHED]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_SCHED]),
    .o_ctx_wr(ctx_wr[CTX_PORT_SCHED]),
    .i_wake_valid(db_wake_valid),
    .o_wake_ready(db_wake_ready),
    .i_wake_qp(db_wake_qp),
    .i_ack_wake_valid(retx_wake_valid),
    .o_ack_wake_ready(retx_wake_ready),
    .i_ack_wake_qp(retx_wake_qp),
    .i_flush_valid(flush_valid[FLUSH_DST_SCHED]),
    .o_flush_ready(flush_ready[FLUSH_DST_SCHED]),
    .i_flush(flush),
    .i_piece_valid(piece_valid),
    .o_piece_ready(piece_ready),
    .i_piece(piece),
    .o_aside_valid(aside_valid),
    .i_aside_ready(aside_ready),
    .o_aside(aside),
    .o_aside_drop(aside_drop),
    .i_aside_query_qp(aside_query_qp),
    .o_aside_query_hit(aside_query_hit),
    .o_fetch_valid(fetch_valid),
    .i_fetch_ready(fetch_ready),
    .o_fetch(fetch),
    .i_fetched_valid(fetched_valid),
    .o_fetched_ready(fetched_ready),
    .i_fetched(fetched),
    .i_ahead_room(ahead_room),
    .o_slot_rd_valid(slot_rd_valid),
    .o_slot_rd_slot(slot_rd_slot),
    .i_slot_rd_data(slot_rd_data),
    .o_slot_free_valid(slot_free_valid),
    .o_slot_free_slot(slot_free_slot),
    .o_append_valid(append_valid),
    .i_append_ready(append_ready),
    .o_append(append),
    .o_append_count(append_count),
    .o_arm_valid(arm_valid),
    .i_arm_ready(arm_ready),
    .o_arm_qp(arm_qp),
    .o_job_valid(job_valid),
    .i_job_ready(job_ready),
    .o_job(job),
    .o_cnt(cnt_sched),
    .o_idle(sched_idle)
  );

  // WQE fetch
  tsh_wqe u_wqe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_fetch_valid(fetch_valid),
    .o_fetch_ready(fetch_ready),
    .i_fetch(fetch),
    .o_fetched_valid(fetched_valid),
    .i_fetched_ready(fetched_ready),
    .o_fetched(fetched),
    .i_slot_rd_valid(slot_rd_valid),
    .i_slot_rd_slot(slot_rd_slot),
    .o_slot_rd_data(slot_rd_data),
    .i_slot_free_valid(slot_free_valid),
    .i_slot_free_slot(slot_free_slot),
    .o_ar_valid(wqe_ar_valid),
    .i_ar_ready(wqe_ar_ready),
    .o_ar(wqe_ar),
    .i_r_valid(wqe_r_valid),
    .o_r_ready(wqe_r_ready),
    .i_r(wqe_r),
    .o_ahead_room(ahead_room),
    .o_err_valid(err_valid[ERR_SRC_WQE]),
    .i_err_ready(err_ready[ERR_SRC_WQE]),
    .o_err(err[ERR_SRC_WQE]),
    .o_cnt(cnt_wqe),
    .o_idle(wqe_idle)
  );

  // In-flight tracker
  tsh_inflight u_inflight (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_INFLIGHT]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_INFLIGHT]),
    .o_ctx_req(ctx_req[CTX_PORT_INFLIGHT]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_INFLIGHT]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_INFLIGHT]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_INFLIGHT]),
    .o_ctx_wr(ctx_wr[CTX_PORT_INFLIGHT]),
    .i_append_valid(append_valid),
    .o_append_ready(append_ready),
    .i_append(append),
    .i_append_queued(append_count),
    .i_free_valid(free_valid),
    .o_free_ready(free_ready),
    .i_free_qp(free_qp),
    .i_range_valid(range_valid),
    .o_range_ready(range_ready),
    .i_range(range),
    .o_piece_valid(piece_valid),
    .i_piece_ready(piece_ready),
    .o_piece(piece),
    .o_send_cmpl_valid(send_cmpl_valid),
    .i_send_cmpl_ready(send_cmpl_ready),
    .o_send_cmpl(send_cmpl),
    .i_flush_valid(flush_valid[FLUSH_DST_INFLIGHT]),
    .o_flush_ready(flush_ready[FLUSH_DST_INFLIGHT]),
    .i_flush(flush),
    .o_cnt(cnt_inflight),
    .o_idle(inflight_idle)
  );

  // Transmit builder
  tsh_tx u_tx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_routes(routes),
    .i_xoff(i_xoff),
    .i_job_valid(job_valid),
    .o_job_ready(job_ready),
    .i_job(job),
    .i_ack_valid(ack_frame_valid),
    .o_ack_ready(ack_frame_ready),
    .i_ack(ack_frame),
    .o_ack_free_valid(ack_free_valid),
    .o_ack_free_prio(ack_free_prio),
    .o_ar_valid(pay_ar_valid),
    .i_ar_ready(pay_ar_ready),
    .o_ar(pay_ar),
    .i_r_valid(pay_r_valid),
    .o_r_ready(pay_r_ready),
    .i_r(pay_r),
    .o_tx_tvalid(o_tx_tvalid),
    .i_tx_tready(i_tx_tready),
    .o_tx_tdata(o_tx_tdata),
    .o_tx_tkeep(o_tx_tkeep),
    .o_tx_tlast(o_tx_tlast),
    .o_loss_valid(loss_valid),
    .i_loss_ready(loss_ready),
    .o_loss(loss),
    .o_err_valid(err_valid[ERR_SRC_TX]),
    .i_err_ready(err_ready[ERR_SRC_TX]),
    .o_err(err[ERR_SRC_TX]),
    .i_flush_valid(flush_valid[FLUSH_DST_TX]),
    .o_flush_ready(flush_ready[FLUSH_DST_TX]),
    .i_flush(flush),
    .i_acked_valid(acked_valid),
    .i_acked(acked),
    .o_idle(tx_idle),
    .o_cnt(cnt_tx)
  );

  // Receive parser
  tsh_rx u_rx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_rx_tvalid(i_rx_tvalid),
    .o_rx_tready(o_rx_tready),
    .i_rx_tdata(i_rx_tdata),
    .i_rx_tkeep(i_rx_tkeep),
    .i_rx_tlast(i_rx_tlast),
    .i_rx_tuser(i_rx_tuser),
    .i_rx_ecn(i_rx_ecn),
    .o_ctrl_valid(rx_ctrl_valid),
    .i_ctrl_ready(rx_ctrl_ready),
    .o_ctrl(rx_ctrl),
    .o_desc_valid(rx_desc_valid),
    .i_desc_ready(rx_desc_ready),
    .o_desc(rx_desc),
    .i_buf_rd_valid(buf_rd_valid),
    .o_buf_rd_ready(buf_rd_ready),
    .i_buf_rd_row(buf_rd_row),
    .o_buf_rd_data_valid(buf_rd_data_valid),
    .o_buf_rd_data(buf_rd_data),
    .i_buf_free_beats(buf_free_beats),
    .o_cnt(cnt_rx),
    .o_idle(rx_idle)
  );

  // Responder
  tsh_resp u_resp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_desc_valid(rx_desc_valid),
    .o_desc_ready(rx_desc_ready),
    .i_desc(rx_desc),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_RESP]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_RESP]),
    .o_ctx_req(ctx_req[CTX_PORT_RESP]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_RESP]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_RESP]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_RESP]),
    .o_ctx_wr(ctx_wr[CTX_PORT_RESP]),
    .o_mr_rd_valid(mr_rd_valid),
    .o_mr_rd_idx(mr_rd_idx),
    .i_mr_rd_data(mr_rd_data),
    .o_item_valid(item_valid),
    .i_item_ready(item_ready),
    .o_item(item),
    .o_report_valid(report_valid),
    .i_report_ready(report_ready),
    .o_report(report),
    .i_bm_rd_valid(bm_rd_valid),
    .o_bm_rd_ready(bm_rd_ready),
    .i_bm_rd_idx(bm_rd_idx),
    .o_bm_rd_data(bm_rd_data),
    .o_err_valid(err_valid[ERR_SRC_RESP]),
    .i_err_ready(err_ready[ERR_SRC_RESP]),
    .o_err(err[ERR_SRC_RESP]),
    .i_flush_valid(flush_valid[FLUSH_DST_RESP]),
    .o_flush_ready(flush_ready[FLUSH_DST_RESP]),
    .i_flush(flush),
    .o_cnt(cnt_resp),
    .o_idle(resp_idle)
  );

  // Placement
  tsh_place u_place (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_item_valid(item_valid),
    .o_item_ready(item_ready),
    .i_item(item),
    .o_buf_rd_valid(buf_rd_valid),
    .i_buf_rd_ready(buf_rd_ready),
    .o_buf_rd_row(buf_rd_row),
    .i_buf_rd_data_valid(buf_rd_data_valid),
    .i_buf_rd_data(buf_rd_data),
    .o_buf_free_beats(buf_free_beats),
    .o_aw_valid(place_aw_valid),
    .i_aw_ready(place_aw_ready),
    .o_aw(place_aw),
    .o_w_valid(place_w_valid),
    .i_w_ready(place_w_ready),
    .o_w(place_w),
    .i_b_valid(place_b_valid),
    .i_b_resp(place_b_resp),
    .o_event_valid(event_valid),
    .i_event_ready(event_ready),
    .o_event(stamped_event),
    .o_idle(place_idle),
    .o_cnt(cnt_place)
  );

  // Completion and ordering
  tsh_cmpl u_cmpl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_cq_cfg(cq_cfg),
    .o_cq_pi(cq_pi),
    .i_event_valid(event_valid),
    .o_event_ready(event_ready),
    .i_event(stamped_event),
    .i_b_valid(place_b_valid),
    .i_b_resp(place_b_resp),
    .i_send_cmpl_valid(send_cmpl_valid),
    .o_send_cmpl_ready(send_cmpl_ready),
    .i_send_cmpl(send_cmpl),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_CMPL]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_CMPL]),
    .o_ctx_req(ctx_req[CTX_PORT_CMPL]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_CMPL]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_CMPL]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_CMPL]),
    .o_ctx_wr(ctx_wr[CTX_PORT_CMPL]),
    .o_aw_valid(cqe_aw_valid),
    .i_aw_ready(cqe_aw_ready),
    .o_aw(cqe_aw),
    .o_w_valid(cqe_w_valid),
    .i_w_ready(cqe_w_ready),
    .o_w(cqe_w),
    .i_cqe_b_valid(cqe_b_valid),
    .i_cqe_b_resp(cqe_b_resp),
    .o_cqe_done_valid(cqe_done_valid),
    .o_cqe_done(cqe_done),
    .o_ackpsn_valid(ackpsn_valid),
    .i_ackpsn_ready(ackpsn_ready),
    .o_ackpsn(ackpsn),
    .o_nak_valid(cmpl_nak_valid),
    .i_nak_ready(cmpl_nak_ready),
    .o_nak(cmpl_nak),
    .o_err_valid(err_valid[ERR_SRC_CMPL]),
    .i_err_ready(err_ready[ERR_SRC_CMPL]),
    .o_err(err[ERR_SRC_CMPL]),
    .i_flush_valid(flush_valid[FLUSH_DST_CMPL]),
    .o_flush_ready(flush_ready[FLUSH_DST_CMPL]),
    .i_flush(flush),
    .o_cnt(cnt_cmpl),
    .o_idle(cmpl_idle)
  );

  // Acknowledgment
  tsh_ack u_ack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(i_xoff),
    .i_report_valid(report_valid),
    .o_report_ready(report_ready),
    .i_report(report),
    .i_nak_valid(cmpl_nak_valid),
    .o_nak_ready(cmpl_nak_ready),
    .i_nak(cmpl_nak),
    .i_ackpsn_valid(ackpsn_valid),
    .o_ackpsn_ready(ackpsn_ready),
    .i_ackpsn(ackpsn),
    .i_credit_valid(credit_valid),
    .o_credit_ready(credit_ready),
    .i_credit_qp(credit_qp),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_ACK]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_ACK]),
    .o_ctx_req(ctx_req[CTX_PORT_ACK]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_ACK]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_ACK]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_ACK]),
    .o_ctx_wr(ctx_wr[CTX_PORT_ACK]),
    .o_bm_rd_valid(bm_rd_valid),
    .i_bm_rd_ready(bm_rd_ready),
    .o_bm_rd_idx(bm_rd_idx),
    .i_bm_rd_data(bm_rd_data),
    .o_frame_valid(ack_frame_valid),
    .i_frame_ready(ack_frame_ready),
    .o_frame(ack_frame),
    .i_frame_free_valid(ack_free_valid),
    .i_frame_free_prio(ack_free_prio),
    .o_cnt(cnt_ack)
  );

  // Retransmit manager
  tsh_retx u_retx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_tick(tick),
    .i_time(now),
    .i_xoff(retx_xoff),
    .i_ctrl_valid(rx_ctrl_valid),
    .o_ctrl_ready(rx_ctrl_ready),
    .i_ctrl(rx_ctrl),
    .i_arm_valid(arm_valid),
    .o_arm_ready(arm_ready),
    .i_arm_qp(arm_qp),
    .i_loss_valid(loss_valid),
    .o_loss_ready(loss_ready),
    .i_loss(loss),
    .i_aside_valid(aside_valid),
    .o_aside_ready(aside_ready),
    .i_aside(aside),
    .i_aside_drop(aside_drop),
    .o_aside_query_qp(aside_query_qp),
    .i_aside_query_hit(aside_query_hit),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_RETX]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_RETX]),
    .o_ctx_req(ctx_req[CTX_PORT_RETX]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_RETX]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_RETX]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_RETX]),
    .o_ctx_wr(ctx_wr[CTX_PORT_RETX]),
    .o_free_valid(free_valid),
    .i_free_ready(free_ready),
    .o_free_qp(free_qp),
    .o_acked_valid(acked_valid),
    .o_acked(acked),
    .o_range_valid(range_valid),
    .i_range_ready(range_ready),
    .o_range(range),
    .o_wake_valid(retx_wake_valid),
    .i_wake_ready(retx_wake_ready),
    .o_wake_qp(retx_wake_qp),
    .o_path_valid(path_event_valid),
    .i_path_ready(path_event_ready),
    .o_path(path_event),
    .o_err_valid(err_valid[ERR_SRC_RETX]),
    .i_err_ready(err_ready[ERR_SRC_RETX]),
    .o_err(err[ERR_SRC_RETX]),
    .i_migrate_done(migrate_done),
    .i_fence_valid(fence_valid),
    .o_fence_done(fence_done),
    .o_cnt(cnt_retx),
    .o_idle(retx_idle)
  );

  // Path manager and rate control
  tsh_path u_path (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_time(now),
    .i_err_valid(err_valid),
    .o_err_ready(err_ready),
    .i_err(err),
    .o_regs_err_done(regs_err_done),
    .i_event_valid(path_event_valid),
    .o_event_ready(path_event_ready),
    .i_event(path_event),
    .o_ctx_req_valid(ctx_req_valid[CTX_PORT_PATH]),
    .i_ctx_req_ready(ctx_req_ready[CTX_PORT_PATH]),
    .o_ctx_req(ctx_req[CTX_PORT_PATH]),
    .i_ctx_rsp_valid(ctx_rsp_valid[CTX_PORT_PATH]),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid[CTX_PORT_PATH]),
    .i_ctx_wr_ready(ctx_wr_ready[CTX_PORT_PATH]),
    .o_ctx_wr(ctx_wr[CTX_PORT_PATH]),
    .o_flush_valid(flush_valid),
    .i_flush_ready(flush_ready),
    .o_flush(flush),
    .o_migrate_done(migrate_done),
    .o_fence_valid(fence_valid),
    .i_fence_done(fence_done),
    .o_cnt(cnt_path),
    .o_idle(path_idle)
  );

  // Memory port
  tsh_mem_mux u_mem_mux (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wqe_ar_valid(wqe_ar_valid),
    .o_wqe_ar_ready(wqe_ar_ready),
    .i_wqe_ar(wqe_ar),
    .o_wqe_r_valid(wqe_r_valid),
    .i_wqe_r_ready(wqe_r_ready),
    .o_wqe_r(wqe_r),
    .i_pay_ar_valid(pay_ar_valid),
    .o_pay_ar_ready(pay_ar_ready),
    .i_pay_ar(pay_ar),
    .o_pay_r_valid(pay_r_valid),
    .i_pay_r_ready(pay_r_ready),
    .o_pay_r(pay_r),
    .i_place_aw_valid(place_aw_valid),
    .o_place_aw_ready(place_aw_ready),
    .i_place_aw(place_aw),
    .i_place_w_valid(place_w_valid),
    .o_place_w_ready(place_w_ready),
    .i_place_w(place_w),
    .o_place_b_valid(place_b_valid),
    .o_place_b_resp(place_b_resp),
    .i_cqe_aw_valid(cqe_aw_valid),
    .o_cqe_aw_ready(cqe_aw_ready),
    .i_cqe_aw(cqe_aw),
    .i_cqe_w_valid(cqe_w_valid),
    .o_cqe_w_ready(cqe_w_ready),
    .i_cqe_w(cqe_w),
    .o_cqe_b_valid(cqe_b_valid),
    .o_cqe_b_resp(cqe_b_resp),
    .i_msi_aw_valid(msi_aw_valid),
    .o_msi_aw_ready(msi_aw_ready),
    .i_msi_aw(msi_aw),
    .i_msi_w_valid(msi_w_valid),
    .o_msi_w_ready(msi_w_ready),
    .i_msi_w(msi_w),
    .o_msi_b_valid(msi_b_valid),
    .o_msi_b_resp(msi_b_resp),
    .o_mem_awvalid(o_mem_awvalid),
    .i_mem_awready(i_mem_awready),
    .o_mem_awid(o_mem_awid),
    .o_mem_awaddr(o_mem_awaddr),
    .o_mem_awlen(o_mem_awlen),
    .o_mem_awsize(o_mem_awsize),
    .o_mem_awburst(o_mem_awburst),
    .o_mem_wvalid(o_mem_wvalid),
    .i_mem_wready(i_mem_wready),
    .o_mem_wdata(o_mem_wdata),
    .o_mem_wstrb(o_mem_wstrb),
    .o_mem_wlast(o_mem_wlast),
    .i_mem_bvalid(i_mem_bvalid),
    .o_mem_bready(o_mem_bready),
    .i_mem_bid(i_mem_bid),
    .i_mem_bresp(i_mem_bresp),
    .o_mem_arvalid(o_mem_arvalid),
    .i_mem_arready(i_mem_arready),
    .o_mem_arid(o_mem_arid),
    .o_mem_araddr(o_mem_araddr),
    .o_mem_arlen(o_mem_arlen),
    .o_mem_arsize(o_mem_arsize),
    .o_mem_arburst(o_mem_arburst),
    .i_mem_rvalid(i_mem_rvalid),
    .o_mem_rready(o_mem_rready),
    .i_mem_rid(i_mem_rid),
    .i_mem_rdata(i_mem_rdata),
    .i_mem_rresp(i_mem_rresp),
    .i_mem_rlast(i_mem_rlast),
    .o_idle(mem_idle)
  );

endmodule
