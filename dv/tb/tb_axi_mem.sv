// AXI4 memory on the engine's memory master. Reads and write responses come back after a
// random latency, in order per ID, with random ready and valid gaps when the test asks for
// them. Every burst is logged and checked against the rules the specification gives.
`timescale 1ps / 1ps
module tb_axi_mem
  import tb_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_master_rst_n,

  input logic i_awvalid,
  output logic o_awready,
  input logic [AXI_ID_W-1:0] i_awid,
  input logic [ADDR_W-1:0] i_awaddr,
  input logic [7:0] i_awlen,
  input logic [2:0] i_awsize,
  input logic [1:0] i_awburst,

  input logic i_wvalid,
  output logic o_wready,
  input logic [DATA_W-1:0] i_wdata,
  input logic [KEEP_W-1:0] i_wstrb,
  input logic i_wlast,

  output logic o_bvalid,
  input logic i_bready,
  output logic [AXI_ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,

  input logic i_arvalid,
  output logic o_arready,
  input logic [AXI_ID_W-1:0] i_arid,
  input logic [ADDR_W-1:0] i_araddr,
  input logic [7:0] i_arlen,
  input logic [2:0] i_arsize,
  input logic [1:0] i_arburst,

  output logic o_rvalid,
  input logic i_rready,
  output logic [AXI_ID_W-1:0] o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast
);
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int MAX_WQE_READS = 8;
  localparam int MAX_PAYLOAD_READS = 16;
  localparam int MAX_PLACEMENT_WRITES = 32;
  localparam int MAX_CQE_BURSTS = 80;
  localparam int MAX_MSI_WRITES = 4;
  localparam int MAX_BEATS = 64;

  tb_memory store;

  tb_mem_write data_wait[$];
  bit [DATA_W-1:0] early_data[$];
  bit [KEEP_W-1:0] early_strb[$];
  bit early_last[$];

  tb_mem_write b_queue[NUM_IDS][$];
  realtime b_due[NUM_IDS][$];
  realtime b_last_due[NUM_IDS];
  tb_mem_write b_current;

  tb_mem_read r_queue[NUM_IDS][$];
  realtime r_last_due[NUM_IDS];
  tb_mem_read r_current;
  tb_mem_read r_driven;
  int r_driven_beat;

  // Last cycle's stalled requests, for the hold checks
  bit aw_stalled;
  bit [ADDR_W+AXI_ID_W+12:0] aw_held;
  bit w_stalled;
  bit [DATA_W+KEEP_W:0] w_held;
  bit ar_stalled;
  bit [ADDR_W+AXI_ID_W+12:0] ar_held;
  int master_out_of_reset_cycles;
  bit reset_reported;

  function automatic void error(string message);
    tb_hooks::error($sformatf("memory %s: %s", tb_env::engine_name(ENGINE), message));
  endfunction

  function automatic void check_burst(string kind, bit [ADDR_W-1:0] address, bit [7:0] length,
                                      bit [2:0] size, bit [1:0] burst);
    if (address[5:0] != 0) begin
      error($sformatf("%s address 0x%012h is not 64-byte aligned", kind, address));
    end
    if (size != 3'd6) begin
      error($sformatf("%s size %0d, expected 6", kind, size));
    end
    if (burst != 2'b01) begin
      error($sformatf("%s burst type %0d, expected INCR", kind, burst));
    end
    if (int'(length) + 1 > MAX_BEATS) begin
      error($sformatf("%s of %0d beats, at most %0d allowed", kind, int'(length) + 1, MAX_BEATS));
    end
    if (int'(address[11:0]) + (int'(length) + 1) * BEAT_BYTES > 4096) begin
      error($sformatf("%s at 0x%012h of %0d beats crosses a 4 KB boundary", kind, address,
                      int'(length) + 1));
    end
  endfunction

  function automatic void clear_state();
    data_wait.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      b_queue[id].delete();
      b_due[id].delete();
      r_queue[id].delete();
      b_last_due[id] = 0;
      r_last_due[id] = 0;
      store.reads_outstanding[id] = 0;
    end
    store.writes_outstanding = 0;
    store.placement_writes_outstanding = 0;
    store.cqe_bursts_outstanding = 0;
    store.msi_writes_outstanding = 0;
    b_current = null;
    r_current = null;
    r_driven = null;
    aw_stalled = 0;
    w_stalled = 0;
    ar_stalled = 0;
  endfunction

  // Data beats are matched to write addresses in order; W may run ahead of AW
  function automatic void match_write_data(realtime now);
    while (data_wait.size() > 0 && early_data.size() > 0) begin
      tb_mem_write write = data_wait[0];
      bit last = early_last.pop_front();
      write.data.push_back(early_data.pop_front());
      write.strb.push_back(early_strb.pop_front());
      if (last != (write.data.size() == write.beats)) begin
        error($sformatf("WLAST on beat %0d of a %0d-beat burst at 0x%012h", write.data.size(),
                        write.beats, write.addr));
      end
      if (write.data.size() == write.beats) begin
        write.w_time = now;
        if (!write.slverr_injected) begin
          for (int beat = 0; beat < write.beats; beat++) begin
            store.write_line(write.addr + 48'(beat * BEAT_BYTES), write.data[beat],
                             write.strb[beat]);
          end
        end
        void'(data_wait.pop_front());
        tb_hooks::mem_write_data(ENGINE, write);
        begin
          realtime due = now + store.draw_latency();
          if (due < b_last_due[write.id]) begin
            due = b_last_due[write.id];
          end
          b_last_due[write.id] = due;
          b_queue[write.id].push_back(write);
          b_due[write.id].push_back(due);
        end
      end
    end
  endfunction

  initial begin
    o_awready = 0;
    o_wready = 0;
    o_bvalid = 0;
    o_bid = 0;
    o_bresp = 0;
    o_arready = 0;
    o_rvalid = 0;
    o_rid = 0;
    o_rdata = 0;
    o_rresp = 0;
    o_rlast = 0;
    tb_env::init();
    store = tb_env::mem[ENGINE];
  end

  always @(posedge i_clk) begin
    automatic realtime now = $realtime;

    if (!i_rst_n) begin
      clear_state();
      o_awready <= 0;
      o_wready <= 0;
      o_arready <= 0;
      o_bvalid <= 0;
      o_rvalid <= 0;
      o_rlast <= 0;
    end else begin
      // Engine reset alone with transfers outstanding
      if (!i_master_rst_n) begin
        if (!reset_reported && (store.writes_outstanding > 0 || data_wait.size() > 0 ||
            store.reads_outstanding[0] + store.reads_outstanding[1] +
            store.reads_outstanding[2] + store.reads_outstanding[3] > 0)) begin
          error($sformatf("engine reset with %0d writes and %0d reads outstanding",
                          store.writes_outstanding,
                          store.reads_outstanding[0] + store.reads_outstanding[1]));
          reset_reported = 1;
        end
        master_out_of_reset_cycles = 0;
      end else begin
        reset_reported = 0;
        master_out_of_reset_cycles++;
      end
      if (master_out_of_reset_cycles > 1 && !i_bready) begin
        error("BREADY low out of reset");
      end

      // Hold checks: a stalled request keeps valid and its payload
      if (aw_stalled && (!i_awvalid || aw_held != {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst})) begin
        error("AW request changed or dropped before AWREADY");
      end
      if (w_stalled && (!i_wvalid || w_held != {i_wdata, i_wstrb, i_wlast})) begin
        error("W beat changed or dropped before WREADY");
      end
      if (ar_stalled && (!i_arvalid || ar_held != {i_arid, i_araddr, i_arlen, i_arsize, i_arburst})) begin
        error("AR request changed or dropped before ARREADY");
      end
      aw_stalled = i_master_rst_n && i_awvalid && !o_awready;
      aw_held = {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_stalled = i_master_rst_n && i_wvalid && !o_wready;
      w_held = {i_wdata, i_wstrb, i_wlast};
      ar_stalled = i_master_rst_n && i_arvalid && !o_arready;
      ar_held = {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};

      // Write address
      if (i_awvalid && o_awready) begin
        automatic tb_mem_write write = new();
        write.id = int'(i_awid);
        write.addr = i_awaddr;
        write.beats = int'(i_awlen) + 1;
        write.aw_time = now;
        check_burst("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        if (i_awid != 0) begin
          error($sformatf("AWID %0d, every write uses 0", i_awid));
        end
        write.slverr_injected = store.slverr_for(i_awaddr, write.beats, 1'b1);
        write.resp = write.slverr_injected ? RESP_SLVERR : RESP_OKAY;
        if (write.slverr_injected) begin
          store.slverr_writes++;
        end
        store.writes_outstanding++;

        // Placement bursts, CQE bursts and MSI writes each have a limit of their own
        write.cqe = tb_hooks::is_cq_ring_write(ENGINE, i_awaddr, write.beats);
        write.msi = !write.cqe && tb_hooks::is_msi_write(ENGINE, i_awaddr, write.beats);
        write.completion = write.cqe || write.msi;
        if (!write.completion) begin
          store.placement_writes_outstanding++;
        end
        if (write.cqe) begin
          store.cqe_bursts_outstanding++;
        end
        if (write.msi) begin
          store.msi_writes_outstanding++;
        end
        if (store.placement_writes_outstanding > MAX_PLACEMENT_WRITES) begin
          error($sformatf("%0d placement write bursts outstanding, at most %0d",
                          store.placement_writes_outstanding, MAX_PLACEMENT_WRITES));
        end
        if (store.cqe_bursts_outstanding > MAX_CQE_BURSTS) begin
          error($sformatf("%0d CQE bursts outstanding, at most %0d", store.cqe_bursts_outstanding,
                          MAX_CQE_BURSTS));
        end
        if (store.msi_writes_outstanding > MAX_MSI_WRITES) begin
          error($sformatf("%0d MSI writes outstanding, at most %0d", store.msi_writes_outstanding,
                          MAX_MSI_WRITES));
        end
        if (store.keep_log) begin
          store.writes.push_back(write);
        end
        data_wait.push_back(write);
      end

      // Write data
      if (i_wvalid && o_wready) begin
        early_data.push_back(i_wdata);
        early_strb.push_back(i_wstrb);
        early_last.push_back(i_wlast);
      end
      match_write_data(now);

      // Write response taken
      if (o_bvalid && i_bready && b_current != null) begin
        b_current.b_time = now;
        b_current.done = 1;
        store.writes_outstanding--;
        if (!b_current.completion) begin
          store.placement_writes_outstanding--;
        end
        if (b_current.cqe) begin
          store.cqe_bursts_outstanding--;
        end
        if (b_current.msi) begin
          store.msi_writes_outstanding--;
        end
        tb_hooks::mem_write_resp(ENGINE, b_current);
        b_current = null;
      end

      // Read address
      if (i_arvalid && o_arready) begin
        automatic tb_mem_read read = new();
        realtime due;
        read.id = int'(i_arid);
        read.addr = i_araddr;
        read.beats = int'(i_arlen) + 1;
        read.ar_time = now;
        check_burst("read", i_araddr, i_arlen, i_arsize, i_arburst);
        if (i_arid == 0 && i_arlen > 8'd3) begin
          error($sformatf("WQE read (ARID 0) of %0d beats, more than 4", int'(i_arlen) + 1));
        end
        if (i_arid > 1) begin
          error($sformatf("ARID %0d, only 0 and 1 are used", i_arid));
        end
        read.resp = store.slverr_for(i_araddr, read.beats, 1'b0) ? RESP_SLVERR : RESP_OKAY;
        if (read.resp != RESP_OKAY) begin
          store.slverr_reads++;
        end
        // A failing range answers SLVERR on its own beats only, as RRESP is per beat, so a
        // WQE burst fails at the WQE that the range covers
        if (store.slverr_in_range(i_araddr, read.beats, 1'b0)) begin
          for (int beat = 0; beat < read.beats; beat++) begin
            read.beat_resp.push_back(store.slverr_in_range(i_araddr + 48'(beat * BEAT_BYTES), 1, 1'b0)
                                     ? RESP_SLVERR : RESP_OKAY);
          end
        end
        store.reads_outstanding[read.id]++;
        if (read.id == 0 && store.reads_outstanding[0] > MAX_WQE_READS) begin
          error($sformatf("%0d WQE reads outstanding", store.reads_outstanding[0]));
        end
        if (read.id == 1 && store.reads_outstanding[1] > MAX_PAYLOAD_READS) begin
          error($sformatf("%0d payload reads outstanding", store.reads_outstanding[1]));
        end
        due = now + store.draw_latency();
        if (due < r_last_due[read.id]) begin
          due = r_last_due[read.id];
        end
        r_last_due[read.id] = due;
        read.ready_time = due;
        if (store.keep_log) begin
          store.reads.push_back(read);
        end
        r_queue[read.id].push_back(read);
        tb_hooks::mem_read(ENGINE, read);
      end

      // Read beat taken
      if (o_rvalid && i_rready && r_current != null) begin
        r_current.beats_sent++;
        if (r_current.beats_sent == r_current.beats) begin
          store.reads_outstanding[r_current.id]--;
          r_current = null;
        end
      end

      // Next write response: the oldest due head of any ID
      if (b_current == null) begin
        automatic int pick = -1;
        for (int id = 0; id < NUM_IDS; id++) begin
          if (b_due[id].size() > 0 && b_due[id][0] <= now &&
              (pick < 0 || b_due[id][0] < b_due[pick][0])) begin
            pick = id;
          end
        end
        if (pick >= 0 && store.rng.chance_pct(store.bvalid_pct)) begin
          b_current = b_queue[pick].pop_front();
          void'(b_due[pick].pop_front());
        end
        o_bvalid <= b_current != null;
        if (b_current != null) begin
          o_bid <= AXI_ID_W'(b_current.id);
          o_bresp <= b_current.resp;
        end
      end

      // Next read beat; a burst is never interleaved with another
      if (r_current == null) begin
        automatic int pick = -1;
        for (int id = 0; id < NUM_IDS; id++) begin
          if (r_queue[id].size() > 0 && r_queue[id][0].ready_time <= now &&
              (pick < 0 || r_queue[id][0].ready_time < r_queue[pick][0].ready_time)) begin
            pick = id;
          end
        end
        if (pick >= 0 && store.rng.chance_pct(store.rvalid_pct)) begin
          r_current = r_queue[pick].pop_front();
          r_current.answer_time = now;
          if (r_current.resp == RESP_OKAY && store.late_error_for(r_current.addr, r_current.beats, now)) begin
            r_current.resp = RESP_SLVERR;
            store.slverr_reads++;
          end
        end
      end
      // Memory is read when a beat is first shown, and the beat is then held until taken
      if (r_current != null) begin
        if (r_current != r_driven || r_current.beats_sent != r_driven_beat) begin
          o_rvalid <= 1'b1;
          o_rid <= AXI_ID_W'(r_current.id);
          o_rdata <= store.read_line(r_current.addr + 48'(r_current.beats_sent * BEAT_BYTES));
          o_rresp <= (r_current.beat_resp.size() > 0) ? r_current.beat_resp[r_current.beats_sent]
                                                      : r_current.resp;
          o_rlast <= r_current.beats_sent == r_current.beats - 1;
          r_driven = r_current;
          r_driven_beat = r_current.beats_sent;
        end
      end else begin
        o_rvalid <= 1'b0;
        o_rlast <= 1'b0;
        r_driven = null;
      end

      o_awready <= store.rng.chance_pct(store.ready_pct[0]);
      o_wready <= store.rng.chance_pct(store.ready_pct[1]);
      o_arready <= store.rng.chance_pct(store.ready_pct[2]);
    end
  end
endmodule
