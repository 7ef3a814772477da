// Formal harness of the held-immediate pool: two bitmaps, PSNs near their base
module fv_resp_held
  import tsh_pkg::*;
  import tsh_resp_pkg::*;
(
  input logic       i_clk,
  input logic [1:0] i_op,
  input logic       i_bitmap,
  input logic [3:0] i_offset,
  input logic [3:0] i_advance,
  input logic       i_run,
  input logic       i_ready
);

  localparam logic [1:0] OP_ALLOC = 2'd1;
  localparam logic [1:0] OP_RELEASE = 2'd2;
  localparam logic [1:0] OP_FLUSH = 2'd3;
  localparam int SPAN = 16;
  localparam int SETTLE = 2;

  typedef logic [SPAN-1:0] span_t;

  // Reset for one cycle, then free running
  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
  end

  // Base PSN of each bitmap, free at the start and in the last 256 before the wrap
  psn_t start_base [2];

  always_ff @(posedge i_clk) begin
    start_base <= start_base;
  end

  // Design under test
  logic                    pick_valid;
  logic [HELD_ENTRY_W-1:0]   pick_idx;
  logic                    alloc;
  logic                    release_load;
  logic                    release_valid;
  psn_t                    release_psn;
  held_word_t              release_word;
  logic                    release_busy;
  logic                    flush;
  logic [HELD_ENTRY_W:0]     used;
  held_word_t              alloc_word;
  psn_t                    base [2];

  tsh_resp_held u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .o_pick_valid     (pick_valid),
    .o_pick_idx       (pick_idx),
    .i_alloc          (alloc),
    .i_alloc_idx      (pick_idx),
    .i_alloc_bitmap   (BITMAP_IDX_W'(i_bitmap)),
    .i_alloc_psn      (8'(base[i_bitmap] + psn_t'(i_offset))),
    .i_alloc_word     (alloc_word),
    .i_release_load   (release_load),
    .i_release_bitmap (BITMAP_IDX_W'(i_bitmap)),
    .i_release_epsn   (base[i_bitmap]),
    .i_release_advance(advance_t'(i_advance)),
    .i_release_run    (i_run),
    .o_release_valid  (release_valid),
    .i_release_ready  (i_ready),
    .o_release_psn    (release_psn),
    .o_release_word   (release_word),
    .o_release_busy   (release_busy),
    .i_flush          (flush),
    .i_flush_bitmap   (BITMAP_IDX_W'(i_bitmap)),
    .o_used           (used)
  );

  // The word carries the entry's own PSN and bitmap, so a released word can be checked
  always_comb begin
    alloc_word.imm        = 32'(psn_t'(base[i_bitmap] + psn_t'(i_offset)));
    alloc_word.msg_length = 32'(i_bitmap);
  end

  // Operations one at a time, as the responder issues them: an allocation only
  // with a free entry offered, every operation only once the pool has settled
  // and no release is running.
  logic       active_r;
  logic       active_bitmap_r;
  logic [3:0] active_advance_r;
  logic [3:0] last_offset_r;
  logic [2:0] settle_r;
  logic       idle;

  assign idle         = rst_n && !active_r && (settle_r >= 3'(SETTLE));
  assign alloc        = idle && (i_op == OP_ALLOC);
  assign release_load = idle && (i_op == OP_RELEASE);
  assign flush        = idle && (i_op == OP_FLUSH);

  // Reference: held offsets from each bitmap's base, and their count
  span_t       held [2];
  int unsigned count;
  logic        fire;
  logic [7:0]  fire_offset;
  logic        done;

  assign fire        = release_valid && i_ready;
  assign fire_offset = 8'(release_psn - base[active_bitmap_r]);
  assign done        = active_r && !release_busy;

  always_comb begin
    count = 0;
    for (int b = 0; b < 2; b++) begin
      count = count + $countones(held[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      settle_r <= '0;
      held[0]  <= '0;
      held[1]  <= '0;
      base[0]  <= start_base[0];
      base[1]  <= start_base[1];
    end else begin
      settle_r <= (settle_r == 3'(SETTLE)) ? settle_r : settle_r + 3'd1;
      if (alloc) begin
        held[i_bitmap][i_offset] <= 1'b1;
        settle_r                 <= '0;
      end
      if (flush) begin
        held[i_bitmap] <= '0;
        settle_r       <= '0;
      end
      if (release_load) begin
        active_r         <= 1'b1;
        active_bitmap_r  <= i_bitmap;
        active_advance_r <= i_advance;
        last_offset_r    <= '0;
      end
      if (fire) begin
        held[active_bitmap_r][fire_offset[3:0]] <= 1'b0;
        last_offset_r                           <= fire_offset[3:0];
      end
      if (done) begin
        active_r                <= 1'b0;
        settle_r                <= '0;
        base[active_bitmap_r]   <= base[active_bitmap_r] + psn_t'(active_advance_r);
        held[active_bitmap_r]   <= held[active_bitmap_r] >> active_advance_r;
      end
    end
  end

  // Environment
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      assume (start_base[b][PSN_W-1:8] == '1);
    end
    if (i_op == OP_ALLOC) begin
      assume (pick_valid && (i_offset >= 4'd1) && (i_offset <= 4'd7) && !held[i_bitmap][i_offset]);
    end
    // The release advances to a PSN that is not held, as ePSN stops at the gap
    if (i_op == OP_RELEASE) begin
      assume ((i_advance >= 4'd1) && (i_advance <= 4'd8) && !held[i_bitmap][i_advance]);
    end
  end

  // Properties, each with a cover of the case that can break it
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      // Released entries leave in PSN order, each once, and only those ePSN passes:
      // when one leaves, no held entry below it is still waiting
      if (fire) begin
        release_order : assert ((held[active_bitmap_r] & ((span_t'(1) << fire_offset[3:0]) - span_t'(1))) == '0);
        release_once : assert ((fire_offset < 8'(SPAN)) && held[active_bitmap_r][fire_offset[3:0]]);
        release_in_range : assert (fire_offset[3:0] < active_advance_r);
        release_data : assert ((release_word.imm == release_psn)
                               && (release_word.msg_length == 32'(active_bitmap_r)));
      end
      release_order_c : cover (fire && (last_offset_r != '0));
      release_once_c : cover (fire && (held[!active_bitmap_r] != '0));
      release_in_range_c : cover (done && ((held[active_bitmap_r] >> active_advance_r) != '0));
      release_data_c : cover (fire && active_bitmap_r && !i_run);

      // Nothing that ePSN passes is left behind
      if (done) begin
        release_all : assert ((held[active_bitmap_r] & ((span_t'(1) << active_advance_r) - span_t'(1))) == '0);
      end
      release_all_c : cover (done && (last_offset_r > 4'd1));

      // The pick offers an entry exactly while one is free, and the count matches
      if (idle) begin
        pick_exact : assert (pick_valid == (count < HELD_ENTRIES));
        pool_count : assert (32'(used) == count);
      end
      pick_exact_c : cover (idle && !pick_valid);
      pool_count_c : cover (flush && (held[i_bitmap] != '0) && (held[!i_bitmap] != '0));
    end
  end

endmodule
