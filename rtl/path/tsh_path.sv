// Path manager and rate control. Error requests from every unit (round
// robin) and path events from the retransmit manager are locked operations
// on the QP's state byte and path fields. A QP that enters ERROR here gets
// one flush request, forked to every flush consumer and held until each has
// taken it. Path events migrate a QP at the retry limit, send it to ERROR
// when every path has failed, and run its AIMD rate. Events that cannot
// migrate go on while a flush is held, and a firmware move waits for the
// retransmit manager to apply the ACKs that arrived before it.
module tsh_path
  import tsh_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  port_cfg_t                       i_cfg,
  input  logic [TIME_W-1:0]               i_time,

  input  logic [NUM_ERR_SRC-1:0]          i_err_valid,
  output logic [NUM_ERR_SRC-1:0]          o_err_ready,
  input  err_req_t [NUM_ERR_SRC-1:0]      i_err,
  output logic                            o_regs_err_done,
  input  logic                            i_event_valid,
  output logic                            o_event_ready,
  input  path_event_t                     i_event,

  output logic                            o_ctx_req_valid,
  input  logic                            i_ctx_req_ready,
  output ctx_req_t                        o_ctx_req,
  input  logic                            i_ctx_rsp_valid,
  input  ctx_t                            i_ctx_rsp_data,
  output logic                            o_ctx_wr_valid,
  input  logic                            i_ctx_wr_ready,
  output ctx_wr_t                         o_ctx_wr,

  output logic [NUM_FLUSH_DST-1:0]        o_flush_valid,
  input  logic [NUM_FLUSH_DST-1:0]        i_flush_ready,
  output err_req_t                        o_flush,
  output logic                            o_migrate_done,
  output logic                            o_fence_valid,
  input  logic                            i_fence_done,
  output cnt_vec_t                        o_cnt,
  output logic                            o_idle
);

  localparam int SRC_W = $clog2(NUM_ERR_SRC);
  localparam int LOCK_LIMIT = 8;
  localparam int STAMP_W = 12;
  localparam int FENCE_DELAY = 16;

  // Only the byte that holds the QP state is written in the doorbell group.
  localparam ctx_mask_t STATE_MASK = ctx_mask_t'(1) << CTX_DB_LO;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQ,
    ST_WAIT,
    ST_WRITE
  } fsm_e;

  fsm_e              state_r;
  fsm_e              state_nxt;
  logic              op_is_err_r;
  logic              op_from_regs_r;
  err_req_t          op_err_r;
  path_event_t       op_event_r;
  logic [QP_W-1:0]   op_qp_r;
  logic [3:0]        lock_age_r;

  ctx_wr_t           wr_r;
  logic              flush_r;
  logic              flush_tx_only_r;
  err_req_t          flush_data_r;
  logic              cnt_error_r;
  logic              cnt_migration_r;
  logic              cnt_covered_r;
  logic              retry_event_r;
  logic              migrate_done_r;
  logic              regs_err_done_r;
  cnt_vec_t          cnt_r;
  logic              run_r;

  // Flush fork
  logic [NUM_FLUSH_DST-1:0] pending_r;
  err_req_t          pending_data_r;
  logic              fork_free;

  // Request holds
  logic [NUM_ERR_SRC-1:0] err_held_r;
  err_req_t [NUM_ERR_SRC-1:0] err_held_data_r;
  logic [NUM_ERR_SRC-1:0] err_valid;
  logic [NUM_ERR_SRC-1:0] err_eligible;
  err_req_t [NUM_ERR_SRC-1:0] err_data;
  logic [NUM_ERR_SRC-1:0] err_take;
  logic              event_held_r;
  path_event_t       event_held_data_r;
  logic              event_valid;
  path_event_t       event_data;

  // Round-robin pick over the error sources
  logic [SRC_W-1:0]  rr_r;
  logic              err_any;
  logic [SRC_W-1:0]  err_pick;
  err_req_t          err_sel;
  logic              take_err;
  logic              take_event;
  logic              req_fire;
  logic              wr_fire;
  logic [STAMP_W-1:0] now_stamp;

  // a is at least b later in 12-bit serial time
  function automatic logic elapsed12(input logic [STAMP_W-1:0] now, input logic [STAMP_W-1:0] last,
                                     input logic [STAMP_W-1:0] interval);
    logic [STAMP_W-1:0] since;
    since = now - last;
    return since >= interval;
  endfunction

  assign now_stamp = i_time[STAMP_W-1:0];

  // Run flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Every source and the event input have a one-entry hold, and a port is
  // ready whenever its hold is empty, so the readies come from flops. A
  // request that can be taken at once goes straight to the select.
  always_comb begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      o_err_ready[s] = run_r && !err_held_r[s];
      err_valid[s]   = err_held_r[s] || (i_err_valid[s] && o_err_ready[s]);
      err_data[s]    = err_held_r[s] ? err_held_data_r[s] : i_err[s];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      err_take[s] = take_err && (err_pick == SRC_W'(s));
    end
  end

  assign o_event_ready = run_r && !event_held_r;
  assign event_valid   = event_held_r || (i_event_valid && o_event_ready);
  assign event_data    = event_held_r ? event_held_data_r : i_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_held_r   <= '0;
      event_held_r <= 1'b0;
    end else begin
      err_held_r   <= err_valid & ~err_take;
      event_held_r <= event_valid && !take_event;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (!err_held_r[s]) begin
        err_held_data_r[s] <= i_err[s];
      end
    end
    if (!event_held_r) begin
      event_held_data_r <= i_event;
    end
  end

  // First requester at or after the pointer, else the first one at all
  always_comb begin
    logic             upper_any;
    logic [SRC_W-1:0] upper_pick;
    logic [SRC_W-1:0] lower_pick;
    err_any    = 1'b0;
    upper_any  = 1'b0;
    upper_pick = '0;
    lower_pick = '0;
    err_sel    = '0;
    for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
      if (err_eligible[s]) begin
        err_any    = 1'b1;
        lower_pick = SRC_W'(s);
        if (SRC_W'(s) >= rr_r) begin
          upper_any  = 1'b1;
          upper_pick = SRC_W'(s);
        end
      end
    end
    err_pick = upper_any ? upper_pick : lower_pick;
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      if (err_pick == SRC_W'(s)) begin
        err_sel = err_data[s];
      end
    end
  end

  assign fork_free  = (pending_r == '0);
  assign take_err   = (state_r == ST_IDLE) && run_r && fork_free && err_any;
  assign take_event = (state_r == ST_IDLE) && run_r && event_valid
                      && (fork_free ? !err_any : !event_data.retry_exceeded);

  // ACK fence of a firmware move. It starts FENCE_DELAY cycles after the
  // request is seen, so an ACK whose frame ended before the QP_CMD write has
  // passed the receive parser's verdict by then.
  logic [$clog2(FENCE_DELAY+1)-1:0] fence_wait_r;
  logic              fence_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_wait_r <= '0;
      fence_ok_r   <= 1'b0;
    end else if (err_take[ERR_SRC_REGS]) begin
      fence_wait_r <= '0;
      fence_ok_r   <= 1'b0;
    end else if (err_held_r[ERR_SRC_REGS] && !fence_ok_r) begin
      if (fence_wait_r != ($clog2(FENCE_DELAY+1))'(FENCE_DELAY)) begin
        fence_wait_r <= fence_wait_r + 1'b1;
      end else if (i_fence_done) begin
        fence_ok_r <= 1'b1;
      end
    end
  end

  assign o_fence_valid = err_held_r[ERR_SRC_REGS] && !fence_ok_r
                         && (fence_wait_r == ($clog2(FENCE_DELAY+1))'(FENCE_DELAY));

  always_comb begin
    err_eligible               = err_valid;
    err_eligible[ERR_SRC_REGS] = err_valid[ERR_SRC_REGS] && fence_ok_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (take_err) begin
      rr_r <= (err_pick == SRC_W'(NUM_ERR_SRC - 1)) ? '0 : err_pick + SRC_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_err) begin
      op_is_err_r    <= 1'b1;
      op_from_regs_r <= (err_pick == SRC_W'(ERR_SRC_REGS));
      op_err_r       <= err_sel;
      op_qp_r        <= err_sel.qp;
    end else if (take_event) begin
      op_is_err_r    <= 1'b0;
      op_from_regs_r <= 1'b0;
      op_event_r     <= event_data;
      op_qp_r        <= event_data.qp;
    end
  end

  // Lock sequence
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign wr_fire  = o_ctx_wr_valid && i_ctx_wr_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_err || take_event) begin
          state_nxt = ST_REQ;
        end
      end
      ST_REQ: begin
        if (req_fire) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = ST_WRITE;
        end
      end
      ST_WRITE: begin
        if (wr_fire) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_ctx_req_valid = (state_r == ST_REQ);
  assign o_ctx_req.qp    = op_qp_r;
  assign o_ctx_req.lock  = 1'b1;
  assign o_ctx_wr_valid  = (state_r == ST_WRITE);
  assign o_ctx_wr        = wr_r;

  // Rate ceilings, the QP_RATE of each QP. A word is read when the context
  // request is taken and written at the first RTS event after an open.
  logic        ceiling_write;
  logic [15:0] ceiling_rdata;
  logic [15:0] ceiling;

  assign ceiling       = i_ctx_rsp_data.path.ceiling_saved ? ceiling_rdata : i_ctx_rsp_data.path.rate;
  assign ceiling_write = (state_r == ST_WAIT) && i_ctx_rsp_valid && !op_is_err_r
                      && (i_ctx_rsp_data.db.state == QPS_RTS) && !i_ctx_rsp_data.path.ceiling_saved;

  tsh_ram_sp #(
    .WIDTH(16),
    .DEPTH(NUM_QP)
  ) u_ceilings (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (req_fire || ceiling_write)),
    .i_we   (ceiling_write),
    .i_addr (op_qp_r),
    .i_wdata(i_ctx_rsp_data.path.rate),
    .o_rdata(ceiling_rdata)
  );

  // Decision on the locked context
  ctx_t       new_ctx;
  ctx_mask_t  res_mask;
  logic       res_flush;
  logic       res_flush_tx_only;
  err_req_t   res_flush_data;
  logic       res_migration;
  logic       res_covered;

  always_comb begin
    ctx_t        c;
    logic        can_fail;
    logic [2:0]  tried_next;
    logic [16:0] raised;
    logic [15:0] cut;
    logic [15:0] floored;

    c              = i_ctx_rsp_data;
    new_ctx        = i_ctx_rsp_data;
    can_fail       = (c.db.state == QPS_INIT) || (c.db.state == QPS_RTR) || (c.db.state == QPS_RTS);
    res_mask       = '0;
    res_flush      = 1'b0;
    res_flush_tx_only = 1'b0;
    res_flush_data = '0;
    res_flush_data.qp = op_qp_r;
    res_migration  = 1'b0;
    res_covered    = 1'b0;
    tried_next     = c.path.paths_tried + 3'd1;
    raised         = {1'b0, c.path.rate} + {1'b0, i_cfg.aimd_inc_step};
    cut            = c.path.rate >> i_cfg.aimd_dec_shift;
    floored        = (cut < i_cfg.rate_min) ? i_cfg.rate_min : cut;

    // An error request on a QP that is already failing still sends the
    // transmit builder a flush, which releases its entry for the QP. A bad
    // resend holds no entry there, and one whose PSN the QP has seen
    // acknowledged was read after its WR completed, so it is only counted.
    if (op_is_err_r && op_err_r.resend && (!can_fail || psn_lt(op_err_r.psn, c.retx.acked_psn))) begin
      res_covered = can_fail;
    end else if (op_is_err_r) begin
      res_flush_tx_only = !can_fail;
      if (can_fail) begin
        new_ctx.db.state      = QPS_ERROR;
        res_mask              = STATE_MASK;
        res_flush             = 1'b1;
        res_flush_data.status = op_err_r.status;
        res_flush_data.has_idx = op_err_r.has_idx;
        res_flush_data.sq_idx = op_err_r.sq_idx;
      end
    end else if (c.db.state == QPS_RTS) begin
      res_mask = CTX_MASK_PATH;

      // Migration and exhaustion
      if (op_event_r.retry_exceeded) begin
        if (tried_next > {1'b0, c.cfg.path_count_m1}) begin
          new_ctx.db.state      = QPS_ERROR;
          new_ctx.path.paths_tried = '0;
          res_mask              = CTX_MASK_PATH | STATE_MASK;
          res_flush             = 1'b1;
          res_flush_data.status = ST_RETRY_EXCEEDED;
        end else begin
          new_ctx.path.paths_tried = tried_next;
          new_ctx.path.path_idx    = (c.path.path_idx == c.cfg.path_count_m1) ? '0 : c.path.path_idx + 1'b1;
          res_migration = 1'b1;
        end
      end
      if (op_event_r.progress) begin
        new_ctx.path.paths_tried = '0;
      end

      // AIMD on ACKs, never above the ceiling
      new_ctx.path.ceiling_saved = 1'b1;
      if (!op_event_r.retry_exceeded) begin
        if (op_event_r.ecn_echo) begin
          if (elapsed12(now_stamp, c.path.last_decrease, i_cfg.aimd_dec_interval)) begin
            new_ctx.path.rate          = (floored > ceiling) ? ceiling : floored;
            new_ctx.path.last_decrease = now_stamp;
          end
        end else if (elapsed12(now_stamp, c.path.last_increase, i_cfg.aimd_inc_interval)) begin
          new_ctx.path.rate          = (raised > {1'b0, ceiling}) ? ceiling : raised[15:0];
          new_ctx.path.last_increase = now_stamp;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      wr_r.qp      <= op_qp_r;
      wr_r.mask    <= res_mask;
      wr_r.data    <= new_ctx;
      flush_data_r <= res_flush_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r         <= 1'b0;
      flush_tx_only_r <= 1'b0;
      cnt_error_r     <= 1'b0;
      cnt_migration_r <= 1'b0;
      cnt_covered_r   <= 1'b0;
      retry_event_r   <= 1'b0;
    end else if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      flush_r         <= res_flush;
      flush_tx_only_r <= res_flush_tx_only;
      cnt_error_r     <= res_flush;
      cnt_migration_r <= res_migration;
      cnt_covered_r   <= res_covered;
      retry_event_r   <= !op_is_err_r && op_event_r.retry_exceeded;
    end
  end

  // Every retry-limit event is answered in the cycle after the cache takes
  // its write, so the resend that the retransmit manager holds back reads the
  // new path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      migrate_done_r <= 1'b0;
    end else begin
      migrate_done_r <= wr_fire && retry_event_r;
    end
  end

  assign o_migrate_done = migrate_done_r;

  // A firmware move to ERROR is reported done in the cycle after its write is
  // taken, so every unit already reads ERROR and the flush has started when
  // the command shows done. The hold can take the request long before that,
  // while the fork still waits on the flush of another QP.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      regs_err_done_r <= 1'b0;
    end else begin
      regs_err_done_r <= wr_fire && op_is_err_r && op_from_regs_r;
    end
  end

  assign o_regs_err_done = regs_err_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_age_r <= '0;
    end else if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      lock_age_r <= 4'd1;
    end else if (state_r == ST_WRITE) begin
      lock_age_r <= lock_age_r + 4'd1;
    end
  end

  // Flush fork: each destination takes the request on its own handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else if (wr_fire && flush_r) begin
      pending_r <= '1;
    end else if (wr_fire && flush_tx_only_r) begin
      pending_r <= NUM_FLUSH_DST'(1) << FLUSH_DST_TX;
    end else begin
      pending_r <= pending_r & ~i_flush_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire && (flush_r || flush_tx_only_r)) begin
      pending_data_r <= flush_data_r;
    end
  end

  assign o_flush_valid = pending_r;
  assign o_flush       = pending_data_r;

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= '0;
      cnt_r[CNT_QP_ERROR]  <= wr_fire && cnt_error_r;
      cnt_r[CNT_MIGRATION] <= wr_fire && cnt_migration_r;
      cnt_r[CNT_RETX_READ_ERR_COVERED] <= wr_fire && cnt_covered_r;
    end
  end

  assign o_cnt = cnt_r;

  // Idle: no error request or path event in hand, and the flush fork taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= (state_r == ST_IDLE) && (err_held_r == '0) && !event_held_r && (pending_r == '0);
    end
  end

  // Assertions
  // The write-back is presented within LOCK_LIMIT of the response; the wait
  // for the cache to take it is the cache's own.
  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !$past(o_ctx_wr_valid)) |-> (lock_age_r <= 4'(LOCK_LIMIT)));

  a_fork_idle_on_new_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && (flush_r || flush_tx_only_r)) |-> (pending_r == '0));

  a_flush_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pending_r != '0) && !(wr_fire && (flush_r || flush_tx_only_r))) |=> $stable(o_flush));

  a_state_only_to_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && (o_ctx_wr.mask[CTX_DB_LO])) |-> (o_ctx_wr.data.db.state == QPS_ERROR));

  a_one_err_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(err_take) && (!take_err || err_eligible[err_pick]));

  a_fence_before_move : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_take[ERR_SRC_REGS] |-> fence_ok_r);

  a_event_no_migrate_in_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take_event && !fork_free) |-> !event_data.retry_exceeded);

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == ST_WAIT));

  a_rate_under_ceiling : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_WAIT) && i_ctx_rsp_valid && (res_mask == CTX_MASK_PATH)) |-> (new_ctx.path.rate <= ceiling));

endmodule
