// Placement. Items are taken in order by a front stage that issues each
// packet's AW bursts (split at 4 KB, so at most two) and stamps every event
// with the bursts issued so far. Behind it a read engine fetches the
// packet's buffer rows and a write engine rotates the payload to the
// destination's byte offset, sets strobes, and frees each buffer beat as it
// is used. Drop items free their beats in the same order, so the receive
// buffer is always freed from its oldest beat.
module tsh_place
  import tsh_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  port_cfg_t                         i_cfg,
    input  logic                              i_item_valid,
    output logic                              o_item_ready,
    input  place_item_t                       i_item,
    output logic                              o_buf_rd_valid,
    input  logic                              i_buf_rd_ready,
    output logic           [RXBUF_BEAT_W-2:0] o_buf_rd_row,
    input  logic                              i_buf_rd_data_valid,
    input  logic           [    2*DATA_W-1:0] i_buf_rd_data,
    output logic           [             1:0] o_buf_free_beats,
    output logic                              o_aw_valid,
    input  logic                              i_aw_ready,
    output mem_a_t                            o_aw,
    output logic                              o_w_valid,
    input  logic                              i_w_ready,
    output mem_w_t                            o_w,
    input  logic                              i_b_valid,
    input  logic           [             1:0] i_b_resp,
    output logic                              o_event_valid,
    input  logic                              i_event_ready,
    output stamped_event_t                    o_event,
    output logic                              o_idle,
    output cnt_vec_t                          o_cnt
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int BEATS_W = 8;
  localparam int BURST_MAX = 64;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int OUT_W = $clog2(PLACE_WRITES + 1);
  localparam int ROW_W = RXBUF_BEAT_W - 1;
  localparam int ROW_DEPTH = 3;
  localparam int ROW_CNT_W = $clog2(ROW_DEPTH + 1);
  localparam int TAG_DEPTH = 4;
  localparam int JOB_DEPTH = 8;
  localparam int EVENT_DEPTH = 8;
  localparam int STAMP_W = 16;

  typedef logic [BEATS_W-1:0] beats_t;

  typedef struct packed {
    logic [RXBUF_BEAT_W-1:0] first_beat;
    logic [RXBUF_BEAT_W-1:0] last_beat;
  } read_job_t;

  typedef struct packed {
    logic              drop;
    logic [LANE_W-1:0] offset;
    logic [LANE_W-1:0] last_lane;
    beats_t            src_beats;
    beats_t            dest_beats;
  } write_job_t;

  typedef struct packed {
    logic [1:0]          halves;
    logic [2*DATA_W-1:0] data;
  } row_t;

  typedef enum logic [1:0] {
    F_IDLE,
    F_DECODE,
    F_DISPATCH,
    F_AW
  } front_e;

  logic ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Front: decode, dispatch, AW
  front_e                       front_r;
  place_item_t                  item_r;
  beats_t                       src_beats_r;
  beats_t                       dest_beats_r;
  logic           [        6:0] to_page_r;
  logic           [ LANE_W-1:0] last_lane_r;
  logic           [ ADDR_W-1:0] aw_addr_r;
  beats_t                       aw_beats_r;
  beats_t                       aw_rest_r;
  logic           [STAMP_W-1:0] aw_count_r;
  logic           [  OUT_W-1:0] outstanding_r;
  logic                         aw_fire;

  logic                         rjob_push;
  logic                         rjob_ready;
  read_job_t                    rjob_data;
  logic                         wjob_push;
  logic                         wjob_ready;
  write_job_t                   wjob_data;
  logic                         event_push;
  logic                         event_ready;
  stamped_event_t               event_data;
  logic                         burst_push_ready;

  assign o_item_ready = ready_r && (front_r == F_IDLE);

  always_ff @(posedge i_clk) begin
    if ((front_r == F_IDLE) && i_item_valid && o_item_ready) begin
      item_r <= i_item;
    end
    if (front_r == F_DECODE) begin
      src_beats_r <= beats_t'((14'(item_r.length) + 14'(BEAT_BYTES - 1)) >> LANE_W);
      dest_beats_r <= beats_t'((14'(item_r.addr[LANE_W-1:0]) + 14'(item_r.length)
                                + 14'(BEAT_BYTES - 1)) >> LANE_W);
      to_page_r <= 7'(PAGE_BEATS) - 7'(item_r.addr[11:LANE_W]);
      last_lane_r <= item_r.addr[LANE_W-1:0] + LANE_W'(item_r.length) - LANE_W'(1);
    end
  end

  // Dispatch
  logic dispatch_write;
  logic dispatch_ok;

  assign dispatch_write = (front_r == F_DISPATCH) && !item_r.is_event && !item_r.drop
                          && (item_r.length != '0);
  assign dispatch_ok = rjob_ready && wjob_ready;

  always_comb begin
    rjob_data.first_beat  = item_r.buf_beat;
    rjob_data.last_beat   = item_r.buf_beat + RXBUF_BEAT_W'(src_beats_r) - RXBUF_BEAT_W'(1);
    wjob_data.drop        = item_r.drop;
    wjob_data.offset      = item_r.addr[LANE_W-1:0];
    wjob_data.last_lane   = last_lane_r;
    wjob_data.src_beats   = src_beats_r;
    wjob_data.dest_beats  = dest_beats_r;
    event_data.stamp      = aw_count_r;
    event_data.event_data = item_r.event_data;
  end

  assign rjob_push = dispatch_write && dispatch_ok && (src_beats_r != '0);
  assign wjob_push  = (dispatch_write && dispatch_ok)
                   || ((front_r == F_DISPATCH) && !item_r.is_event && item_r.drop
                       && (src_beats_r != '0));
  assign event_push = (front_r == F_DISPATCH) && item_r.is_event;

  assign o_aw_valid  = (front_r == F_AW) && (outstanding_r < OUT_W'(PLACE_WRITES)) && burst_push_ready;
  assign o_aw.addr = aw_addr_r;
  assign o_aw.len = 8'(aw_beats_r - beats_t'(1));
  assign aw_fire = o_aw_valid && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r <= F_IDLE;
    end else begin
      case (front_r)
        F_IDLE: begin
          if (i_item_valid && o_item_ready) begin
            front_r <= F_DECODE;
          end
        end
        F_DECODE: begin
          front_r <= F_DISPATCH;
        end
        F_DISPATCH: begin
          if (item_r.is_event) begin
            if (event_ready) begin
              front_r <= F_IDLE;
            end
          end else if (item_r.drop) begin
            if (wjob_ready || (src_beats_r == '0)) begin
              front_r <= F_IDLE;
            end
          end else if (item_r.length == '0) begin
            front_r <= F_IDLE;
          end else if (dispatch_ok) begin
            front_r <= F_AW;
          end
        end
        F_AW: begin
          if (aw_fire && (aw_rest_r == '0)) begin
            front_r <= F_IDLE;
          end
        end
        default: begin
          front_r <= F_IDLE;
        end
      endcase
    end
  end

  // Burst plan: the first burst runs to the 4 KB page end at most
  always_ff @(posedge i_clk) begin
    if (dispatch_write && dispatch_ok) begin
      aw_addr_r <= {item_r.addr[ADDR_W-1:LANE_W], LANE_W'(0)};
      if (dest_beats_r > beats_t'(to_page_r)) begin
        aw_beats_r <= beats_t'(to_page_r);
        aw_rest_r  <= dest_beats_r - beats_t'(to_page_r);
      end else begin
        aw_beats_r <= dest_beats_r;
        aw_rest_r  <= '0;
      end
    end else if (aw_fire && (aw_rest_r != '0)) begin
      aw_addr_r  <= aw_addr_r + ADDR_W'({aw_beats_r, LANE_W'(0)});
      aw_beats_r <= aw_rest_r;
      aw_rest_r  <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r    <= '0;
      outstanding_r <= '0;
    end else begin
      if (aw_fire) begin
        aw_count_r <= aw_count_r + STAMP_W'(1);
      end
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(i_b_valid);
    end
  end

  // Job queues
  read_job_t                            rjob_head;
  logic                                 rjob_valid;
  logic                                 rjob_pop;
  write_job_t                           wjob_head;
  logic                                 wjob_valid;
  logic                                 wjob_pop;
  logic       [$clog2(JOB_DEPTH+1)-1:0] rjob_count;
  logic       [$clog2(JOB_DEPTH+1)-1:0] wjob_count;

  tsh_fifo #(
      .WIDTH($bits(read_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_read_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rjob_push),
      .o_push_ready(rjob_ready),
      .i_push_data (rjob_data),
      .o_pop_valid (rjob_valid),
      .i_pop_ready (rjob_pop),
      .o_pop_data  (rjob_head),
      .o_count     (rjob_count)
  );

  tsh_fifo #(
      .WIDTH($bits(write_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_write_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wjob_push),
      .o_push_ready(wjob_ready),
      .i_push_data (wjob_data),
      .o_pop_valid (wjob_valid),
      .i_pop_ready (wjob_pop),
      .o_pop_data  (wjob_head),
      .o_count     (wjob_count)
  );

  // Read engine: one row request per free row slot
  logic                           rd_active_r;
  logic [              ROW_W-1:0] rd_row_r;
  logic [              ROW_W-1:0] rd_last_row_r;
  logic                           rd_first_r;
  logic                           rd_start_odd_r;
  logic                           rd_end_even_r;
  logic [                    2:0] inflight_r;
  logic [          ROW_CNT_W-1:0] row_count;
  logic                           rd_fire;
  logic [                    1:0] rd_halves;
  logic                           tag_valid;
  logic [                    1:0] tag_head;
  logic                           tag_push_ready;
  logic                           row_push_ready;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;

  assign rjob_pop = !rd_active_r && rjob_valid;
  assign o_buf_rd_valid = rd_active_r && ((3'(row_count) + inflight_r) < 3'(ROW_DEPTH));
  assign o_buf_rd_row = rd_row_r;
  assign rd_fire = o_buf_rd_valid && i_buf_rd_ready;
  assign rd_halves = {
    !((rd_row_r == rd_last_row_r) && rd_end_even_r), !(rd_first_r && rd_start_odd_r)
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      inflight_r  <= '0;
    end else begin
      if (rjob_pop) begin
        rd_active_r <= 1'b1;
      end else if (rd_fire && (rd_row_r == rd_last_row_r)) begin
        rd_active_r <= 1'b0;
      end
      inflight_r <= inflight_r + 3'(rd_fire) - 3'(i_buf_rd_data_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rjob_pop) begin
      rd_row_r       <= rjob_head.first_beat[RXBUF_BEAT_W-1:1];
      rd_last_row_r  <= rjob_head.last_beat[RXBUF_BEAT_W-1:1];
      rd_first_r     <= 1'b1;
      rd_start_odd_r <= rjob_head.first_beat[0];
      rd_end_even_r  <= !rjob_head.last_beat[0];
    end else if (rd_fire) begin
      rd_row_r   <= rd_row_r + ROW_W'(1);
      rd_first_r <= 1'b0;
    end
  end

  tsh_fifo #(
      .WIDTH(2),
      .DEPTH(TAG_DEPTH)
  ) u_read_tags (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rd_fire),
      .o_push_ready(tag_push_ready),
      .i_push_data (rd_halves),
      .o_pop_valid (tag_valid),
      .i_pop_ready (i_buf_rd_data_valid),
      .o_pop_data  (tag_head),
      .o_count     (tag_count)
  );

  row_t row_push;
  row_t row_head;
  logic row_valid;
  logic row_pop;

  assign row_push.halves = tag_head;
  assign row_push.data   = i_buf_rd_data;

  tsh_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ROW_DEPTH)
  ) u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_buf_rd_data_valid),
      .o_push_ready(row_push_ready),
      .i_push_data (row_push),
      .o_pop_valid (row_valid),
      .i_pop_ready (row_pop),
      .o_pop_data  (row_head),
      .o_count     (row_count)
  );

  // Write engine
  logic                                    w_active_r;
  write_job_t                              job_r;
  beats_t                                  w_beat_r;
  beats_t                                  drop_left_r;
  logic       [                DATA_W-1:0] prev_r;
  logic                                    high_taken_r;
  logic       [                KEEP_W-1:0] first_strb_r;
  logic       [                KEEP_W-1:0] last_strb_r;
  logic       [                       5:0] burst_beat_r;
  logic                                    burst_valid;
  logic       [                       5:0] burst_len;
  logic                                    burst_pop;
  logic       [$clog2(PLACE_WRITES+1)-1:0] burst_count;

  tsh_fifo #(
      .WIDTH(6),
      .DEPTH(PLACE_WRITES)
  ) u_bursts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(aw_fire),
      .o_push_ready(burst_push_ready),
      .i_push_data (6'(aw_beats_r - beats_t'(1))),
      .o_pop_valid (burst_valid),
      .i_pop_ready (burst_pop),
      .o_pop_data  (burst_len),
      .o_count     (burst_count)
  );

  logic                  w_valid_r;
  mem_w_t                w_r;
  logic   [         5:0] w_len_r;
  logic                  out_free;
  logic                  need_src;
  logic                  use_high;
  logic   [  DATA_W-1:0] src_beat;
  logic   [  DATA_W-1:0] cur_beat;
  logic                  gen;
  logic                  last_dest;
  logic                  drop_mode;
  logic   [         1:0] drop_free;
  logic   [2*DATA_W-1:0] window;
  logic   [  DATA_W-1:0] rotated;
  logic   [  KEEP_W-1:0] strb;

  assign wjob_pop = !w_active_r && wjob_valid;
  assign out_free = !w_valid_r || i_w_ready;
  assign drop_mode = w_active_r && job_r.drop;
  assign need_src = (w_beat_r < job_r.src_beats);
  assign use_high = high_taken_r || !row_head.halves[0];
  assign src_beat = use_high ? row_head.data[2*DATA_W-1:DATA_W] : row_head.data[DATA_W-1:0];
  assign cur_beat = need_src ? src_beat : '0;
  assign gen = w_active_r && !job_r.drop && burst_valid && out_free && (!need_src || row_valid);
  assign last_dest = (w_beat_r == job_r.dest_beats - beats_t'(1));
  assign row_pop = gen && need_src && (use_high || !row_head.halves[1]);
  assign burst_pop = gen && (burst_beat_r == burst_len);
  assign drop_free = (drop_left_r >= beats_t'(2)) ? 2'd2 : 2'(drop_left_r);

  // Destination lane l takes source byte l - offset: the window is the
  // previous and current beat, cut (64 - offset) bytes up.
  assign window = {cur_beat, prev_r};
  assign rotated = DATA_W'(window >> {(7'(BEAT_BYTES) - 7'(job_r.offset)), 3'b000});

  always_comb begin
    strb = '1;
    if (w_beat_r == '0) begin
      strb = strb & first_strb_r;
    end
    if (last_dest) begin
      strb = strb & last_strb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r   <= 1'b0;
      high_taken_r <= 1'b0;
      burst_beat_r <= '0;
      w_valid_r    <= 1'b0;
    end else begin
      if (wjob_pop) begin
        w_active_r <= 1'b1;
      end else if (drop_mode && (drop_left_r <= beats_t'(2))) begin
        w_active_r <= 1'b0;
      end else if (gen && last_dest) begin
        w_active_r <= 1'b0;
      end
      if (gen && need_src) begin
        high_taken_r <= !use_high && row_head.halves[1];
      end
      if (gen) begin
        burst_beat_r <= burst_pop ? '0 : burst_beat_r + 6'd1;
      end
      if (gen) begin
        w_valid_r <= 1'b1;
      end else if (i_w_ready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wjob_pop) begin
      job_r        <= wjob_head;
      w_beat_r     <= '0;
      drop_left_r  <= wjob_head.src_beats;
      first_strb_r <= {KEEP_W{1'b1}} << wjob_head.offset;
      last_strb_r  <= {KEEP_W{1'b1}} >> (7'(KEEP_W - 1) - 7'(wjob_head.last_lane));
    end else begin
      if (gen) begin
        w_beat_r <= w_beat_r + beats_t'(1);
        prev_r   <= cur_beat;
      end
      if (drop_mode) begin
        drop_left_r <= drop_left_r - beats_t'(drop_free);
      end
    end
    if (gen) begin
      w_r.data <= rotated;
      w_r.strb <= strb;
      w_r.last <= burst_pop;
      w_len_r  <= burst_len;
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w       = w_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_buf_free_beats <= '0;
    end else if (drop_mode) begin
      o_buf_free_beats <= drop_free;
    end else begin
      o_buf_free_beats <= {1'b0, gen && need_src};
    end
  end

  // Events
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  tsh_fifo #(
      .WIDTH($bits(stamped_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(event_push),
      .o_push_ready(event_ready),
      .i_push_data (event_data),
      .o_pop_valid (o_event_valid),
      .i_pop_ready (i_event_ready),
      .o_pop_data  (o_event),
      .o_count     (event_count)
  );

  // Idle is registered, so an arriving item shows one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= (front_r == F_IDLE) && !i_item_valid && (rjob_count == '0) && !rd_active_r
                && (inflight_r == '0) && (row_count == '0) && (wjob_count == '0) && !w_active_r
                && !w_valid_r && (outstanding_r == '0) && (burst_count == '0) && (event_count == '0);
    end
  end

  assign o_cnt = '0;

  // Assertion bookkeeping
  logic [        5:0] w_seen_r;
  logic [STAMP_W-1:0] last_stamp_r;
  logic               w_fire;
  logic [STAMP_W-1:0] stamp_step;

  assign w_fire     = o_w_valid && i_w_ready;
  assign stamp_step = event_data.stamp - last_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_seen_r     <= '0;
      last_stamp_r <= '0;
    end else begin
      if (w_fire) begin
        w_seen_r <= o_w.last ? '0 : w_seen_r + 6'd1;
      end
      if (event_push && event_ready) begin
        last_stamp_r <= event_data.stamp;
      end
    end
  end

  // Assertions
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(PLACE_WRITES));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> ((outstanding_r != '0) || aw_fire));

  a_w_beats_per_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_fire && o_w.last) |-> (w_seen_r == w_len_r));

  a_burst_no_longer_than_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_fire && !o_w.last) |-> (w_seen_r < w_len_r));

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> ((7'(o_aw.addr[11:LANE_W]) + 7'(o_aw.len)) < 7'(PAGE_BEATS)));

  a_burst_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> (o_aw.len < 8'(BURST_MAX)));

  a_stamps_non_decreasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (event_push && event_ready) |-> !stamp_step[STAMP_W-1]);

  a_row_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_buf_rd_data_valid |-> (row_push_ready && tag_valid));

  a_tag_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fire |-> tag_push_ready);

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

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_buf_rd_valid && !i_buf_rd_ready) |=> (o_buf_rd_valid && $stable(
      o_buf_rd_row
  )));

endmodule
