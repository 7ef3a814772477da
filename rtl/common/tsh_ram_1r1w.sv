// RAM with one write and one read port. Arrays of up to 4,096 bits are built
// in flops, larger ones are tiled from the PDK's register-file macros. Read
// data shows the cycle after a read and holds until the next read. A read of
// the address written in the same cycle returns the old data.
module tsh_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 32
) (
  input  logic                     i_clk,
  input  logic                     i_wen,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0]         i_wdata,
  input  logic                     i_ren,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0]         o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int BITS = WIDTH * DEPTH;
  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // Macro plan
  function automatic int plan_depth(int depth);
    if (depth > 64) begin
      return 128;
    end
    if (depth > 32) begin
      return 64;
    end
    return 32;
  endfunction

  localparam int MACRO_DEPTH = plan_depth(DEPTH);
  localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PHYS_WIDTH = COLS * MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_WIDTH;
  localparam int MACRO_BITS = ROWS * MACRO_DEPTH * PHYS_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("tsh_ram_1r1w: DEPTH must be at least 2");
  end

  if (BITS <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_ren) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    if (MACRO_BITS > 2 * BITS) begin : g_unmapped
      $error("tsh_ram_1r1w: no macro tiling for %0d x %0d (plan %0d x %0d, %0d rows)",
             DEPTH, WIDTH, MACRO_DEPTH, PHYS_WIDTH, ROWS);
    end

    typedef logic [ROW_WIDTH-1:0] row_t;

    logic [PHYS_WIDTH-1:0]       wdata_phys;
    logic [PHYS_WIDTH-1:0]       rdata_phys [ROW_SLOTS];
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    row_t                        wrow;
    row_t                        rrow;
    row_t                        row_sel_r;

    always_comb begin
      wdata_phys            = '0;
      wdata_phys[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_rows
      assign macro_waddr = i_waddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_WIDTH-1:0];
      assign wrow        = row_t'(i_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
      assign rrow        = row_t'(i_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_one_row
      always_comb begin
        macro_waddr                 = '0;
        macro_raddr                 = '0;
        macro_waddr[ADDR_WIDTH-1:0] = i_waddr;
        macro_raddr[ADDR_WIDTH-1:0] = i_raddr;
      end
      assign wrow = '0;
      assign rrow = '0;
    end

    // Row slots past the last row read as zero, so the select never runs off the array.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign rdata_phys[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_wen;
      logic row_ren;

      assign row_wen = i_wen && (wrow == row_t'(r));
      assign row_ren = i_ren && (rrow == row_t'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        tsh_ram_1r1w_tile #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(MACRO_WIDTH)
        ) u_tile (
          .i_clk  (i_clk),
          .i_wen  (row_wen),
          .i_waddr(macro_waddr),
          .i_wdata(wdata_phys[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .i_ren  (row_ren),
          .i_raddr(macro_raddr),
          .o_rdata(rdata_phys[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Each row holds its own last read, so only the row select is kept.
    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        row_sel_r <= rrow;
      end
    end

    assign o_rdata = rdata_phys[row_sel_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  a_waddr_in_range : assert property (@(posedge i_clk)
    i_wen |-> (int'(i_waddr) < DEPTH));

  a_raddr_in_range : assert property (@(posedge i_clk)
    i_ren |-> (int'(i_raddr) < DEPTH));

  a_controls_known : assert property (@(posedge i_clk)
    !$isunknown({i_wen, i_ren}));
`endif

endmodule
