// The engine, started with every register unknown, leaves reset with every
// valid and ready at its ports known. Inputs are held idle throughout.
`timescale 1ps / 1ps
module tb_reset_x;
  localparam int DATA_W = 512;
  localparam int KEEP_W = 64;
  localparam int ADDR_W = 48;
  localparam int AXI_ID_W = 2;
  localparam int NUM_PRIO = 8;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2200;
  localparam int NUM_CONTROLS = 14;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;

  always #1042 clk = ~clk;

  // Control outputs
  logic tx_tvalid;
  logic tx_tlast;
  logic rx_tready;
  logic mem_awvalid;
  logic mem_wvalid;
  logic mem_wlast;
  logic mem_bready;
  logic mem_arvalid;
  logic mem_rready;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;

  // Data outputs, not checked
  logic [DATA_W-1:0] tx_tdata;
  logic [KEEP_W-1:0] tx_tkeep;
  logic [AXI_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic [DATA_W-1:0] mem_wdata;
  logic [KEEP_W-1:0] mem_wstrb;
  logic [AXI_ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic [1:0] axil_bresp;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;

  tsh_rdma dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .o_tx_tvalid(tx_tvalid),
    .i_tx_tready(1'b1),
    .o_tx_tdata(tx_tdata),
    .o_tx_tkeep(tx_tkeep),
    .o_tx_tlast(tx_tlast),
    .i_rx_tvalid(1'b0),
    .o_rx_tready(rx_tready),
    .i_rx_tdata('0),
    .i_rx_tkeep('0),
    .i_rx_tlast(1'b0),
    .i_rx_tuser(1'b0),
    .i_rx_ecn(1'b0),
    .i_xoff('0),
    .o_mem_awvalid(mem_awvalid),
    .i_mem_awready(1'b1),
    .o_mem_awid(mem_awid),
    .o_mem_awaddr(mem_awaddr),
    .o_mem_awlen(mem_awlen),
    .o_mem_awsize(mem_awsize),
    .o_mem_awburst(mem_awburst),
    .o_mem_wvalid(mem_wvalid),
    .i_mem_wready(1'b1),
    .o_mem_wdata(mem_wdata),
    .o_mem_wstrb(mem_wstrb),
    .o_mem_wlast(mem_wlast),
    .i_mem_bvalid(1'b0),
    .o_mem_bready(mem_bready),
    .i_mem_bid('0),
    .i_mem_bresp('0),
    .o_mem_arvalid(mem_arvalid),
    .i_mem_arready(1'b1),
    .o_mem_arid(mem_arid),
    .o_mem_araddr(mem_araddr),
    .o_mem_arlen(mem_arlen),
    .o_mem_arsize(mem_arsize),
    .o_mem_arburst(mem_arburst),
    .i_mem_rvalid(1'b0),
    .o_mem_rready(mem_rready),
    .i_mem_rid('0),
    .i_mem_rdata('0),
    .i_mem_rresp('0),
    .i_mem_rlast(1'b0),
    .i_axil_awvalid(1'b0),
    .o_axil_awready(axil_awready),
    .i_axil_awaddr('0),
    .i_axil_wvalid(1'b0),
    .o_axil_wready(axil_wready),
    .i_axil_wdata('0),
    .i_axil_wstrb('0),
    .o_axil_bvalid(axil_bvalid),
    .i_axil_bready(1'b1),
    .o_axil_bresp(axil_bresp),
    .i_axil_arvalid(1'b0),
    .o_axil_arready(axil_arready),
    .i_axil_araddr('0),
    .o_axil_rvalid(axil_rvalid),
    .i_axil_rready(1'b1),
    .o_axil_rdata(axil_rdata),
    .o_axil_rresp(axil_rresp)
  );

  // Valids are known, and a last is known while its valid is high
  task automatic check_controls(input int cycle);
    logic [NUM_CONTROLS-1:0] controls;
    string names[NUM_CONTROLS] = '{
      "o_tx_tvalid", "o_tx_tlast", "o_rx_tready", "o_mem_awvalid", "o_mem_wvalid",
      "o_mem_wlast", "o_mem_bready", "o_mem_arvalid", "o_mem_rready", "o_axil_awready",
      "o_axil_wready", "o_axil_bvalid", "o_axil_arready", "o_axil_rvalid"
    };
    controls = {tx_tvalid, tx_tvalid === 1'b1 ? tx_tlast : 1'b0, rx_tready, mem_awvalid,
                mem_wvalid, mem_wvalid === 1'b1 ? mem_wlast : 1'b0, mem_bready, mem_arvalid,
                mem_rready, axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid};
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      if ($isunknown(controls[NUM_CONTROLS-1-i])) begin
        $display("cycle %0d after reset: %s is unknown", cycle, names[i]);
        errors++;
      end
    end
  endtask

  // Nothing may start while the engine is idle, so every valid stays low
  task automatic check_idle(input int cycle);
    if (tx_tvalid === 1'b1 || mem_awvalid === 1'b1 || mem_wvalid === 1'b1
        || mem_arvalid === 1'b1 || axil_bvalid === 1'b1 || axil_rvalid === 1'b1) begin
      $display("cycle %0d after reset: a valid is asserted with no request", cycle);
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
      check_idle(cycle);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d unknown or unexpected control outputs", errors);
    end
    $finish;
  end

endmodule
