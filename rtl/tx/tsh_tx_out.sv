// Frame output: picks the next frame (an ACK or NAK first, else the oldest
// complete data frame whose priority is not paused), builds its headers over
// four cycles while the previous frame is still streaming, and prefetches its
// staged payload. A frame starts only when its priority is not paused at the
// cycle its first beat is loaded; a prepared frame whose priority became
// paused, or whose QP is being flushed, is handed back and the next one is chosen.
module tsh_tx_out
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  port_cfg_t                     i_cfg,
  input  route_t [NUM_ROUTE-1:0]        i_routes,
  input  logic [NUM_PRIO-1:0]           i_paused,
  input  logic                          i_data_avail,
  input  logic [SLOT_IDX_W-1:0]         i_data_slot,
  output logic                          o_data_take,
  output logic                          o_data_cancel,
  output logic [SLOT_IDX_W-1:0]         o_prep_slot,
  input  logic                          i_prep_drop,
  input  pkt_desc_t                     i_prep_desc,
  input  page_list_t                    i_prep_pages,
  input  logic [31:0]                   i_prep_crc,
  input  logic                          i_ack_avail,
  input  ack_entry_t                    i_ack,
  output logic                          o_ack_pop,
  output logic [2:0]                    o_ack_pop_prio,
  input  logic                          i_rd_phase,
  output logic                          o_rd_en,
  output logic [LINE_ADDR_W-1:0]        o_rd_addr,
  input  logic [LINE_W-1:0]             i_rd_data,
  output logic                          o_tx_tvalid,
  input  logic                          i_tx_tready,
  output logic [DATA_W-1:0]             o_tx_tdata,
  output logic [KEEP_W-1:0]             o_tx_tkeep,
  output logic                          o_tx_tlast,
  output logic                          o_sent_valid,
  output logic                          o_sent_ack,
  output logic [SLOT_IDX_W-1:0]         o_sent_slot,
  output opcode_e                       o_sent_opcode,
  output logic                          o_sent_retx,
  output logic                          o_start,
  output logic [2:0]                    o_start_prio,
  output logic                          o_busy
);

  localparam int LBUF_DEPTH = 3;
  localparam int LINE_IDX_W = 5;
  localparam int CRC_VEC_BYTES = BEAT_BYTES + CRC_BYTES;
  localparam int SHIFT_V4 = 2 * BEAT_BYTES - HDR_V4_BYTES;
  localparam int SHIFT_V6 = 2 * BEAT_BYTES - HDR_V6_BYTES;
  localparam logic [15:0] UDP_FIXED_BYTES = 16'(UDP_HDR_BYTES + TH_BYTES + CRC_BYTES);

  typedef enum logic [2:0] {
    P_IDLE,
    P_H1,
    P_H2,
    P_H3,
    P_H4,
    P_READY
  } prep_state_e;

  typedef logic [CRC_VEC_BYTES-1:0][7:0] crc_vec_t;

  // Pause bits, registered at the input. This is one of the cycles of the
  // 4-cycle XOFF budget that the interface document counts.
  logic [NUM_PRIO-1:0] paused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
    end else begin
      paused_r <= i_paused;
    end
  end

  // Header checksum constants from the port configuration
  logic [17:0] cfg_sum_a_r;
  logic [16:0] cfg_sum_b_r;

  always_ff @(posedge i_clk) begin
    cfg_sum_a_r <= 18'(16'h4500) + 18'({i_cfg.dscp, IP_ECN_ECT0}) + 18'(16'h4000)
                   + 18'({IP_TTL, IP_PROTO_UDP}) + 18'(IPV4_HDR_BYTES);
    cfg_sum_b_r <= 17'(i_cfg.src_ipv4[31:16]) + 17'(i_cfg.src_ipv4[15:0]);
  end

  // Preparation
  prep_state_e           p_state_r;
  logic                  p_is_ack_r;
  logic [SLOT_IDX_W-1:0] p_slot_r;
  ack_entry_t            p_ack_r;
  logic [2:0]            p_prio_r;
  logic                  p_ipv6_r;
  logic [ROUTE_W-1:0]    p_route_r;
  logic [15:0]           p_sport_r;
  logic [PAY_LEN_W-1:0]  p_len_r;
  th_bytes_t             p_th_r;
  logic [31:0]           p_crc_r;
  page_list_t            p_pages_r;
  opcode_e               p_opcode_r;
  logic                  p_retx_r;
  logic [47:0]           p_dst_mac_r;
  logic [127:0]          p_dst_ip_r;
  logic [15:0]           p_udp_len_r;
  logic [16:0]           p_dst_sum_r;
  logic [PAY_LEN_W:0]    p_pos_end_r;
  logic [18:0]           p_ip_sum_r;
  hdr_bytes_t            p_hdr_r;
  logic [BEAT_IDX_W-1:0] p_nbeats_r;
  logic [BEAT_IDX_W-1:0] p_abeats_r;
  logic [BEAT_IDX_W-1:0] p_end_beat_r;
  logic [KEEP_W-1:0]     p_pay_mask_r;
  crc_vec_t              p_crc_vec_r;
  logic [KEEP_W-1:0]     p_last_keep_r;

  logic                  p_select;
  logic                  p_select_ack;
  logic                  rq_push;
  logic [PAY_LEN_W:0]    frame_len;
  logic [17:0]           ip_fold1;
  logic [15:0]           ip_fold2;
  logic [15:0]           ip_csum;

  // Stream
  logic                  t_active_r;
  logic [BEAT_IDX_W-1:0] t_n_r;
  logic [BEAT_IDX_W-1:0] t_nbeats_r;
  logic [BEAT_IDX_W-1:0] t_abeats_r;
  logic [BEAT_IDX_W-1:0] t_pay_idx_r;
  logic [BEAT_IDX_W-1:0] t_end_beat_r;
  logic [KEEP_W-1:0]     t_pay_mask_r;
  crc_vec_t              t_crc_vec_r;
  logic [KEEP_W-1:0]     t_last_keep_r;
  logic [DATA_W-1:0]     t_hdr_hi_r;
  logic                  t_ipv6_r;
  logic                  t_is_ack_r;
  logic [DATA_W/2-1:0]   t_bitmap_r;
  logic                  t_half_r;
  logic [DATA_W-1:0]     t_prev_r;

  logic                  out_free;
  logic                  lines_ready;
  logic [LINE_IDX_W:0]   p_nlines;
  logic                  start;
  logic                  cancel;
  logic                  prep_flushed;
  logic                  step;
  logic                  need_pay;
  logic [DATA_W-1:0]     cur_pay;
  logic [2*DATA_W-1:0]   window;
  logic [DATA_W-1:0]     rotated;
  logic [KEEP_W-1:0]     lane_mask;
  logic [DATA_W-1:0]     bit_mask;
  logic [DATA_W-1:0]     crc_part;
  logic [DATA_W-1:0]     beat_data;
  logic                  beat_last;

  // Output register
  logic                  out_valid_r;
  logic [DATA_W-1:0]     out_data_r;
  logic [KEEP_W-1:0]     out_keep_r;
  logic                  out_last_r;
  logic                  out_is_ack_r;
  logic [SLOT_IDX_W-1:0] out_slot_r;
  opcode_e               out_opcode_r;
  logic                  out_retx_r;
  logic                  start_r;
  logic [2:0]            start_prio_r;

  // Payload prefetch
  logic                  rq_valid_r;
  page_list_t            rq_pages_r;
  logic [LINE_IDX_W:0]   rq_lines_r;
  logic                  rd_active_r;
  page_list_t            rd_pages_r;
  logic [LINE_IDX_W:0]   rd_left_r;
  logic [LINE_IDX_W-1:0] rd_idx_r;
  logic                  rd_inflight_r;
  logic                  rd_issue;
  logic [LINE_W-1:0]     lbuf_r [LBUF_DEPTH];
  logic [1:0]            lbuf_wr_r;
  logic [1:0]            lbuf_rd_r;
  logic [1:0]            lbuf_count_r;
  logic [1:0]            lbuf_count_nxt;
  logic                  lbuf_pop;
  logic [LINE_W-1:0]     lbuf_head;

  function automatic logic [1:0] lbuf_inc(input logic [1:0] ptr);
    return (ptr == 2'(LBUF_DEPTH - 1)) ? 2'd0 : (ptr + 2'd1);
  endfunction

  // Frame choice, ACK and NAK frames first
  assign p_select     = (p_state_r == P_IDLE) && (i_ack_avail || i_data_avail);
  assign p_select_ack = i_ack_avail;
  assign o_data_take  = p_select && !p_select_ack;
  assign o_prep_slot  = p_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r <= P_IDLE;
    end else begin
      case (p_state_r)
        P_IDLE:  if (p_select) p_state_r <= P_H1;
        P_H1:    p_state_r <= P_H2;
        P_H2:    if (!rq_valid_r || !rq_push) p_state_r <= P_H3;
        P_H3:    p_state_r <= P_H4;
        P_H4:    p_state_r <= P_READY;
        P_READY: if (start || cancel) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign frame_len = p_pos_end_r + (PAY_LEN_W + 1)'(CRC_BYTES);
  assign ip_fold1  = 18'(p_ip_sum_r[15:0]) + 18'(p_ip_sum_r[18:16]);
  assign ip_fold2  = ip_fold1[15:0] + 16'(ip_fold1[17:16]);
  assign ip_csum   = ~ip_fold2;

  always_ff @(posedge i_clk) begin
    if (p_select) begin
      p_is_ack_r <= p_select_ack;
      p_slot_r   <= i_data_slot;
      p_ack_r    <= i_ack;
    end

    // Frame fields
    if (p_state_r == P_H1) begin
      if (p_is_ack_r) begin
        p_prio_r   <= p_ack_r.frame.prio;
        p_ipv6_r   <= p_ack_r.frame.ipv6;
        p_route_r  <= p_ack_r.frame.route;
        p_sport_r  <= p_ack_r.frame.sport;
        p_len_r    <= PAY_LEN_W'(ACK_BITMAP_BYTES);
        p_th_r     <= ack_th(p_ack_r.frame);
        p_crc_r    <= p_ack_r.crc;
        p_pages_r  <= '0;
        p_opcode_r <= p_ack_r.frame.opcode;
        p_retx_r   <= 1'b0;
      end else begin
        p_prio_r   <= i_prep_desc.prio;
        p_ipv6_r   <= i_prep_desc.ipv6;
        p_route_r  <= i_prep_desc.route;
        p_sport_r  <= i_prep_desc.sport;
        p_len_r    <= i_prep_desc.len;
        p_th_r     <= data_th(i_prep_desc);
        p_crc_r    <= i_prep_crc;
        p_pages_r  <= i_prep_pages;
        p_opcode_r <= i_prep_desc.opcode;
        p_retx_r   <= i_prep_desc.retx;
      end
    end

    // Route, lengths
    if (p_state_r == P_H2) begin
      p_dst_mac_r <= i_routes[p_route_r].mac;
      p_dst_ip_r  <= i_routes[p_route_r].ip;
      p_udp_len_r <= 16'(p_len_r) + UDP_FIXED_BYTES;
      p_dst_sum_r <= 17'(i_routes[p_route_r].ip[31:16]) + 17'(i_routes[p_route_r].ip[15:0]);
      p_pos_end_r <= (PAY_LEN_W + 1)'(p_ipv6_r ? HDR_V6_BYTES : HDR_V4_BYTES) + (PAY_LEN_W + 1)'(p_len_r);
      p_abeats_r  <= BEAT_IDX_W'(({1'b0, p_len_r} + (PAY_LEN_W + 1)'(63)) >> 6);
    end

    // Checksum sum, beat counts
    if (p_state_r == P_H3) begin
      p_ip_sum_r    <= 19'(cfg_sum_a_r) + 19'(cfg_sum_b_r) + 19'(p_udp_len_r) + 19'(p_dst_sum_r);
      p_nbeats_r    <= BEAT_IDX_W'((frame_len + (PAY_LEN_W + 1)'(63)) >> 6);
      p_end_beat_r  <= BEAT_IDX_W'(p_pos_end_r >> 6);
      p_pay_mask_r  <= lanes_below(p_pos_end_r[5:0]);
      p_last_keep_r <= (frame_len[5:0] == '0) ? '1 : lanes_below(frame_len[5:0]);
      p_crc_vec_r   <= crc_vec_t'({{(8 * BEAT_BYTES) {1'b0}}, p_crc_r}) << {p_pos_end_r[5:0], 3'b000};
    end

    // Headers
    if (p_state_r == P_H4) begin
      p_hdr_r <= build_header(i_cfg, p_dst_mac_r, p_dst_ip_r, p_prio_r, p_ipv6_r, p_sport_r,
                              p_udp_len_r, ip_csum, p_th_r);
    end
  end

  // Start or hand back a prepared frame
  assign out_free    = !out_valid_r || i_tx_tready;
  assign p_nlines    = (LINE_IDX_W + 1)'((p_abeats_r + BEAT_IDX_W'(1)) >> 1);
  assign lines_ready = p_is_ack_r || (p_abeats_r == '0)
                       || (lbuf_count_r >= ((p_nlines >= 6'd2) ? 2'd2 : 2'd1));
  assign prep_flushed = i_prep_drop && !p_is_ack_r;
  assign cancel       = (p_state_r == P_READY) && !t_active_r
                        && (paused_r[p_prio_r] || prep_flushed);
  assign start        = (p_state_r == P_READY) && !t_active_r && !paused_r[p_prio_r]
                        && !prep_flushed && out_free && lines_ready;

  assign o_data_cancel  = cancel && !p_is_ack_r;
  assign o_ack_pop      = start && p_is_ack_r;
  assign o_ack_pop_prio = p_prio_r;

  // Beat generation
  assign need_pay = (t_pay_idx_r < t_abeats_r);

  always_comb begin
    if (!need_pay) begin
      cur_pay = '0;
    end else if (t_is_ack_r) begin
      cur_pay = {{(DATA_W / 2) {1'b0}}, t_bitmap_r};
    end else begin
      cur_pay = t_half_r ? lbuf_head[LINE_W-1:DATA_W] : lbuf_head[DATA_W-1:0];
    end

    window  = {cur_pay, t_prev_r};
    rotated = t_ipv6_r ? window[8*SHIFT_V6+:DATA_W] : window[8*SHIFT_V4+:DATA_W];

    if (t_n_r < t_end_beat_r) begin
      lane_mask = '1;
    end else if (t_n_r == t_end_beat_r) begin
      lane_mask = t_pay_mask_r;
    end else begin
      lane_mask = '0;
    end
    for (int lane = 0; lane < KEEP_W; lane++) begin
      bit_mask[8*lane+:8] = {8{lane_mask[lane]}};
    end

    if (t_n_r == t_end_beat_r) begin
      crc_part = t_crc_vec_r[BEAT_BYTES-1:0];
    end else if (t_n_r == t_end_beat_r + BEAT_IDX_W'(1)) begin
      crc_part = DATA_W'(t_crc_vec_r[CRC_VEC_BYTES-1:BEAT_BYTES]);
    end else begin
      crc_part = '0;
    end

    beat_data = (rotated & bit_mask) | crc_part | ((t_n_r == BEAT_IDX_W'(1)) ? t_hdr_hi_r : '0);
    beat_last = (t_n_r == t_nbeats_r - BEAT_IDX_W'(1));
  end

  assign step     = t_active_r && out_free && (!need_pay || t_is_ack_r || (lbuf_count_r != '0));
  assign lbuf_pop = step && need_pay && !t_is_ack_r
                    && (t_half_r || (t_pay_idx_r == t_abeats_r - BEAT_IDX_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_active_r <= 1'b0;
    end else if (start) begin
      t_active_r <= 1'b1;
    end else if (step && beat_last) begin
      t_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      t_n_r         <= BEAT_IDX_W'(1);
      t_nbeats_r    <= p_nbeats_r;
      t_abeats_r    <= p_abeats_r;
      t_pay_idx_r   <= '0;
      t_end_beat_r  <= p_end_beat_r;
      t_pay_mask_r  <= p_pay_mask_r;
      t_crc_vec_r   <= p_crc_vec_r;
      t_last_keep_r <= p_last_keep_r;
      t_hdr_hi_r    <= p_hdr_r[2*BEAT_BYTES-1:BEAT_BYTES];
      t_ipv6_r      <= p_ipv6_r;
      t_is_ack_r    <= p_is_ack_r;
      t_bitmap_r    <= p_ack_r.frame.bitmap;
      t_half_r      <= 1'b0;
      t_prev_r      <= '0;
    end else if (step) begin
      t_n_r <= t_n_r + BEAT_IDX_W'(1);
      if (need_pay) begin
        t_pay_idx_r <= t_pay_idx_r + BEAT_IDX_W'(1);
        t_half_r    <= !t_half_r;
      end
      t_prev_r <= cur_pay;
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      start_r     <= 1'b0;
    end else begin
      if (start || step) begin
        out_valid_r <= 1'b1;
      end else if (i_tx_tready) begin
        out_valid_r <= 1'b0;
      end
      start_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      out_data_r   <= p_hdr_r[BEAT_BYTES-1:0];
      out_keep_r   <= '1;
      out_last_r   <= 1'b0;
      out_is_ack_r <= p_is_ack_r;
      out_slot_r   <= p_slot_r;
      out_opcode_r <= p_opcode_r;
      out_retx_r   <= p_retx_r;
      start_prio_r <= p_prio_r;
    end else if (step) begin
      out_data_r <= beat_data;
      out_keep_r <= beat_last ? t_last_keep_r : '1;
      out_last_r <= beat_last;
    end
  end

  assign o_tx_tvalid   = out_valid_r;
  assign o_tx_tdata    = out_data_r;
  assign o_tx_tkeep    = out_keep_r;
  assign o_tx_tlast    = out_last_r;
  assign o_sent_valid  = out_valid_r && i_tx_tready && out_last_r;
  assign o_sent_ack    = out_is_ack_r;
  assign o_sent_slot   = out_slot_r;
  assign o_sent_opcode = out_opcode_r;
  assign o_sent_retx   = out_retx_r;
  assign o_start       = start_r;
  assign o_start_prio  = start_prio_r;

  // Payload prefetch: one staging line per read cycle, three lines ahead
  assign rq_push = (p_state_r == P_H2) && !p_is_ack_r && (p_len_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      rq_valid_r <= 1'b0;
    end else if (rq_push && !rq_valid_r) begin
      rq_valid_r <= 1'b1;
    end else if (!rd_active_r) begin
      rq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_push && !rq_valid_r) begin
      rq_pages_r <= p_pages_r;
      rq_lines_r <= (LINE_IDX_W + 1)'((p_len_r + PAY_LEN_W'(127)) >> 7);
    end
  end

  assign rd_issue  = i_rd_phase && rd_active_r
                     && ((3'(lbuf_count_r) + 3'(rd_inflight_r)) < 3'(LBUF_DEPTH));
  assign o_rd_en   = rd_issue;
  assign o_rd_addr = {rd_pages_r[rd_idx_r[LINE_IDX_W-1:3]], rd_idx_r[2:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      rd_active_r   <= 1'b0;
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= rd_issue;
      if (!rd_active_r && rq_valid_r) begin
        rd_active_r <= 1'b1;
      end else if (rd_issue && (rd_left_r == (LINE_IDX_W + 1)'(1))) begin
        rd_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rd_active_r && rq_valid_r) begin
      rd_pages_r <= rq_pages_r;
      rd_left_r  <= rq_lines_r;
      rd_idx_r   <= '0;
    end else if (rd_issue) begin
      rd_left_r <= rd_left_r - (LINE_IDX_W + 1)'(1);
      rd_idx_r  <= rd_idx_r + LINE_IDX_W'(1);
    end
  end

  // Line buffer
  // Explicit select, because a two-bit pointer could name a fourth entry
  always_comb begin
    case (lbuf_rd_r)
      2'd1:    lbuf_head = lbuf_r[1];
      2'd2:    lbuf_head = lbuf_r[2];
      default: lbuf_head = lbuf_r[0];
    endcase
  end

  always_comb begin
    lbuf_count_nxt = lbuf_count_r;
    if (rd_inflight_r && !lbuf_pop) begin
      lbuf_count_nxt = lbuf_count_r + 2'd1;
    end else if (!rd_inflight_r && lbuf_pop) begin
      lbuf_count_nxt = lbuf_count_r - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      lbuf_wr_r    <= '0;
      lbuf_rd_r    <= '0;
      lbuf_count_r <= '0;
    end else begin
      lbuf_count_r <= lbuf_count_nxt;
      if (rd_inflight_r) begin
        lbuf_wr_r <= lbuf_inc(lbuf_wr_r);
      end
      if (lbuf_pop) begin
        lbuf_rd_r <= lbuf_inc(lbuf_rd_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_inflight_r) begin
      lbuf_r[lbuf_wr_r] <= i_rd_data;
    end
  end

  assign o_busy = (p_state_r != P_IDLE) || t_active_r || out_valid_r;

  // Assertions
  a_tx_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_tvalid && !i_tx_tready) |=> (o_tx_tvalid && $stable(o_tx_tdata) && $stable(o_tx_tkeep)
                                        && $stable(o_tx_tlast)));

  a_tx_no_gap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_tvalid && i_tx_tready && !o_tx_tlast) |=> o_tx_tvalid);

  a_keep_full_unless_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_tvalid && !o_tx_tlast) |-> (o_tx_tkeep == '1));

  a_start_not_paused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> !paused_r[p_prio_r]);

  a_lbuf_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (3'(lbuf_count_r) + 3'(rd_inflight_r)) <= 3'(LBUF_DEPTH));

  a_lbuf_not_empty_on_pop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lbuf_pop |-> (lbuf_count_r != '0));

  a_no_read_while_streaming_cancel : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cancel |-> !t_active_r);

endmodule
