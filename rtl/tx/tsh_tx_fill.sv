// Filler: takes the payload R beats of the packets in issue order, realigns
// them so payload byte 0 sits in lane 0, and writes them into staging pages in
// pairs. A packet that shares its first beat with the packet before starts
// from the beat we still hold. The same beats, shifted by the 32-byte transport header, feed the
// CRC, so a packet's CRC is known when its last byte is staged and its read
// status is settled before the output ever sees it.
module tsh_tx_fill
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_pkt_valid,
  output logic                   o_pkt_pop,
  input  logic [SLOT_IDX_W-1:0]  i_pkt_slot,
  input  pkt_desc_t              i_pkt,
  input  logic                   i_hold,
  input  logic                   i_r_valid,
  output logic                   o_r_ready,
  input  mem_r_t                 i_r,
  output logic                   o_read_done,
  input  logic                   i_page_avail,
  input  logic [PAGE_W-1:0]      i_page,
  output logic                   o_page_take,
  output logic                   o_wait_page,
  input  logic                   i_wr_phase,
  output logic                   o_wr_en,
  output logic [LINE_ADDR_W-1:0] o_wr_addr,
  output logic [LINE_W-1:0]      o_wr_data,
  output logic                   o_done_valid,
  output fill_done_t             o_done,
  output logic                   o_busy
);

  localparam int DONE_DEPTH = 8;
  localparam int WLINE_DEPTH = 2;

  typedef struct packed {
    logic [SLOT_IDX_W-1:0] slot;
    logic err;
    page_list_t pages;
    logic [2:0] npages;
  } done_info_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    logic [LINE_W-1:0] data;
  } wline_t;

  // Realigner state
  logic                  a_busy_r;
  logic                  a_hdr_only_r;
  logic [SLOT_IDX_W-1:0] a_slot_r;
  logic [5:0]            a_off_r;
  logic [BEAT_IDX_W-1:0] a_raw_left_r;
  logic [BEAT_IDX_W-1:0] a_emit_left_r;
  logic [BEAT_IDX_W-1:0] a_emit_idx_r;
  logic                  a_have_prev_r;
  logic [DATA_W-1:0]     a_prev_r;
  logic                  a_prev_err_r;
  logic                  a_err_r;
  th_bytes_t             a_th_r;
  logic                  a_extra_r;
  logic [5:0]            a_last_bytes_r;

  logic                  load;
  logic                  r_fire;
  logic                  r_err;
  logic                  emit_r_beat;
  logic                  flush;
  logic                  hdr_emit;
  logic                  emit;
  logic [DATA_W-1:0]     rot_hi;
  logic [2*DATA_W-1:0]   rot_window;
  logic [DATA_W-1:0]     aligned;
  logic [PAY_LEN_W:0]    load_raw_bytes;

  // Aligned beat register
  logic                  aw_valid_r;
  logic [DATA_W-1:0]     aw_data_r;
  logic [BEAT_IDX_W-1:0] aw_idx_r;
  logic                  aw_last_r;
  logic                  aw_hdr_only_r;
  logic                  aw_err_r;
  logic [SLOT_IDX_W-1:0] aw_slot_r;
  th_bytes_t             aw_th_r;
  logic                  aw_extra_r;
  logic [5:0]            aw_last_bytes_r;
  logic                  aw_ready;

  // Writer state
  logic [DATA_W/2-1:0]   w_hi_prev_r;
  logic [DATA_W-1:0]     w_line_lo_r;
  logic [PAGE_W-1:0]     w_page_r;
  page_list_t            w_pages_r;
  page_list_t            w_pages_nxt;
  logic [2:0]            w_npages_r;
  logic [2:0]            w_npages_nxt;
  logic                  w_tail_r;
  logic [5:0]            w_tail_bytes_r;
  logic                  w_tail_err_r;
  logic [SLOT_IDX_W-1:0] w_tail_slot_r;
  logic                  w_take;
  logic                  w_stall;
  logic                  need_page;
  logic                  line_done;
  logic [PAGE_W-1:0]     page_now;

  // CRC input register
  logic                  c_valid_r;
  logic                  c_first_r;
  logic                  c_last_r;
  logic [DATA_W-1:0]     c_data_r;
  logic [KEEP_W-1:0]     c_keep_r;
  logic                  c_valid_nxt;
  logic                  c_first_nxt;
  logic                  c_last_nxt;
  logic [DATA_W-1:0]     c_data_nxt;
  logic [KEEP_W-1:0]     c_keep_nxt;
  logic                  crc_valid;
  logic [31:0]           crc_value;

  // Queues
  logic                  done_push;
  done_info_t            done_push_data;
  logic                  done_push_ready;
  logic                  done_pop_valid;
  done_info_t            done_pop_data;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;
  logic                  wline_push;
  wline_t                wline_push_data;
  logic                  wline_push_ready;
  logic                  wline_pop_valid;
  wline_t                wline_pop_data;
  logic [$clog2(WLINE_DEPTH+1)-1:0] wline_count;

  function automatic logic [KEEP_W-1:0] keep_of(input logic [5:0] bytes);
    return (bytes == '0) ? '1 : lanes_below(bytes);
  endfunction

  // Packet load
  assign load           = !a_busy_r && i_pkt_valid && !i_hold;
  assign o_pkt_pop      = load;
  assign load_raw_bytes = (PAY_LEN_W + 1)'(i_pkt.offset) + (PAY_LEN_W + 1)'(i_pkt.len) + (PAY_LEN_W + 1)'(63);

  // Realignment
  assign aw_ready    = !aw_valid_r || w_take;
  assign o_r_ready   = a_busy_r && !a_hdr_only_r && (a_raw_left_r != '0) && aw_ready;
  assign r_fire      = i_r_valid && o_r_ready;
  assign r_err       = r_fire && (i_r.resp != AXI_OKAY);
  assign o_read_done = r_fire && i_r.last;
  assign emit_r_beat = r_fire && ((a_off_r == '0) || a_have_prev_r);
  assign flush       = a_busy_r && !a_hdr_only_r && (a_raw_left_r == '0) && (a_emit_left_r != '0) && aw_ready;
  assign hdr_emit    = a_busy_r && a_hdr_only_r && aw_ready;
  assign emit        = emit_r_beat || flush || hdr_emit;

  assign rot_hi     = flush ? '0 : i_r.data;
  assign rot_window = {rot_hi, a_prev_r} >> {a_off_r, 3'b000};
  assign aligned    = (a_off_r == '0) ? i_r.data : rot_window[DATA_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_busy_r <= 1'b0;
    end else if (load) begin
      a_busy_r <= 1'b1;
    end else if (hdr_emit || (emit && (a_emit_left_r == BEAT_IDX_W'(1)))) begin
      a_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      a_hdr_only_r   <= (i_pkt.len == '0);
      a_slot_r       <= i_pkt_slot;
      a_off_r        <= i_pkt.offset;
      a_raw_left_r   <= (i_pkt.len == '0) ? '0
                        : BEAT_IDX_W'(load_raw_bytes >> 6) - BEAT_IDX_W'(i_pkt.shared);
      a_emit_left_r  <= BEAT_IDX_W'(({1'b0, i_pkt.len} + (PAY_LEN_W + 1)'(63)) >> 6);
      a_emit_idx_r   <= '0;
      a_have_prev_r  <= i_pkt.shared;
      a_err_r        <= i_pkt.shared && a_prev_err_r;
      a_th_r         <= data_th(i_pkt);
      a_extra_r      <= (i_pkt.len[5:0] == '0) || (i_pkt.len[5:0] > 6'd32);
      a_last_bytes_r <= i_pkt.len[5:0] + 6'd32;
    end else begin
      if (r_fire) begin
        a_raw_left_r  <= a_raw_left_r - BEAT_IDX_W'(1);
        a_prev_r      <= i_r.data;
        a_prev_err_r  <= r_err;
        a_have_prev_r <= 1'b1;
        a_err_r       <= a_err_r || r_err;
      end
      if (emit) begin
        a_emit_left_r <= a_emit_left_r - BEAT_IDX_W'(1);
        a_emit_idx_r  <= a_emit_idx_r + BEAT_IDX_W'(1);
      end
    end
  end

  // Aligned beat register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (emit) begin
      aw_valid_r <= 1'b1;
    end else if (w_take) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      aw_data_r       <= hdr_emit ? '0 : aligned;
      aw_idx_r        <= a_emit_idx_r;
      aw_last_r       <= hdr_emit || (a_emit_left_r == BEAT_IDX_W'(1));
      aw_hdr_only_r   <= hdr_emit;
      aw_err_r        <= a_err_r || r_err;
      aw_slot_r       <= a_slot_r;
      aw_th_r         <= a_th_r;
      aw_extra_r      <= a_extra_r;
      aw_last_bytes_r <= a_last_bytes_r;
    end
  end

  // Writer: staging lines and CRC beats
  assign need_page = !aw_hdr_only_r && (aw_idx_r[3:0] == '0);
  assign line_done = !aw_hdr_only_r && (aw_idx_r[0] || aw_last_r);
  assign page_now  = need_page ? i_page : w_page_r;

  always_comb begin
    w_stall = 1'b0;
    if (w_tail_r) begin
      w_stall = 1'b1;
    end else if (need_page && !i_page_avail) begin
      w_stall = 1'b1;
    end else if (line_done && !wline_push_ready) begin
      w_stall = 1'b1;
    end else if (aw_last_r && !done_push_ready) begin
      w_stall = 1'b1;
    end
  end

  assign w_take      = aw_valid_r && !w_stall;
  assign o_page_take = w_take && need_page;
  assign o_wait_page = aw_valid_r && !w_tail_r && need_page && !i_page_avail;

  always_comb begin
    w_pages_nxt  = w_pages_r;
    w_npages_nxt = w_npages_r;
    if (w_take && need_page) begin
      if (aw_idx_r == '0) begin
        w_pages_nxt = '0;
      end
      w_pages_nxt[aw_idx_r[5:4]] = i_page;
      w_npages_nxt = (aw_idx_r == '0) ? 3'd1 : (w_npages_r + 3'd1);
    end
  end

  // CRC feed and completion record
  always_comb begin
    c_valid_nxt    = 1'b0;
    c_first_nxt    = 1'b0;
    c_last_nxt     = 1'b0;
    c_data_nxt     = c_data_r;
    c_keep_nxt     = '1;
    done_push      = 1'b0;
    done_push_data = '0;
    wline_push      = 1'b0;
    wline_push_data = '0;

    if (w_tail_r) begin
      c_valid_nxt = 1'b1;
      c_last_nxt  = 1'b1;
      c_data_nxt  = {{(DATA_W / 2) {1'b0}}, w_hi_prev_r};
      c_keep_nxt  = keep_of(w_tail_bytes_r);
      done_push   = 1'b1;
      done_push_data = '{slot: w_tail_slot_r, err: w_tail_err_r, pages: w_pages_r, npages: w_npages_r};
    end else if (w_take && aw_hdr_only_r) begin
      c_valid_nxt = 1'b1;
      c_first_nxt = 1'b1;
      c_last_nxt  = 1'b1;
      c_data_nxt  = {{(DATA_W / 2) {1'b0}}, aw_th_r};
      c_keep_nxt  = lanes_below(6'd32);
      done_push   = 1'b1;
      done_push_data = '{slot: aw_slot_r, err: aw_err_r, pages: '0, npages: 3'd0};
    end else if (w_take) begin
      c_valid_nxt = 1'b1;
      c_first_nxt = (aw_idx_r == '0);
      c_last_nxt  = aw_last_r && !aw_extra_r;
      c_data_nxt  = {aw_data_r[DATA_W/2-1:0], (aw_idx_r == '0) ? aw_th_r : th_bytes_t'(w_hi_prev_r)};
      c_keep_nxt  = (aw_last_r && !aw_extra_r) ? keep_of(aw_last_bytes_r) : '1;
      if (aw_last_r && !aw_extra_r) begin
        done_push      = 1'b1;
        done_push_data = '{slot: aw_slot_r, err: aw_err_r, pages: w_pages_nxt, npages: w_npages_nxt};
      end
      if (line_done) begin
        wline_push           = 1'b1;
        wline_push_data.addr = {page_now, aw_idx_r[3:1]};
        wline_push_data.data = aw_idx_r[0] ? {aw_data_r, w_line_lo_r} : {{DATA_W{1'b0}}, aw_data_r};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_tail_r  <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      w_tail_r  <= w_take && aw_last_r && !aw_hdr_only_r && aw_extra_r;
      c_valid_r <= c_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    c_first_r <= c_first_nxt;
    c_last_r  <= c_last_nxt;
    c_data_r  <= c_data_nxt;
    c_keep_r  <= c_keep_nxt;
    if (w_take && !aw_hdr_only_r) begin
      w_hi_prev_r <= aw_data_r[DATA_W-1:DATA_W/2];
      w_page_r    <= page_now;
      w_pages_r   <= w_pages_nxt;
      w_npages_r  <= w_npages_nxt;
      if (!aw_idx_r[0]) begin
        w_line_lo_r <= aw_data_r;
      end
      if (aw_last_r) begin
        w_tail_bytes_r <= aw_last_bytes_r;
        w_tail_err_r   <= aw_err_r;
        w_tail_slot_r  <= aw_slot_r;
      end
    end
  end

  tsh_crc32 u_crc (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(c_valid_r),
    .i_first(c_first_r),
    .i_last (c_last_r),
    .i_data (c_data_r),
    .i_keep (c_keep_r),
    .o_valid(crc_valid),
    .o_crc  (crc_value)
  );

  // Packets waiting for their CRC
  tsh_fifo #(
    .WIDTH($bits(done_info_t)),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(done_push),
    .o_push_ready(done_push_ready),
    .i_push_data (done_push_data),
    .o_pop_valid (done_pop_valid),
    .i_pop_ready (crc_valid),
    .o_pop_data  (done_pop_data),
    .o_count     (done_count)
  );

  assign o_done_valid  = crc_valid;
  assign o_done.slot   = done_pop_data.slot;
  assign o_done.err    = done_pop_data.err;
  assign o_done.pages  = done_pop_data.pages;
  assign o_done.npages = done_pop_data.npages;
  assign o_done.crc    = crc_value;

  // Staging lines waiting for a write cycle
  tsh_fifo #(
    .WIDTH($bits(wline_t)),
    .DEPTH(WLINE_DEPTH)
  ) u_wline_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(wline_push),
    .o_push_ready(wline_push_ready),
    .i_push_data (wline_push_data),
    .o_pop_valid (wline_pop_valid),
    .i_pop_ready (i_wr_phase),
    .o_pop_data  (wline_pop_data),
    .o_count     (wline_count)
  );

  assign o_wr_en   = i_wr_phase && wline_pop_valid;
  assign o_wr_addr = wline_pop_data.addr;
  assign o_wr_data = wline_pop_data.data;

  assign o_busy = a_busy_r || aw_valid_r || w_tail_r || c_valid_r || (done_count != '0)
                  || (wline_count != '0);

  // Assertions
  a_done_has_crc : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_valid |-> done_pop_valid);

  a_done_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_push |-> done_push_ready);

  a_wline_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wline_push |-> wline_push_ready);

  a_r_stable_source : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_ready |-> a_busy_r);

  a_emit_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> (a_emit_left_r != '0) || hdr_emit);

  a_beat_within_packet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_valid_r |-> (aw_idx_r < BEAT_IDX_W'(MAX_MTU_BYTES / BEAT_BYTES)));

endmodule
