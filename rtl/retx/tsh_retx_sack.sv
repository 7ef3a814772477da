// SACK helpers for the retransmit manager. The highest set bit of an ACK's
// bitmap is found in two stages while the context is being fetched. After the
// write-back, the range engine walks the zero runs of the bitmap below that
// bit, starting at the retransmit mark, and emits each run as one loss range.
// Every search over the 256 bits takes two stages: 16 groups of 16 bits, then
// the group select.
module tsh_retx_sack
  import tsh_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Highest and lowest set bits, two cycles after the bitmap is presented
  input  logic [BITMAP_W-1:0]  i_high_bitmap,
  output logic                 o_high_any,
  output logic [7:0]           o_high,
  output logic [7:0]           o_low,

  // Range engine
  input  logic                 i_load,
  input  logic [QP_W-1:0]      i_load_qp,
  input  logic [PATH_W-1:0]    i_load_path,
  input  logic [BITMAP_W-1:0]  i_load_bitmap,
  input  logic [PSN_W-1:0]     i_load_base,
  input  logic [8:0]           i_load_start,
  input  logic [7:0]           i_load_end,
  output logic                 o_busy,
  output logic                 o_range_valid,
  input  logic                 i_range_ready,
  output loss_range_t          o_range
);

  localparam int GROUPS = 16;
  localparam int GROUP_W = 16;

  typedef enum logic [2:0] {
    E_IDLE,
    E_ZERO_1,
    E_ZERO_2,
    E_ONE_1,
    E_ONE_2,
    E_EMIT
  } engine_e;

  // Stage 1 of a search: per group, whether it holds a hit and where
  function automatic void group_first_zero(input logic [BITMAP_W-1:0] bits,
                                           output logic [GROUPS-1:0] any,
                                           output logic [GROUPS-1:0][3:0] idx);
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = 1'b0;
      idx[g] = '0;
      for (int b = GROUP_W - 1; b >= 0; b--) begin
        if (!bits[g*GROUP_W+b]) begin
          any[g] = 1'b1;
          idx[g] = 4'(b);
        end
      end
    end
  endfunction

  function automatic void group_last_one(input logic [BITMAP_W-1:0] bits,
                                         output logic [GROUPS-1:0] any,
                                         output logic [GROUPS-1:0][3:0] idx);
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = 1'b0;
      idx[g] = '0;
      for (int b = 0; b < GROUP_W; b++) begin
        if (bits[g*GROUP_W+b]) begin
          any[g] = 1'b1;
          idx[g] = 4'(b);
        end
      end
    end
  endfunction

  // Stage 2: pick the first (or last) group with a hit
  function automatic logic [8:0] pick_first(input logic [GROUPS-1:0] any,
                                            input logic [GROUPS-1:0][3:0] idx);
    logic [8:0] pos;
    pos = 9'd256;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (any[g]) begin
        pos = {1'b0, 4'(g), idx[g]};
      end
    end
    return pos;
  endfunction

  function automatic logic [8:0] pick_last(input logic [GROUPS-1:0] any,
                                           input logic [GROUPS-1:0][3:0] idx);
    logic [8:0] pos;
    pos = 9'd256;
    for (int g = 0; g < GROUPS; g++) begin
      if (any[g]) begin
        pos = {1'b0, 4'(g), idx[g]};
      end
    end
    return pos;
  endfunction

  // Ones below a position, so a search starts there
  function automatic logic [BITMAP_W-1:0] below(input logic [8:0] pos);
    logic [BITMAP_W-1:0] mask;
    for (int i = 0; i < BITMAP_W; i++) begin
      mask[i] = (9'(i) < pos);
    end
    return mask;
  endfunction

  // Highest set bit
  logic [GROUPS-1:0]        high_any_r;
  logic [GROUPS-1:0][3:0]   high_idx_r;
  logic [GROUPS-1:0]        high_any_c;
  logic [GROUPS-1:0][3:0]   high_idx_c;
  logic [8:0]               high_pos_r;

  always_comb begin
    group_last_one(i_high_bitmap, high_any_c, high_idx_c);
  end

  always_ff @(posedge i_clk) begin
    high_any_r <= high_any_c;
    high_idx_r <= high_idx_c;
    high_pos_r <= pick_last(high_any_r, high_idx_r);
  end

  assign o_high_any = !high_pos_r[8];
  assign o_high     = high_pos_r[7:0];

  // Lowest set bit, the end of the oldest loss run
  logic [GROUPS-1:0]        low_any_r;
  logic [GROUPS-1:0][3:0]   low_idx_r;
  logic [GROUPS-1:0]        low_any_c;
  logic [GROUPS-1:0][3:0]   low_idx_c;
  logic [8:0]               low_pick;
  logic [7:0]               low_pos_r;

  always_comb begin
    group_first_zero(~i_high_bitmap, low_any_c, low_idx_c);
  end

  assign low_pick = pick_first(low_any_r, low_idx_r);

  always_ff @(posedge i_clk) begin
    low_any_r <= low_any_c;
    low_idx_r <= low_idx_c;
    low_pos_r <= low_pick[8] ? '0 : low_pick[7:0];
  end

  assign o_low = low_pos_r;

  // Range engine
  engine_e                  state_r;
  logic [QP_W-1:0]          qp_r;
  logic [PATH_W-1:0]        path_r;
  logic [BITMAP_W-1:0]      bitmap_r;
  logic [PSN_W-1:0]         base_r;
  logic [8:0]               pos_r;
  logic [8:0]               end_r;
  logic [8:0]               zero_r;
  logic [GROUPS-1:0]        any_r;
  logic [GROUPS-1:0][3:0]   idx_r;
  logic [GROUPS-1:0]        any_c;
  logic [GROUPS-1:0][3:0]   idx_c;
  logic [8:0]               found;
  logic [BITMAP_W-1:0]      search_bits;

  assign found = pick_first(any_r, idx_r);

  always_comb begin
    search_bits = '1;
    if (state_r == E_ZERO_1) begin
      search_bits = bitmap_r | below(pos_r);
    end else if (state_r == E_ONE_1) begin
      search_bits = ~bitmap_r | below(zero_r);
    end
    group_first_zero(search_bits, any_c, idx_c);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
    end else begin
      case (state_r)
        E_IDLE: begin
          if (i_load) begin
            state_r <= E_ZERO_1;
          end
        end
        E_ZERO_1: begin
          state_r <= E_ZERO_2;
        end
        E_ZERO_2: begin
          state_r <= (found < end_r) ? E_ONE_1 : E_IDLE;
        end
        E_ONE_1: begin
          state_r <= E_ONE_2;
        end
        E_ONE_2: begin
          state_r <= E_EMIT;
        end
        E_EMIT: begin
          if (i_range_ready) begin
            state_r <= (pos_r < end_r) ? E_ZERO_1 : E_IDLE;
          end
        end
        default: state_r <= E_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == E_IDLE) && i_load) begin
      qp_r     <= i_load_qp;
      path_r   <= i_load_path;
      bitmap_r <= i_load_bitmap;
      base_r   <= i_load_base;
      pos_r    <= i_load_start;
      end_r    <= {1'b0, i_load_end};
    end
    if ((state_r == E_ZERO_1) || (state_r == E_ONE_1)) begin
      any_r <= any_c;
      idx_r <= idx_c;
    end
    if (state_r == E_ZERO_2) begin
      zero_r <= found;
    end
    // The run ends below the next received PSN, which exists because the
    // search stops below the highest set bit.
    if (state_r == E_ONE_2) begin
      pos_r <= found;
      o_range.qp      <= qp_r;
      o_range.probe   <= 1'b0;
      o_range.go_back <= 1'b0;
      o_range.urgent  <= 1'b0;
      o_range.path_known <= 1'b1;
      o_range.path_idx <= path_r;
      o_range.psn_lo  <= base_r + PSN_W'(zero_r);
      o_range.psn_hi  <= base_r + PSN_W'(found) - PSN_W'(1);
    end
  end

  assign o_busy        = (state_r != E_IDLE);
  assign o_range_valid = (state_r == E_EMIT);

  // Assertions
  a_run_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == E_ONE_2) |-> ((found > zero_r) && (found <= end_r)));

  a_range_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_range_valid && !i_range_ready) |=> (o_range_valid && $stable(o_range)));

  a_load_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (state_r == E_IDLE));

endmodule
