// Scheduler. QPs wait in lists threaded through one link RAM: the fetch queue
// (no WQE slot yet), the DRR ready list, the paced queue, the buckets of the
// pacing wheel and the wake queue; the context's list field says which, so a
// stale link is skipped when reached. Fetch results, resends, picks, flushes,
// pending wakes and fetches run as ops, one context access each, in an
// in-order pipeline with up to four in flight on distinct QPs. Each op's
// decision is applied to the read-ahead chains, the outputs and the
// write-back at once, and to the lists and the deficit RAM a few cycles later.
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

  localparam int QUIET_W = 8;
  localparam int DEFICIT_LO_W = DEFICIT_W - DEFICIT_HI_W;
  localparam int POST_STAGES = 3;
  localparam int POST_DEPTH = 8;
  localparam int BUSY_QPS = POST_STAGES + POST_DEPTH;
  localparam int HOLD_CYCLES = 16;

  // List push and deficit write of a decided op
  typedef struct packed {
    push_t push;
    logic deficit_write;
    logic [DEFICIT_LO_W-1:0] deficit_lo;
  } post_t;

  logic run_r;
  logic beat_r;
  logic work_enable;
  logic [NUM_PRIO-1:0] xoff_r;
  logic ahead_room_r;
  logic retx_paused_r;
  logic [QUIET_W-1:0] quiet_r;

  // Lists and wakes
  logic ready_nonempty;
  logic [QP_W-1:0] ready_head;
  logic fetch_nonempty;
  logic [QP_W-1:0] fetch_head;
  logic wheel_due;
  logic wake_valid;
  logic [QP_W-1:0] wake_qp;

  // Starts
  logic start_splice;
  logic start_probe;
  logic start_fetched;
  logic start_retx;
  logic start_piece;
  logic start_pick;
  logic start_flush;
  logic start_wake;
  logic start_fetch;
  logic start;
  logic [QP_W-1:0] start_qp;
  logic fetch_reserved;

  // Inputs
  logic piece_valid;
  retx_piece_t piece;
  logic fetched_valid;
  fetch_done_t fetched;
  logic fetched_retx_fire;
  logic flush_valid;
  logic [QP_W-1:0] flush_qp;

  // Response, stages and decision
  logic [OP_TAG_W-1:0] rsp_tag;
  op_entry_t rsp_entry;
  logic [DEFICIT_LO_W-1:0] deficit_lo;
  logic [DEFICIT_LO_W-1:0] deficit_lo_r[OPS];
  logic deficit_load_r;
  logic [OP_TAG_W-1:0] deficit_tag_r;
  logic [OP_TAG_W-1:0] start_tag;
  logic post_room;
  sched_cap_t stage_cap;
  chain_t stage_chain;
  logic decide;
  logic [OP_TAG_W-1:0] decide_tag;
  op_entry_t decide_entry;
  sched_cap_t cap;
  sched_job_t job;
  chain_t chain;
  decision_t dec;
  logic [WHEEL_W-1:0] wake_slots;
  logic slot_rd_valid_r;
  logic [SLOT_W-1:0] slot_rd_slot_r;

  // Outputs and room
  logic [$clog2(OUT_DEPTH+1)-1:0] job_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] append_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] arm_count;
  logic [$clog2(FREE_DEPTH+1)-1:0] free_count;
  logic new_fetch_busy;
  logic retx_fetch_busy;
  logic urgent_fetch_busy;
  append_req_t append_data;
  logic [$clog2(OPS+1)-1:0] wb_count;
  logic wr_taken;
  logic op_busy;
  logic rsp_waiting;

  // Resend queues
  logic pending_push_ready;
  logic urgent_pending_push_ready;
  logic rready_push_ready;
  logic retx_valid;
  logic [QP_W-1:0] retx_next_qp;
  retx_ready_t retx_head;
  logic [PSN_W-1:0] retx_psn;
  logic aside_go;

  // Post pipeline and queue
  logic [POST_STAGES-1:0] post_valid_r;
  post_t post_r[POST_STAGES];
  post_t post_in;
  logic [POST_DEPTH-1:0] queue_valid_r;
  logic [4:0] post_count;
  post_t queue_r[POST_DEPTH];
  logic [$clog2(POST_DEPTH)-1:0] queue_wr_r;
  logic [$clog2(POST_DEPTH)-1:0] queue_rd_r;
  post_t post_head;
  logic post_go;
  logic push_go;
  logic [QP_W-1:0] busy_qp[BUSY_QPS];
  logic [BUSY_QPS-1:0] busy_valid;

  // Repick hold
  logic hold_r;
  logic [QP_W-1:0] hold_qp_r;
  logic [$clog2(HOLD_CYCLES+1)-1:0] hold_age_r;

  assign work_enable = run_r && i_cfg.enable && !i_cfg.quiesce;

  // Wakes are only recorded, so both wake ports are ready out of reset
  assign o_wake_ready = run_r;
  assign o_ack_wake_ready = run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      beat_r <= 1'b0;
      xoff_r <= '0;
      ahead_room_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      beat_r <= !beat_r;
      xoff_r <= i_xoff;
      ahead_room_r <= i_ahead_room;
    end
  end

  tsh_sched_in u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_run(run_r),
    .i_piece_valid(i_piece_valid),
    .o_piece_ready(o_piece_ready),
    .i_piece(i_piece),
    .o_piece_valid(piece_valid),
    .o_piece(piece),
    .i_piece_take(start_piece || start_probe),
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
    .i_fetched_take(start_fetched || fetched_retx_fire)
  );

  // Issue stage and op table. The queues after the decision keep the QPs of
  // their ops busy until their pushes and deficit writes are done.
  always_comb begin
    for (int i = 0; i < POST_STAGES; i++) begin
      busy_qp[i] = post_r[i].push.qp;
      busy_valid[i] = post_valid_r[i];
    end
    for (int i = 0; i < POST_DEPTH; i++) begin
      busy_qp[POST_STAGES+i] = queue_r[i].push.qp;
      busy_valid[POST_STAGES+i] = queue_valid_r[i];
    end
  end

  tsh_sched_issue #(
    .BUSY_QPS(BUSY_QPS)
  ) u_issue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_work_enable(work_enable),
    .i_beat(beat_r || !run_r),
    .i_wheel_due(wheel_due),
    .i_fetched_valid(fetched_valid),
    .i_fetched(fetched),
    .i_retx_valid(retx_valid),
    .i_retx_qp(retx_next_qp),
    .i_retx_paused(retx_paused_r),
    .i_aside_go(aside_go),
    .i_piece_valid(piece_valid),
    .i_piece(piece),
    .i_fetched_retx_fire(fetched_retx_fire),
    .i_probe_room(rready_push_ready),
    .i_piece_room(!retx_fetch_busy && pending_push_ready),
    .i_urgent_piece_room(!urgent_fetch_busy && urgent_pending_push_ready),
    .i_flush_valid(flush_valid),
    .i_flush_qp(flush_qp),
    .i_wake_valid(wake_valid),
    .i_wake_qp(wake_qp),
    .i_fetch_nonempty(fetch_nonempty),
    .i_fetch_head(fetch_head),
    .i_fetch_busy(new_fetch_busy),
    .i_ready_nonempty(ready_nonempty),
    .i_ready_head(ready_head),
    .i_job_count(job_count),
    .i_append_count(append_count),
    .i_arm_count(arm_count),
    .i_free_count(free_count),
    .i_busy_qp(busy_qp),
    .i_busy_valid(busy_valid),
    .i_post_room(post_room),
    .o_splice(start_splice),
    .o_probe(start_probe),
    .o_fetched_take(start_fetched),
    .o_retx(start_retx),
    .o_piece(start_piece),
    .o_pick(start_pick),
    .o_flush(start_flush),
    .o_wake(start_wake),
    .o_fetch(start_fetch),
    .o_start(start),
    .o_start_qp(start_qp),
    .o_start_tag(start_tag),
    .o_fetch_reserved(fetch_reserved),
    .o_ctx_req_valid(o_ctx_req_valid),
    .i_ctx_req_ready(i_ctx_req_ready),
    .o_ctx_req(o_ctx_req),
    .i_ctx_rsp_valid(i_ctx_rsp_valid),
    .o_rsp_tag(rsp_tag),
    .o_rsp_entry(rsp_entry),
    .i_decide(decide),
    .i_decide_tag(decide_tag),
    .o_decide_entry(decide_entry),
    .i_wr_taken(wr_taken),
    .o_busy(op_busy),
    .o_rsp_waiting(rsp_waiting)
  );

  // A paused resend stays at the head, so new data gets the next turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retx_paused_r <= 1'b0;
    end else if (decide && decide_entry.op == OP_RETX && dec.paused && !dec.retx_pop) begin
      retx_paused_r <= 1'b1;
    end else if (start || start_splice || start_probe) begin
      retx_paused_r <= 1'b0;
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
    .i_link_set(push_go),
    .i_link_set_qp(post_head.push.qp),
    .i_link_clear(start_pick || start_fetch),
    .i_link_clear_qp(start_qp)
  );

  tsh_sched_lists u_lists (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tick(i_tick),
    .i_pick(start_pick),
    .i_fetch(start_fetch),
    .i_splice(start_splice),
    .i_sweep(decide && dec.sweep),
    .i_push(push_go),
    .i_push_data(post_head.push),
    .o_ready_nonempty(ready_nonempty),
    .o_ready_head(ready_head),
    .o_fetch_nonempty(fetch_nonempty),
    .o_fetch_head(fetch_head),
    .o_wheel_due(wheel_due)
  );

  // The deficit word is read when the op starts and kept in the op's entry
  // until its response. Writes wait in the post queue and use push beats.
  tsh_ram_sp #(
    .WIDTH(DEFICIT_LO_W),
    .DEPTH(NUM_QP)
  ) u_deficits (
    .i_clk(i_clk),
    .i_en(i_rst_n && (start || (post_go && post_head.deficit_write))),
    .i_we(!start),
    .i_addr(start ? start_qp : post_head.push.qp),
    .i_wdata(post_head.deficit_lo),
    .o_rdata(deficit_lo)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_load_r <= 1'b0;
    end else begin
      deficit_load_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    deficit_tag_r <= start_tag;
    if (deficit_load_r) begin
      deficit_lo_r[deficit_tag_r] <= deficit_lo;
    end
  end

  // The WQE slot is read from a register a cycle after the context response,
  // and the job pipeline takes the WQE in its second stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rd_valid_r <= 1'b0;
    end else begin
      slot_rd_valid_r <= i_ctx_rsp_valid
                      && ((rsp_entry.op == OP_PICK) || (rsp_entry.op == OP_RETX && !retx_head.piece.probe));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctx_rsp_valid) begin
      slot_rd_slot_r <= (rsp_entry.op == OP_RETX) ? retx_head.slot : i_ctx_rsp_data.sched.slot;
    end
  end

  assign o_slot_rd_valid = slot_rd_valid_r;
  assign o_slot_rd_slot = slot_rd_slot_r;

  tsh_sched_retx u_retx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_xoff(xoff_r),
    .i_pending_push(decide && dec.pending_push),
    .i_pending_data(decide_entry.piece),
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
    .i_pop(decide && decide_entry.op == OP_RETX && dec.retx_pop),
    .i_advance(decide && dec.retx_advance),
    .i_advance_psn(job.start + PSN_W'(job.npkts)),
    .i_piece_waiting(piece_valid),
    .o_aside_go(aside_go),
    .i_aside(decide && dec.retx_aside),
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
    .i_rst_n(i_rst_n),
    .i_cfg(i_cfg),
    .i_time(i_time),
    .i_capture(i_ctx_rsp_valid),
    .i_capture_tag(rsp_tag),
    .i_capture_op(rsp_entry.op),
    .i_capture_piece_sq_idx(rsp_entry.piece.sq_idx),
    .i_capture_deficit_lo(deficit_lo_r[rsp_tag]),
    .i_ctx(i_ctx_rsp_data),
    .i_retx_piece(retx_head.piece),
    .i_retx_psn(retx_psn),
    .o_stage_cap(stage_cap),
    .i_stage_add_quantum((stage_cap.op == OP_PICK) && !stage_chain.turn_open),
    .i_stage_ahead_offset({1'b0, stage_chain.issued} + (AHEAD_W + 1)'(1)),
    .i_stage_burst_max((stage_cap.op == OP_PICK) ? 3'(AHEAD_MAX) - stage_chain.landed : 3'(WQE_BURST_MAX)),
    .i_wqe(i_slot_rd_data),
    .o_decide(decide),
    .o_decide_tag(decide_tag),
    .i_job(dec.job),
    .o_cap(cap),
    .o_job(job),
    .o_wake_slots(wake_slots)
  );

  tsh_sched_ahead u_ahead (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_stage_head(stage_cap.sched.slot),
    .o_stage_chain(stage_chain),
    .i_head(cap.sched.slot),
    .i_landed(decide_entry.fetched.slot),
    .o_chain(chain),
    .i_cmd_valid(decide),
    .i_cmd(dec.chain),
    .o_free_valid(o_slot_free_valid),
    .o_free_slot(o_slot_free_slot),
    .o_free_count(free_count)
  );

  tsh_sched_decide u_decide (
    .i_op(cap.op),
    .i_qp(decide_entry.qp),
    .i_cap(cap),
    .i_job(job),
    .i_chain(chain),
    .i_xoff(xoff_r),
    .i_fetched(decide_entry.fetched),
    .i_piece(decide_entry.piece),
    .i_retx_head(retx_head),
    .i_fetch_free(!new_fetch_busy && !((fetch_reserved || start_fetch) && cap.op != OP_FETCH)),
    .i_ahead_room(ahead_room_r),
    .i_aside_go(aside_go),
    .i_line_quiet(&quiet_r),
    .o_dec(dec)
  );

  tsh_sched_wb u_wb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_decide(decide),
    .i_lock(decide_entry.lock),
    .i_qp(decide_entry.qp),
    .i_dec(dec),
    .i_ctx_rsp_valid(i_ctx_rsp_valid),
    .i_ctx_rsp_lock(rsp_entry.lock),
    .o_ctx_wr_valid(o_ctx_wr_valid),
    .i_ctx_wr_ready(i_ctx_wr_ready),
    .o_ctx_wr(o_ctx_wr),
    .o_count(wb_count)
  );

  assign wr_taken = o_ctx_wr_valid && i_ctx_wr_ready;

  // Post pipeline: the push waits for the wake slot of stage 8, then both the
  // push and the deficit write wait in a queue for push beats
  always_comb begin
    post_in.push.qp = decide_entry.qp;
    post_in.push.list = dec.push;
    post_in.push.head = dec.push_head;
    post_in.push.wake_slots = '0;
    post_in.deficit_write = dec.deficit_write;
    post_in.deficit_lo = dec.deficit_lo;
  end

  // Every op in flight or in the post pipeline may add a queue entry, so an
  // op starts only while the queue has room for all of them
  always_comb begin
    post_count = '0;
    for (int i = 0; i < POST_STAGES; i++) begin
      post_count = post_count + 5'(post_valid_r[i]);
    end
    for (int i = 0; i < POST_DEPTH; i++) begin
      post_count = post_count + 5'(queue_valid_r[i]);
    end
  end

  assign post_room = (int'(post_count) + OPS < POST_DEPTH);
  assign post_head = queue_r[queue_rd_r];
  assign post_go = beat_r && queue_valid_r[queue_rd_r];
  assign push_go = post_go && (post_head.push.list != PUSH_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= '0;
      queue_valid_r <= '0;
      queue_wr_r <= '0;
      queue_rd_r <= '0;
    end else begin
      post_valid_r <= {post_valid_r[POST_STAGES-2:0],
                       decide && (dec.push != PUSH_NONE || dec.deficit_write)};
      if (post_valid_r[POST_STAGES-1]) begin
        queue_valid_r[queue_wr_r] <= 1'b1;
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (post_go) begin
        queue_valid_r[queue_rd_r] <= 1'b0;
        queue_rd_r <= queue_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    post_r[0] <= post_in;
    for (int i = 1; i < POST_STAGES; i++) begin
      post_r[i] <= post_r[i-1];
    end
    if (post_valid_r[POST_STAGES-1]) begin
      queue_r[queue_wr_r] <= post_r[POST_STAGES-1];
      queue_r[queue_wr_r].push.wake_slots <= wake_slots;
    end
  end

  // Cycles since the last job, up to 255 (0.53 us)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (decide && dec.job) begin
      quiet_r <= '0;
    end else if (!(&quiet_r)) begin
      quiet_r <= quiet_r + QUIET_W'(1);
    end
  end

  // A QP that starts sending from idle and whose turn goes on into a WQE
  // already read is picked again soon after. The in-flight tracker and the
  // retransmit manager each lock the QP's context for the job's append and
  // arm, and the repick would wait behind the two locks with every later
  // request of the scheduler. So the entries are held until the repick's
  // request is taken, for 16 cycles at most. Other repicks are left as they
  // were, because the hold moves the timing of busy and paced QPs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      hold_age_r <= '0;
    end else if (decide && cap.op == OP_PICK && dec.push == PUSH_READY && dec.push_head
                 && dec.arm && dec.chain.promote) begin
      hold_r <= 1'b1;
      hold_age_r <= '0;
    end else if (hold_r) begin
      if ((o_ctx_req_valid && i_ctx_req_ready && o_ctx_req.qp == hold_qp_r)
          || (int'(hold_age_r) == HOLD_CYCLES - 1)) begin
        hold_r <= 1'b0;
      end
      hold_age_r <= hold_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      hold_qp_r <= decide_entry.qp;
    end
  end

  // Job, fetches, and the append and arm queues
  assign append_data.qp = decide_entry.qp;
  assign append_data.psn = cap.sched.next_psn;
  assign append_data.imm = (job.wqe.opcode == WR_WRITE_IMM);

  tsh_sched_out u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_decide(decide),
    .i_dec(dec),
    .i_qp(decide_entry.qp),
    .i_append(append_data),
    .i_hold(hold_r),
    .o_job_count(job_count),
    .o_append_count(append_count),
    .o_arm_count(arm_count),
    .o_fetch_busy(new_fetch_busy),
    .o_retx_fetch_busy(retx_fetch_busy),
    .o_urgent_fetch_busy(urgent_fetch_busy),
    .o_fetch_valid(o_fetch_valid),
    .i_fetch_ready(i_fetch_ready),
    .o_fetch(o_fetch),
    .o_append_valid(o_append_valid),
    .i_append_ready(i_append_ready),
    .o_append(o_append),
    .o_arm_valid(o_arm_valid),
    .i_arm_ready(i_arm_ready),
    .o_arm_qp(o_arm_qp),
    .o_job_valid(o_job_valid),
    .i_job_ready(i_job_ready),
    .o_job(o_job)
  );

  assign o_cnt = '0;

  a_window : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && dec.job && cap.op == OP_PICK)
    |-> ((cap.win_used + PSN_W'(job.npkts)) <= PSN_W'(WINDOW)));

  a_no_paused_job : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && dec.job) |-> !xoff_r[dec.job_data.prio]);

  a_job_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && dec.job) |-> (dec.job_data.npkts != '0));

  a_job_within_quantum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && dec.job && !dec.job_data.probe)
    |-> (int'(job.npkts) << (10 + int'(cap.mtu))) <= int'(i_cfg.drr_quantum));

  a_no_job_out_of_rts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && dec.job && !dec.job_data.probe) |-> cap.rts);

  a_decide_op : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> (cap.op == decide_entry.op));

  a_own_fetch_register : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && cap.op == OP_FETCH && dec.fetch) |-> !new_fetch_busy);

  a_post_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    post_valid_r[POST_STAGES-1] |-> !queue_valid_r[queue_wr_r]);

  a_wb_per_lock : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(wb_count) <= SCHED_LOCKS);


endmodule
