// Skid buffer test: random valid and ready against a queue model, and a
// stretch of full throughput.
module tb_tsh_skid;

  localparam int WIDTH = 24;
  localparam int CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int STREAM_START = 20000;
  localparam int STREAM_CYCLES = 500;

  logic             i_clk;
  logic             i_rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  tsh_skid #(
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(in_valid),
    .o_ready(in_ready),
    .i_data (in_data),
    .o_valid(out_valid),
    .i_ready(out_ready),
    .o_data (out_data)
  );

  logic [WIDTH-1:0] model [$];
  int               cycle;
  int               errors;
  int               transfers;
  int               stream_transfers;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  initial begin
    cycle            = 0;
    errors           = 0;
    transfers        = 0;
    stream_transfers = 0;
    i_rst_n          = 1'b0;
    in_valid         = 1'b0;
    out_ready        = 1'b0;
    in_data          = '0;
  end

  always @(posedge i_clk) begin
    cycle   <= cycle + 1;
    i_rst_n <= !((cycle < 4) || (cycle >= 9000 && cycle < 9002));
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end

    if (!i_rst_n) begin
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      // Occupancy seen at the ports
      if (out_valid !== (model.size() > 0)) begin
        $error("o_valid %b with %0d entries", out_valid, model.size());
        errors++;
      end
      if (in_ready !== (model.size() < 2)) begin
        $error("o_ready %b with %0d entries", in_ready, model.size());
        errors++;
      end

      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data !== model[0]) begin
          $error("o_data %h out of order", out_data);
          errors++;
        end else begin
          void'(model.pop_front());
        end
        transfers++;
        if (cycle > STREAM_START + 4 && cycle <= STREAM_START + STREAM_CYCLES) begin
          stream_transfers++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      if (cycle >= STREAM_START && cycle < STREAM_START + STREAM_CYCLES) begin
        in_valid  <= 1'b1;
        out_ready <= 1'b1;
      end else begin
        in_valid  <= ($urandom_range(0, 99) < 60);
        out_ready <= ($urandom_range(0, 99) < 60);
      end
      in_data <= WIDTH'($urandom());
    end

    if (cycle == CYCLES) begin
      if (errors == 0 && transfers > CYCLES / 4 && stream_transfers >= STREAM_CYCLES - 8) begin
        $display("TEST PASSED (%0d transfers)", transfers);
      end else begin
        $error("TEST FAILED: %0d errors, %0d transfers, %0d in the stream", errors, transfers, stream_transfers);
      end
      $finish;
    end
  end

endmodule
