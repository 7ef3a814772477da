// Checks the bus-functional models against each other, without the design: frames go
// through the transmit MAC, the fabric and the receive MAC, and a small master exercises
// the memory model.
`timescale 1ps / 1ps
module tb_selftest;
  import tb_pkg::*;

  logic clk;
  logic rst_n;
  longint cycle;

  logic tx_tvalid;
  logic tx_tready;
  logic [DATA_W-1:0] tx_tdata;
  logic [KEEP_W-1:0] tx_tkeep;
  logic tx_tlast;
  logic [NUM_PRIO-1:0] xoff;

  logic rx_tvalid;
  logic [DATA_W-1:0] rx_tdata;
  logic [KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic rx_ecn;

  logic awvalid;
  logic awready;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [KEEP_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic rvalid;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  tb_frame sent[$];
  tb_frame received[$];
  tb_frame receiving;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_PS / 2.0) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400_000) begin
      $fatal(1, "watchdog: self-test still running after %0d cycles", cycle);
    end
  end

  tb_mac_tx #(
    .ENGINE(0)
  ) mac_tx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_tvalid(tx_tvalid),
    .o_tready(tx_tready),
    .i_tdata(tx_tdata),
    .i_tkeep(tx_tkeep),
    .i_tlast(tx_tlast),
    .o_xoff(xoff)
  );

  tb_mac_rx #(
    .ENGINE(1)
  ) mac_rx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .o_tvalid(rx_tvalid),
    .i_tready(rst_n),
    .o_tdata(rx_tdata),
    .o_tkeep(rx_tkeep),
    .o_tlast(rx_tlast),
    .o_tuser(rx_tuser),
    .o_ecn(rx_ecn)
  );

  tb_axi_mem #(
    .ENGINE(0)
  ) mem (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_master_rst_n(rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awid(2'd0),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(3'd6),
    .i_awburst(2'b01),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .o_bvalid(bvalid),
    .i_bready(1'b1),
    .o_bid(bid),
    .o_bresp(bresp),
    .i_arvalid(arvalid),
    .o_arready(arready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arsize(3'd6),
    .i_arburst(2'b01),
    .o_rvalid(rvalid),
    .i_rready(1'b1),
    .o_rid(rid),
    .o_rdata(rdata),
    .o_rresp(rresp),
    .o_rlast(rlast)
  );

  // Receive side of the engine: reassemble every frame
  always @(posedge clk) begin
    if (rst_n && rx_tvalid) begin
      if (receiving == null) begin
        receiving = new();
      end
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (rx_tkeep[lane]) begin
          receiving.data.push_back(rx_tdata[lane*8+:8]);
        end
      end
      if (rx_tlast) begin
        receiving.tuser = rx_tuser;
        receiving.ecn_pin = rx_ecn;
        received.push_back(receiving);
        receiving = null;
      end
    end
  end

  // Pins change on the falling edge, as in the firmware model
  localparam int READY_TX = 0;
  localparam int READY_AW = 1;
  localparam int READY_W = 2;
  localparam int READY_AR = 3;

  // Called on a falling edge after driving; returns on the falling edge after the handshake
  task automatic wait_ready(int channel);
    bit taken;
    do begin
      #1;
      case (channel)
        READY_TX: taken = tx_tready;
        READY_AW: taken = awready;
        READY_W: taken = wready;
        default: taken = arready;
      endcase
      @(posedge clk);
      @(negedge clk);
    end while (!taken);
  endtask

  // Transmit side of the engine: one frame, beats held until taken
  task automatic send_frame(tb_frame item);
    int beats = (item.len() + BEAT_BYTES - 1) / BEAT_BYTES;
    @(negedge clk);
    for (int beat = 0; beat < beats; beat++) begin
      bit [DATA_W-1:0] data = '0;
      bit [KEEP_W-1:0] keep = '0;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (beat * BEAT_BYTES + lane < item.len()) begin
          data[lane*8+:8] = item.data[beat*BEAT_BYTES+lane];
          keep[lane] = 1'b1;
        end
      end
      tx_tvalid = 1'b1;
      tx_tdata = data;
      tx_tkeep = keep;
      tx_tlast = beat == beats - 1;
      wait_ready(READY_TX);
    end
    tx_tvalid = 1'b0;
    tx_tlast = 1'b0;
  endtask

  task automatic send_batch(int count, tb_rng rng);
    tb_frame_builder builder = new();
    for (int i = 0; i < count; i++) begin
      bit ipv6 = rng.chance_pct(50);
      int payload = rng.chance_pct(30) ? 4096 : int'(rng.range(0, 4096));
      tb_frame item = builder.data_packet(ipv6, int'(rng.range(0, 7)), 16'hC101,
                                          payload == 0 ? OP_WRITE_ONLY_IMM : OP_WRITE_MIDDLE,
                                          int'(rng.range(0, 1)), 17, 24'(i), 48'h2_4000_0000,
                                          32'h31, 32'h10_0000, 0, payload, 64'(i + 1));
      sent.push_back(item);
      send_frame(item);
    end
  endtask

  task automatic wait_delivery();
    repeat (2000) @(posedge clk);
  endtask

  // Everything delivered matches what was sent, in order, apart from the drops
  function automatic void compare_streams(string phase, int expected_count, bit allow_marks);
    int at = 0;
    int matched = 0;
    tb_env::check(received.size() == expected_count,
                  $sformatf("%s: %0d frames delivered, expected %0d", phase, received.size(),
                            expected_count));
    foreach (received[r]) begin
      while (at < sent.size() && sent[at].psn() != received[r].psn()) begin
        at++;
      end
      if (at == sent.size()) begin
        break;
      end
      if (allow_marks) begin
        received[r].data[19] = sent[at].data[19];
        received[r].data[28] = sent[at].data[28];
        received[r].data[29] = sent[at].data[29];
      end
      if (received[r].data == sent[at].data) begin
        matched++;
      end
      at++;
    end
    tb_env::check(matched == received.size(),
                  $sformatf("%s: %0d of %0d delivered frames match", phase, matched, received.size()));
    sent.delete();
    received.delete();
  endfunction

  task automatic test_frames(tb_rng rng);
    tb_fabric fabric = tb_env::fabric;
    int dropped;

    // Clean wire, paced at 200 Gb/s
    send_batch(40, rng);
    wait_delivery();
    for (int i = 1; i < tb_env::frames[0][TB_DIR_TX].size(); i++) begin
      tb_frame earlier = tb_env::frames[0][TB_DIR_TX][i-1];
      tb_frame later = tb_env::frames[0][TB_DIR_TX][i];
      tb_env::check(later.t_start - earlier.t_start >=
                    realtime'((earlier.len() + WIRE_OVERHEAD_BYTES) * WIRE_PS_PER_BYTE),
                    $sformatf("frame %0d started %0t after the previous one", i,
                              later.t_start - earlier.t_start));
    end
    compare_streams("clean", 40, 0);

    // Random drops with transmit backpressure
    tb_env::mac[0].tx_ready_pct = 60;
    fabric.drop_ppm[0] = 300_000;
    dropped = fabric.dropped(0);
    send_batch(40, rng);
    wait_delivery();
    dropped = fabric.dropped(0) - dropped;
    tb_env::check(dropped > 0 && dropped < 40, $sformatf("%0d of 40 frames dropped", dropped));
    compare_streams("lossy", 40 - dropped, 0);
    fabric.drop_ppm[0] = 0;

    // Congestion marks keep the IPv4 header checksum valid
    fabric.ecn_ppm[0] = 1_000_000;
    send_batch(10, rng);
    wait_delivery();
    foreach (received[r]) begin
      tb_env::check(received[r].ip_ecn() == 2'b11 &&
                    (received[r].ipv6() || received[r].get16(28) == received[r].ipv4_checksum()),
                    $sformatf("marked frame %0d: ECN %0d", r, received[r].ip_ecn()));
    end
    compare_streams("marked", 10, 1);
    fabric.ecn_ppm[0] = 0;

    // A dead path drops every frame on it
    fabric.dead_path[1] = 1'b1;
    send_batch(20, rng);
    wait_delivery();
    foreach (received[r]) begin
      tb_env::check(received[r].path() == 0, "frame delivered on a dead path");
    end
    tb_env::check(received.size() > 0 && received.size() < 20,
                  $sformatf("%0d of 20 frames passed with path 1 dead", received.size()));
    sent.delete();
    received.delete();
    fabric.dead_path[1] = 1'b0;

    // One corrupted frame fails its CRC
    fabric.corrupt_next[0] = 1;
    send_batch(3, rng);
    wait_delivery();
    tb_env::check(received.size() == 3 && !received[0].crc_ok() && received[1].crc_ok(),
                  "corrupted frame not seen as a bad CRC");
    sent.delete();
    received.delete();
    tb_env::mac[0].tx_ready_pct = 100;
  endtask

  // Small master: random bursts written, read back and compared
  task automatic test_memory(tb_rng rng);
    tb_memory store = tb_env::mem[0];
    bit [ADDR_W-1:0] addresses[$];
    int lengths[$];
    bit [DATA_W-1:0] written[$];
    int mismatches = 0;
    int beat_at = 0;

    store.ready_pct = '{50, 50, 50};
    store.rvalid_pct = 70;
    store.bvalid_pct = 70;
    store.latency_mean_ns = 200;
    @(negedge clk);
    for (int burst = 0; burst < 20; burst++) begin
      bit [ADDR_W-1:0] address = 48'h1_0000_0000 + 48'(burst) * 48'h1000 + 48'(rng.range(0, 15) * 64);
      int length = int'(rng.range(1, 64 - int'(address[11:6])));
      addresses.push_back(address);
      lengths.push_back(length);
      awvalid = 1'b1;
      awaddr = address;
      awlen = 8'(length - 1);
      wait_ready(READY_AW);
      awvalid = 1'b0;
      for (int beat = 0; beat < length; beat++) begin
        bit [DATA_W-1:0] data;
        for (int word = 0; word < 16; word++) begin
          data[word*32+:32] = rng.next();
        end
        written.push_back(data);
        wvalid = 1'b1;
        wdata = data;
        wstrb = '1;
        wlast = beat == length - 1;
        wait_ready(READY_W);
      end
      wvalid = 1'b0;
    end
    repeat (1000) @(posedge clk);
    tb_env::check(store.writes_outstanding == 0, "write responses missing");

    foreach (addresses[burst]) begin
      @(negedge clk);
      arvalid = 1'b1;
      arid = 2'd1;
      araddr = addresses[burst];
      arlen = 8'(lengths[burst] - 1);
      wait_ready(READY_AR);
      arvalid = 1'b0;
      for (int beat = 0; beat < lengths[burst]; beat++) begin
        bit [DATA_W-1:0] data;
        bit [1:0] resp;
        bit last;
        bit taken;
        do begin
          @(negedge clk);
          taken = rvalid;
          data = rdata;
          resp = rresp;
          last = rlast;
          @(posedge clk);
        end while (!taken);
        if (data != written[beat_at] || resp != RESP_OKAY || last != (beat == lengths[burst] - 1)) begin
          mismatches++;
        end
        beat_at++;
      end
    end
    tb_env::check(mismatches == 0, $sformatf("%0d read beats differ from what was written", mismatches));

    // An error range answers SLVERR
    store.slverr_add_range(addresses[0], addresses[0] + 48'h3F, 1'b0);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addresses[0];
    arlen = 8'd0;
    wait_ready(READY_AR);
    arvalid = 1'b0;
    begin
      bit [1:0] resp;
      bit taken;
      do begin
        @(negedge clk);
        taken = rvalid;
        resp = rresp;
        @(posedge clk);
      end while (!taken);
      tb_env::check(resp == RESP_SLVERR, "error range answered OKAY");
    end
  endtask

  initial begin
    tb_rng rng;
    cycle = 0;
    rst_n = 1'b0;
    tx_tvalid = 1'b0;
    tx_tdata = '0;
    tx_tkeep = '0;
    tx_tlast = 1'b0;
    awvalid = 1'b0;
    awaddr = '0;
    awlen = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    tb_env::init();
    rng = new(tb_env::seed);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    test_frames(rng);
    test_memory(rng);
    tb_env::finish();
  end
endmodule
