// Held-immediate pool properties as concurrent SVA, bound into tsh_resp_held
module fv_resp_held_sva
  import tsh_pkg::*;
  import tsh_resp_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    o_pick_valid,
  input logic                    i_alloc,
  input logic [BITMAP_IDX_W-1:0] i_alloc_bitmap,
  input logic [7:0]              i_alloc_psn,
  input held_word_t              i_alloc_word,
  input logic                    i_release_load,
  input logic [BITMAP_IDX_W-1:0] i_release_bitmap,
  input psn_t                    i_release_epsn,
  input advance_t                i_release_advance,
  input logic                    o_release_valid,
  input logic                    i_release_ready,
  input psn_t                    o_release_psn,
  input held_word_t              o_release_word,
  input logic                    o_release_busy,
  input logic                    i_flush,
  input logic [BITMAP_IDX_W-1:0] i_flush_bitmap,
  input logic [HELD_ENTRY_W:0]     o_used
);

  localparam int SETTLE = 2;

  // Held words by bitmap and PSN low byte, and the running release
  held_word_t  held [NUM_BITMAPS][logic [7:0]];
  int unsigned count;
  logic        active;
  logic [BITMAP_IDX_W-1:0] active_bitmap;
  psn_t        active_epsn;
  advance_t    active_advance;
  int          last_offset;
  int          settle;
  logic        fire;
  int          fire_offset;
  logic        fire_held;
  logic        fire_data_ok;
  logic        left_behind;
  logic        held_below;

  assign fire = o_release_valid && i_release_ready;

  always_comb begin
    logic [7:0] key;
    fire_offset  = int'(8'(o_release_psn - active_epsn));
    key          = 8'(o_release_psn);
    fire_held    = held[active_bitmap].exists(key);
    fire_data_ok = fire_held && (held[active_bitmap][key] == o_release_word);
    left_behind  = 1'b0;
    held_below   = 1'b0;
    foreach (held[active_bitmap][psn]) begin
      if (int'(8'(psn - active_epsn[7:0])) < int'(active_advance)) begin
        left_behind = 1'b1;
      end
      if (int'(8'(psn - active_epsn[7:0])) < fire_offset) begin
        held_below = 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BITMAPS; b++) begin
        held[b].delete();
      end
      count  = 0;
      active = 1'b0;
      settle = 0;
    end else begin
      settle = settle + 1;
      if (fire) begin
        if (fire_held) begin
          held[active_bitmap].delete(8'(o_release_psn));
          count--;
        end
        last_offset = fire_offset;
      end
      if (active && !o_release_busy) begin
        active = 1'b0;
        settle = 0;
      end
      if (i_alloc) begin
        held[i_alloc_bitmap][i_alloc_psn] = i_alloc_word;
        count++;
        settle = 0;
      end
      if (i_flush) begin
        count = count - held[i_flush_bitmap].num();
        held[i_flush_bitmap].delete();
        settle = 0;
      end
      if (i_release_load) begin
        active         = 1'b1;
        active_bitmap  = i_release_bitmap;
        active_epsn    = i_release_epsn;
        active_advance = i_release_advance;
        last_offset    = 0;
      end
    end
  end

  // Released entries leave in PSN order, each once, with their own word, and only those ePSN passes
  a_fv_release_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> ((fire_offset > last_offset) && !held_below));

  a_fv_release_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> fire_held);

  a_fv_release_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> (fire_offset < int'(active_advance)));

  a_fv_release_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> fire_data_ok);

  // Nothing that ePSN passes is left behind
  a_fv_release_all : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active && !o_release_busy && !i_release_load) |-> !left_behind);

  // The pick offers an entry exactly while one is free, and the count matches
  a_fv_pick_exact : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!active && (settle >= SETTLE)) |-> (o_pick_valid == (count < HELD_ENTRIES)));

  a_fv_pool_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !active |-> (32'(o_used) == count));

endmodule

bind tsh_resp_held fv_resp_held_sva u_fv_resp_held_sva (.*);
