// One one-port macro of the PDK, chosen by shape.
module tsh_ram_sp_tile #(
  parameter int MACRO_DEPTH = 256,
  parameter int MACRO_WIDTH = 256
) (
  input  logic                           i_clk,
  input  logic                           i_ce,
  input  logic                           i_we,
  input  logic [$clog2(MACRO_DEPTH)-1:0] i_addr,
  input  logic [MACRO_WIDTH-1:0]         i_wdata,
  output logic [MACRO_WIDTH-1:0]         o_rdata
);

  localparam int SHAPE = MACRO_DEPTH * 10000 + MACRO_WIDTH;

  // The macro names come from the PDK and are not uniform.
  case (SHAPE)
    2048 * 10000 + 39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    256 * 10000 + 256: begin : g_256x256
      fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    256 * 10000 + 128: begin : g_256x128
      fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    256 * 10000 + 64: begin : g_256x64
      fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    256 * 10000 + 34: begin : g_256x34
      fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    256 * 10000 + 32: begin : g_256x32
      fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    128 * 10000 + 64: begin : g_128x64
      fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 256: begin : g_64x256
      fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 28: begin : g_64x28
      fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 25: begin : g_64x25
      fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 22: begin : g_64x22
      fakeram_64x22 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 21: begin : g_64x21
      fakeram7_64x21 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    64 * 10000 + 20: begin : g_64x20
      fakeram_64x20 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    32 * 10000 + 46: begin : g_32x46
      fakeram_32x46 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    512 * 10000 + 8: begin : g_512x8
      fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
      );
    end
    default: begin : g_none
      $error("tsh_ram_sp_tile: the PDK has no %0d x %0d one-port macro", MACRO_DEPTH, MACRO_WIDTH);
    end
  endcase

endmodule
