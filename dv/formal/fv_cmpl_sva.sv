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
  input logic           ev_taken,
  input stamped_event_t ev_head,
  input logic           o_w_valid,
  input logic           i_w_ready,
  input mem_w_t         o_w,
  input logic           o_ackpsn_valid,
  input logic           i_ackpsn_ready,
  input ackpsn_update_t o_ackpsn,
  input logic           wr_fire,
  input logic           o_ctx_wr_valid,
  input ctx_wr_t        o_ctx_wr,
  input logic           push_cqe_r,
  input logic [CQE_BYTES*8-1:0] push_cqe_entry_r,
  input logic           i_cqe_b_valid,
  input logic [2:0]     op_r,
  input logic [QP_W-1:0] op_qp_r,
  input logic           apply_event_valid,
  input resp_event_t    apply_event,
  input logic           apply_ok
);

  localparam logic [2:0] OP_FLUSH = 3'd2;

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
  logic           doomed_taken [$];
  logic           op_doomed;
  logic           event_released;

  // A beat holds up to two entries, the lower half first
  logic         written_any;
  logic [151:0] last_written;
  logic [255:0] entry_lo;
  logic [255:0] entry_hi;
  logic         cqe_fire;
  logic         lo_recv;
  logic         hi_recv;
  logic         lo_ok;
  logic         hi_ok;
  resp_event_t  hi_front;
  logic         hi_known;
  logic [151:0] hi_previous;
  logic         progress_match;

  // Every CQE from its push into the CQE queue to its write response
  logic [151:0]    formed_entries [$];
  logic [QP_W-1:0] written_qp [$];
  int unsigned     written_burst [$];
  int unsigned     bursts_written;
  int unsigned     bursts_answered;
  int unsigned     open_of [NUM_QP];
  logic            lo_any;
  logic            hi_any;
  logic            lo_error;
  logic            hi_error;
  logic [QP_W-1:0] lo_qp;
  logic [QP_W-1:0] hi_qp;
  logic            lo_error_early;
  logic            hi_error_early;
  logic            lo_formed_match;
  logic            hi_formed_match;

  assign entry_lo = o_w.data[255:0];
  assign entry_hi = o_w.data[511:256];
  assign cqe_fire = o_w_valid && i_w_ready;
  assign lo_recv  = o_w.strb[0] && (entry_lo[103:96] == CQE_WRITE_IMM_RECV);
  assign hi_recv  = o_w.strb[CQE_BYTES] && (entry_hi[103:96] == CQE_WRITE_IMM_RECV);
  assign lo_ok    = (entry_lo[111:104] == ST_OK);
  assign hi_ok    = (entry_hi[111:104] == ST_OK);

  // An event is released when its locked context shows a live QP with no failure
  assign event_released = apply_event_valid && apply_ok;

  // The event applied now was taken now (in a run) or is the oldest one taken
  assign op_doomed = (doomed_taken.size() > 0) ? doomed_taken[0] : (ev_taken && head_doomed);

  always_comb begin
    expect_ok   = (arrived.size() > 0);
    expect_head = expect_ok ? arrived[0] : '0;
    head_doomed = expect_ok && failed[expect_head.event_data.qp]
                  && (arrival[0] < failed_until[expect_head.event_data.qp]);
    cqe_known      = (released_cqe.size() > 0);
    cqe_front      = cqe_known ? released_cqe[0] : '0;
    hi_known       = lo_recv ? (released_cqe.size() > 1) : cqe_known;
    hi_front       = lo_recv ? ((released_cqe.size() > 1) ? released_cqe[1] : '0) : cqe_front;
    hi_previous    = lo_recv ? entry_lo[151:0] : last_written;
    progress_match = 1'b0;
    for (int i = 0; i < released_progress.size(); i++) begin
      if (released_progress[i].qp != o_ackpsn.qp) break;
      if (released_progress[i].psn == o_ackpsn.ack_psn) progress_match = 1'b1;
    end
    progress_known = (released_progress.size() > 0);
    progress_front = progress_known ? released_progress[0] : '0;

    // A QP error CQE while a completion that the responder released for its
    // QP is still in the event queue or released and unwritten
    lo_any         = o_w.strb[0];
    hi_any         = o_w.strb[CQE_BYTES];
    lo_error       = lo_any && (entry_lo[103:96] == CQE_QP_ERROR);
    hi_error       = hi_any && (entry_hi[103:96] == CQE_QP_ERROR);
    lo_qp          = entry_lo[80+:QP_W];
    hi_qp          = entry_hi[80+:QP_W];
    lo_error_early = 1'b0;
    hi_error_early = 1'b0;
    for (int i = 0; i < released_cqe.size(); i++) begin
      if (released_cqe[i].qp == lo_qp) lo_error_early = 1'b1;
      if ((released_cqe[i].qp == hi_qp) && !(lo_recv && (i == 0))) hi_error_early = 1'b1;
    end
    for (int i = 0; i < arrived.size(); i++) begin
      if (arrived[i].event_data.kind == EV_RECV_CQE) begin
        if (arrived[i].event_data.qp == lo_qp) lo_error_early = 1'b1;
        if (arrived[i].event_data.qp == hi_qp) hi_error_early = 1'b1;
      end
    end

    // CQEs of every CQ leave in the order they were formed
    lo_formed_match = (formed_entries.size() > 0) && (entry_lo[151:0] == formed_entries[0]);
    hi_formed_match = lo_any ? ((formed_entries.size() > 1) && (entry_hi[151:0] == formed_entries[1]))
                             : ((formed_entries.size() > 0) && (entry_hi[151:0] == formed_entries[0]));
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived.delete();
      arrival.delete();
      released_cqe.delete();
      released_progress.delete();
      failing.delete();
      doomed_taken.delete();
      b_seen = '0;
      formed_entries.delete();
      written_qp.delete();
      written_burst.delete();
      bursts_written = 0;
      bursts_answered = 0;
      popped_any = 1'b0;
      written_any = 1'b0;
      pushed = 0;
      popped = 0;
      for (int q = 0; q < NUM_QP; q++) begin
        failed[q]       = 1'b0;
        failed_until[q] = '1;
        open_of[q]      = 0;
      end
    end else begin
      if (cqe_fire && lo_any) begin
        if (formed_entries.size() > 0) void'(formed_entries.pop_front());
        written_qp.push_back(lo_qp);
        written_burst.push_back(bursts_written);
      end
      if (cqe_fire && hi_any) begin
        if (formed_entries.size() > 0) void'(formed_entries.pop_front());
        written_qp.push_back(hi_qp);
        written_burst.push_back(bursts_written);
      end
      if (cqe_fire && o_w.last) begin
        bursts_written++;
      end
      if (i_cqe_b_valid) begin
        while ((written_burst.size() > 0) && (written_burst[0] == bursts_answered)) begin
          open_of[written_qp[0]]--;
          void'(written_qp.pop_front());
          void'(written_burst.pop_front());
        end
        bursts_answered++;
      end
      if (push_cqe_r) begin
        formed_entries.push_back(push_cqe_entry_r[151:0]);
        open_of[push_cqe_entry_r[80+:QP_W]]++;
      end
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
        if (ev_taken) begin
          doomed_taken.push_back(head_doomed);
        end
        popped_any     = 1'b1;
        last_pop_stamp = expect_head.stamp;
        void'(arrived.pop_front());
        void'(arrival.pop_front());
        popped++;
      end
      if (apply_event_valid && (doomed_taken.size() > 0)) begin
        void'(doomed_taken.pop_front());
      end
      if (event_released && (apply_event.kind == EV_RECV_CQE)) begin
        released_cqe.push_back(apply_event);
      end
      if (event_released && (apply_event.kind == EV_PROGRESS)) begin
        released_progress.push_back(apply_event);
      end
      if (wr_fire && (op_r == OP_FLUSH) && failed[op_qp_r]) begin
        failed_until[op_qp_r] = pushed;
      end
      if (cqe_fire && lo_recv && (released_cqe.size() > 0)) begin
        void'(released_cqe.pop_front());
      end
      if (cqe_fire && hi_recv && (released_cqe.size() > 0)) begin
        void'(released_cqe.pop_front());
      end
      if (cqe_fire && (lo_recv || hi_recv)) begin
        written_any  = 1'b1;
        last_written = hi_recv ? entry_hi[151:0] : entry_lo[151:0];
      end
      // A run sends one ackPSN update, for the last progress event it took
      if (o_ackpsn_valid && i_ackpsn_ready) begin
        while ((released_progress.size() > 1) && (released_progress[0].qp == o_ackpsn.qp)
               && (released_progress[1].qp == o_ackpsn.qp) && (released_progress[0].psn != o_ackpsn.ack_psn)) begin
          void'(released_progress.pop_front());
        end
        if (released_progress.size() > 0) begin
          void'(released_progress.pop_front());
        end
      end
    end
  end

  // Events leave the queue in arrival order, and are released in that order
  a_fv_ordered_pop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_pop |-> (expect_ok && (ev_head == expect_head)));

  a_fv_ordered_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_taken |-> (expect_ok && (ev_head == expect_head)));

  // Released only once the placement B count has reached the stamp
  a_fv_release_after_b : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_taken |-> serial16_ge(b_seen, ev_head.stamp));

  // No success for a QP charged with a SLVERR: its locked context shows the failure
  a_fv_no_cqe_after_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apply_event_valid && op_doomed && (apply_event.kind == EV_RECV_CQE)) |-> !event_released);

  a_fv_no_progress_after_error : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apply_event_valid && op_doomed && (apply_event.kind == EV_PROGRESS)) |-> !event_released);

  // Receive CQEs come only from released receive completions, once each and in
  // release order. The testbench holds W ready low for any length of time, so
  // here the latency bound of the proof becomes a write that must follow.
  a_fv_cqe_released_lo : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && lo_recv) |-> (cqe_known && lo_ok));

  a_fv_cqe_released_hi : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && hi_recv) |-> (hi_known && hi_ok));

  a_fv_cqe_once_lo : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && lo_recv && written_any) |-> (entry_lo[151:0] != last_written));

  a_fv_cqe_once_hi : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && hi_recv && (written_any || lo_recv)) |-> (entry_hi[151:0] != hi_previous));

  a_fv_ordered_cqe_lo : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && lo_recv && cqe_known) |-> ((entry_lo[31:0] == cqe_front.imm)
                                             && (entry_lo[151:128] == cqe_front.psn)));

  a_fv_ordered_cqe_hi : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && hi_recv && hi_known) |-> ((entry_hi[31:0] == hi_front.imm)
                                            && (entry_hi[151:128] == hi_front.psn)));

  a_fv_cqe_in_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_released && (apply_event.kind == EV_RECV_CQE)) |-> s_eventually (cqe_fire && (lo_recv || hi_recv)));

  // No QP error CQE while a released completion of its QP is unwritten
  a_fv_error_after_recv_lo : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && lo_error) |-> !lo_error_early);

  a_fv_error_after_recv_hi : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && hi_error) |-> !hi_error_early);

  // CQEs of all CQs are written in the order they were formed, so one count
  // of written CQEs tells that every earlier one has its response
  a_fv_cqe_formed_order_lo : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && lo_any) |-> lo_formed_match);

  a_fv_cqe_formed_order_hi : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cqe_fire && hi_any) |-> hi_formed_match);

  // A flush is done only once every CQE of its QP has had its write response
  a_fv_done_after_written : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && o_ctx_wr.mask[CTX_CMPL_LO] && o_ctx_wr.data.cmpl.flush_done) |-> (open_of[o_ctx_wr.qp] == 0));

  // ackPSN updates leave in release order, one for each run
  a_fv_ordered_ackpsn : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ackpsn_valid && i_ackpsn_ready) |-> (progress_known && progress_match));

endmodule

bind tsh_cmpl fv_cmpl_sva u_fv_cmpl_sva (.*, .op_r({op_r}));
