// Time base test: tick spacing and tick count against a cycle counter, for
// the default period and a short one, across a reset.
module tb_tsh_time;

  localparam int CYCLES = 50000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int SHORT_TICK = 7;
  localparam int DEFAULT_TICK = 60;

  logic        i_clk;
  logic        i_rst_n;
  logic        tick_default;
  logic [31:0] time_default;
  logic        tick_short;
  logic [31:0] time_short;

  tsh_time u_default (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_tick (tick_default),
    .o_time (time_default)
  );

  tsh_time #(
    .TICK_CYCLES(SHORT_TICK)
  ) u_short (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_tick (tick_short),
    .o_time (time_short)
  );

  int cycle;
  int since_reset;
  int errors;
  int ticks;
  logic reset_seen;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  initial begin
    cycle       = 0;
    since_reset = 0;
    errors      = 0;
    ticks       = 0;
    reset_seen  = 1'b0;
    i_rst_n     = 1'b0;
  end

  // since_reset counts the edges taken out of reset before this one.
  always @(posedge i_clk) begin
    cycle   <= cycle + 1;
    i_rst_n <= !((cycle < 3) || (cycle >= 20011 && cycle < 20014));
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end

    reset_seen <= !i_rst_n;
    if (!i_rst_n) begin
      since_reset <= 0;
      // Outputs are cleared from the second reset edge on
      if (reset_seen && (tick_default !== 1'b0 || time_default !== 32'd0)) begin
        $error("default time base not cleared by reset");
        errors++;
      end
    end else begin
      if (tick_default !== (since_reset > 0 && since_reset % DEFAULT_TICK == 0)
          || time_default !== 32'(since_reset / DEFAULT_TICK)) begin
        $error("default: tick %b time %0d after %0d cycles", tick_default, time_default, since_reset);
        errors++;
      end
      if (tick_short !== (since_reset > 0 && since_reset % SHORT_TICK == 0)
          || time_short !== 32'(since_reset / SHORT_TICK)) begin
        $error("short: tick %b time %0d after %0d cycles", tick_short, time_short, since_reset);
        errors++;
      end
      ticks       <= ticks + int'(tick_default);
      since_reset <= since_reset + 1;
    end

    if (cycle == CYCLES) begin
      if (errors == 0 && ticks > CYCLES / DEFAULT_TICK - 4) begin
        $display("TEST PASSED (%0d ticks)", ticks);
      end else begin
        $error("TEST FAILED: %0d errors, %0d ticks", errors, ticks);
      end
      $finish;
    end
  end

endmodule
