// Formal harness of completion ordering: two QPs, five events, eight writes
module fv_cmpl
  import tsh_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_offer_event,
  input event_kind_e          i_event_kind,
  input logic                 i_event_qp,
  input logic                 i_issue_write,
  input logic                 i_b_valid,
  input logic                 i_b_error,
  input logic                 i_offer_send,
  input send_cmpl_t           i_send_cmpl,
  input logic                 i_offer_flush,
  input err_req_t             i_flush,
  input logic                 i_ctx_req_ready,
  input logic                 i_ctx_rsp_now,
  input logic                 i_ctx_wr_ready,
  input logic                 i_aw_ready,
  input logic                 i_w_ready,
  input logic                 i_cqe_b_valid,
  input logic [1:0]           i_cqe_b_resp,
  input logic                 i_ackpsn_ready,
  input logic                 i_nak_ready,
  input logic                 i_err_ready
);

  localparam int MAX_EVENTS = 5;
  localparam int MAX_WRITES = 8;
  localparam int TAG_W = 3;
  localparam int CQE_LATENCY = 9;

  typedef logic [TAG_W-1:0] tag_t;

  // Reset for one cycle, then free running
  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n      <= 1'b1;
    past_valid <= 1'b1;
  end

  // Free constants: held from an unknown start value
  logic [PSN_W-1:0]           psn_base;
  qp_state_e [1:0]            start_state;
  logic [1:0]                 start_reserved;
  logic [1:0]                 start_inflight;
  tag_t                       watch_tag;

  always_ff @(posedge i_clk) begin
    psn_base       <= psn_base;
    start_state    <= start_state;
    start_reserved <= start_reserved;
    start_inflight <= start_inflight;
    watch_tag      <= watch_tag;
  end

  // Fields the unit does not look at are held at zero to keep the model small
  port_cfg_t            cfg;
  cq_cfg_t [NUM_CQ-1:0] cq_cfg;
  ctx_t [1:0]           ctx_start;

  always_comb begin
    cfg    = '0;
    cq_cfg = '0;
    for (int c = 0; c < NUM_CQ; c++) begin
      cq_cfg[c].valid    = 1'b1;
      cq_cfg[c].log_size = 4'd2;
    end
    for (int q = 0; q < 2; q++) begin
      ctx_start[q]                     = '0;
      ctx_start[q].cfg.recv_cq         = CQ_W'(2 * q);
      ctx_start[q].cfg.send_cq         = CQ_W'(2 * q + 1);
      ctx_start[q].db.state            = start_state[q];
      ctx_start[q].db.err_cqe_reserved = start_reserved[q];
      ctx_start[q].inflight.nonempty   = start_inflight[q];
    end
  end

  // Design under test
  logic              event_valid;
  logic              event_ready;
  stamped_event_t    event_data;
  logic              send_valid;
  logic              send_ready;
  send_cmpl_t        send_data;
  logic              flush_valid;
  logic              flush_ready;
  err_req_t          flush_data;
  logic              ctx_req_valid;
  ctx_req_t          ctx_req;
  logic              ctx_rsp_valid;
  ctx_t              ctx_rsp_data;
  logic              ctx_wr_valid;
  ctx_wr_t           ctx_wr;
  logic              aw_valid;
  mem_a_t            aw;
  logic              w_valid;
  mem_w_t            w;
  logic              cqe_done_valid;
  cqe_done_t         cqe_done;
  logic              ackpsn_valid;
  ackpsn_update_t    ackpsn;
  logic              nak_valid;
  ack_report_t       nak;
  logic              err_valid;
  err_req_t          err;
  logic              placement_b;

  tsh_cmpl u_dut (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_cq_cfg(cq_cfg),
    .o_cq_pi(),
    .i_event_valid(event_valid),
    .o_event_ready(event_ready),
    .i_event(event_data),
    .i_b_valid(placement_b),
    .i_b_resp(i_b_error ? AXI_SLVERR : AXI_OKAY),
    .i_send_cmpl_valid(send_valid),
    .o_send_cmpl_ready(send_ready),
    .i_send_cmpl(send_data),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(i_ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_aw_valid(aw_valid),
    .i_aw_ready(i_aw_ready),
    .o_aw(aw),
    .o_w_valid(w_valid),
    .i_w_ready(i_w_ready),
    .o_w(w),
    .i_cqe_b_valid(i_cqe_b_valid),
    .i_cqe_b_resp(i_cqe_b_resp),
    .o_cqe_done_valid(cqe_done_valid),
    .o_cqe_done(cqe_done),
    .o_ackpsn_valid(ackpsn_valid),
    .i_ackpsn_ready(i_ackpsn_ready),
    .o_ackpsn(ackpsn),
    .o_nak_valid(nak_valid),
    .i_nak_ready(i_nak_ready),
    .o_nak(nak),
    .o_err_valid(err_valid),
    .i_err_ready(i_err_ready),
    .o_err(err),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush(flush_data),
    .o_cnt()
  );

  // Placement writes and their B responses
  logic [3:0] writes_issued;
  logic [3:0] b_seen;
  logic [MAX_WRITES:1] b_failed;

  assign placement_b = i_b_valid && (b_seen < writes_issued);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      writes_issued <= '0;
      b_seen        <= '0;
      b_failed      <= '0;
    end else begin
      if (i_issue_write && (writes_issued < 4'(MAX_WRITES))) begin
        writes_issued <= writes_issued + 4'd1;
      end
      if (placement_b) begin
        b_seen <= b_seen + 4'd1;
        if (i_b_error) begin
          b_failed[b_seen + 4'd1] <= 1'b1;
        end
      end
    end
  end

  // Events: the tag is the arrival number, carried in imm and in the PSN offset
  logic [3:0]         pushed;
  tag_t               next_tag;
  logic [15:0]        stamp_of [MAX_EVENTS];
  logic               qp_of [MAX_EVENTS];
  event_kind_e        kind_of [MAX_EVENTS];
  logic               offer_r;
  stamped_event_t     offer_data_r;

  assign event_valid = offer_r;
  assign event_data  = offer_data_r;
  assign next_tag    = pushed[TAG_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pushed  <= '0;
      offer_r <= 1'b0;
    end else begin
      if (offer_r && event_ready) begin
        offer_r                         <= 1'b0;
        pushed                          <= pushed + 4'd1;
        stamp_of[next_tag]              <= offer_data_r.stamp;
        qp_of[next_tag]                 <= offer_data_r.event_data.qp[0];
        kind_of[next_tag]               <= offer_data_r.event_data.kind;
      end else if (!offer_r && i_offer_event && (pushed < 4'(MAX_EVENTS))) begin
        offer_r                         <= 1'b1;
        offer_data_r                    <= '0;
        offer_data_r.stamp              <= 16'(writes_issued);
        offer_data_r.event_data.kind    <= i_event_kind;
        offer_data_r.event_data.qp      <= QP_W'(i_event_qp);
        offer_data_r.event_data.psn     <= psn_base + PSN_W'(next_tag);
        offer_data_r.event_data.imm     <= 32'(next_tag);
        offer_data_r.event_data.status  <= ST_REMOTE_OP_ERR;
      end
    end
  end

  // Send completions and flushes, held until taken
  logic send_r;
  logic flush_r;

  assign send_valid  = send_r;
  assign flush_valid = flush_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      send_r  <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      if (send_r && send_ready) begin
        send_r <= 1'b0;
      end else if (!send_r && i_offer_send) begin
        send_r            <= 1'b1;
        send_data         <= '0;
        send_data.qp      <= QP_W'(i_send_cmpl.qp[0]);
        send_data.imm     <= i_send_cmpl.imm;
        send_data.status  <= i_send_cmpl.status;
      end
      if (flush_r && flush_ready) begin
        flush_r <= 1'b0;
      end else if (!flush_r && i_offer_flush) begin
        flush_r           <= 1'b1;
        flush_data        <= '0;
        flush_data.qp     <= QP_W'(i_flush.qp[0]);
        flush_data.status <= ST_FLUSHED;
      end
    end
  end

  // Context store of two QPs, one lock. Only the unit's own group is kept, the
  // rest of each context stays at its start value.
  ctx_cmpl_t [1:0] cmpl_of;
  logic            rsp_due;
  logic            rsp_qp;

  assign ctx_rsp_valid = rsp_due && i_ctx_rsp_now;

  always_comb begin
    ctx_rsp_data      = ctx_start[rsp_qp];
    ctx_rsp_data.cmpl = cmpl_of[rsp_qp];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cmpl_of[0] <= ctx_start[0].cmpl;
      cmpl_of[1] <= ctx_start[1].cmpl;
      rsp_due    <= 1'b0;
    end else begin
      if (ctx_req_valid && i_ctx_req_ready) begin
        rsp_due <= 1'b1;
        rsp_qp  <= ctx_req.qp[0];
      end else if (ctx_rsp_valid) begin
        rsp_due <= 1'b0;
      end
      if (ctx_wr_valid && i_ctx_wr_ready && ctx_wr.mask[CTX_CMPL_LO]) begin
        cmpl_of[ctx_wr.qp[0]] <= ctx_wr.data.cmpl;
      end
    end
  end

  // CQE B responses only for bursts whose last beat is written
  logic [3:0] cqe_written;
  logic [3:0] cqe_answered;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cqe_written  <= '0;
      cqe_answered <= '0;
    end else begin
      if (w_valid && i_w_ready && w.last) begin
        cqe_written <= cqe_written + 4'd1;
      end
      if (i_cqe_b_valid) begin
        cqe_answered <= cqe_answered + 4'd1;
      end
    end
  end

  // A flushed QP stays in error, so the responder sends it only its flush
  // event, once, and nothing after that event
  logic [1:0] flushed;
  logic [1:0] flush_event_sent;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      flushed          <= '0;
      flush_event_sent <= '0;
    end else begin
      if (flush_r) begin
        flushed[flush_data.qp[0]] <= 1'b1;
      end
      if (!offer_r && i_offer_event && (pushed < 4'(MAX_EVENTS)) && (i_event_kind == EV_QP_ERROR)) begin
        flush_event_sent[i_event_qp] <= 1'b1;
      end
    end
  end

  // Environment
  always_comb begin
    if (i_offer_event) begin
      assume (!flush_event_sent[i_event_qp]);
      if (flushed[i_event_qp] || (flush_r && (flush_data.qp[0] == i_event_qp))) begin
        assume (i_event_kind == EV_QP_ERROR);
      end
    end
    // PSNs start in the last 256 before the wrap
    assume (psn_base[PSN_W-1:8] == '1);
`ifdef COVER_READY
    assume (i_ctx_req_ready && i_ctx_wr_ready && i_aw_ready && i_w_ready && i_ackpsn_ready);
    assume (i_ctx_rsp_now == rsp_due);
`endif
    for (int q = 0; q < 2; q++) begin
      assume (start_state[q] inside {QPS_RTR, QPS_RTS, QPS_ERROR});
    end
    if (!rsp_due) begin
      assume (!i_ctx_rsp_now);
    end
    if (i_cqe_b_valid) begin
      assume (cqe_answered < cqe_written);
    end
  end

  // Ready signals are never low two cycles running
  logic ctx_req_stall_r;
  logic ctx_rsp_stall_r;
  logic ctx_wr_stall_r;
  logic aw_stall_r;
  logic w_stall_r;
  logic cqe_b_stall_r;
  logic ackpsn_stall_r;

  always_ff @(posedge i_clk) begin
    ctx_req_stall_r <= ctx_req_valid && !i_ctx_req_ready;
    ctx_rsp_stall_r <= rsp_due && !i_ctx_rsp_now;
    ctx_wr_stall_r  <= ctx_wr_valid && !i_ctx_wr_ready;
    aw_stall_r      <= aw_valid && !i_aw_ready;
    w_stall_r       <= w_valid && !i_w_ready;
    cqe_b_stall_r   <= (cqe_answered < cqe_written) && !i_cqe_b_valid;
    ackpsn_stall_r  <= ackpsn_valid && !i_ackpsn_ready;
  end

  always_comb begin
    if (past_valid && rst_n) begin
      if (ctx_req_stall_r) assume (i_ctx_req_ready);
      if (ctx_rsp_stall_r) assume (i_ctx_rsp_now || !rsp_due);
      if (ctx_wr_stall_r) assume (i_ctx_wr_ready);
      if (aw_stall_r) assume (i_aw_ready);
      if (w_stall_r) assume (i_w_ready);
      if (cqe_b_stall_r) assume (i_cqe_b_valid);
      if (ackpsn_stall_r) assume (i_ackpsn_ready);
    end
  end

  // Reference: the QP charged with a SLVERR is that of the first event
  // stamped at or beyond the failing B; it and the QP's later events fail.
  function automatic logic doomed(input tag_t tag);
    logic hit;
    hit = 1'b0;
    for (int n = 1; n <= MAX_WRITES; n++) begin
      if (b_failed[n]) begin
        logic found;
        found = 1'b0;
        for (int e = 0; e < MAX_EVENTS; e++) begin
          if (!found && (4'(e) < pushed) && (stamp_of[e] >= 16'(n))) begin
            found = 1'b1;
            if ((tag_t'(e) <= tag) && (qp_of[e] == qp_of[tag])) begin
              hit = 1'b1;
            end
          end
        end
      end
    end
    return hit;
  endfunction

  // Release points inside the unit. A taken event is released only if its
  // locked read shows a live QP that no SLVERR has failed.
  logic             take;
  stamped_event_t   head;
  tag_t             head_tag;
  logic             pop;
  logic             released;
  tag_t             released_tag;

  assign take         = u_dut.ev_taken;
  assign pop          = u_dut.ev_pop;
  assign head         = u_dut.ev_head;
  assign head_tag     = tag_t'(head.event_data.psn - psn_base);
  assign released     = u_dut.apply_event_valid && u_dut.apply_ok;
  assign released_tag = tag_t'(u_dut.apply_event.psn - psn_base);

  // Outputs seen by the harness. A beat holds up to two entries, the lower
  // half first.
  logic             w_fire;
  logic [255:0]     lo_entry;
  logic [255:0]     hi_entry;
  logic             lo_fire;
  logic             hi_fire;
  tag_t             lo_tag;
  tag_t             hi_tag;
  logic             ackpsn_fire;
  tag_t             ackpsn_tag;

  assign w_fire      = w_valid && i_w_ready;
  assign lo_entry    = w.data[255:0];
  assign hi_entry    = w.data[511:256];
  assign lo_fire     = w_fire && w.strb[0] && (lo_entry[103:96] == CQE_WRITE_IMM_RECV)
                       && (lo_entry[111:104] == ST_OK);
  assign hi_fire     = w_fire && w.strb[CQE_BYTES] && (hi_entry[103:96] == CQE_WRITE_IMM_RECV)
                       && (hi_entry[111:104] == ST_OK);
  assign lo_tag      = lo_entry[TAG_W-1:0];
  assign hi_tag      = hi_entry[TAG_W-1:0];
  assign ackpsn_fire = ackpsn_valid && i_ackpsn_ready;
  assign ackpsn_tag  = tag_t'(ackpsn.ack_psn - psn_base);

  logic [3:0]            popped;
  logic                  released_any;
  tag_t                  last_released;
  logic                  cqe_any;
  tag_t                  last_cqe;
  logic                  ackpsn_any;
  tag_t                  last_ackpsn;
  logic [MAX_EVENTS-1:0] written;
  logic                  lo_error;
  logic                  hi_error;
  logic                  lo_error_qp;
  logic                  hi_error_qp;
  logic [3:0]            cqe_pending [2];
  logic [3:0]            last_burst [2];
  logic                  done_set;
  logic                  done_qp;
  logic                  watch_open;
  logic [5:0]            watch_age;

  assign lo_error    = w_fire && w.strb[0] && (lo_entry[103:96] == CQE_QP_ERROR);
  assign hi_error    = w_fire && w.strb[CQE_BYTES] && (hi_entry[103:96] == CQE_QP_ERROR);
  assign lo_error_qp = lo_entry[80];
  assign hi_error_qp = hi_entry[80];
  assign done_set    = ctx_wr_valid && i_ctx_wr_ready && ctx_wr.mask[CTX_CMPL_LO] && ctx_wr.data.cmpl.flush_done
                       && !cmpl_of[ctx_wr.qp[0]].flush_done;
  assign done_qp     = ctx_wr.qp[0];

  // A receive completion that the responder sent for QP q and that is neither
  // written (before the entry of the same beat's upper half) nor failed
  function automatic logic recv_unwritten(input logic q, input logic upper);
    logic hit;
    hit = 1'b0;
    for (int e = 0; e < MAX_EVENTS; e++) begin
      if ((4'(e) < pushed) && (kind_of[e] == EV_RECV_CQE) && (qp_of[e] == q) && !written[e]
          && !doomed(tag_t'(e)) && !(upper && lo_fire && (lo_tag == tag_t'(e)))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // CQEs of each QP formed and not yet on W, and the last burst that held one
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cqe_pending[0] <= '0;
      cqe_pending[1] <= '0;
      last_burst[0]  <= '0;
      last_burst[1]  <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        cqe_pending[q] <= cqe_pending[q]
                          + 4'(u_dut.push_cqe_r && (u_dut.push_cqe_entry_r[80] == 1'(q)))
                          - 4'(w_fire && w.strb[0] && (lo_entry[80] == 1'(q)))
                          - 4'(w_fire && w.strb[CQE_BYTES] && (hi_entry[80] == 1'(q)));
        if (w_fire && ((w.strb[0] && (lo_entry[80] == 1'(q))) || (w.strb[CQE_BYTES] && (hi_entry[80] == 1'(q))))) begin
          last_burst[q] <= cqe_written + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      popped       <= '0;
      released_any <= 1'b0;
      cqe_any      <= 1'b0;
      ackpsn_any   <= 1'b0;
      written      <= '0;
      watch_open   <= 1'b0;
      watch_age    <= '0;
    end else begin
      if (pop) begin
        popped <= popped + 4'd1;
      end
      if (take) begin
        released_any  <= 1'b1;
        last_released <= head_tag;
      end
      if (lo_fire || hi_fire) begin
        cqe_any  <= 1'b1;
        last_cqe <= hi_fire ? hi_tag : lo_tag;
      end
      if (lo_fire) begin
        written[lo_tag] <= 1'b1;
      end
      if (hi_fire) begin
        written[hi_tag] <= 1'b1;
      end
      if (ackpsn_fire) begin
        ackpsn_any  <= 1'b1;
        last_ackpsn <= ackpsn_tag;
      end
      if (released && (released_tag == watch_tag) && (u_dut.apply_event.kind == EV_RECV_CQE)) begin
        watch_open <= 1'b1;
      end else if ((lo_fire && (lo_tag == watch_tag)) || (hi_fire && (hi_tag == watch_tag))) begin
        watch_open <= 1'b0;
      end
      if (watch_open) begin
        watch_age <= watch_age + 6'd1;
      end
    end
  end

  // Properties, each with a cover of the case that can break it
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // Events leave the queue in arrival order, released or discarded
      if (pop) begin
        ordered_pop : assert (head_tag == popped[TAG_W-1:0]);
      end
      if (take && released_any) begin
        ordered_release : assert (head_tag > last_released);
      end
      if (lo_fire && cqe_any) begin
        ordered_cqe : assert (lo_tag > last_cqe);
      end
      if (hi_fire && (cqe_any || lo_fire)) begin
        ordered_cqe_hi : assert (hi_tag > (lo_fire ? lo_tag : last_cqe));
      end
      if (ackpsn_fire && ackpsn_any) begin
        ordered_ackpsn : assert (ackpsn_tag > last_ackpsn);
      end
      ordered_pop_c : cover (pop && (popped >= 4'd2));
      ordered_release_c : cover (take && released_any);
      ordered_cqe_c : cover ((lo_fire || hi_fire) && cqe_any);
      ordered_ackpsn_c : cover (ackpsn_fire && ackpsn_any);

      // Released only once its placement B count is reached
      if (take) begin
        release_after_b : assert (b_seen >= 4'(stamp_of[head_tag]));
      end
      release_after_b_c : cover (take && (stamp_of[head_tag] >= 16'd2));

      // Every receive CQE written once, and within the latency bound
      if (lo_fire) begin
        cqe_once : assert (!written[lo_tag] && (lo_tag < MAX_EVENTS));
        cqe_released : assert (kind_of[lo_tag] == EV_RECV_CQE);
      end
      if (hi_fire) begin
        cqe_once_hi : assert (!written[hi_tag] && (hi_tag < MAX_EVENTS) && !(lo_fire && (lo_tag == hi_tag)));
        cqe_released_hi : assert (kind_of[hi_tag] == EV_RECV_CQE);
      end
      if (watch_open) begin
        cqe_in_time : assert (watch_age < 6'(CQE_LATENCY));
      end
      cqe_once_c : cover ((lo_fire || hi_fire) && (written != '0));
      cqe_released_c : cover ((lo_fire || hi_fire) && (kind_of[0] != EV_RECV_CQE));
      cqe_in_time_c : cover (watch_open && ((lo_fire && (lo_tag == watch_tag)) || (hi_fire && (hi_tag == watch_tag))));

      // No success after a SLVERR charged to the QP
      if (lo_fire) begin
        no_cqe_after_error : assert (!doomed(lo_tag));
      end
      if (hi_fire) begin
        no_cqe_after_error_hi : assert (!doomed(hi_tag));
      end
      if (ackpsn_fire) begin
        no_progress_after_error : assert (!doomed(ackpsn_tag));
      end
      no_cqe_after_error_c : cover ((lo_fire || hi_fire) && (b_failed != '0));
      no_progress_after_error_c : cover (ackpsn_fire && (b_failed != '0));

      // No QP error CQE while a receive completion of its QP is unwritten
      if (lo_error) begin
        error_after_recv : assert (!recv_unwritten(lo_error_qp, 1'b0));
      end
      if (hi_error) begin
        error_after_recv_hi : assert (!recv_unwritten(hi_error_qp, 1'b1));
      end
      error_after_recv_c : cover ((lo_error && flushed[lo_error_qp]) || (hi_error && flushed[hi_error_qp]));

      // A flush is done only once every CQE of its QP has had its write response
      if (done_set) begin
        done_after_written : assert ((cqe_pending[done_qp] == '0) && (cqe_answered >= last_burst[done_qp]));
      end
      done_after_written_c : cover (done_set && flushed[done_qp]);
    end
  end

endmodule
