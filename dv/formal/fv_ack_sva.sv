// ACK coalescing properties as concurrent SVA, bound into tsh_ack
module fv_ack_sva
  import tsh_pkg::*;
#(
  parameter int PASS_LIMIT = 4,
  parameter int TIMER_PASS_LIMIT = 1
) (
  input logic            i_clk,
  input logic            i_rst_n,
  input port_cfg_t       i_cfg,
  input logic            i_tick,
  input logic [NUM_PRIO-1:0] i_xoff,
  input logic            i_report_valid,
  input logic            i_nak_valid,
  input logic            i_credit_valid,
  input logic            o_credit_ready,
  input logic            i_ackpsn_valid,
  input logic            o_ackpsn_ready,
  input ackpsn_update_t  i_ackpsn,
  input logic            wr_fire,
  input logic            send_r,
  input ctx_wr_t         wr_r,
  input logic [2:0]      op_r,
  input ack_report_t     op_report_r,
  input logic [QP_W-1:0] op_qp_r,
  input logic [2:0]      state_r,
  input logic            timer_push,
  input logic            timer_pop,
  input logic [QP_W-1:0] timer_head_qp,
  input logic            o_frame_valid,
  input logic            i_frame_ready,
  input ack_frame_t      o_frame,
  input logic [4:0]      want,
  input logic [4:0]      take,
  input logic            take_any,
  input logic [QP_W-1:0] take_qp,
  input logic [NUM_QP-1:0] ackpsn_pending
);

  localparam logic [2:0] DO_REPORT = 3'd0;
  localparam logic [2:0] DO_NAK = 3'd1;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam int SELECT_INPUTS = 5;
  localparam int TIMER_INPUT = 4;

  logic [3:0] limit;
  logic       live;
  logic       failed;
  logic       owed;
  logic       counted_op;
  logic       nak_op;
  logic       frame_fire;

  int unsigned      counted [NUM_QP];
  int unsigned      timers [NUM_QP];
  logic             uncovered [NUM_QP];
  int unsigned      naks_in [NUM_QP];
  int unsigned      naks_out [NUM_QP];
  logic             sent_any [NUM_QP];
  logic [PSN_W-1:0] last_ack_psn [NUM_QP];
  logic             timer_missing;
  logic             timer_twice;
  logic             news [NUM_QP];
  logic [PSN_W-1:0] news_psn [NUM_QP];
  int unsigned      news_age [NUM_QP];
  logic             news_late;
  logic             idle;
  int unsigned      select_waits [SELECT_INPUTS];
  logic             select_late;
  logic [4:0]       select_first;
  logic             advance_open [NUM_QP];
  logic             advance_lost;

  assign limit      = (i_cfg.ack_count == '0) ? 4'd1 : ((i_cfg.ack_count > 4'd8) ? 4'd8 : i_cfg.ack_count);
  assign live       = (wr_r.mask != '0);
  assign failed     = (wr_r.data.db.state == QPS_ERROR);
  assign owed       = (wr_r.data.ack.owed != OWED_NONE);
  assign counted_op = (op_r == DO_REPORT)
                      && (op_report_r.kind inside {RPT_ACCEPT, RPT_DUPLICATE, RPT_NEW_GAP, RPT_PROBE});
  assign nak_op     = (op_r == DO_NAK)
                      || ((op_r == DO_REPORT) && (op_report_r.kind inside {RPT_NAK_SEQUENCE, RPT_NAK_ACCESS,
                                                                           RPT_NAK_RNR, RPT_NAK_REMOTE_OP}));
  assign frame_fire = o_frame_valid && i_frame_ready;
  assign idle       = (state_r == ST_IDLE) && !i_report_valid && !i_nak_valid && !i_credit_valid && !i_ackpsn_valid;

  function automatic int unsigned limit_of(input int i);
    return (i == TIMER_INPUT) ? TIMER_PASS_LIMIT : PASS_LIMIT;
  endfunction

  // The input the select must take: the first in fixed order of those that
  // waited their limit of operations of others, or of all waiting inputs if
  // none did. An urgent input waits for at most one operation of each urgent
  // input ahead of it, so its bound is its limit plus its place in the order.
  always_comb begin
    logic [4:0] urgent;
    logic [4:0] pool;
    select_late = 1'b0;
    for (int i = 0; i < SELECT_INPUTS; i++) begin
      urgent[i]   = want[i] && (select_waits[i] >= limit_of(i));
      select_late = select_late || (select_waits[i] > limit_of(i) + i);
    end
    pool = (urgent != '0) ? urgent : want;
    select_first = pool & (~pool + 5'd1);
  end

  always @(posedge i_clk) begin
    for (int i = 0; i < SELECT_INPUTS; i++) begin
      if (!i_rst_n || take[i] || !want[i]) begin
        select_waits[i] <= 0;
      end else if (take != '0) begin
        select_waits[i] <= select_waits[i] + 1;
      end
    end
  end

  // An ackPSN advance is covered by an operation of its QP taken in a later
  // cycle, and keeps the QP's bit set until then
  always @(posedge i_clk) begin
    for (int q = 0; q < NUM_QP; q++) begin
      if (!i_rst_n) begin
        advance_open[q] <= 1'b0;
      end else if (i_ackpsn_valid && o_ackpsn_ready && (i_ackpsn.qp == QP_W'(q))) begin
        advance_open[q] <= 1'b1;
      end else if (take_any && (take_qp == QP_W'(q))) begin
        advance_open[q] <= 1'b0;
      end
    end
  end

  always_comb begin
    timer_missing = 1'b0;
    timer_twice   = 1'b0;
    news_late     = 1'b0;
    advance_lost  = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      advance_lost  = advance_lost || (advance_open[q] && !ackpsn_pending[q]);
      news_late     = news_late || (news_age[q] > 32'(i_cfg.ack_timer_ticks) + 4);
      timer_missing = timer_missing || (uncovered[q] && (timers[q] == 0));
      timer_twice   = timer_twice || (timers[q] > 1);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QP; q++) begin
        counted[q]   = 0;
        timers[q]    = 0;
        uncovered[q] = 1'b0;
        naks_in[q]   = 0;
        naks_out[q]  = 0;
        sent_any[q]  = 1'b0;
        news[q]      = 1'b0;
        news_age[q]  = 0;
      end
    end else begin
      // An ackPSN not yet on the wire ages by the ticks in which the unit has
      // nothing else to do, counted from the end of the last pause
      for (int q = 0; q < NUM_QP; q++) begin
        if (i_xoff != '0) begin
          news_age[q] = 0;
        end else if (news[q] && idle && i_tick) begin
          news_age[q]++;
        end
      end
      if (i_ackpsn_valid && o_ackpsn_ready) begin
        news[i_ackpsn.qp]     = 1'b1;
        news_psn[i_ackpsn.qp] = i_ackpsn.ack_psn;
      end
      if (frame_fire && !psn_lt(o_frame.ack_psn, news_psn[o_frame.qp])) begin
        news[o_frame.qp]     = 1'b0;
        news_age[o_frame.qp] = 0;
      end
      if (wr_fire && (!live || failed)) begin
        news[op_qp_r]     = 1'b0;
        news_age[op_qp_r] = 0;
      end
      if (wr_fire && live) begin
        if (send_r || owed || failed) begin
          counted[op_qp_r]   = 0;
          uncovered[op_qp_r] = 1'b0;
        end else if (counted_op) begin
          counted[op_qp_r]++;
          uncovered[op_qp_r] = 1'b1;
        end
        if (nak_op) begin
          naks_in[op_qp_r]++;
        end
      end
      if (timer_push) begin
        timers[op_qp_r]++;
      end
      if (timer_pop) begin
        timers[timer_head_qp]--;
      end
      if (frame_fire) begin
        if (o_frame.opcode == OP_NAK) begin
          naks_out[o_frame.qp]++;
        end
        sent_any[o_frame.qp]     = 1'b1;
        last_ack_psn[o_frame.qp] = o_frame.ack_psn;
      end
    end
  end

  // An ACK, or one owed for want of queue room, at the latest with the
  // ACK_COUNT-th counted report of a QP that is not in ERROR
  a_fv_ack_within_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && live && !failed && counted_op && !send_r && !owed) |-> ((counted[op_qp_r] + 1) < limit));

  // ackPSN never goes backwards on the wire
  a_fv_ackpsn_monotonic : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (frame_fire && sent_any[o_frame.qp]) |-> !psn_lt(o_frame.ack_psn, last_ack_psn[o_frame.qp]));

  // A NAK input makes one NAK frame, now or owed, and no NAK frame comes from nothing
  a_fv_nak_sent : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_fire && live && nak_op) |-> (send_r || (wr_r.data.ack.owed >= OWED_NAK_SEQUENCE)));

  a_fv_nak_not_duplicated : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (frame_fire && (o_frame.opcode == OP_NAK)) |-> (naks_out[o_frame.qp] < naks_in[o_frame.qp]));

  // A report not yet covered waits on the ACK timer, and only once
  a_fv_uncovered_has_timer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_IDLE) |-> !timer_missing);

  a_fv_timer_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !timer_twice);

  // An ackPSN advance is sent before the unit idles longer than the timer delay
  a_fv_news_in_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !news_late);

  // A receive post and an ackPSN advance are never held off once the unit runs
  a_fv_credit_ready_high : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_credit_ready);

  a_fv_ackpsn_ready_high : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_ackpsn_ready);

  // An ackPSN advance is never lost before an operation of its QP takes it up
  a_fv_ackpsn_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !advance_lost);

  // The select takes the first urgent input in fixed order, or the first
  // waiting one when none is urgent
  a_fv_select_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take != '0) |-> (take == select_first));

  // Every waiting input, the expired timer head included, is taken within its
  // limit plus one operation of each input ahead of it
  a_fv_select_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !select_late);

endmodule

bind tsh_ack fv_ack_sva #(
  .PASS_LIMIT(PASS_LIMIT),
  .TIMER_PASS_LIMIT(TIMER_PASS_LIMIT)
) u_fv_ack_sva (.*, .op_r({op_r}), .state_r({state_r}), .ackpsn_pending(u_ackpsn_pick.pending_r));
