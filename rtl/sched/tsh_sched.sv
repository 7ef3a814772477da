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
  output logic [APPEND_COUNT_W-1:0] o_append_count,

  output logic              o_arm_valid,
  input  logic              i_arm_ready,
  output logic [QP_W-1:0]   o_arm_qp,

  output logic              o_job_valid,
  input  logic              i_job_ready,
  output tx_job_t           o_job,

  output cnt_vec_t          o_cnt,
  output logic              o_idle
);

  localparam int JOB_STAGES = 5;
  localparam int CTRL_STAGES = 2;
  localparam int PARK_STAGES = 3;
  localparam int QUIET_W = 8;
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
  logic repick_r;
  logic [QUIET_W-1:0] quiet_r;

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

  // Inputs
  logic piece_valid;
  retx_piece_t piece;
  logic piece_take;
  logic fetched_valid;
  fetch_done_t fetched;
  logic fetched_take;
  logic flush_valid;
  logic [QP_W-1:0] flush_qp;

  // Slot read
  logic slot_rd_valid_r;
  logic [SLOT_W-1:0] slot_rd_slot_r;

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

  // Outputs
  logic job_busy;
  logic new_fetch_busy;
  logic retx_fetch_busy;
  logic urgent_fetch_busy;
  logic append_room;
  logic arm_room;
  append_req_t append_data;

  // Resend queues
  logic pending_push_ready;
  logic urgent_pending_push_ready;
  logic rready_push_ready;
  logic retx_valid;
  logic [QP_W-1:0] retx_next_qp;
  retx_ready_t retx_head;
  logic [PSN_W-1:0] retx_psn;
  logic aside_go;

  tsh_sched_in u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_run(run_r),
    .i_piece_valid(i_piece_valid),
    .o_piece_ready(o_piece_ready),
    .i_piece(i_piece),
    .o_piece_valid(piece_valid),
    .o_piece(piece),
    .i_piece_take(piece_take),
    .i_flush_valid(i_flush_valid),
    .o_flush_ready(o_flush_ready),
    .i_flush(i_flush),
    .o_flush_valid(flush_valid),
    .o_flush_qp(flush_qp),
    .i_flush_take(start_flush),
    .i_fetched_valid(i_fetched_valid),
    .o_fetched_ready(o_fetched_ready),
    .i_fetched(i_fetched),
    .o_fetched_valid(fetched_valid),
    .o_fetched(fetched),
    .i_fetched_take(fetched_take)
  );

  assign piece_take = start_piece || start_probe;
  assign fetched_take = start_fetched || fetched_retx_fire;

  // Op selection
  assign work_enable = run_r && i_cfg.enable && !i_cfg.quiesce;
  assign can_pick = work_enable && ready_nonempty && !job_busy && append_room && arm_room;
  assign can_fetch = work_enable && fetch_nonempty && !new_fetch_busy;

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
      end else if (work_enable && retx_valid && !job_busy && (!retx_paused_r || aside_go)) begin
        start_retx = 1'b1;
      end else if (work_enable && piece_valid && piece.probe && !fetched_retx_fire
                   && rready_push_ready) begin
        start_probe = 1'b1;
      end else if (work_enable && piece_valid && !piece.probe
                   && (piece.urgent ? (!urgent_fetch_busy && urgent_pending_push_ready)
                                      : (!retx_fetch_busy && pending_push_ready))) begin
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
    .i_fetch_free(!new_fetch_busy),
    .i_ahead_room(ahead_room_r),
    .i_fetch_waiting(fetch_nonempty),
    .i_aside_go(aside_go),
    .i_line_quiet(&quiet_r),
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
    .i_fetch_waiting(1'b0),
    .i_aside_go(1'b1),
    .i_line_quiet(1'b1),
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

  tsh_sched_wb u_wb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_last_stage(last_stage),
    .i_decide(state_r == S_DECIDE),
    .i_lock(lock_r),
    .i_retx_op(op_r == OP_RETX),
    .i_qp(qp_r),
    .i_paused(i_xoff[cap.prio]),
    .i_wr_dec(wr_dec),
    .i_fetch_busy(new_fetch_busy),
    .i_ahead_room(ahead_room_r),
    .i_cap_sched(cap.sched),
    .i_cap_ext(cap.ext),
    .i_ctx_rsp_valid(i_ctx_rsp_valid),
    .o_ctx_wr_valid(o_ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(o_ctx_wr)
  );

  // Cycles since the last job, up to 255 (0.53 us)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (state_r == S_DECIDE && dec.job) begin
      quiet_r <= '0;
    end else if (!(&quiet_r)) begin
      quiet_r <= quiet_r + QUIET_W'(1);
    end
  end

  // A QP that starts sending from idle and whose turn goes on into a WQE
  // already read is picked again before the append and the arm of its job
  // leave. The in-flight tracker and the retransmit manager each lock the QP's
  // context for them, and the pick would wait about 13 cycles behind the two
  // locks. Other repicks are left as they were, because the hold moves the
  // timing of busy and paced QPs. The hold ends when the sequencer's next
  // context request is taken or it has nothing to start. A wheel splice also
  // leaves the sequencer idle for its cycle, and the repick follows it, so a
  // splice does not end the hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repick_r <= 1'b0;
    end else if (state_r == S_DECIDE && op_r == OP_PICK && dec.push == PUSH_READY && dec.push_head
                 && dec.arm && dec.chain.promote) begin
      repick_r <= 1'b1;
    end else if ((o_ctx_req_valid && i_ctx_req_ready)
                 || (state_r == S_IDLE && state_nxt == S_IDLE && !start_splice)) begin
      repick_r <= 1'b0;
    end
  end

  // Job, fetches, and the append and arm queues
  assign append_data.qp = qp_r;
  assign append_data.psn = cap.sched.next_psn;
  assign append_data.imm = (job.wqe.opcode == WR_WRITE_IMM);

  tsh_sched_out u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_decide(state_r == S_DECIDE),
    .i_dec(dec),
    .i_qp(qp_r),
    .i_append(append_data),
    .i_hold(repick_r),
    .o_job_busy(job_busy),
    .o_fetch_busy(new_fetch_busy),
    .o_retx_fetch_busy(retx_fetch_busy),
    .o_urgent_fetch_busy(urgent_fetch_busy),
    .o_append_room(append_room),
    .o_arm_room(arm_room),
    .o_fetch_valid(o_fetch_valid),
    .i_fetch_ready(i_fetch_ready),
    .o_fetch(o_fetch),
    .o_append_valid(o_append_valid),
    .i_append_ready(i_append_ready),
    .o_append(o_append),
    .o_append_count(o_append_count),
    .o_arm_valid(o_arm_valid),
    .i_arm_ready(i_arm_ready),
    .o_arm_qp(o_arm_qp),
    .o_job_valid(o_job_valid),
    .i_job_ready(i_job_ready),
    .o_job(o_job)
  );

  assign o_cnt = '0;

  // Idle: no job offered and no job op in the sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !o_job_valid && !((state_r != S_IDLE) && ((op_r == OP_PICK) || (op_r == OP_RETX)));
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

  a_ctx_wr_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_wr_valid == ((state_r == S_CTX_WR) || (state_r == S_DECIDE && lock_r)));

  a_ctx_wr_decided : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && lock_r)
    |-> ((o_ctx_wr.mask == dec.mask) && (o_ctx_wr.data.sched == dec.sched)
         && (o_ctx_wr.data.sched_ext == dec.ext)));

  a_slot_rd_in_stage : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_rd_valid |-> (state_r == S_STAGE) && (stage_r == 3'd1));

  // Read-ahead bursts
  logic [SQ_IDX_W-1:0] ahead_posted;

  assign ahead_posted = cap.sq_pi - dec.fetch_data.sq_idx;

  a_ahead_posted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.fetch && dec.fetch_data.ahead)
    |-> (ahead_posted > SQ_IDX_W'(dec.fetch_data.count_m1)) && (int'(dec.fetch_data.count_m1) < AHEAD_MAX));

  a_ahead_ring_page : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DECIDE && dec.fetch && dec.fetch_data.ahead)
    |-> ((int'(dec.fetch_data.sq_idx) % ((cap.sq_log_size >= 4'd6) ? 64 : (1 << int'(cap.sq_log_size))))
         + int'(dec.fetch_data.count_m1) < ((cap.sq_log_size >= 4'd6) ? 64 : (1 << int'(cap.sq_log_size)))));

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_splice, start_fetched, start_retx, start_piece, start_probe, start_wake,
              start_flush, start_fetch, start_pick}));

endmodule
