// Clock, resets and cycle count shared by the testbench
`timescale 1ps / 1ps
interface tb_sys_if (
  input logic clk
);
  logic [1:0] rst_n;
  logic [1:0] mem_rst_n;
  longint cycle;
endinterface
