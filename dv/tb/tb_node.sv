// One engine with its memory, MACs and firmware port
`timescale 1ps / 1ps
module tb_node
  import tb_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_rst_n,
  input longint i_cycle
);
  logic tx_tvalid;
  logic tx_tready;
  logic [DATA_W-1:0] tx_tdata;
  logic [KEEP_W-1:0] tx_tkeep;
  logic tx_tlast;

  logic rx_tvalid;
  logic rx_tready;
  logic [DATA_W-1:0] rx_tdata;
  logic [KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic rx_ecn;

  logic [NUM_PRIO-1:0] xoff;

  logic mem_awvalid;
  logic mem_awready;
  logic [AXI_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic mem_wvalid;
  logic mem_wready;
  logic [DATA_W-1:0] mem_wdata;
  logic [KEEP_W-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid;
  logic mem_bready;
  logic [AXI_ID_W-1:0] mem_bid;
  logic [1:0] mem_bresp;
  logic mem_arvalid;
  logic mem_arready;
  logic [AXI_ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic mem_rvalid;
  logic mem_rready;
  logic [AXI_ID_W-1:0] mem_rid;
  logic [DATA_W-1:0] mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;

  tb_axil_if axil_if (.clk(i_clk));

  assign axil_if.cycle = i_cycle;

  tsh_rdma dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_tx_tvalid(tx_tvalid),
    .i_tx_tready(tx_tready),
    .o_tx_tdata(tx_tdata),
    .o_tx_tkeep(tx_tkeep),
    .o_tx_tlast(tx_tlast),
    .i_rx_tvalid(rx_tvalid),
    .o_rx_tready(rx_tready),
    .i_rx_tdata(rx_tdata),
    .i_rx_tkeep(rx_tkeep),
    .i_rx_tlast(rx_tlast),
    .i_rx_tuser(rx_tuser),
    .i_rx_ecn(rx_ecn),
    .i_xoff(xoff),
    .o_mem_awvalid(mem_awvalid),
    .i_mem_awready(mem_awready),
    .o_mem_awid(mem_awid),
    .o_mem_awaddr(mem_awaddr),
    .o_mem_awlen(mem_awlen),
    .o_mem_awsize(mem_awsize),
    .o_mem_awburst(mem_awburst),
    .o_mem_wvalid(mem_wvalid),
    .i_mem_wready(mem_wready),
    .o_mem_wdata(mem_wdata),
    .o_mem_wstrb(mem_wstrb),
    .o_mem_wlast(mem_wlast),
    .i_mem_bvalid(mem_bvalid),
    .o_mem_bready(mem_bready),
    .i_mem_bid(mem_bid),
    .i_mem_bresp(mem_bresp),
    .o_mem_arvalid(mem_arvalid),
    .i_mem_arready(mem_arready),
    .o_mem_arid(mem_arid),
    .o_mem_araddr(mem_araddr),
    .o_mem_arlen(mem_arlen),
    .o_mem_arsize(mem_arsize),
    .o_mem_arburst(mem_arburst),
    .i_mem_rvalid(mem_rvalid),
    .o_mem_rready(mem_rready),
    .i_mem_rid(mem_rid),
    .i_mem_rdata(mem_rdata),
    .i_mem_rresp(mem_rresp),
    .i_mem_rlast(mem_rlast),
    .i_axil_awvalid(axil_if.awvalid),
    .o_axil_awready(axil_if.awready),
    .i_axil_awaddr(axil_if.awaddr),
    .i_axil_wvalid(axil_if.wvalid),
    .o_axil_wready(axil_if.wready),
    .i_axil_wdata(axil_if.wdata),
    .i_axil_wstrb(axil_if.wstrb),
    .o_axil_bvalid(axil_if.bvalid),
    .i_axil_bready(axil_if.bready),
    .o_axil_bresp(axil_if.bresp),
    .i_axil_arvalid(axil_if.arvalid),
    .o_axil_arready(axil_if.arready),
    .i_axil_araddr(axil_if.araddr),
    .o_axil_rvalid(axil_if.rvalid),
    .i_axil_rready(axil_if.rready),
    .o_axil_rdata(axil_if.rdata),
    .o_axil_rresp(axil_if.rresp)
  );

  tb_axi_mem #(
    .ENGINE(ENGINE)
  ) mem (
    .i_clk(i_clk),
    .i_rst_n(i_mem_rst_n),
    .i_master_rst_n(i_rst_n),
    .i_awvalid(mem_awvalid),
    .o_awready(mem_awready),
    .i_awid(mem_awid),
    .i_awaddr(mem_awaddr),
    .i_awlen(mem_awlen),
    .i_awsize(mem_awsize),
    .i_awburst(mem_awburst),
    .i_wvalid(mem_wvalid),
    .o_wready(mem_wready),
    .i_wdata(mem_wdata),
    .i_wstrb(mem_wstrb),
    .i_wlast(mem_wlast),
    .o_bvalid(mem_bvalid),
    .i_bready(mem_bready),
    .o_bid(mem_bid),
    .o_bresp(mem_bresp),
    .i_arvalid(mem_arvalid),
    .o_arready(mem_arready),
    .i_arid(mem_arid),
    .i_araddr(mem_araddr),
    .i_arlen(mem_arlen),
    .i_arsize(mem_arsize),
    .i_arburst(mem_arburst),
    .o_rvalid(mem_rvalid),
    .i_rready(mem_rready),
    .o_rid(mem_rid),
    .o_rdata(mem_rdata),
    .o_rresp(mem_rresp),
    .o_rlast(mem_rlast)
  );

  tb_mac_tx #(
    .ENGINE(ENGINE)
  ) mac_tx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tvalid(tx_tvalid),
    .o_tready(tx_tready),
    .i_tdata(tx_tdata),
    .i_tkeep(tx_tkeep),
    .i_tlast(tx_tlast),
    .o_xoff(xoff)
  );

  tb_mac_rx #(
    .ENGINE(ENGINE)
  ) mac_rx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_tvalid(rx_tvalid),
    .i_tready(rx_tready),
    .o_tdata(rx_tdata),
    .o_tkeep(rx_tkeep),
    .o_tlast(rx_tlast),
    .o_tuser(rx_tuser),
    .o_ecn(rx_ecn)
  );

  // Firmware port idle until the model drives it
  initial begin
    axil_if.awvalid = 0;
    axil_if.awaddr = 0;
    axil_if.wvalid = 0;
    axil_if.wdata = 0;
    axil_if.wstrb = 0;
    axil_if.bready = 0;
    axil_if.arvalid = 0;
    axil_if.araddr = 0;
    axil_if.rready = 0;
    tb_env::init();
    tb_env::fw[ENGINE] = new(ENGINE, axil_if, tb_env::mem[ENGINE]);
  end

  // No port takes or offers a transfer in reset; judged from the second reset edge on, because
  // the first one is where the synchronous reset takes effect.
  bit in_reset_prev;
  always @(posedge i_clk) begin
    if (!i_rst_n && in_reset_prev) begin
      if (tx_tvalid || mem_awvalid || mem_wvalid || mem_arvalid || axil_if.bvalid ||
          axil_if.rvalid) begin
        tb_hooks::error($sformatf("engine %s: a valid output is high in reset",
                                  tb_env::engine_name(ENGINE)));
      end
      if (rx_tready || axil_if.awready || axil_if.wready || axil_if.arready) begin
        tb_hooks::error($sformatf("engine %s: a ready output is high in reset",
                                  tb_env::engine_name(ENGINE)));
      end
    end
    in_reset_prev = !i_rst_n;
  end
endmodule
