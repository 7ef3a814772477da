// Placement test: random writes, drops and events against a buffer model,
// an AXI write slave with random stalls and B delays, and a byte-exact
// memory check.
module tb_tsh_place;
  import tsh_pkg::*;

  localparam int PACKETS = 400;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BUF_BEATS = 512;
  localparam int REGION_BYTES = 8192;
  localparam longint REGION_BASE = 64'h0000_1234_0000;

  logic i_clk;
  logic i_rst_n;

  port_cfg_t      cfg;
  logic           item_valid;
  logic           item_ready;
  place_item_t    item;
  logic           buf_rd_valid;
  logic           buf_rd_ready;
  logic [RXBUF_BEAT_W-2:0] buf_rd_row;
  logic           buf_rd_data_valid;
  logic [2*DATA_W-1:0] buf_rd_data;
  logic [1:0]     buf_free_beats;
  logic           aw_valid;
  logic           aw_ready;
  mem_a_t         aw;
  logic           w_valid;
  logic           w_ready;
  mem_w_t         w;
  logic           b_valid;
  logic [1:0]     b_resp;
  logic           event_valid;
  logic           event_ready;
  stamped_event_t event_out;
  logic           idle;
  cnt_vec_t       cnt;

  tsh_place u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (cfg),
    .i_item_valid       (item_valid),
    .o_item_ready       (item_ready),
    .i_item             (item),
    .o_buf_rd_valid     (buf_rd_valid),
    .i_buf_rd_ready     (buf_rd_ready),
    .o_buf_rd_row       (buf_rd_row),
    .i_buf_rd_data_valid(buf_rd_data_valid),
    .i_buf_rd_data      (buf_rd_data),
    .o_buf_free_beats   (buf_free_beats),
    .o_aw_valid         (aw_valid),
    .i_aw_ready         (aw_ready),
    .o_aw               (aw),
    .o_w_valid          (w_valid),
    .i_w_ready          (w_ready),
    .o_w                (w),
    .i_b_valid          (b_valid),
    .i_b_resp           (b_resp),
    .o_event_valid      (event_valid),
    .i_event_ready      (event_ready),
    .o_event            (event_out),
    .o_idle             (idle),
    .o_cnt              (cnt)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  int     errors;
  longint cycle;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Receive buffer model
  logic [7:0] rx_buffer [BUF_BEATS * 64];
  int         credits;
  int         alloc_beat;
  int         freed_total;
  int         alloc_total;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      credits     += int'(buf_free_beats);
      freed_total += int'(buf_free_beats);
    end
  end

  always @(posedge i_clk) begin
    buf_rd_ready      <= ($urandom_range(0, 99) < 60);
    buf_rd_data_valid <= 1'b0;
    if (i_rst_n && buf_rd_valid && buf_rd_ready) begin
      buf_rd_data_valid <= 1'b1;
      for (int b = 0; b < 128; b++) begin
        buf_rd_data[8*b+:8] <= rx_buffer[int'(buf_rd_row) * 128 + b];
      end
    end
  end

  // Expected memory and the memory model
  logic [7:0] expect_mem [longint];
  logic [7:0] memory [longint];

  // AXI write slave
  typedef struct {
    longint addr;
    int     beats;
  } burst_t;

  burst_t aw_queue [$];
  int     b_delay [$];
  int     w_beat_in_burst;
  int     bursts_seen;
  int     b_sent;
  int     outstanding;

  always @(posedge i_clk) begin
    aw_ready <= ($urandom_range(0, 99) < 70);
    w_ready  <= ($urandom_range(0, 99) < 75);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_in_burst <= 0;
    end else begin
      if (aw_valid && aw_ready) begin
        burst_t burst;
        if (aw.addr[5:0] != 0) begin
          $error("AW address %h not beat aligned", aw.addr);
          errors++;
        end
        if ((aw.addr >> 12) != ((aw.addr + 64 * (longint'(aw.len) + 1) - 1) >> 12)) begin
          $error("AW %h len %0d crosses 4 KB", aw.addr, aw.len);
          errors++;
        end
        if (aw.len > 63) begin
          $error("AW len %0d longer than 64 beats", aw.len);
          errors++;
        end
        burst.addr  = longint'(aw.addr);
        burst.beats = int'(aw.len) + 1;
        aw_queue.push_back(burst);
        bursts_seen++;
        outstanding++;
        if (outstanding > PLACE_WRITES) begin
          $error("%0d bursts outstanding", outstanding);
          errors++;
        end
      end
      if (w_valid && w_ready) begin
        if (aw_queue.size() == 0) begin
          $error("W beat without an AW");
          errors++;
        end else begin
          longint base;
          base = aw_queue[0].addr + 64 * w_beat_in_burst;
          for (int lane = 0; lane < 64; lane++) begin
            if (w.strb[lane]) begin
              memory[base + lane] = w.data[8*lane+:8];
            end
          end
          if (w.last != (w_beat_in_burst == aw_queue[0].beats - 1)) begin
            $error("WLAST %0d at beat %0d of %0d", w.last, w_beat_in_burst, aw_queue[0].beats);
            errors++;
          end
          if (w_beat_in_burst == aw_queue[0].beats - 1) begin
            void'(aw_queue.pop_front());
            w_beat_in_burst <= 0;
            b_delay.push_back($urandom_range(0, 99) < 10 ? $urandom_range(50, 400) : $urandom_range(1, 20));
          end else begin
            w_beat_in_burst <= w_beat_in_burst + 1;
          end
        end
      end
    end
  end

  // B responses in order, each after its own delay
  always @(posedge i_clk) begin
    b_valid <= 1'b0;
    b_resp  <= AXI_OKAY;
    if (i_rst_n && b_delay.size() > 0) begin
      if (b_delay[0] <= 0) begin
        void'(b_delay.pop_front());
        b_valid <= 1'b1;
        b_sent++;
        outstanding--;
      end else begin
        b_delay[0]--;
      end
    end
  end

  // Events: expected stamps from an independent burst count
  stamped_event_t expect_events [$];
  int             events_seen;

  always @(posedge i_clk) begin
    event_ready <= ($urandom_range(0, 99) < 80);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && event_valid && event_ready) begin
      if (expect_events.size() == 0) begin
        $error("unexpected event %p", event_out);
        errors++;
      end else begin
        if (event_out !== expect_events[0]) begin
          $error("event %p, expected %p", event_out, expect_events[0]);
          errors++;
        end
        void'(expect_events.pop_front());
      end
      events_seen++;
    end
  end

  function automatic int bursts_of(longint addr, int length);
    if (length == 0) begin
      return 0;
    end
    return int'(((addr + length - 1) >> 12) - (addr >> 12)) + 1;
  endfunction

  // Item driver
  place_item_t items [$];

  // Inputs change at the falling edge and ready is sampled there, so the
  // transfer at the next rising edge is known without a race.
  task automatic drive_items();
    while (items.size() > 0) begin
      @(negedge i_clk);
      if ($urandom_range(0, 99) < 20) begin
        item_valid = 1'b0;
        continue;
      end
      item_valid = 1'b1;
      item       = items[0];
      #1;
      while (!item_ready) begin
        @(negedge i_clk);
        #1;
      end
      @(posedge i_clk);
      void'(items.pop_front());
    end
    @(negedge i_clk);
    item_valid = 1'b0;
  endtask

  // Packet generator: fills the buffer model as credits allow
  task automatic make_packets();
    int stamp;
    stamp = 0;
    for (int p = 0; p < PACKETS; p++) begin
      int          length;
      int          beats;
      logic        drop;
      longint      addr;
      place_item_t wr;
      place_item_t ev;
      int          event_count;
      case ($urandom_range(0, 5))
        0: length = 0;
        1: length = $urandom_range(1, 64);
        2: length = 4096;
        3: length = 64 * $urandom_range(1, 64);
        default: length = $urandom_range(1, 4096);
      endcase
      drop  = ($urandom_range(0, 99) < 15);
      addr  = REGION_BASE + longint'(p) * REGION_BYTES + $urandom_range(0, 4095);
      beats = (length + 63) / 64;
      while (credits < beats) begin
        @(posedge i_clk);
      end
      credits -= beats;
      alloc_total += beats;

      wr          = '0;
      wr.drop     = drop;
      wr.addr     = drop ? '0 : addr[ADDR_W-1:0];
      wr.length   = 13'(length);
      wr.buf_beat = RXBUF_BEAT_W'(alloc_beat);
      for (int i = 0; i < length; i++) begin
        logic [7:0] value;
        value = 8'($urandom());
        rx_buffer[((alloc_beat + i / 64) % BUF_BEATS) * 64 + i % 64] = value;
        if (!drop) begin
          expect_mem[addr + i] = value;
        end
      end
      alloc_beat = (alloc_beat + beats) % BUF_BEATS;
      if (!drop || length != 0) begin
        items.push_back(wr);
      end
      if (!drop) begin
        stamp += bursts_of(addr, length);
      end

      // One or two events after each packet
      event_count = $urandom_range(1, 2);
      for (int e = 0; e < event_count; e++) begin
        stamped_event_t expect_event;
        ev                      = '0;
        ev.is_event             = 1'b1;
        ev.event_data.kind      = (e == 0) ? EV_PROGRESS : EV_RECV_CQE;
        ev.event_data.qp        = QP_W'(p);
        ev.event_data.psn       = PSN_W'(p * 7 + e);
        ev.event_data.imm       = $urandom();
        ev.event_data.msg_length = $urandom();
        ev.event_data.status    = ST_OK;
        items.push_back(ev);
        expect_event.stamp      = 16'(stamp);
        expect_event.event_data = ev.event_data;
        expect_events.push_back(expect_event);
      end
      if (items.size() > 8) begin
        drive_items();
      end
    end
    drive_items();
  endtask

  initial begin
    errors          = 0;
    cycle           = 0;
    credits         = BUF_BEATS;
    alloc_beat      = 0;
    freed_total     = 0;
    alloc_total     = 0;
    bursts_seen     = 0;
    b_sent          = 0;
    outstanding     = 0;
    events_seen     = 0;
    cfg             = '0;
    item_valid      = 1'b0;
    item            = '0;
    i_rst_n         = 1'b0;
    repeat (5) @(posedge i_clk);
    if (item_ready !== 1'b0 || aw_valid !== 1'b0 || w_valid !== 1'b0 || event_valid !== 1'b0) begin
      $error("ready or valid high in reset");
      errors++;
    end
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    make_packets();

    // Drain
    while (!(idle && expect_events.size() == 0 && b_delay.size() == 0)) begin
      @(posedge i_clk);
    end
    repeat (5) @(posedge i_clk);

    // Byte-exact memory
    foreach (expect_mem[a]) begin
      if (!memory.exists(a)) begin
        $error("byte %h never written", a);
        errors++;
        break;
      end else if (memory[a] !== expect_mem[a]) begin
        $error("byte %h = %h, expected %h", a, memory[a], expect_mem[a]);
        errors++;
        break;
      end
    end
    foreach (memory[a]) begin
      if (!expect_mem.exists(a)) begin
        $error("byte %h written outside every packet", a);
        errors++;
        break;
      end
    end
    if (freed_total != alloc_total) begin
      $error("%0d beats freed, %0d allocated", freed_total, alloc_total);
      errors++;
    end
    if (b_sent != bursts_seen) begin
      $error("%0d B responses for %0d bursts", b_sent, bursts_seen);
      errors++;
    end
    $display("place: %0d packets, %0d bursts, %0d events, %0d bytes placed",
             PACKETS, bursts_seen, events_seen, expect_mem.num());
    if (errors == 0 && expect_mem.num() > 0 && events_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
