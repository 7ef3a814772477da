// ACK timer queue: a FIFO of {qp, due time} in a one-port RAM with the head
// kept in flops. Every QP waits the same delay, so the queue is time-ordered
// and only its head needs comparing against the clock.
module tsh_ack_timer
  import tsh_pkg::*;
#(
  parameter int DEPTH = 256,
  parameter int DUE_W = 16
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_push_valid,
  input  logic [QP_W-1:0]   i_push_qp,
  input  logic [DUE_W-1:0]  i_push_due,
  output logic              o_room,

  output logic              o_head_valid,
  output logic [QP_W-1:0]   o_head_qp,
  output logic [DUE_W-1:0]  o_head_due,
  input  logic              i_pop
);

  localparam int ENTRY_W = QP_W + DUE_W;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  logic               head_valid_r;
  logic [ENTRY_W-1:0] head_r;
  logic               refill_r;
  ptr_t               wr_ptr_r;
  ptr_t               rd_ptr_r;
  cnt_t               ram_count_r;

  logic               head_free;
  logic               push_to_head;
  logic               push_to_ram;
  logic               read_ram;
  logic [ENTRY_W-1:0] ram_rdata;

  // The head takes a push directly only when nothing is queued ahead of it.
  assign head_free    = !head_valid_r || i_pop;
  assign push_to_head = i_push_valid && head_free && !refill_r && (ram_count_r == '0);
  assign push_to_ram  = i_push_valid && !push_to_head;
  assign read_ram     = !push_to_ram && head_free && !refill_r && (ram_count_r != '0);

  // One slot is kept back for the entry that may sit in the read register.
  assign o_room = (ram_count_r < cnt_t'(DEPTH - 1));

  tsh_ram_sp #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk(i_clk),
    .i_en(i_rst_n && (push_to_ram || read_ram)),
    .i_we(push_to_ram),
    .i_addr(push_to_ram ? wr_ptr_r : rd_ptr_r),
    .i_wdata({i_push_qp, i_push_due}),
    .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      refill_r     <= 1'b0;
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      ram_count_r  <= '0;
    end else begin
      refill_r <= read_ram;

      if (push_to_head) begin
        head_valid_r <= 1'b1;
      end else if (refill_r) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end

      if (push_to_ram) begin
        wr_ptr_r <= wr_ptr_r + ptr_t'(1);
      end
      if (read_ram) begin
        rd_ptr_r <= rd_ptr_r + ptr_t'(1);
      end
      if (push_to_ram && !read_ram) begin
        ram_count_r <= ram_count_r + cnt_t'(1);
      end else if (read_ram && !push_to_ram) begin
        ram_count_r <= ram_count_r - cnt_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_to_head) begin
      head_r <= {i_push_qp, i_push_due};
    end else if (refill_r) begin
      head_r <= ram_rdata;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head_qp    = head_r[ENTRY_W-1:DUE_W];
  assign o_head_due   = head_r[DUE_W-1:0];

  // Assertions
  a_pop_needs_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> head_valid_r);

  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_to_ram |-> (ram_count_r < cnt_t'(DEPTH)));

  a_refill_lands_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refill_r |-> (!head_valid_r || i_pop));

endmodule
