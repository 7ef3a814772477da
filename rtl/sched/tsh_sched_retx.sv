// Resend queues of the scheduler. A piece waits in a pending FIFO for its WQE
// read, then in a ready FIFO for its jobs; urgent pieces (the first quantum of
// a migration resend) have FIFOs of their own and are served first. The head
// piece keeps its progress here while it is sent in several jobs.
module tsh_sched_retx
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
#(
  parameter int RETX_DEPTH = WQE_SLOTS_RETX,
  parameter int URGENT_DEPTH = 4
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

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
  input  logic [PSN_W-1:0] i_advance_psn
);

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

  a_fetched_retx_matched : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fetched_valid && i_fetched.retx) |-> (i_fetched.urgent ? urgent_pending_valid : pending_valid));

  a_retx_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(pending_count) + int'(rready_count) + int'(urgent_count) + int'(urgent_pending_count)
    <= 2 * RETX_DEPTH + 2 * URGENT_DEPTH);

  a_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pop || i_advance) |-> o_valid);

endmodule
