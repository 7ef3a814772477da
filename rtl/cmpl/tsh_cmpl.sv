// Completion and ordering. Stamped events from placement wait in order until
// the placement B count reaches their stamp, then update the QP's ackPSN or
// become receive CQEs. Send completions are turned into CQEs under the same
// context lock, and a run of up to 6 events or send completions of one QP
// shares one lock. A flushed QP waits in the done queue until the CQE write
// responses have caught up with its last CQE, and only then gets flush_done.
// A placement SLVERR is charged to the first event stamped at or beyond the
// failing B. We mark that QP's context (place_failed) under the lock, so every
// later completion and progress of the QP is discarded however many QPs fail
// at once, until firmware resets the QP.
// The QP's NAK and error request are owed in a per-QP bit and sent from there,
// so events keep flowing while the path manager is busy.
module tsh_cmpl
  import tsh_pkg::*;
  import tsh_cmpl_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  port_cfg_t                    i_cfg,
    input  cq_cfg_t   [NUM_CQ-1:0]       i_cq_cfg,
    output logic      [NUM_CQ-1:0][15:0] o_cq_pi,

    input  logic                 i_event_valid,
    output logic                 o_event_ready,
    input  stamped_event_t       i_event,
    input  logic                 i_b_valid,
    input  logic           [1:0] i_b_resp,

    input  logic       i_send_cmpl_valid,
    output logic       o_send_cmpl_ready,
    input  send_cmpl_t i_send_cmpl,

    output logic     o_ctx_req_valid,
    input  logic     i_ctx_req_ready,
    output ctx_req_t o_ctx_req,
    input  logic     i_ctx_rsp_valid,
    input  ctx_t     i_ctx_rsp_data,
    output logic     o_ctx_wr_valid,
    input  logic     i_ctx_wr_ready,
    output ctx_wr_t  o_ctx_wr,

    output logic            o_aw_valid,
    input  logic            i_aw_ready,
    output mem_a_t          o_aw,
    output logic            o_w_valid,
    input  logic            i_w_ready,
    output mem_w_t          o_w,
    input  logic            i_cqe_b_valid,
    input  logic      [1:0] i_cqe_b_resp,
    output logic            o_cqe_done_valid,
    output cqe_done_t       o_cqe_done,

    output logic           o_ackpsn_valid,
    input  logic           i_ackpsn_ready,
    output ackpsn_update_t o_ackpsn,
    output logic           o_nak_valid,
    input  logic           i_nak_ready,
    output ack_report_t    o_nak,
    output logic           o_err_valid,
    input  logic           i_err_ready,
    output err_req_t       o_err,

    input  logic     i_flush_valid,
    output logic     o_flush_ready,
    input  err_req_t i_flush,
    output cnt_vec_t o_cnt,
    output logic     o_idle
);

  localparam int OWED_GROUP_W = 32;
  localparam int OWED_GROUPS = NUM_QP / OWED_GROUP_W;
  localparam int OWED_GROUP_IDX_W = $clog2(OWED_GROUPS);
  localparam int OWED_BIT_IDX_W = $clog2(OWED_GROUP_W);
  localparam int CQE_QUEUE_DEPTH = 8;
  localparam int DONE_QUEUE_DEPTH = 16;
  localparam int OUT_QUEUE_DEPTH = 2;
  localparam int LOCK_LIMIT = 8;
  localparam int RUN_LIMIT = 6;
  localparam int CQE_REQ_W = CQ_W + ENTRY_W;
  localparam int CQE_COUNT_Q_W = $clog2(CQE_QUEUE_DEPTH + 1);
  localparam int RUN_W = $clog2(RUN_LIMIT + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQ,
    ST_WAIT,
    ST_RUN,
    ST_WRITE
  } fsm_e;


  // a is at or after b in 16-bit serial order
  function automatic logic serial16_ge(input logic [15:0] a, input logic [15:0] b);
    return ((a - b) & 16'h8000) == 16'h0000;
  endfunction


  fsm_e                                           state_r;
  fsm_e                                           state_nxt;
  op_e                                            op_r;
  resp_event_t                                    op_event_r;
  send_cmpl_t                                     op_send_r;
  logic           [                     QP_W-1:0] op_qp_r;
  logic           [                          3:0] lock_age_r;

  // Write-back and the outputs it releases
  ctx_wr_t                                        wr_r;
  logic                                           push_cqe_r;
  logic           [                     CQ_W-1:0] push_cqe_cq_r;
  logic           [                  ENTRY_W-1:0] push_cqe_entry_r;
  logic                                           push_ackpsn_r;
  ackpsn_update_t                                 push_ackpsn_data_r;
  logic                                           push_fail_r;
  logic                                           push_done_r;

  // NAKs and error requests owed, one bit per QP
  logic           [                   NUM_QP-1:0] owed_r;
  logic                                           owed_set_r;
  logic           [                     QP_W-1:0] owed_set_qp_r;
  logic           [         OWED_GROUP_IDX_W-1:0] scan_group_r;
  logic           [             OWED_GROUP_W-1:0] scan_bits;
  logic                                           scan_hit;
  logic           [           OWED_BIT_IDX_W-1:0] scan_bit;
  logic                                           report_valid_r;
  logic           [                     QP_W-1:0] report_qp_r;
  logic                                           report_push;
  logic                                           report_load;

  // Event queue and SLVERR attribution
  logic                                           ev_valid;
  stamped_event_t                                 ev_head;
  logic                                           ev_pop;
  logic                                           head_due;
  logic                                           head_at_fail;
  logic                                           fail_already_popped;

  // Output queues
  logic                                           cqe_q_push_ready;
  logic                                           cqe_q_valid;
  logic           [                CQE_REQ_W-1:0] cqe_q_data;
  logic                                           cqe_q_ready;
  logic                                           ackpsn_push_ready;
  logic                                           nak_push_ready;
  logic                                           err_push_ready;
  ack_report_t                                    nak_data;
  err_req_t                                       err_data;
  logic                                           ackpsn_q_valid;
  logic                                           nak_q_valid;
  logic                                           err_q_valid;
  logic           [  $clog2(CQE_BURSTS+1)-1:0]    cqe_outstanding;
  logic           [            CQE_COUNT_Q_W-1:0] cqe_q_count;
  logic                                           cqe_room;
  logic                                           cqe_written;

  // Flush done: a QP whose last CQE is formed waits for the written count to
  // reach the formed count at that CQE
  logic           [                         15:0] formed_r;
  logic           [                         15:0] written_r;
  logic                                           done_push_ready;
  logic                                           done_valid;
  done_t                                          done_head;
  done_t                                          done_push_data;
  logic                                           done_due;
  logic                                           take_done;

  // Flush and send completion skid buffers
  logic                                           flush_in_ready;
  logic                                           flush_valid;
  logic           [                     QP_W-1:0] flush_qp;
  logic                                           send_in_ready;
  logic                                           send_valid;
  send_cmpl_t                                     send;

  logic                                           space_ok;
  logic                                           take_flush;
  logic                                           take_fail;
  logic                                           take_event;
  logic                                           take_send;
  logic                                           head_placed;
  logic                                           release_placed;
  logic                                           req_fire;
  logic                                           wr_fire;
  logic                                           running_r;

  // Runs and the operation applied in this cycle
  logic                                           rsp_take;
  logic                                           live_r;
  logic           [                    RUN_W-1:0] run_count_r;
  logic                                           run_allowed;
  logic                                           run_event_ok;
  logic                                           run_send_ok;
  logic                                           run_take;
  logic                                           run_take_event;
  logic                                           run_take_send;
  logic                                           ev_taken;
  result_t                                        rsp_result;
  result_t                                        run_result;
  result_t                                        result;
  logic                                           apply_valid;
  logic                                           apply_live;
  logic                                           apply_event_valid;
  resp_event_t                                    apply_event;
  logic                                           apply_ok;

  // The input readies rise one cycle after reset ends, so that no input is
  // taken in reset and none depends on i_rst_n within the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Event queue
  tsh_cmpl_events u_events (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_running            (running_r),
      .i_event_valid        (i_event_valid),
      .o_event_ready        (o_event_ready),
      .i_event              (i_event),
      .i_b_valid            (i_b_valid),
      .i_b_resp             (i_b_resp),
      .o_head_valid         (ev_valid),
      .o_head               (ev_head),
      .o_head_due           (head_due),
      .i_pop                (ev_pop),
      .o_head_at_fail       (head_at_fail),
      .o_fail_already_popped(fail_already_popped),
      .i_take_fail          (take_fail)
  );

  // Owed reports. A failure sets its QP's bit the cycle after the write-back,
  // and a scan over 32 groups of 32 QPs takes one bit at a time into the
  // report register. The set waits a cycle in a register because the write
  // ready comes from the cache's arbiter late in the cycle, too late for the
  // 1,024-way decode.
  // A pending report never holds up the event queue, to avoid a deadlock: the
  // path manager's flush waits on the responder, whose output waits on placement
  // and on our event queue.
  assign scan_bits = owed_r[scan_group_r*OWED_GROUP_W+:OWED_GROUP_W];

  always_comb begin
    scan_hit = 1'b0;
    scan_bit = '0;
    for (int b = OWED_GROUP_W - 1; b >= 0; b--) begin
      if (scan_bits[b]) begin
        scan_hit = 1'b1;
        scan_bit = OWED_BIT_IDX_W'(b);
      end
    end
  end

  assign report_push = report_valid_r && nak_push_ready && err_push_ready;
  assign report_load = scan_hit && (!report_valid_r || report_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r         <= '0;
      scan_group_r   <= '0;
      report_valid_r <= 1'b0;
      report_qp_r    <= '0;
    end else begin
      if (report_load) begin
        owed_r[{scan_group_r, scan_bit}] <= 1'b0;
        report_qp_r <= {scan_group_r, scan_bit};
      end else begin
        scan_group_r <= scan_group_r + OWED_GROUP_IDX_W'(1);
      end
      if (owed_set_r) begin
        owed_r[owed_set_qp_r] <= 1'b1;
      end
      if (report_load) begin
        report_valid_r <= 1'b1;
      end else if (report_push) begin
        report_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_set_r <= 1'b0;
    end else begin
      owed_set_r <= wr_fire && push_fail_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire) begin
      owed_set_qp_r <= op_qp_r;
    end
  end

  always_comb begin
    nak_data        = '0;
    nak_data.qp     = report_qp_r;
    nak_data.kind   = RPT_NAK_REMOTE_OP;
    err_data        = '0;
    err_data.qp     = report_qp_r;
    err_data.status = ST_REMOTE_OP_ERR;
  end

  // Flushes and send completions wait in skid buffers, so their readies come
  // from flops
  tsh_skid #(
      .WIDTH(QP_W)
  ) u_flush_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_flush_valid && o_flush_ready),
      .o_ready(flush_in_ready),
      .i_data (i_flush.qp),
      .o_valid(flush_valid),
      .i_ready(take_flush),
      .o_data (flush_qp)
  );

  tsh_skid #(
      .WIDTH($bits(send_cmpl_t))
  ) u_send_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_send_cmpl_valid && o_send_cmpl_ready),
      .o_ready(send_in_ready),
      .i_data (i_send_cmpl),
      .o_valid(send_valid),
      .i_ready(take_send || run_take_send),
      .o_data (send)
  );

  assign o_flush_ready = running_r && flush_in_ready;
  assign o_send_cmpl_ready = running_r && send_in_ready;

  // Operation select. The CQE queue must hold a CQE still to be pushed and
  // the one this operation may bring. A due flush-done goes first, and
  // nothing else starts while the done queue is full, because any operation
  // can be the one that completes a flush.
  assign cqe_room = (cqe_q_count + CQE_COUNT_Q_W'(push_cqe_r)) < CQE_COUNT_Q_W'(CQE_QUEUE_DEPTH);
  assign space_ok = cqe_room && ackpsn_push_ready && done_push_ready && !done_due;
  assign take_done = (state_r == ST_IDLE) && i_rst_n && done_due;
  assign take_flush = (state_r == ST_IDLE) && i_rst_n && space_ok && flush_valid;
  assign take_fail   = (state_r == ST_IDLE) && i_rst_n && space_ok && !flush_valid
                       && head_at_fail && !fail_already_popped;
  assign take_event  = (state_r == ST_IDLE) && i_rst_n && space_ok && !flush_valid
                       && ev_valid && head_due && !head_at_fail && !fail_already_popped
                       && !head_placed;
  assign take_send   = (state_r == ST_IDLE) && i_rst_n && space_ok && !flush_valid
                       && !take_fail && !take_event && send_valid;
  assign ev_pop = take_fail || take_event || release_placed || run_take_event;
  assign ev_taken = take_event || run_take_event;

  // A placed event needs no context, it only marks its write for SLVERR
  // attribution, so it leaves once due without taking the sequencer.
  assign head_placed = (ev_head.event_data.kind == EV_PLACED);
  assign release_placed = i_rst_n && ev_valid && head_placed && head_due && !head_at_fail
                          && !fail_already_popped;

  always_ff @(posedge i_clk) begin
    if (take_done) begin
      op_r    <= OP_DONE;
      op_qp_r <= done_head.qp;
    end else if (take_flush) begin
      op_r    <= OP_FLUSH;
      op_qp_r <= flush_qp;
    end else if (take_fail) begin
      op_r       <= OP_FAIL;
      op_event_r <= ev_head.event_data;
      op_qp_r    <= ev_head.event_data.qp;
    end else if (take_event) begin
      op_r       <= OP_EVENT;
      op_event_r <= ev_head.event_data;
      op_qp_r    <= ev_head.event_data.qp;
    end else if (take_send) begin
      op_r      <= OP_SEND;
      op_send_r <= send;
      op_qp_r   <= send.qp;
    end
  end

  // Runs: after the response the lock is kept for the next event or send
  // completion of the same QP, one a cycle. A pending flush ends the run so
  // that it keeps its place ahead of later events.
  assign rsp_take = (state_r == ST_WAIT) && i_ctx_rsp_valid;
  assign run_allowed = ((op_r == OP_EVENT) && (op_event_r.kind inside {EV_PROGRESS, EV_RECV_CQE}))
                       || (op_r == OP_SEND);
  assign run_event_ok = (op_r == OP_EVENT) && ev_valid && head_due && !head_at_fail
                        && !fail_already_popped && (ev_head.event_data.kind inside {EV_PROGRESS, EV_RECV_CQE})
                        && (ev_head.event_data.qp == op_qp_r);
  assign run_send_ok = (op_r == OP_SEND) && send_valid && (send.qp == op_qp_r);
  assign run_take = (state_r == ST_RUN) && i_rst_n && cqe_room && !flush_valid && (run_event_ok || run_send_ok);
  assign run_take_event = run_take && (op_r == OP_EVENT);
  assign run_take_send = run_take && (op_r == OP_SEND);

  // Context lock sequence
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign wr_fire  = o_ctx_wr_valid && i_ctx_wr_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_done || take_flush || take_fail || take_event || take_send) begin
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
          state_nxt = run_allowed ? ST_RUN : ST_WRITE;
        end
      end
      ST_RUN: begin
        if (!run_take || (run_count_r == RUN_W'(RUN_LIMIT - 1))) begin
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

  // Operation on the locked context: the first from the response, the rest of
  // the run from the context as the run has left it
  assign rsp_result = apply_op(i_ctx_rsp_data, op_r, op_event_r, op_send_r, op_qp_r);
  assign run_result = apply_op(wr_r.data, op_r, ev_head.event_data, send, op_qp_r);
  assign result = rsp_take ? rsp_result : run_result;
  assign apply_valid = rsp_take || run_take;
  assign apply_live = rsp_take ? (i_ctx_rsp_data.db.state != QPS_RESET) : live_r;

  assign apply_event_valid = (rsp_take || run_take) && (op_r == OP_EVENT);
  assign apply_event = rsp_take ? op_event_r : ev_head.event_data;
  assign apply_ok = apply_live && !(rsp_take ? i_ctx_rsp_data.cmpl.place_failed : wr_r.data.cmpl.place_failed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_cqe_r    <= 1'b0;
      push_ackpsn_r <= 1'b0;
      push_fail_r   <= 1'b0;
      push_done_r   <= 1'b0;
      run_count_r   <= '0;
    end else begin
      push_cqe_r <= apply_valid && apply_live && result.cqe;
      if (rsp_take) begin
        push_ackpsn_r <= apply_live && result.ackpsn;
        push_fail_r   <= apply_live && result.fail;
        push_done_r   <= apply_live && result.done;
        run_count_r   <= RUN_W'(1);
      end else if (run_take) begin
        push_ackpsn_r <= push_ackpsn_r || (apply_live && result.ackpsn);
        push_done_r   <= push_done_r || (apply_live && result.done);
        run_count_r   <= run_count_r + RUN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_take) begin
      wr_r.qp   <= op_qp_r;
      wr_r.mask <= (i_ctx_rsp_data.db.state != QPS_RESET) ? CTX_MASK_CMPL : '0;
      live_r    <= (i_ctx_rsp_data.db.state != QPS_RESET);
    end
    if (apply_valid) begin
      wr_r.data        <= result.ctx;
      push_cqe_cq_r    <= result.cqe_cq;
      push_cqe_entry_r <= result.cqe_entry;
    end
    if (apply_valid && result.ackpsn) begin
      push_ackpsn_data_r.qp      <= op_qp_r;
      push_ackpsn_data_r.ack_psn <= apply_event.psn;
    end
  end

  // Lock age: from the response until the write-back is presented, the rule the
  // context store checks. The wait for the store's grant is not counted,
  // because up to seven other write-backs can be ahead of ours.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_age_r <= '0;
    end else if (rsp_take) begin
      lock_age_r <= 4'd1;
    end else if (o_ctx_wr_valid) begin
      lock_age_r <= '0;
    end else if (lock_age_r != '0) begin
      lock_age_r <= lock_age_r + 4'd1;
    end
  end

  // CQE requests and writer. Each CQE is pushed the cycle after its operation.
  tsh_fifo #(
      .WIDTH(CQE_REQ_W),
      .DEPTH(CQE_QUEUE_DEPTH)
  ) u_cqe_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(push_cqe_r),
      .o_push_ready(cqe_q_push_ready),
      .i_push_data({push_cqe_cq_r, push_cqe_entry_r}),
      .o_pop_valid(cqe_q_valid),
      .i_pop_ready(cqe_q_ready),
      .o_pop_data(cqe_q_data),
      .o_count(cqe_q_count)
  );

  logic cqe_idle;

  tsh_cmpl_cqe #(
      .MAX_BURSTS(CQE_BURSTS)
  ) u_cqe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cq_cfg(i_cq_cfg),
      .o_cq_pi(o_cq_pi),
      .i_req_valid(cqe_q_valid),
      .o_req_ready(cqe_q_ready),
      .i_req_cq(cqe_q_data[CQE_REQ_W-1:ENTRY_W]),
      .i_req_entry(cqe_q_data[ENTRY_W-1:0]),
      .o_aw_valid(o_aw_valid),
      .i_aw_ready(i_aw_ready),
      .o_aw(o_aw),
      .o_w_valid(o_w_valid),
      .i_w_ready(i_w_ready),
      .o_w(o_w),
      .i_b_valid(i_cqe_b_valid),
      .i_b_resp(i_cqe_b_resp),
      .o_done_valid(o_cqe_done_valid),
      .o_done(o_cqe_done),
      .o_written(cqe_written),
      .o_outstanding(cqe_outstanding),
      .o_idle(cqe_idle)
  );

  // Done queue. The formed count at the write-back includes the CQE that the
  // run's last operation pushes in the same cycle. Error responses advance the
  // written count too, so a lost QP-error CQE still ends the flush.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      formed_r  <= '0;
      written_r <= '0;
    end else begin
      formed_r <= formed_r + 16'(push_cqe_r);
      if (o_cqe_done_valid) begin
        written_r <= written_r + 16'(o_cqe_done.count);
      end
    end
  end

  assign done_push_data.qp     = op_qp_r;
  assign done_push_data.formed = formed_r + 16'(push_cqe_r);
  assign done_due              = done_valid && serial16_ge(written_r, done_head.formed);

  tsh_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DONE_QUEUE_DEPTH)
  ) u_done_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(wr_fire && push_done_r),
      .o_push_ready(done_push_ready),
      .i_push_data(done_push_data),
      .o_pop_valid(done_valid),
      .i_pop_ready(take_done),
      .o_pop_data(done_head),
      .o_count()
  );

  // ackPSN, NAK and error outputs
  tsh_fifo #(
      .WIDTH($bits(ackpsn_update_t)),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_ackpsn_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(wr_fire && push_ackpsn_r),
      .o_push_ready(ackpsn_push_ready),
      .i_push_data(push_ackpsn_data_r),
      .o_pop_valid(ackpsn_q_valid),
      .i_pop_ready(i_ackpsn_ready),
      .o_pop_data(o_ackpsn),
      .o_count()
  );

  tsh_fifo #(
      .WIDTH($bits(ack_report_t)),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_nak_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(report_push),
      .o_push_ready(nak_push_ready),
      .i_push_data(nak_data),
      .o_pop_valid(nak_q_valid),
      .i_pop_ready(i_nak_ready),
      .o_pop_data(o_nak),
      .o_count()
  );

  tsh_fifo #(
      .WIDTH($bits(err_req_t)),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_err_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(report_push),
      .o_push_ready(err_push_ready),
      .i_push_data(err_data),
      .o_pop_valid(err_q_valid),
      .i_pop_ready(i_err_ready),
      .o_pop_data(o_err),
      .o_count()
  );

  assign o_ackpsn_valid = ackpsn_q_valid;
  assign o_nak_valid    = nak_q_valid;
  assign o_err_valid    = err_q_valid;

  // Counters
  always_comb begin
    o_cnt = '0;
    o_cnt[CNT_CQE_WRITTEN] = cqe_written;
  end

  // Idle: no event, flush or send completion waiting, no operation or owed
  // error report, and the CQE writer empty with every response back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= (state_r == ST_IDLE) && !ev_valid && !flush_valid && !send_valid && !push_cqe_r
                && (cqe_q_count == '0) && cqe_idle && (owed_r == '0) && !owed_set_r && !report_valid_r
                && !err_q_valid;
    end
  end

  // Assertions
  logic [15:0] last_stamp_r;
  logic        released_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_any_r <= 1'b0;
      last_stamp_r   <= '0;
    end else if (ev_taken) begin
      released_any_r <= 1'b1;
      last_stamp_r   <= ev_head.stamp;
    end
  end

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_taken && released_any_r) |-> serial16_ge(
      ev_head.stamp, last_stamp_r
  ));

  a_release_after_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_taken |-> head_due);

  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && push_fail_r) |-> !owed_r[op_qp_r] && !(report_valid_r && (report_qp_r == op_qp_r))
                                 && !(owed_set_r && (owed_set_qp_r == op_qp_r)));

  a_cqe_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cqe_outstanding <= ($clog2(
      CQE_BURSTS + 1
  ))'(CQE_BURSTS));

  a_cqe_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_cqe_r |-> cqe_q_push_ready);

  a_run_same_qp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_take |-> ((op_r == OP_EVENT) ? (ev_head.event_data.qp == op_qp_r) : (send.qp == op_qp_r)));

  a_run_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_count_r <= RUN_W'(RUN_LIMIT));

  a_lock_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_age_r <= 4'(LOCK_LIMIT));

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(
      o_ctx_req
  )));

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(
      o_ctx_wr
  )));

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_fire && push_done_r) |-> done_push_ready);

  a_written_behind_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serial16_ge(formed_r, written_r));

  a_done_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && (op_r == OP_DONE)) |-> !push_cqe_r && !push_done_r && !push_ackpsn_r);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == ST_WAIT));

endmodule
