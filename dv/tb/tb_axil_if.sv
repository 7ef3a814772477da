// Register port pins driven by the firmware model
`timescale 1ps / 1ps
interface tb_axil_if (
  input logic clk
);
  longint cycle;
  logic awvalid;
  logic awready;
  logic [19:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [19:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
endinterface
