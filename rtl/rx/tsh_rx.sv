// Receive parser. The stream front end registers and realigns every beat
// and the header decode reads the first two beats of a frame. Here a third
// header stage reserves one buffer line per payload beat, and either a place
// in the responder's descriptor queue or one more line for the descriptor,
// which is then written in the verdict cycle, five cycles after the last
// beat. A reader follows the chain of descriptor lines into the queue, and
// we free each descriptor line once placement has freed every line before it.
module tsh_rx
  import tsh_pkg::*;
  import tsh_rx_pkg::*;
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
  output cnt_vec_t              o_cnt,
  output logic                  o_idle
);

  localparam int BUF_BEATS = RXBUF_BYTES / BEAT_BYTES;
  localparam int BUF_ROWS = BUF_BEATS / 2;
  localparam int ROW_W = RXBUF_BEAT_W - 1;
  localparam int FREE_W = RXBUF_BEAT_W + 1;
  localparam int AHEAD_DEPTH = 8;
  localparam int AHEAD_CNT_W = $clog2(AHEAD_DEPTH + 1);
  localparam int BOUND_DEPTH = 32;
  localparam int FRAME_CNT_W = $clog2(BUF_BEATS + 1);
  localparam int LINE_W = $bits(desc_line_t);
  localparam int CTRL_CNT_W = $clog2(CTRL_FIFO_DEPTH + 1);

  // Stream front end
  logic                  beat_valid;
  logic [DATA_W-1:0]     beat_data;
  logic                  beat_last;
  idx_t                  beat_idx;
  logic                  beat0;
  logic [FRAME_ID_W-1:0] frame_id;
  logic                  pay_valid;
  logic [DATA_W-1:0]     pay_data;
  idx_t                  pay_k;
  logic                  end_valid;
  end_info_t             end_info;
  logic [31:0]           crc_result;

  tsh_rx_stream u_stream (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rx_tvalid (i_rx_tvalid),
    .o_rx_tready (o_rx_tready),
    .i_rx_tdata  (i_rx_tdata),
    .i_rx_tkeep  (i_rx_tkeep),
    .i_rx_tlast  (i_rx_tlast),
    .i_rx_tuser  (i_rx_tuser),
    .i_rx_ecn    (i_rx_ecn),
    .o_beat_valid(beat_valid),
    .o_beat_data (beat_data),
    .o_beat_last (beat_last),
    .o_beat_idx  (beat_idx),
    .o_beat0     (beat0),
    .o_frame_id  (frame_id),
    .o_pay_valid (pay_valid),
    .o_pay_data  (pay_data),
    .o_pay_k     (pay_k),
    .o_end_valid (end_valid),
    .o_end_info  (end_info),
    .o_crc       (crc_result)
  );

  // Header decode, stages 1 and 2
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

  tsh_rx_header u_header (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_beat_valid(beat_valid),
    .i_beat_data (beat_data),
    .i_beat_last (beat_last),
    .i_beat_idx  (beat_idx),
    .i_beat0     (beat0),
    .i_frame_id  (frame_id),
    .o_valid     (d2_valid_r),
    .o_runt      (d2_runt_r),
    .o_ok        (d2_ok_r),
    .o_is_data   (d2_is_data_r),
    .o_is_probe  (d2_is_probe_r),
    .o_is_ack    (d2_is_ack_r),
    .o_qp_ok     (d2_qp_ok_r),
    .o_udp_len   (d2_udp_len_r),
    .o_exp_len   (d2_exp_len_r),
    .o_udp_exp   (d2_udp_exp_r),
    .o_th_udp    (d2_th_udp_r),
    .o_paylen    (d2_paylen_r),
    .o_need      (d2_need_r),
    .o_ce        (d2_ce_r),
    .o_th        (d2_th_r),
    .o_frame_id  (d2_frame_id_r)
  );

  // Decode stage 3: length checks and reservation
  logic                  d3_valid_r;
  logic                  d3_hdr_ok_r;
  logic                  d3_qp_ok_r;
  logic                  d3_is_data_r;
  logic                  d3_is_ack_r;
  logic                  d3_rsv_data_r;
  logic                  d3_slot_r;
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
  logic [1:0]            slot_rsv_r;
  logic [1:0]            slot_rsv_nxt;
  logic [1:0]            line_rsv_r;
  logic [1:0]            line_rsv_nxt;
  logic [1:0]            ctrl_rsv_r;
  logic [1:0]            ctrl_rsv_nxt;
  logic [CTRL_CNT_W-1:0] ctrl_count;

  logic [AHEAD_CNT_W-1:0] ahead_count;
  logic [FRAME_CNT_W-1:0] frames_r;
  logic                   fetch_r;

  logic                  want_data;
  logic                  want_ctrl;
  logic                  paylen_ok;
  idx_t                  rsv_need;
  logic                  data_room;
  logic                  ctrl_room;
  logic                  rsv_data;
  logic                  rsv_ctrl;
  logic                  use_slot;

  assign paylen_ok = (d2_paylen_r <= LEN16_W'(MAX_MTU_BYTES));
  assign want_data = d2_valid_r && !d2_runt_r && (d2_is_data_r || d2_is_probe_r);
  assign want_ctrl = d2_valid_r && !d2_runt_r && d2_is_ack_r;
  assign rsv_need  = paylen_ok ? d2_need_r : '0;
  // A descriptor takes a queue place while none waits in the buffer ahead of
  // it, and otherwise a line of its own. Quiesce drops every new data frame
  // as if the buffer were full.
  assign use_slot  = (frames_r == '0) && (line_rsv_r == '0)
                  && ((AHEAD_CNT_W + 1)'(ahead_count) + (AHEAD_CNT_W + 1)'(fetch_r)
                      + (AHEAD_CNT_W + 1)'(slot_rsv_r) < (AHEAD_CNT_W + 1)'(AHEAD_DEPTH));
  assign data_room = !i_cfg.quiesce
                  && (use_slot ? (FREE_W'(rsv_need) <= free_r) : (FREE_W'(rsv_need) < free_r));
  assign ctrl_room = !i_cfg.quiesce && ((CTRL_CNT_W + 1)'(ctrl_count) + (CTRL_CNT_W + 1)'(ctrl_rsv_r)
                      < (CTRL_CNT_W + 1)'(CTRL_FIFO_DEPTH));

  // ACK and NAK frames dropped under quiesce count as buffer full
  logic d3_quiesce_r;

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      d3_quiesce_r <= i_cfg.quiesce;
    end
  end

  assign rsv_data  = want_data && data_room;
  assign rsv_ctrl  = want_ctrl && ctrl_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r    <= 1'b0;
      d3_rsv_data_r <= 1'b0;
      d3_slot_r     <= 1'b0;
      d3_rsv_ctrl_r <= 1'b0;
      d3_need_r     <= '0;
    end else if (d2_valid_r) begin
      d3_valid_r    <= 1'b1;
      d3_rsv_data_r <= rsv_data;
      d3_slot_r     <= rsv_data && use_slot;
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
    if (pay_valid && (pay_k == '0)) begin
      ack_bitmap_r <= pay_data[BITMAP_W-1:0];
    end
  end

  // Verdict and queue signals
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
  rx_desc_t  desc_push;
  rx_ctrl_t  ctrl_push;
  logic      ctrl_push_ready;

  // Buffer writes: two banks of 256 x 512 make one 1,024-bit row, so a row
  // shared by two lines written apart is written one half at a time. A
  // descriptor line takes the line at wr_ptr_r and its payload follows.
  logic [RXBUF_BEAT_W-1:0] wr_ptr_r;
  logic [RXBUF_BEAT_W-1:0] pay_ptr_r;
  logic [RXBUF_BEAT_W-1:0] pay_base;
  logic [RXBUF_BEAT_W-1:0] next_ptr;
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
  logic                    slot_take;
  logic                    line_write;
  logic                    line_write_low;
  logic                    line_write_high;
  logic [DATA_W-1:0]       line_wdata;
  logic                    fetch;
  logic                    fetch_low;
  logic                    fetch_high;
  logic                    fetch_want;
  logic                    fetch_high_r;
  logic [RXBUF_BEAT_W-1:0] fetch_ptr_r;
  logic                    ahead_push;
  logic                    ahead_push_ready;
  rx_desc_t                ahead_data;
  logic                    bound_push_ready;
  desc_line_t              line_push;
  desc_line_t              line_fetched;

  assign wr_k         = pay_k;
  assign wr_beat      = pay_valid && d3_rsv_data_r && (wr_k < d3_need_r);
  assign pay_base     = d3_slot_r ? wr_ptr_r : pay_ptr_r;
  assign wr_addr      = pay_base + RXBUF_BEAT_W'(wr_k);
  assign wr_last_beat = (wr_k == d3_need_r - idx_t'(1));
  assign write_now    = wr_beat && (wr_addr[0] || wr_last_beat);
  assign write_high   = write_now && wr_addr[0];
  assign write_low    = write_now && (!wr_addr[0] || (wr_k != '0));
  assign low_wdata    = wr_addr[0] ? low_hold_r : pay_data;

  always_ff @(posedge i_clk) begin
    if (wr_beat && !wr_addr[0]) begin
      low_hold_r <= pay_data;
    end
  end

  // A descriptor with a queue place goes there at the verdict. A descriptor
  // line is written in the verdict cycle whatever the verdict: the frame's
  // payload writes end a cycle before and the next frame's start a cycle
  // after, so the enable needs no CRC result.
  assign slot_take       = good_data && d3_slot_r;
  assign line_write      = v_valid && d3_rsv_data_r && !d3_slot_r;
  assign line_write_low  = line_write && !wr_ptr_r[0];
  assign line_write_high = line_write && wr_ptr_r[0];
  assign next_ptr        = pay_base + RXBUF_BEAT_W'(d3_need_r);
  assign line_push.next  = next_ptr;
  assign line_push.need  = d3_need_r;
  assign line_push.desc  = desc_push;
  assign line_wdata      = DATA_W'(line_push);

  // Descriptor fetch, one line every two cycles at most
  assign fetch_want = (frames_r != '0) && !fetch_r && ahead_push_ready && bound_push_ready;
  assign fetch      = fetch_want && !write_now && !line_write;
  assign fetch_low  = fetch && !fetch_ptr_r[0];
  assign fetch_high = fetch && fetch_ptr_r[0];

  // Writes take the RAM first, then the fetch, then placement's row reads.
  // The enables are gated with the reset so they are known from the first
  // clock edge.
  assign o_buf_rd_ready = o_rx_tready && !write_now && !line_write && !fetch_want;
  assign rd_fire        = i_buf_rd_valid && o_buf_rd_ready;

  always_comb begin
    if (write_now) begin
      ram_addr = wr_addr[RXBUF_BEAT_W-1:1];
    end else if (line_write) begin
      ram_addr = wr_ptr_r[RXBUF_BEAT_W-1:1];
    end else if (fetch) begin
      ram_addr = fetch_ptr_r[RXBUF_BEAT_W-1:1];
    end else begin
      ram_addr = i_buf_rd_row;
    end
  end

  tsh_ram_sp #(
    .WIDTH(DATA_W),
    .DEPTH(BUF_ROWS)
  ) u_buf_low (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (write_low || line_write_low || fetch_low || rd_fire)),
    .i_we   (write_low || line_write_low),
    .i_addr (ram_addr),
    .i_wdata(line_write ? line_wdata : low_wdata),
    .o_rdata(low_rdata)
  );

  tsh_ram_sp #(
    .WIDTH(DATA_W),
    .DEPTH(BUF_ROWS)
  ) u_buf_high (
    .i_clk  (i_clk),
    .i_en   (i_rst_n && (write_high || line_write_high || fetch_high || rd_fire)),
    .i_we   (write_high || line_write_high),
    .i_addr (ram_addr),
    .i_wdata(line_write ? line_wdata : pay_data),
    .o_rdata(high_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fire_r <= 1'b0;
      fetch_r   <= 1'b0;
    end else begin
      rd_fire_r <= rd_fire;
      fetch_r   <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      fetch_high_r <= fetch_ptr_r[0];
    end
  end

  assign line_fetched = fetch_high_r ? desc_line_t'(high_rdata[LINE_W-1:0])
                                     : desc_line_t'(low_rdata[LINE_W-1:0]);

  // Held frames and the fetch chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r    <= '0;
      fetch_ptr_r <= '0;
    end else begin
      frames_r <= frames_r + FRAME_CNT_W'(good_data && !d3_slot_r) - FRAME_CNT_W'(fetch);
      if (fetch_r) begin
        fetch_ptr_r <= line_fetched.next;
      end else if (slot_take) begin
        fetch_ptr_r <= next_ptr;
      end
    end
  end

  assign o_buf_rd_data_valid = rd_fire_r;
  assign o_buf_rd_data       = {high_rdata, low_rdata};

  // Verdict, five cycles after the last beat
  assign vinfo     = end_info;
  assign v_valid   = end_valid;
  assign v_len_ok  = (EXP_LEN_W'(vinfo.length) == d3_exp_len_r);
  assign v_crc_ok  = vinfo.crc_sent && (crc_result == CRC_RESIDUE);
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
      cnt_nxt[CNT_RX_DROP_FULL]     = v_clean && ((d3_is_data_r && !d3_rsv_data_r) || (d3_is_ack_r && d3_quiesce_r));
      cnt_nxt[CNT_RX_CTRL_DROP]     = v_clean && d3_is_ack_r && !d3_rsv_ctrl_r && !d3_quiesce_r;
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

  // Space and slot accounting, in lines
  logic [FREE_W-1:0] rsv_lines;
  logic [FREE_W-1:0] d3_lines;
  logic [FREE_W-1:0] freed_lines;
  logic              line_free;

  assign rsv_lines   = FREE_W'(rsv_need) + FREE_W'(!use_slot);
  assign d3_lines    = FREE_W'(d3_need_r) + FREE_W'(!d3_slot_r);
  assign freed_lines = FREE_W'(i_buf_free_beats) + FREE_W'(line_free);

  always_comb begin
    free_nxt      = free_r + freed_lines;
    held_nxt      = held_r - freed_lines;
    rsv_beats_nxt = rsv_beats_r;
    slot_rsv_nxt  = slot_rsv_r;
    line_rsv_nxt  = line_rsv_r;
    ctrl_rsv_nxt  = ctrl_rsv_r;
    if (d2_valid_r && rsv_data) begin
      free_nxt      = free_nxt - rsv_lines;
      rsv_beats_nxt = rsv_beats_nxt + rsv_lines;
      if (use_slot) begin
        slot_rsv_nxt = slot_rsv_nxt + 2'd1;
      end else begin
        line_rsv_nxt = line_rsv_nxt + 2'd1;
      end
    end
    if (d2_valid_r && rsv_ctrl) begin
      ctrl_rsv_nxt = ctrl_rsv_nxt + 2'd1;
    end
    if (v_valid && d3_rsv_data_r) begin
      rsv_beats_nxt = rsv_beats_nxt - d3_lines;
      if (d3_slot_r) begin
        slot_rsv_nxt = slot_rsv_nxt - 2'd1;
      end else begin
        line_rsv_nxt = line_rsv_nxt - 2'd1;
      end
      if (good_data) begin
        held_nxt = held_nxt + d3_lines;
      end else begin
        free_nxt = free_nxt + d3_lines;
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
      slot_rsv_r  <= '0;
      line_rsv_r  <= '0;
      ctrl_rsv_r  <= '0;
      wr_ptr_r    <= '0;
      pay_ptr_r   <= RXBUF_BEAT_W'(1);
    end else begin
      free_r      <= free_nxt;
      held_r      <= held_nxt;
      rsv_beats_r <= rsv_beats_nxt;
      slot_rsv_r  <= slot_rsv_nxt;
      line_rsv_r  <= line_rsv_nxt;
      ctrl_rsv_r  <= ctrl_rsv_nxt;
      if (good_data) begin
        wr_ptr_r  <= next_ptr;
        pay_ptr_r <= next_ptr + RXBUF_BEAT_W'(1);
      end
    end
  end

  // Descriptor lines are freed in frame order. A fetched frame's boundary is
  // the count of payload lines handed out before it, and its descriptor line
  // is free once placement has freed that many, because every line before
  // it is then free. The counts run modulo 2,048 and never differ by more than
  // 512, which a full buffer of payload lines reaches.
  // A frame whose descriptor took a queue place counts its payload only.
  logic [RXBUF_BEAT_W+1:0] paid_r;
  logic [RXBUF_BEAT_W+1:0] owed_r;
  logic [RXBUF_BEAT_W+1:0] bound_head;
  logic [RXBUF_BEAT_W+1:0] paid_past;
  logic [RXBUF_BEAT_W+1:0] paid_owed;
  logic                  bound_valid;
  logic [$clog2(BOUND_DEPTH+1)-1:0] bound_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paid_r <= '0;
      owed_r <= '0;
    end else begin
      paid_r <= paid_r + (RXBUF_BEAT_W + 2)'(i_buf_free_beats);
      if (fetch_r) begin
        owed_r <= owed_r + (RXBUF_BEAT_W + 2)'(line_fetched.need);
      end else if (slot_take) begin
        owed_r <= owed_r + (RXBUF_BEAT_W + 2)'(d3_need_r);
      end
    end
  end

  assign paid_past = paid_r - bound_head;
  assign paid_owed = owed_r - paid_r;
  assign line_free = bound_valid && !paid_past[RXBUF_BEAT_W+1];

  tsh_fifo #(
    .WIDTH(RXBUF_BEAT_W + 2),
    .DEPTH(BOUND_DEPTH)
  ) u_bound_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(fetch_r),
    .o_push_ready(bound_push_ready),
    .i_push_data (owed_r),
    .o_pop_valid (bound_valid),
    .i_pop_ready (line_free),
    .o_pop_data  (bound_head),
    .o_count     (bound_count)
  );

  // Descriptor and control fields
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
    desc_push.buf_beat    = pay_base;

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

  // Descriptors wait here for the responder
  assign ahead_push = fetch_r || slot_take;
  assign ahead_data = fetch_r ? line_fetched.desc : desc_push;

  tsh_fifo #(
    .WIDTH($bits(rx_desc_t)),
    .DEPTH(AHEAD_DEPTH)
  ) u_ahead_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(ahead_push),
    .o_push_ready(ahead_push_ready),
    .i_push_data (ahead_data),
    .o_pop_valid (o_desc_valid),
    .i_pop_ready (i_desc_ready),
    .o_pop_data  (o_desc),
    .o_count     (ahead_count)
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

  // Assertion bookkeeping: good frames whose descriptor line is held
  logic [FRAME_CNT_W-1:0] lines_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_held_r <= '0;
    end else begin
      lines_held_r <= lines_held_r + FRAME_CNT_W'(good_data && !d3_slot_r)
                      - FRAME_CNT_W'(line_free);
    end
  end

  // Idle: no frame reserved, none waiting for the responder or in the
  // control FIFO, and every buffer line freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= (rsv_beats_r == '0) && (slot_rsv_r == '0) && (line_rsv_r == '0)
                && (held_r == '0) && (ahead_count == '0) && (ctrl_rsv_r == '0)
                && (ctrl_count == '0) && !o_ctrl_valid;
    end
  end

  // Assertions
  a_buffer_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(free_r) + 32'(rsv_beats_r) + 32'(held_r)) == BUF_BEATS);

  a_free_not_over_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    FREE_W'(i_buf_free_beats) <= held_r);

  a_line_write_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_write |-> !write_now);

  a_fetch_slots : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_r |-> (ahead_push_ready && bound_push_ready));

  a_slot_reserved : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_take |-> (ahead_push_ready && (frames_r == '0) && !fetch_r));

  a_fetch_follows_writes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((frames_r == '0) && !fetch_r) |-> (fetch_ptr_r == wr_ptr_r));

  a_no_slot_behind_lines : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (frames_r != '0) |-> (slot_rsv_r == '0));

  a_ahead_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(ahead_count) + 32'(fetch_r) + 32'(slot_rsv_r)) <= AHEAD_DEPTH);

  a_descriptor_lines : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(lines_held_r) == (32'(frames_r) + 32'(fetch_r) + 32'(bound_count)));

  a_frames_hold_lines : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(frames_r) + 32'(bound_count)) <= 32'(held_r));

  a_paid_within_owed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !paid_owed[RXBUF_BEAT_W+1]);

  a_ctrl_slot_reserved : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good_ctrl |-> ctrl_push_ready);

  a_ctrl_credit_loop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(ctrl_count) + 32'(ctrl_rsv_r)) <= CTRL_FIFO_DEPTH);

  a_verdict_matches_header : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    v_valid |-> (d3_valid_r && (d3_frame_id_r == vinfo.frame_id)));

  a_write_in_reservation : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_now |-> (wr_k < d3_need_r));

endmodule
