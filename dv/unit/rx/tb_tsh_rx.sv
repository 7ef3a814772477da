// Receive parser test: frames built from the wire format (IPv4 and IPv6,
// data, probe, ACK, NAK), every drop cause, a full buffer, bursts that fit
// the buffer's lines, a full boundary FIFO and a full control queue. Payload is read back through
// the buffer read port and compared byte for byte.
module tb_tsh_rx;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int BUF_BEATS = 512;
  localparam int AHEAD_DEPTH = 8;
  localparam int WAIT_DESCS = 12;
  localparam int GOOD_FRAMES = 160;

  logic i_clk;
  logic i_rst_n;

  port_cfg_t   cfg;
  logic        rx_tvalid;
  logic        rx_tready;
  logic [DATA_W-1:0] rx_tdata;
  logic [KEEP_W-1:0] rx_tkeep;
  logic        rx_tlast;
  logic        rx_tuser;
  logic        rx_ecn;
  logic        ctrl_valid;
  logic        ctrl_ready;
  rx_ctrl_t    ctrl;
  logic        desc_valid;
  logic        desc_ready;
  rx_desc_t    desc;
  logic        buf_rd_valid;
  logic        buf_rd_ready;
  logic [RXBUF_BEAT_W-2:0] buf_rd_row;
  logic        buf_rd_data_valid;
  logic [2*DATA_W-1:0] buf_rd_data;
  logic [1:0]  buf_free_beats;
  cnt_vec_t    cnt;

  tsh_rx u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (cfg),
    .i_rx_tvalid        (rx_tvalid),
    .o_rx_tready        (rx_tready),
    .i_rx_tdata         (rx_tdata),
    .i_rx_tkeep         (rx_tkeep),
    .i_rx_tlast         (rx_tlast),
    .i_rx_tuser         (rx_tuser),
    .i_rx_ecn           (rx_ecn),
    .o_ctrl_valid       (ctrl_valid),
    .i_ctrl_ready       (ctrl_ready),
    .o_ctrl             (ctrl),
    .o_desc_valid       (desc_valid),
    .i_desc_ready       (desc_ready),
    .o_desc             (desc),
    .i_buf_rd_valid     (buf_rd_valid),
    .o_buf_rd_ready     (buf_rd_ready),
    .i_buf_rd_row       (buf_rd_row),
    .o_buf_rd_data_valid(buf_rd_data_valid),
    .o_buf_rd_data      (buf_rd_data),
    .i_buf_free_beats   (buf_free_beats),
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

  // Counters seen
  int cnt_seen [NUM_CNT];
  int cnt_expect [NUM_CNT];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CNT; c++) begin
        if (cnt[c] === 1'b1) begin
          cnt_seen[c]++;
        end
      end
    end
  end

  // Reference CRC-32, bit at a time
  function automatic logic [31:0] crc32(byte unsigned data[$], int from, int to);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = from; i < to; i++) begin
      c = c ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  typedef enum {
    DROP_NONE,
    DROP_MAC_ERR,
    DROP_HEADER,
    DROP_QP_RANGE,
    DROP_CRC,
    DROP_FULL,
    DROP_CTRL_FULL
  } drop_e;

  typedef struct {
    bit          ipv6;
    byte unsigned opcode;
    int          paylen;
    int          qp;
    int          psn;
    longint      raddr;
    int          rkey;
    int          msglen;
    int          imm;
    int          path;
    bit          ecn_echo;
    bit          ce;
    bit          mac_ecn;
    int          ack_psn;
    int          epsn;
    int          credit;
    byte unsigned syndrome;
    logic [BITMAP_W-1:0] bitmap;
  } frame_t;

  function automatic void put16(ref byte unsigned q[$], input int at, input int value);
    q[at]     = byte'(value >> 8);
    q[at + 1] = byte'(value);
  endfunction

  function automatic void put32(ref byte unsigned q[$], input int at, input longint value);
    for (int i = 0; i < 4; i++) begin
      q[at + i] = byte'(value >> (24 - 8 * i));
    end
  endfunction

  function automatic int th_offset(bit ipv6);
    return ipv6 ? 66 : 46;
  endfunction

  // Transport CRC over header and payload
  function automatic void seal(ref byte unsigned q[$], input bit ipv6);
    logic [31:0] crc;
    int          start;
    start = th_offset(ipv6);
    crc = crc32(q, start, q.size() - 4);
    for (int i = 0; i < 4; i++) begin
      q[q.size() - 4 + i] = byte'(crc >> (8 * i));
    end
  endfunction

  function automatic void ipv4_checksum(ref byte unsigned q[$]);
    int sum;
    q[28] = 0;
    q[29] = 0;
    sum = 0;
    for (int i = 18; i < 38; i += 2) begin
      sum += {q[i], q[i + 1]};
    end
    while (sum > 16'hFFFF) begin
      sum = (sum & 16'hFFFF) + (sum >> 16);
    end
    put16(q, 28, ~sum & 16'hFFFF);
  endfunction

  byte unsigned payload_of [$];

  function automatic void build(input frame_t f, output byte unsigned q[$]);
    int  th;
    int  body;
    int  total;
    bit  ack;
    ack  = (f.opcode == OP_ACK) || (f.opcode == OP_NAK);
    th   = th_offset(f.ipv6);
    body = ack ? 32 + 32 : 32 + f.paylen;
    total = th + body + 4;
    q = {};
    for (int i = 0; i < total; i++) begin
      q.push_back(8'h00);
    end
    for (int i = 0; i < 6; i++) begin
      q[i]     = byte'(cfg.src_mac >> (40 - 8 * i));
      q[6 + i] = byte'(8'h10 + i);
    end
    put16(q, 12, 16'h8100);
    put16(q, 14, 16'h6005);
    if (f.ipv6) begin
      put16(q, 16, 16'h86DD);
      q[18] = 8'h60 | 8'(8'h2A >> 4);
      q[19] = 8'((8'h28 | (f.ce ? 8'h03 : 8'h02)) << 4);
      put16(q, 22, total - 58);
      q[24] = 8'd17;
      q[25] = 8'd64;
      for (int i = 0; i < 16; i++) begin
        q[26 + i] = byte'(8'hA0 + i);
        q[42 + i] = byte'(cfg.src_ipv6 >> (120 - 8 * i));
      end
      put16(q, 58, 16'hC101);
      put16(q, 60, cfg.udp_dport);
      put16(q, 62, total - 58);
    end else begin
      put16(q, 16, 16'h0800);
      q[18] = 8'h45;
      q[19] = 8'h28 | (f.ce ? 8'h03 : 8'h02);
      put16(q, 20, total - 18);
      put16(q, 24, 16'h4000);
      q[26] = 8'd64;
      q[27] = 8'd17;
      put32(q, 30, 32'h0A00_0102);
      put32(q, 34, cfg.src_ipv4);
      put16(q, 38, 16'hC102);
      put16(q, 40, cfg.udp_dport);
      put16(q, 42, total - 38);
      ipv4_checksum(q);
    end
    q[th]     = f.opcode;
    q[th + 1] = byte'((f.path << 6) | (f.ecn_echo << 5) | 1);
    if (ack) begin
      put32(q, th + 4, f.qp);
      put32(q, th + 8, f.ack_psn);
      put32(q, th + 12, f.epsn);
      put32(q, th + 16, f.credit);
      q[th + 20] = f.syndrome;
      for (int i = 0; i < 32; i++) begin
        q[th + 32 + i] = f.bitmap[8*i+:8];
      end
    end else begin
      put16(q, th + 2, f.paylen);
      put32(q, th + 4, f.qp);
      put32(q, th + 8, f.psn);
      put32(q, th + 12, f.raddr >> 32);
      put32(q, th + 16, f.raddr);
      put32(q, th + 20, f.rkey);
      put32(q, th + 24, f.msglen);
      put32(q, th + 28, f.imm);
      for (int i = 0; i < f.paylen; i++) begin
        q[th + 32 + i] = payload_of[i];
      end
    end
    seal(q, f.ipv6);
  endfunction

  function automatic frame_t random_frame(int kind);
    frame_t f;
    f.ipv6     = $urandom_range(0, 1);
    f.qp       = $urandom_range(0, NUM_QP - 1);
    f.psn      = $urandom_range(0, (1 << PSN_W) - 1);
    f.raddr    = {$urandom(), $urandom()} & 64'h0000_FFFF_FFFF_FFFF;
    f.rkey     = $urandom();
    f.msglen   = $urandom();
    f.imm      = $urandom();
    f.path     = $urandom_range(0, 3);
    f.ecn_echo = $urandom_range(0, 1);
    f.ce       = ($urandom_range(0, 9) == 0);
    f.mac_ecn  = ($urandom_range(0, 9) == 0);
    f.ack_psn  = $urandom_range(0, (1 << PSN_W) - 1);
    f.epsn     = $urandom_range(0, (1 << PSN_W) - 1);
    f.credit   = $urandom_range(0, 65535);
    f.syndrome = $urandom_range(0, 4);
    for (int i = 0; i < BITMAP_W / 32; i++) begin
      f.bitmap[32*i+:32] = $urandom();
    end
    case (kind)
      0: begin
        f.opcode = OP_PROBE;
        f.paylen = 0;
      end
      1: begin
        f.opcode = ($urandom_range(0, 1) == 0) ? OP_ACK : OP_NAK;
        f.paylen = 0;
      end
      default: begin
        f.opcode = $urandom_range(0, 5);
        case ($urandom_range(0, 4))
          0: f.paylen = 4096;
          1: f.paylen = $urandom_range(0, 64);
          2: f.paylen = 64 * $urandom_range(1, 64);
          default: f.paylen = $urandom_range(1, 4096);
        endcase
      end
    endcase
    payload_of = {};
    for (int i = 0; i < f.paylen; i++) begin
      payload_of.push_back(8'($urandom()));
    end
    return f;
  endfunction

  // Expectations
  typedef struct {
    rx_desc_t     desc;
    byte unsigned payload [$];
  } expect_desc_t;

  expect_desc_t expect_descs [$];
  rx_ctrl_t     expect_ctrls [$];
  int           model_ptr;
  int           model_free;
  int           desc_waiting;
  int           ctrl_waiting;

  // Lines of the buffer by the specification: a frame takes one line per 64
  // bytes of payload, and one more for its parse result unless it finds one
  // of the AHEAD_DEPTH queue places free. The parser reads each parse result
  // line once the frame is among the first AHEAD_DEPTH waiting, and frees it
  // once every payload line before it has been freed.
  typedef struct {
    int need;
    bit slot;
  } held_t;

  held_t        held_frames [$];
  int           pops;
  int           credited;
  longint       owed_before;
  bit           last_in_line;

  function automatic int beats_of(int paylen);
    return (paylen + 63) / 64;
  endfunction

  // Expected outcome of a well-formed frame at the time it is judged
  function automatic void expect_good(frame_t f);
    bit ack;
    ack = (f.opcode == OP_ACK) || (f.opcode == OP_NAK);
    if (ack) begin
      rx_ctrl_t c;
      if (ctrl_waiting >= CTRL_FIFO_DEPTH) begin
        cnt_expect[CNT_RX_CTRL_DROP]++;
        return;
      end
      c.qp           = QP_W'(f.qp);
      c.opcode       = opcode_e'(f.opcode);
      c.syndrome     = syndrome_e'(f.syndrome);
      c.path_idx     = PATH_W'(f.path);
      c.ecn_echo     = f.ecn_echo;
      c.ack_psn      = PSN_W'(f.ack_psn);
      c.epsn         = PSN_W'(f.epsn);
      c.credit_limit = 16'(f.credit);
      c.bitmap       = f.bitmap;
      expect_ctrls.push_back(c);
      ctrl_waiting++;
    end else begin
      expect_desc_t e;
      int           need;
      bit           slot;
      need = beats_of(f.paylen);
      slot = (expect_descs.size() < AHEAD_DEPTH);
      last_in_line = !slot;
      if (need + !slot > model_free) begin
        cnt_expect[CNT_RX_DROP_FULL]++;
        return;
      end
      e.desc.qp          = QP_W'(f.qp);
      e.desc.opcode      = opcode_e'(f.opcode);
      e.desc.path_idx    = PATH_W'(f.path);
      e.desc.ecn         = f.ce || f.mac_ecn;
      e.desc.psn         = PSN_W'(f.psn);
      e.desc.remote_addr = 64'(f.raddr);
      e.desc.rkey        = f.rkey;
      e.desc.msg_length  = f.msglen;
      e.desc.imm         = f.imm;
      e.desc.length      = 13'(f.paylen);
      e.desc.buf_beat    = RXBUF_BEAT_W'(model_ptr + !slot);
      e.payload          = payload_of;
      expect_descs.push_back(e);
      held_frames.push_back('{need: need, slot: slot});
      model_ptr  = (model_ptr + need + !slot) % BUF_BEATS;
      model_free -= need + !slot;
      desc_waiting++;
      if (e.desc.ecn) begin
        cnt_expect[CNT_RX_ECN]++;
      end
    end
  endfunction

  // MAC driver: inputs change at the falling edge. A frame sent straight
  // after another follows it back to back; otherwise the bus goes idle.
  bit     sending;
  bit     deciding;
  longint quiet_until;
  longint line_read_by;

  always @(negedge i_clk) begin
    if (!sending) begin
      rx_tvalid = 1'b0;
      rx_tlast  = 1'b0;
      rx_tuser  = 1'b0;
      rx_ecn    = 1'b0;
    end
  end

  task automatic send(byte unsigned q[$], bit user, bit mac_ecn, int gap_percent);
    int beats;
    sending = 1'b1;
    beats = (q.size() + 63) / 64;
    for (int b = 0; b < beats; b++) begin
      @(negedge i_clk);
      while ($urandom_range(0, 99) < gap_percent) begin
        rx_tvalid = 1'b0;
        @(negedge i_clk);
      end
      for (int lane = 0; lane < 64; lane++) begin
        int i;
        i = 64 * b + lane;
        rx_tdata[8*lane+:8] = (i < q.size()) ? q[i] : 8'($urandom());
        rx_tkeep[lane]      = (i < q.size());
      end
      rx_tvalid = 1'b1;
      rx_tlast  = (b == beats - 1);
      if (b == 1 || beats == 1) begin
        quiet_until = cycle + 10;
        deciding    = 1'b0;
      end
      rx_tuser  = (b == beats - 1) && user;
      rx_ecn    = (b == beats - 1) && mac_ecn;
      if (!rx_tready && i_rst_n) begin
        $error("tready low out of reset");
        errors++;
      end
      @(posedge i_clk);
    end
    sending = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  // Consumers
  bit consume_desc;
  bit consume_ctrl;
  int descs_checked;
  int ctrls_checked;
  int free_pending;
  int freed_total;
  bit defer_frees;
  int deferred;

  always @(posedge i_clk) begin
    ctrl_ready <= consume_ctrl && ($urandom_range(0, 99) < 70);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && ctrl_valid && ctrl_ready) begin
      if (expect_ctrls.size() == 0) begin
        $error("unexpected control frame qp %0d", ctrl.qp);
        errors++;
      end else begin
        if (ctrl !== expect_ctrls[0]) begin
          $error("control %p, expected %p", ctrl, expect_ctrls[0]);
          errors++;
        end
        void'(expect_ctrls.pop_front());
      end
      ctrl_waiting--;
      ctrls_checked++;
    end
  end

  always @(posedge i_clk) begin
    while (i_rst_n && held_frames.size() > 0
           && (held_frames[0].slot || (credited < pops + AHEAD_DEPTH && owed_before <= freed_total))) begin
      if (!held_frames[0].slot) begin
        model_free++;
      end
      owed_before += held_frames.pop_front().need;
      credited++;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_free_beats <= '0;
    end else if (free_pending >= 2) begin
      buf_free_beats <= 2'd2;
      free_pending   -= 2;
      freed_total    += 2;
    end else begin
      buf_free_beats <= 2'(free_pending);
      freed_total    += free_pending;
      free_pending   = 0;
    end
  end

  // Requests change at the falling edge, where ready is sampled
  task automatic read_row(int row, output logic [2*DATA_W-1:0] data);
    @(negedge i_clk);
    buf_rd_valid = 1'b1;
    buf_rd_row   = (RXBUF_BEAT_W - 1)'(row);
    #1;
    while (!buf_rd_ready) begin
      @(negedge i_clk);
      #1;
    end
    @(posedge i_clk);
    @(negedge i_clk);
    buf_rd_valid = 1'b0;
    if (!buf_rd_data_valid) begin
      $error("no read data a cycle after the request");
      errors++;
    end
    data = buf_rd_data;
  endtask

  task automatic consumer();
    forever begin
      @(negedge i_clk);
      desc_ready = 1'b0;
      // No pop between the model's choice of a queue place and the parser's
      if (!consume_desc || !desc_valid || deciding || cycle < quiet_until || $urandom_range(0, 99) < 20) begin
        continue;
      end
      begin
        rx_desc_t got;
        got = desc;
        desc_ready = 1'b1;
        pops++;
        @(posedge i_clk);
        @(negedge i_clk);
        desc_ready = 1'b0;
        if (expect_descs.size() == 0) begin
          $error("unexpected descriptor %p", got);
          errors++;
        end else begin
          expect_desc_t e;
          int           need;
          e    = expect_descs.pop_front();
          need = beats_of(int'(e.desc.length));
          if (got !== e.desc) begin
            $error("descriptor %p, expected %p", got, e.desc);
            errors++;
          end
          for (int beat = 0; beat < need; beat += 1) begin
            logic [2*DATA_W-1:0] row_data;
            int                  abs_beat;
            abs_beat = (int'(e.desc.buf_beat) + beat) % BUF_BEATS;
            read_row(abs_beat / 2, row_data);
            for (int lane = 0; lane < 64 && 64 * beat + lane < e.payload.size(); lane++) begin
              byte unsigned got_byte;
              got_byte = row_data[512 * (abs_beat % 2) + 8 * lane+:8];
              if (got_byte !== e.payload[64 * beat + lane]) begin
                $error("qp %0d psn %0d payload byte %0d = %h, expected %h", e.desc.qp, e.desc.psn,
                       64 * beat + lane, got_byte, e.payload[64 * beat + lane]);
                errors++;
                break;
              end
            end
          end
          if (defer_frees) begin
            deferred += need;
          end else begin
            free_pending += need;
            model_free   += need;
          end
        end
        desc_waiting--;
        descs_checked++;
      end
    end
  endtask

  // Waits until the model has room for any frame, so no drop is for space
  task automatic wait_room();
    while (model_free - free_pending < 2 * 65 || desc_waiting > WAIT_DESCS || ctrl_waiting > CTRL_FIFO_DEPTH - 3) begin
      @(posedge i_clk);
    end
  endtask

  task automatic settle();
    idle(12);
  endtask

  // The consumer pops a descriptor before it reads the rows, so we also wait for
  // desc_waiting, which falls only after the last row is read.
  task automatic drain();
    while (expect_descs.size() > 0 || expect_ctrls.size() > 0 || desc_waiting > 0 || free_pending > 0) begin
      @(posedge i_clk);
    end
    settle();
  endtask

  // One frame with one drop cause
  task automatic send_bad(int cause_pick);
    frame_t       f;
    byte unsigned q[$];
    bit           user;
    int           th;
    f    = random_frame(2 + $urandom_range(0, 3));
    user = 1'b0;
    build(f, q);
    th = th_offset(f.ipv6);
    case (cause_pick)
      0: begin
        user = 1'b1;
        cnt_expect[CNT_RX_DROP_MAC_ERR]++;
      end
      1: begin
        q[2] ^= 8'h01;
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      2: begin
        q[12] = 8'h88;
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      3: begin
        q[17] = 8'h01;
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      4: begin
        if (f.ipv6) begin
          q[18] = 8'h40;
        end else begin
          q[18] = 8'h46;
          ipv4_checksum(q);
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      5: begin
        if (f.ipv6) begin
          q[24] = 8'd6;
        end else begin
          q[27] = 8'd6;
          ipv4_checksum(q);
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      6: begin
        if (f.ipv6) begin
          q[57] ^= 8'h01;
        end else begin
          q[37] ^= 8'h01;
          ipv4_checksum(q);
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      7: begin
        if (f.ipv6) begin
          q[23] ^= 8'h04;
        end else begin
          q[21] ^= 8'h04;
          ipv4_checksum(q);
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      8: begin
        if (f.ipv6) begin
          q[61] ^= 8'h01;
        end else begin
          q[41] ^= 8'h01;
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      9: begin
        if (f.ipv6) begin
          q[63] ^= 8'h08;
        end else begin
          q[43] ^= 8'h08;
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      10: begin
        q[th + 1] = (q[th + 1] & 8'hF0) | 8'h02;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      11: begin
        q[th] = 8'h07;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      12: begin
        q[th + 3] ^= 8'h01;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      13: begin
        q[th + 6] = 8'h04;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_QP_RANGE]++;
      end
      14: begin
        q[q.size() - 1] ^= 8'h40;
        cnt_expect[CNT_RX_DROP_CRC]++;
      end
      15: begin
        q[th + 31 + $urandom_range(1, q.size() - th - 36)] ^= 8'h01;
        cnt_expect[CNT_RX_DROP_CRC]++;
      end
      16: begin
        q[29] ^= 8'h01;
        if (f.ipv6) begin
          cnt_expect[CNT_RX_DROP_HEADER]++;
          q[29] ^= 8'h01;
          q[24] = 8'd0;
        end else begin
          cnt_expect[CNT_RX_DROP_HEADER]++;
        end
      end
      17: begin
        // Truncated frame: lengths no longer match
        repeat ($urandom_range(1, 20)) void'(q.pop_back());
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      19: begin
        // An ACK opcode on a data-sized frame: every length agrees except the ACK's own
        while (f.paylen == 32) begin
          f = random_frame(2);
        end
        build(f, q);
        q[th] = OP_ACK;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      20: begin
        // A probe carrying payload
        while (f.paylen == 0) begin
          f = random_frame(2);
        end
        build(f, q);
        q[th] = OP_PROBE;
        seal(q, f.ipv6);
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      18: begin
        // Runt
        q = {};
        repeat ($urandom_range(20, 64)) q.push_back(8'($urandom()));
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
      default: begin
        // Fragment
        if (f.ipv6) begin
          q[24] = 8'd0;
        end else begin
          q[24] = 8'h20;
          ipv4_checksum(q);
        end
        cnt_expect[CNT_RX_DROP_HEADER]++;
      end
    endcase
    cnt_expect[CNT_RX_FRAMES]++;
    send(q, user, 1'b0, 5);
    // A frame that reserved space holds it until its verdict, so the next
    // frame starts a cycle later to find the model's count of free places.
    idle(1);
  endtask

  // A burst sent back to back while nothing is consumed. Its lines fit the
  // empty buffer, so the specification allows no drop.
  task automatic burst_no_drop(string name, int frames, int paylen, bit one_qp);
    int lines;
    int dropped;
    drain();
    consume_desc = 1'b0;
    settle();
    lines   = frames * (beats_of(paylen) + 1);
    dropped = cnt_seen[CNT_RX_DROP_FULL];
    if (lines > BUF_BEATS) begin
      $error("%s: %0d lines do not fit the buffer", name, lines);
      errors++;
    end
    for (int n = 0; n < frames; n++) begin
      frame_t       f;
      byte unsigned q[$];
      f          = random_frame(2);
      f.ipv6     = 1'b0;
      f.opcode   = OP_WRITE_ONLY;
      f.paylen   = paylen;
      f.qp       = one_qp ? 17 : n;
      f.psn      = one_qp ? 32'h200 : f.psn;
      payload_of = {};
      for (int i = 0; i < paylen; i++) begin
        payload_of.push_back(8'($urandom()));
      end
      build(f, q);
      cnt_expect[CNT_RX_FRAMES]++;
      expect_good(f);
      send(q, 1'b0, f.mac_ecn, 0);
    end
    settle();
    if (cnt_seen[CNT_RX_DROP_FULL] != dropped) begin
      $error("%s: %0d frames of %0d bytes took %0d lines and %0d were dropped", name, frames,
             82 + paylen, lines, cnt_seen[CNT_RX_DROP_FULL] - dropped);
      errors++;
    end
    consume_desc = 1'b1;
    drain();
  endtask

  // The queue places are taken first, so the frames behind them keep their
  // parse results in lines. They are then consumed but their payload lines
  // are not freed, so the parser holds one boundary for each until its
  // boundary FIFO is full.
  task automatic boundary_full();
    bit full_seen;
    drain();
    consume_desc = 1'b0;
    defer_frees  = 1'b1;
    full_seen    = 1'b0;
    settle();
    for (int n = 0; n < AHEAD_DEPTH + 40; n++) begin
      frame_t       f;
      byte unsigned q[$];
      f          = random_frame(2);
      f.opcode   = OP_WRITE_MIDDLE;
      f.paylen   = $urandom_range(1, 128);
      payload_of = {};
      for (int i = 0; i < f.paylen; i++) begin
        payload_of.push_back(8'($urandom()));
      end
      build(f, q);
      cnt_expect[CNT_RX_FRAMES]++;
      expect_good(f);
      send(q, 1'b0, f.mac_ecn, 0);
    end
    settle();
    consume_desc = 1'b1;
    repeat (3000) begin
      @(posedge i_clk);
      full_seen |= !u_dut.bound_push_ready;
    end
    if (!full_seen || expect_descs.size() == 0) begin
      $error("boundary FIFO never full (%0d descriptors waiting)", expect_descs.size());
      errors++;
    end
    defer_frees  = 1'b0;
    free_pending += deferred;
    model_free   += deferred;
    deferred     = 0;
    drain();
  endtask

  task automatic send_good(int kind, int gap_percent);
    frame_t       f;
    byte unsigned q[$];
    f = random_frame(kind);
    build(f, q);
    cnt_expect[CNT_RX_FRAMES]++;
    // The choice waits for a pop in progress to reach the model, and for a
    // parse result just put in a line to be read into the queue, because a
    // place is free only when no earlier parse result waits in a line.
    deciding = 1'b1;
    #1;
    while (desc_ready) begin
      @(negedge i_clk);
      #1;
    end
    while (cycle < line_read_by && expect_descs.size() < AHEAD_DEPTH) begin
      @(posedge i_clk);
    end
    last_in_line = 1'b0;
    expect_good(f);
    send(q, 1'b0, f.mac_ecn, gap_percent);
    if (last_in_line) begin
      line_read_by = cycle + 12;
    end
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    model_ptr     = 0;
    model_free    = BUF_BEATS;
    desc_waiting  = 0;
    ctrl_waiting  = 0;
    descs_checked = 0;
    ctrls_checked = 0;
    pops          = 0;
    credited      = 0;
    owed_before   = 0;
    free_pending  = 0;
    freed_total   = 0;
    defer_frees   = 1'b0;
    deferred      = 0;
    consume_desc  = 1'b1;
    consume_ctrl  = 1'b1;
    sending       = 1'b0;
    deciding      = 1'b0;
    quiet_until   = 0;
    line_read_by  = 0;
    last_in_line  = 1'b0;
    for (int c = 0; c < NUM_CNT; c++) begin
      cnt_seen[c]   = 0;
      cnt_expect[c] = 0;
    end
    cfg           = '0;
    cfg.src_mac   = 48'h02_54_53_48_00_01;
    cfg.src_ipv4  = 32'h0A00_0201;
    cfg.src_ipv6  = 128'hFD00_0000_0000_0000_0000_0000_0000_0201;
    cfg.udp_dport = 16'h4C54;
    rx_tvalid     = 1'b0;
    rx_tdata      = '0;
    rx_tkeep      = '0;
    rx_tlast      = 1'b0;
    rx_tuser      = 1'b0;
    rx_ecn        = 1'b0;
    desc_ready    = 1'b0;
    buf_rd_valid  = 1'b0;
    buf_rd_row    = '0;
    i_rst_n       = 1'b0;
    repeat (4) @(posedge i_clk);
    if (rx_tready !== 1'b0 || desc_valid !== 1'b0 || ctrl_valid !== 1'b0 || buf_rd_ready !== 1'b0) begin
      $error("ready or valid high in reset");
      errors++;
    end
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    @(posedge i_clk);

    fork
      consumer();
    join_none

    // Good frames of every kind, back to back and with gaps
    for (int n = 0; n < GOOD_FRAMES; n++) begin
      int kind;
      wait_room();
      kind = $urandom_range(0, 9);
      send_good((kind == 0) ? 0 : ((kind == 1) ? 1 : 2), (n % 3 == 0) ? 20 : 0);
    end

    // Every drop cause, each between good frames
    for (int round = 0; round < 3; round++) begin
      for (int cause = 0; cause < 22; cause++) begin
        wait_room();
        send_bad(cause);
        if ($urandom_range(0, 1) == 1) begin
          wait_room();
          send_good($urandom_range(0, 2), 0);
        end
      end
    end

    // Full buffer: nothing is consumed while 4 KB frames arrive
    drain();
    consume_desc = 1'b0;
    settle();
    for (int n = 0; n < 24; n++) begin
      frame_t       f;
      byte unsigned q[$];
      f = random_frame(2);
      f.opcode = OP_WRITE_MIDDLE;
      f.paylen = (n < 6) ? 4096 : $urandom_range(1, 4096);
      payload_of = {};
      for (int i = 0; i < f.paylen; i++) begin
        payload_of.push_back(8'($urandom()));
      end
      build(f, q);
      cnt_expect[CNT_RX_FRAMES]++;
      expect_good(f);
      send(q, 1'b0, f.mac_ecn, 0);
      settle();
    end

    // Probes take a line each, so they find none free
    for (int n = 0; n < 20; n++) begin
      send_good(0, 0);
      settle();
    end

    // Full control queue
    consume_ctrl = 1'b0;
    settle();
    for (int n = 0; n < CTRL_FIFO_DEPTH + 3; n++) begin
      send_good(1, 0);
      settle();
    end

    // Drain and check
    consume_desc = 1'b1;
    consume_ctrl = 1'b1;
    for (int n = 0; n < 20; n++) begin
      wait_room();
      send_good($urandom_range(0, 2), 0);
    end
    drain();

    // Bursts that fit the buffer's lines: duplicates of one 103-byte write,
    // 98-byte writes, 482-byte writes that take every line, and one 16-byte
    // write for each of 29 QPs
    burst_no_drop("duplicates", 32, 21, 1'b1);
    burst_no_drop("small 64", 64, 16, 1'b0);
    burst_no_drop("small 128", 128, 16, 1'b0);
    burst_no_drop("full lines", 64, 400, 1'b0);
    burst_no_drop("29 QPs", 29, 16, 1'b0);
    boundary_full();

    // Reset in the middle of a frame, then frames from the first ready cycle
    begin
      frame_t       f;
      byte unsigned q[$];
      f = random_frame(2);
      f.paylen = 2048;
      payload_of = {};
      for (int i = 0; i < f.paylen; i++) begin
        payload_of.push_back(8'($urandom()));
      end
      build(f, q);
      q = q[0:64 * 9 - 1];
      fork
        send(q, 1'b0, 1'b0, 0);
      join_none
      repeat (6) @(posedge i_clk);
      @(negedge i_clk);
      i_rst_n = 1'b0;
      repeat (3) @(posedge i_clk);
      @(negedge i_clk);
      if (rx_tready !== 1'b0 || desc_valid !== 1'b0 || ctrl_valid !== 1'b0 || buf_rd_ready !== 1'b0) begin
        $error("ready or valid high in reset");
        errors++;
      end
      wait (!sending);
      i_rst_n     = 1'b1;
      model_ptr   = 0;
      model_free  = BUF_BEATS;
      held_frames = {};
      pops        = 0;
      credited    = 0;
      owed_before = freed_total;
      @(negedge i_clk);
      while (!rx_tready) begin
        @(negedge i_clk);
      end
      for (int n = 0; n < 12; n++) begin
        send_good($urandom_range(0, 2), 0);
      end
      drain();
    end

    for (int c = 0; c < NUM_CNT; c++) begin
      if (cnt_seen[c] != cnt_expect[c]) begin
        $error("counter %s: %0d pulses, expected %0d", counter_e'(c), cnt_seen[c], cnt_expect[c]);
        errors++;
      end
    end
    if (cnt_expect[CNT_RX_DROP_FULL] < 10 || cnt_expect[CNT_RX_CTRL_DROP] != 3) begin
      $error("the full cases did not happen (%0d full, %0d control)",
             cnt_expect[CNT_RX_DROP_FULL], cnt_expect[CNT_RX_CTRL_DROP]);
      errors++;
    end
    $display("rx: %0d frames, %0d descriptors and %0d control frames checked, %0d beats freed",
             cnt_seen[CNT_RX_FRAMES], descs_checked, ctrls_checked, freed_total);
    if (errors == 0 && descs_checked > GOOD_FRAMES / 2) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
