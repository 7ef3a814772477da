// Register and doorbell port. The AXI4-Lite front end passes one access at
// a time to the block that owns its address: port registers and routes, the
// context window and doorbells, the CQ table, or the MR table. Accesses
// outside every region read as zero and fail on write.
module tsh_regs
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // AXI4-Lite slave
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
  output logic [1:0] o_axil_rresp,

  // Configuration
  output port_cfg_t o_cfg,
  output route_t [NUM_ROUTE-1:0] o_routes,
  output cq_cfg_t [NUM_CQ-1:0] o_cq_cfg,
  input logic [NUM_CQ-1:0][15:0] i_cq_pi,

  // MR lookups from the responder
  input logic i_mr_rd_valid,
  input logic [MR_W-1:0] i_mr_rd_idx,
  output mr_t o_mr_rd_data,

  // Context cache port
  output logic o_ctx_req_valid,
  input logic i_ctx_req_ready,
  output ctx_req_t o_ctx_req,
  input logic i_ctx_rsp_valid,
  input ctx_t i_ctx_rsp_data,
  output logic o_ctx_wr_valid,
  input logic i_ctx_wr_ready,
  output ctx_wr_t o_ctx_wr,

  // Doorbell wake-ups, credit ACKs, error requests
  output logic o_wake_valid,
  input logic i_wake_ready,
  output logic [QP_W-1:0] o_wake_qp,
  output logic o_credit_valid,
  input logic i_credit_ready,
  output logic [QP_W-1:0] o_credit_qp,
  output logic o_err_valid,
  input logic i_err_ready,
  output err_req_t o_err,
  input logic i_err_done,

  // Completed CQEs and MSI writes
  input logic i_cqe_done_valid,
  input cqe_done_t i_cqe_done,
  output logic o_msi_aw_valid,
  input logic i_msi_aw_ready,
  output mem_a_t o_msi_aw,
  output logic o_msi_w_valid,
  input logic i_msi_w_ready,
  output mem_w_t o_msi_w,
  input logic i_msi_b_valid,
  input logic [1:0] i_msi_b_resp,

  // Counters and status
  input cnt_vec_t i_cnt,
  input logic i_idle,
  input logic i_ctx_init_done,
  output cnt_vec_t o_cnt,
  output logic o_idle
);

  logic req_valid;
  reg_req_t req;
  logic rsp_valid;
  reg_rsp_t rsp;

  logic sel_port;
  logic sel_window;
  logic sel_route;
  logic sel_cq;
  logic sel_mr;
  logic sel_send_db;
  logic sel_recv_db;
  logic sel_none;
  logic none_rsp_valid_r;
  logic none_rsp_err_r;

  logic port_rsp_valid;
  reg_rsp_t port_rsp;
  logic qp_rsp_valid;
  reg_rsp_t qp_rsp;
  logic cq_rsp_valid;
  reg_rsp_t cq_rsp;
  logic mr_rsp_valid;
  reg_rsp_t mr_rsp;

  logic modify_busy;
  logic [STICKY_W-1:0] sticky_set;
  logic rsv_hold;
  logic rsv_valid;
  logic rsv_ready;
  rsv_req_t rsv;
  logic rsv_done;
  logic rsv_ok;
  logic db_ignored;
  logic db_refused;
  logic msi_sent;
  logic cq_idle;
  logic idle_r;

  // Byte strobes are not used: every write replaces the whole register.
  logic unused_wstrb;
  assign unused_wstrb = ^i_axil_wstrb;

  tsh_regs_axil u_axil (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axil_awvalid(i_axil_awvalid),
    .o_axil_awready(o_axil_awready),
    .i_axil_awaddr(i_axil_awaddr),
    .i_axil_wvalid(i_axil_wvalid),
    .o_axil_wready(o_axil_wready),
    .i_axil_wdata(i_axil_wdata),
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
    .o_req_valid(req_valid),
    .o_req(req),
    .i_rsp_valid(rsp_valid),
    .i_rsp(rsp)
  );

  // Region decode
  assign sel_port = req_valid && (req.addr[19:12] == REGION_PORT);
  assign sel_window = req_valid && (req.addr[19:12] == REGION_QP_WINDOW);
  assign sel_route = req_valid && (req.addr[19:9] == REGION_ROUTE);
  assign sel_cq = req_valid && (req.addr[19:9] == REGION_CQ);
  assign sel_mr = req_valid && (req.addr[19:12] == REGION_MR);
  assign sel_send_db = req_valid && (req.addr[19:12] == REGION_SEND_DB);
  assign sel_recv_db = req_valid && (req.addr[19:12] == REGION_RECV_DB);
  assign sel_none = req_valid && !(sel_port || sel_window || sel_route || sel_cq || sel_mr
                                   || sel_send_db || sel_recv_db);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      none_rsp_valid_r <= 1'b0;
    end else begin
      none_rsp_valid_r <= sel_none;
    end
    none_rsp_err_r <= req.write;
  end

  tsh_regs_port u_port (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_port_valid(sel_port),
    .i_route_valid(sel_route),
    .i_req(req),
    .o_rsp_valid(port_rsp_valid),
    .o_rsp(port_rsp),
    .i_cnt(i_cnt),
    .i_idle(idle_r),
    .i_ctx_init_done(i_ctx_init_done),
    .i_modify_busy(modify_busy),
    .i_sticky_set(sticky_set),
    .o_cfg(o_cfg),
    .o_routes(o_routes)
  );

  tsh_regs_qp u_qp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_window_valid(sel_window),
    .i_send_db_valid(sel_send_db),
    .i_recv_db_valid(sel_recv_db),
    .i_req(req),
    .o_rsp_valid(qp_rsp_valid),
    .o_rsp(qp_rsp),
    .i_cq_cfg(o_cq_cfg),
    .o_ctx_req_valid(o_ctx_req_valid),
    .i_ctx_req_ready(i_ctx_req_ready),
    .o_ctx_req(o_ctx_req),
    .i_ctx_rsp_valid(i_ctx_rsp_valid),
    .i_ctx_rsp_data(i_ctx_rsp_data),
    .o_ctx_wr_valid(o_ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(o_ctx_wr),
    .o_rsv_hold(rsv_hold),
    .o_rsv_valid(rsv_valid),
    .i_rsv_ready(rsv_ready),
    .o_rsv(rsv),
    .i_rsv_done(rsv_done),
    .i_rsv_ok(rsv_ok),
    .o_wake_valid(o_wake_valid),
    .i_wake_ready(i_wake_ready),
    .o_wake_qp(o_wake_qp),
    .o_credit_valid(o_credit_valid),
    .i_credit_ready(i_credit_ready),
    .o_credit_qp(o_credit_qp),
    .o_err_valid(o_err_valid),
    .i_err_ready(i_err_ready),
    .o_err(o_err),
    .i_err_done(i_err_done),
    .o_modify_busy(modify_busy),
    .o_db_ignored(db_ignored),
    .o_db_refused(db_refused)
  );

  tsh_regs_cq u_cq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(sel_cq),
    .i_req(req),
    .o_rsp_valid(cq_rsp_valid),
    .o_rsp(cq_rsp),
    .i_rsv_hold(rsv_hold),
    .i_rsv_valid(rsv_valid),
    .o_rsv_ready(rsv_ready),
    .i_rsv(rsv),
    .o_rsv_done(rsv_done),
    .o_rsv_ok(rsv_ok),
    .o_cq_cfg(o_cq_cfg),
    .i_cq_pi(i_cq_pi),
    .i_cqe_done_valid(i_cqe_done_valid),
    .i_cqe_done(i_cqe_done),
    .o_msi_aw_valid(o_msi_aw_valid),
    .i_msi_aw_ready(i_msi_aw_ready),
    .o_msi_aw(o_msi_aw),
    .o_msi_w_valid(o_msi_w_valid),
    .i_msi_w_ready(i_msi_w_ready),
    .o_msi_w(o_msi_w),
    .i_msi_b_valid(i_msi_b_valid),
    .i_msi_b_resp(i_msi_b_resp),
    .o_msi_sent(msi_sent),
    .o_sticky_set(sticky_set),
    .o_idle(cq_idle)
  );

  tsh_regs_mr u_mr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(sel_mr),
    .i_req(req),
    .o_rsp_valid(mr_rsp_valid),
    .o_rsp(mr_rsp),
    .i_mr_rd_valid(i_mr_rd_valid),
    .i_mr_rd_idx(i_mr_rd_idx),
    .o_mr_rd_data(o_mr_rd_data)
  );

  // Responses; every block drives zero when it has none
  assign rsp_valid = port_rsp_valid || qp_rsp_valid || cq_rsp_valid || mr_rsp_valid
                  || none_rsp_valid_r;
  assign rsp.err = port_rsp.err || qp_rsp.err || cq_rsp.err || mr_rsp.err
                || (none_rsp_valid_r && none_rsp_err_r);
  assign rsp.rdata = port_rsp.rdata | qp_rsp.rdata | cq_rsp.rdata | mr_rsp.rdata;

  // Own events
  always_comb begin
    o_cnt = '0;
    o_cnt[CNT_DB_IGNORED] = db_ignored;
    o_cnt[CNT_DB_REFUSED] = db_refused;
    o_cnt[CNT_MSI_SENT] = msi_sent;
  end

  // Own idle, and the engine's idle registered once more for STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
      idle_r <= 1'b0;
    end else begin
      o_idle <= cq_idle && !modify_busy;
      idle_r <= i_idle;
    end
  end

  // Assertions
  a_one_response : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({port_rsp_valid, qp_rsp_valid, cq_rsp_valid, mr_rsp_valid, none_rsp_valid_r}));

  a_one_region : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({sel_port, sel_window, sel_route, sel_cq, sel_mr, sel_send_db, sel_recv_db, sel_none}));

  a_outputs_low_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> !(o_ctx_req_valid || o_ctx_wr_valid || o_wake_valid || o_credit_valid
                   || o_err_valid || o_msi_aw_valid || o_msi_w_valid));

endmodule
