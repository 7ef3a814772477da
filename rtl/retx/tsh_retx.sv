// Retransmit manager. ACKs and NAKs from the receive parser, arm requests
// from the scheduler and RTO wheel visits are each one locked operation on
// the QP's retransmit fields, run one at a time so the wheel RAMs have a
// single user. The wheel has 256 buckets of 1 us linked through a 1,024-entry
// RAM; a bucket is detached when its time comes and each QP on it either
// expires or is linked again at its deadline. An expiry resends the old lost
// PSNs, probes or just moves the deadline, judged from the retransmit fields
// and the scheduler's record of its last new-data job. Outputs leave through
// FIFOs whose slots are checked before the lock is taken.
module tsh_retx
  import tsh_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  port_cfg_t         i_cfg,
  input  logic              i_tick,
  input  logic [TIME_W-1:0] i_time,
  input  logic [NUM_PRIO-1:0] i_xoff,

  input  logic              i_ctrl_valid,
  output logic              o_ctrl_ready,
  input  rx_ctrl_t          i_ctrl,
  input  logic              i_arm_valid,
  output logic              o_arm_ready,
  input  logic [QP_W-1:0]   i_arm_qp,
  input  logic              i_loss_valid,
  output logic              o_loss_ready,
  input  local_loss_t       i_loss,

  output logic              o_ctx_req_valid,
  input  logic              i_ctx_req_ready,
  output ctx_req_t          o_ctx_req,
  input  logic              i_ctx_rsp_valid,
  input  ctx_t              i_ctx_rsp_data,
  output logic              o_ctx_wr_valid,
  input  logic              i_ctx_wr_ready,
  output ctx_wr_t           o_ctx_wr,

  output logic              o_free_valid,
  input  logic              i_free_ready,
  output free_req_t         o_free,
  output logic              o_range_valid,
  input  logic              i_range_ready,
  output loss_range_t       o_range,
  output logic              o_wake_valid,
  input  logic              i_wake_ready,
  output logic [QP_W-1:0]   o_wake_qp,
  output logic              o_path_valid,
  input  logic              i_path_ready,
  output path_event_t       o_path,
  output logic              o_err_valid,
  input  logic              i_err_ready,
  output err_req_t          o_err,
  input  logic              i_migrate_done,
  output cnt_vec_t          o_cnt
);

  localparam int BUCKETS = 256;
  localparam int BUCKET_W = 8;
  localparam int US_W = DEADLINE_W;
  localparam int TICK_W = 12;
  localparam int OUT_DEPTH = 2;
  localparam int RANGE_DEPTH = 8;
  localparam int LOCK_LIMIT = 8;
  localparam int HEAD_W = QP_W + 1;

  typedef logic [US_W-1:0] us_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PREP_1,
    ST_PREP_2,
    ST_REQ,
    ST_WAIT,
    ST_DEC_0,
    ST_DEC_1,
    ST_DEC_2,
    ST_WRITE,
    ST_LINK_READ,
    ST_LINK_DATA,
    ST_LINK_NEXT,
    ST_LINK_HEAD,
    ST_WALK_READ,
    ST_WALK_DATA,
    ST_NEXT_READ,
    ST_NEXT_DATA
  } fsm_e;

  typedef enum logic [1:0] {
    DO_CTRL,
    DO_ARM,
    DO_VISIT
  } op_e;

  // a is at or after b in serial order
  function automatic logic serial_ge(input us_t a, input us_t b);
    us_t diff;
    diff = a - b;
    return !diff[US_W-1];
  endfunction

  function automatic logic [8:0] min9(input logic [8:0] a, input logic [8:0] b);
    return (a < b) ? a : b;
  endfunction

  // a is before b in 12-bit serial order
  function automatic logic serial12_lt(input logic [RQ_CNT_W-1:0] a, input logic [RQ_CNT_W-1:0] b);
    return (a != b) && (((b - a) & 12'h800) == 12'h000);
  endfunction

  fsm_e              state_r;
  fsm_e              state_nxt;
  op_e               op_r;
  rx_ctrl_t          ctrl_r;
  logic [QP_W-1:0]   op_qp_r;
  logic [3:0]        lock_age_r;

  // Time in microseconds and the wheel position
  us_t               now_us;
  us_t               lead_us;
  us_t               migrate_lead_us;
  us_t               rnr_us;
  us_t               visit_us_r;
  logic              started_r;
  logic              bucket_due;

  // Walk state
  logic              walk_has_cur_r;
  logic [QP_W-1:0]   walk_cur_r;
  logic [QP_W-1:0]   walk_next_r;
  logic              walk_last_r;
  logic [BUCKET_W-1:0] walk_bucket_r;

  // Link request after the write-back
  logic              link_r;
  logic [BUCKET_W-1:0] link_bucket_r;
  logic [HEAD_W-1:0] link_head_r;

  // Wheel RAMs
  logic              clearing_r;
  logic [BUCKET_W-1:0] clear_idx_r;
  logic              head_en;
  logic              head_we;
  logic [BUCKET_W-1:0] head_addr;
  logic [HEAD_W-1:0] head_wdata;
  logic [HEAD_W-1:0] head_rdata;
  logic              next_en;
  logic              next_we;
  logic [QP_W-1:0]   next_addr;
  logic [QP_W-1:0]   next_wdata;
  logic [QP_W-1:0]   next_rdata;

  // Write-back and outputs
  ctx_wr_t           wr_r;
  logic              push_free_r;
  logic              push_range_r;
  logic              push_wake_r;
  logic              push_path_r;
  logic              push_err_r;
  logic              expiry_r;
  logic [NUM_PRIO-1:0] xoff_r;
  logic              sack_r;
  free_req_t         free_r;
  loss_range_t       range_r;
  path_event_t       path_r;
  err_req_t          err_r;
  logic [8:0]        sack_start_r;
  logic [7:0]        sack_end_r;
  logic [PATH_W-1:0] sack_path_r;
  logic              migrate_r;

  // Migration resend, held until the path manager has written the new path
  logic              held_valid_r;
  logic              held_done_r;
  loss_range_t       held_range_r;
  logic              held_urgent_push;
  logic              urgent_out_valid_r;
  loss_range_t       urgent_out_r;
  logic              fifo_pop_valid;
  logic              fifo_pop_ready;
  loss_range_t       fifo_pop_data;
  logic [$clog2(RANGE_DEPTH+1)-1:0] range_count;
  logic              range_room;

  logic              free_push_ready;
  logic              range_push_ready;
  logic              wake_push_ready;
  logic              path_push_ready;
  logic              err_push_ready;
  logic              space_ok;
  logic              take_ctrl;
  logic              take_arm;
  logic              take_walk_next;
  logic              take_walk_bucket;
  logic              idle_free;
  logic              req_fire;
  logic              wr_fire;

  // SACK
  logic              high_any;
  logic [7:0]        high;
  logic [7:0]        low;
  logic              sack_busy;
  logic              sack_valid;
  loss_range_t       sack_range;
  logic              sack_ready;
  logic              loss_push;
  logic              range_push;
  loss_range_t       range_push_data;
  loss_range_t       loss_range;

  // Time
  assign now_us  = i_time[US_W+2:3];
  assign lead_us = us_t'(i_cfg.rto_lead_ticks >> 3);
  assign rnr_us  = us_t'(i_cfg.rnr_delay_ticks >> 3);
  assign migrate_lead_us = us_t'(i_cfg.rto_lead_ticks >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      visit_us_r <= '0;
    end else if (!started_r) begin
      started_r  <= 1'b1;
      visit_us_r <= now_us;
    end else if (take_walk_bucket) begin
      visit_us_r <= visit_us_r + us_t'(1);
    end
  end

  assign bucket_due = started_r && serial_ge(now_us, visit_us_r);

  // Operation select: ACK/NAK, arm, then the wheel
  // The wheel waits while a migration resend is held, so only one is held.
  // ACKs and arms go on meanwhile, because the path manager may wait on units
  // that wait on them. A visit does not wait for range room: one that finds
  // the queue full is put back on the wheel instead, so a migration never
  // waits behind ordinary resends.
  assign range_room       = range_push_ready;
  assign space_ok         = (state_r == ST_IDLE) && i_rst_n && !clearing_r && free_push_ready
                            && wake_push_ready && path_push_ready && err_push_ready;
  assign take_ctrl        = space_ok && range_room && i_ctrl_valid && !sack_busy;
  assign take_arm         = space_ok && !take_ctrl && i_arm_valid;
  assign take_walk_next   = space_ok && !take_ctrl && !take_arm && walk_has_cur_r && !held_valid_r;
  assign take_walk_bucket = space_ok && !take_ctrl && !take_arm && !walk_has_cur_r && bucket_due && !held_valid_r;
  assign idle_free        = (state_r == ST_IDLE) && i_rst_n && !clearing_r && !take_ctrl && !take_arm && !take_walk_next
                            && !take_walk_bucket;

  assign o_ctrl_ready = take_ctrl;
  assign o_arm_ready  = take_arm;

  always_ff @(posedge i_clk) begin
    if (take_ctrl) begin
      op_r    <= DO_CTRL;
      ctrl_r  <= i_ctrl;
      op_qp_r <= i_ctrl.qp;
    end else if (take_arm) begin
      op_r    <= DO_ARM;
      op_qp_r <= i_arm_qp;
    end else if ((state_r == ST_NEXT_DATA)) begin
      op_r    <= DO_VISIT;
      op_qp_r <= walk_cur_r;
    end
  end

  // Sequence
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign wr_fire  = o_ctx_wr_valid && i_ctx_wr_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_ctrl) begin
          state_nxt = ST_PREP_1;
        end else if (take_arm) begin
          state_nxt = ST_REQ;
        end else if (take_walk_next) begin
          state_nxt = ST_NEXT_READ;
        end else if (take_walk_bucket) begin
          state_nxt = ST_WALK_READ;
        end
      end
      ST_PREP_1: state_nxt = ST_PREP_2;
      ST_PREP_2: state_nxt = ST_REQ;
      ST_REQ: begin
        if (req_fire) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = ST_DEC_0;
        end
      end
      ST_DEC_0: state_nxt = ST_DEC_1;
      ST_DEC_1: state_nxt = ST_DEC_2;
      ST_DEC_2: state_nxt = ST_WRITE;
      ST_WRITE: begin
        if (wr_fire) begin
          state_nxt = link_r ? ST_LINK_READ : ST_IDLE;
        end
      end
      ST_LINK_READ: state_nxt = ST_LINK_DATA;
      ST_LINK_DATA: state_nxt = ST_LINK_NEXT;
      ST_LINK_NEXT: state_nxt = ST_LINK_HEAD;
      ST_LINK_HEAD: state_nxt = ST_IDLE;
      ST_WALK_READ: state_nxt = ST_WALK_DATA;
      ST_WALK_DATA: state_nxt = ST_IDLE;
      ST_NEXT_READ: state_nxt = ST_NEXT_DATA;
      ST_NEXT_DATA: state_nxt = ST_REQ;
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

  // Wheel RAMs. A bucket head is {valid, qp}; a link that points to its own
  // QP ends the list.
  always_comb begin
    head_en    = 1'b0;
    head_we    = 1'b0;
    head_addr  = link_bucket_r;
    head_wdata = '0;
    next_en    = 1'b0;
    next_we    = 1'b0;
    next_addr  = walk_cur_r;
    next_wdata = '0;
    case (state_r)
      ST_IDLE: begin
        if (clearing_r) begin
          head_en   = 1'b1;
          head_we   = 1'b1;
          head_addr = clear_idx_r;
        end
      end
      ST_LINK_READ: begin
        head_en = 1'b1;
      end
      ST_LINK_NEXT: begin
        next_en    = 1'b1;
        next_we    = 1'b1;
        next_addr  = op_qp_r;
        next_wdata = link_head_r[QP_W] ? link_head_r[QP_W-1:0] : op_qp_r;
      end
      ST_LINK_HEAD: begin
        head_en    = 1'b1;
        head_we    = 1'b1;
        head_wdata = {1'b1, op_qp_r};
      end
      ST_WALK_READ: begin
        head_en   = 1'b1;
        head_addr = walk_bucket_r;
      end
      ST_WALK_DATA: begin
        head_en    = 1'b1;
        head_we    = 1'b1;
        head_addr  = walk_bucket_r;
        head_wdata = '0;
      end
      ST_NEXT_READ: begin
        next_en = 1'b1;
      end
      default: ;
    endcase
  end

  tsh_ram_sp #(
    .WIDTH(HEAD_W),
    .DEPTH(BUCKETS)
  ) u_heads (
    .i_clk(i_clk),
    .i_en(i_rst_n && head_en),
    .i_we(head_we),
    .i_addr(head_addr),
    .i_wdata(head_wdata),
    .o_rdata(head_rdata)
  );

  tsh_ram_sp #(
    .WIDTH(QP_W),
    .DEPTH(NUM_QP)
  ) u_links (
    .i_clk(i_clk),
    .i_en(i_rst_n && next_en),
    .i_we(next_we),
    .i_addr(next_addr),
    .i_wdata(next_wdata),
    .o_rdata(next_rdata)
  );

  // The bucket heads are not reset, so they are cleared once after reset
  // before the wheel is used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_idx_r <= '0;
    end else if (clearing_r) begin
      clear_idx_r <= clear_idx_r + 1'b1;
      if (clear_idx_r == BUCKET_W'(BUCKETS - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_has_cur_r <= 1'b0;
      walk_last_r    <= 1'b0;
    end else begin
      if (take_walk_bucket) begin
        walk_bucket_r <= visit_us_r[BUCKET_W-1:0];
      end
      if (state_r == ST_WALK_DATA) begin
        walk_has_cur_r <= head_rdata[QP_W];
        walk_cur_r     <= head_rdata[QP_W-1:0];
      end
      if (state_r == ST_NEXT_DATA) begin
        walk_next_r <= next_rdata;
        walk_last_r <= (next_rdata == walk_cur_r);
      end
      // The visited QP leaves the detached list once its operation is done.
      if ((op_r == DO_VISIT)
          && (((state_r == ST_WRITE) && wr_fire && !link_r) || (state_r == ST_LINK_HEAD))) begin
        walk_has_cur_r <= !walk_last_r;
        walk_cur_r     <= walk_next_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LINK_DATA) begin
      link_head_r <= head_rdata;
    end
  end

  // Decision on the locked context, in four stages. D0 registers the
  // context, D1 its wide sums and compares, D2 decides on narrow offsets
  // (every outstanding count fits 9 bits because the window is 256), and D3
  // adds the chosen offsets back to PSNs and picks the wheel bucket.
  ctx_t            c_r;
  logic [PSN_W-1:0] p_out;
  logic [8:0]      p_out_adv;
  logic            p_adv;
  logic            p_accepted;
  logic [PSN_W-1:0] p_epsn_rel;
  logic [PSN_W-1:0] p_epsn_rel_adv;
  logic [PSN_W-1:0] p_mark_rel_adv;
  logic [PSN_W-1:0] p_start_rel;
  logic [PSN_W-1:0] p_resend_lo;
  logic [PSN_W-1:0] p_next_m1;
  logic [PSN_W-1:0] p_acked_m1;
  logic            p_nak_ok;
  logic            p_nak_ok_adv;
  logic            p_job_young;
  us_t             p_young_deadline;
  logic [TICK_W-1:0] job_age_ticks;
  logic [US_W+2:0] job_time_ticks;
  us_t             p_ahead;
  logic            p_credit_up;
  logic            p_blocked;
  logic            p_blocked_new;
  logic            p_due;
  us_t             p_now_rto;
  us_t             p_now_rnr;
  us_t             p_deadline_rto;
  us_t             now_lead_r;
  us_t             now_migrate_r;

  // Time sums do not depend on the QP, so they are kept ready
  always_ff @(posedge i_clk) begin
    now_lead_r    <= now_us + lead_us;
    now_migrate_r <= now_us + migrate_lead_us;
  end

  assign job_age_ticks  = i_time[TICK_W-1:0] - c_r.sched.token_time;
  assign job_time_ticks = i_time[US_W+2:0] - (US_W+3)'(job_age_ticks);

  // D0: the context alone, because the cache's forward select eats most of
  // the response cycle
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      c_r <= i_ctx_rsp_data;
    end
  end

  // D1
  always_ff @(posedge i_clk) begin
    if (state_r == ST_DEC_0) begin
      p_out          <= c_r.sched.next_psn - c_r.retx.acked_psn;
      p_out_adv      <= 9'(c_r.sched.next_psn - ctrl_r.ack_psn);
      p_adv          <= psn_lt(c_r.retx.acked_psn, ctrl_r.ack_psn)
                        && !psn_lt(c_r.sched.next_psn, ctrl_r.ack_psn);
      p_accepted     <= !psn_lt(ctrl_r.ack_psn, c_r.retx.acked_psn);
      p_epsn_rel     <= ctrl_r.epsn - c_r.retx.acked_psn;
      p_epsn_rel_adv <= ctrl_r.epsn - ctrl_r.ack_psn;
      p_mark_rel_adv <= c_r.retx.acked_psn + PSN_W'(c_r.retx.mark_offset) - ctrl_r.ack_psn;
      p_start_rel    <= c_r.retx.acked_psn + PSN_W'(c_r.retx.mark_offset) - ctrl_r.epsn;
      p_resend_lo    <= c_r.retx.acked_psn + PSN_W'(c_r.retx.peer_epsn_offset);
      p_next_m1      <= c_r.sched.next_psn - PSN_W'(1);
      p_acked_m1     <= c_r.retx.acked_psn - PSN_W'(1);
      p_nak_ok       <= !psn_lt(ctrl_r.epsn, c_r.retx.acked_psn)
                        && psn_lt(ctrl_r.epsn, c_r.sched.next_psn);
      p_nak_ok_adv   <= !psn_lt(ctrl_r.epsn, ctrl_r.ack_psn) && psn_lt(ctrl_r.epsn, c_r.sched.next_psn);
      // Half an RTO is compared in ticks on the 12-bit field, which spans
      // 512 us. From RTO 1,024 us on half an RTO does not fit, so every job
      // counts as old.
      p_job_young    <= (c_r.cfg.rto_us[11:10] == 2'b00) && (c_r.sched.last_job_npkts != '0)
                        && ({2'b00, job_age_ticks} < {c_r.cfg.rto_us, 2'b00});
      p_credit_up    <= serial12_lt(c_r.retx.credit_limit, ctrl_r.credit_limit[RQ_CNT_W-1:0]);
      p_blocked      <= !serial12_lt(c_r.sched.imm_started, c_r.retx.credit_limit);
      p_blocked_new  <= !serial12_lt(c_r.sched.imm_started, ctrl_r.credit_limit[RQ_CNT_W-1:0]);
      // The visit that would migrate comes earlier, to cover the new path's fetch
      p_due          <= (c_r.retx.retry_count == c_r.cfg.retry_limit)
                        ? serial_ge(now_migrate_r, c_r.retx.rto_deadline)
                        : serial_ge(now_lead_r, c_r.retx.rto_deadline);
      p_young_deadline <= us_t'(job_time_ticks >> 3) + us_t'(c_r.cfg.rto_us);
      p_ahead        <= c_r.retx.rto_deadline - now_us;
      p_now_rto      <= now_us + us_t'(c_r.cfg.rto_us);
      p_now_rnr      <= now_us + rnr_us;
      p_deadline_rto <= c_r.retx.rto_deadline + us_t'(c_r.cfg.rto_us);
    end
  end

  // D2
  ctx_retx_t       new_retx;
  logic            live;
  logic            res_free;
  logic            res_range;
  logic            res_wake;
  logic            res_path;
  logic            res_err;
  logic            res_link;
  logic            res_expiry;
  logic            res_sack;
  logic            res_migrate;
  loss_range_t     res_range_data;
  logic            res_hi_add;
  logic [8:0]      res_hi_offset;
  path_event_t     res_path_data;
  err_req_t        res_err_data;
  us_t             res_deadline;
  logic            res_migrate_lead;
  logic [8:0]      res_sack_start;

  // Narrow form of a PSN distance: 0 when negative, 511 when past 9 bits
  function automatic logic [9:0] clamp_rel(input logic [PSN_W-1:0] rel);
    if (rel[PSN_W-1]) begin
      return '0;
    end
    if (rel[PSN_W-2:9] != '0) begin
      return 10'd511;
    end
    return {1'b0, rel[8:0]};
  endfunction

  always_comb begin
    ctx_t c;
    logic [8:0]       outstanding;
    logic [8:0]       outstanding_new;
    logic [9:0]       epsn_rel;
    logic [9:0]       mark_rel;
    logic [9:0]       sack_hi_rel;
    logic [9:0]       start_rel;
    logic [8:0]       epsn_off;
    logic [8:0]       young_count;
    logic [8:0]       old_end;
    logic [8:0]       hole_end;
    logic [8:0]       resend_end;
    logic [8:0]       resend_end_all;
    logic [8:0]       resend_cap;
    logic [8:0]       go_back_end;
    logic             all_young;
    logic             count_retry;
    logic [3:0]       retry_next;
    logic             advanced;
    logic             blocked;
    logic             has_work;
    us_t              deadline;

    c         = c_r;
    new_retx  = c_r.retx;
    live      = (c.db.state == QPS_RTS);
    deadline  = c.retx.rto_deadline;
    has_work  = (c.sched.sq_ci != c.db.sq_pi) || c.sched.wr_active;
    advanced  = 1'b0;
    blocked   = 1'b0;
    count_retry = 1'b0;

    res_free       = 1'b0;
    res_range      = 1'b0;
    res_wake       = 1'b0;
    res_path       = 1'b0;
    res_err        = 1'b0;
    res_link       = 1'b0;
    res_expiry     = 1'b0;
    res_sack       = 1'b0;
    res_migrate    = 1'b0;
    res_range_data = '0;
    res_range_data.qp = op_qp_r;
    res_range_data.path_known = 1'b1;
    res_range_data.path_idx = c.path.path_idx;
    res_hi_add     = 1'b0;
    res_hi_offset  = '0;
    res_path_data  = '0;
    res_path_data.qp = op_qp_r;
    res_err_data   = '0;
    res_err_data.qp = op_qp_r;
    res_sack_start = '0;
    retry_next     = {1'b0, c.retx.retry_count} + 4'd1;
    sack_hi_rel    = '0;
    start_rel      = '0;
    epsn_rel       = '0;
    mark_rel       = '0;
    outstanding    = p_out[8:0];
    outstanding_new = outstanding;

    // Age of the scheduler's last new-data job
    epsn_off    = min9(c.retx.peer_epsn_offset, outstanding);
    young_count = p_job_young ? min9(9'(c.sched.last_job_npkts), outstanding) : '0;
    old_end     = outstanding - young_count;

    // Oldest loss run: up to the lowest PSN the bitmap showed, else everything
    if (c.retx.hole_length == '1) begin
      hole_end = outstanding;
    end else begin
      hole_end = min9(epsn_off + 9'(c.retx.hole_length), outstanding);
    end
    resend_end     = min9(old_end, hole_end);
    resend_end_all = hole_end;

    // After an unanswered expiry only the packet at the peer's ePSN is
    // resent, so a dead path is not flooded while its retries run out.
    resend_cap     = epsn_off + 9'd1;
    go_back_end    = outstanding;
    if (c.retx.retry_count != '0) begin
      go_back_end = min9(outstanding, resend_cap);
    end
    all_young      = (epsn_off != outstanding) && (epsn_off >= old_end);

    case (op_r)
      DO_CTRL: begin
        // Cumulative part, carried by ACKs and NAKs alike
        if (p_accepted) begin
          new_retx.probe_pending = 1'b0;
        end
        if (p_adv) begin
          advanced = 1'b1;
          new_retx.acked_psn   = ctrl_r.ack_psn;
          new_retx.retry_count = '0;
          new_retx.rnr_wait    = 1'b0;
          new_retx.young_hold  = 1'b0;
          deadline = p_now_rto;
          res_free = 1'b1;
          res_wake = 1'b1;
          outstanding_new = p_out_adv;
        end
        // An ACK with nothing outstanding answers a probe.
        if (outstanding_new == '0) begin
          new_retx.retry_count = '0;
        end

        // Credit limit
        new_retx.credit_limit = ctrl_r.credit_limit[RQ_CNT_W-1:0];
        if (p_credit_up) begin
          res_wake = 1'b1;
        end

        // Peer ePSN and retransmit mark, both kept relative to the acknowledged PSN
        epsn_rel = clamp_rel(advanced ? p_epsn_rel_adv : p_epsn_rel);
        if (epsn_rel > {1'b0, outstanding_new}) begin
          epsn_rel = {1'b0, outstanding_new};
        end
        new_retx.peer_epsn_offset = epsn_rel[8:0];

        mark_rel = advanced ? clamp_rel(p_mark_rel_adv) : {1'b0, c.retx.mark_offset};

        if ((ctrl_r.opcode == OP_ACK) && !c.cfg.gbn && high_any) begin
          sack_hi_rel = epsn_rel + 10'(high) + 10'd1;
          start_rel   = clamp_rel(p_start_rel);
          if ((start_rel < 10'(high)) && (sack_hi_rel <= {1'b0, outstanding_new})) begin
            res_sack       = 1'b1;
            res_sack_start = start_rel[8:0];
          end
          if (sack_hi_rel > mark_rel) begin
            mark_rel = sack_hi_rel;
          end
        end

        // Resending the oldest outstanding PSN restarts its timer, so an
        // expiry never repeats a SACK resend that is still on its way.
        if (res_sack && (start_rel == '0)) begin
          deadline = p_now_rto;
        end

        // Lowest PSN that the bitmap shows received, if it is close enough
        // to be kept
        if ((ctrl_r.opcode == OP_ACK) && high_any && (low != 8'd0) && (low < 8'({HOLE_W{1'b1}}))) begin
          new_retx.hole_length = HOLE_W'(low);
        end else begin
          new_retx.hole_length = '1;
        end

        res_path = (ctrl_r.opcode == OP_ACK);
        res_path_data.ecn_echo = ctrl_r.ecn_echo;
        res_path_data.progress = advanced;

        if (ctrl_r.opcode == OP_NAK) begin
          case (ctrl_r.syndrome)
            SYN_SEQUENCE: begin
              if (advanced ? p_nak_ok_adv : p_nak_ok) begin
                res_range = 1'b1;
                res_range_data.go_back = 1'b1;
                res_range_data.psn_lo  = ctrl_r.epsn;
                res_range_data.psn_hi  = p_next_m1;
                mark_rel = {1'b0, outstanding_new};
              end
            end
            SYN_RNR: begin
              new_retx.rnr_wait = 1'b1;
              deadline = p_now_rnr;
            end
            SYN_REMOTE_ACCESS: begin
              res_err = 1'b1;
              res_err_data.status = ST_REMOTE_ACCESS_ERR;
            end
            SYN_REMOTE_OP: begin
              res_err = 1'b1;
              res_err_data.status = ST_REMOTE_OP_ERR;
            end
            default: ;
          endcase
        end

        if (mark_rel > {1'b0, outstanding_new}) begin
          mark_rel = {1'b0, outstanding_new};
        end
        new_retx.mark_offset = mark_rel[8:0];

        // First ACK after a migration: the rest of the window from the
        // partner's ePSN. A NAK's own resend already covers it.
        if (p_accepted && c.retx.catch_up) begin
          new_retx.catch_up = 1'b0;
          if ((ctrl_r.opcode == OP_ACK) && (epsn_rel < {1'b0, outstanding_new})) begin
            res_sack = 1'b0;
            res_range = 1'b1;
            res_range_data.go_back = 1'b1;
            res_range_data.psn_lo  = (epsn_rel == '0) ? new_retx.acked_psn : ctrl_r.epsn;
            res_range_data.psn_hi  = p_next_m1;
            new_retx.mark_offset = outstanding_new;
          end
        end

        // Blocked on credit with nothing outstanding: stays on the wheel for probes
        blocked = has_work && p_blocked_new;
        if (!c.retx.on_wheel && ((outstanding_new != '0) || blocked || new_retx.rnr_wait)) begin
          new_retx.on_wheel = 1'b1;
          res_link = 1'b1;
          if (!advanced && !new_retx.rnr_wait) begin
            deadline = p_now_rto;
          end
        end
      end

      // First send with nothing outstanding: the deadline of the last
      // advancing ACK stands while it is still ahead
      DO_ARM: begin
        if ((p_ahead == '0) || (p_ahead > us_t'(c.cfg.rto_us))) begin
          deadline = p_now_rto;
        end
        new_retx.hole_length = '1;
        new_retx.young_hold  = 1'b0;
        if (!c.retx.on_wheel) begin
          new_retx.on_wheel = 1'b1;
          res_link = 1'b1;
        end
      end

      DO_VISIT: begin
        blocked = has_work && p_blocked;
        if (!c.retx.on_wheel) begin
          // Stale link: nothing to do
        end else if (!live) begin
          new_retx.on_wheel = 1'b0;
        end else if (!p_due) begin
          res_link = 1'b1;
        end else if (c.retx.rnr_wait) begin
          new_retx.rnr_wait = 1'b0;
          if (c.retx.peer_epsn_offset != outstanding) begin
            res_range = 1'b1;
            res_range_data.go_back = 1'b1;
            res_range_data.psn_lo  = p_resend_lo;
            res_range_data.psn_hi  = p_next_m1;
          end
          deadline = p_now_rto;
          res_link = 1'b1;
        end else if (((outstanding != '0) || blocked) && xoff_r[c.cfg.prio]
                     && (c.retx.retry_count != c.cfg.retry_limit)) begin
          // Paused priority: the expiry only re-arms, with no retry counted,
          // because nothing of this QP could have left. The migrating expiry
          // goes on, and its resend waits in the scheduler like any other.
          res_link = 1'b1;
          deadline = p_deadline_rto;
        end else if ((outstanding != '0) || blocked) begin
          res_expiry = 1'b1;
          res_link   = 1'b1;
          deadline   = p_deadline_rto;
          if (outstanding == '0) begin
            // Credit probe, a retry only while the last one is unanswered
            res_range = 1'b1;
            res_range_data.probe  = 1'b1;
            res_range_data.psn_lo = c.sched.next_psn;
            res_range_data.psn_hi = c.sched.next_psn;
            count_retry = c.retx.probe_pending;
            new_retx.probe_pending = 1'b1;
          end else if (epsn_off == outstanding) begin
            // Everything received, ackPSN behind: ask for a fresh ACK
            res_range = 1'b1;
            res_range_data.probe  = 1'b1;
            res_range_data.psn_lo = c.sched.next_psn;
            res_range_data.psn_hi = c.sched.next_psn;
            count_retry = 1'b1;
            new_retx.probe_pending = 1'b1;
            new_retx.young_hold    = 1'b0;
          end else if (all_young && !c.retx.young_hold) begin
            // Everything still to be received is young: the deadline moves
            // to an RTO after that job, not a whole RTO on, so a send into a
            // dying path soon after an ACK does not delay the retries by an RTO.
            res_expiry = 1'b0;
            deadline   = p_young_deadline;
            new_retx.young_hold = 1'b1;
          end else begin
            // A second young verdict on the same PSNs one RTO later can only
            // come from the 12-bit age wrapping, so young_hold makes them old.
            count_retry = 1'b1;
            new_retx.young_hold = 1'b0;
            if (all_young) begin
              resend_end = resend_end_all;
            end
            if ((c.retx.retry_count != '0) && (resend_end > resend_cap)) begin
              resend_end = resend_cap;
            end
            res_range = 1'b1;
            res_range_data.psn_lo = p_resend_lo;
            res_hi_add = 1'b1;
            if (c.cfg.gbn) begin
              res_range_data.go_back = 1'b1;
              res_hi_offset = go_back_end;
              new_retx.mark_offset = outstanding;
            end else begin
              res_hi_offset = resend_end;
              if (resend_end > c.retx.mark_offset) begin
                new_retx.mark_offset = resend_end;
              end
            end
          end
          if (count_retry) begin
            new_retx.retry_count = retry_next[2:0];
          end
          if (count_retry && (retry_next > {1'b0, c.cfg.retry_limit})) begin
            // Migration: the acknowledged PSN alone, or a probe, held until
            // the new path is written. The first ACK on the new path resends
            // the rest through catch_up.
            new_retx.retry_count = '0;
            res_path    = 1'b1;
            res_path_data.retry_exceeded = 1'b1;
            res_migrate = 1'b1;
            res_range   = 1'b1;
            res_hi_add  = 1'b0;
            res_range_data.path_known = 1'b0;
            res_range_data.urgent     = 1'b1;
            if (outstanding != '0) begin
              res_range_data.probe   = 1'b0;
              res_range_data.go_back = 1'b1;
              res_range_data.psn_lo  = c.retx.acked_psn;
              res_range_data.psn_hi  = c.retx.acked_psn;
              new_retx.probe_pending    = 1'b0;
              new_retx.mark_offset      = outstanding;
              new_retx.peer_epsn_offset = '0;
              new_retx.hole_length      = '1;
              new_retx.young_hold       = 1'b0;
              new_retx.catch_up         = (outstanding != 9'd1);
            end
          end
        end else begin
          new_retx.on_wheel = 1'b0;
        end
      end

      default: ;
    endcase

    new_retx.rto_deadline = deadline;
    res_deadline     = deadline;
    res_migrate_lead = (new_retx.retry_count == c.cfg.retry_limit);

    // A visit that finds the range queue full still counts its expiry and
    // moves the deadline, so the way to a migration keeps its pace, but its
    // resend is dropped and the mark stays where it was. The queue only
    // drains while an operation runs, so room seen here is still there at
    // the push.
    if ((op_r == DO_VISIT) && res_range && !res_migrate && !range_room) begin
      res_range = 1'b0;
      new_retx.mark_offset = c.retx.mark_offset;
    end

    // The retransmit fields are written for every live QP; a stale or
    // dead visit still clears on_wheel so the QP is not linked twice.
    if (c.db.state == QPS_RESET) begin
      res_free  = 1'b0;
      res_range = 1'b0;
      res_wake  = 1'b0;
      res_path  = 1'b0;
      res_err   = 1'b0;
      res_link  = 1'b0;
      res_expiry = 1'b0;
      res_sack  = 1'b0;
      res_migrate = 1'b0;
    end else if (!live && (op_r != DO_VISIT)) begin
      res_free  = 1'b0;
      res_range = 1'b0;
      res_wake  = 1'b0;
      res_path  = 1'b0;
      res_err   = 1'b0;
      res_link  = 1'b0;
      res_sack  = 1'b0;
      res_migrate = 1'b0;
    end
  end

  // D2 registers
  ctx_retx_t       d_retx;
  logic            d_write;
  logic            d_free;
  logic            d_range;
  logic            d_wake;
  logic            d_path;
  logic            d_err;
  logic            d_link;
  logic            d_expiry;
  logic            d_sack;
  logic            d_migrate;
  loss_range_t     d_range_data;
  logic            d_hi_add;
  logic [8:0]      d_hi_offset;
  path_event_t     d_path_data;
  err_req_t        d_err_data;
  us_t             d_deadline;
  logic            d_migrate_lead;
  logic [8:0]      d_sack_start;
  logic [PATH_W-1:0] d_path_idx;
  logic [PSN_W-1:0] d_acked_m1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_free    <= 1'b0;
      d_range   <= 1'b0;
      d_wake    <= 1'b0;
      d_path    <= 1'b0;
      d_err     <= 1'b0;
      d_link    <= 1'b0;
      d_expiry  <= 1'b0;
      d_sack    <= 1'b0;
      d_migrate <= 1'b0;
    end else if (state_r == ST_DEC_1) begin
      d_free    <= res_free;
      d_range   <= res_range;
      d_wake    <= res_wake;
      d_path    <= res_path;
      d_err     <= res_err;
      d_link    <= res_link;
      d_expiry  <= res_expiry;
      d_sack    <= res_sack;
      d_migrate <= res_migrate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DEC_1) begin
      d_retx         <= new_retx;
      d_write        <= (c_r.db.state != QPS_RESET) && ((c_r.db.state == QPS_RTS) || (op_r == DO_VISIT));
      d_range_data   <= res_range_data;
      d_hi_add       <= res_hi_add;
      d_hi_offset    <= res_hi_offset;
      d_path_data    <= res_path_data;
      d_err_data     <= res_err_data;
      d_deadline     <= res_deadline;
      d_migrate_lead <= res_migrate_lead;
      d_sack_start   <= res_sack_start;
      d_path_idx     <= c_r.path.path_idx;
      d_acked_m1     <= p_acked_m1;
    end
  end

  // D3: PSN sums and the wheel bucket, never one already passed
  us_t         target;
  loss_range_t range_data;

  always_comb begin
    target = d_deadline - (d_migrate_lead ? migrate_lead_us : lead_us);
    if (!serial_ge(target, visit_us_r)) begin
      target = visit_us_r;
    end
    range_data = d_range_data;
    if (d_hi_add) begin
      range_data.psn_hi = d_acked_m1 + PSN_W'(d_hi_offset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
    end else begin
      xoff_r <= i_xoff;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_free_r  <= 1'b0;
      push_range_r <= 1'b0;
      push_wake_r  <= 1'b0;
      push_path_r  <= 1'b0;
      push_err_r   <= 1'b0;
      expiry_r     <= 1'b0;
      sack_r       <= 1'b0;
      link_r       <= 1'b0;
      migrate_r    <= 1'b0;
    end else if (state_r == ST_DEC_2) begin
      push_free_r  <= d_free;
      push_range_r <= d_range;
      push_wake_r  <= d_wake;
      push_path_r  <= d_path;
      push_err_r   <= d_err;
      expiry_r     <= d_expiry;
      sack_r       <= d_sack;
      link_r       <= d_link;
      migrate_r    <= d_migrate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DEC_2) begin
      wr_r.qp          <= op_qp_r;
      wr_r.mask        <= d_write ? CTX_MASK_RETX : '0;
      wr_r.data        <= '0;
      wr_r.data.retx   <= d_retx;
      free_r.qp        <= op_qp_r;
      free_r.acked_psn <= d_retx.acked_psn;
      range_r          <= range_data;
      path_r           <= d_path_data;
      err_r            <= d_err_data;
      link_bucket_r    <= target[BUCKET_W-1:0];
      sack_start_r     <= d_sack_start;
      sack_end_r       <= high;
      if (d_sack) begin
        sack_path_r <= d_path_idx;
      end
    end
  end

  // The lock is held from the response through the write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_age_r <= '0;
    end else if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      lock_age_r <= 4'd1;
    end else if ((state_r == ST_DEC_0) || (state_r == ST_DEC_1) || (state_r == ST_DEC_2) || (state_r == ST_WRITE)) begin
      lock_age_r <= lock_age_r + 4'd1;
    end
  end

  // SACK ranges
  tsh_retx_sack u_sack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_high_bitmap(ctrl_r.bitmap),
    .o_high_any(high_any),
    .o_high(high),
    .o_low(low),
    .i_load(wr_fire && sack_r),
    .i_load_qp(op_qp_r),
    .i_load_path(sack_path_r),
    .i_load_bitmap(ctrl_r.bitmap),
    .i_load_base(ctrl_r.epsn),
    .i_load_start(sack_start_r),
    .i_load_end(sack_end_r),
    .o_busy(sack_busy),
    .o_range_valid(sack_valid),
    .i_range_ready(sack_ready),
    .o_range(sack_range)
  );

  // Range queue: an ACK has its slot reserved and a visit checks for room;
  // SACK ranges and local losses use the queue only while no operation runs.
  always_comb begin
    loss_range         = '0;
    loss_range.qp      = i_loss.qp;
    loss_range.psn_lo  = i_loss.psn;
    loss_range.psn_hi  = i_loss.psn + PSN_W'(i_loss.npkts) - PSN_W'(1);
  end

  // Migration resend, held until o_migrate_done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_done_r  <= 1'b0;
    end else if (wr_fire && migrate_r) begin
      held_valid_r <= 1'b1;
      held_done_r  <= 1'b0;
    end else if (held_urgent_push) begin
      held_valid_r <= 1'b0;
      held_done_r  <= 1'b0;
    end else if (held_valid_r && i_migrate_done) begin
      held_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire && migrate_r) begin
      held_range_r <= range_r;
    end
  end

  assign held_urgent_push = held_valid_r && held_done_r && !urgent_out_valid_r;

  // The urgent resend skips the range queue and is offered first, so it does
  // not wait behind resends that the in-flight tracker has not taken yet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_out_valid_r <= 1'b0;
    end else if (held_urgent_push) begin
      urgent_out_valid_r <= 1'b1;
    end else if (i_range_ready) begin
      urgent_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_urgent_push) begin
      urgent_out_r <= held_range_r;
    end
  end

  assign o_range_valid  = urgent_out_valid_r || fifo_pop_valid;
  assign o_range        = urgent_out_valid_r ? urgent_out_r : fifo_pop_data;
  assign fifo_pop_ready = i_range_ready && !urgent_out_valid_r;
  assign sack_ready     = idle_free && range_room;
  assign loss_push      = idle_free && range_room && !sack_valid && i_loss_valid;
  assign o_loss_ready   = loss_push;

  always_comb begin
    range_push      = 1'b0;
    range_push_data = range_r;
    if (wr_fire && push_range_r && !migrate_r) begin
      range_push = 1'b1;
    end else if (sack_valid && sack_ready) begin
      range_push      = 1'b1;
      range_push_data = sack_range;
    end else if (loss_push) begin
      range_push      = 1'b1;
      range_push_data = loss_range;
    end
  end

  tsh_fifo #(
    .WIDTH($bits(loss_range_t)),
    .DEPTH(RANGE_DEPTH)
  ) u_ranges (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(range_push),
    .o_push_ready(range_push_ready),
    .i_push_data(range_push_data),
    .o_pop_valid(fifo_pop_valid),
    .i_pop_ready(fifo_pop_ready),
    .o_pop_data(fifo_pop_data),
    .o_count(range_count)
  );

  tsh_fifo #(
    .WIDTH($bits(free_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_frees (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(wr_fire && push_free_r),
    .o_push_ready(free_push_ready),
    .i_push_data(free_r),
    .o_pop_valid(o_free_valid),
    .i_pop_ready(i_free_ready),
    .o_pop_data(o_free),
    .o_count()
  );

  tsh_fifo #(
    .WIDTH(QP_W),
    .DEPTH(OUT_DEPTH)
  ) u_wakes (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(wr_fire && push_wake_r),
    .o_push_ready(wake_push_ready),
    .i_push_data(op_qp_r),
    .o_pop_valid(o_wake_valid),
    .i_pop_ready(i_wake_ready),
    .o_pop_data(o_wake_qp),
    .o_count()
  );

  tsh_fifo #(
    .WIDTH($bits(path_event_t)),
    .DEPTH(OUT_DEPTH)
  ) u_paths (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(wr_fire && push_path_r),
    .o_push_ready(path_push_ready),
    .i_push_data(path_r),
    .o_pop_valid(o_path_valid),
    .i_pop_ready(i_path_ready),
    .o_pop_data(o_path),
    .o_count()
  );

  tsh_fifo #(
    .WIDTH($bits(err_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_errs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(wr_fire && push_err_r),
    .o_push_ready(err_push_ready),
    .i_push_data(err_r),
    .o_pop_valid(o_err_valid),
    .i_pop_ready(i_err_ready),
    .o_pop_data(o_err),
    .o_count()
  );

  // Counters
  always_comb begin
    o_cnt = '0;
    o_cnt[CNT_RTO_EXPIRY] = wr_fire && expiry_r;
  end

  // Assertions
  logic [NUM_QP-1:0] linked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      if (state_r == ST_LINK_HEAD) begin
        linked_r[op_qp_r] <= 1'b1;
      end
      if (state_r == ST_NEXT_DATA) begin
        linked_r[walk_cur_r] <= 1'b0;
      end
    end
  end

  a_linked_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LINK_HEAD) |-> !linked_r[op_qp_r]);

  // The write-back is presented within LOCK_LIMIT of the response; the wait
  // for the cache to take it is the cache's own.
  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !$past(o_ctx_wr_valid)) |-> (lock_age_r <= 4'(LOCK_LIMIT)));

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == ST_WAIT));

  a_range_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    range_push |-> range_push_ready);

  a_one_range_source : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && push_range_r) |-> !(sack_valid && sack_ready) && !loss_push);

  a_migrate_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && migrate_r) |-> push_range_r && push_path_r && !held_valid_r);

  a_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_migrate_done |-> held_valid_r && !held_done_r);

  a_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_DEC_1) && (c_r.db.state == QPS_RTS)) |-> (p_out <= PSN_W'(256)));

  a_urgent_one_packet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    urgent_out_valid_r |-> urgent_out_r.urgent && (urgent_out_r.psn_lo == urgent_out_r.psn_hi));

  a_range_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(range_count) <= RANGE_DEPTH);

  a_urgent_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_out_valid_r && !i_range_ready) |=> (urgent_out_valid_r && $stable(urgent_out_r)));

endmodule
