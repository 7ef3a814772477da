// CRC-32 test: random messages, back to back and with gaps, checked against
// zlib through DPI-C, plus a reset in the middle of a message.
module tb_tsh_crc32;

`ifndef VERILATOR
  // Verilator cannot pass a dynamic array to an open-array argument.
  import "DPI-C" function int unsigned tsh_zlib_crc32(input byte unsigned data[], input int len);
`endif
  import "DPI-C" function int unsigned tsh_zlib_crc32_byte(input int unsigned crc, input byte unsigned data);
  import "DPI-C" function int unsigned tsh_zlib_crc32_beat(input int unsigned crc, input bit [511:0] data, input int len);

  localparam int MESSAGES = 3000;
  localparam int LATENCY = 3;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int BEAT_BYTES = 64;
  localparam int RESET_AT_MESSAGE = 1500;
  // Catalogue check value of CRC-32 over the ASCII digits 1 to 9
  localparam logic [31:0] CHECK_VALUE = 32'hCBF4_3926;

  logic         i_clk;
  logic         i_rst_n;
  logic         i_valid;
  logic         i_first;
  logic         i_last;
  logic [511:0] i_data;
  logic [63:0]  i_keep;
  logic         o_valid;
  logic [31:0]  o_crc;

  tsh_crc32 u_dut (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_first(i_first),
    .i_last (i_last),
    .i_data (i_data),
    .i_keep (i_keep),
    .o_valid(o_valid),
    .o_crc  (o_crc)
  );

  typedef struct {
    longint      due_cycle;
    logic [31:0] crc;
    int          length;
  } expect_t;

  expect_t expected [$];
  longint  cycle;
  int      errors;
  int      results;
  int      messages_sent;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Result checker
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (expected.size() > 0 && expected[0].due_cycle == cycle) begin
        if (o_valid !== 1'b1) begin
          $error("no result at cycle %0d for a %0d-byte message", cycle, expected[0].length);
          errors++;
        end else if (o_crc !== expected[0].crc) begin
          $error("crc %h, expected %h for a %0d-byte message", o_crc, expected[0].crc, expected[0].length);
          errors++;
        end
        results++;
        void'(expected.pop_front());
      end else if (o_valid !== 1'b0) begin
        $error("unexpected result %h at cycle %0d", o_crc, cycle);
        errors++;
      end
    end
  end

  function automatic int pick_length();
    case ($urandom_range(0, 5))
      0: return $urandom_range(1, 8);
      1: return BEAT_BYTES * $urandom_range(1, 4);
      2: return BEAT_BYTES * $urandom_range(1, 4) + $urandom_range(0, 6) - 3;
      3: return $urandom_range(9, 200);
      4: return $urandom_range(1000, 4200);
      default: return $urandom_range(60, 130);
    endcase
  endfunction

  task automatic idle();
    i_valid <= 1'b0;
    i_first <= 1'bx;
    i_last  <= 1'bx;
    i_data  <= 'x;
    i_keep  <= 'x;
    @(posedge i_clk);
  endtask

  // Drives a message; with abort_beat >= 0 the reset is pulsed at that beat.
  task automatic send_message(byte unsigned message[], int abort_beat);
    int          beats;
    int unsigned running;
    running = 0;
    beats = (message.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int beat = 0; beat < beats; beat++) begin
      logic [511:0] data;
      logic [63:0]  keep;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        int index;
        index = beat * BEAT_BYTES + lane;
        if (index < message.size()) begin
          data[8*lane+:8] = message[index];
          keep[lane]      = 1'b1;
        end else begin
          data[8*lane+:8] = 8'($urandom());
          keep[lane]      = 1'b0;
        end
      end
      if (beat == abort_beat) begin
        i_rst_n <= 1'b0;
        idle();
        idle();
        // Results still in the pipeline are lost with the reset
        messages_sent -= expected.size();
        expected.delete();
        i_rst_n <= 1'b1;
        return;
      end
      i_valid <= 1'b1;
      i_first <= (beat == 0);
      i_last  <= (beat == beats - 1);
      i_data  <= data;
      i_keep  <= keep;
      running = tsh_zlib_crc32_beat(running, data, (beat == beats - 1) ? message.size() - beat * BEAT_BYTES : BEAT_BYTES);
      if (beat == beats - 1) begin
        expected.push_back('{due_cycle: cycle + 1 + LATENCY,
                             crc: running,
                             length: message.size()});
      end
      @(posedge i_clk);
    end
  endtask

  // DPI helpers agree with each other and with the catalogue value
  task automatic check_dpi();
    byte unsigned digits[];
    bit [511:0]   beat;
    int unsigned  running;
    digits = new[9];
    beat = '0;
    running = 0;
    foreach (digits[i]) begin
      digits[i] = 8'h31 + 8'(i);
      beat[8*i+:8] = digits[i];
      running = tsh_zlib_crc32_byte(running, digits[i]);
    end
`ifndef VERILATOR
    if (tsh_zlib_crc32(digits, 9) != CHECK_VALUE) begin
      $error("open-array DPI helper disagrees with the CRC-32 check value");
      errors++;
    end
`endif
    if (running != CHECK_VALUE
        || tsh_zlib_crc32_beat(0, beat, 9) != CHECK_VALUE) begin
      $error("DPI helpers disagree with the CRC-32 check value");
      errors++;
    end
  endtask

  initial begin
    byte unsigned message[];
    cycle         = 0;
    errors        = 0;
    results       = 0;
    messages_sent = 0;
    i_rst_n       = 1'b0;
    i_valid       = 1'b0;
    check_dpi();
    repeat (4) idle();
    i_rst_n <= 1'b1;
    idle();

    for (int m = 0; m < MESSAGES; m++) begin
      message = new[pick_length()];
      foreach (message[i]) begin
        message[i] = 8'($urandom());
      end
      if (m == RESET_AT_MESSAGE) begin
        send_message(message, (message.size() > BEAT_BYTES) ? 1 : 0);
      end else begin
        send_message(message, -1);
        messages_sent++;
      end
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 3)) idle();
      end
    end
    repeat (LATENCY + 4) idle();

    if (expected.size() != 0) begin
      $error("%0d results never came", expected.size());
      errors++;
    end
    if (errors == 0 && results == messages_sent && results > MESSAGES / 2) begin
      $display("TEST PASSED (%0d messages)", results);
    end else begin
      $error("TEST FAILED: %0d errors, %0d of %0d results", errors, results, messages_sent);
    end
    $finish;
  end

endmodule
