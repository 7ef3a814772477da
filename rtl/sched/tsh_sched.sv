// Scheduler. QPs wait in lists threaded through one link RAM: the fetch queue
// (no WQE slot yet), the DRR ready list, the buckets of the pacing wheel and
// the wake queue; the context's list field says which, so a stale link is
// skipped when reached. One sequencer serves wheel slots, fetch results,
// resends, picks, flushes, pending wakes and fetches, each under its own
// context access, and applies each op's decision to the lists, the read-ahead
// chains, the deficit RAM and the outputs.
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
  output logic              o_aside_valid,
  input  logic              i_aside_ready,
  output loss_range_t       o_aside,
  output logic              o_aside_drop,
  input  logic [QP_W-1:0]   i_aside_query_qp,
  output logic              o_aside_query_hit,

  output logic              o_fetch_valid,
  input  logic              i_fetch_ready,
  output fetch_req_t        o_fetch,

  input  logic              i_fetched_valid,
  output logic              o_fetched_ready,
  input  fetch_done_t       i_fetched,
  input  logic              i_ahead_room,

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
  localparam int JOB_STAGES = 5;
  localparam int CTRL_STAGES = 2;
  localparam int LOCK_CYCLES = 8;
  localparam int PARK_STAGES = 3;
  localparam int DEFICIT_LO_W = DEFICIT_W - DEFICIT_HI_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_REQ,
    S_RSP,
    S_STAGE,
    S_DECIDE,
    S_CTX_WR,
    S_PUSH
  } state_e;

  // Lists
  logic ready_nonempty;
  logic [QP_W-1:0] ready_head;
  logic fetch_nonempty;
  logic [QP_W-1:0] fetch_head;
  logic wheel_due;
  logic sweep;
  logic push_go;

  // Sequencer
  state_e state_r;
  state_e state_nxt;
  op_e op_r;
  logic [QP_W-1:0] qp_r;
  logic lock_r;
  logic [2:0] stage_r;
  logic [1:0] post_r;
  logic pick_turn_r;
  logic retx_paused_r;
  logic run_r;
  logic [NUM_PRIO-1:0] xoff_r;
  logic ahead_room_r;

  // Op starts
  logic start_splice;
  logic start_fetched;
  logic start_retx;
  logic start_piece;
  logic start_probe;
  logic start_wake;
  logic start_flush;
  logic start_fetch;
  logic start_pick;
  logic work_enable;
  logic can_pick;
  logic can_fetch;
  logic fetched_retx_fire;
  logic wake_valid;
  logic [QP_W-1:0] wake_qp;

  // Retransmit piece input
  logic piece_in_ready;
  logic urgent_skid_ready;
  logic ordinary_skid_ready;
  logic urgent_piece_valid;
  retx_piece_t urgent_piece;
  logic ordinary_piece_valid;
  retx_piece_t ordinary_piece;
  logic piece_valid;
  retx_piece_t piece;
  logic piece_take;

  // Fetch result input
  logic fetched_held_r;
  fetch_done_t fetched_held_data_r;
  logic fetched_valid;
  fetch_done_t fetched;
  logic fetched_take;

  // Slot read
  logic slot_rd_valid_r;
  logic [SLOT_W-1:0] slot_rd_slot_r;

  // Flush input
  logic flush_in_ready;
  logic flush_valid;
  logic [QP_W-1:0] flush_qp;

  // Captured request
  retx_entry_t piece_r;

  // Context capture, job pipeline, chain and decision
  sched_cap_t cap;
  sched_job_t job;
  sched_job_t job_nxt;
  chain_t chain;
  decision_t dec;
  decision_t wr_dec;
  logic [DEFICIT_LO_W-1:0] deficit_lo;
  logic last_stage;
  push_e push_r;
  logic push_head_r;

  // Context write-back
  logic wr_valid_r;
  ctx_mask_t wr_mask_r;
  ctx_sched_t wr_sched_r;
  ctx_sched_ext_t wr_ext_r;
  logic wr_hold_r;
  logic wr_slot_on_issue_r;
  logic wr_slot_lost;
  ctx_mask_t wr_mask;
  ctx_sched_t wr_sched;
  ctx_sched_ext_t wr_ext;


  // Outputs
  logic job_valid_r;
  tx_job_t job_r;
  logic fetch_valid_r;
  fetch_req_t fetch_r;
  logic urgent_fetch_valid_r;
  fetch_req_t urgent_fetch_r;
  logic retx_fetch_valid_r;
  fetch_req_t retx_fetch_r;
  logic fetch_take;
  logic fetch_withdraw_r;
  logic [1:0] offer_class;
  logic [1:0] decided_class;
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
  logic aside_go;

  // Urgent and ordinary pieces wait in skid buffers of their own, so the
  // piece port ends at flops and an urgent piece still passes an ordinary one
  // that waits for its fetch register.
  assign piece_in_ready = urgent_skid_ready && ordinary_skid_ready;
  assign o_piece_ready = run_r && piece_in_ready;

  tsh_skid #(
    .WIDTH($bits(retx_piece_t))
  ) u_urgent_piece (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_piece_valid && i_piece.urgent && o_piece_ready),
    .o_ready(urgent_skid_ready),
    .i_data(i_piece),
    .o_valid(urgent_piece_valid),
    .i_ready(piece_take),
    .o_data(urgent_piece)
  );

  tsh_skid #(
    .WIDTH($bits(retx_piece_t))
  ) u_ordinary_piece (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_piece_valid && !i_piece.urgent && o_piece_ready),
    .o_ready(ordinary_skid_ready),
    .i_data(i_piece),
    .o_valid(ordinary_piece_valid),
    .i_ready(piece_take && !urgent_piece_valid),
    .o_data(ordinary_piece)
  );

  assign piece_valid = urgent_piece_valid || ordinary_piece_valid;
  assign piece = urgent_piece_valid ? urgent_piece : ordinary_piece;
  assign piece_take = start_piece || start_probe;

  // Flushes come through a skid buffer too
  assign o_flush_ready = run_r && flush_in_ready;

  tsh_skid #(
    .WIDTH(QP_W)
  ) u_flush (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_flush_valid && o_flush_ready),
    .o_ready(flush_in_ready),
    .i_data(i_flush.qp),
    .o_valid(flush_valid),
    .i_ready(start_flush),
    .o_data(flush_qp)
  );

  // A fetch result that the sequencer cannot start on at once waits in a skid
  // register, so the port ready comes from a flop. A result that can start
  // goes straight in, which keeps the landing of a migration resend on time.
  assign o_fetched_ready = run_r && !fetched_held_r;
  assign fetched_valid = fetched_held_r || (i_fetched_valid && o_fetched_ready);
  assign fetched = fetched_held_r ? fetched_held_data_r : i_fetched;
  assign fetched_take = start_fetched || fetched_retx_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_held_r <= 1'b0;
    end else begin
      fetched_held_r <= fetched_valid && !fetched_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fetched_held_r) begin
      fetched_held_data_r <= i_fetched;
    end
  end

  // Op selection
  assign work_enable = run_r && i_cfg.enable && !i_cfg.quiesce;
  assign can_pick = work_enable && ready_nonempty && !job_valid_r
                 && append_push_ready && arm_push_ready;
  assign can_fetch = work_enable && fetch_nonempty && !fetch_valid_r;

  always_comb begin
    start_splice = 1'b0;
    start_fetched = 1'b0;
    start_retx = 1'b0;
    start_piece = 1'b0;
    start_probe = 1'b0;
    start_wake = 1'b0;
    start_flush = 1'b0;
    start_fetch = 1'b0;
    start_pick = 1'b0;
    if (run_r && state_r == S_IDLE) begin
      if (wheel_due) begin
        start_splice = 1'b1;
      end else if (fetched_valid && !fetched.retx) begin
        start_fetched = 1'b1;
      end else if (work_enable && retx_valid && !job_valid_r && (!retx_paused_r || aside_go)) begin
        start_retx = 1'b1;
      end else if (work_enable && piece_valid && piece.probe && !fetched_retx_fire
                   && rready_push_ready) begin
        start_probe = 1'b1;
      end else if (work_enable && piece_valid && !piece.probe
                   && (piece.urgent ? (!urgent_fetch_valid_r && urgent_pending_push_ready)
                                      : (!retx_fetch_valid_r && pending_push_ready))) begin
        start_piece = 1'b1;
      end else if (pick_turn_r && can_pick) begin
        start_pick = 1'b1;
      end else if (flush_valid) begin
        start_flush = 1'b1;
      end else if (wake_valid) begin
        start_wake = 1'b1;
      end else if (can_fetch) begin
        start_fetch = 1'b1;
      end else if (can_pick) begin
        start_pick = 1'b1;
      end
    end
  end

  // Wakes are only recorded, so both wake ports are ready out of reset. A
  // paused retransmit piece stays at the head, so new data gets the next turn.
  assign o_wake_ready = run_r;
  assign o_ack_wake_ready = run_r;

  // Sequencer
  assign push_go = (state_r == S_PUSH) && !(push_r == PUSH_WHEEL && post_r != 2'(PARK_STAGES));

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (start_fetched || start_retx || start_piece || start_wake || start_flush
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
          state_nxt = (dec.push != PUSH_NONE) ? S_PUSH : S_IDLE;
        end
      end
      S_CTX_WR: begin
        if (i_ctx_wr_ready) begin
          state_nxt = (push_r != PUSH_NONE) ? S_PUSH : S_IDLE;
        end
      end
      S_PUSH: begin
        if (push_go) begin
          state_nxt = S_IDLE;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      op_r <= OP_WAKE;
      lock_r <= 1'b0;
      stage_r <= '0;
      post_r <= '0;
      pick_turn_r <= 1'b1;
      retx_paused_r <= 1'b0;
      run_r <= 1'b0;
      xoff_r <= '0;
      ahead_room_r <= 1'b0;
    end else begin
      if (state_r == S_DECIDE && op_r == OP_RETX && dec.paused && !dec.retx_pop) begin
        retx_paused_r <= 1'b1;
      end else if (start_splice || start_pick || start_wake || start_flush || start_fetch
                   || start_fetched || start_piece || start_probe) begin
        retx_paused_r <= 1'b0;
      end
      run_r <= 1'b1;
      xoff_r <= i_xoff;
      ahead_room_r <= i_ahead_room;
      state_r <= state_nxt;
      if (state_r == S_RSP) begin
        stage_r <= 3'd1;
      end else if (state_r == S_STAGE) begin
        stage_r <= stage_r + 3'd1;
      end
      if (state_r == S_DECIDE) begin
        post_r <= 2'd1;
      end else if (post_r != 2'(PARK_STAGES)) begin
        post_r <= post_r + 2'd1;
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
      end else if (start_wake) begin
        op_r <= OP_WAKE;
        lock_r <= 1'b1;
      end else if (start_flush) begin
        op_r <= OP_FLUSH;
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
      end else if (start_wake || start_flush || start_fetch || start_fetched) begin
        pick_turn_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fetched) begin
      qp_r <= fetched.qp;
    end
    if (start_retx) begin
      qp_r <= retx_next_qp;
    end
    if (start_piece) begin
      qp_r <= piece.qp;
      piece_r.qp <= piece.qp;
      piece_r.probe <= 1'b0;
      piece_r.urgent <= piece.urgent;
      piece_r.path_idx <= piece.path_idx;
      piece_r.sq_idx <= piece.sq_idx;
      piece_r.wr_psn <= piece.wr_psn;
      piece_r.psn <= piece.psn;
      piece_r.psn_end <= piece.psn + PSN_W'(piece.npkts);
    end
    if (start_wake) begin
      qp_r <= wake_qp;
    end
    if (start_flush) begin
      qp_r <= flush_qp;
    end
    if (start_fetch) begin
      qp_r <= fetch_head;
    end
    if (start_pick) begin
      qp_r <= ready_head;
    end
  end

  // Pending wakes and the linked bits, lists and wheel
  tsh_sched_wake u_wake (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_db_valid(i_wake_valid && o_wake_ready),
    .i_db_qp(i_wake_qp),
    .i_ack_valid(i_ack_wake_valid && o_ack_wake_ready),
    .i_ack_qp(i_ack_wake_qp),
    .o_valid(wake_valid),
    .o_qp(wake_qp),
    .i_take(start_wake),
    .i_link_set(push_go && push_r != PUSH_NONE),
    .i_link_set_qp(qp_r),
    .i_link_clear(start_pick || start_fetch),
    .i_link_clear_qp(start_pick ? ready_head : fetch_head)
  );

  tsh_sched_lists u_lists (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tick(i_tick),
    .i_pick(start_pick),
    .i_fetch(start_fetch),
    .i_splice(start_splice),
    .i_sweep(sweep),
    .i_push(push_go),
    .i_push_list(push_r),
    .i_push_head(push_head_r),
    .i_push_qp(qp_r),
    .i_wake_slots(job.wake_slots),
    .o_ready_nonempty(ready_nonempty),
    .o_ready_head(ready_head),
    .o_fetch_nonempty(fetch_nonempty),
    .o_fetch_head(fetch_head),
    .o_wheel_due(wheel_due)
  );

  // A flush of a QP parked on the wheel sweeps the wheel onto the wake queue,
  // so the QP's link is reached within microseconds and its next wake is not
  // held until its old slot. The other parked QPs find their buckets short at
  // their next turn and are parked again.
  assign sweep = (state_r == S_DECIDE) && (op_r == OP_FLUSH) && (cap.sched.list == LIST_WHEEL);

  // Context request, slot read and deficit read
  assign o_ctx_req_valid = (state_r == S_REQ);
  assign o_ctx_req.qp = qp_r;
  assign o_ctx_req.lock = lock_r;

  // The WQE slot is read from a register a cycle after the context response,
  // and the job pipeline takes the WQE in its second stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rd_valid_r <= 1'b0;
    end else begin
      slot_rd_valid_r <= (state_r == S_RSP) && i_ctx_rsp_valid
                      && ((op_r == OP_PICK) || (op_r == OP_RETX && !retx_head.piece.probe));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_RSP) begin
      slot_rd_slot_r <= (op_r == OP_RETX) ? retx_head.slot : i_ctx_rsp_data.sched.slot;
    end
  end

  assign o_slot_rd_valid = slot_rd_valid_r;
  assign o_slot_rd_slot = slot_rd_slot_r;

  // The deficit word is read while the context request waits and written in
  // the decision cycle, so the one port never sees both at once.
  tsh_ram_sp #(
    .WIDTH(DEFICIT_LO_W),
    .DEPTH(NUM_QP)
  ) u_deficits (
    .i_clk(i_clk),
    .i_en(i_rst_n && ((state_r == S_REQ) || (state_r == S_DECIDE && dec.deficit_write))),
    .i_we(state_r == S_DECIDE),
    .i_addr(qp_r),
    .i_wdata(dec.deficit_lo),
    .o_rdata(deficit_lo)
  );

  tsh_sched_retx u_retx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_xoff(xoff_r),
    .i_pending_push(state_r == S_DECIDE && dec.pending_push),
    .i_pending_data(piece_r),
    .o_pending_ready(pending_push_ready),
    .o_urgent_pending_ready(urgent_pending_push_ready),
    .i_probe_push(start_probe),
    .i_probe(piece),
    .o_probe_ready(rready_push_ready),
    .i_fetched_valid(fetched_valid),
    .i_fetched(fetched),
    .o_fetched_fire(fetched_retx_fire),
    .i_start(start_retx),
    .o_valid(retx_valid),
    .o_next_qp(retx_next_qp),
    .o_head(retx_head),
    .o_psn(retx_psn),
    .i_pop(state_r == S_DECIDE && op_r == OP_RETX && dec.retx_pop),
    .i_advance(state_r == S_DECIDE && dec.retx_advance),
    .i_advance_psn(job.start + PSN_W'(job.npkts)),
    .i_piece_waiting(piece_valid),
    .o_aside_go(aside_go),
    .i_aside(state_r == S_DECIDE && dec.retx_aside),
    .i_aside_prio(cap.prio),
    .i_flush(start_flush),
    .i_flush_qp(flush_qp),
    .o_release_valid(o_aside_valid),
    .i_release_ready(i_aside_ready),
    .o_release(o_aside),
    .o_release_drop(o_aside_drop),
    .i_query_qp(i_aside_query_qp),
    .o_query_hit(o_aside_query_hit)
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
    .i_add_quantum((op_r == OP_PICK) && !chain.turn_open),
    .i_ahead_offset({1'b0, chain.issued} + (AHEAD_W + 1)'(1)),
    .i_deficit_lo(deficit_lo),
    .i_decide(state_r == S_DECIDE),
    .i_job(dec.job),
    .o_cap(cap),
    .o_job(job),
    .o_job_nxt(job_nxt)
  );

  tsh_sched_ahead u_ahead (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_head(cap.sched.slot),
    .i_landed(dec.landed),
    .o_chain(chain),
    .i_cmd_valid(state_r == S_DECIDE),
    .i_cmd(dec.chain),
    .o_free_valid(o_slot_free_valid),
    .o_free_slot(o_slot_free_slot)
  );

  tsh_sched_decide u_decide (
    .i_clk(i_clk),
    .i_op(op_r),
    .i_qp(qp_r),
    .i_cap(cap),
    .i_job(job),
    .i_chain(chain),
    .i_xoff(xoff_r),
    .i_start_fetched(start_fetched),
    .i_fetched(fetched),
    .i_piece(piece_r),
    .i_retx_head(retx_head),
    .i_fetch_free(!fetch_valid_r),
    .i_ahead_room(ahead_room_r),
    .i_aside_go(aside_go),
    .o_dec(dec)
  );

  // The write-back is decided in the last stage from the job as it will read
  // in the decision cycle, so the context port leaves from registers. That
  // copy of the decision sees no pause and room for a read-ahead, and the two
  // are applied in the decision cycle from its flags.
  tsh_sched_decide u_decide_wr (
    .i_clk(i_clk),
    .i_op(op_r),
    .i_qp(qp_r),
    .i_cap(cap),
    .i_job(job_nxt),
    .i_chain(chain),
    .i_xoff('0),
    .i_start_fetched(start_fetched),
    .i_fetched(fetched),
    .i_piece(piece_r),
    .i_retx_head(retx_head),
    .i_fetch_free(1'b1),
    .i_ahead_room(1'b1),
    .i_aside_go(1'b1),
    .o_dec(wr_dec)
  );

  // Decision apply
  assign last_stage = (state_nxt == S_DECIDE);

  always_ff @(posedge i_clk) begin
    if (state_r == S_DECIDE) begin
      push_r <= dec.push;
      push_head_r <= dec.push_head;
    end
  end

  // Context write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_hold_r <= 1'b0;
      wr_slot_on_issue_r <= 1'b0;
    end else begin
      if (last_stage) begin
        wr_valid_r <= lock_r;
      end else if (i_ctx_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      wr_hold_r <= last_stage && wr_dec.pausable && i_xoff[cap.prio];
      wr_slot_on_issue_r <= last_stage && wr_dec.slot_on_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_stage) begin
      wr_mask_r <= wr_dec.mask;
      wr_sched_r <= wr_dec.sched;
      wr_ext_r <= wr_dec.ext;
    end else if (state_r == S_DECIDE) begin
      wr_mask_r <= wr_mask;
      wr_sched_r <= wr_sched;
      wr_ext_r <= wr_ext;
    end
  end

  // The pause and the fetch register are those that the job and the fetch of
  // the decision cycle see, so the hold is sampled from i_xoff as xoff_r is.
  // A paused pick writes back what it read, and a paused resend writes
  // nothing. The flags last only for the decision cycle, which folds the
  // result into the registers.
  assign wr_slot_lost = wr_slot_on_issue_r && (fetch_valid_r || !ahead_room_r);

  always_comb begin
    wr_mask = wr_mask_r;
    wr_sched = wr_sched_r;
    wr_ext = wr_ext_r;
    if (wr_slot_lost) begin
      wr_sched.slot_valid = 1'b0;
    end
    if (wr_hold_r) begin
      wr_mask = (op_r == OP_RETX) ? '0 : wr_mask_r;
      wr_sched = cap.sched;
      wr_ext = cap.ext;
    end
  end

  assign o_ctx_wr_valid = wr_valid_r;

  always_comb begin
    o_ctx_wr.qp = qp_r;
    o_ctx_wr.data = '0;
    o_ctx_wr.mask = wr_mask;
    o_ctx_wr.data.sched = wr_sched;
    o_ctx_wr.data.sched_ext = wr_ext;
  end

  // Job and fetches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      fetch_withdraw_r <= 1'b0;
      urgent_fetch_valid_r <= 1'b0;
      retx_fetch_valid_r <= 1'b0;
    end else begin
      if (state_r == S_DECIDE && dec.job) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec.fetch && !dec.fetch_data.retx) begin
        fetch_valid_r <= 1'b1;
      end else if (fetch_take && !urgent_fetch_valid_r && !retx_fetch_valid_r) begin
        fetch_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec.fetch && dec.fetch_data.retx && !dec.fetch_data.urgent) begin
        retx_fetch_valid_r <= 1'b1;
      end else if (fetch_take && !urgent_fetch_valid_r) begin
        retx_fetch_valid_r <= 1'b0;
      end
      if (state_r == S_DECIDE && dec.fetch && dec.fetch_data.urgent) begin
        urgent_fetch_valid_r <= 1'b1;
      end else if (fetch_take) begin
        urgent_fetch_valid_r <= 1'b0;
      end
      fetch_withdraw_r <= o_fetch_valid && !i_fetch_ready && (state_r == S_DECIDE) && dec.fetch
                          && (decided_class > offer_class);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_DECIDE) begin
      if (dec.job) begin
        job_r <= dec.job_data;
      end
      if (dec.fetch && dec.fetch_data.urgent) begin
        urgent_fetch_r <= dec.fetch_data;
      end else if (dec.fetch && dec.fetch_data.retx) begin
        retx_fetch_r <= dec.fetch_data;
      end else if (dec.fetch) begin
        fetch_r <= dec.fetch_data;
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
  // scheduler to take its pieces. The WQE fetch decides its ready a cycle
  // ahead from the offer it sees waiting, so the offer is withdrawn for one
  // cycle when it changes to a higher class.
  assign offer_class = urgent_fetch_valid_r ? 2'd2 : (retx_fetch_valid_r ? 2'd1 : 2'd0);
  assign decided_class = dec.fetch_data.urgent ? 2'd2 : (dec.fetch_data.retx ? 2'd1 : 2'd0);
  assign o_fetch_valid = (fetch_valid_r || retx_fetch_valid_r || urgent_fetch_valid_r)
                      && !fetch_withdraw_r;
  assign fetch_take = o_fetch_valid && i_fetch_ready;
  assign o_fetch = urgent_fetch_valid_r ? urgent_fetch_r : (retx_fetch_valid_r ? retx_fetch_r : fetch_r);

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
    .i_push_valid(state_r == S_DECIDE && dec.append),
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
    .i_push_valid(state_r == S_DECIDE && dec.arm),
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

  a_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.job && op_r == OP_PICK)
    |-> ((cap.win_used + PSN_W'(job.npkts)) <= PSN_W'(WINDOW)));

  a_no_paused_job : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.job) |-> !xoff_r[dec.job_data.prio]);

  a_job_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.job) |-> (dec.job_data.npkts != '0));

  a_job_within_quantum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.job && !dec.job_data.probe)
    |-> (int'(job.npkts) << (10 + int'(cap.mtu))) <= int'(i_cfg.drr_quantum));

  a_no_job_out_of_rts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.job && !dec.job_data.probe) |-> cap.rts);

  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_held_r |-> (lock_age_r < 4'(LOCK_CYCLES)));

  a_ctx_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

  a_ctx_wr_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_wr_valid == ((state_r == S_CTX_WR) || (state_r == S_DECIDE && lock_r)));

  a_ctx_wr_decided : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && lock_r)
    |-> ((o_ctx_wr.mask == dec.mask) && (o_ctx_wr.data.sched == dec.sched)
         && (o_ctx_wr.data.sched_ext == dec.ext)));

  a_job_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_ready) |=> (o_job_valid && $stable(o_job)));

  a_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fetch_valid && !i_fetch_ready) |=> ((o_fetch_valid && $stable(o_fetch)) || fetch_withdraw_r));

  a_fetch_withdrawn : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_withdraw_r |=> (o_fetch_valid && o_fetch.retx));

  a_retx_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retx_fetch_valid_r && !i_fetch_ready) |=> (retx_fetch_valid_r && $stable(retx_fetch_r)));

  a_urgent_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_fetch_valid_r && !i_fetch_ready) |=> (urgent_fetch_valid_r && $stable(urgent_fetch_r)));

  a_fetched_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetched_take |-> fetched_valid);

  a_fetched_held_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetched_held_r && !fetched_take) |=> (fetched_held_r && $stable(fetched_held_data_r)));

  a_slot_rd_in_stage : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_rd_valid |-> (state_r == S_STAGE) && (stage_r == 3'd1));

  a_piece_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_take |-> piece_valid);

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_splice, start_fetched, start_retx, start_piece, start_probe, start_wake,
              start_flush, start_fetch, start_pick}));

  a_out_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(append_count) <= OUT_DEPTH) && (int'(arm_count) <= OUT_DEPTH));

endmodule
