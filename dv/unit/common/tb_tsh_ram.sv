// RAM wrapper test: flop arrays and every macro tiling the design uses.
module tb_tsh_ram;

  localparam int CYCLES = 12000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int CHECKERS = 16;

  logic i_clk;
  int   errors [CHECKERS];
  int   checks [CHECKERS];
  logic done [CHECKERS];
  int   cycle;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  // One-port shapes
  tsh_ram_sp_check #(.WIDTH(32),   .DEPTH(64),   .CYCLES(CYCLES)) u_sp_64x32    (.i_clk(i_clk), .o_errors(errors[0]),  .o_checks(checks[0]),  .o_done(done[0]));
  tsh_ram_sp_check #(.WIDTH(640),  .DEPTH(1024), .CYCLES(CYCLES)) u_sp_1024x640 (.i_clk(i_clk), .o_errors(errors[1]),  .o_checks(checks[1]),  .o_done(done[1]));
  tsh_ram_sp_check #(.WIDTH(1024), .DEPTH(128),  .CYCLES(CYCLES)) u_sp_128x1024 (.i_clk(i_clk), .o_errors(errors[2]),  .o_checks(checks[2]),  .o_done(done[2]));
  tsh_ram_sp_check #(.WIDTH(1024), .DEPTH(256),  .CYCLES(CYCLES)) u_sp_256x1024 (.i_clk(i_clk), .o_errors(errors[3]),  .o_checks(checks[3]),  .o_done(done[3]));
  tsh_ram_sp_check #(.WIDTH(39),   .DEPTH(2048), .CYCLES(CYCLES)) u_sp_2048x39  (.i_clk(i_clk), .o_errors(errors[4]),  .o_checks(checks[4]),  .o_done(done[4]));
  tsh_ram_sp_check #(.WIDTH(256),  .DEPTH(64),   .CYCLES(CYCLES)) u_sp_64x256   (.i_clk(i_clk), .o_errors(errors[5]),  .o_checks(checks[5]),  .o_done(done[5]));
  tsh_ram_sp_check #(.WIDTH(40),   .DEPTH(256),  .CYCLES(CYCLES)) u_sp_256x40   (.i_clk(i_clk), .o_errors(errors[6]),  .o_checks(checks[6]),  .o_done(done[6]));
  tsh_ram_sp_check #(.WIDTH(128),  .DEPTH(256),  .CYCLES(CYCLES)) u_sp_256x128  (.i_clk(i_clk), .o_errors(errors[7]),  .o_checks(checks[7]),  .o_done(done[7]));
  tsh_ram_sp_check #(.WIDTH(10),   .DEPTH(1024), .CYCLES(CYCLES)) u_sp_1024x10  (.i_clk(i_clk), .o_errors(errors[8]),  .o_checks(checks[8]),  .o_done(done[8]));
  tsh_ram_sp_check #(.WIDTH(16),   .DEPTH(1024), .CYCLES(CYCLES)) u_sp_1024x16  (.i_clk(i_clk), .o_errors(errors[9]),  .o_checks(checks[9]),  .o_done(done[9]));
  tsh_ram_sp_check #(.WIDTH(32),   .DEPTH(256),  .CYCLES(CYCLES)) u_sp_256x32   (.i_clk(i_clk), .o_errors(errors[10]), .o_checks(checks[10]), .o_done(done[10]));
  tsh_ram_sp_check #(.WIDTH(26),   .DEPTH(256),  .CYCLES(CYCLES)) u_sp_256x26   (.i_clk(i_clk), .o_errors(errors[11]), .o_checks(checks[11]), .o_done(done[11]));

  // Two-port shapes
  tsh_ram_1r1w_check #(.WIDTH(48),  .DEPTH(16),  .CYCLES(CYCLES)) u_rf_16x48   (.i_clk(i_clk), .o_errors(errors[12]), .o_checks(checks[12]), .o_done(done[12]));
  tsh_ram_1r1w_check #(.WIDTH(644), .DEPTH(32),  .CYCLES(CYCLES)) u_rf_32x644  (.i_clk(i_clk), .o_errors(errors[13]), .o_checks(checks[13]), .o_done(done[13]));
  tsh_ram_1r1w_check #(.WIDTH(100), .DEPTH(64),  .CYCLES(CYCLES)) u_rf_64x100  (.i_clk(i_clk), .o_errors(errors[14]), .o_checks(checks[14]), .o_done(done[14]));
  tsh_ram_1r1w_check #(.WIDTH(64),  .DEPTH(256), .CYCLES(CYCLES)) u_rf_256x64  (.i_clk(i_clk), .o_errors(errors[15]), .o_checks(checks[15]), .o_done(done[15]));

  initial begin
    cycle = 0;
  end

  // Watchdog and verdict
  always @(posedge i_clk) begin
    logic all_done;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
    all_done = 1'b1;
    for (int i = 0; i < CHECKERS; i++) begin
      all_done &= done[i];
    end
    if (all_done) begin
      int total_errors;
      int total_checks;
      total_errors = 0;
      total_checks = 0;
      for (int i = 0; i < CHECKERS; i++) begin
        total_errors += errors[i];
        total_checks += checks[i];
      end
      if (total_errors == 0 && total_checks > CHECKERS * (CYCLES / 4)) begin
        $display("TEST PASSED (%0d checks)", total_checks);
      end else begin
        $error("TEST FAILED: %0d errors in %0d checks", total_errors, total_checks);
      end
      $finish;
    end
  end

endmodule
