// Resend queues of the scheduler. A piece waits in a pending FIFO for its WQE
// read, then in a ready FIFO for its jobs; urgent pieces (the first quantum of
// a migration resend) have FIFOs of their own and are served first. The head
// piece keeps its progress here while it is sent in several jobs. A head piece
// whose priority is paused stays at the head only while no other resend waits
// behind it. Otherwise it is set aside in a small table without its WQE slot
// and goes back to the retransmit manager as a range once XOFF falls, or, with
// the table full, it is dropped and the manager moves its mark back to it.
module tsh_sched_retx
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
#(
  parameter int RETX_DEPTH = WQE_SLOTS_RETX,
  parameter int URGENT_DEPTH = 4,
  parameter int ASIDE_DEPTH = 16
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [NUM_PRIO-1:0] i_xoff,

  input  logic             i_pending_push,
  input  retx_entry_t      i_pending_data,
  output logic             o_pending_ready,
  output logic             o_urgent_pending_ready,

  input  logic             i_probe_push,
  input  retx_piece_t      i_probe,
  output logic             o_probe_ready,

  input  logic             i_fetched_valid,
  input  fetch_done_t      i_fetched,
  output logic             o_fetched_fire,

  input  logic             i_start,
  output logic             o_valid,
  output logic [QP_W-1:0]  o_next_qp,
  output retx_ready_t      o_head,
  output logic [PSN_W-1:0] o_psn,
  input  logic             i_pop,
  input  logic             i_advance,
  input  logic [PSN_W-1:0] i_advance_psn,

  input  logic             i_piece_waiting,
  output logic             o_aside_go,
  input  logic             i_aside,
  input  logic [2:0]       i_aside_prio,
  input  logic             i_flush,
  input  logic [QP_W-1:0]  i_flush_qp,
  output logic             o_release_valid,
  input  logic             i_release_ready,
  output loss_range_t      o_release,
  output logic             o_release_drop,
  input  logic [QP_W-1:0]  i_query_qp,
  output logic             o_query_hit
);

  localparam int ASIDE_W = $clog2(ASIDE_DEPTH);
  localparam int ASIDE_PKTS_W = 3;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic probe;
    logic [PATH_W-1:0] path_idx;
    logic [PSN_W-1:0] psn;
    logic [ASIDE_PKTS_W-1:0] npkts;
  } aside_t;

  // Pending pieces
  logic pending_valid;
  retx_entry_t pending_head;
  logic [$clog2(RETX_DEPTH+1)-1:0] pending_count;
  logic urgent_pending_valid;
  retx_entry_t urgent_pending_head;
  logic [$clog2(URGENT_DEPTH+1)-1:0] urgent_pending_count;
  retx_entry_t fetched_piece;

  // Ready pieces
  logic rready_push;
  logic rready_push_ready;
  retx_ready_t rready_push_data;
  logic rready_valid;
  retx_ready_t rready_head;
  logic [$clog2(RETX_DEPTH+1)-1:0] rready_count;
  logic urgent_push;
  logic urgent_push_ready;
  logic urgent_valid;
  retx_ready_t urgent_head;
  logic [$clog2(URGENT_DEPTH+1)-1:0] urgent_count;

  // Progress of the head piece
  logic use_urgent_r;
  logic retx_cur_valid_r;
  logic [PSN_W-1:0] retx_cur_psn_r;
  logic urgent_cur_valid_r;
  logic [PSN_W-1:0] urgent_cur_psn_r;

  assign o_fetched_fire = i_fetched_valid && i_fetched.retx
                       && (i_fetched.urgent ? (urgent_pending_valid && urgent_push_ready)
                                            : (pending_valid && rready_push_ready));
  assign fetched_piece = i_fetched.urgent ? urgent_pending_head : pending_head;
  assign o_probe_ready = rready_push_ready;

  tsh_fifo #(
    .WIDTH($bits(retx_entry_t)),
    .DEPTH(RETX_DEPTH)
  ) u_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_pending_push && !i_pending_data.urgent),
    .o_push_ready(o_pending_ready),
    .i_push_data(i_pending_data),
    .o_pop_valid(pending_valid),
    .i_pop_ready(o_fetched_fire && !i_fetched.urgent),
    .o_pop_data(pending_head),
    .o_count(pending_count)
  );

  tsh_fifo #(
    .WIDTH($bits(retx_entry_t)),
    .DEPTH(URGENT_DEPTH)
  ) u_urgent_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_pending_push && i_pending_data.urgent),
    .o_push_ready(o_urgent_pending_ready),
    .i_push_data(i_pending_data),
    .o_pop_valid(urgent_pending_valid),
    .i_pop_ready(o_fetched_fire && i_fetched.urgent),
    .o_pop_data(urgent_pending_head),
    .o_count(urgent_pending_count)
  );

  always_comb begin
    rready_push = 1'b0;
    urgent_push = 1'b0;
    rready_push_data = '0;
    if (o_fetched_fire) begin
      rready_push = (i_fetched.status == ST_OK) && !i_fetched.urgent;
      urgent_push = (i_fetched.status == ST_OK) && i_fetched.urgent;
      rready_push_data.piece = fetched_piece;
      rready_push_data.slot = i_fetched.slot;
    end else if (i_probe_push) begin
      rready_push = 1'b1;
      rready_push_data.piece.qp = i_probe.qp;
      rready_push_data.piece.probe = 1'b1;
      rready_push_data.piece.psn = i_probe.psn;
      rready_push_data.piece.psn_end = i_probe.psn + PSN_W'(1);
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
    .i_pop_ready(i_pop && !use_urgent_r),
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
    .i_pop_ready(i_pop && use_urgent_r),
    .o_pop_data(urgent_head),
    .o_count(urgent_count)
  );

  // Head piece and its progress
  assign o_valid = urgent_valid || rready_valid;
  assign o_head = use_urgent_r ? urgent_head : rready_head;
  assign o_next_qp = urgent_valid ? urgent_head.piece.qp : rready_head.piece.qp;

  always_comb begin
    if (use_urgent_r) begin
      o_psn = urgent_cur_valid_r ? urgent_cur_psn_r : urgent_head.piece.psn;
    end else begin
      o_psn = retx_cur_valid_r ? retx_cur_psn_r : rready_head.piece.psn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_urgent_r <= 1'b0;
      retx_cur_valid_r <= 1'b0;
      urgent_cur_valid_r <= 1'b0;
    end else begin
      if (i_start) begin
        use_urgent_r <= urgent_valid;
      end
      if (i_pop || i_advance) begin
        if (use_urgent_r) begin
          urgent_cur_valid_r <= i_advance;
        end else begin
          retx_cur_valid_r <= i_advance;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && use_urgent_r) begin
      urgent_cur_psn_r <= i_advance_psn;
    end else if (i_advance) begin
      retx_cur_psn_r <= i_advance_psn;
    end
  end

  // Set-aside table
  logic [ASIDE_DEPTH-1:0] aside_valid_r;
  aside_t aside_r [ASIDE_DEPTH];
  logic [2:0] aside_prio_r [ASIDE_DEPTH];
  logic [ASIDE_DEPTH-1:0] aside_free;
  logic [ASIDE_DEPTH-1:0] aside_out;
  logic [ASIDE_DEPTH-1:0] aside_gone;
  logic [ASIDE_W-1:0] aside_free_idx;
  logic [ASIDE_W-1:0] aside_out_idx;
  logic aside_load;
  logic aside_room;
  logic aside_drop;
  logic contention;
  aside_t aside_new;
  aside_t aside_pick;
  loss_range_t release_nxt;
  loss_range_t drop_nxt;
  logic release_valid_r;
  logic release_drop_r;
  loss_range_t release_r;
  logic [PSN_W-1:0] head_end;

  assign head_end = o_head.piece.psn_end;

  // Another resend waits behind the head
  assign contention = (int'(rready_count) + int'(urgent_count) > 1) || pending_valid || urgent_pending_valid
                   || i_piece_waiting;

  always_comb begin
    aside_new.qp = o_head.piece.qp;
    aside_new.probe = o_head.piece.probe;
    aside_new.path_idx = o_head.piece.path_idx;
    aside_new.psn = o_psn;
    aside_new.npkts = ASIDE_PKTS_W'(head_end - o_psn);
  end

  // A flush clears its QP's entries, and an entry of a paused priority stays
  always_comb begin
    aside_free_idx = '0;
    aside_out_idx = '0;
    for (int i = 0; i < ASIDE_DEPTH; i++) begin
      aside_free[i] = !aside_valid_r[i];
      aside_gone[i] = i_flush && (aside_r[i].qp == i_flush_qp);
      aside_out[i] = aside_valid_r[i] && !i_xoff[aside_prio_r[i]] && !aside_gone[i];
    end
    for (int i = ASIDE_DEPTH - 1; i >= 0; i--) begin
      if (aside_free[i]) begin
        aside_free_idx = ASIDE_W'(i);
      end
      if (aside_out[i]) begin
        aside_out_idx = ASIDE_W'(i);
      end
    end
  end

  // A paused head leaves only when another resend waits, and then into the
  // table or, with the table full, out as a drop through the output register
  assign aside_room = (aside_free != '0);
  assign o_aside_go = contention && (aside_room || !release_valid_r);
  assign aside_drop = i_aside && !aside_room;
  assign aside_load = (aside_out != '0) && !aside_drop && (!release_valid_r || i_release_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aside_valid_r <= '0;
      release_valid_r <= 1'b0;
      release_drop_r <= 1'b0;
    end else begin
      aside_valid_r <= aside_valid_r & ~aside_gone;
      if (aside_load) begin
        aside_valid_r[aside_out_idx] <= 1'b0;
      end
      if (i_aside && aside_room) begin
        aside_valid_r[aside_free_idx] <= 1'b1;
      end
      if (aside_drop || aside_load) begin
        release_valid_r <= 1'b1;
        release_drop_r <= aside_drop;
      end else if (i_release_ready || (i_flush && (release_r.qp == i_flush_qp))) begin
        release_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_aside && aside_room) begin
      aside_r[aside_free_idx] <= aside_new;
      aside_prio_r[aside_free_idx] <= i_aside_prio;
    end
    if (aside_drop) begin
      release_r <= drop_nxt;
    end else if (aside_load) begin
      release_r <= release_nxt;
    end
  end

  // Back to the retransmit manager as an ordinary range on the piece's path
  assign aside_pick = aside_r[aside_out_idx];

  always_comb begin
    drop_nxt = '0;
    drop_nxt.qp = aside_new.qp;
    drop_nxt.probe = aside_new.probe;
    drop_nxt.path_known = 1'b1;
    drop_nxt.path_idx = aside_new.path_idx;
    drop_nxt.psn_lo = aside_new.psn;
    drop_nxt.psn_hi = aside_new.psn;
  end

  always_comb begin
    release_nxt = '0;
    release_nxt.qp = aside_pick.qp;
    release_nxt.probe = aside_pick.probe;
    release_nxt.path_known = 1'b1;
    release_nxt.path_idx = aside_pick.path_idx;
    release_nxt.psn_lo = aside_pick.psn;
    release_nxt.psn_hi = aside_pick.probe ? aside_pick.psn
                       : aside_pick.psn + PSN_W'(aside_pick.npkts) - PSN_W'(1);
  end

  assign o_release_valid = release_valid_r;
  assign o_release = release_r;
  assign o_release_drop = release_drop_r;

  // Set-aside resends of one QP, for the retransmit manager's expiry
  logic query_hit_r;
  logic [ASIDE_DEPTH-1:0] query_match;

  always_comb begin
    for (int i = 0; i < ASIDE_DEPTH; i++) begin
      query_match[i] = aside_valid_r[i] && (aside_r[i].qp == i_query_qp);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_hit_r <= 1'b0;
    end else begin
      query_hit_r <= (query_match != '0)
                  || (release_valid_r && !release_drop_r && (release_r.qp == i_query_qp));
    end
  end

  assign o_query_hit = query_hit_r;

  a_aside_go : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aside |-> o_aside_go && i_pop && o_valid);

  a_aside_size : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_aside && !o_head.piece.probe) |-> psn_lt(o_psn, head_end) && ((head_end - o_psn) <= PSN_W'(4)));

  a_release_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_release_valid && !i_release_ready && !i_flush) |=> (o_release_valid && $stable(o_release)));

  a_fetched_retx_matched : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fetched_valid && i_fetched.retx) |-> (i_fetched.urgent ? urgent_pending_valid : pending_valid));

  a_retx_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(pending_count) + int'(rready_count) + int'(urgent_count) + int'(urgent_pending_count)
    <= 2 * RETX_DEPTH + 2 * URGENT_DEPTH);

  a_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pop || i_advance) |-> o_valid);

endmodule
