// Context window, qp_modify and doorbells. One engine owns the register
// port's context cache port and runs one job at a time: a send or receive
// doorbell from firmware, or a qp_modify or context read command from the
// QP_CMD register. A locked job reads the context, checks it over two
// cycles, reserves CQEs through the CQ block when it needs them, and writes
// the context back within seven cycles of the response. Wake-ups, credit
// ACKs and error requests leave through their own queues after the lock is
// released, so the engine never waits on another unit while it holds a lock.
module tsh_regs_qp
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Firmware access: context window and both doorbell regions
  input logic i_window_valid,
  input logic i_send_db_valid,
  input logic i_recv_db_valid,
  input reg_req_t i_req,
  output logic o_rsp_valid,
  output reg_rsp_t o_rsp,

  // CQ validity for the config check
  input cq_cfg_t [NUM_CQ-1:0] i_cq_cfg,

  // Context cache port
  output logic o_ctx_req_valid,
  input logic i_ctx_req_ready,
  output ctx_req_t o_ctx_req,
  input logic i_ctx_rsp_valid,
  input ctx_t i_ctx_rsp_data,
  output logic o_ctx_wr_valid,
  input logic i_ctx_wr_ready,
  output ctx_wr_t o_ctx_wr,

  // CQE reservations
  output logic o_rsv_hold,
  output logic o_rsv_valid,
  input logic i_rsv_ready,
  output rsv_req_t o_rsv,
  input logic i_rsv_done,
  input logic i_rsv_ok,

  // Scheduler wake-up, credit ACK request, error request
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

  // Status and events
  output logic o_modify_busy,
  output logic o_db_ignored,
  output logic o_db_refused
);

  localparam int EVENT_FIFO_DEPTH = 4;
  localparam int EVENT_COUNT_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam int SQ_DELTA_W = SQ_IDX_W + 1;
  localparam int RQ_SUM_W = RQ_CNT_W + 1;

  // The sender compares its started count with the credit limit in 12-bit
  // serial order, so we refuse a post that would leave more than half the
  // count range outstanding, which would read there as no credit at all.
  localparam int RQ_OUTSTANDING_MAX = (1 << (RQ_CNT_W - 1)) - 1;

  typedef enum logic [1:0] {
    JOB_SEND_DB = 2'd0,
    JOB_RECV_DB = 2'd1,
    JOB_MODIFY = 2'd2,
    JOB_READ = 2'd3
  } job_e;

  typedef enum logic [3:0] {
    S_IDLE = 4'd0,
    S_REQ = 4'd1,
    S_RSP = 4'd2,
    S_EVAL = 4'd3,
    S_CHECK = 4'd4,
    S_TAKE = 4'd5,
    S_TAKE_WAIT = 4'd6,
    S_WRITE = 4'd7,
    S_REL_RECV = 4'd8,
    S_REL_RECV_WAIT = 4'd9,
    S_REL_SEND = 4'd10,
    S_REL_SEND_WAIT = 4'd11,
    S_FINISH = 4'd12
  } state_e;

  // Transition classes of a modify
  typedef enum logic [2:0] {
    MOVE_BAD = 3'd0,
    MOVE_OPEN = 3'd1,
    MOVE_STEP = 3'd2,
    MOVE_ERROR = 3'd3,
    MOVE_RESET = 3'd4
  } move_e;

  // Doorbell outcomes
  typedef enum logic [1:0] {
    DB_DONE = 2'd0,
    DB_IGNORED = 2'd1,
    DB_REFUSED = 2'd2
  } db_result_e;

  // Context window. The engine checks QP_CFG0 and QP_CFG1 itself.
  logic [1:0][31:0] stage_cfg_r;
  logic cmd_pending_r;
  logic cmd_modify_r;
  logic [QP_W-1:0] cmd_qp_r;
  qp_state_e cmd_state_r;
  logic cmd_busy_r;
  logic fw_pending_r;
  reg_req_t fw_req_r;
  logic fw_send_db_r;
  logic fw_is_db;
  ctx_t open_ctx;

  // Engine
  state_e state_r;
  state_e state_nxt;
  job_e job_r;
  logic [QP_W-1:0] job_qp_r;
  logic [SQ_IDX_W-1:0] job_value_r;
  ctx_t ctx_r;
  ctx_mask_t mask_r;
  logic start_cmd;
  logic start_db;
  logic [SQ_IDX_W-1:0] sq_delta_r;
  logic [SQ_DELTA_W-1:0] sq_limit_r;
  logic [RQ_CNT_W-1:0] rq_count;
  logic [RQ_SUM_W-1:0] rq_sum_r;
  logic rq_over;
  logic [RQ_CNT_W-1:0] rq_outstanding;
  logic state_ok_r;
  move_e move_r;
  logic config_ok_r;
  logic [RQ_CNT_W-1:0] rel_recv_base_r;
  logic rel_recv_extra_r;
  logic [CQ_IDX_W-1:0] rel_recv_r;
  logic [CQ_IDX_W-1:0] rel_send_r;
  logic [CQ_W-1:0] rel_recv_cq_r;
  logic [CQ_W-1:0] rel_send_cq_r;
  rsv_req_t take_r;
  logic check_take;
  rsv_req_t check_take_req;
  db_result_e db_result_r;
  modify_status_e result_r;
  logic wake_flag_r;
  logic credit_flag_r;
  logic error_flag_r;
  logic release_flag_r;
  logic wr_fire;
  logic db_rsp_valid_r;
  logic ignored_r;
  logic refused_r;

  // Event queues
  logic err_valid_r;
  err_req_t err_r;
  logic err_wait_r;
  logic err_wait_match;
  logic wake_push;
  logic wake_push_ready;
  logic credit_push;
  logic credit_push_ready;
  logic [EVENT_COUNT_W-1:0] wake_count;
  logic [EVENT_COUNT_W-1:0] credit_count;

  tsh_regs_window u_window (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_window_valid  (i_window_valid),
    .i_send_db_valid (i_send_db_valid),
    .i_recv_db_valid (i_recv_db_valid),
    .i_req           (i_req),
    .o_rsp_valid     (o_rsp_valid),
    .o_rsp           (o_rsp),
    .i_modify_running((state_r != S_IDLE) && (job_r == JOB_MODIFY)),
    .i_start_cmd     (start_cmd),
    .i_finish        (state_r == S_FINISH && (job_r == JOB_MODIFY || job_r == JOB_READ) && !error_flag_r),
    .i_result        (result_r),
    .i_err_done      (i_err_done),
    .i_db_rsp_valid  (db_rsp_valid_r),
    .i_db_refused    (db_result_r == DB_REFUSED),
    .i_ctx_read_valid(state_r == S_RSP && i_ctx_rsp_valid && job_r == JOB_READ),
    .i_ctx_rsp_data  (i_ctx_rsp_data),
    .o_fw_pending    (fw_pending_r),
    .o_fw_req        (fw_req_r),
    .o_fw_send_db    (fw_send_db_r),
    .o_fw_is_db      (fw_is_db),
    .o_cmd_pending   (cmd_pending_r),
    .o_cmd_modify    (cmd_modify_r),
    .o_cmd_qp        (cmd_qp_r),
    .o_cmd_state     (cmd_state_r),
    .o_cmd_busy      (cmd_busy_r),
    .o_stage_check   (stage_cfg_r),
    .o_open_ctx      (open_ctx)
  );

  // Engine start: a queued command goes before a doorbell. A doorbell starts
  // only with room in its event queue, reserved here before the lock.
  assign start_cmd = (state_r == S_IDLE) && cmd_pending_r;
  assign start_db = (state_r == S_IDLE) && !cmd_pending_r && fw_pending_r && fw_is_db
                 && fw_req_r.write && !db_rsp_valid_r
                 && (fw_send_db_r ? (wake_count < EVENT_COUNT_W'(EVENT_FIFO_DEPTH))
                                   : (credit_count < EVENT_COUNT_W'(EVENT_FIFO_DEPTH)));
  assign rq_count = job_value_r[RQ_CNT_W-1:0];
  assign rq_outstanding = ctx_r.db.rq_posted - ctx_r.resp.rq_consumed;
  assign rq_over = (rq_sum_r > RQ_SUM_W'(RQ_OUTSTANDING_MAX));

  // Whether the check cycle reserves CQEs, and how many on which CQ
  always_comb begin
    check_take = 1'b0;
    check_take_req.op = RSV_TAKE;
    check_take_req.cq = ctx_r.cfg.send_cq;
    check_take_req.count = sq_delta_r;
    case (job_r)
      JOB_SEND_DB: begin
        check_take = state_ok_r && (SQ_DELTA_W'(sq_delta_r) <= sq_limit_r) && (sq_delta_r != '0);
      end
      JOB_RECV_DB: begin
        check_take = state_ok_r && !rq_over && (rq_count != '0);
        check_take_req.cq = ctx_r.cfg.recv_cq;
        check_take_req.count = CQ_IDX_W'(rq_count);
      end
      JOB_MODIFY: begin
        check_take = (move_r == MOVE_OPEN) && config_ok_r;
        check_take_req.cq = stage_cfg_r[0][23:20];
        check_take_req.count = CQ_IDX_W'(1);
      end
      default: ;
    endcase
  end
  assign wr_fire = o_ctx_wr_valid && i_ctx_wr_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (start_cmd || start_db) begin
          state_nxt = S_REQ;
        end
      end
      S_REQ: begin
        if (i_ctx_req_ready) begin
          state_nxt = S_RSP;
        end
      end
      S_RSP: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = (job_r == JOB_READ) ? S_FINISH : S_EVAL;
        end
      end
      S_EVAL: state_nxt = S_CHECK;
      S_CHECK: state_nxt = check_take ? S_TAKE : S_WRITE;
      S_TAKE: begin
        if (i_rsv_ready) begin
          state_nxt = S_TAKE_WAIT;
        end
      end
      S_TAKE_WAIT: begin
        if (i_rsv_done) begin
          state_nxt = S_WRITE;
        end
      end
      S_WRITE: begin
        if (wr_fire) begin
          state_nxt = release_flag_r ? S_REL_RECV : S_FINISH;
        end
      end
      S_REL_RECV: begin
        if (rel_recv_r == '0) begin
          state_nxt = S_REL_SEND;
        end else if (i_rsv_ready) begin
          state_nxt = S_REL_RECV_WAIT;
        end
      end
      S_REL_RECV_WAIT: begin
        if (i_rsv_done) begin
          state_nxt = S_REL_SEND;
        end
      end
      S_REL_SEND: begin
        if (rel_send_r == '0) begin
          state_nxt = S_FINISH;
        end else if (i_rsv_ready) begin
          state_nxt = S_REL_SEND_WAIT;
        end
      end
      S_REL_SEND_WAIT: begin
        if (i_rsv_done) begin
          state_nxt = S_FINISH;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      job_r <= JOB_SEND_DB;
      db_rsp_valid_r <= 1'b0;
      ignored_r <= 1'b0;
      refused_r <= 1'b0;
      err_valid_r <= 1'b0;
      err_wait_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (start_cmd) begin
        job_r <= cmd_modify_r ? JOB_MODIFY : JOB_READ;
      end else if (start_db) begin
        job_r <= fw_send_db_r ? JOB_SEND_DB : JOB_RECV_DB;
      end
      db_rsp_valid_r <= (state_r == S_FINISH)
                     && (job_r == JOB_SEND_DB || job_r == JOB_RECV_DB);
      ignored_r <= (state_r == S_FINISH) && (job_r == JOB_SEND_DB || job_r == JOB_RECV_DB)
                && (db_result_r == DB_IGNORED);
      refused_r <= (state_r == S_FINISH) && (job_r == JOB_SEND_DB || job_r == JOB_RECV_DB)
                && (db_result_r == DB_REFUSED);
      if (wr_fire && error_flag_r) begin
        err_valid_r <= 1'b1;
      end else if (i_err_ready) begin
        err_valid_r <= 1'b0;
      end
      if (wr_fire && error_flag_r) begin
        err_wait_r <= 1'b1;
      end else if (i_err_done) begin
        err_wait_r <= 1'b0;
      end
    end
  end

  // A doorbell that the port accepts after a move to ERROR is ignored, also
  // while the path manager has yet to write the state
  assign err_wait_match = err_wait_r && (err_r.qp == job_qp_r);

  // Engine data path
  always_ff @(posedge i_clk) begin
    if (start_cmd) begin
      job_qp_r <= cmd_qp_r;
      job_value_r <= '0;
    end else if (start_db) begin
      job_qp_r <= fw_req_r.addr[QP_W+1:2];
      job_value_r <= fw_req_r.wdata[SQ_IDX_W-1:0];
    end

    case (state_r)
      S_IDLE: begin
        mask_r <= '0;
        take_r <= '0;
        db_result_r <= DB_DONE;
        result_r <= MOD_OK;
        wake_flag_r <= 1'b0;
        credit_flag_r <= 1'b0;
        error_flag_r <= 1'b0;
        release_flag_r <= 1'b0;
      end

      S_RSP: begin
        if (i_ctx_rsp_valid) begin
          ctx_r <= i_ctx_rsp_data;
        end
      end

      // First check cycle: differences and the transition class
      S_EVAL: begin
        sq_delta_r <= job_value_r - ctx_r.db.sq_pi;
        sq_limit_r <= SQ_DELTA_W'(1) << ctx_r.cfg.sq_log_size;
        rq_sum_r <= RQ_SUM_W'(rq_outstanding) + RQ_SUM_W'(rq_count);
        rel_recv_base_r <= rq_outstanding;
        rel_recv_extra_r <= ctx_r.db.err_cqe_reserved && !ctx_r.cmpl.err_cqe_used;
        rel_send_r <= ctx_r.db.sq_pi - ctx_r.inflight.sq_done;
        rel_recv_cq_r <= ctx_r.cfg.recv_cq;
        rel_send_cq_r <= ctx_r.cfg.send_cq;
        if (job_r == JOB_SEND_DB) begin
          state_ok_r <= (ctx_r.db.state == QPS_RTS) && !err_wait_match;
        end else begin
          state_ok_r <= ((ctx_r.db.state == QPS_INIT) || (ctx_r.db.state == QPS_RTR)
                     || (ctx_r.db.state == QPS_RTS)) && !err_wait_match;
        end
        move_r <= MOVE_BAD;
        case (ctx_r.db.state)
          QPS_RESET: begin
            if (cmd_state_r == QPS_INIT || cmd_state_r == QPS_RTR || cmd_state_r == QPS_RTS) begin
              move_r <= MOVE_OPEN;
            end
          end
          QPS_INIT, QPS_RTR, QPS_RTS: begin
            if (cmd_state_r == QPS_ERROR) begin
              move_r <= MOVE_ERROR;
            end else if ((ctx_r.db.state == QPS_INIT && cmd_state_r == QPS_RTR)
                      || (ctx_r.db.state == QPS_RTR && cmd_state_r == QPS_RTS)) begin
              move_r <= MOVE_STEP;
            end
          end
          QPS_ERROR: begin
            if (cmd_state_r == QPS_ERROR) begin
              move_r <= MOVE_ERROR;
            end else if (cmd_state_r == QPS_RESET) begin
              move_r <= MOVE_RESET;
            end
          end
          default: ;
        endcase
        config_ok_r <= (stage_cfg_r[0][1:0] != 2'd3) && (stage_cfg_r[0][15:12] != 4'd0)
                    && (stage_cfg_r[1][27:16] != 12'd0)
                    && i_cq_cfg[stage_cfg_r[0][19:16]].valid
                    && i_cq_cfg[stage_cfg_r[0][23:20]].valid;
      end

      // Second check cycle: decide, and either write back or reserve first
      S_CHECK: begin
        rel_recv_r <= CQ_IDX_W'(rel_recv_base_r) + CQ_IDX_W'(rel_recv_extra_r);
        if (check_take) begin
          take_r <= check_take_req;
        end
        case (job_r)
          JOB_SEND_DB: begin
            if (!state_ok_r) begin
              db_result_r <= DB_IGNORED;
            end else if (SQ_DELTA_W'(sq_delta_r) > sq_limit_r) begin
              db_result_r <= DB_REFUSED;
            end
          end
          JOB_RECV_DB: begin
            if (!state_ok_r) begin
              db_result_r <= DB_IGNORED;
            end else if (rq_over) begin
              db_result_r <= DB_REFUSED;
            end
          end
          default: begin
            case (move_r)
              MOVE_OPEN: begin
                if (!config_ok_r) begin
                  result_r <= MOD_BAD_CONFIG;
                end
              end
              MOVE_STEP: begin
                ctx_r.db.state <= cmd_state_r;
                mask_r <= CTX_MASK_DB;
              end
              MOVE_ERROR: begin
                error_flag_r <= 1'b1;
              end
              MOVE_RESET: begin
                // The scheduler lists drop an ERROR QP when they next reach
                // it, so RESET waits for that too. The RTO wheel is not waited
                // for, because its linked bits keep an old link from being
                // threaded twice.
                if (!ctx_r.cmpl.flush_done || (ctx_r.sched.list != 2'd0) || ctx_r.sched.slot_valid) begin
                  result_r <= MOD_FLUSH_PENDING;
                end else begin
                  ctx_r <= '0;
                  mask_r <= CTX_MASK_ALL;
                  release_flag_r <= 1'b1;
                end
              end
              default: result_r <= MOD_BAD_STATE;
            endcase
          end
        endcase
      end

      // Reservation answered: apply the change or refuse
      S_TAKE_WAIT: begin
        if (i_rsv_done) begin
          if (!i_rsv_ok) begin
            db_result_r <= DB_REFUSED;
            result_r <= MOD_CQ_FULL;
          end else begin
            case (job_r)
              JOB_SEND_DB: begin
                ctx_r.db.sq_pi <= job_value_r;
                mask_r <= CTX_MASK_DB;
                wake_flag_r <= 1'b1;
              end
              JOB_RECV_DB: begin
                ctx_r.db.rq_posted <= ctx_r.db.rq_posted + rq_count;
                mask_r <= CTX_MASK_DB;
                credit_flag_r <= 1'b1;
              end
              default: begin
                ctx_r <= open_ctx;
                mask_r <= CTX_MASK_ALL;
              end
            endcase
          end
        end
      end

      default: ;
    endcase

    if (wr_fire && error_flag_r) begin
      err_r.qp <= job_qp_r;
      err_r.status <= ST_FIRMWARE;
      err_r.has_idx <= 1'b0;
      err_r.sq_idx <= '0;
      err_r.resend <= 1'b0;
      err_r.psn <= '0;
    end
  end

  // Context port
  assign o_ctx_req_valid = (state_r == S_REQ);
  assign o_ctx_req.qp = job_qp_r;
  assign o_ctx_req.lock = (job_r != JOB_READ);
  assign o_ctx_wr_valid = (state_r == S_WRITE);
  assign o_ctx_wr.qp = job_qp_r;
  assign o_ctx_wr.mask = mask_r;
  assign o_ctx_wr.data = ctx_r;

  // Reservations
  assign o_rsv_hold = (state_r == S_REQ) || (state_r == S_RSP) || (state_r == S_EVAL)
                   || (state_r == S_CHECK) || (state_r == S_TAKE) || (state_r == S_TAKE_WAIT);
  always_comb begin
    o_rsv_valid = 1'b0;
    o_rsv = take_r;
    case (state_r)
      S_TAKE: o_rsv_valid = 1'b1;
      S_REL_RECV: begin
        o_rsv_valid = (rel_recv_r != '0);
        o_rsv.op = RSV_RELEASE;
        o_rsv.cq = rel_recv_cq_r;
        o_rsv.count = rel_recv_r;
      end
      S_REL_SEND: begin
        o_rsv_valid = (rel_send_r != '0);
        o_rsv.op = RSV_RELEASE;
        o_rsv.cq = rel_send_cq_r;
        o_rsv.count = rel_send_r;
      end
      default: ;
    endcase
  end

  // Event queues, pushed once the context is written back
  assign wake_push = wr_fire && wake_flag_r;
  assign credit_push = wr_fire && credit_flag_r;

  tsh_fifo #(
    .WIDTH(QP_W),
    .DEPTH(EVENT_FIFO_DEPTH)
  ) u_wake_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(wake_push),
    .o_push_ready(wake_push_ready),
    .i_push_data(job_qp_r),
    .o_pop_valid(o_wake_valid),
    .i_pop_ready(i_wake_ready),
    .o_pop_data(o_wake_qp),
    .o_count(wake_count)
  );

  tsh_fifo #(
    .WIDTH(QP_W),
    .DEPTH(EVENT_FIFO_DEPTH)
  ) u_credit_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(credit_push),
    .o_push_ready(credit_push_ready),
    .i_push_data(job_qp_r),
    .o_pop_valid(o_credit_valid),
    .i_pop_ready(i_credit_ready),
    .o_pop_data(o_credit_qp),
    .o_count(credit_count)
  );

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_modify_busy = cmd_busy_r;
  assign o_db_ignored = ignored_r;
  assign o_db_refused = refused_r;

  // Assertions
  logic [3:0] lock_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_cycles_r <= '0;
    end else if (state_r == S_RSP && i_ctx_rsp_valid && job_r != JOB_READ) begin
      lock_cycles_r <= 4'd1;
    end else if (lock_cycles_r != '0 && !wr_fire) begin
      lock_cycles_r <= lock_cycles_r + 4'd1;
    end else if (wr_fire) begin
      lock_cycles_r <= '0;
    end
  end

  a_write_back_in_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lock_cycles_r != '0) |-> (lock_cycles_r <= 4'd7) || o_ctx_wr_valid);

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_err_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_err_valid && !i_err_ready) |=> (o_err_valid && $stable(o_err)));

  a_err_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_done |-> (err_wait_r && !err_valid_r));

  a_wake_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wake_push |-> wake_push_ready);

  a_credit_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_push |-> credit_push_ready);

  a_no_stray_response : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == S_RSP));

  a_mask_only_after_lock : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_wr_valid |-> (job_r != JOB_READ));

endmodule
