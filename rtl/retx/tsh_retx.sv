// Retransmit manager. ACKs and NAKs from the receive parser, arm requests
// from the scheduler and RTO wheel visits are each one locked operation on
// the QP's retransmit fields, run one at a time. The decision is taken in
// tsh_retx_decide and the wheel is kept in tsh_retx_wheel, which links a QP
// while the next operation runs. Outputs leave through FIFOs whose slots are
// checked before the lock is taken, except frees, which set a per-QP pending
// bit so that ACK intake never waits for the in-flight tracker.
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
  input  logic              i_aside_valid,
  output logic              o_aside_ready,
  input  loss_range_t       i_aside,
  input  logic              i_aside_drop,
  output logic [QP_W-1:0]   o_aside_query_qp,
  input  logic              i_aside_query_hit,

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
  output logic [QP_W-1:0]   o_free_qp,
  output logic              o_acked_valid,
  output free_req_t         o_acked,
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
  input  logic              i_fence_valid,
  output logic              o_fence_done,
  output cnt_vec_t          o_cnt,
  output logic              o_idle
);

  localparam int BUCKETS = 256;
  localparam int BUCKET_W = 8;
  localparam int OUT_DEPTH = 2;
  localparam int RANGE_DEPTH = 8;
  localparam int LOCK_LIMIT = 8;
  localparam int WALK_PASS_LIMIT = 3;
  localparam int GROUP_W = 5;
  localparam int GROUPS = NUM_QP >> GROUP_W;
  localparam int FENCE_ACKS = CTRL_FIFO_DEPTH + 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_REQ,
    ST_WAIT,
    ST_DEC_0,
    ST_DEC_1,
    ST_DEC_2,
    ST_WRITE,
    ST_WALK,
    ST_NEXT
  } fsm_e;

  fsm_e              state_r;
  fsm_e              state_nxt;
  retx_op_e          op_r;
  rx_ctrl_t          ctrl_r;
  logic              ctrl_high_any_r;
  logic [7:0]        ctrl_high_r;
  logic [7:0]        ctrl_low_r;
  logic [QP_W-1:0]   op_qp_r;
  logic [3:0]        lock_age_r;

  // Wheel
  logic              wheel_clearing;
  logic              wheel_idle;
  logic              bucket_due;
  logic              paused_ready;
  logic              wait_valid;
  logic [DEADLINE_W-1:0] visit_us;
  logic              walk_has_cur;
  logic [QP_W-1:0]   walk_cur;
  logic              link_ready;
  logic              visit_done;
  logic              range_wait;

  // Write-back and outputs
  ctx_wr_t           wr_r;
  logic              push_free_r;
  logic              push_range_r;
  logic              push_wake_r;
  logic              push_path_r;
  logic              push_err_r;
  logic              expiry_r;
  logic              sack_r;
  logic              link_r;
  logic              migrate_r;
  free_req_t         free_r;
  loss_range_t       range_r;
  path_event_t       path_r;
  err_req_t          err_r;
  logic [BUCKET_W-1:0] link_bucket_r;
  retx_link_e        link_list_r;
  logic [2:0]        link_prio_r;
  logic [8:0]        sack_start_r;
  logic [7:0]        sack_end_r;
  logic [PATH_W-1:0] sack_path_r;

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

  logic              range_push_ready;
  logic              wake_push_ready;
  logic              path_push_ready;
  logic              err_push_ready;
  logic              space_ok;
  logic              take_ctrl;
  logic              take_arm;
  logic              take_walk_next;
  logic              take_walk_bucket;
  logic              take_walk_paused;
  logic              take_walk_wait;
  logic              take_roll;
  logic              take_orphan;
  logic              walk_start_ok;
  logic              walk_want_r;
  logic              walk_turn;
  logic [1:0]        walk_passed_r;
  logic              roll_probe_r;
  logic              orphan_valid;
  logic [QP_W-1:0]   orphan_qp;
  logic              orphan_op_r;
  logic              idle_free;
  logic              req_fire;
  logic              wr_valid;
  logic              wr_fire;
  logic              run_r;
  cnt_vec_t          cnt_r;

  // Arm and local loss holds
  logic              arm_held_r;
  logic [QP_W-1:0]   arm_held_qp_r;
  logic              arm_first_r;
  logic              arm_valid;
  logic [QP_W-1:0]   arm_qp;
  logic              loss_held_r;
  local_loss_t       loss_held_data_r;
  logic              loss_valid;
  local_loss_t       loss;
  logic              aside_held_r;
  loss_range_t       aside_held_data_r;
  logic              aside_held_drop_r;
  logic              aside_valid;
  loss_range_t       aside;
  logic              aside_drop;
  logic              aside_held;

  // ACK intake
  logic              intake_valid_r;
  rx_ctrl_t          intake_r;
  logic [1:0]        intake_wait_r;
  logic              intake_ready;
  logic              intake_load;

  // SACK
  logic              high_any;
  logic [7:0]        high;
  logic [7:0]        low;
  logic              sack_busy;
  logic              sack_valid;
  loss_range_t       sack_range;
  logic              sack_ready;
  logic              loss_push;
  logic              aside_push;
  logic              range_push;
  loss_range_t       range_push_data;
  loss_range_t       loss_range;

  // Operation select: ACK/NAK, arm, then the wheel
  // The wheel waits while a migration resend is held, so only one is held.
  // ACKs and arms go on meanwhile, because the path manager may wait on units
  // that wait on them. A walk step also waits for a link in progress.
  assign range_room       = range_push_ready;
  assign space_ok         = (state_r == ST_IDLE) && run_r && !wheel_clearing && wake_push_ready
                            && path_push_ready && err_push_ready;
  assign take_ctrl        = space_ok && !walk_turn && range_room && intake_ready && !(sack_busy && high_any)
                            && !(arm_held_r && arm_first_r);
  assign take_arm         = space_ok && !walk_turn && !take_ctrl && arm_valid;
  assign take_roll        = space_ok && !walk_turn && !take_ctrl && !take_arm && aside_valid && aside_drop;
  assign take_walk_next   = space_ok && !take_ctrl && !take_arm && !take_roll && wheel_idle && walk_has_cur
                            && !held_valid_r;

  // A new detached list: paused lists whose pause has ended, then one QP of
  // the wait list when the range queue has room, then the due bucket
  assign walk_start_ok    = space_ok && !take_ctrl && !take_arm && !take_roll && wheel_idle && !walk_has_cur
                            && !held_valid_r;
  assign take_walk_paused = walk_start_ok && paused_ready;
  assign take_walk_wait   = walk_start_ok && !paused_ready && wait_valid && range_room;
  assign take_walk_bucket = walk_start_ok && !paused_ready && !(wait_valid && range_room) && bucket_due;

  // A QP opened again while its old link is threaded is visited on its own
  // once a microsecond, after the due bucket
  assign take_orphan      = walk_start_ok && !paused_ready && !(wait_valid && range_room) && !bucket_due
                            && orphan_valid;
  assign idle_free        = (state_r == ST_IDLE) && run_r && !wheel_clearing && !take_ctrl && !take_arm
                            && !take_roll && !take_walk_next && !take_walk_bucket && !take_walk_paused
                            && !take_walk_wait && !take_orphan;

  // A wheel step that ACKs, arms or rolls have passed over WALK_PASS_LIMIT
  // times goes next, so a steady ACK stream cannot hold back expiries and
  // RNR resends. The wish for a step is registered to keep the wheel's
  // orphan scan off the ACK port's ready.
  assign walk_turn = walk_want_r && (walk_passed_r == 2'(WALK_PASS_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_want_r   <= 1'b0;
      walk_passed_r <= '0;
    end else begin
      walk_want_r <= wheel_idle && !held_valid_r
                     && (walk_has_cur || paused_ready || (wait_valid && range_room) || bucket_due || orphan_valid);
      if (take_walk_next || take_walk_bucket || take_walk_paused || take_walk_wait || take_orphan) begin
        walk_passed_r <= '0;
      end else if ((take_ctrl || take_arm || take_roll) && walk_want_r) begin
        walk_passed_r <= walk_passed_r + 2'd1;
      end
    end
  end

  // Run flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // The ACK intake register already stands in front of the select, so the
  // ACK port needs no hold of its own.
  assign o_ctrl_ready = run_r && (!intake_valid_r || take_ctrl);

  // Arms and local losses each have a one-entry hold, and a port is ready
  // whenever its hold is empty. An arm or a loss that can be taken at once
  // goes straight to the select, in the cycle it arrives.
  assign o_arm_ready = run_r && !arm_held_r;
  assign arm_valid   = arm_held_r || (i_arm_valid && o_arm_ready);
  assign arm_qp      = arm_held_r ? arm_held_qp_r : i_arm_qp;

  assign o_loss_ready = run_r && !loss_held_r;
  assign loss_valid   = loss_held_r || (i_loss_valid && o_loss_ready);
  assign loss         = loss_held_r ? loss_held_data_r : i_loss;

  // Resends that the scheduler set aside under a pause come back here at XON
  // to be queued again. One it dropped for want of room is a DO_ROLL instead.
  assign o_aside_ready = run_r && !aside_held_r;
  assign aside_valid   = aside_held_r || (i_aside_valid && o_aside_ready);
  assign aside         = aside_held_r ? aside_held_data_r : i_aside;
  assign aside_drop    = aside_held_r ? aside_held_drop_r : i_aside_drop;

  // Whether the QP of the operation in hand has a set-aside resend still to
  // go, in the scheduler's table or in the hold here. The scheduler answers
  // from a register, well before the decision reads it.
  assign o_aside_query_qp = op_qp_r;
  assign aside_held       = i_aside_query_hit
                            || (aside_held_r && !aside_held_drop_r && (aside_held_data_r.qp == op_qp_r));

  // A held arm goes ahead of any ACK that entered the intake after it, so
  // arms and ACKs of one QP are applied in the order they were taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_held_r   <= 1'b0;
      arm_first_r  <= 1'b0;
      loss_held_r  <= 1'b0;
      aside_held_r <= 1'b0;
    end else begin
      arm_held_r   <= arm_valid && !take_arm;
      loss_held_r  <= loss_valid && !loss_push;
      aside_held_r <= aside_valid && !aside_push && !take_roll;
      if (!arm_held_r) begin
        arm_first_r <= !intake_valid_r;
      end else if (take_ctrl) begin
        arm_first_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!arm_held_r) begin
      arm_held_qp_r <= i_arm_qp;
    end
    if (!loss_held_r) begin
      loss_held_data_r <= i_loss;
    end
    if (!aside_held_r) begin
      aside_held_data_r <= i_aside;
      aside_held_drop_r <= i_aside_drop;
    end
  end

  // ACK intake. The bitmap search takes two cycles, so it runs here while
  // the previous operation is still going, and the ACK starts its context
  // request as soon as it is taken. The search result is kept with the ACK,
  // because the next one enters the intake behind it.
  assign intake_ready = intake_valid_r && (intake_wait_r == '0);
  assign intake_load  = i_ctrl_valid && o_ctrl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_valid_r <= 1'b0;
      intake_wait_r  <= '0;
    end else if (intake_load) begin
      intake_valid_r <= 1'b1;
      intake_wait_r  <= 2'd2;
    end else begin
      if (take_ctrl) begin
        intake_valid_r <= 1'b0;
      end
      if (intake_wait_r != '0) begin
        intake_wait_r <= intake_wait_r - 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake_load) begin
      intake_r <= i_ctrl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_ctrl) begin
      op_r    <= DO_CTRL;
      ctrl_r  <= intake_r;
      op_qp_r <= intake_r.qp;
      ctrl_high_any_r <= high_any;
      ctrl_high_r     <= high;
      ctrl_low_r      <= low;
    end else if (take_arm) begin
      op_r    <= DO_ARM;
      op_qp_r <= arm_qp;
    end else if (take_roll) begin
      op_r         <= DO_ROLL;
      op_qp_r      <= aside.qp;
      ctrl_r       <= '0;
      ctrl_r.qp    <= aside.qp;
      ctrl_r.epsn  <= aside.psn_lo;
      roll_probe_r <= aside.probe;
    end else if (take_walk_next) begin
      op_r    <= DO_VISIT;
      op_qp_r <= walk_cur;
    end else if (take_orphan) begin
      op_r    <= DO_VISIT;
      op_qp_r <= orphan_qp;
    end
  end

  // Sequence
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign wr_valid = (state_r == ST_WRITE) && (!link_r || link_ready);
  assign wr_fire  = wr_valid && i_ctx_wr_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_ctrl) begin
          state_nxt = ST_REQ;
        end else if (take_arm || take_roll || take_orphan) begin
          state_nxt = ST_REQ;
        end else if (take_walk_next) begin
          state_nxt = ST_NEXT;
        end else if (take_walk_bucket || take_walk_paused || take_walk_wait) begin
          state_nxt = ST_WALK;
        end
      end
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
          state_nxt = ST_IDLE;
        end
      end
      ST_WALK: begin
        if (wheel_idle) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_NEXT: begin
        if (wheel_idle) begin
          state_nxt = ST_REQ;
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
  assign o_ctx_wr_valid  = wr_valid;
  assign o_ctx_wr        = wr_r;

  // RTO wheel
  assign visit_done = wr_fire && (op_r == DO_VISIT) && !orphan_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_op_r <= 1'b0;
    end else if (take_orphan) begin
      orphan_op_r <= 1'b1;
    end else if (take_ctrl || take_arm || take_roll || take_walk_next) begin
      orphan_op_r <= 1'b0;
    end
  end
  assign range_wait = visit_done && link_r && (link_list_r == LINK_WAIT);

  tsh_retx_wheel #(
    .BUCKETS(BUCKETS),
    .BUCKET_W(BUCKET_W)
  ) u_wheel (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_now_us(i_time[DEADLINE_W+2:3]),
    .i_xoff(i_xoff),
    .o_clearing(wheel_clearing),
    .o_idle(wheel_idle),
    .o_bucket_due(bucket_due),
    .o_paused_ready(paused_ready),
    .o_wait_valid(wait_valid),
    .o_visit_us(visit_us),
    .i_walk_bucket(take_walk_bucket),
    .i_walk_paused(take_walk_paused),
    .i_walk_wait(take_walk_wait),
    .i_walk_next(take_walk_next),
    .o_has_cur(walk_has_cur),
    .o_cur(walk_cur),
    .i_visit_done(visit_done),
    .i_link_valid(wr_fire && link_r),
    .o_link_ready(link_ready),
    .i_link_qp(op_qp_r),
    .i_link_list(link_list_r),
    .i_link_prio(link_prio_r),
    .i_link_bucket(link_bucket_r),
    .o_orphan_valid(orphan_valid),
    .o_orphan_qp(orphan_qp),
    .i_take_orphan(take_orphan)
  );

  // Decision
  tsh_retx_decide #(
    .BUCKET_W(BUCKET_W)
  ) u_decide (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_time(i_time),
    .i_xoff(i_xoff),
    .i_op(op_r),
    .i_qp(op_qp_r),
    .i_ctrl(ctrl_r),
    .i_roll_probe(roll_probe_r),
    .i_aside_held(aside_held),
    .i_high_any(ctrl_high_any_r),
    .i_high(ctrl_high_r),
    .i_low(ctrl_low_r),
    .i_range_room(range_room),
    .i_visit_us(visit_us),
    .i_rsp_take((state_r == ST_WAIT) && i_ctx_rsp_valid),
    .i_rsp_data(i_ctx_rsp_data),
    .i_dec_0(state_r == ST_DEC_0),
    .i_dec_1(state_r == ST_DEC_1),
    .i_dec_2(state_r == ST_DEC_2),
    .o_wr(wr_r),
    .o_push_free(push_free_r),
    .o_push_range(push_range_r),
    .o_push_wake(push_wake_r),
    .o_push_path(push_path_r),
    .o_push_err(push_err_r),
    .o_expiry(expiry_r),
    .o_sack(sack_r),
    .o_link(link_r),
    .o_migrate(migrate_r),
    .o_free(free_r),
    .o_range(range_r),
    .o_path(path_r),
    .o_err(err_r),
    .o_link_bucket(link_bucket_r),
    .o_link_list(link_list_r),
    .o_link_prio(link_prio_r),
    .o_sack_start(sack_start_r),
    .o_sack_end(sack_end_r),
    .o_sack_path(sack_path_r)
  );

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
    .i_high_bitmap(intake_r.bitmap),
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
  // SACK ranges, local losses and set-aside resends use the queue only while
  // no operation runs.
  always_comb begin
    loss_range         = '0;
    loss_range.qp      = loss.qp;
    loss_range.psn_lo  = loss.psn;
    loss_range.psn_hi  = loss.psn + PSN_W'(loss.npkts) - PSN_W'(1);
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
  assign loss_push      = idle_free && range_room && !sack_valid && loss_valid;
  assign aside_push     = idle_free && range_room && !sack_valid && !loss_valid && aside_valid && !aside_drop;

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
    end else if (aside_push) begin
      range_push      = 1'b1;
      range_push_data = aside;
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

  // Pending frees. The tracker reads acked_psn under its own lock, so one
  // bit stands for every ACK of the QP taken since its last free. The picker
  // takes the first QP after the last one picked, in QP order: a group of 32
  // first, then a bit in it. It starts only while no offer is out, so a bit
  // it finds is still set.
  logic [NUM_QP-1:0]        free_pending_r;
  logic [GROUPS-1:0]        group_any;
  logic [GROUP_W-1:0]       group_pick;
  logic                     group_found;
  logic [31:0]              above_last;
  logic                     same_group;
  logic [GROUP_W-1:0]       bit_pick;
  logic                     pick_busy_r;
  logic [GROUP_W-1:0]       pick_group_r;
  logic [31:0]              pick_bits_r;
  logic [GROUP_W-1:0]       last_group_r;
  logic [GROUP_W-1:0]       last_bit_r;
  logic                     free_valid_r;
  logic [QP_W-1:0]          free_qp_r;
  logic                     free_set;
  logic                     free_taken;

  assign free_set   = wr_fire && push_free_r;
  assign free_taken = free_valid_r && i_free_ready;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = (free_pending_r[g*32+:32] != '0);
    end
  end

  // The last group's bits after the last pick, then the first group after
  // it with a bit set, else the first group at all
  always_comb begin
    logic             upper_any;
    logic [GROUP_W-1:0] upper_pick;
    logic [GROUP_W-1:0] lower_pick;
    above_last  = free_pending_r[last_group_r*32+:32] & ((32'hFFFF_FFFF << last_bit_r) << 1);
    same_group  = (above_last != '0);
    group_found = 1'b0;
    upper_any   = 1'b0;
    upper_pick  = '0;
    lower_pick  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_found = 1'b1;
        lower_pick  = GROUP_W'(g);
        if (GROUP_W'(g) > last_group_r) begin
          upper_any  = 1'b1;
          upper_pick = GROUP_W'(g);
        end
      end
    end
    group_pick = same_group ? last_group_r : upper_any ? upper_pick : lower_pick;
  end

  always_comb begin
    bit_pick = '0;
    for (int b = 31; b >= 0; b--) begin
      if (pick_bits_r[b]) begin
        bit_pick = GROUP_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pending_r <= '0;
      pick_busy_r    <= 1'b0;
      free_valid_r   <= 1'b0;
      last_group_r   <= '1;
      last_bit_r     <= '1;
    end else begin
      if (free_taken) begin
        free_pending_r[free_qp_r] <= 1'b0;
      end
      if (free_set) begin
        free_pending_r[op_qp_r] <= 1'b1;
      end
      if (!pick_busy_r && !free_valid_r && group_found) begin
        pick_busy_r <= 1'b1;
      end else if (pick_busy_r) begin
        pick_busy_r  <= 1'b0;
        free_valid_r <= 1'b1;
        last_group_r <= pick_group_r;
        last_bit_r   <= bit_pick;
      end else if (free_taken) begin
        free_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!pick_busy_r && !free_valid_r) begin
      pick_group_r <= group_pick;
      pick_bits_r  <= same_group ? above_last : free_pending_r[group_pick*32+:32];
    end
    if (pick_busy_r) begin
      free_qp_r <= {pick_group_r, bit_pick};
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_qp    = free_qp_r;

  // The transmit builder sees each applied ACK at once, to drop covered resends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_acked_valid <= 1'b0;
    end else begin
      o_acked_valid <= free_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_set) begin
      o_acked <= free_r;
    end
  end

  // ACK fence for a firmware move to ERROR. It ends once every ACK that was
  // in the parser's FIFO, the intake or the operation in hand when it started
  // has been written back, or as soon as none of them holds one.
  logic                     fence_active_r;
  logic                     fence_done_r;
  logic [$clog2(FENCE_ACKS+1)-1:0] fence_left_r;
  logic                     ctrl_write;
  logic                     ctrl_empty;

  assign ctrl_write = wr_fire && (op_r == DO_CTRL);
  assign ctrl_empty = !i_ctrl_valid && !intake_valid_r && !((state_r != ST_IDLE) && (op_r == DO_CTRL));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_active_r <= 1'b0;
      fence_done_r   <= 1'b0;
      fence_left_r   <= '0;
    end else if (!i_fence_valid) begin
      fence_active_r <= 1'b0;
      fence_done_r   <= 1'b0;
    end else if (!fence_active_r) begin
      fence_active_r <= 1'b1;
      fence_left_r   <= ($clog2(FENCE_ACKS+1))'(FENCE_ACKS);
    end else if (!fence_done_r) begin
      if (ctrl_empty || (fence_left_r == '0)) begin
        fence_done_r <= 1'b1;
      end
      if (ctrl_write && (fence_left_r != '0)) begin
        fence_left_r <= fence_left_r - 1'b1;
      end
    end
  end

  assign o_fence_done = fence_done_r;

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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= '0;
      cnt_r[CNT_RTO_EXPIRY] <= wr_fire && expiry_r;
    end
  end

  assign o_cnt = cnt_r;

  // Idle: no ACK or NAK in hand, no op about to push a free, path event or
  // error, no free pending, and every one pushed taken. Wheel visits alone do not count,
  // because under quiesce every due expiry parks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !intake_valid_r && !((state_r != ST_IDLE) && (op_r == DO_CTRL))
                && !((state_r == ST_WRITE) && (push_free_r || push_path_r || push_err_r))
                && (free_pending_r == '0) && !pick_busy_r
                && !o_free_valid && !o_path_valid && !o_err_valid;
    end
  end

  // Assertions

  // The write-back is presented within LOCK_LIMIT of the response; the wait
  // for the cache to take it is the cache's own.
  a_walk_pass_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((take_ctrl || take_arm || take_roll) && walk_want_r) |-> (walk_passed_r < 2'(WALK_PASS_LIMIT)));

  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !$past(o_ctx_wr_valid)) |-> (lock_age_r <= 4'(LOCK_LIMIT)));

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == ST_WAIT));

  // A link finishes within 4 cycles and the next write-back comes at least 6
  // cycles after the one that started it.
  a_link_free_at_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == ST_WRITE) && link_r) |-> link_ready);

  a_range_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    range_push |-> range_push_ready);

  a_one_range_source : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && push_range_r) |-> !(sack_valid && sack_ready) && !loss_push && !aside_push);

  a_aside_ordinary : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aside_valid |-> !aside.urgent && aside.path_known);

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({take_ctrl, take_arm, take_roll, take_walk_next, take_walk_bucket, take_walk_paused, take_walk_wait,
              take_orphan}));

  a_migrate_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && migrate_r) |-> push_range_r && push_path_r && !held_valid_r);

  a_done_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_migrate_done |-> held_valid_r && !held_done_r);

  a_urgent_one_packet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    urgent_out_valid_r |-> urgent_out_r.urgent && (urgent_out_r.psn_lo == urgent_out_r.psn_hi));

  a_range_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(range_count) <= RANGE_DEPTH);

  a_urgent_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_out_valid_r && !i_range_ready) |=> (urgent_out_valid_r && $stable(urgent_out_r)));

  a_free_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_free_valid && !i_free_ready) |=> (o_free_valid && $stable(o_free_qp)));

  a_free_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid |-> free_pending_r[o_free_qp]);

  a_pick_found : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_busy_r |-> (pick_bits_r != '0));

endmodule
