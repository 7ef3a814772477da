// Held-immediate pool of the responder. Every bitmap shares the entries:
// a tag in registers says which bitmap and PSN an entry holds, and the
// immediate and length sit in a RAM at the same index. A release marks the
// entries that the new ePSN passes and then walks the PSNs one a cycle, so
// the entries leave in PSN order without a search, each freed as it leaves.
module tsh_resp_held
  import tsh_pkg::*;
  import tsh_resp_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  output logic                    o_pick_valid,
  output entry_t                  o_pick_idx,
  input  logic                    i_alloc,
  input  entry_t                  i_alloc_idx,
  input  logic [BITMAP_IDX_W-1:0] i_alloc_bitmap,
  input  logic [7:0]              i_alloc_psn,
  input  held_word_t              i_alloc_word,
  input  logic                    i_release_load,
  input  logic [BITMAP_IDX_W-1:0] i_release_bitmap,
  input  psn_t                    i_release_epsn,
  input  advance_t                i_release_advance,
  input  logic                    i_release_run,
  output logic                    o_release_valid,
  input  logic                    i_release_ready,
  output psn_t                    o_release_psn,
  output held_word_t              o_release_word,
  output logic                    o_release_busy,
  input  logic                    i_flush,
  input  logic [BITMAP_IDX_W-1:0] i_flush_bitmap,
  output logic [HELD_ENTRY_W:0]   o_used
);

  typedef logic [HELD_GROUP_W-1:0] member_t;
  typedef logic [HELD_GROUPS_W-1:0] group_t;

  // Tags, and a count of the entries in use in each group
  typedef logic [HELD_GROUP_W:0] count_t;

  logic [HELD_ENTRIES-1:0] valid_r;
  logic [BITMAP_IDX_W-1:0] bitmap_r [HELD_ENTRIES];
  logic [7:0]              psn_r [HELD_ENTRIES];
  count_t                  used_r [HELD_GROUPS];
  logic [HELD_ENTRIES-1:0] flush_hit;
  group_t                  alloc_group;
  logic                    take;
  group_t                  take_group;
  entry_t                  take_idx;

  assign alloc_group = i_alloc_idx[HELD_ENTRY_W-1-:HELD_GROUPS_W];

  always_comb begin
    for (int e = 0; e < HELD_ENTRIES; e++) begin
      flush_hit[e] = i_flush && valid_r[e] && (bitmap_r[e] == i_flush_bitmap);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int g = 0; g < HELD_GROUPS; g++) begin
        used_r[g] <= '0;
      end
    end else if (i_alloc) begin
      valid_r[i_alloc_idx] <= 1'b1;
      used_r[alloc_group]  <= used_r[alloc_group] + count_t'(1);
    end else if (take) begin
      valid_r[take_idx]  <= 1'b0;
      used_r[take_group] <= used_r[take_group] - count_t'(1);
    end else if (i_flush) begin
      valid_r <= valid_r & ~flush_hit;
      for (int g = 0; g < HELD_GROUPS; g++) begin
        used_r[g] <= used_r[g] - count_t'($countones(flush_hit[g*HELD_GROUP+:HELD_GROUP]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      bitmap_r[i_alloc_idx] <= i_alloc_bitmap;
      psn_r[i_alloc_idx]    <= i_alloc_psn;
    end
  end

  // Entries in use, for the testbench and the proofs
  always_comb begin
    o_used = '0;
    for (int g = 0; g < HELD_GROUPS; g++) begin
      o_used = o_used + (HELD_ENTRY_W + 1)'(used_r[g]);
    end
  end

  // Free pick: lowest free entry of each group, then the lowest group
  logic [HELD_GROUPS-1:0] free_any_r;
  member_t                free_idx_r [HELD_GROUPS];
  logic                   pick_valid_r;
  entry_t                 pick_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_any_r   <= '0;
      pick_valid_r <= 1'b0;
      pick_idx_r   <= '0;
    end else begin
      for (int g = 0; g < HELD_GROUPS; g++) begin
        free_any_r[g] <= !(&valid_r[g*HELD_GROUP+:HELD_GROUP]);
        free_idx_r[g] <= '0;
        for (int m = HELD_GROUP - 1; m >= 0; m--) begin
          if (!valid_r[g*HELD_GROUP+m]) begin
            free_idx_r[g] <= member_t'(m);
          end
        end
      end
      pick_valid_r <= |free_any_r;
      pick_idx_r   <= '0;
      for (int g = HELD_GROUPS - 1; g >= 0; g--) begin
        if (free_any_r[g]) begin
          pick_idx_r <= {group_t'(g), free_idx_r[g]};
        end
      end
    end
  end

  assign o_pick_valid = pick_valid_r;
  assign o_pick_idx   = pick_idx_r;

  // Release set: the bitmap's entries whose offset from the old ePSN is below the advance
  logic [HELD_ENTRIES-1:0] release_r;
  logic [HELD_ENTRIES-1:0] match_r;
  psn_t                    walk_psn_r;
  psn_t                    match_psn_r;
  logic                    step;

  always_ff @(posedge i_clk) begin
    logic [7:0] offset;
    if (!i_rst_n) begin
      release_r <= '0;
      match_r   <= '0;
    end else if (i_release_load) begin
      for (int e = 0; e < HELD_ENTRIES; e++) begin
        offset       = psn_r[e] - i_release_epsn[7:0];
        release_r[e] <= valid_r[e] && (bitmap_r[e] == i_release_bitmap)
                        && ({1'b0, offset} < i_release_advance);
      end
      match_r <= '0;
    end else if (step) begin
      for (int e = 0; e < HELD_ENTRIES; e++) begin
        match_r[e]   <= release_r[e] && (psn_r[e] == walk_psn_r[7:0]);
        release_r[e] <= release_r[e] && (psn_r[e] != walk_psn_r[7:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_load) begin
      walk_psn_r <= i_release_epsn + psn_t'(1);
    end else if (step) begin
      walk_psn_r  <= walk_psn_r + psn_t'(1);
      match_psn_r <= walk_psn_r;
    end
  end

  // Group encode of the match, then the group select and the word read
  logic [HELD_GROUPS-1:0] group_any_r;
  member_t                group_idx_r [HELD_GROUPS];
  psn_t                   group_psn_r;
  logic                   group_valid_r;
  logic                   out_valid_r;
  psn_t                   out_psn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_any_r   <= '0;
      group_valid_r <= 1'b0;
    end else if (i_release_load) begin
      group_any_r   <= '0;
      group_valid_r <= 1'b0;
    end else if (step) begin
      group_valid_r <= match_r != '0;
      for (int g = 0; g < HELD_GROUPS; g++) begin
        group_any_r[g] <= |match_r[g*HELD_GROUP+:HELD_GROUP];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    member_t idx;
    if (step) begin
      group_psn_r <= match_psn_r;
      for (int g = 0; g < HELD_GROUPS; g++) begin
        idx = '0;
        for (int m = 0; m < HELD_GROUP; m++) begin
          if (match_r[g*HELD_GROUP+m]) begin
            idx = idx | member_t'(m);
          end
        end
        group_idx_r[g] <= idx;
      end
    end
  end

  // The match is one-hot, so the encodes above and the select below are plain ORs
  always_comb begin
    take_group = '0;
    for (int g = 0; g < HELD_GROUPS; g++) begin
      if (group_any_r[g]) begin
        take_group = take_group | group_t'(g);
      end
    end
  end

  assign step     = i_release_run && (!out_valid_r || i_release_ready);
  assign take     = step && group_valid_r;
  assign take_idx = {take_group, group_idx_r[take_group]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (step) begin
      out_valid_r <= take;
    end else if (i_release_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      out_psn_r <= group_psn_r;
    end
  end

  tsh_ram_sp #(
    .WIDTH($bits(held_word_t)),
    .DEPTH(HELD_ENTRIES)
  ) u_words (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (i_alloc || take)),
    .i_we   (i_alloc),
    .i_addr (i_alloc ? i_alloc_idx : take_idx),
    .i_wdata(i_alloc_word),
    .o_rdata(o_release_word)
  );

  assign o_release_valid = out_valid_r;
  assign o_release_psn   = out_psn_r;
  assign o_release_busy  = (release_r != '0) || (match_r != '0) || group_valid_r || out_valid_r;

  // Assertions
  for (genvar g = 0; g < HELD_GROUPS; g++) begin : g_count_check
    a_free_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($countones(~valid_r[g*HELD_GROUP+:HELD_GROUP]) + 32'(used_r[g])) == HELD_GROUP);
  end

  a_alloc_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> (o_pick_valid && (i_alloc_idx == o_pick_idx) && !valid_r[i_alloc_idx]));

  a_take_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> valid_r[take_idx]);

  a_release_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((release_r | match_r) & ~valid_r) == '0);

  a_match_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(match_r));

  a_ops_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_alloc, i_release_load, i_flush, take}));

  a_no_alloc_in_release : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_busy |-> !(i_alloc || i_flush || i_release_load));

  a_release_held_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_release_valid && !i_release_ready) |=> (o_release_valid && $stable(o_release_psn)
                                                && $stable(o_release_word)));

endmodule
