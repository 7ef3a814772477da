// Completion-ordering properties as concurrent SVA, bound into tsh_cmpl
module fv_cmpl_sva
  import tsh_pkg::*;
(
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_event_valid,
  input logic           o_event_ready,
  input stamped_event_t i_event,
  input logic           i_b_valid,
  input logic [1:0]     i_b_resp,
  input logic           ev_pop,
  input logic           take_event,
  input stamped_event_t ev_head,
  input logic           o_w_valid,
  input logic           i_w_ready,
  input mem_w_t         o_w,
  input logic           o_ackpsn_valid,
  input logic           i_ackpsn_ready,
  input ackpsn_update_t o_ackpsn,
  input logic           wr_fire,
  input logic [1:0]     op_r,
  input logic [QP_W-1:0] op_qp_r,
  input logic [1:0]     state_r,
  input resp_event_t    op_event_r,
  input logic           i_ctx_rsp_valid,
  input ctx_t           i_ctx_rsp_data
);

  localparam logic [1:0] OP_EVENT = 2'd0;
  localparam logic [1:0] OP_FLUSH = 2'd2;
  localparam logic [1:0] ST_WAIT = 2'd2;

  // a is at or after b in 16-bit serial order
  function automatic logic serial16_ge(input logic [15:0] a, input logic [15:0] b);
    return ((a - b) & 16'h8000) == 16'h0000;
  endfunction

  // Only receive completions and QP errors keep their immediate, length and status
  function automatic stamped_event_t as_queued(input stamped_event_t e);
    stamped_event_t q;
    q = e;
    if (!(e.event_data.kind inside {EV_RECV_CQE, EV_QP_ERROR})) begin
      q.event_data.imm        = '0;
      q.event_data.msg_length = '0;
      q.event_data.status     = ST_OK;
    end
    return q;
  endfunction

  // Arrival order, B count and released work
  stamped_event_t arrived [$];
  resp_event_t    released_cqe [$];
  resp_event_t    released_progress [$];
  logic [15:0]    b_seen;
  logic [15:0]    failing [$];
  int unsigned    pushed;
  int unsigned    popped;
  int unsigned    arrival [$];
  logic           failed [NUM_QP];
  int unsigned    failed_until [NUM_QP];
  logic           expect_ok;
  stamped_event_t expect_head;
  logic           head_doomed;
  resp_event_t    cqe_front;
  resp_event_t    progress_front;
  logic           cqe_known;
  logic           progress_known;
  logic           popped_any;
  logic [15:0]    last_pop_stamp;
  logic           op_doomed;
  logic           event_answer;
  logic           event_released;

  logic         written_any;
  logic [151:0] last_written;
  logic [255:0] entry;
  logic         cqe_fire;
  logic         cqe_recv;
  logic         cqe_ok;

  assign entry    = o_w.strb[0] ? o_w.data[255:0] : o_w.data[511:256];
  assign cqe_fire = o_w_valid && i_w_ready;
  assign cqe_recv = (entry[103:96] == CQE_WRITE_IMM_RECV);
  assign cqe_ok   = (entry[111:104] == ST_OK);

  // An event is released when its locked read shows a live QP with no failure
  assign event_answer   = (state_r == ST_WAIT) && i_ctx_rsp_valid && (op_r == OP_EVENT);
  assign event_released = event_answer && (i_ctx_rsp_data.db.state != QPS_RESET)
                          && !i_ctx_rsp_data.cmpl.place_failed;

  always_comb begin
    expect_ok   = (arrived.size() > 0);
    expect_head = expect_ok ? arrived[0] : '0;
    head_doomed = expect_ok && failed[expect_head.event_data.qp]
                  && (arrival[0] < failed_until[expect_head.event_data.qp]);
    cqe_known      = (released_cqe.size() > 0);
    cqe_front      = cqe_known ? released_cqe[0] : '0;
    progress_known = (released_progress.size() > 0);
    progress_front = progress_known ? released_progress[0] : '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived.delete();
      arrival.delete();
      released_cqe.delete();
      released_progress.delete();
      failing.delete();
      b_seen = '0;
      popped_any = 1'b0;
      written_any = 1'b0;
      op_doomed = 1'b0;
      pushed = 0;
      popped = 0;
      for (int q = 0; q < NUM_QP; q++) begin
        failed[q]       = 1'b0;
        failed_until[q] = '1;
      end
    end else begin
      if (i_event_valid && o_event_ready) begin
        arrived.push_back(as_queued(i_event));
        arrival.push_back(pushed);
        pushed++;
      end
      if (i_b_valid) begin
        b_seen = b_seen + 16'd1;
        // A failing B of a write whose event already left was charged to that event
        if ((i_b_resp != AXI_OKAY) && !(popped_any && serial16_ge(last_pop_stamp, b_seen))) begin
          failing.push_back(b_seen);
        end
      end
      if (ev_pop && expect_ok) begin
        // The first event stamped at or beyond a failing B fails its QP
        while ((failing.size() > 0) && serial16_ge(expect_head.stamp, failing[0])) begin
          void'(failing.pop_front());
          failed[expect_head.event_data.qp]       = 1'b1;
          failed_until[expect_head.event_data.qp] = '1;
        end
        if (take_event) begin
          op_doomed = head_doomed;
        end
        popped_any     = 1'b1;
        last_pop_stamp = expect_head.stamp;
        void'(arrived.pop_front());
        void'(arrival.pop_front());
        popped++;
      end
      if (event_released && (op_event_r.kind == EV_RECV_CQE)) begin
        released_cqe.push_back(op_event_r);
      end
      if (event_released && (op_event_r.kind == EV_PROGRESS)) begin
        released_progress.push_back(op_event_r);
      end
      if (wr_fire && (op_r == OP_FLUSH) && failed[op_qp_r]) begin
        failed_until[op_qp_r] = pushed;
      end
      if (cqe_fire && cqe_recv && cqe_known) begin
        void'(released_cqe.pop_front());
      end
      if (cqe_fire && cqe_recv) begin
        written_any  = 1'b1;
        last_written = entry[151:0];
      end
      if (o_ackpsn_valid && i_ackpsn_ready && progress_known) begin
        void'(released_progress.pop_front());
      end
    end
  end

  // Events leave the queue in arrival order, and are released in that order
  a_fv_ordered_pop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_pop |-> (expect_ok && (ev_head == expect_head)));

  a_fv_ordered_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_event |-> (expect_ok && (ev_head == expect_head)));

  // Released only once the placement B count has reached the stamp
  a_fv_release_after_b : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_event |-> serial16_ge(b_seen, ev_head.stamp));

  // No success for a QP charged with a SLVERR: its locked read shows the failure
  a_fv_no_cqe_after_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_answer && op_doomed && (op_event_r.kind == EV_RECV_CQE)) |-> !event_released);

  a_fv_no_progress_after_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_answer && op_doomed && (op_event_r.kind == EV_PROGRESS)) |-> !event_released);

  // Receive CQEs come only from released receive completions, once each and in
  // release order. The testbench holds W ready low for any length of time, so
  // here the latency bound of the proof becomes a write that must follow.
  a_fv_cqe_released : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && cqe_recv) |-> (cqe_known && cqe_ok));

  a_fv_cqe_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && cqe_recv && written_any) |-> (entry[151:0] != last_written));

  a_fv_ordered_cqe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && cqe_recv && cqe_known) |-> ((entry[31:0] == cqe_front.imm) && (entry[151:128] == cqe_front.psn)));

  a_fv_cqe_in_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_released && (op_event_r.kind == EV_RECV_CQE)) |-> s_eventually (cqe_fire && cqe_recv));

  // ackPSN updates leave in release order
  a_fv_ordered_ackpsn : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ackpsn_valid && i_ackpsn_ready) |-> (progress_known && (o_ackpsn.ack_psn == progress_front.psn)
                                            && (o_ackpsn.qp == progress_front.qp)));

endmodule

bind tsh_cmpl fv_cmpl_sva u_fv_cmpl_sva (.*, .op_r({op_r}), .state_r({state_r}));
