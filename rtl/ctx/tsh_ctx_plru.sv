// Tree pseudo-LRU replacement for the context cache, with a mask of usable ways.
module tsh_ctx_plru #(
  parameter int WAYS = 32
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_touch_valid,
  input logic [$clog2(WAYS)-1:0] i_touch_way,
  input logic [WAYS-1:0] i_avail,
  output logic [$clog2(WAYS)-1:0] o_victim
);

  localparam int LEVELS = $clog2(WAYS);
  localparam int NODES = WAYS - 1;

  typedef logic [LEVELS-1:0] way_t;

  // Node n of the heap has children 2n+1 (left) and 2n+2 (right). A node bit
  // of 1 sends the next victim to the right subtree.
  logic [NODES-1:0] tree_r;
  logic [NODES-1:0] tree_nxt;
  logic [2*WAYS-2:0] subtree_avail;
  way_t victim;

  // Touch: point every node on the path away from the way
  always_comb begin
    tree_nxt = tree_r;
    for (int level = 0; level < LEVELS; level++) begin
      for (int pos = 0; pos < (1 << level); pos++) begin
        if (i_touch_valid && ((int'(i_touch_way) >> (LEVELS - level)) == pos)) begin
          tree_nxt[(1 << level) - 1 + pos] = !i_touch_way[LEVELS-1-level];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_r <= '0;
    end else begin
      tree_r <= tree_nxt;
    end
  end

  // Usable ways under each node
  always_comb begin
    subtree_avail = '0;
    for (int w = 0; w < WAYS; w++) begin
      subtree_avail[NODES+w] = i_avail[w];
    end
    for (int n = NODES - 1; n >= 0; n--) begin
      subtree_avail[n] = subtree_avail[2*n+1] | subtree_avail[2*n+2];
    end
  end

  // Walk: follow the node bit unless that side has no usable way
  always_comb begin
    int node;
    logic go_right;
    node = 0;
    victim = '0;
    for (int level = 0; level < LEVELS; level++) begin
      go_right = tree_r[node] ? subtree_avail[2*node+2] : !subtree_avail[2*node+1];
      victim[LEVELS-1-level] = go_right;
      node = 2 * node + 1 + int'(go_right);
    end
  end

  assign o_victim = victim;

  a_victim_usable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_avail) |-> i_avail[o_victim]);

endmodule
