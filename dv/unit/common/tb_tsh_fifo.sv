// FIFO test: four shapes under random push and pop, with a reset in traffic.
module tb_tsh_fifo;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int CHECKERS = 4;

  logic i_clk;
  logic i_rst_n;
  int   errors [CHECKERS];
  int   checks [CHECKERS];
  logic done [CHECKERS];
  int   cycle;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  tsh_fifo_check #(.WIDTH(8),   .DEPTH(1),  .CYCLES(CYCLES)) u_depth1 (.i_clk(i_clk), .i_rst_n(i_rst_n), .o_errors(errors[0]), .o_checks(checks[0]), .o_done(done[0]));
  tsh_fifo_check #(.WIDTH(32),  .DEPTH(4),  .CYCLES(CYCLES)) u_depth4 (.i_clk(i_clk), .i_rst_n(i_rst_n), .o_errors(errors[1]), .o_checks(checks[1]), .o_done(done[1]));
  tsh_fifo_check #(.WIDTH(13),  .DEPTH(5),  .CYCLES(CYCLES)) u_depth5 (.i_clk(i_clk), .i_rst_n(i_rst_n), .o_errors(errors[2]), .o_checks(checks[2]), .o_done(done[2]));
  tsh_fifo_check #(.WIDTH(128), .DEPTH(32), .CYCLES(CYCLES)) u_depth32 (.i_clk(i_clk), .i_rst_n(i_rst_n), .o_errors(errors[3]), .o_checks(checks[3]), .o_done(done[3]));

  // Reset at start and once in traffic
  always @(posedge i_clk) begin
    cycle   <= cycle + 1;
    i_rst_n <= !((cycle < 4) || (cycle >= 7000 && cycle < 7003));
  end

  initial begin
    cycle   = 0;
    i_rst_n = 1'b0;
  end

  // Watchdog and verdict
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
    if (done[0] && done[1] && done[2] && done[3]) begin
      int total_errors;
      int total_checks;
      total_errors = 0;
      total_checks = 0;
      for (int i = 0; i < CHECKERS; i++) begin
        total_errors += errors[i];
        total_checks += checks[i];
      end
      if (total_errors == 0 && total_checks > CHECKERS * (CYCLES / 2)) begin
        $display("TEST PASSED (%0d checks)", total_checks);
      end else begin
        $error("TEST FAILED: %0d errors in %0d checks", total_errors, total_checks);
      end
      $finish;
    end
  end

endmodule
