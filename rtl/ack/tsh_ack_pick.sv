// Per-QP request bits and their picker. A request sets its QP's bit, and the
// picker offers the first QP after the last one picked, in QP order: a group of
// 32 first, then a bit in it, one cycle each. It starts only while no offer is
// out, so a bit it finds is still set when offered. A request to an idle
// picker, with no bit set, is offered in the next cycle. A bit can also be
// dropped when another operation of its QP has done its work.
module tsh_ack_pick
  import tsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_set_valid,
    input logic [QP_W-1:0] i_set_qp,
    input logic            i_drop_valid,
    input logic [QP_W-1:0] i_drop_qp,

    output logic            o_valid,
    output logic [QP_W-1:0] o_qp,
    input  logic            i_take
);

  localparam int GROUP_W = 5;
  localparam int GROUP_BITS = 1 << GROUP_W;
  localparam int GROUPS = NUM_QP >> GROUP_W;
  localparam int GROUP_IDX_W = QP_W - GROUP_W;

  logic [     NUM_QP-1:0] pending_r;
  logic [     GROUPS-1:0] group_any;
  logic [GROUP_IDX_W-1:0] group_pick;
  logic                   group_found;
  logic [ GROUP_BITS-1:0] above_last;
  logic                   same_group;
  logic [    GROUP_W-1:0] bit_pick;
  logic                   busy_r;
  logic                   valid_r;
  logic [GROUP_IDX_W-1:0] pick_group_r;
  logic [ GROUP_BITS-1:0] pick_bits_r;
  logic [GROUP_IDX_W-1:0] last_group_r;
  logic [    GROUP_W-1:0] last_bit_r;
  logic [       QP_W-1:0] qp_r;
  logic                   start;
  logic                   direct;
  logic                   drop;
  logic                   withdraw;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = (pending_r[g*GROUP_BITS+:GROUP_BITS] != '0);
    end
  end

  // The last group's bits after the last pick, then the first group after
  // it with a bit set, else the first group at all
  always_comb begin
    logic                   upper_any;
    logic [GROUP_IDX_W-1:0] upper_pick;
    logic [GROUP_IDX_W-1:0] lower_pick;
    above_last = pending_r[last_group_r*GROUP_BITS+:GROUP_BITS]
                 & (({GROUP_BITS{1'b1}} << last_bit_r) << 1);
    same_group = (above_last != '0);
    group_found = 1'b0;
    upper_any = 1'b0;
    upper_pick = '0;
    lower_pick = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_found = 1'b1;
        lower_pick  = GROUP_IDX_W'(g);
        if (GROUP_IDX_W'(g) > last_group_r) begin
          upper_any  = 1'b1;
          upper_pick = GROUP_IDX_W'(g);
        end
      end
    end
    group_pick = same_group ? last_group_r : upper_any ? upper_pick : lower_pick;
  end

  always_comb begin
    bit_pick = '0;
    for (int b = GROUP_BITS - 1; b >= 0; b--) begin
      if (pick_bits_r[b]) begin
        bit_pick = GROUP_W'(b);
      end
    end
  end

  // No bit is dropped while a group is picked, so that an offer always has its
  // bit. Dropping the bit on offer withdraws the offer. A request that lands as
  // its QP is taken or dropped keeps the bit set, because the operation may
  // have read the context before the request's change.
  assign start    = !busy_r && !valid_r && group_found;
  assign direct   = !busy_r && !valid_r && !group_found && i_set_valid;
  assign drop     = i_drop_valid && !busy_r && !start;
  assign withdraw = drop && valid_r && (qp_r == i_drop_qp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      busy_r       <= 1'b0;
      valid_r      <= 1'b0;
      last_group_r <= '1;
      last_bit_r   <= '1;
    end else begin
      if (i_take) begin
        pending_r[qp_r] <= 1'b0;
      end
      if (drop) begin
        pending_r[i_drop_qp] <= 1'b0;
      end
      if (i_set_valid) begin
        pending_r[i_set_qp] <= 1'b1;
      end
      if (direct) begin
        valid_r      <= 1'b1;
        last_group_r <= i_set_qp[QP_W-1:GROUP_W];
        last_bit_r   <= i_set_qp[GROUP_W-1:0];
      end else if (start) begin
        busy_r <= 1'b1;
      end else if (busy_r) begin
        busy_r       <= 1'b0;
        valid_r      <= 1'b1;
        last_group_r <= pick_group_r;
        last_bit_r   <= bit_pick;
      end else if (i_take || withdraw) begin
        valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!busy_r && !valid_r) begin
      pick_group_r <= group_pick;
      pick_bits_r  <= same_group ? above_last : pending_r[group_pick*GROUP_BITS+:GROUP_BITS];
    end
    if (direct) begin
      qp_r <= i_set_qp;
    end else if (busy_r) begin
      qp_r <= {pick_group_r, bit_pick};
    end
  end

  assign o_valid = valid_r;
  assign o_qp    = qp_r;

  // Assertions
  a_take_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_take && withdraw));

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> valid_r);

  a_offer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> pending_r[qp_r]);

  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r && !i_take && !withdraw) |=> (valid_r && $stable(
      qp_r
  )));

  a_found_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> (pick_bits_r != '0));

endmodule
