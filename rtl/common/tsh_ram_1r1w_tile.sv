// One register-file macro of the PDK, chosen by shape, with the write mask
// tied open.
module tsh_ram_1r1w_tile #(
  parameter int MACRO_DEPTH = 32,
  parameter int MACRO_WIDTH = 46
) (
  input  logic                           i_clk,
  input  logic                           i_wen,
  input  logic [$clog2(MACRO_DEPTH)-1:0] i_waddr,
  input  logic [MACRO_WIDTH-1:0]         i_wdata,
  input  logic                           i_ren,
  input  logic [$clog2(MACRO_DEPTH)-1:0] i_raddr,
  output logic [MACRO_WIDTH-1:0]         o_rdata
);

  localparam int SHAPE = MACRO_DEPTH * 10000 + MACRO_WIDTH;

  logic [MACRO_WIDTH-1:0] write_mask;

  assign write_mask = '1;

  case (SHAPE)
    128 * 10000 + 64: begin : g_128x64
      fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (write_mask)
      );
    end
    64 * 10000 + 64: begin : g_64x64
      fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (write_mask)
      );
    end
    32 * 10000 + 46: begin : g_32x46
      fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (write_mask)
      );
    end
    default: begin : g_none
      $error("tsh_ram_1r1w_tile: the PDK has no %0d x %0d register file", MACRO_DEPTH, MACRO_WIDTH);
    end
  endcase

endmodule
