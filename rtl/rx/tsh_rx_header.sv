// Receive header decode. The first two beats of a frame are held and
// decoded in two stages: byte fields and address checks first, then the
// frame class, the header checks and the lengths the verdict compares. A
// one-beat frame starts two cycles late, so that its decode leaves exactly
// when the other frames' would.
module tsh_rx_header
  import tsh_pkg::*;
  import tsh_rx_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  port_cfg_t             i_cfg,
  input  logic                  i_beat_valid,
  input  logic [DATA_W-1:0]     i_beat_data,
  input  logic                  i_beat_last,
  input  idx_t                  i_beat_idx,
  input  logic                  i_beat0,
  input  logic [FRAME_ID_W-1:0] i_frame_id,

  output logic                  o_valid,
  output logic                  o_runt,
  output logic                  o_ok,
  output logic                  o_is_data,
  output logic                  o_is_probe,
  output logic                  o_is_ack,
  output logic                  o_qp_ok,
  output logic [LEN16_W-1:0]    o_udp_len,
  output logic [EXP_LEN_W-1:0]  o_exp_len,
  output logic [EXP_LEN_W-1:0]  o_udp_exp,
  output logic [EXP_LEN_W-1:0]  o_th_udp,
  output logic [LEN16_W-1:0]    o_paylen,
  output idx_t                  o_need,
  output logic                  o_ce,
  output th_t                   o_th,
  output logic [FRAME_ID_W-1:0] o_frame_id
);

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
      ck_valid_r <= {ck_valid_r[0], i_beat0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat0) begin
      for (int pair = 0; pair < 5; pair++) begin
        ck_pair_r[pair] <= 17'({frame_byte(i_beat_data, i_beat_data, 18 + 4 * pair),
                                frame_byte(i_beat_data, i_beat_data, 19 + 4 * pair)}) + 17'(
            {frame_byte(i_beat_data, i_beat_data, 20 + 4 * pair), frame_byte(i_beat_data, i_beat_data, 21 + 4 * pair)});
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
    if (i_beat0) begin
      hdr0_r <= i_beat_data;
    end
    if (i_beat_valid && (i_beat_idx == idx_t'(1))) begin
      hdr1_r <= i_beat_data;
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
      go_normal_r <= i_beat_valid && (i_beat_idx == idx_t'(1));
      runt_a_r    <= i_beat0 && i_beat_last;
      runt_b_r    <= runt_a_r;
    end
  end

  always_ff @(posedge i_clk) begin
    runt_a_id_r <= i_frame_id + FRAME_ID_W'(1);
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
    if (i_beat0) begin
      hdr_frame_id_r <= i_frame_id + FRAME_ID_W'(1);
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

  // Outputs
  assign o_valid    = d2_valid_r;
  assign o_runt     = d2_runt_r;
  assign o_ok       = d2_ok_r;
  assign o_is_data  = d2_is_data_r;
  assign o_is_probe = d2_is_probe_r;
  assign o_is_ack   = d2_is_ack_r;
  assign o_qp_ok    = d2_qp_ok_r;
  assign o_udp_len  = d2_udp_len_r;
  assign o_exp_len  = d2_exp_len_r;
  assign o_udp_exp  = d2_udp_exp_r;
  assign o_th_udp   = d2_th_udp_r;
  assign o_paylen   = d2_paylen_r;
  assign o_need     = d2_need_r;
  assign o_ce       = d2_ce_r;
  assign o_th       = d2_th_r;
  assign o_frame_id = d2_frame_id_r;

endmodule
