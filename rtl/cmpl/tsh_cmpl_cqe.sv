// CQE writer: places each 32-byte entry in its ring, one 64-byte beat per
// entry, and reports every B response in issue order. The producer index of
// every CQ lives here. Entries were reserved before their work started, so a
// write never waits for ring space.
module tsh_cmpl_cqe
  import tsh_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cq_cfg_t [NUM_CQ-1:0]       i_cq_cfg,
    output logic    [NUM_CQ-1:0][15:0] o_cq_pi,

    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  logic [       CQ_W-1:0] i_req_cq,
    input  logic [CQE_BYTES*8-1:0] i_req_entry,

    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output mem_a_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output mem_w_t       o_w,
    input  logic         i_b_valid,
    input  logic   [1:0] i_b_resp,

    output logic                                      o_done_valid,
    output cqe_done_t                                 o_done,
    output logic      [$clog2(MAX_OUTSTANDING+1)-1:0] o_outstanding
);

  localparam int ENTRY_W = CQE_BYTES * 8;
  localparam int PHASE_BIT = ENTRY_W - 8;
  localparam int LO_W = 32;
  localparam int HI_W = ADDR_W - LO_W;
  localparam int BASE_LO_W = LO_W - 6;
  localparam int OUT_CNT_W = $clog2(MAX_OUTSTANDING + 1);

  typedef logic [OUT_CNT_W-1:0] out_cnt_t;

  // Stage 1 and 2 registers
  logic                         s1_valid_r;
  logic     [   CQ_W-1:0]       s1_cq_r;
  logic     [ENTRY_W-1:0]       s1_entry_r;
  logic                         s1_upper_r;
  logic     [     LO_W:0]       s1_lo_sum_r;
  logic     [   HI_W-1:0]       s1_base_hi_r;

  logic                         aw_valid_r;
  logic                         w_valid_r;
  mem_a_t                       aw_r;
  mem_w_t                       w_r;

  logic     [ NUM_CQ-1:0][15:0] pi_r;

  // Outstanding writes, oldest first
  logic                         out_push_ready;
  logic                         out_pop_valid;
  logic     [   CQ_W-1:0]       out_pop_cq;
  out_cnt_t                     out_count;

  logic                         take;
  logic                         s1_advance;
  logic                         writer_free;
  cq_cfg_t                      cfg_sel;
  logic     [       15:0]       pi_sel;
  logic     [       15:0]       index_mask;
  logic     [       15:0]       index;
  logic                         phase;
  logic     [ENTRY_W-1:0]       entry_phased;

  assign writer_free = !aw_valid_r && !w_valid_r;
  assign s1_advance  = s1_valid_r && writer_free && out_push_ready;
  assign o_req_ready = i_rst_n && (!s1_valid_r || s1_advance);
  assign take        = i_req_valid && o_req_ready;

  // Ring index and phase
  assign cfg_sel     = i_cq_cfg[i_req_cq];
  assign pi_sel      = pi_r[i_req_cq];

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      index_mask[i] = (4'(i) < cfg_sel.log_size);
    end
    index = pi_sel & index_mask;
    phase = !pi_sel[cfg_sel.log_size];
    entry_phased = i_req_entry;
    entry_phased[PHASE_BIT] = phase;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pi_r <= '0;
    end else if (take) begin
      pi_r[i_req_cq] <= pi_sel + 16'd1;
    end
  end

  assign o_cq_pi = pi_r;

  // Stage 1: low address word. The base is 64-byte aligned and the entry
  // offset is index * 32, so the low sum can carry into the high part.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (take) begin
      s1_valid_r <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_cq_r      <= i_req_cq;
      s1_entry_r   <= entry_phased;
      s1_upper_r   <= index[0];
      s1_lo_sum_r  <= {1'b0, cfg_sel.base[BASE_LO_W-1:0], 6'b0} + {12'b0, index, 5'b0};
      s1_base_hi_r <= cfg_sel.base[41:BASE_LO_W];
    end
  end

  // Stage 2: high address word and the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (s1_advance) begin
        aw_valid_r <= 1'b1;
      end else if (i_aw_ready) begin
        aw_valid_r <= 1'b0;
      end
      if (s1_advance) begin
        w_valid_r <= 1'b1;
      end else if (i_w_ready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_advance) begin
      // The beat address is 64-byte aligned; an odd entry sits in the upper half
      aw_r.addr <= {s1_base_hi_r + HI_W'(s1_lo_sum_r[LO_W]), s1_lo_sum_r[LO_W-1:6], 6'b0};
      aw_r.len  <= 8'd0;
      w_r.last  <= 1'b1;
      if (s1_upper_r) begin
        w_r.data <= {s1_entry_r, {ENTRY_W{1'b0}}};
        w_r.strb <= {{CQE_BYTES{1'b1}}, {CQE_BYTES{1'b0}}};
      end else begin
        w_r.data <= {{ENTRY_W{1'b0}}, s1_entry_r};
        w_r.strb <= {{CQE_BYTES{1'b0}}, {CQE_BYTES{1'b1}}};
      end
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;
  assign o_w_valid  = w_valid_r;
  assign o_w        = w_r;

  // B responses come back in issue order on the single write ID
  tsh_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_outstanding (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(s1_advance),
      .o_push_ready(out_push_ready),
      .i_push_data(s1_cq_r),
      .o_pop_valid(out_pop_valid),
      .i_pop_ready(i_b_valid),
      .o_pop_data(out_pop_cq),
      .o_count(out_count)
  );

  // The done report is registered, so the B response does not reach the
  // register port in the cycle it arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= i_b_valid && out_pop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) begin
      o_done.cq    <= out_pop_cq;
      o_done.error <= (i_b_resp != AXI_OKAY);
    end
  end

  assign o_outstanding = out_count;

  // Assertions
  a_b_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> out_pop_valid);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_count <= out_cnt_t'(MAX_OUTSTANDING));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )));

  a_configured_cq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> cfg_sel.valid);

endmodule
