// Receive stream front end. Every beat from the MAC is registered as it
// arrives, and the stream is realigned twice: transport header to lane 0 for
// the CRC, payload to lane 0 for the buffer. The payload leaves three cycles
// after its beat, and a frame's last-beat facts leave five cycles after it,
// when the header decode of the same frame is ready.
module tsh_rx_stream
  import tsh_pkg::*;
  import tsh_rx_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_rx_tvalid,
  output logic                  o_rx_tready,
  input  logic [DATA_W-1:0]     i_rx_tdata,
  input  logic [KEEP_W-1:0]     i_rx_tkeep,
  input  logic                  i_rx_tlast,
  input  logic                  i_rx_tuser,
  input  logic                  i_rx_ecn,

  output logic                  o_beat_valid,
  output logic [DATA_W-1:0]     o_beat_data,
  output logic                  o_beat_last,
  output idx_t                  o_beat_idx,
  output logic                  o_beat0,
  output logic [FRAME_ID_W-1:0] o_frame_id,

  output logic                  o_pay_valid,
  output logic [DATA_W-1:0]     o_pay_data,
  output idx_t                  o_pay_k,

  output logic                  o_end_valid,
  output end_info_t             o_end_info,
  output logic [31:0]           o_crc
);

  // Input register
  logic                  ready_r;
  logic                  in_valid_r;
  logic [DATA_W-1:0]     in_data_r;
  logic                  in_last_r;
  logic                  in_user_r;
  logic                  in_ecn_r;
  logic [LANE_CNT_W-1:0] in_lanes_r;
  idx_t                  in_idx_r;
  idx_t                  next_idx_r;
  logic [LANE_CNT_W-1:0] lanes_nxt;
  logic                  in_fire;

  assign o_rx_tready = ready_r;
  assign in_fire     = i_rx_tvalid && ready_r;

  // The MAC keeps tkeep contiguous, so the lane count is the highest kept lane plus one.
  always_comb begin
    lanes_nxt = '0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (i_rx_tkeep[lane]) begin
        lanes_nxt = LANE_CNT_W'(lane + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= 1'b0;
      in_valid_r <= 1'b0;
      next_idx_r <= '0;
    end else begin
      ready_r    <= 1'b1;
      in_valid_r <= in_fire;
      if (in_fire) begin
        if (i_rx_tlast) begin
          next_idx_r <= '0;
        end else if (next_idx_r != '1) begin
          next_idx_r <= next_idx_r + idx_t'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      in_data_r  <= i_rx_tdata;
      in_last_r  <= i_rx_tlast;
      in_user_r  <= i_rx_tuser;
      in_ecn_r   <= i_rx_ecn;
      in_lanes_r <= lanes_nxt;
      in_idx_r   <= next_idx_r;
    end
  end

  // Previous beat and frame family
  logic [DATA_W-1:0]     prev_r;
  logic                  frame_ipv6_r;
  logic                  beat_ipv6;
  logic                  is_beat0;
  logic [FRAME_ID_W-1:0] frame_id_r;

  assign is_beat0  = in_valid_r && (in_idx_r == '0);
  assign beat_ipv6 = is_beat0 ? ({frame_byte(in_data_r, in_data_r, 16), frame_byte(in_data_r, in_data_r, 17)}
                                 == ETH_TYPE_IPV6)
                              : frame_ipv6_r;

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prev_r <= in_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_ipv6_r <= 1'b0;
      frame_id_r   <= '0;
    end else if (is_beat0) begin
      frame_ipv6_r <= beat_ipv6;
      frame_id_r   <= frame_id_r + FRAME_ID_W'(1);
    end
  end

  // CRC feed
  idx_t                  crc_base;
  logic [LANE_CNT_W-1:0] crc_shift;
  logic                  crc_tail_r;
  logic                  crc_tail_first_r;
  logic [LANE_CNT_W-1:0] crc_tail_lanes_r;
  logic                  crc_valid;
  logic                  crc_first;
  logic                  crc_last;
  logic [DATA_W-1:0]     crc_data;
  logic [KEEP_W-1:0]     crc_keep;
  logic                  crc_out_valid;
  logic [31:0]           crc_out;
  logic [31:0]           crc_result_r;
  logic                  beat_crc;
  logic                  beat_crc_last;
  logic                  crc_sent;

  assign crc_base      = beat_ipv6 ? idx_t'(1) : idx_t'(0);
  assign crc_shift     = beat_ipv6 ? LANE_CNT_W'(TH_SHIFT_V6) : LANE_CNT_W'(TH_SHIFT_V4);
  assign beat_crc      = in_valid_r && (in_idx_r > crc_base);
  assign beat_crc_last = in_last_r && (in_lanes_r <= crc_shift);
  assign crc_sent      = (in_idx_r > crc_base) || ((in_idx_r == crc_base) && (in_lanes_r > crc_shift));

  always_comb begin
    crc_valid = 1'b0;
    crc_first = 1'b0;
    crc_last  = 1'b0;
    crc_data  = realign(prev_r, in_data_r, beat_ipv6, 1'b0);
    crc_keep  = '1;
    if (crc_tail_r) begin
      crc_valid = 1'b1;
      crc_first = crc_tail_first_r;
      crc_last  = 1'b1;
      crc_data  = realign(prev_r, '0, frame_ipv6_r, 1'b0);
      crc_keep  = keep_of(crc_tail_lanes_r);
    end else if (beat_crc) begin
      crc_valid = 1'b1;
      crc_first = (in_idx_r == crc_base + idx_t'(1));
      crc_last  = beat_crc_last;
      if (beat_crc_last) begin
        crc_keep = keep_of(LANE_CNT_W'(BEAT_BYTES) + in_lanes_r - crc_shift);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_tail_r <= 1'b0;
    end else begin
      crc_tail_r <= in_valid_r && in_last_r && (in_idx_r >= crc_base) && (in_lanes_r > crc_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && in_last_r) begin
      crc_tail_first_r <= (in_idx_r == crc_base);
      crc_tail_lanes_r <= in_lanes_r - crc_shift;
    end
  end

  tsh_crc32 u_crc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(crc_valid),
    .i_first(crc_first),
    .i_last (crc_last),
    .i_data (crc_data),
    .i_keep (crc_keep),
    .o_valid(crc_out_valid),
    .o_crc  (crc_out)
  );

  always_ff @(posedge i_clk) begin
    if (crc_out_valid) begin
      crc_result_r <= crc_out;
    end
  end

  // Payload realignment and delay
  logic [PAY_STAGES-1:0]             pay_valid_r;
  logic [PAY_STAGES-1:0][DATA_W-1:0] pay_data_r;
  idx_t [PAY_STAGES-1:0]             pay_k_r;
  logic                              pay_tail_r;
  idx_t                              pay_tail_k_r;
  logic                              pay_valid_nxt;
  logic [DATA_W-1:0]                 pay_data_nxt;
  idx_t                              pay_k_nxt;

  always_comb begin
    pay_valid_nxt = 1'b0;
    pay_data_nxt  = realign(prev_r, in_data_r, beat_ipv6, 1'b1);
    pay_k_nxt     = in_idx_r - idx_t'(2);
    if (pay_tail_r) begin
      pay_valid_nxt = 1'b1;
      pay_data_nxt  = realign(prev_r, '0, frame_ipv6_r, 1'b1);
      pay_k_nxt     = pay_tail_k_r;
    end else if (in_valid_r && (in_idx_r >= idx_t'(2))) begin
      pay_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_tail_r  <= 1'b0;
      pay_valid_r <= '0;
    end else begin
      pay_tail_r  <= in_valid_r && in_last_r && (in_idx_r >= idx_t'(1));
      pay_valid_r <= {pay_valid_r[PAY_STAGES-2:0], pay_valid_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && in_last_r) begin
      pay_tail_k_r <= in_idx_r - idx_t'(1);
    end
    pay_data_r <= {pay_data_r[PAY_STAGES-2:0], pay_data_nxt};
    pay_k_r    <= {pay_k_r[PAY_STAGES-2:0], pay_k_nxt};
  end

  // End-of-frame pipeline to the verdict
  logic [END_STAGES-1:0]      end_valid_r;
  end_info_t [END_STAGES-1:0] end_info_r;
  end_info_t                  end_info_nxt;

  always_comb begin
    end_info_nxt.user     = in_user_r;
    end_info_nxt.ecn      = in_ecn_r;
    end_info_nxt.crc_sent = crc_sent;
    end_info_nxt.length   = LEN16_W'({in_idx_r, 6'b0}) + LEN16_W'(in_lanes_r);
    end_info_nxt.frame_id = is_beat0 ? frame_id_r + FRAME_ID_W'(1) : frame_id_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= '0;
    end else begin
      end_valid_r <= {end_valid_r[END_STAGES-2:0], in_valid_r && in_last_r};
    end
  end

  always_ff @(posedge i_clk) begin
    end_info_r <= {end_info_r[END_STAGES-2:0], end_info_nxt};
  end

  // Outputs
  assign o_beat_valid = in_valid_r;
  assign o_beat_data  = in_data_r;
  assign o_beat_last  = in_last_r;
  assign o_beat_idx   = in_idx_r;
  assign o_beat0      = is_beat0;
  assign o_frame_id   = frame_id_r;
  assign o_pay_valid  = pay_valid_r[PAY_STAGES-1];
  assign o_pay_data   = pay_data_r[PAY_STAGES-1];
  assign o_pay_k      = pay_k_r[PAY_STAGES-1];
  assign o_end_valid  = end_valid_r[END_STAGES-1];
  assign o_end_info   = end_info_r[END_STAGES-1];
  assign o_crc        = crc_result_r;

  // Assertions
  a_ready_in_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_rx_tready);

endmodule
