// Input buffers of the scheduler. Retransmit pieces, flushes and fetch
// results end at flops, so none of their port readies depends on what the
// sequencer starts in the same cycle.
module tsh_sched_in
  import tsh_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_run,

  input  logic            i_piece_valid,
  output logic            o_piece_ready,
  input  retx_piece_t     i_piece,
  output logic            o_piece_valid,
  output retx_piece_t     o_piece,
  input  logic            i_piece_take,

  input  logic            i_flush_valid,
  output logic            o_flush_ready,
  input  err_req_t        i_flush,
  output logic            o_flush_valid,
  output logic [QP_W-1:0] o_flush_qp,
  input  logic            i_flush_take,

  input  logic            i_fetched_valid,
  output logic            o_fetched_ready,
  input  fetch_done_t     i_fetched,
  output logic            o_fetched_valid,
  output fetch_done_t     o_fetched,
  input  logic            i_fetched_take
);

  logic piece_in_ready;
  logic urgent_skid_ready;
  logic ordinary_skid_ready;
  logic urgent_piece_valid;
  retx_piece_t urgent_piece;
  logic ordinary_piece_valid;
  retx_piece_t ordinary_piece;
  logic flush_in_ready;
  logic fetched_held_r;
  fetch_done_t fetched_held_data_r;

  // Urgent and ordinary pieces wait in skid buffers of their own, so the
  // piece port ends at flops and an urgent piece still passes an ordinary one
  // that waits for its fetch register.
  assign piece_in_ready = urgent_skid_ready && ordinary_skid_ready;
  assign o_piece_ready = i_run && piece_in_ready;

  tsh_skid #(
    .WIDTH($bits(retx_piece_t))
  ) u_urgent_piece (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_piece_valid && i_piece.urgent && o_piece_ready),
    .o_ready(urgent_skid_ready),
    .i_data(i_piece),
    .o_valid(urgent_piece_valid),
    .i_ready(i_piece_take),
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
    .i_ready(i_piece_take && !urgent_piece_valid),
    .o_data(ordinary_piece)
  );

  assign o_piece_valid = urgent_piece_valid || ordinary_piece_valid;
  assign o_piece = urgent_piece_valid ? urgent_piece : ordinary_piece;

  // Flushes come through a skid buffer too
  assign o_flush_ready = i_run && flush_in_ready;

  tsh_skid #(
    .WIDTH(QP_W)
  ) u_flush (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_flush_valid && o_flush_ready),
    .o_ready(flush_in_ready),
    .i_data(i_flush.qp),
    .o_valid(o_flush_valid),
    .i_ready(i_flush_take),
    .o_data(o_flush_qp)
  );

  // A fetch result that the sequencer cannot start on at once waits in a skid
  // register, so the port ready comes from a flop. A result that can start
  // goes straight in, which keeps the landing of a migration resend on time.
  assign o_fetched_ready = i_run && !fetched_held_r;
  assign o_fetched_valid = fetched_held_r || (i_fetched_valid && o_fetched_ready);
  assign o_fetched = fetched_held_r ? fetched_held_data_r : i_fetched;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_held_r <= 1'b0;
    end else begin
      fetched_held_r <= o_fetched_valid && !i_fetched_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fetched_held_r) begin
      fetched_held_data_r <= i_fetched;
    end
  end

  a_fetched_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetched_take |-> o_fetched_valid);

  a_fetched_held_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetched_held_r && !i_fetched_take) |=> (fetched_held_r && $stable(fetched_held_data_r)));

  a_piece_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_piece_take |-> o_piece_valid);

endmodule
