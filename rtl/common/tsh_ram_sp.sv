// One-port RAM. Arrays of up to 4,096 bits are built in flops, larger ones
// are tiled from the PDK's one-port macros (rows of the chosen macro depth,
// columns of one main width plus one narrower remainder macro). Read data
// shows the cycle after a read and holds until the next read.
module tsh_ram_sp #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256
) (
  input  logic                     i_clk,
  input  logic                     i_en,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [WIDTH-1:0]         i_wdata,
  output logic [WIDTH-1:0]         o_rdata
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam int BITS = WIDTH * DEPTH;
  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // Macro plan
  function automatic int plan_depth(int width, int depth);
    if (depth > 1024 && width <= 39) begin
      return 2048;
    end
    if (depth > 256 && width <= 16) begin
      return 512;
    end
    if (depth > 128) begin
      return 256;
    end
    if (depth > 64) begin
      return 128;
    end
    if (depth > 32) begin
      return 64;
    end
    return 32;
  endfunction

  function automatic int plan_main_width(int macro_depth);
    case (macro_depth)
      2048:    return 39;
      512:     return 8;
      256:     return 256;
      128:     return 64;
      64:      return 256;
      default: return 46;
    endcase
  endfunction

  function automatic int plan_rem_width(int macro_depth, int rest);
    if (rest == 0) begin
      return 0;
    end
    if (macro_depth == 256) begin
      if (rest <= 32) return 32;
      if (rest <= 34) return 34;
      if (rest <= 64) return 64;
      if (rest <= 128) return 128;
      return 256;
    end
    if (macro_depth == 64) begin
      if (rest <= 20) return 20;
      if (rest <= 21) return 21;
      if (rest <= 22) return 22;
      if (rest <= 25) return 25;
      if (rest <= 28) return 28;
      return 256;
    end
    return plan_main_width(macro_depth);
  endfunction

  localparam int MACRO_DEPTH = plan_depth(WIDTH, DEPTH);
  localparam int MAIN_WIDTH = plan_main_width(MACRO_DEPTH);
  localparam int MAIN_COLS = WIDTH / MAIN_WIDTH;
  localparam int REM_WIDTH = plan_rem_width(MACRO_DEPTH, WIDTH - MAIN_COLS * MAIN_WIDTH);
  localparam int PHYS_WIDTH = MAIN_COLS * MAIN_WIDTH + REM_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = 1 << ROW_WIDTH;
  localparam int MACRO_BITS = ROWS * MACRO_DEPTH * PHYS_WIDTH;

  if (DEPTH < 2) begin : g_depth_check
    $error("tsh_ram_sp: DEPTH must be at least 2");
  end

  if (BITS <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_r [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // A shape that would waste more than its own size is not mapped.
    if (MACRO_BITS > 2 * BITS) begin : g_unmapped
      $error("tsh_ram_sp: no macro tiling for %0d x %0d (plan %0d x %0d, %0d rows)",
             DEPTH, WIDTH, MACRO_DEPTH, PHYS_WIDTH, ROWS);
    end

    typedef logic [ROW_WIDTH-1:0] row_t;

    logic [PHYS_WIDTH-1:0]       wdata_phys;
    logic [PHYS_WIDTH-1:0]       rdata_phys [ROW_SLOTS];
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    row_t                        row;
    row_t                        row_sel_r;
    logic                        read_r;
    logic [WIDTH-1:0]            hold_r;
    logic [WIDTH-1:0]            rdata_sel;

    always_comb begin
      wdata_phys            = '0;
      wdata_phys[WIDTH-1:0] = i_wdata;
    end

    if (ROWS > 1) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign row        = row_t'(i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_one_row
      always_comb begin
        macro_addr                 = '0;
        macro_addr[ADDR_WIDTH-1:0] = i_addr;
      end
      assign row = '0;
    end

    // Row slots past the last row read as zero, so the select never runs off the array.
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_spare_row
      assign rdata_phys[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_ce;

      assign row_ce = i_en && (row == row_t'(r));

      for (genvar c = 0; c < MAIN_COLS; c++) begin : g_main
        tsh_ram_sp_tile #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(MAIN_WIDTH)
        ) u_tile (
          .i_clk  (i_clk),
          .i_ce   (row_ce),
          .i_we   (i_we),
          .i_addr (macro_addr),
          .i_wdata(wdata_phys[c*MAIN_WIDTH+:MAIN_WIDTH]),
          .o_rdata(rdata_phys[r][c*MAIN_WIDTH+:MAIN_WIDTH])
        );
      end

      if (REM_WIDTH > 0) begin : g_rem
        tsh_ram_sp_tile #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(REM_WIDTH)
        ) u_tile (
          .i_clk  (i_clk),
          .i_ce   (row_ce),
          .i_we   (i_we),
          .i_addr (macro_addr),
          .i_wdata(wdata_phys[MAIN_COLS*MAIN_WIDTH+:REM_WIDTH]),
          .o_rdata(rdata_phys[r][MAIN_COLS*MAIN_WIDTH+:REM_WIDTH])
        );
      end
    end

    // The macro output is undefined after a write, so the last read is held
    // in flops and shown whenever the cycle before was not a read.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        row_sel_r <= row;
      end
      if (read_r) begin
        hold_r <= rdata_sel;
      end
    end

    assign rdata_sel = rdata_phys[row_sel_r][WIDTH-1:0];
    assign o_rdata   = read_r ? rdata_sel : hold_r;

  end

`ifndef SYNTHESIS
  a_addr_in_range : assert property (@(posedge i_clk)
    i_en |-> (int'(i_addr) < DEPTH));

  a_controls_known : assert property (@(posedge i_clk)
    !$isunknown(i_en) && (!i_en || !$isunknown({i_we, i_addr})));
`endif

endmodule
