// Random reads and writes on one tsh_ram_sp instance against an array model.
module tsh_ram_sp_check #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256,
  parameter int CYCLES = 20000
) (
  input  logic i_clk,
  output int   o_errors,
  output int   o_checks,
  output logic o_done
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0]      wdata;
  logic [WIDTH-1:0]      rdata;

  tsh_ram_sp #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_en   (en),
    .i_we   (we),
    .i_addr (addr),
    .i_wdata(wdata),
    .o_rdata(rdata)
  );

  logic [WIDTH-1:0]      model [DEPTH];
  logic [WIDTH-1:0]      expected;
  logic                  expected_valid;
  logic [ADDR_WIDTH-1:0] hot_addr;
  int                    cycle;
  int                    reads_after_write;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    o_errors          = 0;
    o_checks          = 0;
    o_done            = 1'b0;
    en                = 1'b0;
    we                = 1'b0;
    addr              = '0;
    wdata             = '0;
    expected_valid    = 1'b0;
    cycle             = 0;
    reads_after_write = 0;
    hot_addr          = '0;
  end

  always @(posedge i_clk) begin
    // Read data holds from the cycle after a read until the next read
    if (expected_valid) begin
      o_checks <= o_checks + 1;
      if (rdata !== expected) begin
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        o_errors <= o_errors + 1;
      end
    end

    if (en && !we) begin
      expected       <= model[addr];
      expected_valid <= 1'b1;
    end
    if (en && we) begin
      model[addr] <= wdata;
      if (expected_valid && (addr == hot_addr)) begin
        reads_after_write <= reads_after_write + 1;
      end
    end

    // First pass writes every word, then random traffic around a hot address
    cycle <= cycle + 1;
    if (cycle < DEPTH) begin
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_WIDTH'(cycle);
      wdata <= random_data();
    end else begin
      if ($urandom_range(0, 63) == 0) begin
        hot_addr <= ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      end
      en    <= ($urandom_range(0, 99) < 80);
      we    <= ($urandom_range(0, 99) < 50);
      addr  <= ($urandom_range(0, 99) < 40) ? hot_addr : ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      wdata <= random_data();
    end

    if (cycle == DEPTH + CYCLES) begin
      o_done <= 1'b1;
      if (reads_after_write == 0) begin
        $error("ram_sp %0dx%0d: no write after a read of the same address", DEPTH, WIDTH);
        o_errors <= o_errors + 1;
      end
    end
  end

endmodule
