// Free-running time base: a tick every TICK_CYCLES clocks and a count of
// ticks since reset. With the default of 60 cycles at 480 MHz a tick is
// 125 ns and the count wraps after about 537 s.
module tsh_time #(
  parameter int TICK_CYCLES = 60
) (
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_tick,
  output logic [31:0] o_time
);

  localparam int DIV_WIDTH = $clog2(TICK_CYCLES);

  typedef logic [DIV_WIDTH-1:0] div_t;

  if (TICK_CYCLES < 2) begin : g_tick_check
    $error("tsh_time: TICK_CYCLES must be at least 2");
  end

  div_t        div_r;
  div_t        div_nxt;
  logic        tick_r;
  logic        tick_nxt;
  logic [31:0] time_r;
  logic [31:0] time_nxt;

  always_comb begin
    tick_nxt = (div_r == div_t'(TICK_CYCLES - 1));
    div_nxt  = tick_nxt ? '0 : div_r + div_t'(1);
    time_nxt = tick_nxt ? time_r + 32'd1 : time_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_r  <= '0;
      tick_r <= 1'b0;
      time_r <= '0;
    end else begin
      div_r  <= div_nxt;
      tick_r <= tick_nxt;
      time_r <= time_nxt;
    end
  end

  assign o_tick = tick_r;
  assign o_time = time_r;

`ifndef SYNTHESIS
  a_tick_period : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tick |=> !o_tick [* (TICK_CYCLES - 1)] ##1 o_tick);

  a_time_steps_on_tick : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tick |-> (o_time == $past(o_time) + 32'd1));
`endif

endmodule
