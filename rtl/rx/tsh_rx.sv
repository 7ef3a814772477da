// Receive parser. Every beat is taken as it arrives: the first two beats are
// decoded in a three-stage header pipeline that also reserves buffer space,
// the stream is realigned twice (transport header to lane 0 for the CRC,
// payload to lane 0 for the buffer), and a frame's verdict is taken a fixed
// five cycles after its last beat. A dropped frame gives its reservation back
// and its payload is overwritten by the next frame, because the write pointer
// only advances for good frames.
module tsh_rx
  import tsh_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  port_cfg_t             i_cfg,
  input  logic                  i_rx_tvalid,
  output logic                  o_rx_tready,
  input  logic [DATA_W-1:0]     i_rx_tdata,
  input  logic [KEEP_W-1:0]     i_rx_tkeep,
  input  logic                  i_rx_tlast,
  input  logic                  i_rx_tuser,
  input  logic                  i_rx_ecn,
  output logic                  o_ctrl_valid,
  input  logic                  i_ctrl_ready,
  output rx_ctrl_t              o_ctrl,
  output logic                  o_desc_valid,
  input  logic                  i_desc_ready,
  output rx_desc_t              o_desc,
  input  logic                  i_buf_rd_valid,
  output logic                  o_buf_rd_ready,
  input  logic [RXBUF_BEAT_W-2:0] i_buf_rd_row,
  output logic                  o_buf_rd_data_valid,
  output logic [2*DATA_W-1:0]   o_buf_rd_data,
  input  logic [1:0]            i_buf_free_beats,
  output cnt_vec_t              o_cnt
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BUF_BEATS = RXBUF_BYTES / BEAT_BYTES;
  localparam int BUF_ROWS = BUF_BEATS / 2;
  localparam int ROW_W = RXBUF_BEAT_W - 1;
  localparam int FREE_W = RXBUF_BEAT_W + 1;
  localparam int IDX_W = 7;
  localparam int LANE_CNT_W = 7;
  localparam int DESC_DEPTH = 16;
  localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int CTRL_CNT_W = $clog2(CTRL_FIFO_DEPTH + 1);
  localparam int FRAME_ID_W = 4;
  localparam int LEN16_W = 16;
  localparam int EXP_LEN_W = 17;

  // Realignment shifts in bytes (transport header at 46 or 66, payload 32 later)
  localparam int TH_SHIFT_V4 = ETH_HDR_BYTES + IPV4_HDR_BYTES + UDP_HDR_BYTES;
  localparam int TH_SHIFT_V6 = ETH_HDR_BYTES + IPV6_HDR_BYTES + UDP_HDR_BYTES - BEAT_BYTES;
  localparam int PAY_SHIFT_V4 = TH_SHIFT_V4 + TH_BYTES - BEAT_BYTES;
  localparam int PAY_SHIFT_V6 = TH_SHIFT_V6 + TH_BYTES;
  localparam int TH_OFF_V4 = TH_SHIFT_V4;
  localparam int TH_OFF_V6 = TH_SHIFT_V6 + BEAT_BYTES;
  localparam int V4_FRAME_EXTRA = ETH_HDR_BYTES;
  localparam int V6_FRAME_EXTRA = ETH_HDR_BYTES + IPV6_HDR_BYTES;
  localparam int DATA_UDP_EXTRA = UDP_HDR_BYTES + TH_BYTES + CRC_BYTES;
  localparam int ACK_UDP_LEN = UDP_HDR_BYTES + TH_BYTES + ACK_BITMAP_BYTES + CRC_BYTES;

  // CRC-32 of a message followed by its own little-endian CRC
  localparam logic [31:0] CRC_RESIDUE = 32'h2144_DF1C;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TH_BYTES-1:0][7:0] th_t;

  function automatic logic [DATA_W-1:0] realign(input logic [DATA_W-1:0] low,
                                                input logic [DATA_W-1:0] high,
                                                input logic ipv6,
                                                input logic payload);
    logic [2*DATA_W-1:0] wide;
    wide = {high, low};
    if (payload) begin
      return ipv6 ? wide[8*PAY_SHIFT_V6+:DATA_W] : wide[8*PAY_SHIFT_V4+:DATA_W];
    end
    return ipv6 ? wide[8*TH_SHIFT_V6+:DATA_W] : wide[8*TH_SHIFT_V4+:DATA_W];
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(input logic [LANE_CNT_W-1:0] count);
    logic [KEEP_W-1:0] keep;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      keep[lane] = (LANE_CNT_W'(lane) < count);
    end
    return keep;
  endfunction

  function automatic logic [7:0] frame_byte(input logic [DATA_W-1:0] beat0,
                                            input logic [DATA_W-1:0] beat1,
                                            input int index);
    if (index < BEAT_BYTES) begin
      return beat0[8*index+:8];
    end
    return beat1[8*(index-BEAT_BYTES)+:8];
  endfunction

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
  localparam int PAY_STAGES = 3;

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

  // IPv4 header checksum, summed from beat 0
  logic [4:0][16:0] ck_pair_r;
  logic [17:0]      ck_a_r;
  logic [18:0]      ck_b_r;
  logic [19:0]      ck_sum_r;
  logic [1:0]       ck_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ck_valid_r <= '0;
    end else begin
      ck_valid_r <= {ck_valid_r[0], is_beat0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_beat0) begin
      for (int pair = 0; pair < 5; pair++) begin
        ck_pair_r[pair] <= 17'({frame_byte(in_data_r, in_data_r, 18 + 4 * pair),
                                frame_byte(in_data_r, in_data_r, 19 + 4 * pair)})
                         + 17'({frame_byte(in_data_r, in_data_r, 20 + 4 * pair),
                                frame_byte(in_data_r, in_data_r, 21 + 4 * pair)});
      end
    end
    if (ck_valid_r[0]) begin
      ck_a_r <= 18'(ck_pair_r[0]) + 18'(ck_pair_r[1]);
      ck_b_r <= 19'(ck_pair_r[2]) + 19'(ck_pair_r[3]) + 19'(ck_pair_r[4]);
    end
    if (ck_valid_r[1]) begin
      ck_sum_r <= 20'(ck_a_r) + 20'(ck_b_r);
    end
  end

  // Header capture
  logic [DATA_W-1:0] hdr0_r;
  logic [DATA_W-1:0] hdr1_r;
  logic              go_normal_r;
  logic              runt_a_r;
  logic              runt_b_r;
  logic              go;
  logic [FRAME_ID_W-1:0] runt_a_id_r;
  logic [FRAME_ID_W-1:0] runt_b_id_r;

  always_ff @(posedge i_clk) begin
    if (is_beat0) begin
      hdr0_r <= in_data_r;
    end
    if (in_valid_r && (in_idx_r == idx_t'(1))) begin
      hdr1_r <= in_data_r;
    end
  end

  // A one-beat frame starts its header pipeline a cycle later than the
  // others, so every frame's decode is ready exactly when its verdict is due.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_normal_r <= 1'b0;
      runt_a_r    <= 1'b0;
      runt_b_r    <= 1'b0;
    end else begin
      go_normal_r <= in_valid_r && (in_idx_r == idx_t'(1));
      runt_a_r    <= is_beat0 && in_last_r;
      runt_b_r    <= runt_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    runt_a_id_r <= frame_id_r + FRAME_ID_W'(1);
    runt_b_id_r <= runt_a_id_r;
  end

  assign go = go_normal_r || runt_b_r;

  // Decode stage 1: byte fields
  logic                  d1_valid_r;
  logic                  d1_runt_r;
  logic                  d1_eth_ok_r;
  logic                  d1_ipv6_r;
  logic                  d1_ip_ok_r;
  logic [LEN16_W-1:0]    d1_ip_len_r;
  logic [LEN16_W-1:0]    d1_udp_len_r;
  logic                  d1_dport_ok_r;
  logic                  d1_ce_r;
  th_t                   d1_th_r;
  logic [FRAME_ID_W-1:0] d1_frame_id_r;
  logic [FRAME_ID_W-1:0] hdr_frame_id_r;

  always_ff @(posedge i_clk) begin
    if (is_beat0) begin
      hdr_frame_id_r <= frame_id_r + FRAME_ID_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= go;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [47:0]  dst_mac;
    logic [15:0]  tpid;
    logic [15:0]  ether_type;
    logic         is_v4;
    logic         is_v6;
    logic         v4_ok;
    logic         v6_ok;
    logic [15:0]  frag;
    logic [31:0]  v4_dst;
    logic [127:0] v6_dst;
    if (go) begin
      for (int i = 0; i < 6; i++) begin
        dst_mac[8*(5-i)+:8] = frame_byte(hdr0_r, hdr1_r, i);
      end
      tpid       = {frame_byte(hdr0_r, hdr1_r, 12), frame_byte(hdr0_r, hdr1_r, 13)};
      ether_type = {frame_byte(hdr0_r, hdr1_r, 16), frame_byte(hdr0_r, hdr1_r, 17)};
      is_v4      = (ether_type == ETH_TYPE_IPV4);
      is_v6      = (ether_type == ETH_TYPE_IPV6);
      frag       = {frame_byte(hdr0_r, hdr1_r, 24), frame_byte(hdr0_r, hdr1_r, 25)};
      for (int i = 0; i < 4; i++) begin
        v4_dst[8*(3-i)+:8] = frame_byte(hdr0_r, hdr1_r, 34 + i);
      end
      for (int i = 0; i < 16; i++) begin
        v6_dst[8*(15-i)+:8] = frame_byte(hdr0_r, hdr1_r, 42 + i);
      end
      v4_ok = (frame_byte(hdr0_r, hdr1_r, 18) == 8'h45)
           && ((frag & 16'h3FFF) == 16'h0000)
           && (frame_byte(hdr0_r, hdr1_r, 27) == IP_PROTO_UDP)
           && (v4_dst == i_cfg.src_ipv4);
      v6_ok = (frame_byte(hdr0_r, hdr1_r, 18) >> 4 == 8'd6)
           && (frame_byte(hdr0_r, hdr1_r, 24) == IP_PROTO_UDP)
           && (v6_dst == i_cfg.src_ipv6);

      d1_runt_r     <= runt_b_r;
      d1_eth_ok_r   <= (dst_mac == i_cfg.src_mac) && (tpid == ETH_TPID_VLAN) && (is_v4 || is_v6);
      d1_ipv6_r     <= is_v6;
      d1_ip_ok_r    <= is_v6 ? v6_ok : v4_ok;
      d1_frame_id_r <= runt_b_r ? runt_b_id_r : hdr_frame_id_r;
      if (is_v6) begin
        d1_ip_len_r   <= {frame_byte(hdr0_r, hdr1_r, 22), frame_byte(hdr0_r, hdr1_r, 23)};
        d1_udp_len_r  <= {frame_byte(hdr0_r, hdr1_r, 62), frame_byte(hdr0_r, hdr1_r, 63)};
        d1_dport_ok_r <= ({frame_byte(hdr0_r, hdr1_r, 60), frame_byte(hdr0_r, hdr1_r, 61)}
                          == i_cfg.udp_dport);
        d1_ce_r       <= (frame_byte(hdr0_r, hdr1_r, 19) >> 4 & 8'h03) == 8'(IP_ECN_CE);
        for (int i = 0; i < TH_BYTES; i++) begin
          d1_th_r[i] <= frame_byte(hdr0_r, hdr1_r, TH_OFF_V6 + i);
        end
      end else begin
        d1_ip_len_r   <= {frame_byte(hdr0_r, hdr1_r, 20), frame_byte(hdr0_r, hdr1_r, 21)};
        d1_udp_len_r  <= {frame_byte(hdr0_r, hdr1_r, 42), frame_byte(hdr0_r, hdr1_r, 43)};
        d1_dport_ok_r <= ({frame_byte(hdr0_r, hdr1_r, 40), frame_byte(hdr0_r, hdr1_r, 41)}
                          == i_cfg.udp_dport);
        d1_ce_r       <= (frame_byte(hdr0_r, hdr1_r, 19) & 8'h03) == 8'(IP_ECN_CE);
        for (int i = 0; i < TH_BYTES; i++) begin
          d1_th_r[i] <= frame_byte(hdr0_r, hdr1_r, TH_OFF_V4 + i);
        end
      end
    end
  end

  // Decode stage 2: classes and sums
  logic                  d2_valid_r;
  logic                  d2_runt_r;
  logic                  d2_ok_r;
  logic                  d2_is_data_r;
  logic                  d2_is_probe_r;
  logic                  d2_is_ack_r;
  logic                  d2_qp_ok_r;
  logic [LEN16_W-1:0]    d2_udp_len_r;
  logic [EXP_LEN_W-1:0]  d2_exp_len_r;
  logic [EXP_LEN_W-1:0]  d2_udp_exp_r;
  logic [EXP_LEN_W-1:0]  d2_th_udp_r;
  logic [LEN16_W-1:0]    d2_paylen_r;
  idx_t                  d2_need_r;
  logic                  d2_ce_r;
  th_t                   d2_th_r;
  logic [FRAME_ID_W-1:0] d2_frame_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [7:0]          opcode;
    logic [LEN16_W-1:0]  paylen;
    logic                is_data;
    logic                is_probe;
    logic                is_ack;
    logic                cksum_ok;
    if (d1_valid_r) begin
      opcode   = d1_th_r[0];
      paylen   = {d1_th_r[2], d1_th_r[3]};
      is_data  = (opcode <= OP_WRITE_ONLY_IMM);
      is_probe = (opcode == OP_PROBE);
      is_ack   = (opcode == OP_ACK) || (opcode == OP_NAK);
      cksum_ok = d1_ipv6_r || (ck_sum_r[15:0] == {12'hFFF, ~ck_sum_r[19:16]});

      d2_runt_r     <= d1_runt_r;
      d2_ok_r       <= d1_eth_ok_r && d1_ip_ok_r && d1_dport_ok_r && cksum_ok
                       && (is_data || is_probe || is_ack) && (d1_th_r[1][3:0] == TH_VERSION);
      d2_is_data_r  <= is_data;
      d2_is_probe_r <= is_probe;
      d2_is_ack_r   <= is_ack;
      d2_qp_ok_r    <= (d1_th_r[5] == 8'h00) && (d1_th_r[6][7:2] == '0)
                       && (!is_ack || (d1_th_r[4] == 8'h00));
      d2_udp_len_r  <= d1_udp_len_r;
      d2_exp_len_r  <= EXP_LEN_W'(d1_ip_len_r)
                       + (d1_ipv6_r ? EXP_LEN_W'(V6_FRAME_EXTRA) : EXP_LEN_W'(V4_FRAME_EXTRA));
      d2_udp_exp_r  <= d1_ipv6_r ? EXP_LEN_W'(d1_ip_len_r)
                                 : EXP_LEN_W'(d1_ip_len_r) - EXP_LEN_W'(IPV4_HDR_BYTES);
      d2_th_udp_r   <= EXP_LEN_W'(paylen) + EXP_LEN_W'(DATA_UDP_EXTRA);
      d2_paylen_r   <= paylen;
      d2_need_r     <= idx_t'((14'(paylen[12:0]) + 14'(BEAT_BYTES - 1)) >> 6);
      d2_ce_r       <= d1_ce_r;
      d2_th_r       <= d1_th_r;
      d2_frame_id_r <= d1_frame_id_r;
    end
  end

  // Decode stage 3: length checks and reservation
  logic                  d3_valid_r;
  logic                  d3_hdr_ok_r;
  logic                  d3_qp_ok_r;
  logic                  d3_is_data_r;
  logic                  d3_is_ack_r;
  logic                  d3_rsv_data_r;
  logic                  d3_rsv_ctrl_r;
  idx_t                  d3_need_r;
  logic [EXP_LEN_W-1:0]  d3_exp_len_r;
  logic                  d3_ce_r;
  th_t                   d3_th_r;
  logic [FRAME_ID_W-1:0] d3_frame_id_r;

  logic [FREE_W-1:0]     free_r;
  logic [FREE_W-1:0]     free_nxt;
  logic [FREE_W-1:0]     rsv_beats_r;
  logic [FREE_W-1:0]     rsv_beats_nxt;
  logic [FREE_W-1:0]     held_r;
  logic [FREE_W-1:0]     held_nxt;
  logic [1:0]            desc_rsv_r;
  logic [1:0]            desc_rsv_nxt;
  logic [1:0]            ctrl_rsv_r;
  logic [1:0]            ctrl_rsv_nxt;
  logic [DESC_CNT_W-1:0] desc_count;
  logic [CTRL_CNT_W-1:0] ctrl_count;

  logic                  want_data;
  logic                  want_ctrl;
  logic                  paylen_ok;
  idx_t                  rsv_need;
  logic                  data_room;
  logic                  ctrl_room;
  logic                  rsv_data;
  logic                  rsv_ctrl;

  assign paylen_ok = (d2_paylen_r <= LEN16_W'(MAX_MTU_BYTES));
  assign want_data = d2_valid_r && !d2_runt_r && (d2_is_data_r || d2_is_probe_r);
  assign want_ctrl = d2_valid_r && !d2_runt_r && d2_is_ack_r;
  assign rsv_need  = paylen_ok ? d2_need_r : '0;
  // Quiesce drops every new data frame as if the buffer were full
  assign data_room = !i_cfg.quiesce && (FREE_W'(rsv_need) <= free_r)
                  && ((DESC_CNT_W + 1)'(desc_count) + (DESC_CNT_W + 1)'(desc_rsv_r)
                      < (DESC_CNT_W + 1)'(DESC_DEPTH));
  assign ctrl_room = ((CTRL_CNT_W + 1)'(ctrl_count) + (CTRL_CNT_W + 1)'(ctrl_rsv_r)
                      < (CTRL_CNT_W + 1)'(CTRL_FIFO_DEPTH));
  assign rsv_data  = want_data && data_room;
  assign rsv_ctrl  = want_ctrl && ctrl_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r    <= 1'b0;
      d3_rsv_data_r <= 1'b0;
      d3_rsv_ctrl_r <= 1'b0;
      d3_need_r     <= '0;
    end else if (d2_valid_r) begin
      d3_valid_r    <= 1'b1;
      d3_rsv_data_r <= rsv_data;
      d3_rsv_ctrl_r <= rsv_ctrl;
      d3_need_r     <= rsv_data ? rsv_need : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic len_ok;
    if (d2_valid_r) begin
      if (d2_is_ack_r) begin
        len_ok = (d2_udp_len_r == LEN16_W'(ACK_UDP_LEN));
      end else begin
        len_ok = (EXP_LEN_W'(d2_udp_len_r) == d2_th_udp_r) && paylen_ok
              && (!d2_is_probe_r || (d2_paylen_r == '0));
      end
      d3_hdr_ok_r   <= !d2_runt_r && d2_ok_r && len_ok && (EXP_LEN_W'(d2_udp_len_r) == d2_udp_exp_r);
      d3_qp_ok_r    <= d2_qp_ok_r;
      d3_is_data_r  <= d2_is_data_r || d2_is_probe_r;
      d3_is_ack_r   <= d2_is_ack_r;
      d3_exp_len_r  <= d2_exp_len_r;
      d3_ce_r       <= d2_ce_r;
      d3_th_r       <= d2_th_r;
      d3_frame_id_r <= d2_frame_id_r;
    end
  end

  // ACK bitmap: the first 32 bytes after the transport header
  logic [BITMAP_W-1:0] ack_bitmap_r;

  always_ff @(posedge i_clk) begin
    if (pay_valid_r[PAY_STAGES-1] && (pay_k_r[PAY_STAGES-1] == '0)) begin
      ack_bitmap_r <= pay_data_r[PAY_STAGES-1][BITMAP_W-1:0];
    end
  end

  // Buffer writes: two banks of 256 x 512 make one 1,024-bit row, so a row
  // shared by two frames is written one half at a time.
  logic [RXBUF_BEAT_W-1:0] wr_ptr_r;
  logic [RXBUF_BEAT_W-1:0] wr_addr;
  logic [DATA_W-1:0]       low_hold_r;
  logic                    wr_beat;
  logic                    wr_last_beat;
  logic                    write_now;
  logic                    write_low;
  logic                    write_high;
  logic [DATA_W-1:0]       low_wdata;
  logic                    rd_fire;
  logic                    rd_fire_r;
  logic [ROW_W-1:0]        ram_addr;
  logic [DATA_W-1:0]       low_rdata;
  logic [DATA_W-1:0]       high_rdata;
  idx_t                    wr_k;

  assign wr_k         = pay_k_r[PAY_STAGES-1];
  assign wr_beat      = pay_valid_r[PAY_STAGES-1] && d3_rsv_data_r && (wr_k < d3_need_r);
  assign wr_addr      = wr_ptr_r + RXBUF_BEAT_W'(wr_k);
  assign wr_last_beat = (wr_k == d3_need_r - idx_t'(1));
  assign write_now    = wr_beat && (wr_addr[0] || wr_last_beat);
  assign write_high   = write_now && wr_addr[0];
  assign write_low    = write_now && (!wr_addr[0] || (wr_k != '0));
  assign low_wdata    = wr_addr[0] ? low_hold_r : pay_data_r[PAY_STAGES-1];

  always_ff @(posedge i_clk) begin
    if (wr_beat && !wr_addr[0]) begin
      low_hold_r <= pay_data_r[PAY_STAGES-1];
    end
  end

  // Writes take the RAM first; a read waits for a free cycle. The enables
  // are gated with the reset so they are known from the first clock edge.
  assign o_buf_rd_ready = ready_r && !write_now;
  assign rd_fire        = i_buf_rd_valid && o_buf_rd_ready;
  assign ram_addr       = write_now ? wr_addr[RXBUF_BEAT_W-1:1] : i_buf_rd_row;

  tsh_ram_sp #(
    .WIDTH(DATA_W),
    .DEPTH(BUF_ROWS)
  ) u_buf_low (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (write_low || rd_fire)),
    .i_we   (write_low),
    .i_addr (ram_addr),
    .i_wdata(low_wdata),
    .o_rdata(low_rdata)
  );

  tsh_ram_sp #(
    .WIDTH(DATA_W),
    .DEPTH(BUF_ROWS)
  ) u_buf_high (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (write_high || rd_fire)),
    .i_we   (write_high),
    .i_addr (ram_addr),
    .i_wdata(pay_data_r[PAY_STAGES-1]),
    .o_rdata(high_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fire_r <= 1'b0;
    end else begin
      rd_fire_r <= rd_fire;
    end
  end

  assign o_buf_rd_data_valid = rd_fire_r;
  assign o_buf_rd_data       = {high_rdata, low_rdata};

  // End-of-frame pipeline to the verdict
  localparam int END_STAGES = 5;

  typedef struct packed {
    logic                  user;
    logic                  ecn;
    logic                  crc_sent;
    logic [LEN16_W-1:0]    length;
    logic [FRAME_ID_W-1:0] frame_id;
  } end_info_t;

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

  // Verdict, five cycles after the last beat
  end_info_t vinfo;
  logic      v_valid;
  logic      v_len_ok;
  logic      v_crc_ok;
  logic      v_mac_err;
  logic      v_hdr_bad;
  logic      v_qp_bad;
  logic      v_crc_bad;
  logic      v_clean;
  logic      good_data;
  logic      good_ctrl;
  logic      v_ecn;
  cnt_vec_t  cnt_nxt;

  assign vinfo     = end_info_r[END_STAGES-1];
  assign v_valid   = end_valid_r[END_STAGES-1];
  assign v_len_ok  = (EXP_LEN_W'(vinfo.length) == d3_exp_len_r);
  assign v_crc_ok  = vinfo.crc_sent && (crc_result_r == CRC_RESIDUE);
  assign v_mac_err = vinfo.user;
  assign v_hdr_bad = !v_mac_err && (!d3_hdr_ok_r || !v_len_ok);
  assign v_qp_bad  = !v_mac_err && !v_hdr_bad && !d3_qp_ok_r;
  assign v_crc_bad = !v_mac_err && !v_hdr_bad && !v_qp_bad && !v_crc_ok;
  assign v_clean   = !v_mac_err && !v_hdr_bad && !v_qp_bad && !v_crc_bad;
  assign good_data = v_valid && v_clean && d3_rsv_data_r;
  assign good_ctrl = v_valid && v_clean && d3_rsv_ctrl_r;
  assign v_ecn     = d3_ce_r || vinfo.ecn;

  always_comb begin
    cnt_nxt = '0;
    if (v_valid) begin
      cnt_nxt[CNT_RX_FRAMES]        = 1'b1;
      cnt_nxt[CNT_RX_DROP_MAC_ERR]  = v_mac_err;
      cnt_nxt[CNT_RX_DROP_HEADER]   = v_hdr_bad;
      cnt_nxt[CNT_RX_DROP_QP_RANGE] = v_qp_bad;
      cnt_nxt[CNT_RX_DROP_CRC]      = v_crc_bad;
      cnt_nxt[CNT_RX_DROP_FULL]     = v_clean && d3_is_data_r && !d3_rsv_data_r;
      cnt_nxt[CNT_RX_CTRL_DROP]     = v_clean && d3_is_ack_r && !d3_rsv_ctrl_r;
      cnt_nxt[CNT_RX_ECN]           = good_data && v_ecn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt <= '0;
    end else begin
      o_cnt <= cnt_nxt;
    end
  end

  // Space and slot accounting
  always_comb begin
    free_nxt      = free_r + FREE_W'(i_buf_free_beats);
    held_nxt      = held_r - FREE_W'(i_buf_free_beats);
    rsv_beats_nxt = rsv_beats_r;
    desc_rsv_nxt  = desc_rsv_r;
    ctrl_rsv_nxt  = ctrl_rsv_r;
    if (d2_valid_r && rsv_data) begin
      free_nxt      = free_nxt - FREE_W'(rsv_need);
      rsv_beats_nxt = rsv_beats_nxt + FREE_W'(rsv_need);
      desc_rsv_nxt  = desc_rsv_nxt + 2'd1;
    end
    if (d2_valid_r && rsv_ctrl) begin
      ctrl_rsv_nxt = ctrl_rsv_nxt + 2'd1;
    end
    if (v_valid && d3_rsv_data_r) begin
      rsv_beats_nxt = rsv_beats_nxt - FREE_W'(d3_need_r);
      desc_rsv_nxt  = desc_rsv_nxt - 2'd1;
      if (good_data) begin
        held_nxt = held_nxt + FREE_W'(d3_need_r);
      end else begin
        free_nxt = free_nxt + FREE_W'(d3_need_r);
      end
    end
    if (v_valid && d3_rsv_ctrl_r) begin
      ctrl_rsv_nxt = ctrl_rsv_nxt - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= FREE_W'(BUF_BEATS);
      held_r      <= '0;
      rsv_beats_r <= '0;
      desc_rsv_r  <= '0;
      ctrl_rsv_r  <= '0;
      wr_ptr_r    <= '0;
    end else begin
      free_r      <= free_nxt;
      held_r      <= held_nxt;
      rsv_beats_r <= rsv_beats_nxt;
      desc_rsv_r  <= desc_rsv_nxt;
      ctrl_rsv_r  <= ctrl_rsv_nxt;
      if (good_data) begin
        wr_ptr_r <= wr_ptr_r + RXBUF_BEAT_W'(d3_need_r);
      end
    end
  end

  // Descriptor and control queues
  rx_desc_t desc_push;
  rx_ctrl_t ctrl_push;
  logic     desc_push_ready;
  logic     ctrl_push_ready;

  always_comb begin
    desc_push.qp          = {d3_th_r[6][1:0], d3_th_r[7]};
    desc_push.opcode      = opcode_e'(d3_th_r[0]);
    desc_push.path_idx    = d3_th_r[1][7:6];
    desc_push.ecn         = v_ecn;
    desc_push.psn         = {d3_th_r[9], d3_th_r[10], d3_th_r[11]};
    desc_push.remote_addr = {d3_th_r[12], d3_th_r[13], d3_th_r[14], d3_th_r[15],
                             d3_th_r[16], d3_th_r[17], d3_th_r[18], d3_th_r[19]};
    desc_push.rkey        = {d3_th_r[20], d3_th_r[21], d3_th_r[22], d3_th_r[23]};
    desc_push.msg_length  = {d3_th_r[24], d3_th_r[25], d3_th_r[26], d3_th_r[27]};
    desc_push.imm         = {d3_th_r[28], d3_th_r[29], d3_th_r[30], d3_th_r[31]};
    desc_push.length      = {d3_th_r[2][4:0], d3_th_r[3]};
    desc_push.buf_beat    = wr_ptr_r;

    ctrl_push.qp           = {d3_th_r[6][1:0], d3_th_r[7]};
    ctrl_push.opcode       = opcode_e'(d3_th_r[0]);
    ctrl_push.syndrome     = syndrome_e'(d3_th_r[20]);
    ctrl_push.path_idx     = d3_th_r[1][7:6];
    ctrl_push.ecn_echo     = d3_th_r[1][5];
    ctrl_push.ack_psn      = {d3_th_r[9], d3_th_r[10], d3_th_r[11]};
    ctrl_push.epsn         = {d3_th_r[13], d3_th_r[14], d3_th_r[15]};
    ctrl_push.credit_limit = {d3_th_r[18], d3_th_r[19]};
    ctrl_push.bitmap       = ack_bitmap_r;
  end

  tsh_fifo #(
    .WIDTH($bits(rx_desc_t)),
    .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(good_data),
    .o_push_ready(desc_push_ready),
    .i_push_data (desc_push),
    .o_pop_valid (o_desc_valid),
    .i_pop_ready (i_desc_ready),
    .o_pop_data  (o_desc),
    .o_count     (desc_count)
  );

  tsh_fifo #(
    .WIDTH($bits(rx_ctrl_t)),
    .DEPTH(CTRL_FIFO_DEPTH)
  ) u_ctrl_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(good_ctrl),
    .o_push_ready(ctrl_push_ready),
    .i_push_data (ctrl_push),
    .o_pop_valid (o_ctrl_valid),
    .i_pop_ready (i_ctrl_ready),
    .o_pop_data  (o_ctrl),
    .o_count     (ctrl_count)
  );

  // Assertions
  a_buffer_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(free_r) + 32'(rsv_beats_r) + 32'(held_r)) == BUF_BEATS);

  a_free_not_over_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    FREE_W'(i_buf_free_beats) <= held_r);

  a_desc_slot_reserved : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good_data |-> desc_push_ready);

  a_ctrl_slot_reserved : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good_ctrl |-> ctrl_push_ready);

  a_ctrl_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(ctrl_count) + 32'(ctrl_rsv_r)) <= CTRL_FIFO_DEPTH);

  a_desc_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(desc_count) + 32'(desc_rsv_r)) <= DESC_DEPTH);

  a_verdict_matches_header : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v_valid |-> (d3_valid_r && (d3_frame_id_r == vinfo.frame_id)));

  a_ready_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> !o_rx_tready);

  a_write_in_reservation : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now |-> (wr_k < d3_need_r));

endmodule
