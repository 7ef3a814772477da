// Formal harness of ACK coalescing: two QPs, at most three inputs, and the
// builder's ACK queues of two priorities with short pauses
module fv_ack
  import tsh_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_offer_report,
  input ack_report_t          i_report,
  input logic                 i_offer_nak,
  input logic                 i_offer_credit,
  input logic                 i_credit_qp,
  input logic                 i_advance,
  input logic                 i_advance_qp,
  input logic [1:0]           i_advance_by,
  input logic                 i_watch,
  input logic                 i_ctx_req_ready,
  input logic                 i_ctx_rsp_now,
  input logic                 i_ctx_wr_ready,
  input logic                 i_bm_rd_ready,
  input logic                 i_frame_ready,
  input logic [1:0]           i_pause,
  input logic                 i_leave
);

  localparam int MAX_INPUTS = 3;
  localparam int MAX_TIMER_TICKS = 2;
  localparam int PAUSE_LIMIT = 10;

  // Latency bounds, in cycles that we count. A pause restarts the count, and
  // cycles of a harness stall (never two in a row) or of a wait for frame
  // credit are left out, so an operation takes 4 counted cycles from its take
  // to its write-back, and its frame leaves in the next one.
  //
  // An unsent report or ackPSN advance is covered by its QP's expiry. The
  // entry is due at most ticks - 1 idle cycles after the write-back that
  // queued it, and with one entry per QP only the other QP's expiry can go
  // first. Two expiries of 4 cycles give ticks + 8.
  //
  // A NAK is counted from the take of its own input, because select_wait
  // already bounds its wait in operations, and the other QP's operations are
  // left out. Before the take only idle cycles count, so that a select that
  // stops is caught, and with the NAK waiting the select idles only for
  // credit. Its frame leaves 4 cycles after the take, at age 3. A NAK owed
  // under a pause goes with its QP's next operation that finds credit. One
  // taken as XON comes may still find none (4 cycles), its requeued expiry is
  // due ticks - 1 idle cycles later, and that operation takes 4 more, so the
  // age is at most 9.
  localparam int NAK_BOUND = 8 + MAX_TIMER_TICKS;
  localparam int XON_SLACK = 8;
  localparam int REPORT_SLACK = 8;

  // Reset for one cycle, then free running
  logic rst_n = 1'b0;
  logic past_valid = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n      <= 1'b1;
    past_valid <= 1'b1;
  end

  // Free constants
  logic [3:0]        ack_count;
  logic [15:0]       timer_ticks;
  qp_state_e [1:0]   start_state;
  logic [1:0]        start_gbn;
  logic [1:0]        start_prio;
  logic [1:0]        start_gap;
  logic [PSN_W-1:0]  start_psn [2];

  always_ff @(posedge i_clk) begin
    ack_count   <= ack_count;
    timer_ticks <= timer_ticks;
    start_state <= start_state;
    start_gbn   <= start_gbn;
    start_prio  <= start_prio;
    start_gap   <= start_gap;
    start_psn   <= start_psn;
  end

  // Fields the unit only copies into the frame are held at zero
  port_cfg_t  cfg;
  ctx_t [1:0] ctx_start;

  always_comb begin
    cfg                 = '0;
    cfg.ack_count       = ack_count;
    cfg.ack_timer_ticks = timer_ticks;
    for (int q = 0; q < 2; q++) begin
      ctx_start[q]                  = '0;
      ctx_start[q].cfg.gbn          = start_gbn[q];
      ctx_start[q].cfg.prio         = 3'(start_prio[q]);
      ctx_start[q].db.state         = start_state[q];
      ctx_start[q].resp.epsn        = start_psn[q] + PSN_W'(start_gap[q]);
      ctx_start[q].cmpl.ack_psn     = start_psn[q];
      ctx_start[q].ack.ack_psn_sent = start_psn[q];
    end
  end

  // Time advances one tick per cycle
  logic [TIME_W-1:0] now;

  always_ff @(posedge i_clk) begin
    now <= rst_n ? now + TIME_W'(1) : now;
  end

  // Design under test
  logic            report_valid;
  logic            report_ready;
  ack_report_t     report_data;
  logic            nak_valid;
  logic            nak_ready;
  ack_report_t     nak_data;
  logic            ackpsn_valid;
  logic            ackpsn_ready;
  ackpsn_update_t  ackpsn_data;
  logic            credit_valid;
  logic            credit_ready;
  logic [QP_W-1:0] credit_qp;
  logic            ctx_req_valid;
  ctx_req_t        ctx_req;
  logic            ctx_rsp_valid;
  ctx_t            ctx_rsp_data;
  logic            ctx_wr_valid;
  ctx_wr_t         ctx_wr;
  logic            bm_rd_valid;
  logic            frame_valid;
  ack_frame_t      frame;
  logic            free_valid;
  logic [2:0]      free_prio;

  tsh_ack u_dut (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_tick(1'b1),
    .i_time(now),
    .i_xoff({6'b0, i_pause}),
    .i_report_valid(report_valid),
    .o_report_ready(report_ready),
    .i_report(report_data),
    .i_nak_valid(nak_valid),
    .o_nak_ready(nak_ready),
    .i_nak(nak_data),
    .i_ackpsn_valid(ackpsn_valid),
    .o_ackpsn_ready(ackpsn_ready),
    .i_ackpsn(ackpsn_data),
    .i_credit_valid(credit_valid),
    .o_credit_ready(credit_ready),
    .i_credit_qp(credit_qp),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(i_ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_bm_rd_valid(bm_rd_valid),
    .i_bm_rd_ready(i_bm_rd_ready),
    .o_bm_rd_idx(),
    .i_bm_rd_data('0),
    .o_frame_valid(frame_valid),
    .i_frame_ready(i_frame_ready),
    .o_frame(frame),
    .i_frame_free_valid(free_valid),
    .i_frame_free_prio(free_prio),
    .o_cnt()
  );

  // Context store of two QPs. Only the unit's own group and the ackPSN are
  // kept, and the completion unit advances ackPSN between our locks and then
  // reports it. ePSN stays, because the harness's reports are free.
  ctx_ack_t [1:0]         ack_of;
  logic [1:0][PSN_W-1:0]  ack_psn_of;
  logic [3:0]             inputs;
  logic                   rsp_due;
  logic                   rsp_qp;
  logic                   locked;
  logic                   advancing;

  assign ctx_rsp_valid = rsp_due && i_ctx_rsp_now;
  assign advancing     = i_advance && !locked && (!ackpsn_valid || ackpsn_ready) && (inputs < 4'(MAX_INPUTS));

  always_comb begin
    ctx_rsp_data              = ctx_start[rsp_qp];
    ctx_rsp_data.ack          = ack_of[rsp_qp];
    ctx_rsp_data.cmpl.ack_psn = ack_psn_of[rsp_qp];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ack_of[0]     <= ctx_start[0].ack;
      ack_of[1]     <= ctx_start[1].ack;
      ack_psn_of[0] <= start_psn[0];
      ack_psn_of[1] <= start_psn[1];
      rsp_due       <= 1'b0;
      locked        <= 1'b0;
    end else begin
      if (ctx_req_valid && i_ctx_req_ready) begin
        rsp_due <= 1'b1;
        locked  <= 1'b1;
        rsp_qp  <= ctx_req.qp[0];
      end else if (ctx_rsp_valid) begin
        rsp_due <= 1'b0;
      end
      if (ctx_wr_valid && i_ctx_wr_ready) begin
        locked <= 1'b0;
        if (ctx_wr.mask[CTX_ACK_LO]) begin
          ack_of[ctx_wr.qp[0]] <= ctx_wr.data.ack;
        end
      end
      if (advancing) begin
        ack_psn_of[i_advance_qp] <= ack_psn_of[i_advance_qp] + PSN_W'(i_advance_by) + PSN_W'(1);
      end
    end
  end

  // Inputs, each held until taken
  logic       report_r;
  logic       nak_r;
  logic       ackpsn_r;
  logic       credit_r;
  logic       offer;
  logic       credit_qp_r;

  assign report_valid = report_r;
  assign nak_valid    = nak_r;
  assign ackpsn_valid = ackpsn_r;
  assign credit_valid = credit_r;
  assign credit_qp    = QP_W'(credit_qp_r);
  assign offer        = rst_n && (inputs < 4'(MAX_INPUTS));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      inputs   <= '0;
      report_r <= 1'b0;
      nak_r    <= 1'b0;
      ackpsn_r <= 1'b0;
      credit_r <= 1'b0;
    end else begin
      inputs <= inputs + 4'(offer && !report_r && i_offer_report)
                       + 4'(offer && !nak_r && i_offer_nak)
                       + 4'(offer && !credit_r && i_offer_credit)
                       + 4'(advancing);
      if (report_r && report_ready) begin
        report_r <= 1'b0;
      end else if (offer && !report_r && i_offer_report) begin
        report_r       <= 1'b1;
        report_data      <= '0;
        report_data.qp   <= QP_W'(i_report.qp[0]);
        report_data.kind <= i_report.kind;
        report_data.psn  <= i_report.psn;
        report_data.ecn  <= i_report.ecn;
      end
      if (nak_r && nak_ready) begin
        nak_r <= 1'b0;
      end else if (offer && !nak_r && i_offer_nak) begin
        nak_r         <= 1'b1;
        nak_data      <= '0;
        nak_data.qp   <= QP_W'(i_report.qp[0]);
        nak_data.psn  <= i_report.psn;
        nak_data.kind <= RPT_NAK_REMOTE_OP;
      end
      if (credit_r && credit_ready) begin
        credit_r <= 1'b0;
      end else if (offer && !credit_r && i_offer_credit) begin
        credit_r    <= 1'b1;
        credit_qp_r <= i_credit_qp;
      end
      if (advancing) begin
        ackpsn_r            <= 1'b1;
        ackpsn_data.qp      <= QP_W'(i_advance_qp);
        ackpsn_data.ack_psn <= ack_psn_of[i_advance_qp] + PSN_W'(i_advance_by) + PSN_W'(1);
      end else if (ackpsn_r && ackpsn_ready) begin
        ackpsn_r <= 1'b0;
      end
    end
  end

  // Builder's ACK queues of priorities 0 and 1. A frame leaves when its
  // priority is not paused. Each priority is paused at most once, for at most
  // PAUSE_LIMIT cycles, so that every wait has a bound.
  logic [2:0] queued [2];
  logic [1:0] leave;
  logic [1:0] leave_stall_r;
  logic [3:0] pause_age [2];
  logic [1:0] pause_ended_r;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      leave[p] = i_leave && (queued[p] != '0) && !i_pause[p] && ((p == 0) || !leave[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      queued[0]  <= '0;
      queued[1]  <= '0;
      free_valid <= 1'b0;
      free_prio  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        queued[p] <= queued[p] + 3'(frame_valid && i_frame_ready && (frame.prio == 3'(p))) - 3'(leave[p]);
      end
      free_valid <= |leave;
      free_prio  <= leave[0] ? 3'd0 : 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      leave_stall_r[p] <= rst_n && (queued[p] != '0) && !i_pause[p] && !leave[p];
      pause_age[p]     <= (rst_n && i_pause[p]) ? pause_age[p] + 4'd1 : '0;
      pause_ended_r[p] <= rst_n && (pause_ended_r[p] || (pause_age[p] != '0 && !i_pause[p]));
    end
  end

  // Environment
  logic ctx_req_stall_r;
  logic ctx_rsp_stall_r;
  logic ctx_wr_stall_r;
  logic bm_stall_r;
  logic frame_stall_r;

  logic stall;

  assign stall = (ctx_req_valid && !i_ctx_req_ready) || (rsp_due && !i_ctx_rsp_now)
                 || (ctx_wr_valid && !i_ctx_wr_ready) || (bm_rd_valid && !i_bm_rd_ready)
                 || (frame_valid && !i_frame_ready);

  always_ff @(posedge i_clk) begin
    ctx_req_stall_r <= ctx_req_valid && !i_ctx_req_ready;
    ctx_rsp_stall_r <= rsp_due && !i_ctx_rsp_now;
    ctx_wr_stall_r  <= ctx_wr_valid && !i_ctx_wr_ready;
    bm_stall_r      <= bm_rd_valid && !i_bm_rd_ready;
    frame_stall_r   <= frame_valid && !i_frame_ready;
  end

  always_comb begin
    assume (cfg.ack_timer_ticks <= 16'(MAX_TIMER_TICKS));
`ifdef COVER_READY
    assume (i_ctx_req_ready && i_ctx_wr_ready && i_bm_rd_ready && i_frame_ready);
    assume (i_ctx_rsp_now == rsp_due);
`endif

    // PSNs start in the last 256 before the wrap, and reports stay near their QP's
    for (int q = 0; q < 2; q++) begin
      assume (start_psn[q][PSN_W-1:8] == '1);
    end
    assume ((i_report.psn - start_psn[i_report.qp[0]]) < PSN_W'(32));
    for (int q = 0; q < 2; q++) begin
      assume (start_state[q] inside {QPS_RTR, QPS_RTS, QPS_ERROR});
    end
    assume (i_report.kind inside {RPT_ACCEPT, RPT_DUPLICATE, RPT_NEW_GAP, RPT_NAK_SEQUENCE,
                                  RPT_NAK_ACCESS, RPT_NAK_RNR, RPT_PROBE, RPT_DROP, RPT_NAK_REMOTE_OP});
    if (!rsp_due) begin
      assume (!i_ctx_rsp_now);
    end
    if (past_valid && rst_n) begin
      if (ctx_req_stall_r) assume (i_ctx_req_ready);
      if (ctx_rsp_stall_r) assume (i_ctx_rsp_now || !rsp_due);
      if (ctx_wr_stall_r) assume (i_ctx_wr_ready);
      if (bm_stall_r) assume (i_bm_rd_ready);
      if (frame_stall_r) assume (i_frame_ready);
      for (int p = 0; p < 2; p++) begin
        if (leave_stall_r[p]) assume (leave[p] || i_pause[p] || ((p == 1) && leave[0]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      assume (pause_age[p] < 4'(PAUSE_LIMIT));
      if (pause_ended_r[p]) assume (!i_pause[p]);
    end
  end

  // Unit internals
  logic             op_done;
  logic             frame_push;
  logic             op_qp;
  logic             op_counted;
  logic             op_timer;
  logic             op_news;
  logic             op_marked;
  logic             timer_push;
  logic             timer_pop;
  logic             timer_qp;
  logic             push_echo;
  logic             wr_owed;

  assign op_done    = ctx_wr_valid && i_ctx_wr_ready;
  assign frame_push = u_dut.frame_push;
  assign op_qp      = u_dut.op_qp_r[0];
  assign op_counted = (u_dut.op_r == 3'd0)
                      && (u_dut.op_report_r.kind inside {RPT_ACCEPT, RPT_DUPLICATE, RPT_NEW_GAP, RPT_PROBE});
  assign op_timer   = (u_dut.op_r == 3'd4);
  assign op_marked  = (u_dut.op_r == 3'd0) && u_dut.op_report_r.ecn;
  assign op_news    = op_counted || op_marked || (u_dut.op_r inside {3'd1, 3'd2})
                      || ((u_dut.op_r == 3'd0) && (u_dut.op_report_r.kind inside {RPT_NAK_SEQUENCE, RPT_NAK_ACCESS,
                                                                                  RPT_NAK_RNR, RPT_NAK_REMOTE_OP}));
  assign timer_push = u_dut.timer_push;
  assign timer_pop  = u_dut.timer_pop;
  assign timer_qp   = u_dut.timer_head_qp[0];
  assign push_echo  = u_dut.frame_r.ecn_echo;
  assign wr_owed    = (ctx_wr.data.ack.owed != OWED_NONE);

  // The unit has nothing to do but its timer queue, so its waits count. A wait
  // for the credit of an unpaused priority is a stall of the builder and, like
  // the harness's other stalls, is not counted.
  logic waiting;

  assign waiting = !u_dut.credit_wait && !stall && !report_r && !nak_r && !ackpsn_r && !credit_r
                   && !u_dut.report_valid && !u_dut.nak_valid
                   && (u_dut.u_credit_pick.pending_r == '0) && (u_dut.u_ackpsn_pick.pending_r == '0)
                   && ((u_dut.state_r == 3'd0) || op_timer);

  // Per QP: reports counted since the last frame or owed frame, reports and
  // ackPSN advances not yet on the wire and their idle cycles since the last
  // pause, news since the last frame, and marks not yet echoed
  logic [3:0] count_limit;
  logic [3:0] counted [2];
  logic [1:0] uncovered;
  logic [5:0] uncovered_age [2];
  logic [5:0] news_age [2];
  logic [1:0] timers [2];
  logic [1:0] fresh;
  logic [1:0] marked;
  logic [1:0] failed;
  logic [1:0] echoed_once;

  assign count_limit = (cfg.ack_count == '0) ? 4'd1 : ((cfg.ack_count > 4'd8) ? 4'd8 : cfg.ack_count);

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      failed[q] = (start_state[q] == QPS_ERROR);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int q = 0; q < 2; q++) begin
        counted[q]       <= '0;
        uncovered[q]     <= 1'b0;
        uncovered_age[q] <= '0;
        news_age[q]      <= '0;
        timers[q]        <= '0;
        fresh[q]         <= 1'b0;
        marked[q]        <= 1'b0;
        echoed_once[q]   <= 1'b0;
      end
    end else begin
      for (int q = 0; q < 2; q++) begin
        if (op_done && (op_qp == 1'(q))) begin
          if (frame_push) begin
            counted[q]   <= '0;
            uncovered[q] <= 1'b0;
            fresh[q]     <= 1'b0;
            marked[q]    <= 1'b0;
          end else begin
            if (wr_owed || failed[q]) begin
              counted[q] <= '0;
            end else if (op_counted) begin
              counted[q] <= counted[q] + 4'd1;
            end
            if (op_counted && !failed[q]) begin
              uncovered[q] <= 1'b1;
            end
            if (op_news && !op_timer) begin
              fresh[q] <= 1'b1;
            end
            if (op_marked) begin
              marked[q] <= 1'b1;
            end
            if (failed[q] && !wr_owed) begin
              marked[q] <= 1'b0;
            end
          end
          if (frame_push && push_echo) begin
            echoed_once[q] <= 1'b1;
          end
        end
        if (advancing && (i_advance_qp == 1'(q))) begin
          fresh[q] <= 1'b1;
        end
        if (i_pause != '0 || !uncovered[q]) begin
          uncovered_age[q] <= '0;
        end else if (waiting) begin
          uncovered_age[q] <= uncovered_age[q] + 6'd1;
        end
        if ((ack_of[q].ack_psn_sent == ack_psn_of[q]) || failed[q] || (i_pause != '0)) begin
          news_age[q] <= '0;
        end else if (waiting) begin
          news_age[q] <= news_age[q] + 6'd1;
        end
        timers[q] <= timers[q] + 2'(timer_push && (op_qp == 1'(q))) - 2'(timer_pop && (timer_qp == 1'(q)));
      end
    end
  end

  // Frames leaving the unit
  logic                   frame_fire;
  logic [1:0]             sent_any;
  logic [PSN_W-1:0]       last_ack_psn [2];

  assign frame_fire = frame_valid && i_frame_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sent_any <= '0;
    end else if (frame_fire) begin
      sent_any[frame.qp[0]]     <= 1'b1;
      last_ack_psn[frame.qp[0]] <= frame.ack_psn;
    end
  end

  // One NAK input, picked at random, is followed to its frame. A NAK that
  // waits for queue room can be merged into a more serious one of its QP.
  function automatic logic [2:0] nak_rank(input syndrome_e syndrome);
    case (syndrome)
      SYN_SEQUENCE:      return 3'd2;
      SYN_RNR:           return 3'd3;
      SYN_REMOTE_ACCESS: return 3'd4;
      SYN_REMOTE_OP:     return 3'd5;
      default:           return 3'd0;
    endcase
  endfunction

  logic       watch_open;
  logic       watch_qp;
  syndrome_e  watch_syndrome;
  logic [5:0] watch_age;
  logic       nak_in;
  logic       nak_in_qp;
  syndrome_e  nak_in_syndrome;
  logic       nak_turn;
  logic       watch_report;
  logic       watch_ahead;
  logic       watch_taken;
  logic       watch_take;

  // Cycles of the watched QP, with no stall and no wait for credit
  assign nak_turn = !stall && !u_dut.credit_wait
                    && !((u_dut.state_r != 3'd0) && (op_qp != watch_qp))
                    && !(u_dut.take_any && (u_dut.take_qp[0] != watch_qp));

  always_comb begin
    nak_in          = 1'b0;
    nak_in_qp       = report_data.qp[0];
    nak_in_syndrome = SYN_NONE;
    if (nak_valid && nak_ready) begin
      nak_in          = 1'b1;
      nak_in_qp       = nak_data.qp[0];
      nak_in_syndrome = SYN_REMOTE_OP;
    end else if (report_valid && report_ready) begin
      nak_in = 1'b1;
      case (report_data.kind)
        RPT_NAK_SEQUENCE:  nak_in_syndrome = SYN_SEQUENCE;
        RPT_NAK_ACCESS:    nak_in_syndrome = SYN_REMOTE_ACCESS;
        RPT_NAK_RNR:       nak_in_syndrome = SYN_RNR;
        RPT_NAK_REMOTE_OP: nak_in_syndrome = SYN_REMOTE_OP;
        default:           nak_in = 1'b0;
      endcase
    end
  end

  // The watched input is taken from its skid buffer after the entry, if any,
  // that was ahead of it there
  assign watch_take = watch_report ? u_dut.take_report : u_dut.take_nak;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_open  <= 1'b0;
      watch_age   <= '0;
      watch_taken <= 1'b0;
    end else if (!watch_open && nak_in && i_watch) begin
      watch_open     <= 1'b1;
      watch_qp       <= nak_in_qp;
      watch_syndrome <= nak_in_syndrome;
      watch_age      <= '0;
      watch_report   <= !(nak_valid && nak_ready);
      watch_ahead    <= (nak_valid && nak_ready) ? (u_dut.nak_valid && !u_dut.take_nak)
                                                 : (u_dut.report_valid && !u_dut.take_report);
      watch_taken    <= 1'b0;
    end else if (watch_open) begin
      if (watch_take && watch_ahead) begin
        watch_ahead <= 1'b0;
      end else if (watch_take) begin
        watch_taken <= 1'b1;
      end
      if (i_pause != '0) begin
        watch_age <= '0;
      end else if (nak_turn && (watch_taken || ((u_dut.state_r == 3'd0) && !u_dut.take_any))) begin
        watch_age <= watch_age + 6'd1;
      end
      if (frame_fire && (frame.opcode == OP_NAK) && (frame.qp[0] == watch_qp)
          && (nak_rank(frame.syndrome) >= nak_rank(watch_syndrome))) begin
        watch_open <= 1'b0;
      end
    end
  end

  // Operation select. The inputs in their fixed order are completion NAKs,
  // reports, credit requests, ackPSN advances and the expired timer head. Each
  // input's wait is counted in operations taken for other inputs. An input
  // turns urgent after its limit, and is then taken within one operation of
  // each urgent input ahead of it, so its bound is its limit plus its place.
  localparam int SELECT_INPUTS = 5;
  localparam int TIMER_INPUT = 4;

  logic [SELECT_INPUTS-1:0] select_want;
  logic [SELECT_INPUTS-1:0] select_take;
  logic [3:0]               select_waits [SELECT_INPUTS];
  logic [SELECT_INPUTS-1:0] select_urgent;
  logic [SELECT_INPUTS-1:0] select_first;
  logic [3:0]               pass_limit [SELECT_INPUTS];
  logic [SELECT_INPUTS-1:0] select_late;
  logic                     running;

  assign select_want = {u_dut.timer_expired, u_dut.ackpsn_valid, u_dut.credit_valid, u_dut.report_valid,
                        u_dut.nak_valid};
  assign select_take = {u_dut.take_timer, u_dut.take_ackpsn, u_dut.take_credit, u_dut.take_report,
                        u_dut.take_nak};

  always_comb begin
    for (int i = 0; i < SELECT_INPUTS; i++) begin
      pass_limit[i] = (i == TIMER_INPUT) ? 4'(u_dut.TIMER_PASS_LIMIT) : 4'(u_dut.PASS_LIMIT);
    end
  end

  // The input the select must take: the first in fixed order of those that
  // waited their limit of operations, or of all waiting inputs if none did
  always_comb begin
    logic [SELECT_INPUTS-1:0] pool;
    for (int i = 0; i < SELECT_INPUTS; i++) begin
      select_urgent[i] = select_want[i] && (select_waits[i] >= pass_limit[i]);
      select_late[i]   = (select_waits[i] > pass_limit[i] + 4'(i));
    end
    pool = (select_urgent != '0) ? select_urgent : select_want;
    select_first = pool & (~pool + SELECT_INPUTS'(1));
  end

  // ackPSN advances not yet taken up. An advance is covered by an operation of
  // its QP that is taken in a later cycle, and until then its QP's bit must
  // stay set.
  logic [1:0] advance_open;
  logic       advance_in;
  logic       op_taken;

  assign advance_in = ackpsn_valid && ackpsn_ready;
  assign op_taken   = u_dut.take_any;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      advance_open <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        if (advance_in && (ackpsn_data.qp[0] == 1'(q))) begin
          advance_open[q] <= 1'b1;
        end else if (op_taken && (u_dut.take_qp[0] == 1'(q))) begin
          advance_open[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    running <= rst_n;
    for (int i = 0; i < SELECT_INPUTS; i++) begin
      if (!rst_n || select_take[i] || !select_want[i]) begin
        select_waits[i] <= '0;
      end else if ((select_take != '0) && (select_waits[i] != '1)) begin
        select_waits[i] <= select_waits[i] + 4'd1;
      end
    end
  end

  // Properties, each with a cover of the case that can break it
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // An ACK, or one owed for want of queue room, at the latest with the ACK_COUNT-th counted report
      ack_within_count : assert ((counted[0] < count_limit) && (counted[1] < count_limit));
      ack_within_count_c : cover (op_done && op_counted && frame_push && (counted[op_qp] != '0));

      // A report not yet covered waits on the ACK timer, and only once
      timer_once : assert ((timers[0] <= 2'd1) && (timers[1] <= 2'd1));
      timer_once_c : cover (op_done && op_counted && (timers[op_qp] == 2'd1));
      if (u_dut.state_r == 3'd0) begin
        uncovered_has_timer : assert ((!uncovered[0] || (timers[0] == 2'd1))
                                      && (!uncovered[1] || (timers[1] == 2'd1)));
      end
      uncovered_has_timer_c : cover ((u_dut.state_r == 3'd0) && (uncovered != '0) && timer_pop);

      // A counted report, in order or not, is on the wire before the unit idles
      // longer than the timer delay after the last pause
      report_in_time : assert ((uncovered_age[0] <= 6'(cfg.ack_timer_ticks) + 6'(REPORT_SLACK))
                               && (uncovered_age[1] <= 6'(cfg.ack_timer_ticks) + 6'(REPORT_SLACK)));
      report_in_time_c : cover (frame_push && op_timer && uncovered[op_qp] && (ack_psn_of[op_qp] == ack_of[op_qp].ack_psn_sent));

      // An ackPSN advance is sent before the unit idles longer than the timer delay
      news_in_time : assert ((news_age[0] <= 6'(cfg.ack_timer_ticks) + 6'(XON_SLACK))
                             && (news_age[1] <= 6'(cfg.ack_timer_ticks) + 6'(XON_SLACK)));
      news_in_time_c : cover ((news_age[0] != '0) || (news_age[1] != '0));

      // An expiry sends only what is new since the QP's last frame
      if (frame_push && op_timer) begin
        timer_news : assert (fresh[op_qp]);
      end
      timer_news_c : cover (frame_push && op_timer && sent_any[op_qp]);

      // Each mark is echoed on exactly one frame of its QP, unless the QP is in ERROR with no NAK to carry it
      if (op_done && frame_push) begin
        echo_once : assert ((push_echo == (marked[op_qp] || op_marked)) || (failed[op_qp] && !push_echo));
      end
      echo_once_c : cover (op_done && frame_push && echoed_once[op_qp]);

      // Frames never overrun the builder's queue of their priority, and a frame owed under pause still leaves
      frame_room : assert ((queued[0] <= 3'(ACK_QUEUE_DEPTH)) && (queued[1] <= 3'(ACK_QUEUE_DEPTH)));
      frame_room_c : cover (frame_push && op_timer && (ack_of[op_qp].owed != OWED_NONE));

      // ackPSN never goes backwards on the wire
      if (frame_fire && sent_any[frame.qp[0]]) begin
        ackpsn_monotonic : assert (!psn_lt(frame.ack_psn, last_ack_psn[frame.qp[0]]));
      end
      ackpsn_monotonic_c : cover (frame_fire && sent_any[frame.qp[0]] && (frame.ack_psn != last_ack_psn[frame.qp[0]]));

      // A NAK report leaves as a NAK frame of its syndrome or a more serious
      // one, counted in its QP's cycles from its take or the end of the last pause
      if (watch_open) begin
        nak_sent : assert (watch_age < 6'(NAK_BOUND));
      end
      nak_sent_c : cover (watch_open && frame_fire && (frame.opcode == OP_NAK) && (frame.qp[0] == watch_qp));

      // A receive post and an ackPSN advance are never held off once the unit runs
      if (running) begin
        credit_ready_high : assert (credit_ready);
        ackpsn_ready_high : assert (ackpsn_ready);
      end
      credit_ready_high_c : cover (credit_valid && credit_ready && (u_dut.state_r != 3'd0));
      ackpsn_ready_high_c : cover (ackpsn_valid && ackpsn_ready && u_dut.ackpsn_valid);

      // The select takes the first urgent input in fixed order, or the first
      // waiting one when none is urgent
      if (select_take != '0) begin
        select_order : assert (select_take == select_first);
      end
      select_order_c : cover ((select_take != '0) && (select_take != (select_want & (~select_want + 5'd1))));
      select_timer_first_c : cover (select_take[TIMER_INPUT] && (select_want[TIMER_INPUT-1:0] != '0));

      // Every waiting input, the expired timer head included, is taken within
      // its limit plus one operation of each input ahead of it
      select_wait : assert (select_late == '0);
      select_wait_c : cover (select_take[TIMER_INPUT] && (select_waits[TIMER_INPUT] != '0));

      // An ackPSN advance keeps its QP's bit until an operation of the QP is
      // taken in a later cycle, so none is lost
      ackpsn_kept : assert ((!advance_open[0] || u_dut.u_ackpsn_pick.pending_r[0])
                            && (!advance_open[1] || u_dut.u_ackpsn_pick.pending_r[1]));
      ackpsn_kept_c : cover (advance_in && op_taken && (u_dut.take_qp[0] == ackpsn_data.qp[0])
                             && !u_dut.take_ackpsn);

      // The timer macro of the formal copy has 8 rows, which the queue must not pass
      timer_rows : assert ((u_dut.u_timer.wr_ptr_r < 8'd8) && (u_dut.u_timer.rd_ptr_r < 8'd8));
      timer_rows_c : cover (u_dut.u_timer.rd_ptr_r != '0);
    end
  end

endmodule
