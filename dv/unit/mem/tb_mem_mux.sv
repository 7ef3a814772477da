// Memory port test: random traffic from the five clients against a memory
// model with random latency, backpressure and SLVERR, and a reset in traffic.
module tb_mem_mux;
  import tsh_pkg::*;

  localparam int READERS = 2;
  localparam int WRITERS = 3;
  localparam int RUN_CYCLES = 20000;
  localparam int RESET_AT = 9000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int MAX_LATENCY = 2000;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int len;
  } burst_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int checks;
  bit run;

  // Client side
  logic [READERS-1:0] ar_valid;
  logic [READERS-1:0] ar_ready;
  mem_a_t ar [READERS];
  logic [READERS-1:0] r_valid;
  logic [READERS-1:0] r_ready;
  mem_r_t r [READERS];
  logic [WRITERS-1:0] aw_valid;
  logic [WRITERS-1:0] aw_ready;
  mem_a_t aw [WRITERS];
  logic [WRITERS-1:0] w_valid;
  logic [WRITERS-1:0] w_ready;
  mem_w_t w [WRITERS];
  logic [WRITERS-1:0] b_valid;
  logic [1:0] b_resp [WRITERS];

  // Memory side
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [KEEP_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic idle;

  tsh_mem_mux dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_wqe_ar_valid(ar_valid[0]),
    .o_wqe_ar_ready(ar_ready[0]),
    .i_wqe_ar(ar[0]),
    .o_wqe_r_valid(r_valid[0]),
    .i_wqe_r_ready(r_ready[0]),
    .o_wqe_r(r[0]),
    .i_pay_ar_valid(ar_valid[1]),
    .o_pay_ar_ready(ar_ready[1]),
    .i_pay_ar(ar[1]),
    .o_pay_r_valid(r_valid[1]),
    .i_pay_r_ready(r_ready[1]),
    .o_pay_r(r[1]),
    .i_place_aw_valid(aw_valid[0]),
    .o_place_aw_ready(aw_ready[0]),
    .i_place_aw(aw[0]),
    .i_place_w_valid(w_valid[0]),
    .o_place_w_ready(w_ready[0]),
    .i_place_w(w[0]),
    .o_place_b_valid(b_valid[0]),
    .o_place_b_resp(b_resp[0]),
    .i_cqe_aw_valid(aw_valid[1]),
    .o_cqe_aw_ready(aw_ready[1]),
    .i_cqe_aw(aw[1]),
    .i_cqe_w_valid(w_valid[1]),
    .o_cqe_w_ready(w_ready[1]),
    .i_cqe_w(w[1]),
    .o_cqe_b_valid(b_valid[1]),
    .o_cqe_b_resp(b_resp[1]),
    .i_msi_aw_valid(aw_valid[2]),
    .o_msi_aw_ready(aw_ready[2]),
    .i_msi_aw(aw[2]),
    .i_msi_w_valid(w_valid[2]),
    .o_msi_w_ready(w_ready[2]),
    .i_msi_w(w[2]),
    .o_msi_b_valid(b_valid[2]),
    .o_msi_b_resp(b_resp[2]),
    .o_mem_awvalid(awvalid),
    .i_mem_awready(awready),
    .o_mem_awid(awid),
    .o_mem_awaddr(awaddr),
    .o_mem_awlen(awlen),
    .o_mem_awsize(awsize),
    .o_mem_awburst(awburst),
    .o_mem_wvalid(wvalid),
    .i_mem_wready(wready),
    .o_mem_wdata(wdata),
    .o_mem_wstrb(wstrb),
    .o_mem_wlast(wlast),
    .i_mem_bvalid(bvalid),
    .o_mem_bready(bready),
    .i_mem_bid(bid),
    .i_mem_bresp(bresp),
    .o_mem_arvalid(arvalid),
    .i_mem_arready(arready),
    .o_mem_arid(arid),
    .o_mem_araddr(araddr),
    .o_mem_arlen(arlen),
    .o_mem_arsize(arsize),
    .o_mem_arburst(arburst),
    .i_mem_rvalid(rvalid),
    .o_mem_rready(rready),
    .i_mem_rid(rid),
    .i_mem_rdata(rdata),
    .i_mem_rresp(rresp),
    .i_mem_rlast(rlast),
    .o_idle(idle)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Contents the memory returns and expects, a function of the address
  function automatic logic [DATA_W-1:0] beat_data(input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[i*32+:32] = (addr[37:6] * 32'h9E3779B1) ^ (32'(i) * 32'h7F4A7C15) ^ {22'd0, addr[47:38]};
    end
    return data;
  endfunction

  function automatic logic [KEEP_W-1:0] beat_strb(input logic [ADDR_W-1:0] addr);
    return {addr[21:6], addr[13:6] * 8'd37, addr[29:6] ^ 24'hA5C3F0, addr[21:6] * 16'd19};
  endfunction

  function automatic logic [1:0] burst_resp(input logic [ADDR_W-1:0] addr);
    return (addr[11:6] == 6'h2A) ? AXI_SLVERR : AXI_OKAY;
  endfunction

  function automatic logic [ADDR_W-1:0] beat_addr(input logic [ADDR_W-1:0] addr, input int beat);
    return addr + ADDR_W'(beat * 64);
  endfunction

  // Memory model
  burst_t mem_reads [READERS][$];
  int mem_read_beat [READERS];
  burst_t mem_writes [$];
  int mem_write_beat;
  longint mem_b_due [$];
  bit r_taken;
  logic [1:0] mem_b_resp [$];

  always @(negedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      arready <= ($urandom_range(0, 9) < 7);
      awready <= ($urandom_range(0, 9) < 7);
      wready <= ($urandom_range(0, 9) < 8);

      // Read data: any ID with a burst open, beats of different IDs interleave
      if (!rvalid || r_taken) begin
        int pick;
        pick = -1;
        if ($urandom_range(0, 9) < 8) begin
          int first;
          first = $urandom_range(0, READERS - 1);
          for (int k = 0; k < READERS; k++) begin
            int id;
            id = (first + k) % READERS;
            if (pick < 0 && mem_reads[id].size() != 0) pick = id;
          end
        end
        if (pick >= 0) begin
          burst_t burst;
          burst = mem_reads[pick][0];
          rvalid <= 1'b1;
          rid <= (pick == 0) ? ARID_WQE : ARID_PAYLOAD;
          rdata <= beat_data(beat_addr(burst.addr, mem_read_beat[pick]));
          rresp <= burst_resp(burst.addr);
          rlast <= (mem_read_beat[pick] == burst.len);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Write responses after a random delay, in order
      bvalid <= 1'b0;
      if (mem_b_due.size() != 0 && mem_b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bid <= AWID_ALL;
        bresp <= mem_b_resp[0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < READERS; id++) begin
        mem_reads[id].delete();
        mem_read_beat[id] = 0;
      end
      mem_writes.delete();
      mem_write_beat = 0;
      mem_b_due.delete();
      mem_b_resp.delete();
      r_taken = 1'b0;
    end else begin
      r_taken = rvalid && rready;
      if (arvalid && arready) begin
        burst_t burst;
        checks++;
        if (arsize != 3'd6 || arburst != 2'b01) fail("read size or burst type wrong");
        if (arid != ARID_WQE && arid != ARID_PAYLOAD) fail("unknown ARID");
        burst.addr = araddr;
        burst.len = int'(arlen);
        mem_reads[(arid == ARID_WQE) ? 0 : 1].push_back(burst);
      end

      if (rvalid && rready) begin
        int id;
        id = (rid == ARID_WQE) ? 0 : 1;
        if (rlast) begin
          void'(mem_reads[id].pop_front());
          mem_read_beat[id] = 0;
        end else begin
          mem_read_beat[id]++;
        end
      end

      if (awvalid && awready) begin
        burst_t burst;
        checks++;
        if (awsize != 3'd6 || awburst != 2'b01 || awid != AWID_ALL) fail("write size, burst type or ID wrong");
        burst.addr = awaddr;
        burst.len = int'(awlen);
        mem_writes.push_back(burst);
      end

      // W beats must follow their address, in address order
      if (wvalid && wready) begin
        checks++;
        if (mem_writes.size() == 0) begin
          fail("W beat with no open write address");
        end else begin
          burst_t burst;
          logic [ADDR_W-1:0] addr;
          burst = mem_writes[0];
          addr = beat_addr(burst.addr, mem_write_beat);
          if (wdata !== beat_data(addr) || wstrb !== beat_strb(addr)) begin
            fail($sformatf("W beat %0d of burst at %h carries another burst's data", mem_write_beat, burst.addr));
          end
          if (wlast !== (mem_write_beat == burst.len)) begin
            fail("WLAST does not match the burst length");
          end
          if (wlast) begin
            void'(mem_writes.pop_front());
            mem_write_beat = 0;
            mem_b_due.push_back(cycle + longint'($urandom_range(1, 20)));
            mem_b_resp.push_back(burst_resp(burst.addr));
          end else begin
            mem_write_beat++;
          end
        end
      end

      if (bvalid) begin
        if (!bready) fail("BREADY low");
        void'(mem_b_due.pop_front());
        void'(mem_b_resp.pop_front());
      end
    end
  end

  // Readers: issue reads, check every beat against the memory contents
  localparam int READ_LIMIT [READERS] = '{8, 16};
  burst_t read_expect [READERS][$];
  int read_beat [READERS];
  longint read_issued [READERS][$];
  bit ar_taken [READERS];

  for (genvar c = 0; c < READERS; c++) begin : g_reader
    always @(negedge clk) begin
      if (!rst_n) begin
        ar_valid[c] <= 1'b0;
        r_ready[c] <= 1'b0;
      end else begin
        r_ready[c] <= ($urandom_range(0, 9) < 7);
        if (!ar_valid[c] || ar_taken[c]) begin
          if (run && (read_expect[c].size() < READ_LIMIT[c]) && ($urandom_range(0, 9) < 3)) begin
            ar_valid[c] <= 1'b1;
            ar[c].addr <= {2'(c), 34'($urandom()), 6'd0} | {38'd0, 4'($urandom()), 6'd0};
            ar[c].len <= (c == 0) ? 8'd0 : 8'($urandom_range(0, 15));
          end else begin
            ar_valid[c] <= 1'b0;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        read_expect[c].delete();
        read_issued[c].delete();
        read_beat[c] = 0;
        ar_taken[c] = 1'b0;
      end else begin
        ar_taken[c] = ar_valid[c] && ar_ready[c];
        if (ar_valid[c] && ar_ready[c]) begin
          burst_t burst;
          burst.addr = ar[c].addr;
          burst.len = int'(ar[c].len);
          read_expect[c].push_back(burst);
          read_issued[c].push_back(cycle);
        end
        if (r_valid[c] && r_ready[c]) begin
          checks++;
          if (read_expect[c].size() == 0) begin
            fail($sformatf("reader %0d got a beat it did not ask for", c));
          end else begin
            burst_t burst;
            logic [ADDR_W-1:0] addr;
            burst = read_expect[c][0];
            addr = beat_addr(burst.addr, read_beat[c]);
            if (r[c].data !== beat_data(addr) || r[c].resp !== burst_resp(burst.addr) ||
                r[c].last !== (read_beat[c] == burst.len)) begin
              fail($sformatf("reader %0d beat %0d of burst at %h wrong", c, read_beat[c], burst.addr));
            end
            if (r[c].last) begin
              void'(read_expect[c].pop_front());
              void'(read_issued[c].pop_front());
              read_beat[c] = 0;
            end else begin
              read_beat[c]++;
            end
          end
        end
        if (read_issued[c].size() != 0 && cycle - read_issued[c][0] > MAX_LATENCY) begin
          fail($sformatf("reader %0d read not answered", c));
          void'(read_issued[c].pop_front());
        end
      end
    end
  end

  // Writers: placement bursts of up to 16 beats, CQE and MSI single beats
  localparam int WRITE_LIMIT [WRITERS] = '{32, 8, 4};
  burst_t write_data_todo [WRITERS][$];
  int write_beat [WRITERS];
  burst_t write_b_expect [WRITERS][$];
  int writes_done [WRITERS];
  bit aw_taken [WRITERS];
  bit w_taken [WRITERS];

  for (genvar c = 0; c < WRITERS; c++) begin : g_writer
    always @(negedge clk) begin
      if (!rst_n) begin
        aw_valid[c] <= 1'b0;
        w_valid[c] <= 1'b0;
      end else begin
        if (!aw_valid[c] || aw_taken[c]) begin
          if (run && (write_b_expect[c].size() < WRITE_LIMIT[c]) && ($urandom_range(0, 9) < 3)) begin
            aw_valid[c] <= 1'b1;
            aw[c].addr <= {2'(c), 34'($urandom()), 6'd0} | {38'd0, 4'($urandom()), 6'd0};
            aw[c].len <= (c == 0) ? 8'($urandom_range(0, 15)) : 8'd0;
          end else begin
            aw_valid[c] <= 1'b0;
          end
        end
        if (!w_valid[c] || w_taken[c]) begin
          // The beat just taken has already left the list at the clock edge.
          if (write_data_todo[c].size() != 0 && $urandom_range(0, 9) < 8) begin
            burst_t burst;
            logic [ADDR_W-1:0] addr;
            burst = write_data_todo[c][0];
            addr = beat_addr(burst.addr, write_beat[c]);
            w_valid[c] <= 1'b1;
            w[c].data <= beat_data(addr);
            w[c].strb <= beat_strb(addr);
            w[c].last <= (write_beat[c] == burst.len);
          end else begin
            w_valid[c] <= 1'b0;
          end
        end
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        write_data_todo[c].delete();
        write_b_expect[c].delete();
        write_beat[c] = 0;
        aw_taken[c] = 1'b0;
        w_taken[c] = 1'b0;
      end else begin
        aw_taken[c] = aw_valid[c] && aw_ready[c];
        w_taken[c] = w_valid[c] && w_ready[c];
        if (aw_valid[c] && aw_ready[c]) begin
          burst_t burst;
          burst.addr = aw[c].addr;
          burst.len = int'(aw[c].len);
          write_data_todo[c].push_back(burst);
          write_b_expect[c].push_back(burst);
        end
        if (w_valid[c] && w_ready[c]) begin
          if (w[c].last) begin
            void'(write_data_todo[c].pop_front());
            write_beat[c] = 0;
          end else begin
            write_beat[c]++;
          end
        end
        if (b_valid[c]) begin
          checks++;
          if (write_b_expect[c].size() == 0) begin
            fail($sformatf("writer %0d got a response it did not ask for", c));
          end else begin
            burst_t burst;
            burst = write_b_expect[c].pop_front();
            if (b_resp[c] !== burst_resp(burst.addr)) begin
              fail($sformatf("writer %0d response for burst at %h wrong", c, burst.addr));
            end
            writes_done[c]++;
          end
        end
      end
    end
  end

  // Round robin on AW: while one writer waits, no other writer is granted twice
  int aw_grants_seen [WRITERS][WRITERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (aw_grants_seen[c, o]) aw_grants_seen[c][o] = 0;
    end else begin
      for (int c = 0; c < WRITERS; c++) begin
        if (aw_valid[c] && !aw_ready[c]) begin
          for (int o = 0; o < WRITERS; o++) begin
            if (o != c && aw_valid[o] && aw_ready[o]) begin
              aw_grants_seen[c][o]++;
              checks++;
              if (aw_grants_seen[c][o] > 1) begin
                fail($sformatf("writer %0d granted twice while writer %0d waited", o, c));
              end
            end
          end
        end else begin
          for (int o = 0; o < WRITERS; o++) aw_grants_seen[c][o] = 0;
        end
      end
    end
  end

  // Idle must be low while anything is outstanding
  int owed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
    if (!rst_n) begin
      if (ar_ready != '0 || aw_ready != '0 || w_ready != '0 || r_valid != '0 || b_valid != '0 ||
          awvalid || arvalid || wvalid || bready || rready) begin
        fail("handshake signal high in reset");
      end
    end
  end

  // Sampled between edges, once both sides have taken the last edge's transfers.
  // Idle is a register, so it answers for what was owed one cycle earlier.
  int owed_before;

  always @(negedge clk) begin
    if (rst_n) begin
      owed = 0;
      for (int c = 0; c < READERS; c++) owed += read_expect[c].size();
      for (int c = 0; c < WRITERS; c++) owed += write_b_expect[c].size();
      if (owed_before != 0 && idle) begin
        fail("idle with transfers outstanding");
      end
      owed_before = owed;
    end else begin
      owed_before = 0;
    end
  end

  task automatic drain();
    int waited;
    run = 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      owed = 0;
      for (int c = 0; c < READERS; c++) owed += read_expect[c].size();
      for (int c = 0; c < WRITERS; c++) owed += write_b_expect[c].size() + write_data_todo[c].size();
      if (waited > MAX_LATENCY) $fatal(1, "traffic did not drain");
    end while (owed != 0 || ar_valid != '0 || aw_valid != '0);
    repeat (4) @(negedge clk);
    if (!idle) fail("not idle after the traffic drained");
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    run = 1'b0;
    rst_n = 1'b0;
    for (int c = 0; c < WRITERS; c++) writes_done[c] = 0;
    repeat (4) @(negedge clk);

    // Traffic from the first cycle after reset
    rst_n = 1'b1;
    run = 1'b1;
    repeat (RESET_AT) @(negedge clk);

    // Reset in traffic: the memory model is reset with the port
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES - RESET_AT) @(negedge clk);
    drain();

    $display("checks %0d, errors %0d, writes answered %0d/%0d/%0d", checks, errors,
             writes_done[0], writes_done[1], writes_done[2]);
    if (errors == 0 && checks > 10000 && writes_done[1] > 100 && writes_done[2] > 100) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
