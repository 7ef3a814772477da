// Memory-region table: 256 entries of 128 bits in a one-port RAM, with the
// valid bits in flops so that a table never written reads as invalid after
// reset. The responder's reads own the RAM port. A firmware word write is a
// read-modify-write of the entry that waits for free cycles, so a packet
// checked before the RAM write sees the old entry and one checked after it
// sees the new one.
module tsh_regs_mr
  import tsh_pkg::*;
  import tsh_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Firmware access
  input logic i_req_valid,
  input reg_req_t i_req,
  output logic o_rsp_valid,
  output reg_rsp_t o_rsp,

  // Responder lookups
  input logic i_mr_rd_valid,
  input logic [MR_W-1:0] i_mr_rd_idx,
  output mr_t o_mr_rd_data
);

  typedef enum logic [2:0] {
    S_IDLE = 3'd0,
    S_READ = 3'd1,
    S_CAPTURE = 3'd2,
    S_WRITE = 3'd3,
    S_RESPOND = 3'd4
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [MR_W-1:0] entry_r;
  logic [1:0] word_r;
  logic write_r;
  logic [REG_DATA_W-1:0] wdata_r;
  mr_t row_r;
  mr_t merged;
  logic [NUM_MR-1:0] valid_r;
  logic lookup_valid_r;
  logic rsp_valid_r;
  reg_rsp_t rsp_r;

  logic ram_en;
  logic ram_we;
  logic [MR_W-1:0] ram_addr;
  logic [MR_BITS-1:0] ram_wdata;
  logic [MR_BITS-1:0] ram_rdata;
  mr_t ram_row;
  logic fw_read_now;
  logic fw_write_now;

  assign ram_row = mr_t'(ram_rdata);

  // RAM port: responder first, and no access at all in reset
  assign fw_read_now = (state_r == S_READ) && !i_mr_rd_valid;
  assign fw_write_now = (state_r == S_WRITE) && !i_mr_rd_valid;
  assign ram_en = i_rst_n && (i_mr_rd_valid || fw_read_now || fw_write_now);
  assign ram_we = i_rst_n && fw_write_now;
  assign ram_addr = i_mr_rd_valid ? i_mr_rd_idx : entry_r;
  assign ram_wdata = MR_BITS'(merged);

  tsh_ram_sp #(
    .WIDTH(MR_BITS),
    .DEPTH(NUM_MR)
  ) u_table (
    .i_clk(i_clk),
    .i_en(ram_en),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  // Word merge; the valid bit lives in flops and the RAM copy stays zero
  always_comb begin
    merged = row_r;
    merged.valid = 1'b0;
    merged.rsvd = '0;
    case (word_r)
      MRW_BASE_LO: merged.base[31:0] = wdata_r;
      MRW_BASE_HI: merged.base[47:32] = wdata_r[15:0];
      MRW_LENGTH: merged.length = wdata_r;
      default: begin
        merged.key_tag = wdata_r[23:0];
        merged.write_enable = wdata_r[30];
      end
    endcase
  end

  // Firmware sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (i_req_valid) begin
          state_nxt = S_READ;
        end
      end
      S_READ: begin
        if (fw_read_now) begin
          state_nxt = S_CAPTURE;
        end
      end
      S_CAPTURE: state_nxt = write_r ? S_WRITE : S_RESPOND;
      S_WRITE: begin
        if (fw_write_now) begin
          state_nxt = S_RESPOND;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      valid_r <= '0;
      lookup_valid_r <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (fw_write_now && (word_r == MRW_KEY)) begin
        valid_r[entry_r] <= wdata_r[31];
      end
      if (i_mr_rd_valid) begin
        lookup_valid_r <= valid_r[i_mr_rd_idx];
      end
      rsp_valid_r <= (state_r == S_RESPOND);
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == S_IDLE) && i_req_valid) begin
      entry_r <= i_req.addr[11:4];
      word_r <= i_req.addr[3:2];
      write_r <= i_req.write;
      wdata_r <= i_req.wdata;
    end
    if (state_r == S_CAPTURE) begin
      row_r <= ram_row;
    end
    if (state_r == S_RESPOND) begin
      rsp_r.err <= 1'b0;
      rsp_r.rdata <= '0;
      if (!write_r) begin
        case (word_r)
          MRW_BASE_LO: rsp_r.rdata <= row_r.base[31:0];
          MRW_BASE_HI: rsp_r.rdata <= 32'(row_r.base[47:32]);
          MRW_LENGTH: rsp_r.rdata <= row_r.length;
          default: rsp_r.rdata <= {valid_r[entry_r], row_r.write_enable, 6'b0, row_r.key_tag};
        endcase
      end
    end
  end

  // Lookup result: RAM row with the flop valid bit of the same cycle
  always_comb begin
    o_mr_rd_data = ram_row;
    o_mr_rd_data.valid = lookup_valid_r;
    o_mr_rd_data.rsvd = '0;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_valid_r ? rsp_r : '0;

  // Assertions
  a_request_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid |-> (state_r == S_IDLE));

  a_responder_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mr_rd_valid |-> !ram_we);

  a_write_in_bounds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we |-> (ram_addr == entry_r));

endmodule
