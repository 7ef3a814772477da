// Scheduler. QPs wait in one of three kinds of list threaded through a single
// link RAM: the fetch queue (no WQE slot yet), the DRR ready list and the
// buckets of the pacing wheel; the context's list field says which, so a stale
// link is skipped when reached. One sequencer serves wakes, fetch results,
// fetches, picks and retransmit pieces, each under its own context access, and
// a pick or a resend runs through a four-stage pipeline that sizes the job by
// deficit, tokens and window before the context is written back.
module tsh_sched
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  port_cfg_t         i_cfg,
  input  logic              i_tick,
  input  logic [TIME_W-1:0] i_time,
  input  logic [NUM_PRIO-1:0] i_xoff,

  output logic              o_ctx_req_valid,
  input  logic              i_ctx_req_ready,
  output ctx_req_t          o_ctx_req,
  input  logic              i_ctx_rsp_valid,
  input  ctx_t              i_ctx_rsp_data,
  output logic              o_ctx_wr_valid,
  input  logic              i_ctx_wr_ready,
  output ctx_wr_t           o_ctx_wr,

  input  logic              i_wake_valid,
  output logic              o_wake_ready,
  input  logic [QP_W-1:0]   i_wake_qp,

  input  logic              i_ack_wake_valid,
  output logic              o_ack_wake_ready,
  input  logic [QP_W-1:0]   i_ack_wake_qp,
  input  logic              i_flush_valid,
  output logic              o_flush_ready,
  input  err_req_t          i_flush,

  input  logic              i_piece_valid,
  output logic              o_piece_ready,
  input  retx_piece_t       i_piece,

  output logic              o_fetch_valid,
  input  logic              i_fetch_ready,
  output fetch_req_t        o_fetch,

  input  logic              i_fetched_valid,
  output logic              o_fetched_ready,
  input  fetch_done_t       i_fetched,

  output logic              o_slot_rd_valid,
  output logic [SLOT_W-1:0] o_slot_rd_slot,
  input  wqe_t              i_slot_rd_data,

  output logic              o_slot_free_valid,
  output logic [SLOT_W-1:0] o_slot_free_slot,

  output logic              o_append_valid,
  input  logic              i_append_ready,
  output append_req_t       o_append,

  output logic              o_arm_valid,
  input  logic              i_arm_ready,
  output logic [QP_W-1:0]   o_arm_qp,

  output logic              o_job_valid,
  input  logic              i_job_ready,
  output tx_job_t           o_job,

  output cnt_vec_t          o_cnt
);


  localparam int OUT_DEPTH = 2;
  localparam int JOB_STAGES = 4;
  localparam int CTRL_STAGES = 2;
  localparam int LOCK_CYCLES = 8;
  localparam logic signed [BUDGET_W-1:0] DEFICIT_CARRY_MAX = 7;
  localparam logic signed [BUDGET_W-1:0] DEFICIT_FLOOR = -128;


  typedef enum logic [2:0] {
    S_IDLE,
    S_REQ,
    S_RSP,
    S_STAGE,
    S_DECIDE,
    S_CTX_WR,
    S_PUSH
  } state_e;

  typedef enum logic [1:0] {
    PUSH_NONE,
    PUSH_FETCH,
    PUSH_READY,
    PUSH_WHEEL
  } push_e;

  typedef struct packed {
    logic [QP_W-1:0] head;
    logic [QP_W-1:0] tail;
    logic nonempty;
  } list_t;

  // Sequencer
  state_e state_r;
  state_e state_nxt;
  op_e op_r;
  logic [QP_W-1:0] qp_r;
  logic lock_r;
  logic [2:0] stage_r;
  logic pick_turn_r;
  logic retx_paused_r;
  logic run_r;

  // Lists
  list_t fetch_list_r;
  list_t wake_list_r;
  logic [QP_W-1:0] fetch_head;
  list_t ready_list_r;
  logic pop_apply_r;
  logic pop_ready_r;
  logic pop_wake_r;
  logic wake_turn_r;
  logic fetch_from_wake;

  // Link RAM
  logic link_en;
  logic link_we;
  logic [QP_W-1:0] link_addr;
  logic [QP_W-1:0] link_wdata;
  logic [QP_W-1:0] link_rdata;

  // Op starts
  logic start_splice;
  logic start_fetched;
  logic start_retx;
  logic start_piece;
  logic start_probe;
  logic start_wake;
  logic start_ack_wake;
  logic start_flush;
  logic start_fetch;
  logic start_pick;
  logic work_enable;
  logic can_pick;
  logic can_fetch;
  logic fetched_retx_fire;

  // Captured request
  fetch_done_t fetched_r;
  retx_entry_t piece_r;

  // Context capture and job pipeline
  sched_cap_t cap;
  sched_job_t job;
  logic [1:0] list_now;
  logic c_rts;
  logic c_has_work;

  // Decision
  ctx_mask_t dec_mask;
  ctx_sched_t dec_sched;
  push_e dec_push;
  logic dec_job;
  tx_job_t dec_job_data;
  logic dec_append;
  logic dec_arm;
  logic dec_slot_free;
  logic [SLOT_W-1:0] dec_slot_free_slot;
  logic dec_fetch;
  fetch_req_t dec_fetch_data;
  logic dec_retx_pop;
  logic dec_retx_advance;
  logic dec_pending_push;
  logic dec_paused;

  ctx_sched_ext_t dec_ext;

  ctx_mask_t wr_mask_r;
  ctx_sched_t wr_sched_r;
  ctx_sched_ext_t wr_ext_r;
  push_e push_r;

  // Pacing wheel
  logic wheel_due;
  logic wheel_due_nonempty;
  logic [QP_W-1:0] wheel_due_head;
  logic [QP_W-1:0] wheel_due_tail;
  logic [WHEEL_W-1:0] wheel_now;
  logic wheel_park_nonempty;
  logic [QP_W-1:0] wheel_park_tail;
  logic [WHEEL_W-1:0] park_slot;

  // Outputs
  logic job_valid_r;
  tx_job_t job_r;
  logic fetch_valid_r;
  fetch_req_t fetch_r;
  logic urgent_fetch_valid_r;
  fetch_req_t urgent_fetch_r;
  logic retx_fetch_valid_r;
  fetch_req_t retx_fetch_r;
  logic slot_free_valid_r;
  logic [SLOT_W-1:0] slot_free_slot_r;
  logic append_push_ready;
  logic arm_push_ready;
  append_req_t append_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] append_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] arm_count;

  // Resend queues
  logic pending_push_ready;
  logic urgent_pending_push_ready;
  logic rready_push_ready;
  logic retx_valid;
  logic [QP_W-1:0] retx_next_qp;
  retx_ready_t retx_head;
  logic [PSN_W-1:0] retx_psn;

  // Op selection
  assign work_enable = run_r && i_cfg.enable && !i_cfg.quiesce;
  assign can_pick = work_enable && ready_list_r.nonempty && !job_valid_r
                 && append_push_ready && arm_push_ready;
  assign can_fetch = work_enable && (fetch_list_r.nonempty || wake_list_r.nonempty) && !fetch_valid_r;

  // When both queues wait, fetches alternate between them, so a QP back from
  // the wheel waits behind at most one fetch-queue QP for each wake-queue QP
  // ahead of it, and the fetch queue is never held up for longer than that.
  assign fetch_from_wake = wake_list_r.nonempty && (!fetch_list_r.nonempty || wake_turn_r);
  assign fetch_head = fetch_from_wake ? wake_list_r.head : fetch_list_r.head;

  always_comb begin
    start_splice = 1'b0;
    start_fetched = 1'b0;
    start_retx = 1'b0;
    start_piece = 1'b0;
    start_probe = 1'b0;
    start_wake = 1'b0;
    start_ack_wake = 1'b0;
    start_flush = 1'b0;
    start_fetch = 1'b0;
    start_pick = 1'b0;
    if (run_r && state_r == S_IDLE) begin
      if (wheel_due) begin
        start_splice = 1'b1;
      end else if (i_fetched_valid && !i_fetched.retx) begin
        start_fetched = 1'b1;
      end else if (work_enable && retx_valid && !job_valid_r && !retx_paused_r) begin
        start_retx = 1'b1;
      end else if (work_enable && i_piece_valid && i_piece.probe && !fetched_retx_fire
                   && rready_push_ready) begin
        start_probe = 1'b1;
      end else if (work_enable && i_piece_valid && !i_piece.probe
                   && (i_piece.urgent ? (!urgent_fetch_valid_r && urgent_pending_push_ready)
                                      : (!retx_fetch_valid_r && pending_push_ready))) begin
        start_piece = 1'b1;
      end else if (pick_turn_r && can_pick) begin
        start_pick = 1'b1;
      end else if (i_wake_valid) begin
        start_wake = 1'b1;
      end else if (i_ack_wake_valid) begin
        start_ack_wake = 1'b1;
      end else if (i_flush_valid) begin
        start_flush = 1'b1;
        start_ack_wake = 1'b1;
      end else if (can_fetch) begin
        start_fetch = 1'b1;
      end else if (can_pick) begin
        start_pick = 1'b1;
      end
    end
  end

  // A paused retransmit piece stays at the head, so new data gets the next turn.
  assign o_wake_ready = start_wake;
  assign o_ack_wake_ready = start_ack_wake && !start_flush;
  assign o_flush_ready = start_flush;
  assign o_piece_ready = start_piece || start_probe;
  assign o_fetched_ready = start_fetched || fetched_retx_fire;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (start_fetched || start_retx || start_piece || start_wake || start_ack_wake
            || start_fetch || start_pick) begin
          state_nxt = S_REQ;
        end
      end
      S_REQ: begin
        if (i_ctx_req_ready) begin
          state_nxt = S_RSP;
        end
      end
      S_RSP: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = S_STAGE;
        end
      end
      S_STAGE: begin
        if ((op_r == OP_PICK || op_r == OP_RETX) ? (stage_r == 3'(JOB_STAGES))
                                                 : (stage_r == 3'(CTRL_STAGES))) begin
          state_nxt = S_DECIDE;
        end
      end
      S_DECIDE: begin
        if (lock_r && !i_ctx_wr_ready) begin
          state_nxt = S_CTX_WR;
        end else begin
          state_nxt = (dec_push != PUSH_NONE) ? S_PUSH : S_IDLE;
        end
      end
      S_CTX_WR: begin
        if (i_ctx_wr_ready) begin
          state_nxt = (push_r != PUSH_NONE) ? S_PUSH : S_IDLE;
        end
      end
      S_PUSH: state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      op_r <= OP_WAKE;
      lock_r <= 1'b0;
      stage_r <= '0;
      pick_turn_r <= 1'b1;
      retx_paused_r <= 1'b0;
      run_r <= 1'b0;
    end else begin
      if (state_r == S_DECIDE && op_r == OP_RETX && dec_paused && !dec_retx_pop) begin
        retx_paused_r <= 1'b1;
      end else if (start_splice || start_pick || start_wake || start_ack_wake || start_fetch
                   || start_fetched || start_piece || start_probe) begin
        retx_paused_r <= 1'b0;
      end
      run_r <= 1'b1;
      state_r <= state_nxt;
      if (state_r == S_RSP) begin
        stage_r <= 3'd1;
      end else if (state_r == S_STAGE) begin
        stage_r <= stage_r + 3'd1;
      end
      if (start_fetched) begin
        op_r <= OP_FETCHED;
        lock_r <= 1'b1;
      end else if (start_retx) begin
        op_r <= OP_RETX;
        lock_r <= 1'b1;
      end else if (start_piece) begin
        op_r <= OP_PIECE;
        lock_r <= 1'b0;
      end else if (start_wake || start_ack_wake) begin
        op_r <= OP_WAKE;
        lock_r <= 1'b1;
      end else if (start_fetch) begin
        op_r <= OP_FETCH;
        lock_r <= 1'b1;
      end else if (start_pick) begin
        op_r <= OP_PICK;
        lock_r <= 1'b1;
      end
      if (start_pick) begin
        pick_turn_r <= 1'b0;
      end else if (start_wake || start_ack_wake || start_fetch || start_fetched) begin
        pick_turn_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fetched) begin
      qp_r <= i_fetched.qp;
      fetched_r <= i_fetched;
    end
    if (start_retx) begin
      qp_r <= retx_next_qp;
    end
    if (start_piece) begin
      qp_r <= i_piece.qp;
      piece_r.qp <= i_piece.qp;
      piece_r.probe <= 1'b0;
      piece_r.urgent <= i_piece.urgent;
      piece_r.path_idx <= i_piece.path_idx;
      piece_r.sq_idx <= i_piece.sq_idx;
      piece_r.wr_psn <= i_piece.wr_psn;
      piece_r.psn <= i_piece.psn;
      piece_r.psn_end <= i_piece.psn + PSN_W'(i_piece.npkts);
    end
    if (start_wake) begin
      qp_r <= i_wake_qp;
    end
    if (start_ack_wake) begin
      qp_r <= start_flush ? i_flush.qp : i_ack_wake_qp;
    end
    if (start_fetch) begin
      qp_r <= fetch_head;
    end
    if (start_pick) begin
      qp_r <= ready_list_r.head;
    end
  end

  // Lists and the link RAM. A pop reads the successor at the start of the op
  // and moves the head one cycle later; a push links at the tail last.
  always_comb begin
    link_en = 1'b0;
    link_we = 1'b0;
    link_addr = '0;
    link_wdata = '0;
    if (start_pick) begin
      link_en = 1'b1;
      link_addr = ready_list_r.head;
    end else if (start_fetch) begin
      link_en = 1'b1;
      link_addr = fetch_head;
    end else if (start_splice) begin
      link_en = wheel_due_nonempty && wake_list_r.nonempty;
      link_we = 1'b1;
      link_addr = wake_list_r.tail;
      link_wdata = wheel_due_head;
    end else if (state_r == S_PUSH) begin
      link_we = 1'b1;
      link_wdata = qp_r;
      case (push_r)
        PUSH_FETCH: begin
          link_en = fetch_list_r.nonempty;
          link_addr = fetch_list_r.tail;
        end
        PUSH_READY: begin
          link_en = ready_list_r.nonempty;
          link_addr = ready_list_r.tail;
        end
        PUSH_WHEEL: begin
          link_en = wheel_park_nonempty;
          link_addr = wheel_park_tail;
        end
        default: begin
        end
      endcase
    end
  end

  tsh_ram_sp #(
    .WIDTH(QP_W),
    .DEPTH(NUM_QP)
  ) u_links (
    .i_clk(i_clk),
    .i_en(link_en && i_rst_n),
    .i_we(link_we),
    .i_addr(link_addr),
    .i_wdata(link_wdata),
    .o_rdata(link_rdata)
  );

  assign park_slot = wheel_now + job.wake_slots;

  tsh_sched_wheel #(
    .SLOTS(WHEEL_SLOTS),
    .TICKS_PER_SLOT(TICKS_PER_SLOT)
  ) u_wheel (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tick(i_tick),
    .o_due(wheel_due),
    .o_due_nonempty(wheel_due_nonempty),
    .o_due_head(wheel_due_head),
    .o_due_tail(wheel_due_tail),
    .i_due_taken(start_splice),
    .o_now(wheel_now),
    .i_park_slot(park_slot),
    .o_park_nonempty(wheel_park_nonempty),
    .o_park_tail(wheel_park_tail),
    .i_park_valid(state_r == S_PUSH && push_r == PUSH_WHEEL),
    .i_park_qp(qp_r)
  );

  function automatic list_t list_pushed(list_t list, logic [QP_W-1:0] qp);
    list_t result;
    result = list;
    result.tail = qp;
    result.nonempty = 1'b1;
    if (!list.nonempty) begin
      result.head = qp;
    end
    return result;
  endfunction

  function automatic list_t list_popped(list_t list, logic [QP_W-1:0] next);
    list_t result;
    result = list;
    result.head = next;
    result.nonempty = (list.head != list.tail);
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_list_r <= '0;
      wake_list_r <= '0;
      ready_list_r <= '0;
      pop_apply_r <= 1'b0;
      pop_ready_r <= 1'b0;
      pop_wake_r <= 1'b0;
      wake_turn_r <= 1'b0;
    end else begin
      pop_apply_r <= start_pick || start_fetch;
      pop_ready_r <= start_pick;
      pop_wake_r <= start_fetch && fetch_from_wake;
      if (start_fetch && fetch_list_r.nonempty && wake_list_r.nonempty) begin
        wake_turn_r <= !fetch_from_wake;
      end
      if (pop_apply_r) begin
        if (pop_wake_r) begin
          wake_list_r <= list_popped(wake_list_r, link_rdata);
        end else if (pop_ready_r) begin
          ready_list_r <= list_popped(ready_list_r, link_rdata);
        end else begin
          fetch_list_r <= list_popped(fetch_list_r, link_rdata);
        end
      end
      if (start_splice && wheel_due_nonempty) begin
        wake_list_r.tail <= wheel_due_tail;
        wake_list_r.nonempty <= 1'b1;
        if (!wake_list_r.nonempty) begin
          wake_list_r.head <= wheel_due_head;
        end
      end
      if (state_r == S_PUSH) begin
        case (push_r)
          PUSH_FETCH: fetch_list_r <= list_pushed(fetch_list_r, qp_r);
          PUSH_READY: ready_list_r <= list_pushed(ready_list_r, qp_r);
          default: begin
          end
        endcase
      end
    end
  end

  // Context request and slot read
  assign o_ctx_req_valid = (state_r == S_REQ);
  assign o_ctx_req.qp = qp_r;
  assign o_ctx_req.lock = lock_r;

  assign o_slot_rd_valid = (state_r == S_RSP) && i_ctx_rsp_valid
                        && ((op_r == OP_PICK) || (op_r == OP_RETX && !retx_head.piece.probe));
  assign o_slot_rd_slot = (op_r == OP_RETX) ? retx_head.slot : i_ctx_rsp_data.sched.slot;

  tsh_sched_retx u_retx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pending_push(state_r == S_DECIDE && dec_pending_push),
    .i_pending_data(piece_r),
    .o_pending_ready(pending_push_ready),
    .o_urgent_pending_ready(urgent_pending_push_ready),
    .i_probe_push(start_probe),
    .i_probe(i_piece),
    .o_probe_ready(rready_push_ready),
    .i_fetched_valid(i_fetched_valid),
    .i_fetched(i_fetched),
    .o_fetched_fire(fetched_retx_fire),
    .i_start(start_retx),
    .o_valid(retx_valid),
    .o_next_qp(retx_next_qp),
    .o_head(retx_head),
    .o_psn(retx_psn),
    .i_pop(state_r == S_DECIDE && op_r == OP_RETX && dec_retx_pop),
    .i_advance(state_r == S_DECIDE && dec_retx_advance),
    .i_advance_psn(job.start + PSN_W'(job.npkts))
  );

  tsh_sched_job u_job (
    .i_clk(i_clk),
    .i_cfg(i_cfg),
    .i_time(i_time),
    .i_op(op_r),
    .i_capture(state_r == S_RSP && i_ctx_rsp_valid),
    .i_ctx(i_ctx_rsp_data),
    .i_wqe(i_slot_rd_data),
    .i_retx_piece(retx_head.piece),
    .i_retx_psn(retx_psn),
    .i_piece_sq_idx(piece_r.sq_idx),
    .o_cap(cap),
    .o_job(job)
  );

  // Decision
  assign list_now = cap.sched.list;
  assign c_rts = cap.rts;
  assign c_has_work = cap.has_work;
  assign dec_paused = i_xoff[cap.prio];

  always_comb begin
    dec_mask = '0;
    dec_sched = cap.sched;
    dec_ext.deficit = DEFICIT_W'(cap.deficit);
    dec_push = PUSH_NONE;
    dec_job = 1'b0;
    dec_append = 1'b0;
    dec_arm = 1'b0;
    dec_slot_free = 1'b0;
    dec_slot_free_slot = cap.sched.slot;
    dec_fetch = 1'b0;
    dec_fetch_data.qp = qp_r;
    dec_fetch_data.addr = job.addr;
    dec_fetch_data.sq_idx = cap.sched.sq_ci;
    dec_fetch_data.retx = 1'b0;
    dec_fetch_data.urgent = 1'b0;
    dec_retx_pop = 1'b0;
    dec_retx_advance = 1'b0;
    dec_pending_push = 1'b0;

    // Job fields
    dec_job_data.qp = qp_r;
    dec_job_data.retx = (op_r == OP_RETX);
    dec_job_data.probe = 1'b0;
    dec_job_data.psn = job.start;
    dec_job_data.npkts = job.npkts;
    dec_job_data.wr_first = (job.sent == '0);
    dec_job_data.wr_opcode = job.wqe.opcode;
    dec_job_data.local_addr = job.local_addr;
    dec_job_data.remote_addr = job.remote_addr;
    dec_job_data.rkey = job.wqe.rkey;
    dec_job_data.imm = job.wqe.imm;
    dec_job_data.msg_length = job.wqe.length;
    dec_job_data.bytes_left = job.bytes_left;
    dec_job_data.sq_idx = (op_r == OP_RETX) ? retx_head.piece.sq_idx : cap.sched.sq_ci;
    dec_job_data.mtu = cap.mtu;
    dec_job_data.ipv6 = cap.ipv6;
    dec_job_data.prio = cap.prio;
    dec_job_data.path_idx = cap.path_idx;
    dec_job_data.route = cap.route;
    dec_job_data.sport = cap.sport;
    dec_job_data.dest_qp = cap.dest_qp;

    case (op_r)
      OP_WAKE: begin
        // A QP that left RTS while parked returns its slot here
        if (!c_rts && list_now == LIST_NONE && cap.sched.slot_valid) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.slot_valid = 1'b0;
          dec_sched.wr_active = 1'b0;
          dec_slot_free = 1'b1;
        end else if (c_rts && list_now == LIST_NONE && c_has_work) begin
          dec_mask = CTX_MASK_SCHED;
          // A QP with nothing outstanding starts from a bucket of one full
          // packet, so a stamp that the 12-bit time has wrapped past cannot
          // hand it a burst.
          if (cap.idle) begin
            dec_sched.tokens = job.need;
            dec_sched.token_time = cap.now;
            dec_sched.last_job_npkts = '0;
          end
          if (cap.sched.slot_valid) begin
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else begin
            dec_sched.list = LIST_FETCH;
            dec_push = PUSH_FETCH;
          end
        end
      end

      OP_FETCHED: begin
        dec_slot_free_slot = fetched_r.slot;
        if (fetched_r.status == ST_OK && c_rts && list_now == LIST_FETCH && !cap.sched.slot_valid
            && fetched_r.sq_idx == cap.sched.sq_ci) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.slot_valid = 1'b1;
          dec_sched.slot = fetched_r.slot;
          dec_sched.list = LIST_READY;
          dec_push = PUSH_READY;
        end else begin
          dec_slot_free = (fetched_r.status == ST_OK);
          if (list_now == LIST_FETCH) begin
            dec_mask = CTX_MASK_SCHED;
            dec_sched.list = LIST_NONE;
          end
        end
      end

      // A QP whose wheel slot came round arrives here with the wheel's list code
      OP_FETCH: begin
        if (list_now == LIST_FETCH || list_now == LIST_WHEEL) begin
          dec_mask = CTX_MASK_SCHED;
          if (!c_rts) begin
            dec_sched.list = LIST_NONE;
            dec_sched.slot_valid = 1'b0;
            dec_sched.wr_active = 1'b0;
            dec_slot_free = cap.sched.slot_valid;
          end else if (cap.sched.slot_valid) begin
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else if (c_has_work) begin
            dec_sched.list = LIST_FETCH;
            dec_fetch = 1'b1;
          end else begin
            dec_sched.list = LIST_NONE;
          end
        end
      end

      // A piece from before the QP's last migration is dropped, because the
      // migration resends everything from the acknowledged PSN.
      OP_PIECE: begin
        if (c_rts && (piece_r.path_idx == cap.path_idx)) begin
          dec_fetch = 1'b1;
          dec_fetch_data.sq_idx = piece_r.sq_idx;
          dec_fetch_data.retx = 1'b1;
          dec_fetch_data.urgent = piece_r.urgent;
          dec_pending_push = 1'b1;
        end
      end

      OP_RETX: begin
        dec_slot_free_slot = retx_head.slot;
        if (retx_head.piece.probe) begin
          dec_job_data.probe = 1'b1;
          dec_job_data.retx = 1'b0;
          dec_job_data.psn = cap.sched.next_psn;
          dec_job_data.npkts = 8'd1;
          dec_job_data.wr_first = 1'b0;
          dec_job_data.bytes_left = '0;
          dec_job_data.msg_length = '0;
          dec_job_data.sq_idx = '0;
          if (!c_rts) begin
            dec_retx_pop = 1'b1;
          end else if (!dec_paused) begin
            dec_job = 1'b1;
            dec_retx_pop = 1'b1;
          end
        end else if (!c_rts || job.retx_done || (retx_head.piece.path_idx != cap.path_idx)) begin
          dec_retx_pop = 1'b1;
          dec_slot_free = 1'b1;
        end else if (!dec_paused) begin
          dec_job = 1'b1;
          dec_mask = CTX_MASK_SCHED;
          dec_ext.deficit = (job.deficit_charged < DEFICIT_FLOOR) ? DEFICIT_W'(DEFICIT_FLOOR)
                                                              : DEFICIT_W'(job.deficit_charged);
          if (cap.paced) begin
            dec_sched.tokens = job.tokens_charged;
          end
          if (job.fits) begin
            dec_retx_pop = 1'b1;
            dec_slot_free = 1'b1;
          end else begin
            dec_retx_advance = 1'b1;
          end
        end
      end

      OP_PICK: begin
        if (list_now == LIST_READY) begin
          dec_mask = CTX_MASK_SCHED;
          if (!c_rts || !cap.sched.slot_valid) begin
            dec_sched.list = LIST_NONE;
            dec_sched.wr_active = 1'b0;
            dec_sched.slot_valid = 1'b0;
            dec_slot_free = cap.sched.slot_valid;
            dec_ext.deficit = '0;
          end else if (dec_paused) begin
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else if (!job.window_ok || (job.wqe.opcode == WR_WRITE_IMM && !cap.credit_ok)) begin
            // A blocked QP gives its WQE slot back, so blocked QPs cannot hold
            // every slot. sq_ci, wr_active, wr_psn and next_psn keep its place
            // in the WR, and the wake sends it to the fetch queue to read the
            // same WQE again.
            dec_sched.list = LIST_NONE;
            dec_sched.slot_valid = 1'b0;
            dec_slot_free = 1'b1;
            dec_arm = job.window_ok && cap.idle;
          end else if (cap.paced && job.tokens_short) begin
            // A parked QP gives its WQE slot back like a blocked one. A slot
            // held on the wheel could be the last one that a waiting fetch
            // needs, while the fetch blocks the wake queue that would return
            // it. Parking keeps token_time at the last job, so the refill is
            // rounded once per job. Only a stamp that the 12-bit elapsed time
            // could outrun is moved, and then the retransmit manager must
            // count the last job as old.
            dec_sched.list = LIST_WHEEL;
            dec_sched.slot_valid = 1'b0;
            dec_slot_free = 1'b1;
            dec_push = PUSH_WHEEL;
            if (job.park_fold) begin
              dec_sched.tokens = job.balance;
              dec_sched.token_time = cap.now;
              dec_sched.last_job_npkts = '0;
            end
          end else if (job.deficit_short) begin
            dec_ext.deficit = DEFICIT_W'(job.budget);
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else begin
            dec_job = 1'b1;
            dec_arm = cap.idle;
            dec_sched.next_psn = cap.sched.next_psn + PSN_W'(job.npkts);
            dec_sched.token_time = cap.now;
            dec_sched.last_job_npkts = job.npkts;
            if (cap.paced) begin
              dec_sched.tokens = job.tokens_left;
            end
            dec_ext.deficit = (job.deficit_left > DEFICIT_CARRY_MAX) ? DEFICIT_W'(DEFICIT_CARRY_MAX)
                                                                 : DEFICIT_W'(job.deficit_left);
            if (!cap.sched.wr_active) begin
              dec_append = 1'b1;
              dec_sched.wr_active = 1'b1;
              dec_sched.wr_psn = cap.sched.next_psn;
              if (job.wqe.opcode == WR_WRITE_IMM) begin
                dec_sched.imm_started = cap.sched.imm_started + RQ_CNT_W'(1);
              end
            end
            if (job.fits) begin
              dec_sched.wr_active = 1'b0;
              dec_sched.slot_valid = 1'b0;
              dec_sched.sq_ci = job.sq_ci_inc;
              dec_slot_free = 1'b1;
              if (job.more_work) begin
                dec_sched.list = LIST_FETCH;
                dec_push = PUSH_FETCH;
              end else begin
                dec_sched.list = LIST_NONE;
                dec_ext.deficit = '0;
              end
            end else begin
              dec_sched.list = LIST_READY;
              dec_push = PUSH_READY;
            end
          end
        end
      end

      default: begin
      end
    endcase
  end

  // Decision apply
  always_ff @(posedge i_clk) begin
    if (state_r == S_DECIDE) begin
      wr_mask_r <= dec_mask;
      wr_sched_r <= dec_sched;
      wr_ext_r <= dec_ext;
      push_r <= dec_push;
    end
  end

  // The write-back leaves straight from the decision to keep the lock short,
  // and from the registered copy if the cache does not take it at once.
  assign o_ctx_wr_valid = (state_r == S_CTX_WR) || (state_r == S_DECIDE && lock_r);

  always_comb begin
    o_ctx_wr.qp = qp_r;
    o_ctx_wr.data = '0;
    if (state_r == S_DECIDE) begin
      o_ctx_wr.mask = dec_mask;
      o_ctx_wr.data.sched = dec_sched;
      o_ctx_wr.data.sched_ext = dec_ext;
    end else begin
      o_ctx_wr.mask = wr_mask_r;
      o_ctx_wr.data.sched = wr_sched_r;
      o_ctx_wr.data.sched_ext = wr_ext_r;
    end
  end

  // Job, fetch, slot free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      urgent_fetch_valid_r <= 1'b0;
      retx_fetch_valid_r <= 1'b0;
      slot_free_valid_r <= 1'b0;
    end else begin
      if (state_r == S_DECIDE && dec_job) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec_fetch && !dec_fetch_data.retx) begin
        fetch_valid_r <= 1'b1;
      end else if (i_fetch_ready && !urgent_fetch_valid_r && !retx_fetch_valid_r) begin
        fetch_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec_fetch && dec_fetch_data.retx && !dec_fetch_data.urgent) begin
        retx_fetch_valid_r <= 1'b1;
      end else if (i_fetch_ready && !urgent_fetch_valid_r) begin
        retx_fetch_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec_fetch && dec_fetch_data.urgent) begin
        urgent_fetch_valid_r <= 1'b1;
      end else if (i_fetch_ready) begin
        urgent_fetch_valid_r <= 1'b0;
      end
      slot_free_valid_r <= (state_r == S_DECIDE) && dec_slot_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_DECIDE) begin
      if (dec_job) begin
        job_r <= dec_job_data;
      end
      if (dec_fetch && dec_fetch_data.urgent) begin
        urgent_fetch_r <= dec_fetch_data;
      end else if (dec_fetch && dec_fetch_data.retx) begin
        retx_fetch_r <= dec_fetch_data;
      end else if (dec_fetch) begin
        fetch_r <= dec_fetch_data;
      end
      slot_free_slot_r <= dec_slot_free_slot;
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  // Urgent, resend and new-data fetches have registers of their own and are
  // offered in that order, so the offer may change to a higher class before
  // it is taken. A resend fetch must never wait behind a new-data fetch: that
  // one can wait for a slot that only a pick frees, while picks can wait on
  // the arm queue and so on the retransmit manager, which waits for the
  // scheduler to take its pieces.
  assign o_fetch_valid = fetch_valid_r || retx_fetch_valid_r || urgent_fetch_valid_r;
  assign o_fetch = urgent_fetch_valid_r ? urgent_fetch_r : (retx_fetch_valid_r ? retx_fetch_r : fetch_r);
  assign o_slot_free_valid = slot_free_valid_r;
  assign o_slot_free_slot = slot_free_slot_r;

  // Append and arm queues, space reserved when the pick starts
  assign append_data.qp = qp_r;
  assign append_data.psn = cap.sched.next_psn;
  assign append_data.imm = (job.wqe.opcode == WR_WRITE_IMM);

  tsh_fifo #(
    .WIDTH($bits(append_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_append (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(state_r == S_DECIDE && dec_append),
    .o_push_ready(append_push_ready),
    .i_push_data(append_data),
    .o_pop_valid(o_append_valid),
    .i_pop_ready(i_append_ready),
    .o_pop_data(o_append),
    .o_count(append_count)
  );

  tsh_fifo #(
    .WIDTH(QP_W),
    .DEPTH(OUT_DEPTH)
  ) u_arm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(state_r == S_DECIDE && dec_arm),
    .o_push_ready(arm_push_ready),
    .i_push_data(qp_r),
    .o_pop_valid(o_arm_valid),
    .i_pop_ready(i_arm_ready),
    .o_pop_data(o_arm_qp),
    .o_count(arm_count)
  );

  assign o_cnt = '0;

  // Lock age
  logic [3:0] lock_age_r;
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_held_r <= 1'b0;
      lock_age_r <= '0;
    end else begin
      if (i_ctx_rsp_valid && lock_r) begin
        lock_held_r <= 1'b1;
        lock_age_r <= '0;
      end else if (o_ctx_wr_valid) begin
        lock_held_r <= 1'b0;
      end else if (lock_held_r) begin
        lock_age_r <= lock_age_r + 4'd1;
      end
    end
  end

`ifndef SYNTHESIS
  // Shadow membership of every QP, for the list check below
  logic [NUM_QP-1:0] linked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      if (start_pick) begin
        linked_r[ready_list_r.head] <= 1'b0;
      end
      if (start_fetch) begin
        linked_r[fetch_head] <= 1'b0;
      end
      if (state_r == S_PUSH && push_r != PUSH_NONE) begin
        linked_r[qp_r] <= 1'b1;
      end
    end
  end

  a_one_list : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_PUSH && push_r != PUSH_NONE) |-> !linked_r[qp_r]);

  a_popped_linked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (start_pick |-> linked_r[ready_list_r.head]) and (start_fetch |-> linked_r[fetch_head]));
`endif

  a_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec_job && op_r == OP_PICK)
    |-> ((cap.win_used + PSN_W'(job.npkts)) <= PSN_W'(WINDOW)));

  a_no_paused_job : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec_job) |-> !i_xoff[dec_job_data.prio]);

  a_job_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec_job) |-> (dec_job_data.npkts != '0));

  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_held_r |-> (lock_age_r < 4'(LOCK_CYCLES)));

  a_ctx_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_job_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_ready) |=> (o_job_valid && $stable(o_job)));

  a_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fetch_valid && !i_fetch_ready) |=> (o_fetch_valid && ($stable(o_fetch) || o_fetch.retx)));

  a_retx_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retx_fetch_valid_r && !i_fetch_ready) |=> (retx_fetch_valid_r && $stable(retx_fetch_r)));

  a_urgent_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_fetch_valid_r && !i_fetch_ready) |=> (urgent_fetch_valid_r && $stable(urgent_fetch_r)));

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_splice, start_fetched, start_retx, start_piece, start_probe, start_wake,
              start_ack_wake, start_fetch, start_pick}));

  a_out_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(append_count) <= OUT_DEPTH) && (int'(arm_count) <= OUT_DEPTH));

endmodule
