// First-word fall-through FIFO in flops. The head entry is shown on
// o_pop_data whenever o_pop_valid is high, and o_push_ready depends only on
// the registered count, so a push and a pop in the same cycle on a full FIFO
// is refused at the push side until the pop has freed the slot.
module tsh_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_push_valid,
  output logic                           o_push_ready,
  input  logic [WIDTH-1:0]               i_push_data,
  output logic                           o_pop_valid,
  input  logic                           i_pop_ready,
  output logic [WIDTH-1:0]               o_pop_data,
  output logic [$clog2(DEPTH+1)-1:0]     o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int MAX_BITS = 4096;

  typedef logic [PTR_WIDTH-1:0] ptr_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // Elaboration checks
  if (DEPTH < 1) begin : g_depth_check
    $error("tsh_fifo: DEPTH must be at least 1");
  end
  if (WIDTH * DEPTH > MAX_BITS) begin : g_size_check
    $error("tsh_fifo: %0d x %0d bits exceeds the flop limit of %0d bits", DEPTH, WIDTH, MAX_BITS);
  end

  logic [WIDTH-1:0] mem_r [DEPTH];
  ptr_t             wr_ptr_r;
  ptr_t             wr_ptr_nxt;
  ptr_t             rd_ptr_r;
  ptr_t             rd_ptr_nxt;
  count_t           count_r;
  count_t           count_nxt;
  logic             push_fire;
  logic             pop_fire;
  logic [WIDTH-1:0] head_data;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    if (ptr == ptr_t'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + ptr_t'(1);
  endfunction

  // Handshakes
  assign o_push_ready = (count_r < count_t'(DEPTH));
  assign o_pop_valid  = (count_r != '0);
  assign push_fire    = i_push_valid && o_push_ready;
  assign pop_fire     = o_pop_valid && i_pop_ready;
  assign o_pop_data   = head_data;
  assign o_count      = count_r;

  // Head read. When DEPTH is not a power of two the pointer is wider than the
  // array, so we select among the real entries (an AND-OR over DEPTH words)
  // instead of indexing, and never read past the end.
  if ((1 << PTR_WIDTH) == DEPTH) begin : g_indexed
    assign head_data = mem_r[rd_ptr_r];
  end else begin : g_selected
    always_comb begin
      head_data = '0;
      for (int i = 0; i < DEPTH; i++) begin
        head_data = head_data | (mem_r[i] & {WIDTH{rd_ptr_r == ptr_t'(i)}});
      end
    end
  end

  // Pointers and count
  always_comb begin
    wr_ptr_nxt = push_fire ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop_fire ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r;
    if (push_fire && !pop_fire) begin
      count_nxt = count_r + count_t'(1);
    end else if (pop_fire && !push_fire) begin
      count_nxt = count_r - count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push_fire) begin
      mem_r[wr_ptr_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  // Shadow totals for the count invariant
  longint unsigned push_total_r;
  longint unsigned pop_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_total_r <= '0;
      pop_total_r  <= '0;
    end else begin
      push_total_r <= push_total_r + 64'(push_fire);
      pop_total_r  <= pop_total_r + 64'(pop_fire);
    end
  end

  a_no_push_when_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_fire |-> (count_r < count_t'(DEPTH)));

  a_no_pop_when_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_fire |-> (count_r != '0));

  a_count_invariant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (64'(count_r) == (push_total_r - pop_total_r)) && (count_r <= count_t'(DEPTH)));

  a_pointers_in_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rd_ptr_r) < DEPTH) && (32'(wr_ptr_r) < DEPTH));

  a_head_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pop_valid && !i_pop_ready) |=> (o_pop_valid && $stable(o_pop_data)));
`endif

endmodule
