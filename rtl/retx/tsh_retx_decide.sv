// Decision of the retransmit manager on a locked context, in four stages. D0
// registers the context, D1 forms its wide sums and compares, D2 decides on
// narrow offsets (every outstanding count fits 9 bits because the window is
// 256), and D3 adds the chosen offsets back to PSNs and picks the wheel bucket.
// The manager's sequence strobes each stage and pushes the results after the
// write-back.
module tsh_retx_decide
  import tsh_pkg::*;
#(
  parameter int BUCKET_W = 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  port_cfg_t             i_cfg,
  input  logic [TIME_W-1:0]     i_time,
  input  logic [NUM_PRIO-1:0]   i_xoff,

  input  retx_op_e              i_op,
  input  logic [QP_W-1:0]       i_qp,
  input  rx_ctrl_t              i_ctrl,
  input  logic                  i_roll_probe,
  input  logic                  i_aside_held,
  input  logic                  i_high_any,
  input  logic [7:0]            i_high,
  input  logic [7:0]            i_low,
  input  logic                  i_range_room,
  input  logic [DEADLINE_W-1:0] i_visit_us,

  input  logic                  i_rsp_take,
  input  ctx_t                  i_rsp_data,
  input  logic                  i_dec_0,
  input  logic                  i_dec_1,
  input  logic                  i_dec_2,

  output ctx_wr_t               o_wr,
  output logic                  o_push_free,
  output logic                  o_push_range,
  output logic                  o_push_wake,
  output logic                  o_push_path,
  output logic                  o_push_err,
  output logic                  o_expiry,
  output logic                  o_sack,
  output logic                  o_link,
  output logic                  o_migrate,
  output free_req_t             o_free,
  output loss_range_t           o_range,
  output path_event_t           o_path,
  output err_req_t              o_err,
  output logic [BUCKET_W-1:0]   o_link_bucket,
  output retx_link_e            o_link_list,
  output logic [2:0]            o_link_prio,
  output logic [8:0]            o_sack_start,
  output logic [7:0]            o_sack_end,
  output logic [PATH_W-1:0]     o_sack_path
);

  localparam int US_W = DEADLINE_W;
  localparam int TICK_W = 12;
  localparam int TRUST_TICKS = 1024;
  localparam int TRUST_US = TRUST_TICKS / 8;

  typedef logic [US_W-1:0] us_t;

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

  // Time in microseconds
  us_t               now_us;
  us_t               lead_us;
  us_t               migrate_lead_us;
  logic [NUM_PRIO-1:0] xoff_r;

  assign now_us          = i_time[US_W+2:3];
  assign lead_us         = us_t'(i_cfg.rto_lead_ticks >> 3);
  assign migrate_lead_us = us_t'(i_cfg.rto_lead_ticks >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
    end else begin
      xoff_r <= i_xoff;
    end
  end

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
  logic            p_job_aged;
  logic            p_stale;
  logic            p_aside_held;
  us_t             p_young_deadline;
  logic [TICK_W-1:0] job_age_ticks;
  logic            job_aged;
  logic            visit_late;
  logic            wheel_lag;
  logic            stale;
  logic [US_W+2:0] job_time_ticks;
  us_t             p_ahead;
  logic            p_credit_up;
  logic            p_blocked;
  logic            p_blocked_new;
  logic            p_due;
  us_t             p_now_rto;
  us_t             p_deadline_rto;
  us_t             p_late_rto;
  logic [PSN_W-1:0] p_mark_lo;
  logic            p_arm_soon;
  us_t             p_migrate_lead;
  us_t             now_lead_r;
  us_t             now_migrate_r;
  us_t             now_rnr_r;

  // Time sums do not depend on the QP, so they are kept ready. The end of an
  // RNR wait is rounded up to the microsecond.
  always_ff @(posedge i_clk) begin
    now_lead_r    <= now_us + lead_us;
    now_migrate_r <= now_us + migrate_lead_us;
    now_rnr_r     <= us_t'((i_time[US_W+2:0] + (US_W+3)'(i_cfg.rnr_delay_ticks) + (US_W+3)'(7)) >> 3);
  end

  // The 12-bit age is trusted below TRUST_TICKS only. A QP with something
  // outstanding is visited at least every 256 us, so an age read below that
  // is read again before it can wrap. A visit much later than its deadline or
  // behind a lagging wheel may have missed the wrap, so it marks the job old.
  assign job_age_ticks  = i_time[TICK_W-1:0] - c_r.sched.token_time;
  assign job_time_ticks = i_time[US_W+2:0] - (US_W+3)'(job_age_ticks);
  assign job_aged       = (job_age_ticks >= TICK_W'(TRUST_TICKS));
  assign visit_late     = serial_ge(now_us, c_r.retx.rto_deadline + us_t'(TRUST_US));
  assign wheel_lag      = serial_ge(now_us, i_visit_us + us_t'(TRUST_US));
  assign stale          = (i_op == DO_VISIT) && (visit_late || wheel_lag);

  // D0: the context alone, because the cache's forward select eats most of
  // the response cycle
  always_ff @(posedge i_clk) begin
    if (i_rsp_take) begin
      c_r <= i_rsp_data;
    end
  end

  // D1
  always_ff @(posedge i_clk) begin
    if (i_dec_0) begin
      p_out          <= c_r.sched.next_psn - c_r.retx.acked_psn;
      p_out_adv      <= 9'(c_r.sched.next_psn - i_ctrl.ack_psn);
      p_adv          <= psn_lt(c_r.retx.acked_psn, i_ctrl.ack_psn)
                        && !psn_lt(c_r.sched.next_psn, i_ctrl.ack_psn);
      p_accepted     <= !psn_lt(i_ctrl.ack_psn, c_r.retx.acked_psn);
      p_epsn_rel     <= i_ctrl.epsn - c_r.retx.acked_psn;
      p_epsn_rel_adv <= i_ctrl.epsn - i_ctrl.ack_psn;
      p_mark_rel_adv <= c_r.retx.acked_psn + PSN_W'(c_r.retx.mark_offset) - i_ctrl.ack_psn;
      p_start_rel    <= c_r.retx.acked_psn + PSN_W'(c_r.retx.mark_offset) - i_ctrl.epsn;
      p_resend_lo    <= c_r.retx.acked_psn + PSN_W'(c_r.retx.peer_epsn_offset);
      p_next_m1      <= c_r.sched.next_psn - PSN_W'(1);
      p_acked_m1     <= c_r.retx.acked_psn - PSN_W'(1);
      p_nak_ok       <= !psn_lt(i_ctrl.epsn, c_r.retx.acked_psn)
                        && psn_lt(i_ctrl.epsn, c_r.sched.next_psn);
      p_nak_ok_adv   <= !psn_lt(i_ctrl.epsn, i_ctrl.ack_psn) && psn_lt(i_ctrl.epsn, c_r.sched.next_psn);
      // Half an RTO in ticks is rto_us times 4
      p_aside_held   <= i_aside_held;
      p_job_aged     <= job_aged;
      p_stale        <= stale;
      p_job_young    <= !c_r.retx.job_old && !job_aged && !stale && (c_r.sched.last_job_npkts != '0)
                        && ({2'b00, job_age_ticks} < {c_r.cfg.rto_us, 2'b00});
      p_credit_up    <= serial12_lt(c_r.retx.credit_limit, i_ctrl.credit_limit[RQ_CNT_W-1:0]);
      // Only a write-with-immediate waits for credit, which the scheduler
      // marks with credit_wait when it finds one at the head
      p_blocked      <= c_r.sched_ext.credit_wait
                        && !serial12_lt(c_r.sched.imm_started, c_r.retx.credit_limit);
      p_blocked_new  <= c_r.sched_ext.credit_wait
                        && !serial12_lt(c_r.sched.imm_started, i_ctrl.credit_limit[RQ_CNT_W-1:0]);
      // The visit that would migrate comes earlier, to cover the new path's
      // fetch, but never more than a quarter of the RTO early, so the retry
      // before it still has three quarters of an RTO to be answered. An RNR
      // wait is a least wait and takes no lead.
      p_due          <= c_r.retx.rnr_wait ? serial_ge(now_us, c_r.retx.rto_deadline)
                        : (c_r.retx.retry_count == c_r.cfg.retry_limit)
                        ? (serial_ge(now_migrate_r, c_r.retx.rto_deadline)
                           && serial_ge(now_us + us_t'(c_r.cfg.rto_us[11:2]), c_r.retx.rto_deadline))
                        : serial_ge(now_lead_r, c_r.retx.rto_deadline);
      p_migrate_lead <= (us_t'(c_r.cfg.rto_us[11:2]) < migrate_lead_us) ? us_t'(c_r.cfg.rto_us[11:2])
                                                                       : migrate_lead_us;
      p_young_deadline <= us_t'(job_time_ticks >> 3) + us_t'(c_r.cfg.rto_us);
      p_ahead        <= c_r.retx.rto_deadline - now_us;
      p_now_rto      <= now_us + us_t'(c_r.cfg.rto_us);
      p_late_rto     <= now_us + us_t'(c_r.cfg.rto_us) - (us_t'(c_r.cfg.rto_us) >> 2);
      p_deadline_rto <= c_r.retx.rto_deadline + us_t'(c_r.cfg.rto_us);
      p_mark_lo      <= c_r.retx.acked_psn + PSN_W'(c_r.retx.mark_offset);
      p_arm_soon     <= !serial_ge(c_r.retx.rto_deadline, now_lead_r + (us_t'(c_r.cfg.rto_us) >> 1));
    end
  end

  // An expiry taken late, after a pause or a wait for the range queue, keeps
  // the next deadline at least three quarters of an RTO ahead, so its resend
  // can be answered before the next expiry counts it as unanswered
  us_t             next_deadline;

  assign next_deadline = serial_ge(p_deadline_rto, p_late_rto) ? p_deadline_rto : p_late_rto;

  // D2
  ctx_retx_t       new_retx;
  logic            live;
  logic            res_free;
  logic            res_range;
  logic            res_wake;
  logic            res_path;
  logic            res_err;
  logic            res_link;
  retx_link_e      res_link_list;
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

  // Expiry rules
  ctx_retx_t       ex_retx;
  us_t             ex_deadline;
  logic            ex_link;
  retx_link_e      ex_link_list;
  logic            ex_expiry;
  logic            ex_range;
  loss_range_t     ex_range_data;
  logic            ex_hi_add;
  logic [8:0]      ex_hi_offset;
  logic            ex_retry_exceeded;

  tsh_retx_expiry u_expiry (
    .i_qp(i_qp),
    .i_ctx(c_r),
    .i_outstanding(p_out[8:0]),
    .i_job_young(p_job_young),
    .i_due(p_due),
    .i_blocked(p_blocked),
    .i_paused(xoff_r[c_r.cfg.prio]),
    .i_aside_held(p_aside_held),
    .i_resend_lo(p_resend_lo),
    .i_mark_lo(p_mark_lo),
    .i_range_room(i_range_room),
    .i_next_m1(p_next_m1),
    .i_now_rto(p_now_rto),
    .i_deadline_rto(next_deadline),
    .i_young_deadline(p_young_deadline),
    .o_retx(ex_retx),
    .o_deadline(ex_deadline),
    .o_link(ex_link),
    .o_link_list(ex_link_list),
    .o_expiry(ex_expiry),
    .o_range(ex_range),
    .o_range_data(ex_range_data),
    .o_hi_add(ex_hi_add),
    .o_hi_offset(ex_hi_offset),
    .o_retry_exceeded(ex_retry_exceeded),
    .i_quiesce(i_cfg.quiesce)
  );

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

    res_free       = 1'b0;
    res_range      = 1'b0;
    res_wake       = 1'b0;
    res_path       = 1'b0;
    res_err        = 1'b0;
    res_link       = 1'b0;
    res_link_list  = LINK_BUCKET;
    res_expiry     = 1'b0;
    res_sack       = 1'b0;
    res_migrate    = 1'b0;
    res_range_data = '0;
    res_range_data.qp = i_qp;
    res_range_data.path_known = 1'b1;
    res_range_data.path_idx = c.path.path_idx;
    res_hi_add     = 1'b0;
    res_hi_offset  = '0;
    res_path_data  = '0;
    res_path_data.qp = i_qp;
    res_err_data   = '0;
    res_err_data.qp = i_qp;
    res_sack_start = '0;
    sack_hi_rel    = '0;
    start_rel      = '0;
    epsn_rel       = '0;
    mark_rel       = '0;
    outstanding    = p_out[8:0];
    outstanding_new = outstanding;

    case (i_op)
      DO_CTRL: begin
        // Cumulative part, carried by ACKs and NAKs alike
        if (p_accepted) begin
          new_retx.probe_pending = 1'b0;
        end
        if (p_adv) begin
          advanced = 1'b1;
          new_retx.acked_psn   = i_ctrl.ack_psn;
          new_retx.retry_count = '0;
          new_retx.rnr_wait    = 1'b0;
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
        new_retx.credit_limit = i_ctrl.credit_limit[RQ_CNT_W-1:0];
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

        if ((i_ctrl.opcode == OP_ACK) && !c.cfg.gbn && i_high_any) begin
          sack_hi_rel = epsn_rel + 10'(i_high) + 10'd1;
          start_rel   = clamp_rel(p_start_rel);
          if ((start_rel < 10'(i_high)) && (sack_hi_rel <= {1'b0, outstanding_new})) begin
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
        if ((i_ctrl.opcode == OP_ACK) && i_high_any && (i_low != 8'd0) && (i_low < 8'({HOLE_W{1'b1}}))) begin
          new_retx.hole_length = HOLE_W'(i_low);
        end else begin
          new_retx.hole_length = '1;
        end

        res_path = (i_ctrl.opcode == OP_ACK);
        res_path_data.ecn_echo = i_ctrl.ecn_echo;
        // An answered probe shows the path works, as progress does
        res_path_data.progress = advanced || (p_accepted && c.retx.probe_pending);

        if (i_ctrl.opcode == OP_NAK) begin
          case (i_ctrl.syndrome)
            SYN_SEQUENCE: begin
              if (advanced ? p_nak_ok_adv : p_nak_ok) begin
                res_range = 1'b1;
                res_range_data.go_back = 1'b1;
                res_range_data.psn_lo  = i_ctrl.epsn;
                res_range_data.psn_hi  = p_next_m1;
                mark_rel = {1'b0, outstanding_new};
              end
            end
            SYN_RNR: begin
              new_retx.rnr_wait = 1'b1;
              deadline = now_rnr_r;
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
          if ((i_ctrl.opcode == OP_ACK) && (epsn_rel < {1'b0, outstanding_new})) begin
            res_sack = 1'b0;
            res_range = 1'b1;
            res_range_data.go_back = 1'b1;
            res_range_data.psn_lo  = (epsn_rel == '0) ? new_retx.acked_psn : i_ctrl.epsn;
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

        // An RNR wait is linked even on the wheel. The old link is still
        // threaded, so the wheel keeps the QP as an orphan and visits it at
        // every step until the walk reaches that link.
        if ((i_ctrl.opcode == OP_NAK) && (i_ctrl.syndrome == SYN_RNR) && new_retx.rnr_wait) begin
          new_retx.on_wheel = 1'b1;
          res_link = 1'b1;
        end
      end

      // First send with nothing outstanding: the deadline of the last
      // advancing ACK stands while it is still ahead. A deadline whose visit
      // would come less than half an RTO after this send restarts here
      // instead. That visit could only find the send young, and the young
      // count covers the last job alone, so the older jobs of the same burst
      // went as old and were resent although their ACK was on its way.
      DO_ARM: begin
        if ((p_ahead == '0) || (p_ahead > us_t'(c.cfg.rto_us)) || p_arm_soon) begin
          deadline = p_now_rto;
        end
        new_retx.hole_length = '1;
        if (!c.retx.on_wheel) begin
          new_retx.on_wheel = 1'b1;
          res_link = 1'b1;
        end
      end

      // A paused resend dropped for a full set-aside table, its PSN in
      // i_ctrl.epsn. The mark goes back to it so that SACK recovery and the
      // next expiry send it again, and a dropped probe is no longer pending.
      DO_ROLL: begin
        if (i_roll_probe) begin
          new_retx.probe_pending = 1'b0;
        end else if (!p_epsn_rel[PSN_W-1]) begin
          mark_rel = clamp_rel(p_epsn_rel);
          if (mark_rel < {1'b0, c.retx.mark_offset}) begin
            new_retx.mark_offset = mark_rel[8:0];
          end
        end
      end

      DO_VISIT: begin
        new_retx    = ex_retx;
        deadline    = ex_deadline;
        res_range   = ex_range;
        res_link    = ex_link;
        res_link_list = ex_link_list;
        res_expiry  = ex_expiry;
        res_path    = ex_retry_exceeded;
        res_migrate = ex_retry_exceeded;
        res_hi_add  = ex_hi_add;
        res_hi_offset = ex_hi_offset;
        res_range_data = ex_range_data;
        res_path_data.retry_exceeded = ex_retry_exceeded;

        // Go-back-N after an unanswered expiry: the packet at ePSN goes now,
        // and the ACK that answers it resends the rest as after a migration
        if (c.cfg.gbn && res_range && res_hi_add && (c.retx.retry_count != '0)) begin
          new_retx.catch_up = 1'b1;
        end
      end

      default: ;
    endcase

    new_retx.rto_deadline = deadline;
    new_retx.job_old = (i_op == DO_ARM) ? p_job_aged : (c.retx.job_old || p_job_aged || p_stale);
    res_deadline     = deadline;
    res_migrate_lead = (new_retx.retry_count == c.cfg.retry_limit);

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
    end else if (!live && (i_op != DO_VISIT)) begin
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
  us_t             d_lead;
  retx_link_e      d_link_list;
  logic [2:0]      d_link_prio;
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
    end else if (i_dec_1) begin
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
    if (i_dec_1) begin
      d_retx         <= new_retx;
      d_write        <= (c_r.db.state != QPS_RESET) && ((c_r.db.state == QPS_RTS) || (i_op == DO_VISIT));
      d_range_data   <= res_range_data;
      d_hi_add       <= res_hi_add;
      d_hi_offset    <= res_hi_offset;
      d_path_data    <= res_path_data;
      d_err_data     <= res_err_data;
      d_deadline     <= res_deadline;
      d_lead         <= new_retx.rnr_wait ? '0 : res_migrate_lead ? p_migrate_lead : lead_us;
      d_link_list    <= res_link_list;
      d_link_prio    <= c_r.cfg.prio;
      d_sack_start   <= res_sack_start;
      d_path_idx     <= c_r.path.path_idx;
      d_acked_m1     <= p_acked_m1;
    end
  end

  // D3: PSN sums and the wheel bucket, never one already passed
  us_t         target;
  loss_range_t range_data;

  always_comb begin
    target = d_deadline - d_lead;
    if (!serial_ge(target, i_visit_us)) begin
      target = i_visit_us;
    end
    range_data = d_range_data;
    if (d_hi_add) begin
      range_data.psn_hi = d_acked_m1 + PSN_W'(d_hi_offset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_push_free  <= 1'b0;
      o_push_range <= 1'b0;
      o_push_wake  <= 1'b0;
      o_push_path  <= 1'b0;
      o_push_err   <= 1'b0;
      o_expiry     <= 1'b0;
      o_sack       <= 1'b0;
      o_link       <= 1'b0;
      o_migrate    <= 1'b0;
    end else if (i_dec_2) begin
      o_push_free  <= d_free;
      o_push_range <= d_range;
      o_push_wake  <= d_wake;
      o_push_path  <= d_path;
      o_push_err   <= d_err;
      o_expiry     <= d_expiry;
      o_sack       <= d_sack;
      o_link       <= d_link;
      o_migrate    <= d_migrate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_2) begin
      o_wr.qp          <= i_qp;
      o_wr.mask        <= d_write ? CTX_MASK_RETX : '0;
      o_wr.data        <= '0;
      o_wr.data.retx   <= d_retx;
      o_free.qp        <= i_qp;
      o_free.acked_psn <= d_retx.acked_psn;
      o_range          <= range_data;
      o_path           <= d_path_data;
      o_err            <= d_err_data;
      o_link_bucket    <= target[BUCKET_W-1:0];
      o_link_list      <= d_link_list;
      o_link_prio      <= d_link_prio;
      o_sack_start     <= d_sack_start;
      o_sack_end       <= i_high;
      if (d_sack) begin
        o_sack_path <= d_path_idx;
      end
    end
  end

  // Assertions
  a_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_1 && (c_r.db.state == QPS_RTS)) |-> (p_out <= PSN_W'(256)));

  a_one_stage : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_rsp_take, i_dec_0, i_dec_1, i_dec_2}));

endmodule
