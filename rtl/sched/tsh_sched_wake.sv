// Pending wakes of the scheduler. A doorbell or ACK wake only sets the QP's
// bit, so neither ever waits. A two-stage search offers the next pending QP at
// or after a rotating word pointer, skipping QPs whose stale link is still
// threaded in a list. The linked bits are kept here for that reason.
module tsh_sched_wake
  import tsh_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,

  input  logic            i_db_valid,
  input  logic [QP_W-1:0] i_db_qp,
  input  logic            i_ack_valid,
  input  logic [QP_W-1:0] i_ack_qp,

  output logic            o_valid,
  output logic [QP_W-1:0] o_qp,
  input  logic            i_take,

  input  logic            i_link_set,
  input  logic [QP_W-1:0] i_link_set_qp,
  input  logic            i_link_clear,
  input  logic [QP_W-1:0] i_link_clear_qp
);

  localparam int WORD_BITS = 32;
  localparam int WORDS = NUM_QP / WORD_BITS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BIT_W = $clog2(WORD_BITS);

  logic [NUM_QP-1:0] pending_r;
  logic [NUM_QP-1:0] linked_r;
  logic [NUM_QP-1:0] eligible;
  logic [WORDS-1:0] word_nonzero;
  logic [WORDS-1:0] word_ahead;
  logic [WORD_W-1:0] pointer_r;
  logic [WORD_W-1:0] word_pick;
  logic word_found;
  logic word_valid_r;
  logic [WORD_W-1:0] word_r;
  logic [WORD_BITS-1:0] word_bits;
  logic [BIT_W-1:0] bit_pick;
  logic cand_valid_r;
  logic [QP_W-1:0] cand_r;

  assign eligible = pending_r & ~linked_r;

  // Stage 1: first nonzero word at or after the pointer
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      word_nonzero[w] = |eligible[w*WORD_BITS+:WORD_BITS];
      word_ahead[w] = word_nonzero[w] && (w >= int'(pointer_r));
    end
    word_found = |word_nonzero;
    word_pick = '0;
    for (int w = WORDS - 1; w >= 0; w--) begin
      if (word_nonzero[w]) word_pick = WORD_W'(w);
    end
    if (|word_ahead) begin
      for (int w = WORDS - 1; w >= 0; w--) begin
        if (word_ahead[w]) word_pick = WORD_W'(w);
      end
    end
  end

  // Stage 2: lowest eligible bit of that word
  assign word_bits = eligible[word_r*WORD_BITS+:WORD_BITS];

  always_comb begin
    bit_pick = '0;
    for (int b = WORD_BITS - 1; b >= 0; b--) begin
      if (word_bits[b]) bit_pick = BIT_W'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      cand_valid_r <= 1'b0;
      pointer_r <= '0;
    end else begin
      word_valid_r <= word_found;
      cand_valid_r <= word_valid_r && (word_bits != '0) && !i_take;
      if (i_take) begin
        pointer_r <= o_qp[QP_W-1:BIT_W] + WORD_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_pick;
    cand_r <= {word_r, bit_pick};
  end

  // A candidate is offered only while it is still pending and unlinked
  assign o_valid = cand_valid_r && pending_r[cand_r] && !linked_r[cand_r];
  assign o_qp = cand_r;

  // Wakes set their bit after the take clears it, so a wake in the cycle of
  // the take is kept for another op.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      linked_r <= '0;
    end else begin
      if (i_take) begin
        pending_r[o_qp] <= 1'b0;
      end
      if (i_db_valid) begin
        pending_r[i_db_qp] <= 1'b1;
      end
      if (i_ack_valid) begin
        pending_r[i_ack_qp] <= 1'b1;
      end
      if (i_link_clear) begin
        linked_r[i_link_clear_qp] <= 1'b0;
      end
      if (i_link_set) begin
        linked_r[i_link_set_qp] <= 1'b1;
      end
    end
  end


  a_take_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_valid);

  a_one_list : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_set |-> !linked_r[i_link_set_qp]);

  a_popped_linked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_clear |-> linked_r[i_link_clear_qp]);

endmodule
