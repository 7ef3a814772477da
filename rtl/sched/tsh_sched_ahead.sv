// Read-ahead chains of the scheduler. A QP's WQEs read ahead of the one in use
// hang behind its head slot, linked per new-data slot (the table has an entry
// for every slot index, so no read runs past it), and the head's entry
// counts those landed and issued. The decision of each op sends one order for
// its head slot (a new head comes in as the landed slot), and slots that the
// order gives back leave one a cycle.
module tsh_sched_ahead
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic [SLOT_W-1:0] i_head,
  input  logic [SLOT_W-1:0] i_landed,
  output chain_t            o_chain,

  input  logic              i_cmd_valid,
  input  chain_cmd_t        i_cmd,

  output logic              o_free_valid,
  output logic [SLOT_W-1:0] o_free_slot
);

  localparam int FREE_MAX = AHEAD_MAX + 2;
  localparam int ENTRIES = 1 << SLOT_W;

  typedef logic [AHEAD_W-1:0] count_t;

  // Chain table
  logic [SLOT_W-1:0] next_r[ENTRIES];
  logic [SLOT_W-1:0] tail_r[ENTRIES];
  count_t landed_r[ENTRIES];
  count_t issued_r[ENTRIES];
  logic [ENTRIES-1:0] done_r;
  logic [ENTRIES-1:0] release_r;
  logic [ENTRIES-1:0] turn_r;

  // Free walker
  logic [FREE_MAX-1:0] walk_valid_r;
  logic [SLOT_W-1:0] walk_slot_r[FREE_MAX];
  logic [FREE_MAX-1:0] load_valid;
  logic [SLOT_W-1:0] load_slot[FREE_MAX];

  logic [SLOT_W-1:0] head_next;
  logic [SLOT_W-1:0] chain_second;
  logic [SLOT_W-1:0] chain_third;
  logic [SLOT_W-1:0] new_head;
  count_t new_issued;
  logic head_leaves;

  assign head_next = next_r[i_head];
  assign chain_second = next_r[head_next];
  assign chain_third = next_r[chain_second];

  always_comb begin
    o_chain.done = done_r[i_head];
    o_chain.releasing = release_r[i_head];
    o_chain.turn_open = turn_r[i_head];
    o_chain.landed = landed_r[i_head];
    o_chain.issued = issued_r[i_head];
    o_chain.next = head_next;
  end

  // Head after the order, and its issued count
  always_comb begin
    new_head = i_head;
    new_issued = issued_r[i_head];
    if (i_cmd.promote) begin
      new_head = head_next;
      new_issued = issued_r[i_head] - count_t'(1);
    end else if (i_cmd.land_head) begin
      new_head = i_landed;
      new_issued = issued_r[i_head] - count_t'(1);
    end else if (i_cmd.land_drop) begin
      new_issued = issued_r[i_head] - count_t'(1);
    end else if (i_cmd.init) begin
      new_head = i_landed;
      new_issued = '0;
    end
    if (i_cmd.issue) begin
      new_issued = new_issued + i_cmd.issue_count;
    end
  end

  assign head_leaves = i_cmd.promote || i_cmd.land_head || i_cmd.free_chain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      release_r <= '0;
      turn_r <= '0;
      for (int s = 0; s < ENTRIES; s++) begin
        landed_r[s] <= '0;
        issued_r[s] <= '0;
      end
    end else if (i_cmd_valid) begin
      issued_r[new_head] <= new_issued;

      // New head
      if (i_cmd.init || i_cmd.land_head) begin
        tail_r[new_head] <= new_head;
        landed_r[new_head] <= '0;
        done_r[new_head] <= 1'b0;
        release_r[new_head] <= 1'b0;
        turn_r[new_head] <= i_cmd.land_head && turn_r[i_head];
      end
      if (i_cmd.promote) begin
        tail_r[new_head] <= tail_r[i_head];
        landed_r[new_head] <= landed_r[i_head] - count_t'(1);
        done_r[new_head] <= 1'b0;
        release_r[new_head] <= 1'b0;
        turn_r[new_head] <= 1'b0;
      end
      if (head_leaves) begin
        done_r[i_head] <= 1'b0;
        release_r[i_head] <= 1'b0;
        turn_r[i_head] <= 1'b0;
      end

      // Landing linked behind the chain
      if (i_cmd.link) begin
        if (landed_r[i_head] == '0) begin
          next_r[i_head] <= i_landed;
        end else begin
          next_r[tail_r[i_head]] <= i_landed;
        end
        tail_r[i_head] <= i_landed;
        landed_r[i_head] <= landed_r[i_head] + count_t'(1);
      end

      // Flags of the remaining head
      if (i_cmd.wait_done) begin
        done_r[new_head] <= 1'b1;
      end
      if (i_cmd.release_set) begin
        release_r[new_head] <= 1'b1;
      end else if (i_cmd.release_clear) begin
        release_r[new_head] <= 1'b0;
      end
      if (i_cmd.turn_valid && !i_cmd.free_chain) begin
        turn_r[new_head] <= i_cmd.turn_open;
      end
    end
  end

  // Slots that the order gives back: the extra slot, the old head, then the
  // landed chain behind it
  always_comb begin
    load_valid = '0;
    for (int i = 0; i < FREE_MAX; i++) begin
      load_slot[i] = '0;
    end
    load_valid[0] = i_cmd.free_extra;
    load_slot[0] = i_cmd.extra;
    load_valid[1] = head_leaves;
    load_slot[1] = i_head;
    load_valid[2] = i_cmd.free_chain && (landed_r[i_head] >= count_t'(1));
    load_slot[2] = head_next;
    load_valid[3] = i_cmd.free_chain && (landed_r[i_head] >= count_t'(2));
    load_slot[3] = chain_second;
    load_valid[4] = i_cmd.free_chain && (landed_r[i_head] >= count_t'(3));
    load_slot[4] = chain_third;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= '0;
    end else if (i_cmd_valid) begin
      walk_valid_r <= load_valid;
    end else begin
      walk_valid_r <= walk_valid_r & (walk_valid_r - FREE_MAX'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      for (int i = 0; i < FREE_MAX; i++) begin
        walk_slot_r[i] <= load_slot[i];
      end
    end
  end

  // Lowest pending entry of the walker leaves first
  always_comb begin
    o_free_valid = 1'b0;
    o_free_slot = '0;
    for (int i = FREE_MAX - 1; i >= 0; i--) begin
      if (walk_valid_r[i]) begin
        o_free_valid = 1'b1;
        o_free_slot = walk_slot_r[i];
      end
    end
  end

  a_walk_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (walk_valid_r == '0));

  a_head_new_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && (i_cmd.issue || i_cmd.promote || i_cmd.link || i_cmd.land_head
                     || i_cmd.free_chain))
    |-> (int'(i_head) < NEW_SLOTS));

  a_init_new_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.init) |-> (int'(i_landed) < NEW_SLOTS));

  a_promote_landed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.promote) |-> (landed_r[i_head] != '0));

  a_issue_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.issue)
    |-> (i_cmd.issue_count != '0)
        && (int'(issued_r[i_head]) - int'(i_cmd.promote) + int'(i_cmd.issue_count) <= AHEAD_MAX));

  a_landed_within_issued : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && (i_cmd.link || i_cmd.land_head || i_cmd.land_drop))
    |-> (issued_r[i_head] > landed_r[i_head]));

endmodule
