// Issue stage and op table of the scheduler. In every other cycle it starts
// the first op class that can go: a wheel splice, a fetch result, a resend, a
// probe, a resend piece, a pick on its turn, a flush, a wake, a fetch or a pick.
// An op takes an entry of the op table and the context request register, and
// it starts only with room reserved for what its decision may produce and with
// no op of its QP in flight. Entries retire in order once decided and, for a
// locked op, once the cache has taken the write-back.
module tsh_sched_issue
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
#(
  parameter int BUSY_QPS = 8
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_work_enable,
  input  logic                     i_beat,

  // Sources
  input  logic                     i_wheel_due,
  input  logic                     i_fetched_valid,
  input  fetch_done_t              i_fetched,
  input  logic                     i_retx_valid,
  input  logic [QP_W-1:0]          i_retx_qp,
  input  logic                     i_retx_paused,
  input  logic                     i_aside_go,
  input  logic                     i_piece_valid,
  input  retx_piece_t              i_piece,
  input  logic                     i_fetched_retx_fire,
  input  logic                     i_probe_room,
  input  logic                     i_piece_room,
  input  logic                     i_urgent_piece_room,
  input  logic                     i_flush_valid,
  input  logic [QP_W-1:0]          i_flush_qp,
  input  logic                     i_wake_valid,
  input  logic [QP_W-1:0]          i_wake_qp,
  input  logic                     i_fetch_nonempty,
  input  logic [QP_W-1:0]          i_fetch_head,
  input  logic                     i_fetch_busy,
  input  logic                     i_ready_nonempty,
  input  logic [QP_W-1:0]          i_ready_head,

  // Room
  input  logic [$clog2(OUT_DEPTH+1)-1:0] i_job_count,
  input  logic [$clog2(OUT_DEPTH+1)-1:0] i_append_count,
  input  logic [$clog2(OUT_DEPTH+1)-1:0] i_arm_count,
  input  logic [$clog2(FREE_DEPTH+1)-1:0] i_free_count,
  input  logic [QP_W-1:0]          i_busy_qp[BUSY_QPS],
  input  logic [BUSY_QPS-1:0]      i_busy_valid,
  input  logic                     i_post_room,

  // Starts
  output logic                     o_splice,
  output logic                     o_probe,
  output logic                     o_fetched_take,
  output logic                     o_retx,
  output logic                     o_piece,
  output logic                     o_pick,
  output logic                     o_flush,
  output logic                     o_wake,
  output logic                     o_fetch,
  output logic                     o_start,
  output logic [QP_W-1:0]          o_start_qp,
  output logic [OP_TAG_W-1:0]      o_start_tag,
  output logic                     o_fetch_reserved,

  // Context request
  output logic                     o_ctx_req_valid,
  input  logic                     i_ctx_req_ready,
  output ctx_req_t                 o_ctx_req,
  input  logic                     i_ctx_rsp_valid,
  output logic [OP_TAG_W-1:0]      o_rsp_tag,
  output op_entry_t                o_rsp_entry,

  // Decision and retire
  input  logic                     i_decide,
  input  logic [OP_TAG_W-1:0]      i_decide_tag,
  output op_entry_t                o_decide_entry,
  input  logic                     i_wr_taken,
  output logic                     o_busy,
  output logic                     o_rsp_waiting
);

  localparam int COUNT_W = $clog2(OPS + 1);

  // Op table
  op_entry_t entry_r[OPS];
  logic [OPS-1:0] valid_r;
  logic [OPS-1:0] decided_r;
  logic [OP_TAG_W-1:0] issue_tag_r;
  logic [OP_TAG_W-1:0] rsp_tag_r;
  logic [OP_TAG_W-1:0] retire_tag_r;
  logic [COUNT_W-1:0] taken_wbs_r;
  logic retire;
  logic retx_in_flight_r;
  logic piece_in_flight_r;
  logic fetch_reserved_r;
  logic pick_turn_r;
  logic req_valid_r;
  ctx_req_t req_r;
  logic [2:0] rsp_wait_r;
  logic [COUNT_W-1:0] outstanding_r;

  // Ops in flight by kind
  logic [COUNT_W-1:0] used;
  logic [COUNT_W-1:0] job_ops;
  logic [COUNT_W-1:0] pick_ops;

  always_comb begin
    used = '0;
    job_ops = '0;
    pick_ops = '0;
    for (int i = 0; i < OPS; i++) begin
      used = used + COUNT_W'(valid_r[i]);
      if (valid_r[i] && !decided_r[i] && (entry_r[i].op == OP_PICK || entry_r[i].op == OP_RETX)) begin
        job_ops = job_ops + COUNT_W'(1);
      end
      if (valid_r[i] && !decided_r[i] && entry_r[i].op == OP_PICK) begin
        pick_ops = pick_ops + COUNT_W'(1);
      end
    end
  end

  // An op of a QP that the op table or the queues after the decision hold
  // does not start
  localparam int HELD = OPS + BUSY_QPS;

  logic [QP_W-1:0] held_qp[HELD];
  logic [HELD-1:0] held_valid;

  always_comb begin
    for (int i = 0; i < OPS; i++) begin
      held_qp[i] = entry_r[i].qp;
      held_valid[i] = valid_r[i];
    end
    for (int i = 0; i < BUSY_QPS; i++) begin
      held_qp[OPS+i] = i_busy_qp[i];
      held_valid[OPS+i] = i_busy_valid[i];
    end
  end

  function automatic logic qp_busy(input logic [QP_W-1:0] qp, input logic [HELD-1:0] valid,
                                   input logic [QP_W-1:0] qps[HELD]);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      if (valid[i] && qps[i] == qp) hit = 1'b1;
    end
    return hit;
  endfunction

  logic fetched_busy;
  logic retx_busy;
  logic piece_busy;
  logic ready_busy;
  logic flush_busy;
  logic wake_busy;
  logic fetch_busy;

  assign fetched_busy = qp_busy(i_fetched.qp, held_valid, held_qp);
  assign retx_busy = qp_busy(i_retx_qp, held_valid, held_qp);
  assign piece_busy = qp_busy(i_piece.qp, held_valid, held_qp);
  assign ready_busy = qp_busy(i_ready_head, held_valid, held_qp);
  assign flush_busy = qp_busy(i_flush_qp, held_valid, held_qp);
  assign wake_busy = qp_busy(i_wake_qp, held_valid, held_qp);
  assign fetch_busy = qp_busy(i_fetch_head, held_valid, held_qp);

  // Room for an op
  logic slot_open;
  logic job_room;
  logic pick_room;
  logic can_pick;
  logic can_fetch;

  assign slot_open = !i_beat && (int'(used) < SCHED_LOCKS) && !req_valid_r && i_post_room
                  && (int'(i_free_count) + FREE_PER_OP * (int'(used) + 1) <= FREE_DEPTH);
  assign job_room = (int'(i_job_count) + int'(job_ops) < OUT_DEPTH);
  assign pick_room = job_room && (int'(i_append_count) + int'(pick_ops) < OUT_DEPTH)
                  && (int'(i_arm_count) + int'(pick_ops) < OUT_DEPTH);
  assign can_pick = i_work_enable && i_ready_nonempty && pick_room && !ready_busy;
  assign can_fetch = i_work_enable && i_fetch_nonempty && !i_fetch_busy && !fetch_reserved_r
                  && !fetch_busy;

  always_comb begin
    o_splice = 1'b0;
    o_probe = 1'b0;
    o_fetched_take = 1'b0;
    o_retx = 1'b0;
    o_piece = 1'b0;
    o_pick = 1'b0;
    o_flush = 1'b0;
    o_wake = 1'b0;
    o_fetch = 1'b0;
    if (!i_beat && i_wheel_due) begin
      o_splice = 1'b1;
    end else if (slot_open && i_fetched_valid && !i_fetched.retx && !fetched_busy) begin
      o_fetched_take = 1'b1;
    end else if (slot_open && i_work_enable && i_retx_valid && job_room && !retx_in_flight_r
                 && (!i_retx_paused || i_aside_go) && !retx_busy) begin
      o_retx = 1'b1;
    end else if (!i_beat && i_work_enable && i_piece_valid && i_piece.probe && !i_fetched_retx_fire
                 && i_probe_room) begin
      o_probe = 1'b1;
    end else if (slot_open) begin
      if (i_work_enable && i_piece_valid && !i_piece.probe && !piece_in_flight_r
          && (i_piece.urgent ? i_urgent_piece_room : i_piece_room) && !piece_busy) begin
        o_piece = 1'b1;
      end else if (pick_turn_r && can_pick) begin
        o_pick = 1'b1;
      end else if (i_flush_valid && !flush_busy) begin
        o_flush = 1'b1;
      end else if (i_wake_valid && !wake_busy) begin
        o_wake = 1'b1;
      end else if (can_fetch) begin
        o_fetch = 1'b1;
      end else if (can_pick) begin
        o_pick = 1'b1;
      end
    end
  end

  assign o_start = o_fetched_take || o_retx || o_piece || o_pick || o_flush || o_wake || o_fetch;
  assign o_fetch_reserved = fetch_reserved_r;

  op_entry_t start_entry;

  always_comb begin
    start_entry.op = OP_WAKE;
    start_entry.qp = i_wake_qp;
    start_entry.lock = 1'b1;
    start_entry.piece = '0;
    start_entry.fetched = i_fetched;
    if (o_fetched_take) begin
      start_entry.op = OP_FETCHED;
      start_entry.qp = i_fetched.qp;
    end else if (o_retx) begin
      start_entry.op = OP_RETX;
      start_entry.qp = i_retx_qp;
    end else if (o_piece) begin
      start_entry.op = OP_PIECE;
      start_entry.qp = i_piece.qp;
      start_entry.lock = 1'b0;
      start_entry.piece.qp = i_piece.qp;
      start_entry.piece.probe = 1'b0;
      start_entry.piece.urgent = i_piece.urgent;
      start_entry.piece.path_idx = i_piece.path_idx;
      start_entry.piece.sq_idx = i_piece.sq_idx;
      start_entry.piece.wr_psn = i_piece.wr_psn;
      start_entry.piece.psn = i_piece.psn;
      start_entry.piece.psn_end = i_piece.psn + PSN_W'(i_piece.npkts);
    end else if (o_pick) begin
      start_entry.op = OP_PICK;
      start_entry.qp = i_ready_head;
    end else if (o_flush) begin
      start_entry.op = OP_FLUSH;
      start_entry.qp = i_flush_qp;
    end else if (o_fetch) begin
      start_entry.op = OP_FETCH;
      start_entry.qp = i_fetch_head;
    end
  end

  assign o_start_qp = start_entry.qp;
  assign o_start_tag = issue_tag_r;

  // Entries retire in order. A locked op retires once a write-back that the
  // cache took is counted for it, an unlocked one at its decision.
  assign retire = valid_r[retire_tag_r] && decided_r[retire_tag_r]
               && (!entry_r[retire_tag_r].lock || taken_wbs_r != '0 || i_wr_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      decided_r <= '0;
      issue_tag_r <= '0;
      rsp_tag_r <= '0;
      retire_tag_r <= '0;
      taken_wbs_r <= '0;
      retx_in_flight_r <= 1'b0;
      piece_in_flight_r <= 1'b0;
      fetch_reserved_r <= 1'b0;
      pick_turn_r <= 1'b1;
      req_valid_r <= 1'b0;
      rsp_wait_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (o_start) begin
        valid_r[issue_tag_r] <= 1'b1;
        decided_r[issue_tag_r] <= 1'b0;
        issue_tag_r <= issue_tag_r + 1'b1;
      end
      if (i_ctx_rsp_valid) begin
        rsp_tag_r <= rsp_tag_r + 1'b1;
      end
      if (i_decide) begin
        decided_r[i_decide_tag] <= 1'b1;
      end
      if (retire) begin
        valid_r[retire_tag_r] <= 1'b0;
        retire_tag_r <= retire_tag_r + 1'b1;
      end
      taken_wbs_r <= taken_wbs_r + COUNT_W'(i_wr_taken)
                   - COUNT_W'(retire && entry_r[retire_tag_r].lock);

      // One resend and one piece at a time, and a fetch op owns the fetch
      // register from its start to its decision
      if (o_retx) begin
        retx_in_flight_r <= 1'b1;
      end else if (i_decide && entry_r[i_decide_tag].op == OP_RETX) begin
        retx_in_flight_r <= 1'b0;
      end
      if (o_piece) begin
        piece_in_flight_r <= 1'b1;
      end else if (i_decide && entry_r[i_decide_tag].op == OP_PIECE) begin
        piece_in_flight_r <= 1'b0;
      end
      if (o_fetch) begin
        fetch_reserved_r <= 1'b1;
      end else if (i_decide && entry_r[i_decide_tag].op == OP_FETCH) begin
        fetch_reserved_r <= 1'b0;
      end
      if (o_pick) begin
        pick_turn_r <= 1'b0;
      end else if (o_wake || o_flush || o_fetch || o_fetched_take) begin
        pick_turn_r <= 1'b1;
      end

      // Request register
      if (o_start) begin
        req_valid_r <= 1'b1;
      end else if (i_ctx_req_ready) begin
        req_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + COUNT_W'(o_ctx_req_valid && i_ctx_req_ready) - COUNT_W'(i_ctx_rsp_valid);
      if (i_ctx_rsp_valid || outstanding_r == '0) begin
        rsp_wait_r <= '0;
      end else if (rsp_wait_r != '1) begin
        rsp_wait_r <= rsp_wait_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_start) begin
      entry_r[issue_tag_r] <= start_entry;
      req_r.qp <= start_entry.qp;
      req_r.lock <= start_entry.lock;
    end
  end

  assign o_ctx_req_valid = req_valid_r;
  assign o_ctx_req = req_r;
  assign o_rsp_tag = rsp_tag_r;
  assign o_rsp_entry = entry_r[rsp_tag_r];
  assign o_decide_entry = entry_r[i_decide_tag];
  assign o_busy = (valid_r != '0);
  assign o_rsp_waiting = (rsp_wait_r >= 3'd3);

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_splice, o_probe, o_fetched_take, o_retx, o_piece, o_pick, o_flush, o_wake, o_fetch}));

  a_start_in_issue_beat : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_start || o_splice || o_probe) |-> !i_beat);

  a_entries_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start |-> !valid_r[issue_tag_r]);

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_rsp_valid |-> (valid_r[rsp_tag_r] && (outstanding_r != '0)));

  a_decide_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide |-> (valid_r[i_decide_tag] && !decided_r[i_decide_tag]));

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_locks_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(used) <= SCHED_LOCKS);

endmodule
