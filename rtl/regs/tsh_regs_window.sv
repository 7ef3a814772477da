// Context window of the register port: the firmware request register, the
// staging registers, QP_CMD and its status, and the read-back of a context.
// The engine in tsh_regs_qp takes commands and doorbells from here and
// reports back when a command finishes.
module tsh_regs_window
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  input  logic                           i_window_valid,
  input  logic                           i_send_db_valid,
  input  logic                           i_recv_db_valid,
  input  reg_req_t                       i_req,
  output logic                           o_rsp_valid,
  output reg_rsp_t                       o_rsp,

  input  logic                           i_modify_running,
  input  logic                           i_start_cmd,
  input  logic                           i_finish,
  input  modify_status_e                 i_result,
  input  logic                           i_err_done,
  input  logic                           i_db_rsp_valid,
  input  logic                           i_db_refused,
  input  logic                           i_ctx_read_valid,
  input  ctx_t                           i_ctx_rsp_data,

  output logic                           o_fw_pending,
  output reg_req_t                       o_fw_req,
  output logic                           o_fw_send_db,
  output logic                           o_fw_is_db,
  output logic                           o_cmd_pending,
  output logic                           o_cmd_modify,
  output logic [QP_W-1:0]                o_cmd_qp,
  output qp_state_e                      o_cmd_state,
  output logic                           o_cmd_busy,
  output logic [1:0][31:0]               o_stage_check,
  output ctx_t                           o_open_ctx
);

  // Staging registers and command state
  logic [NUM_STAGE_CFG-1:0][31:0] stage_cfg_r;
  logic [PSN_W-1:0] sq_psn_r;
  logic [PSN_W-1:0] rq_psn_r;
  logic [15:0] rate_r;
  logic cmd_pending_r;
  logic cmd_modify_r;
  logic [QP_W-1:0] cmd_qp_r;
  qp_state_e cmd_state_r;
  logic cmd_busy_r;
  modify_status_e cmd_status_r;
  ctx_t ctx_read_r;

  // Firmware request held until served
  logic fw_pending_r;
  reg_req_t fw_req_r;
  logic fw_window_r;
  logic fw_send_db_r;
  logic fw_recv_db_r;
  logic [11:0] fw_offset;
  logic fw_is_db;
  logic fw_serve_window;
  logic stage_hit;
  logic [2:0] stage_idx;
  logic ctx_read_hit;
  logic [4:0] ctx_read_idx;
  logic staging_in_use;
  logic window_rsp_valid_r;
  reg_rsp_t window_rsp_r;
  reg_rsp_t window_rsp;
  logic cmd_write;
  logic cmd_accept;
  logic db_rsp_err_r;
  ctx_t open_ctx;

  // Window decode
  assign fw_offset = {fw_req_r.addr[11:2], 2'b00};
  assign fw_is_db = fw_send_db_r || fw_recv_db_r;
  assign stage_hit = (fw_offset < QPW_SQ_PSN);
  assign stage_idx = fw_offset[4:2];
  assign ctx_read_hit = (fw_offset[11:7] == QPW_CTX_READ_BASE[11:7])
                     && (fw_offset[6:2] < 5'(CTX_WORDS));
  assign ctx_read_idx = fw_offset[6:2];

  // Staging writes wait while a modify command still has to read them
  assign staging_in_use = cmd_pending_r || i_modify_running;
  assign fw_serve_window = fw_pending_r
                        && ((fw_is_db && !fw_req_r.write)
                            || (fw_window_r
                                && !(fw_req_r.write && staging_in_use
                                     && (stage_hit || fw_offset == QPW_SQ_PSN
                                         || fw_offset == QPW_RQ_PSN || fw_offset == QPW_RATE))));
  assign cmd_write = fw_serve_window && fw_req_r.write && (fw_offset == QPW_CMD);
  assign cmd_accept = cmd_write && !cmd_busy_r
                   && (fw_req_r.wdata[15:CMD_QP_HI_LO] == '0);

  // Doorbells read as zero
  always_comb begin
    window_rsp = '0;
    if (fw_is_db) begin
      window_rsp = '0;
    end else if (fw_req_r.write) begin
      if (stage_hit || ctx_read_hit) begin
        window_rsp.err = 1'b0;
      end else begin
        case (fw_offset)
          QPW_SQ_PSN, QPW_RQ_PSN, QPW_RATE, QPW_CMD, QPW_CMD_STATUS: window_rsp.err = 1'b0;
          default: window_rsp.err = 1'b1;
        endcase
      end
    end else if (stage_hit) begin
      window_rsp.rdata = stage_cfg_r[stage_idx];
    end else if (ctx_read_hit) begin
      for (int w = 0; w < CTX_WORDS; w++) begin
        if (ctx_read_idx == 5'(w)) begin
          window_rsp.rdata = ctx_read_r[32*w+:32];
        end
      end
    end else begin
      case (fw_offset)
        QPW_SQ_PSN: window_rsp.rdata = 32'(sq_psn_r);
        QPW_RQ_PSN: window_rsp.rdata = 32'(rq_psn_r);
        QPW_RATE: window_rsp.rdata = 32'(rate_r);
        QPW_CMD_STATUS: window_rsp.rdata = 32'({cmd_status_r, 3'b0, cmd_busy_r});
        default: window_rsp.rdata = '0;
      endcase
    end
  end

  // Firmware request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fw_pending_r <= 1'b0;
      window_rsp_valid_r <= 1'b0;
    end else begin
      if (i_window_valid || i_send_db_valid || i_recv_db_valid) begin
        fw_pending_r <= 1'b1;
      end else if (fw_serve_window || i_db_rsp_valid) begin
        fw_pending_r <= 1'b0;
      end
      window_rsp_valid_r <= fw_serve_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_valid || i_send_db_valid || i_recv_db_valid) begin
      fw_req_r <= i_req;
      fw_window_r <= i_window_valid;
      fw_send_db_r <= i_send_db_valid;
      fw_recv_db_r <= i_recv_db_valid;
    end
    if (fw_serve_window) begin
      window_rsp_r <= window_rsp;
    end
  end

  // Staging registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_cfg_r <= '0;
      sq_psn_r <= '0;
      rq_psn_r <= '0;
      rate_r <= '0;
    end else if (fw_serve_window && fw_req_r.write) begin
      if (stage_hit) begin
        stage_cfg_r[stage_idx] <= fw_req_r.wdata & STAGE_CFG_MASK[stage_idx];
      end
      case (fw_offset)
        QPW_SQ_PSN: sq_psn_r <= fw_req_r.wdata[PSN_W-1:0];
        QPW_RQ_PSN: rq_psn_r <= fw_req_r.wdata[PSN_W-1:0];
        QPW_RATE: rate_r <= fw_req_r.wdata[15:0];
        default: ;
      endcase
    end
  end

  // Command register. A command while one runs leaves the running one alone
  // and reports MOD_BUSY at once; the running one's status replaces it when
  // it finishes, which for a move to ERROR is when the path manager has
  // written the state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pending_r <= 1'b0;
      cmd_busy_r <= 1'b0;
      cmd_status_r <= MOD_OK;
      cmd_modify_r <= 1'b0;
      cmd_qp_r <= '0;
      cmd_state_r <= QPS_RESET;
    end else begin
      if (cmd_accept) begin
        cmd_pending_r <= 1'b1;
        cmd_busy_r <= 1'b1;
        cmd_modify_r <= fw_req_r.wdata[CMD_MODIFY_BIT];
        cmd_qp_r <= fw_req_r.wdata[QP_W-1:0];
        cmd_state_r <= qp_state_e'(fw_req_r.wdata[CMD_STATE_LO+:3]);
      end else if (cmd_write) begin
        cmd_status_r <= cmd_busy_r ? MOD_BUSY : MOD_BAD_QP;
      end
      if (i_start_cmd) begin
        cmd_pending_r <= 1'b0;
      end
      if (i_finish) begin
        cmd_status_r <= i_result;
        cmd_busy_r <= 1'b0;
      end
      if (i_err_done) begin
        cmd_status_r <= MOD_OK;
        cmd_busy_r <= 1'b0;
      end
    end
  end

  // Context of a QP leaving RESET, built from the staging registers
  always_comb begin
    open_ctx = '0;
    open_ctx.cfg.mtu = mtu_e'(stage_cfg_r[0][1:0]);
    open_ctx.cfg.gbn = stage_cfg_r[0][2];
    open_ctx.cfg.ipv6 = stage_cfg_r[0][3];
    open_ctx.cfg.prio = stage_cfg_r[0][6:4];
    open_ctx.cfg.retry_limit = stage_cfg_r[0][9:7];
    open_ctx.cfg.path_count_m1 = stage_cfg_r[0][11:10];
    open_ctx.cfg.sq_log_size = stage_cfg_r[0][15:12];
    open_ctx.cfg.send_cq = stage_cfg_r[0][19:16];
    open_ctx.cfg.recv_cq = stage_cfg_r[0][23:20];
    open_ctx.cfg.dest_qp = stage_cfg_r[1][15:0];
    open_ctx.cfg.rto_us = stage_cfg_r[1][27:16];
    open_ctx.cfg.sq_base = {stage_cfg_r[3][3:0], stage_cfg_r[2]};
    for (int p = 0; p < NUM_PATH; p++) begin
      open_ctx.cfg.paths[p].sport = stage_cfg_r[4+p][15:0];
      open_ctx.cfg.paths[p].route = stage_cfg_r[4+p][19:16];
    end
    open_ctx.db.state = cmd_state_r;
    open_ctx.db.err_cqe_reserved = 1'b1;
    open_ctx.sched.next_psn = sq_psn_r;
    open_ctx.retx.acked_psn = sq_psn_r;
    open_ctx.resp.epsn = rq_psn_r;
    open_ctx.cmpl.ack_psn = rq_psn_r;
    open_ctx.ack.ack_psn_sent = rq_psn_r;
    open_ctx.path.rate = rate_r;
    open_ctx.path.path_idx = '0;
  end


  // Context read back by a read command
  always_ff @(posedge i_clk) begin
    if (i_ctx_read_valid) begin
      ctx_read_r <= i_ctx_rsp_data;
    end
  end

  // Responses: window accesses one cycle after service, doorbells after the engine
  always_ff @(posedge i_clk) begin
    db_rsp_err_r <= i_db_refused;
  end

  always_comb begin
    o_rsp_valid = window_rsp_valid_r || i_db_rsp_valid;
    o_rsp = '0;
    if (window_rsp_valid_r) begin
      o_rsp = window_rsp_r;
    end else if (i_db_rsp_valid) begin
      o_rsp.err = db_rsp_err_r;
    end
  end

  // Outputs
  assign o_fw_pending  = fw_pending_r;
  assign o_fw_req      = fw_req_r;
  assign o_fw_send_db  = fw_send_db_r;
  assign o_fw_is_db    = fw_is_db;
  assign o_cmd_pending = cmd_pending_r;
  assign o_cmd_modify  = cmd_modify_r;
  assign o_cmd_qp      = cmd_qp_r;
  assign o_cmd_state   = cmd_state_r;
  assign o_cmd_busy    = cmd_busy_r;
  assign o_stage_check = stage_cfg_r[1:0];
  assign o_open_ctx    = open_ctx;

  // Assertions
  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_window_valid, i_send_db_valid, i_recv_db_valid}
  ));

endmodule
