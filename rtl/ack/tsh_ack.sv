// Acknowledgment. Every responder report, completion NAK, ackPSN advance,
// credit doorbell and timer expiry is one locked operation on the QP's ACK
// fields. The operation decides whether an ACK or NAK falls due; if not, or if
// the QP's priority has no credit left in the builder's ACK queues, the QP goes
// on the ACK timer queue, and an expiry sends only what is new since the last
// ACK. The bitmap is read while the lock is held, so it matches the ePSN sent
// with it. Credit doorbells and ackPSN advances only set a per-QP bit, so the
// register port never waits for us, and an input that the others keep passing
// over goes ahead of them.
module tsh_ack
  import tsh_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input port_cfg_t                i_cfg,
    input logic                     i_tick,
    input logic      [  TIME_W-1:0] i_time,
    input logic      [NUM_PRIO-1:0] i_xoff,

    input  logic                      i_report_valid,
    output logic                      o_report_ready,
    input  ack_report_t               i_report,
    input  logic                      i_nak_valid,
    output logic                      o_nak_ready,
    input  ack_report_t               i_nak,
    input  logic                      i_ackpsn_valid,
    output logic                      o_ackpsn_ready,
    input  ackpsn_update_t            i_ackpsn,
    input  logic                      i_credit_valid,
    output logic                      o_credit_ready,
    input  logic           [QP_W-1:0] i_credit_qp,

    output logic     o_ctx_req_valid,
    input  logic     i_ctx_req_ready,
    output ctx_req_t o_ctx_req,
    input  logic     i_ctx_rsp_valid,
    input  ctx_t     i_ctx_rsp_data,
    output logic     o_ctx_wr_valid,
    input  logic     i_ctx_wr_ready,
    output ctx_wr_t  o_ctx_wr,

    output logic                    o_bm_rd_valid,
    input  logic                    i_bm_rd_ready,
    output logic [BITMAP_IDX_W-1:0] o_bm_rd_idx,
    input  logic [    BITMAP_W-1:0] i_bm_rd_data,

    output logic             o_frame_valid,
    input  logic             i_frame_ready,
    output ack_frame_t       o_frame,
    input  logic             i_frame_free_valid,
    input  logic       [2:0] i_frame_free_prio,
    output cnt_vec_t         o_cnt
);

  localparam int TIMER_DEPTH = 256;
  localparam int DUE_W = 17;
  localparam int FRAME_QUEUE_DEPTH = 2;
  localparam int LOCK_LIMIT = 8;
  localparam int CREDIT_W = $clog2(ACK_QUEUE_DEPTH + 1);
  localparam int PASS_LIMIT = 4;
  localparam int TIMER_PASS_LIMIT = 1;
  localparam int PASS_W = 3;
  localparam int WAIT_BOUND = 7;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQ,
    ST_WAIT,
    ST_BM_REQ,
    ST_BM_DATA,
    ST_WRITE
  } fsm_e;

  typedef enum logic [2:0] {
    DO_REPORT,
    DO_NAK,
    DO_CREDIT,
    DO_ACKPSN,
    DO_TIMER
  } op_e;

  // Inputs of the operation select, in fixed order
  typedef enum int {
    IN_NAK,
    IN_REPORT,
    IN_CREDIT,
    IN_ACKPSN,
    IN_TIMER,
    IN_COUNT
  } input_e;

  fsm_e                           state_r;
  fsm_e                           state_nxt;
  op_e                            op_r;
  ack_report_t                    op_report_r;
  logic        [        QP_W-1:0] op_qp_r;
  logic        [             3:0] lock_age_r;

  ctx_wr_t                        wr_r;
  ack_frame_t                     frame_r;
  logic                           send_r;
  logic        [BITMAP_IDX_W-1:0] bm_idx_r;
  logic                           queue_timer_r;

  // Timer queue
  logic                           timer_room;
  logic                           timer_head_valid;
  logic        [        QP_W-1:0] timer_head_qp;
  logic        [       DUE_W-1:0] timer_head_due;
  logic                           timer_pop;
  logic                           timer_push;
  logic        [       DUE_W-1:0] now_due;
  logic                           timer_expired;

  // Input skid buffers
  logic                           running_r;
  logic                           report_in_ready;
  logic                           report_valid;
  ack_report_t                    report;
  logic                           nak_in_ready;
  logic                           nak_valid;
  ack_report_t                    nak;
  logic                           ackpsn_valid;
  logic        [        QP_W-1:0] ackpsn_qp;
  logic                           credit_valid;
  logic        [        QP_W-1:0] credit_qp;
  cnt_vec_t                       cnt_nxt;

  logic                           frame_push_ready;
  logic                           frame_q_valid;
  logic                           frame_push;
  logic                           space_ok;

  // Frame credits per priority
  logic        [    NUM_PRIO-1:0] paused_r;
  logic        [    CREDIT_W-1:0] credit_r         [NUM_PRIO];
  logic        [    NUM_PRIO-1:0] has_credit;
  logic                           credit_wait;
  logic                           take_nak;
  logic                           take_report;
  logic                           take_credit;
  logic                           take_ackpsn;
  logic                           take_timer;
  logic        [    IN_COUNT-1:0] want;
  logic        [    IN_COUNT-1:0] urgent;
  logic        [    IN_COUNT-1:0] take;
  logic        [      PASS_W-1:0] passed_r         [IN_COUNT];
  logic                           take_any;
  op_e                            take_op;
  logic        [        QP_W-1:0] take_qp;
  logic                           req_fire;
  logic                           wr_fire;
  logic                           bm_fire;

  // Decision on the locked context
  ctx_t                           new_ctx;
  logic                           live;
  logic                           failed;
  logic                           queued;
  logic                           due;
  owed_e                          due_kind;
  owed_e                          kind;
  logic                           room;
  logic                           send;
  logic        [      PATH_W-1:0] path;
  logic                           count_packet;
  logic        [             3:0] count_next;
  logic                           ecn_now;
  logic                           held_news;
  logic                           writes_left;
  logic                           queue_timer;
  ack_frame_t                     frame_nxt;

  function automatic syndrome_e owed_syndrome(input owed_e owed);
    case (owed)
      OWED_NAK_SEQUENCE:  return SYN_SEQUENCE;
      OWED_NAK_RNR:       return SYN_RNR;
      OWED_NAK_ACCESS:    return SYN_REMOTE_ACCESS;
      OWED_NAK_REMOTE_OP: return SYN_REMOTE_OP;
      default:            return SYN_NONE;
    endcase
  endfunction

  function automatic logic [PASS_W-1:0] pass_limit(input int in);
    return (in == IN_TIMER) ? PASS_W'(TIMER_PASS_LIMIT) : PASS_W'(PASS_LIMIT);
  endfunction

  // Due times are one bit wider than ACK_TIMER, so that the serial compare
  // holds for every value the register can take, 0xFFFF included.
  function automatic logic due_reached(input logic [DUE_W-1:0] now,
                                       input logic [DUE_W-1:0] deadline);
    logic [DUE_W-1:0] diff;
    diff = now - deadline;
    return !diff[DUE_W-1];
  endfunction

  // Timer queue
  assign now_due       = i_time[DUE_W-1:0];
  assign timer_expired = timer_head_valid && due_reached(now_due, timer_head_due);

  tsh_ack_timer #(
      .DEPTH(TIMER_DEPTH),
      .DUE_W(DUE_W)
  ) u_timer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(timer_push),
      .i_push_qp(op_qp_r),
      .i_push_due(now_due + DUE_W'(i_cfg.ack_timer_ticks)),
      .o_room(timer_room),
      .o_head_valid(timer_head_valid),
      .o_head_qp(timer_head_qp),
      .o_head_due(timer_head_due),
      .i_pop(timer_pop)
  );

  assign timer_push = wr_fire && queue_timer_r;

  // Every input waits in a skid buffer, so the readies come from flops and no
  // input valid reaches another input's ready
  tsh_skid #(
      .WIDTH($bits(ack_report_t))
  ) u_report_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_report_valid && o_report_ready),
      .o_ready(report_in_ready),
      .i_data (i_report),
      .o_valid(report_valid),
      .i_ready(take_report),
      .o_data (report)
  );

  tsh_skid #(
      .WIDTH($bits(ack_report_t))
  ) u_nak_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_nak_valid && o_nak_ready),
      .o_ready(nak_in_ready),
      .i_data (i_nak),
      .o_valid(nak_valid),
      .i_ready(take_nak),
      .o_data (nak)
  );

  // Credit requests and ackPSN advances. A bit per QP stands for every request
  // since the QP's last operation of that kind, because the operation reads
  // rq_posted and ackPSN under its lock. Every operation queues the timer for
  // an ackPSN advance as the ackPSN operation does, so any other operation of
  // the QP drops its ackPSN bit.
  tsh_ack_pick u_credit_pick (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_set_valid (i_credit_valid && o_credit_ready),
      .i_set_qp    (i_credit_qp),
      .i_drop_valid(1'b0),
      .i_drop_qp   ('0),
      .o_valid     (credit_valid),
      .o_qp        (credit_qp),
      .i_take      (take_credit)
  );

  tsh_ack_pick u_ackpsn_pick (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_set_valid (i_ackpsn_valid && o_ackpsn_ready),
      .i_set_qp    (i_ackpsn.qp),
      .i_drop_valid(take_any && !take_ackpsn),
      .i_drop_qp   (take_qp),
      .o_valid     (ackpsn_valid),
      .o_qp        (ackpsn_qp),
      .i_take      (take_ackpsn)
  );

  // The readies rise one cycle after reset ends, so that no input is taken in
  // reset and none depends on i_rst_n within the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_report_ready = running_r && report_in_ready;
  assign o_nak_ready = running_r && nak_in_ready;
  assign o_ackpsn_ready = running_r;
  assign o_credit_ready = running_r;

  // Frame credits. A credit per slot of the builder's ACK queue of each
  // priority, returned when the builder starts the frame on MAC transmit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
      for (int p = 0; p < NUM_PRIO; p++) begin
        credit_r[p] <= CREDIT_W'(ACK_QUEUE_DEPTH);
      end
    end else begin
      paused_r <= i_xoff;
      for (int p = 0; p < NUM_PRIO; p++) begin
        credit_r[p] <= credit_r[p] + CREDIT_W'(i_frame_free_valid && (i_frame_free_prio == 3'(p)))
                       - CREDIT_W'(frame_push && (frame_r.prio == 3'(p)));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PRIO; p++) begin
      has_credit[p] = (credit_r[p] != '0);
    end
  end

  // A priority that is not paused gets its credits back within one data frame,
  // so we wait for them rather than owe its frames. A paused one holds up nothing.
  assign credit_wait = |(~has_credit & ~paused_r);

  // Operation select. Completion NAKs, reports, credits, ackPSN and expiries
  // go in that order, except that an input passed over its limit goes ahead of
  // those that were not. Without it a steady stream of other QPs' reports would
  // hold an expiry for as long as it lasts. The limit is the number of other
  // inputs, so that no urgent input is passed twice by the same one, except for
  // expiries, which are urgent after one pass: every due QP waits for all the
  // heads ahead of it, and only expiries have a deadline.
  assign space_ok = (state_r == ST_IDLE) && i_rst_n && frame_push_ready && !credit_wait;

  always_comb begin
    want            = '0;
    want[IN_NAK]    = nak_valid;
    want[IN_CREDIT] = credit_valid;
    want[IN_REPORT] = report_valid;
    want[IN_ACKPSN] = ackpsn_valid;
    want[IN_TIMER]  = timer_expired;
    for (int i = 0; i < IN_COUNT; i++) begin
      urgent[i] = want[i] && (passed_r[i] == pass_limit(i));
    end
  end

  always_comb begin
    logic [IN_COUNT-1:0] pool;
    pool = (urgent != '0) ? urgent : want;
    take = '0;
    for (int i = IN_COUNT - 1; i >= 0; i--) begin
      if (pool[i]) begin
        take    = '0;
        take[i] = space_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < IN_COUNT; i++) begin
        passed_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IN_COUNT; i++) begin
        if (take[i] || !want[i]) begin
          passed_r[i] <= '0;
        end else if (take_any && (passed_r[i] != pass_limit(i))) begin
          passed_r[i] <= passed_r[i] + PASS_W'(1);
        end
      end
    end
  end

  assign take_nak    = take[IN_NAK];
  assign take_credit = take[IN_CREDIT];
  assign take_report = take[IN_REPORT];
  assign take_ackpsn = take[IN_ACKPSN];
  assign take_timer  = take[IN_TIMER];
  assign take_any    = (take != '0);
  assign timer_pop   = take_timer;

  always_comb begin
    take_op = DO_TIMER;
    take_qp = timer_head_qp;
    if (take_nak) begin
      take_op = DO_NAK;
      take_qp = nak.qp;
    end else if (take_report) begin
      take_op = DO_REPORT;
      take_qp = report.qp;
    end else if (take_credit) begin
      take_op = DO_CREDIT;
      take_qp = credit_qp;
    end else if (take_ackpsn) begin
      take_op = DO_ACKPSN;
      take_qp = ackpsn_qp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_any) begin
      op_r        <= take_op;
      op_report_r <= take_nak ? nak : take_report ? report : '0;
      op_qp_r     <= take_qp;
    end
  end

  // Lock sequence
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign wr_fire  = o_ctx_wr_valid && i_ctx_wr_ready;
  assign bm_fire  = o_bm_rd_valid && i_bm_rd_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (take_any) begin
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
          state_nxt = (live && send && i_ctx_rsp_data.resp.bitmap_valid) ? ST_BM_REQ : ST_WRITE;
        end
      end
      ST_BM_REQ: begin
        if (bm_fire) begin
          state_nxt = ST_BM_DATA;
        end
      end
      ST_BM_DATA: begin
        state_nxt = ST_WRITE;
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
  assign o_bm_rd_valid   = (state_r == ST_BM_REQ);
  assign o_bm_rd_idx     = bm_idx_r;

  // Decision
  always_comb begin
    ctx_t c;
    c            = i_ctx_rsp_data;
    new_ctx      = i_ctx_rsp_data;
    live         = (c.db.state != QPS_RESET);
    failed       = (c.db.state == QPS_ERROR);
    queued       = c.ack.timer_queued && (op_r != DO_TIMER);
    due          = 1'b0;
    due_kind     = OWED_ACK;
    path         = c.resp.ack_path;
    count_packet = 1'b0;
    ecn_now      = 1'b0;

    case (op_r)
      DO_REPORT: begin
        path    = op_report_r.path_idx;
        ecn_now = op_report_r.ecn;
        case (op_report_r.kind)
          RPT_ACCEPT: begin
            count_packet = 1'b1;
          end
          RPT_DUPLICATE, RPT_NEW_GAP, RPT_PROBE: begin
            count_packet = 1'b1;
            due = 1'b1;
          end
          RPT_NAK_SEQUENCE: begin
            due = 1'b1;
            due_kind = OWED_NAK_SEQUENCE;
          end
          RPT_NAK_ACCESS: begin
            due = 1'b1;
            due_kind = OWED_NAK_ACCESS;
          end
          RPT_NAK_RNR: begin
            due = 1'b1;
            due_kind = OWED_NAK_RNR;
          end
          RPT_NAK_REMOTE_OP: begin
            due = 1'b1;
            due_kind = OWED_NAK_REMOTE_OP;
          end
          default: ;
        endcase
      end
      DO_NAK: begin
        due = 1'b1;
        due_kind = OWED_NAK_REMOTE_OP;
      end
      DO_CREDIT: begin
        due = 1'b1;
      end
      DO_TIMER: begin
        due = (c.ack.pkt_count != '0) || (c.ack.ack_psn_sent != c.cmpl.ack_psn) || c.ack.ecn_pending;
      end
      default: ;
    endcase

    // Packet count and ECN mark
    count_next = {1'b0, c.ack.pkt_count} + 4'(count_packet);
    if (count_packet && ((count_next >= i_cfg.ack_count) || count_next[3])) begin
      due = 1'b1;
    end
    if (ecn_now) begin
      due = 1'b1;
    end

    // An owed frame goes with any operation, as the more serious kind
    kind = due ? due_kind : OWED_NONE;
    if (c.ack.owed > kind) begin
      kind = c.ack.owed;
    end

    // No ACK for a QP in ERROR, because its frozen ackPSN could answer the
    // sender's probe and clear its retries. Its NAKs still go.
    if (failed && (kind == OWED_ACK)) begin
      kind = OWED_NONE;
    end
    room = has_credit[c.cfg.prio];
    send = (kind != OWED_NONE) && room;

    // News kept for a later ACK, and writes still to complete. A QP in ERROR
    // has a frozen ackPSN, so its writes give it no reason to keep a timer.
    held_news   = (kind != OWED_NONE)
                  || (!failed && ((count_next != '0) || (c.ack.ack_psn_sent != c.cmpl.ack_psn)));
    writes_left = !failed && psn_lt(c.cmpl.ack_psn, c.resp.epsn);

    // A full timer queue sends the news at once instead.
    if (!send && !queued && held_news && !timer_room && room) begin
      send = 1'b1;
      kind = OWED_ACK;
    end
    queue_timer = !queued && timer_room && (writes_left || (!send && held_news));

    new_ctx.ack.timer_queued = queued || queue_timer;
    if (send) begin
      new_ctx.ack.pkt_count    = '0;
      new_ctx.ack.ack_psn_sent = c.cmpl.ack_psn;
      new_ctx.ack.ecn_pending  = 1'b0;
      new_ctx.ack.owed         = OWED_NONE;
    end else begin
      new_ctx.ack.pkt_count   = count_next[3] ? 3'd7 : count_next[2:0];
      new_ctx.ack.ecn_pending = (c.ack.ecn_pending || ecn_now) && (kind != OWED_NONE);
      new_ctx.ack.owed        = kind;
    end

    // Frame
    frame_nxt              = '0;
    frame_nxt.qp           = op_qp_r;
    frame_nxt.opcode       = (kind == OWED_ACK) ? OP_ACK : OP_NAK;
    frame_nxt.syndrome     = owed_syndrome(kind);
    frame_nxt.ack_psn      = c.cmpl.ack_psn;
    frame_nxt.epsn         = c.resp.epsn;
    frame_nxt.credit_limit = 16'(c.db.rq_posted);
    frame_nxt.ecn_echo     = c.ack.ecn_pending || ecn_now;
    frame_nxt.bitmap       = '0;
    frame_nxt.ipv6         = c.cfg.ipv6;
    frame_nxt.prio         = c.cfg.prio;
    frame_nxt.path_idx     = path;
    frame_nxt.route        = c.cfg.paths[path].route;
    frame_nxt.sport        = c.cfg.paths[path].sport;
    frame_nxt.dest_qp      = c.cfg.dest_qp;
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      wr_r.qp   <= op_qp_r;
      wr_r.mask <= live ? CTX_MASK_ACK : '0;
      wr_r.data <= new_ctx;
      frame_r   <= frame_nxt;
      bm_idx_r  <= i_ctx_rsp_data.resp.bitmap_idx;
    end else if (state_r == ST_BM_DATA) begin
      frame_r.bitmap <= i_bm_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r        <= 1'b0;
      queue_timer_r <= 1'b0;
    end else if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      send_r        <= live && send;
      queue_timer_r <= live && queue_timer;
    end
  end

  // Lock age: from the response until the write-back is presented, the rule the
  // context store checks. The wait for the store's grant is not counted,
  // because up to seven other write-backs can be ahead of ours.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_age_r <= '0;
    end else if ((state_r == ST_WAIT) && i_ctx_rsp_valid) begin
      lock_age_r <= 4'd1;
    end else if (o_ctx_wr_valid) begin
      lock_age_r <= '0;
    end else if (lock_age_r != '0) begin
      lock_age_r <= lock_age_r + 4'd1;
    end
  end

  // Frames to the transmit builder
  assign frame_push = wr_fire && send_r;

  tsh_fifo #(
      .WIDTH($bits(ack_frame_t)),
      .DEPTH(FRAME_QUEUE_DEPTH)
  ) u_frames (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(frame_push),
      .o_push_ready(frame_push_ready),
      .i_push_data(frame_r),
      .o_pop_valid(frame_q_valid),
      .i_pop_ready(i_frame_ready),
      .o_pop_data(o_frame),
      .o_count()
  );

  assign o_frame_valid = frame_q_valid;

  // Counters, one cycle after the frame. The builder counts ACK and NAK frames
  // as they leave.
  always_comb begin
    cnt_nxt                   = '0;
    cnt_nxt[CNT_RNR_NAK_SENT] = frame_push && (frame_r.syndrome == SYN_RNR);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt <= '0;
    end else begin
      o_cnt <= cnt_nxt;
    end
  end

  // Assertions
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));

  a_take_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take & ~want) == '0);

  for (genvar i = 0; i < IN_COUNT; i++) begin : g_pass
    a_urgent_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_any && urgent[i] && !take[i]) |-> ((take & urgent) != '0));

  end

  // Every waiting input is taken within WAIT_BOUND operations of others. Once
  // urgent, it waits only for the urgent inputs ahead of it, once each.
  logic [3:0] waited_r[IN_COUNT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < IN_COUNT; i++) begin
        waited_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IN_COUNT; i++) begin
        if (take[i] || !want[i]) begin
          waited_r[i] <= '0;
        end else if (take_any && (waited_r[i] != '1)) begin
          waited_r[i] <= waited_r[i] + 4'd1;
        end
      end
    end
  end

  for (genvar i = 0; i < IN_COUNT; i++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waited_r[i] <= 4'(WAIT_BOUND));
  end

  a_lock_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_age_r <= 4'(LOCK_LIMIT));

  a_frame_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_push |-> frame_push_ready);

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

  a_frame_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_frame_valid && !i_frame_ready) |=> (o_frame_valid && $stable(
      o_frame
  )));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (state_r == ST_WAIT));

  a_push_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_push |-> has_credit[frame_r.prio]);

  a_ecn_only_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && (o_ctx_wr.mask != '0) && o_ctx_wr.data.ack.ecn_pending)
    |-> (o_ctx_wr.data.ack.owed != OWED_NONE));

  for (genvar p = 0; p < NUM_PRIO; p++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r[p] <= CREDIT_W'(ACK_QUEUE_DEPTH));

    a_credit_returned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_frame_free_valid && (i_frame_free_prio == 3'(p))) |-> (credit_r[p] < CREDIT_W'(ACK_QUEUE_DEPTH)));
  end

endmodule
