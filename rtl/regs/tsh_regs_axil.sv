// AXI4-Lite front end of the register port. We hold one write (AW and W may
// come in either order) and one read, pass them to the register blocks one
// request at a time, and answer on B or R when the block responds. Reads and
// writes take turns when both wait, and every ready stays low in reset and
// for the first cycle after it.
module tsh_regs_axil
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // AXI4-Lite slave
  input logic i_axil_awvalid,
  output logic o_axil_awready,
  input logic [REG_ADDR_W-1:0] i_axil_awaddr,
  input logic i_axil_wvalid,
  output logic o_axil_wready,
  input logic [REG_DATA_W-1:0] i_axil_wdata,
  output logic o_axil_bvalid,
  input logic i_axil_bready,
  output logic [1:0] o_axil_bresp,
  input logic i_axil_arvalid,
  output logic o_axil_arready,
  input logic [REG_ADDR_W-1:0] i_axil_araddr,
  output logic o_axil_rvalid,
  input logic i_axil_rready,
  output logic [REG_DATA_W-1:0] o_axil_rdata,
  output logic [1:0] o_axil_rresp,

  // Requests to the register blocks
  output logic o_req_valid,
  output reg_req_t o_req,
  input logic i_rsp_valid,
  input reg_rsp_t i_rsp
);

  logic live_r;
  logic aw_held_r;
  logic aw_held_nxt;
  logic [REG_ADDR_W-1:0] aw_addr_r;
  logic w_held_r;
  logic w_held_nxt;
  logic [REG_DATA_W-1:0] w_data_r;
  logic ar_held_r;
  logic ar_held_nxt;
  logic [REG_ADDR_W-1:0] ar_addr_r;
  logic write_issued_r;
  logic write_issued_nxt;
  logic read_issued_r;
  logic read_issued_nxt;
  logic busy_r;
  logic busy_nxt;
  logic busy_write_r;
  logic prefer_read_r;
  logic req_valid_r;
  reg_req_t req_r;
  logic bvalid_r;
  logic bvalid_nxt;
  logic [1:0] bresp_r;
  logic rvalid_r;
  logic rvalid_nxt;
  logic [REG_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic write_waiting;
  logic read_waiting;
  logic issue_write;
  logic issue_read;

  // Handshakes
  assign o_axil_awready = live_r && !aw_held_r;
  assign o_axil_wready = live_r && !w_held_r;
  assign o_axil_arready = live_r && !ar_held_r;
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign b_fire = bvalid_r && i_axil_bready;
  assign r_fire = rvalid_r && i_axil_rready;

  // Issue one request at a time
  assign write_waiting = aw_held_r && w_held_r && !write_issued_r;
  assign read_waiting = ar_held_r && !read_issued_r;
  assign issue_write = !busy_r && write_waiting && (!read_waiting || !prefer_read_r);
  assign issue_read = !busy_r && read_waiting && !issue_write;

  always_comb begin
    aw_held_nxt = aw_held_r;
    w_held_nxt = w_held_r;
    ar_held_nxt = ar_held_r;
    write_issued_nxt = write_issued_r;
    read_issued_nxt = read_issued_r;
    busy_nxt = busy_r;
    bvalid_nxt = bvalid_r;
    rvalid_nxt = rvalid_r;

    if (aw_fire) begin
      aw_held_nxt = 1'b1;
    end
    if (w_fire) begin
      w_held_nxt = 1'b1;
    end
    if (ar_fire) begin
      ar_held_nxt = 1'b1;
    end

    if (issue_write) begin
      write_issued_nxt = 1'b1;
      busy_nxt = 1'b1;
    end
    if (issue_read) begin
      read_issued_nxt = 1'b1;
      busy_nxt = 1'b1;
    end

    if (i_rsp_valid && busy_r) begin
      busy_nxt = 1'b0;
      if (busy_write_r) begin
        bvalid_nxt = 1'b1;
      end else begin
        rvalid_nxt = 1'b1;
      end
    end

    if (b_fire) begin
      bvalid_nxt = 1'b0;
      aw_held_nxt = 1'b0;
      w_held_nxt = 1'b0;
      write_issued_nxt = 1'b0;
    end
    if (r_fire) begin
      rvalid_nxt = 1'b0;
      ar_held_nxt = 1'b0;
      read_issued_nxt = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      ar_held_r <= 1'b0;
      write_issued_r <= 1'b0;
      read_issued_r <= 1'b0;
      busy_r <= 1'b0;
      busy_write_r <= 1'b0;
      prefer_read_r <= 1'b0;
      req_valid_r <= 1'b0;
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
      aw_held_r <= aw_held_nxt;
      w_held_r <= w_held_nxt;
      ar_held_r <= ar_held_nxt;
      write_issued_r <= write_issued_nxt;
      read_issued_r <= read_issued_nxt;
      busy_r <= busy_nxt;
      req_valid_r <= issue_write || issue_read;
      bvalid_r <= bvalid_nxt;
      rvalid_r <= rvalid_nxt;
      if (issue_write || issue_read) begin
        busy_write_r <= issue_write;
        prefer_read_r <= issue_write;
      end
    end
  end

  // Captured channels, request and response data
  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
    end
    if (ar_fire) begin
      ar_addr_r <= i_axil_araddr;
    end
    if (issue_write) begin
      req_r.write <= 1'b1;
      req_r.addr <= aw_addr_r;
      req_r.wdata <= w_data_r;
    end else if (issue_read) begin
      req_r.write <= 1'b0;
      req_r.addr <= ar_addr_r;
      req_r.wdata <= '0;
    end
    if (i_rsp_valid && busy_r) begin
      if (busy_write_r) begin
        bresp_r <= i_rsp.err ? AXI_SLVERR : AXI_OKAY;
      end else begin
        rdata_r <= i_rsp.rdata;
        rresp_r <= i_rsp.err ? AXI_SLVERR : AXI_OKAY;
      end
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // Assertions
  a_bvalid_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bvalid_r && !i_axil_bready) |=> (bvalid_r && $stable(bresp_r)));

  a_rvalid_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rvalid_r && !i_axil_rready) |=> (rvalid_r && $stable(rdata_r) && $stable(rresp_r)));

  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r |-> !$past(busy_r));

  a_response_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> busy_r);

  a_no_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> !(o_axil_awready || o_axil_wready || o_axil_arready || o_axil_bvalid || o_axil_rvalid));

endmodule
