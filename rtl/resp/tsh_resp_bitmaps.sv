// Responder bitmap store: one port shared by the responder's read of a
// locked QP's bitmap, its write-back and the acknowledgment unit's reads.
module tsh_resp_bitmaps
  import tsh_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_open,
  input  logic                    i_rd_due,
  input  logic [BITMAP_IDX_W-1:0] i_rd_idx_now,
  input  logic [BITMAP_IDX_W-1:0] i_rd_idx_late,
  output logic                    o_rd_late,
  input  logic                    i_we,
  input  logic [BITMAP_IDX_W-1:0] i_wr_idx,
  input  logic [BITMAP_W-1:0]     i_wdata,
  output logic [BITMAP_W-1:0]     o_rdata,
  input  logic                    i_bm_rd_valid,
  output logic                    o_bm_rd_ready,
  input  logic [BITMAP_IDX_W-1:0] i_bm_rd_idx
);

  logic                    rd;
  logic                    rd_late_r;
  logic                    bm_rd_fire;
  logic [BITMAP_IDX_W-1:0] addr;

  // The acknowledgment unit reads whenever we do not; data shows the next cycle.
  // Its ready comes from flops, so when its read meets the one of a context
  // response, our read moves a cycle later and the check stage waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_late_r <= 1'b0;
    end else begin
      rd_late_r <= i_rd_due && bm_rd_fire;
    end
  end

  assign rd            = (i_rd_due && !bm_rd_fire) || rd_late_r;
  assign o_rd_late     = rd_late_r;
  assign o_bm_rd_ready = i_open && !rd_late_r && !i_we;
  assign bm_rd_fire    = i_bm_rd_valid && o_bm_rd_ready;
  assign addr          = i_we ? i_wr_idx : (rd ? (rd_late_r ? i_rd_idx_late : i_rd_idx_now) : i_bm_rd_idx);

  tsh_ram_sp #(
    .WIDTH(BITMAP_W),
    .DEPTH(NUM_BITMAPS)
  ) u_bitmaps (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (rd || i_we || bm_rd_fire)),
    .i_we   (i_we),
    .i_addr (addr),
    .i_wdata(i_wdata),
    .o_rdata(o_rdata)
  );

  // Assertions
  a_bitmap_port_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({rd, i_we, bm_rd_fire}));

endmodule
