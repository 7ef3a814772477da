// Random traffic on one tsh_ram_1r1w instance against an array model,
// including reads of the address written on the same edge.
module tsh_ram_1r1w_check #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 32,
  parameter int CYCLES = 20000
) (
  input  logic i_clk,
  output int   o_errors,
  output int   o_checks,
  output logic o_done
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  logic                  wen;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0]      wdata;
  logic                  ren;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0]      rdata;

  tsh_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_wen  (wen),
    .i_waddr(waddr),
    .i_wdata(wdata),
    .i_ren  (ren),
    .i_raddr(raddr),
    .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int               cycle;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom());
    end
    return value;
  endfunction

  initial begin
    o_errors       = 0;
    o_checks       = 0;
    o_done         = 1'b0;
    wen            = 1'b0;
    ren            = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;
    expected_valid = 1'b0;
    cycle          = 0;
    collisions     = 0;
  end

  always @(posedge i_clk) begin
    if (expected_valid) begin
      o_checks <= o_checks + 1;
      if (rdata !== expected) begin
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        o_errors <= o_errors + 1;
      end
    end

    // The model array still holds the old word on a same-edge write
    if (ren) begin
      expected       <= model[raddr];
      expected_valid <= 1'b1;
      if (wen && (waddr == raddr)) begin
        collisions <= collisions + 1;
      end
    end
    if (wen) begin
      model[waddr] <= wdata;
    end

    cycle <= cycle + 1;
    if (cycle < DEPTH) begin
      wen   <= 1'b1;
      waddr <= ADDR_WIDTH'(cycle);
      wdata <= random_data();
      ren   <= 1'b0;
    end else begin
      logic [ADDR_WIDTH-1:0] next_waddr;
      next_waddr = ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
      wen   <= ($urandom_range(0, 99) < 60);
      waddr <= next_waddr;
      wdata <= random_data();
      ren   <= ($urandom_range(0, 99) < 60);
      raddr <= ($urandom_range(0, 99) < 25) ? next_waddr : ADDR_WIDTH'($urandom_range(0, DEPTH - 1));
    end

    if (cycle == DEPTH + CYCLES) begin
      o_done <= 1'b1;
      if (collisions == 0) begin
        $error("ram_1r1w %0dx%0d: no same-address read and write", DEPTH, WIDTH);
        o_errors <= o_errors + 1;
      end
    end
  end

endmodule
