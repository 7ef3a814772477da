// Two engines joined by the fabric model, with clock, resets and the cycle watchdog
`timescale 1ps / 1ps
module tb_top;
  import tb_pkg::*;

  logic clk;
  longint cycle;
  longint watchdog_cycles;

  tb_sys_if sys_if (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_PS / 2.0) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign sys_if.cycle = cycle;

  initial begin
    cycle = 0;
    sys_if.rst_n = 2'b00;
    sys_if.mem_rst_n = 2'b00;
    watchdog_cycles = 2_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    tb_env::init();
    tb_env::sys = new(sys_if);
    repeat (16) @(posedge clk);
    sys_if.rst_n <= 2'b11;
    sys_if.mem_rst_n <= 2'b11;
  end

  always @(posedge clk) begin
    if (cycle >= watchdog_cycles) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles (checks %0d, errors %0d)",
             tb_env::test_name, watchdog_cycles, tb_hooks::checks, tb_hooks::errors);
    end
  end

  tb_node #(
    .ENGINE(0)
  ) node_a (
    .i_clk(clk),
    .i_rst_n(sys_if.rst_n[0]),
    .i_mem_rst_n(sys_if.mem_rst_n[0]),
    .i_cycle(cycle)
  );

  tb_node #(
    .ENGINE(1)
  ) node_b (
    .i_clk(clk),
    .i_rst_n(sys_if.rst_n[1]),
    .i_mem_rst_n(sys_if.mem_rst_n[1]),
    .i_cycle(cycle)
  );

  tsh_tests tests (
    .i_clk(clk)
  );
endmodule
