// Read-ahead chains of the scheduler. A QP's WQEs read ahead of the one in use
// hang behind its head slot, linked per new-data slot (the table has an entry
// for every slot index, so no read runs past it), and the head's entry
// counts those landed and issued. While a burst is open the issued count is
// one above the landed count. The job stages read the chain of the op in
// stage 1 and the decision the chain of the op it decides; each decision sends
// one order for its head slot, and the slots that the order gives back wait in
// a queue that hands one a cycle to the WQE fetch.
module tsh_sched_ahead
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic [SLOT_W-1:0] i_stage_head,
  output chain_t            o_stage_chain,

  input  logic [SLOT_W-1:0] i_head,
  input  logic [SLOT_W-1:0] i_landed,
  output chain_t            o_chain,

  input  logic              i_cmd_valid,
  input  chain_cmd_t        i_cmd,

  output logic              o_free_valid,
  output logic [SLOT_W-1:0] o_free_slot,
  output logic [$clog2(FREE_DEPTH+1)-1:0] o_free_count
);

  localparam int ENTRIES = 1 << SLOT_W;
  localparam int FREE_W = $clog2(FREE_DEPTH);
  localparam int COUNT_W = $clog2(FREE_DEPTH + 1);

  typedef logic [AHEAD_W-1:0] count_t;

  // Chain table
  logic [SLOT_W-1:0] next_r[ENTRIES];
  logic [SLOT_W-1:0] tail_r[ENTRIES];
  count_t landed_r[ENTRIES];
  count_t issued_r[ENTRIES];
  logic [ENTRIES-1:0] done_r;
  logic [ENTRIES-1:0] release_r;
  logic [ENTRIES-1:0] turn_r;

  // Free queue
  logic [SLOT_W-1:0] free_mem_r[FREE_DEPTH];
  logic [FREE_W-1:0] free_wr_r;
  logic [FREE_W-1:0] free_rd_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [FREE_PER_OP-1:0] load_valid;
  logic [SLOT_W-1:0] load_slot[FREE_PER_OP];
  logic [FREE_W-1:0] load_offset[FREE_PER_OP];
  logic [COUNT_W-1:0] load_count;

  logic [SLOT_W-1:0] head_next;
  logic [SLOT_W-1:0] chain_second;
  logic [SLOT_W-1:0] chain_third;
  logic [SLOT_W-1:0] chain_fourth;
  logic [SLOT_W-1:0] new_head;
  count_t new_issued;
  count_t open_step;
  logic head_leaves;

  assign head_next = next_r[i_head];
  assign chain_second = next_r[head_next];
  assign chain_third = next_r[chain_second];
  assign chain_fourth = next_r[chain_third];

  always_comb begin
    o_chain.done = done_r[i_head];
    o_chain.releasing = release_r[i_head];
    o_chain.turn_open = turn_r[i_head];
    o_chain.landed = landed_r[i_head];
    o_chain.issued = issued_r[i_head];
    o_chain.next = head_next;
    o_stage_chain.done = done_r[i_stage_head];
    o_stage_chain.releasing = release_r[i_stage_head];
    o_stage_chain.turn_open = turn_r[i_stage_head];
    o_stage_chain.landed = landed_r[i_stage_head];
    o_stage_chain.issued = issued_r[i_stage_head];
    o_stage_chain.next = next_r[i_stage_head];
  end

  // Head after the order, and its issued count. A landing that is not its
  // burst's last keeps the burst open.
  assign open_step = count_t'(!i_cmd.last);

  always_comb begin
    new_head = i_head;
    new_issued = issued_r[i_head];
    if (i_cmd.promote) begin
      new_head = head_next;
      new_issued = issued_r[i_head] - count_t'(1);
    end else if (i_cmd.land_head || i_cmd.land_drop) begin
      new_head = i_cmd.land_head ? i_landed : i_head;
      new_issued = issued_r[i_head] - count_t'(1) + open_step;
    end else if (i_cmd.link) begin
      new_issued = issued_r[i_head] + open_step;
    end else if (i_cmd.init) begin
      new_head = i_landed;
      new_issued = open_step;
    end
    if (i_cmd.issue) begin
      new_issued = new_issued + count_t'(1);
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
    for (int i = 0; i < FREE_PER_OP; i++) begin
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
    load_valid[5] = i_cmd.free_chain && (landed_r[i_head] >= count_t'(4));
    load_slot[5] = chain_fourth;
    if (!i_cmd_valid) begin
      load_valid = '0;
    end
  end

  // Free queue, several slots in and one out a cycle
  always_comb begin
    load_count = '0;
    for (int i = 0; i < FREE_PER_OP; i++) begin
      load_offset[i] = free_wr_r + FREE_W'(load_count);
      load_count = load_count + COUNT_W'(load_valid[i]);
    end
  end

  assign o_free_valid = (free_count_r != '0);
  assign o_free_slot = free_mem_r[free_rd_r];
  assign o_free_count = free_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_wr_r <= '0;
      free_rd_r <= '0;
      free_count_r <= '0;
    end else begin
      free_wr_r <= free_wr_r + FREE_W'(load_count);
      free_rd_r <= free_rd_r + FREE_W'(o_free_valid);
      free_count_r <= free_count_r + load_count - COUNT_W'(o_free_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FREE_PER_OP; i++) begin
      if (load_valid[i]) begin
        free_mem_r[load_offset[i]] <= load_slot[i];
      end
    end
  end

  a_free_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(free_count_r) + int'(load_count)) <= FREE_DEPTH);

  a_head_new_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && (i_cmd.issue || i_cmd.promote || i_cmd.link || i_cmd.land_head
                     || i_cmd.free_chain))
    |-> (int'(i_head) < NEW_SLOTS));

  a_init_new_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.init) |-> (int'(i_landed) < NEW_SLOTS));

  a_promote_landed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.promote) |-> (landed_r[i_head] != '0));

  a_issue_closed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.issue && !i_cmd.land_head)
    |-> (issued_r[i_head] == landed_r[i_head]) && (landed_r[i_head] < count_t'(AHEAD_MAX)));

  a_landed_within_issued : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && (i_cmd.link || i_cmd.land_head || i_cmd.land_drop))
    |-> (issued_r[i_head] > landed_r[i_head]));

  a_chain_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.link) |-> (landed_r[i_head] < count_t'(AHEAD_MAX)));

endmodule
