// Scheduler. QPs wait in one of three kinds of list threaded through a single
// link RAM: the fetch queue (no WQE slot yet), the DRR ready list and the
// buckets of the pacing wheel; the context's list field says which, so a stale
// link is skipped when reached. One sequencer serves wakes, fetch results,
// fetches, picks and retransmit pieces, each under its own context access, and
// a pick or a resend runs through a four-stage pipeline that sizes the job by
// deficit, tokens and window before the context is written back.
module tsh_sched
  import tsh_pkg::*;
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

  // List membership codes of ctx.sched.list
  localparam logic [1:0] LIST_NONE = 2'd0;
  localparam logic [1:0] LIST_FETCH = 2'd1;
  localparam logic [1:0] LIST_READY = 2'd2;
  localparam logic [1:0] LIST_WHEEL = 2'd3;

  localparam int RETX_DEPTH = WQE_SLOTS_RETX;
  localparam int URGENT_DEPTH = 4;
  localparam int OUT_DEPTH = 2;
  localparam int JOB_STAGES = 4;
  localparam int CTRL_STAGES = 2;
  localparam int LOCK_CYCLES = 8;
  localparam logic [15:0] RATE_FULL = 16'hFFFF;
  localparam int LEN_PKTS_W = 22;
  localparam int WHEEL_SLOTS = 256;
  localparam int TICKS_PER_SLOT = 4;
  localparam int WHEEL_W = $clog2(WHEEL_SLOTS);
  localparam int BUDGET_W = DEFICIT_W + 3;
  localparam logic signed [BUDGET_W-1:0] DEFICIT_CARRY_MAX = 7;
  localparam logic signed [BUDGET_W-1:0] DEFICIT_FLOOR = -128;
  localparam logic [TOKEN_W-1:0] TOKENS_PER_KB = 14'd168;
  localparam logic [WHEEL_W-1:0] WAKE_SLOTS_MAX = 8'd254;

  typedef logic [LEN_PKTS_W-1:0] pkts_t;
  typedef logic signed [BUDGET_W-1:0] budget_t;

  typedef enum logic [2:0] {
    OP_WAKE,
    OP_FETCHED,
    OP_FETCH,
    OP_PICK,
    OP_PIECE,
    OP_RETX
  } op_e;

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

  // Retransmit piece waiting for its WQE, then for its jobs
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic probe;
    logic urgent;
    logic [PATH_W-1:0] path_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [PSN_W-1:0] wr_psn;
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] psn_end;
  } retx_entry_t;

  typedef struct packed {
    retx_entry_t piece;
    logic [SLOT_W-1:0] slot;
  } retx_ready_t;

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

  // Context capture
  logic c_rts;
  ctx_sched_t c_sched;
  logic [SQ_IDX_W-1:0] c_sq_pi;
  logic [PSN_W-1:0] c_acked;
  logic [15:0] c_rate;
  logic [PATH_W-1:0] c_path_idx;
  mtu_e c_mtu;
  logic c_ipv6;
  logic [2:0] c_prio;
  logic [15:0] c_dest_qp;
  logic [ROUTE_W-1:0] c_route;
  logic [15:0] c_sport;
  logic [35:0] c_sq_base;
  logic [3:0] c_sq_log_size;
  logic [PSN_W-1:0] c_win_used;
  logic [11:0] c_elapsed;
  logic c_credit_ok;
  logic c_idle;
  logic c_has_work;
  logic c_retx_behind;
  logic c_paced;
  logic [11:0] c_now;
  budget_t c_deficit;

  // Job pipeline
  wqe_t j_wqe_r;
  pkts_t j_floor_r;
  logic j_rem_r;
  logic [PSN_W-1:0] j_start_r;
  logic [PSN_W-1:0] j_base_r;
  logic j_window_ok_r;
  logic [8:0] j_room_r;
  logic [27:0] j_refill_prod_r;
  budget_t j_budget_r;
  logic [12:0] j_last_len_r;
  logic [3:0] j_rate_exp_r;
  logic [12:0] j_cap_r;
  logic [7:0] j_quantum_pkts_r;
  logic [7:0] j_lim_room_r;
  logic j_deficit_short_r;
  logic [6:0] j_rate_index_r;
  logic [9:0] j_last_tokens_r;
  logic [3:0] j_last_units_r;
  logic [TOKEN_W-1:0] j_balance_r;
  logic [9:0] j_recip_r;
  logic [9:0] j_shortfall_r;
  logic [15:0] j_token_bytes_r;
  logic [19:0] j_wake_prod_r;
  logic [15:0] j_token_charge_r;
  logic [BUDGET_W-1:0] j_unit_charge_r;
  logic [WHEEL_W-1:0] j_wake_slots_r;
  logic j_tokens_short_r;
  logic [15:0] j_local_hi_inc_r;
  logic [31:0] j_remote_hi_inc_r;
  logic [SQ_IDX_W-1:0] j_sq_ci_inc_r;
  logic [SQ_IDX_W-1:0] j_ring_idx_r;
  pkts_t j_total_r;
  logic [PSN_W-1:0] j_sent_r;
  logic [PSN_W-1:0] j_retx_avail_r;
  logic j_retx_done_r;
  logic j_more_work_r;
  logic [ADDR_W-1:0] j_addr_r;
  pkts_t j_left_r;
  logic [LEN_W-1:0] j_offset_r;
  logic j_fits_r;
  logic [7:0] j_count_r;
  logic [LEN_W-1:0] j_bytes_left_r;
  logic [32:0] j_local_lo_r;
  logic [32:0] j_remote_lo_r;
  logic [7:0] npkts;
  logic [15:0] local_hi;
  logic [31:0] remote_hi;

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

  // Retransmit queues
  logic pending_push_ready;
  logic pending_valid;
  retx_entry_t pending_head;
  logic urgent_pending_push_ready;
  logic urgent_pending_valid;
  retx_entry_t urgent_pending_head;
  logic [$clog2(URGENT_DEPTH+1)-1:0] urgent_pending_count;
  retx_entry_t fetched_piece;
  logic [$clog2(RETX_DEPTH+1)-1:0] pending_count;
  logic rready_push;
  logic rready_push_ready;
  retx_ready_t rready_push_data;
  logic rready_valid;
  retx_ready_t rready_head;
  logic [$clog2(RETX_DEPTH+1)-1:0] rready_count;
  logic retx_cur_valid_r;
  logic [PSN_W-1:0] retx_cur_psn_r;
  logic [PSN_W-1:0] retx_psn;

  // Urgent queue: first quantum of a migration resend, served first
  logic urgent_push;
  logic urgent_push_ready;
  logic urgent_valid;
  retx_ready_t urgent_head;
  logic [$clog2(URGENT_DEPTH+1)-1:0] urgent_count;
  logic urgent_cur_valid_r;
  logic [PSN_W-1:0] urgent_cur_psn_r;
  logic use_urgent_r;
  retx_ready_t retx_head;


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
  assign fetched_retx_fire = i_fetched_valid && i_fetched.retx
                          && (i_fetched.urgent ? (urgent_pending_valid && urgent_push_ready)
                                               : (pending_valid && rready_push_ready));
  assign fetched_piece = i_fetched.urgent ? urgent_pending_head : pending_head;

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
      end else if (work_enable && (urgent_valid || rready_valid) && !job_valid_r && !retx_paused_r) begin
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
      use_urgent_r <= 1'b0;
      run_r <= 1'b0;
    end else begin
      if (start_retx) begin
        use_urgent_r <= urgent_valid;
      end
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
      qp_r <= urgent_valid ? urgent_head.piece.qp : rready_head.piece.qp;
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

  assign park_slot = wheel_now + j_wake_slots_r;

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

  assign retx_head = use_urgent_r ? urgent_head : rready_head;

  always_comb begin
    if (use_urgent_r) begin
      retx_psn = urgent_cur_valid_r ? urgent_cur_psn_r : urgent_head.piece.psn;
    end else begin
      retx_psn = retx_cur_valid_r ? retx_cur_psn_r : rready_head.piece.psn;
    end
  end

  // Stage 0: context capture
  always_ff @(posedge i_clk) begin
    if (state_r == S_RSP && i_ctx_rsp_valid) begin
      c_rts <= (i_ctx_rsp_data.db.state == QPS_RTS);
      c_sched <= i_ctx_rsp_data.sched;
      c_sq_pi <= i_ctx_rsp_data.db.sq_pi;
      c_acked <= i_ctx_rsp_data.retx.acked_psn;
      c_rate <= i_ctx_rsp_data.path.rate;
      c_path_idx <= i_ctx_rsp_data.path.path_idx;
      c_mtu <= i_ctx_rsp_data.cfg.mtu;
      c_ipv6 <= i_ctx_rsp_data.cfg.ipv6;
      c_prio <= i_ctx_rsp_data.cfg.prio;
      c_dest_qp <= i_ctx_rsp_data.cfg.dest_qp;
      c_route <= i_ctx_rsp_data.cfg.paths[i_ctx_rsp_data.path.path_idx].route;
      c_sport <= i_ctx_rsp_data.cfg.paths[i_ctx_rsp_data.path.path_idx].sport;
      c_sq_base <= i_ctx_rsp_data.cfg.sq_base;
      c_sq_log_size <= i_ctx_rsp_data.cfg.sq_log_size;
      c_win_used <= i_ctx_rsp_data.sched.next_psn - i_ctx_rsp_data.retx.acked_psn;
      c_elapsed <= i_time[11:0] - i_ctx_rsp_data.sched.token_time;
      c_now <= i_time[11:0];
      c_credit_ok <= i_ctx_rsp_data.sched.wr_active
                  || (i_ctx_rsp_data.sched.imm_started - i_ctx_rsp_data.retx.credit_limit) >= 12'h800;
      c_idle <= (i_ctx_rsp_data.sched.next_psn == i_ctx_rsp_data.retx.acked_psn);
      c_has_work <= i_ctx_rsp_data.sched.wr_active
                 || (i_ctx_rsp_data.sched.sq_ci != i_ctx_rsp_data.db.sq_pi);
      c_retx_behind <= psn_lt(retx_psn, i_ctx_rsp_data.retx.acked_psn);
      c_paced <= (i_ctx_rsp_data.path.rate != RATE_FULL);
      c_deficit <= budget_t'(signed'(i_ctx_rsp_data.sched_ext.deficit));
    end
  end

  // Stage 1: WQE in, first subtractions done, refill product alone in its stage
  logic [SQ_IDX_W-1:0] ring_mask;
  logic [SQ_IDX_W-1:0] ring_src;
  logic [LEN_W-1:0] len_low_mask;
  logic [LEN_W-1:0] len_low;
  logic [3:0] rate_exp;

  assign ring_mask = SQ_IDX_W'((17'd1 << c_sq_log_size) - 17'd1);
  assign ring_src = (op_r == OP_PIECE) ? piece_r.sq_idx : c_sched.sq_ci;
  assign len_low_mask = LEN_W'((33'd1 << (10 + int'(c_mtu))) - 33'd1);
  assign len_low = i_slot_rd_data.length & len_low_mask;

  always_comb begin
    rate_exp = '0;
    for (int b = 0; b < 16; b++) begin
      if (c_rate[b]) rate_exp = 4'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    j_wqe_r <= i_slot_rd_data;
    j_floor_r <= pkts_t'(i_slot_rd_data.length >> (10 + int'(c_mtu)));
    j_rem_r <= (len_low != '0) || (i_slot_rd_data.length == '0);
    if (len_low != '0) begin
      j_last_len_r <= 13'(len_low);
    end else begin
      j_last_len_r <= (i_slot_rd_data.length == '0) ? 13'd0 : (13'd1024 << c_mtu);
    end
    if (op_r == OP_PICK) begin
      j_start_r <= c_sched.next_psn;
      j_base_r <= c_sched.wr_active ? c_sched.wr_psn : c_sched.next_psn;
    end else begin
      j_start_r <= c_retx_behind ? c_acked : retx_psn;
      j_base_r <= retx_head.piece.wr_psn;
    end
    j_window_ok_r <= (c_win_used[PSN_W-1:8] == '0);
    j_room_r <= 9'd256 - {1'b0, c_win_used[7:0]};
    j_refill_prod_r <= c_rate * c_elapsed;
    j_budget_r <= c_deficit + budget_t'({1'b0, i_cfg.drr_quantum[16:9]});
    j_quantum_pkts_r <= 8'(i_cfg.drr_quantum >> (10 + int'(c_mtu)));
    j_cap_r <= 13'd1344 + (i_cfg.pace_200g ? 13'(c_rate >> 4) : 13'(c_rate >> 5));
    j_rate_exp_r <= rate_exp;
    j_sq_ci_inc_r <= c_sched.sq_ci + SQ_IDX_W'(1);
    j_local_hi_inc_r <= i_slot_rd_data.local_addr[47:32] + 16'd1;
    j_remote_hi_inc_r <= i_slot_rd_data.remote_addr[63:32] + 32'd1;
    j_ring_idx_r <= ring_src & ring_mask;
  end

  // Stage 2: token balance, packets the deficit covers
  logic [20:0] refill;
  logic [TOKEN_W:0] balance_sum;
  logic [7:0] deficit_pkts;
  logic [7:0] lim_room;

  assign refill = i_cfg.pace_200g ? j_refill_prod_r[27:7] : {1'b0, j_refill_prod_r[27:8]};
  assign balance_sum = {1'b0, c_sched.tokens}
                     + ((refill[20:TOKEN_W] != '0) ? {1'b0, {TOKEN_W{1'b1}}} : {1'b0, refill[TOKEN_W-1:0]});

  always_comb begin
    if (j_budget_r <= 0) begin
      deficit_pkts = '0;
    end else begin
      deficit_pkts = 8'(j_budget_r[BUDGET_W-2:0] >> (1 + int'(c_mtu)));
    end
    if (op_r != OP_PICK) begin
      lim_room = j_quantum_pkts_r;
    end else if (j_room_r < {1'b0, deficit_pkts}) begin
      lim_room = j_room_r[7:0];
    end else begin
      lim_room = deficit_pkts;
    end
  end

  always_ff @(posedge i_clk) begin
    j_total_r <= j_floor_r + pkts_t'(j_rem_r);
    j_sent_r <= j_start_r - j_base_r;
    j_retx_avail_r <= retx_head.piece.psn_end - j_start_r;
    j_retx_done_r <= !psn_lt(j_start_r, retx_head.piece.psn_end);
    j_balance_r <= (balance_sum > (TOKEN_W + 1)'(j_cap_r)) ? TOKEN_W'(j_cap_r) : balance_sum[TOKEN_W-1:0];
    j_deficit_short_r <= (deficit_pkts == '0);
    j_lim_room_r <= lim_room;
    j_rate_index_r <= 7'((c_rate << (4'd15 - j_rate_exp_r)) >> 8);
    j_last_tokens_r <= 10'((17'(j_last_len_r) * 17'd21 + 17'd127) >> 7);
    j_last_units_r <= 4'((j_last_len_r + 13'(DEFICIT_BYTES - 1)) >> 9);
    j_more_work_r <= (j_sq_ci_inc_r != c_sq_pi);
    j_addr_r <= {c_sq_base + 36'(j_ring_idx_r[SQ_IDX_W-1:6]), j_ring_idx_r[5:0], 6'b0};
  end

  // Stage 3: bytes the tokens cover, product alone in its stage
  logic [TOKEN_W-1:0] need;
  logic [9:0] recip;

  assign need = (TOKENS_PER_KB << c_mtu) + TOKEN_W'(1);

  tsh_sched_recip u_recip (
    .i_index(j_rate_index_r),
    .o_value(recip)
  );

  always_ff @(posedge i_clk) begin
    j_left_r <= j_total_r - j_sent_r[LEN_PKTS_W-1:0];
    j_offset_r <= LEN_W'(j_sent_r) << (10 + int'(c_mtu));
    j_token_bytes_r <= 16'((24'(j_balance_r) * 24'd195) >> 5);
    j_tokens_short_r <= (j_balance_r < need);
    j_shortfall_r <= 10'(need - j_balance_r);
    j_recip_r <= recip;
  end

  // Stage 4: packet count and its charges, wake product alone in its stage.
  // A packet that ends its WR is charged its own bytes, every other one a full
  // MTU. A count cut short of the WR's end never holds its last packet, so
  // both charges are formed at once and the fit picks one.
  logic [PSN_W-1:0] avail;
  logic [7:0] token_pkts;
  logic [7:0] lim_tokens;
  logic fits;
  logic avail_last;
  logic [7:0] avail_full;
  logic [BUDGET_W-1:0] units_fit;
  logic [BUDGET_W-1:0] units_cut;
  logic [15:0] tokens_fit;
  logic [15:0] tokens_cut;

  assign avail = (op_r == OP_RETX) ? j_retx_avail_r : PSN_W'(j_left_r);
  assign token_pkts = 8'(j_token_bytes_r >> (10 + int'(c_mtu)));
  assign lim_tokens = (c_paced && op_r == OP_PICK && token_pkts < j_lim_room_r) ? token_pkts : j_lim_room_r;
  assign fits = (avail[PSN_W-1:8] == '0) && (avail[7:0] <= lim_tokens);
  assign avail_last = (j_left_r == pkts_t'(avail));
  assign avail_full = avail[7:0] - 8'(avail_last);
  assign units_fit = (BUDGET_W'(avail_full) << (1 + int'(c_mtu))) + (avail_last ? BUDGET_W'(j_last_units_r) : '0);
  assign units_cut = BUDGET_W'(lim_tokens) << (1 + int'(c_mtu));
  assign tokens_fit = (((16'(avail_full) << 7) + (16'(avail_full) << 5) + (16'(avail_full) << 3)) << c_mtu)
                    + (avail_last ? 16'(j_last_tokens_r) : '0);
  assign tokens_cut = ((16'(lim_tokens) << 7) + (16'(lim_tokens) << 5) + (16'(lim_tokens) << 3)) << c_mtu;

  always_ff @(posedge i_clk) begin
    j_fits_r <= fits;
    j_count_r <= fits ? avail[7:0] : lim_tokens;
    j_unit_charge_r <= fits ? units_fit : units_cut;
    j_token_charge_r <= fits ? tokens_fit : tokens_cut;
    j_wake_prod_r <= j_shortfall_r * j_recip_r;
    j_bytes_left_r <= j_wqe_r.length - j_offset_r;
    j_local_lo_r <= {1'b0, j_wqe_r.local_addr[31:0]} + {1'b0, j_offset_r};
    j_remote_lo_r <= {1'b0, j_wqe_r.remote_addr[31:0]} + {1'b0, j_offset_r};
  end

  // Stage 5: the wake slot, needed only when the QP is pushed after the
  // write-back
  logic [19:0] wake_slots;

  assign wake_slots = j_wake_prod_r >> ({1'b0, j_rate_exp_r} + (i_cfg.pace_200g ? 5'd4 : 5'd3));

  always_ff @(posedge i_clk) begin
    if (c_rate == '0 || wake_slots >= 20'(WAKE_SLOTS_MAX)) begin
      j_wake_slots_r <= WAKE_SLOTS_MAX + WHEEL_W'(1);
    end else begin
      j_wake_slots_r <= WHEEL_W'(wake_slots) + WHEEL_W'(1);
    end
  end

  // Stage 4 results used directly; the high address halves pick their carry
  assign npkts = j_count_r;
  assign local_hi = j_local_lo_r[32] ? j_local_hi_inc_r : j_wqe_r.local_addr[47:32];
  assign remote_hi = j_remote_lo_r[32] ? j_remote_hi_inc_r : j_wqe_r.remote_addr[63:32];

  // Decision
  logic [1:0] list_now;
  budget_t deficit_left;
  budget_t deficit_charged;
  logic [TOKEN_W-1:0] tokens_left;
  logic [TOKEN_W-1:0] tokens_charged;
  logic park_fold;

  assign deficit_left = j_budget_r - budget_t'(j_unit_charge_r);
  assign deficit_charged = c_deficit - budget_t'(j_unit_charge_r);
  assign tokens_left = j_balance_r - TOKEN_W'(j_token_charge_r);
  assign tokens_charged = (16'(c_sched.tokens) > j_token_charge_r) ? c_sched.tokens - TOKEN_W'(j_token_charge_r) : '0;
  assign park_fold = (c_elapsed[11:10] != 2'b00);
  assign list_now = c_sched.list;
  assign dec_paused = i_xoff[c_prio];

  always_comb begin
    dec_mask = '0;
    dec_sched = c_sched;
    dec_ext.deficit = DEFICIT_W'(c_deficit);
    dec_push = PUSH_NONE;
    dec_job = 1'b0;
    dec_append = 1'b0;
    dec_arm = 1'b0;
    dec_slot_free = 1'b0;
    dec_slot_free_slot = c_sched.slot;
    dec_fetch = 1'b0;
    dec_fetch_data.qp = qp_r;
    dec_fetch_data.addr = j_addr_r;
    dec_fetch_data.sq_idx = c_sched.sq_ci;
    dec_fetch_data.retx = 1'b0;
    dec_fetch_data.urgent = 1'b0;
    dec_retx_pop = 1'b0;
    dec_retx_advance = 1'b0;
    dec_pending_push = 1'b0;

    // Job fields
    dec_job_data.qp = qp_r;
    dec_job_data.retx = (op_r == OP_RETX);
    dec_job_data.probe = 1'b0;
    dec_job_data.psn = j_start_r;
    dec_job_data.npkts = npkts;
    dec_job_data.wr_first = (j_sent_r == '0);
    dec_job_data.wr_opcode = j_wqe_r.opcode;
    dec_job_data.local_addr = {local_hi, j_local_lo_r[31:0]};
    dec_job_data.remote_addr = {remote_hi, j_remote_lo_r[31:0]};
    dec_job_data.rkey = j_wqe_r.rkey;
    dec_job_data.imm = j_wqe_r.imm;
    dec_job_data.msg_length = j_wqe_r.length;
    dec_job_data.bytes_left = j_bytes_left_r;
    dec_job_data.sq_idx = (op_r == OP_RETX) ? retx_head.piece.sq_idx : c_sched.sq_ci;
    dec_job_data.mtu = c_mtu;
    dec_job_data.ipv6 = c_ipv6;
    dec_job_data.prio = c_prio;
    dec_job_data.path_idx = c_path_idx;
    dec_job_data.route = c_route;
    dec_job_data.sport = c_sport;
    dec_job_data.dest_qp = c_dest_qp;

    case (op_r)
      OP_WAKE: begin
        // A QP that left RTS while parked returns its slot here
        if (!c_rts && list_now == LIST_NONE && c_sched.slot_valid) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.slot_valid = 1'b0;
          dec_sched.wr_active = 1'b0;
          dec_slot_free = 1'b1;
        end else if (c_rts && list_now == LIST_NONE && c_has_work) begin
          dec_mask = CTX_MASK_SCHED;
          // A QP with nothing outstanding starts from a bucket of one full
          // packet, so a stamp that the 12-bit time has wrapped past cannot
          // hand it a burst.
          if (c_idle) begin
            dec_sched.tokens = need;
            dec_sched.token_time = c_now;
            dec_sched.last_job_npkts = '0;
          end
          if (c_sched.slot_valid) begin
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
        if (fetched_r.status == ST_OK && c_rts && list_now == LIST_FETCH && !c_sched.slot_valid
            && fetched_r.sq_idx == c_sched.sq_ci) begin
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
            dec_slot_free = c_sched.slot_valid;
          end else if (c_sched.slot_valid) begin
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
        if (c_rts && (piece_r.path_idx == c_path_idx)) begin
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
          dec_job_data.psn = c_sched.next_psn;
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
        end else if (!c_rts || j_retx_done_r || (retx_head.piece.path_idx != c_path_idx)) begin
          dec_retx_pop = 1'b1;
          dec_slot_free = 1'b1;
        end else if (!dec_paused) begin
          dec_job = 1'b1;
          dec_mask = CTX_MASK_SCHED;
          dec_ext.deficit = (deficit_charged < DEFICIT_FLOOR) ? DEFICIT_W'(DEFICIT_FLOOR)
                                                              : DEFICIT_W'(deficit_charged);
          if (c_paced) begin
            dec_sched.tokens = tokens_charged;
          end
          if (j_fits_r) begin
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
          if (!c_rts || !c_sched.slot_valid) begin
            dec_sched.list = LIST_NONE;
            dec_sched.wr_active = 1'b0;
            dec_sched.slot_valid = 1'b0;
            dec_slot_free = c_sched.slot_valid;
            dec_ext.deficit = '0;
          end else if (dec_paused) begin
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else if (!j_window_ok_r || (j_wqe_r.opcode == WR_WRITE_IMM && !c_credit_ok)) begin
            // A blocked QP gives its WQE slot back, so blocked QPs cannot hold
            // every slot. sq_ci, wr_active, wr_psn and next_psn keep its place
            // in the WR, and the wake sends it to the fetch queue to read the
            // same WQE again.
            dec_sched.list = LIST_NONE;
            dec_sched.slot_valid = 1'b0;
            dec_slot_free = 1'b1;
            dec_arm = j_window_ok_r && c_idle;
          end else if (c_paced && j_tokens_short_r) begin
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
            if (park_fold) begin
              dec_sched.tokens = j_balance_r;
              dec_sched.token_time = c_now;
              dec_sched.last_job_npkts = '0;
            end
          end else if (j_deficit_short_r) begin
            dec_ext.deficit = DEFICIT_W'(j_budget_r);
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
          end else begin
            dec_job = 1'b1;
            dec_arm = c_idle;
            dec_sched.next_psn = c_sched.next_psn + PSN_W'(npkts);
            dec_sched.token_time = c_now;
            dec_sched.last_job_npkts = npkts;
            if (c_paced) begin
              dec_sched.tokens = tokens_left;
            end
            dec_ext.deficit = (deficit_left > DEFICIT_CARRY_MAX) ? DEFICIT_W'(DEFICIT_CARRY_MAX)
                                                                 : DEFICIT_W'(deficit_left);
            if (!c_sched.wr_active) begin
              dec_append = 1'b1;
              dec_sched.wr_active = 1'b1;
              dec_sched.wr_psn = c_sched.next_psn;
              if (j_wqe_r.opcode == WR_WRITE_IMM) begin
                dec_sched.imm_started = c_sched.imm_started + RQ_CNT_W'(1);
              end
            end
            if (j_fits_r) begin
              dec_sched.wr_active = 1'b0;
              dec_sched.slot_valid = 1'b0;
              dec_sched.sq_ci = j_sq_ci_inc_r;
              dec_slot_free = 1'b1;
              if (j_more_work_r) begin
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
      retx_cur_valid_r <= 1'b0;
      urgent_cur_valid_r <= 1'b0;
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
      if (state_r == S_DECIDE && (dec_retx_pop || dec_retx_advance)) begin
        if (use_urgent_r) begin
          urgent_cur_valid_r <= dec_retx_advance;
        end else begin
          retx_cur_valid_r <= dec_retx_advance;
        end
      end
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
      if (dec_retx_advance && use_urgent_r) begin
        urgent_cur_psn_r <= j_start_r + PSN_W'(npkts);
      end else if (dec_retx_advance) begin
        retx_cur_psn_r <= j_start_r + PSN_W'(npkts);
      end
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
  assign append_data.psn = c_sched.next_psn;
  assign append_data.imm = (j_wqe_r.opcode == WR_WRITE_IMM);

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

  // Retransmit pieces: waiting for the WQE, then ready for jobs
  tsh_fifo #(
    .WIDTH($bits(retx_entry_t)),
    .DEPTH(RETX_DEPTH)
  ) u_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(state_r == S_DECIDE && dec_pending_push && !piece_r.urgent),
    .o_push_ready(pending_push_ready),
    .i_push_data(piece_r),
    .o_pop_valid(pending_valid),
    .i_pop_ready(fetched_retx_fire && !i_fetched.urgent),
    .o_pop_data(pending_head),
    .o_count(pending_count)
  );

  tsh_fifo #(
    .WIDTH($bits(retx_entry_t)),
    .DEPTH(URGENT_DEPTH)
  ) u_urgent_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(state_r == S_DECIDE && dec_pending_push && piece_r.urgent),
    .o_push_ready(urgent_pending_push_ready),
    .i_push_data(piece_r),
    .o_pop_valid(urgent_pending_valid),
    .i_pop_ready(fetched_retx_fire && i_fetched.urgent),
    .o_pop_data(urgent_pending_head),
    .o_count(urgent_pending_count)
  );

  always_comb begin
    rready_push = 1'b0;
    urgent_push = 1'b0;
    rready_push_data = '0;
    if (fetched_retx_fire) begin
      rready_push = (i_fetched.status == ST_OK) && !i_fetched.urgent;
      urgent_push = (i_fetched.status == ST_OK) && i_fetched.urgent;
      rready_push_data.piece = fetched_piece;
      rready_push_data.slot = i_fetched.slot;
    end else if (start_probe) begin
      rready_push = 1'b1;
      rready_push_data.piece.qp = i_piece.qp;
      rready_push_data.piece.probe = 1'b1;
      rready_push_data.piece.psn = i_piece.psn;
      rready_push_data.piece.psn_end = i_piece.psn + PSN_W'(1);
    end
  end

  tsh_fifo #(
    .WIDTH($bits(retx_ready_t)),
    .DEPTH(RETX_DEPTH)
  ) u_retx_ready (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(rready_push),
    .o_push_ready(rready_push_ready),
    .i_push_data(rready_push_data),
    .o_pop_valid(rready_valid),
    .i_pop_ready(state_r == S_DECIDE && op_r == OP_RETX && dec_retx_pop && !use_urgent_r),
    .o_pop_data(rready_head),
    .o_count(rready_count)
  );

  tsh_fifo #(
    .WIDTH($bits(retx_ready_t)),
    .DEPTH(URGENT_DEPTH)
  ) u_retx_urgent (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(urgent_push),
    .o_push_ready(urgent_push_ready),
    .i_push_data(rready_push_data),
    .o_pop_valid(urgent_valid),
    .i_pop_ready(state_r == S_DECIDE && op_r == OP_RETX && dec_retx_pop && use_urgent_r),
    .o_pop_data(urgent_head),
    .o_count(urgent_count)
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
    |-> ((c_win_used + PSN_W'(npkts)) <= PSN_W'(WINDOW)));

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

  a_fetched_retx_matched : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fetched_valid && i_fetched.retx) |-> (i_fetched.urgent ? urgent_pending_valid : pending_valid));

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_splice, start_fetched, start_retx, start_piece, start_probe, start_wake,
              start_ack_wake, start_fetch, start_pick}));

  a_retx_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(pending_count) + int'(rready_count) + int'(urgent_count) + int'(urgent_pending_count)
     <= 2 * RETX_DEPTH + 2 * URGENT_DEPTH)
    && (int'(append_count) <= OUT_DEPTH) && (int'(arm_count) <= OUT_DEPTH));

endmodule
