// Context store test: eight ports of random locked and plain accesses checked
// against a reference array, the scheduler port holding several locks at once,
// with directed latency, hold, eviction, lock entry and reset cases.
module tb_ctx;
  import tsh_pkg::*;

  localparam int PORTS = NUM_CTX_PORTS;
  localparam int POOL = 40;
  localparam int LOCK_CYCLES = 8;
  localparam int SWEEP_CYCLES = NUM_QP;
  localparam int RESPONSE_LIMIT = 64;
  localparam int ACCEPT_LIMIT = 3000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TRAFFIC_CYCLES = 100000;
  localparam int THROUGHPUT_WINDOW = 200;

  typedef logic [QP_W-1:0] qp_t;

  typedef struct {
    int qp;
    logic lock;
    longint accepted;
    longint free_since;
  } pending_t;

  // A locked response of the scheduler port waiting for its write-back
  typedef struct {
    int qp;
    longint answered;
    int delay;
  } owed_t;

  logic clk;
  logic rst_n;
  logic [PORTS-1:0] req_valid;
  logic [PORTS-1:0] req_ready;
  ctx_req_t [PORTS-1:0] req;
  logic [PORTS-1:0] rsp_valid;
  ctx_t rsp_data;
  logic [PORTS-1:0] wr_valid;
  logic [PORTS-1:0] wr_ready;
  ctx_wr_t [PORTS-1:0] wr;

  tsh_ctx #(
    .LOCK_CYCLES(LOCK_CYCLES)
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_req_valid(req_valid),
    .o_req_ready(req_ready),
    .i_req(req),
    .o_rsp_valid(rsp_valid),
    .o_rsp_data(rsp_data),
    .i_wr_valid(wr_valid),
    .o_wr_ready(wr_ready),
    .i_wr(wr),
    .o_init_done()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference state
  ctx_t ref_ctx [NUM_QP];
  int lock_owner [NUM_QP];
  pending_t pending [PORTS][$];
  int rsp_seen [PORTS];
  longint cycle;
  longint reset_release;
  longint first_accept;
  int errors;
  int checks;
  bit traffic_on;
  int drivers_done;
  qp_t pool [POOL];
  ctx_mask_t port_mask [PORTS];
  process driver_proc [PORTS];

  // Measurements and cover points
  int latency_last [PORTS];
  int latency_min;
  int latency_max;
  int release_wait_max;
  int accepts_in_window;
  bit count_accepts;
  int cover_lock_wait;
  int cover_same_cycle;
  int cover_behind_own_write;
  int cover_held_evicted;
  int cover_evb_fill;
  int cover_evb_displace;
  int cover_dirty_evict;
  int cover_forward;
  int cover_drain;
  int cover_sched_locks_max;
  int cover_entry_wait;
  int cover_own_lock_wait;
  int cover_out_of_order;
  int cover_sched_hold_depth;

  // Scheduler port with several locks
  owed_t sched_owed [$];
  bit sched_multi;
  int sched_locks_held;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic ctx_t random_ctx();
    ctx_t value;
    for (int i = 0; i < CTX_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic ctx_mask_t random_mask(input int p);
    ctx_mask_t mask;
    int mode;
    mode = $urandom_range(0, 9);
    if (mode < 2) begin
      mask = port_mask[p];
    end else if (mode < 4) begin
      mask = '0;
    end else begin
      mask = {$urandom(), $urandom(), $urandom()};
      mask = mask & port_mask[p];
    end
    return mask;
  endfunction

  // Masks each port may write, from the package's group layout
  initial begin
    port_mask[CTX_PORT_REGS] = CTX_MASK_ALL;
    port_mask[CTX_PORT_SCHED] = CTX_MASK_SCHED;
    port_mask[CTX_PORT_INFLIGHT] = CTX_MASK_INFLIGHT;
    port_mask[CTX_PORT_RETX] = CTX_MASK_RETX;
    port_mask[CTX_PORT_PATH] = CTX_MASK_PATH | ctx_group_mask(CTX_DB_LO, 1);
    port_mask[CTX_PORT_RESP] = CTX_MASK_RESP;
    port_mask[CTX_PORT_CMPL] = CTX_MASK_CMPL;
    port_mask[CTX_PORT_ACK] = CTX_MASK_ACK;
    for (int k = 0; k < POOL; k++) begin
      pool[k] = qp_t'((k * 53 + 7) % NUM_QP);
    end
  end

  // Monitor. A write-back applies when it is taken. A request is checked
  // when it answers: no port may hold its QP then, the data must carry every
  // write-back taken before, because write-backs leave the holds ahead of
  // requests and a locked QP's readers wait for its write-back, and no request
  // for the QP taken in an earlier cycle may still be waiting.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end

    if (!rst_n || (cycle - reset_release < SWEEP_CYCLES)) begin
      if ((req_ready != '0) || (wr_ready != '0)) begin
        fail("ready during reset or the sweep");
      end
      if (!rst_n && (rsp_valid != '0)) begin
        fail("response during reset");
      end
    end

    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (wr_valid[p] && wr_ready[p]) begin
          int qp;
          qp = int'(wr[p].qp);
          checks++;
          if (lock_owner[qp] != p) begin
            fail($sformatf("port %0d write to qp %0d it has not locked", p, qp));
          end
          lock_owner[qp] = -1;
          for (int b = 0; b < CTX_BYTES; b++) begin
            if (wr[p].mask[b]) begin
              ref_ctx[qp][b*8+:8] = wr[p].data[b*8+:8];
            end
          end
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          pending_t entry;
          int qp;
          qp = int'(req[p].qp);
          checks++;
          if (first_accept < 0) begin
            first_accept = cycle;
          end
          if (count_accepts) begin
            accepts_in_window++;
          end
          for (int w = 0; w < PORTS; w++) begin
            if (wr_valid[w] && wr_ready[w] && (int'(wr[w].qp) == qp) && (w != p)) begin
              cover_same_cycle++;
            end
          end
          entry.qp = qp;
          entry.lock = req[p].lock;
          entry.accepted = cycle;
          entry.free_since = cycle;
          pending[p].push_back(entry);
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (rsp_valid[p]) begin
          checks++;
          if (pending[p].size() == 0) begin
            fail($sformatf("port %0d response without a request", p));
          end else begin
            pending_t entry;
            entry = pending[p].pop_front();
            latency_last[p] = int'(cycle - entry.accepted);
            if (latency_last[p] < latency_min) latency_min = latency_last[p];
            if (latency_last[p] > latency_max) latency_max = latency_last[p];
            if (cycle - entry.free_since > release_wait_max) release_wait_max = int'(cycle - entry.free_since);
            if (lock_owner[entry.qp] >= 0) begin
              fail($sformatf("port %0d qp %0d answered while port %0d holds its lock", p, entry.qp, lock_owner[entry.qp]));
            end
            if (rsp_data !== ref_ctx[entry.qp]) begin
              fail($sformatf("port %0d qp %0d stale or wrong data", p, entry.qp));
            end
            if (entry.lock) begin
              lock_owner[entry.qp] = p;
              if (sched_multi && (p == CTX_PORT_SCHED)) begin
                owed_t owed;
                owed.qp = entry.qp;
                owed.answered = cycle;
                owed.delay = $urandom_range(0, LOCK_CYCLES - 1);
                sched_owed.push_back(owed);
              end
            end
            foreach (pending[q]) begin
              foreach (pending[q][i]) begin
                if ((q != p) && (pending[q][i].qp == entry.qp) && (pending[q][i].accepted < entry.accepted)) begin
                  fail($sformatf("port %0d qp %0d answered ahead of port %0d's request taken %0d cycles earlier",
                                 p, entry.qp, q, entry.accepted - pending[q][i].accepted));
                end
              end
            end
          end
          rsp_seen[p]++;
        end
        // A taken request may wait in its hold for as long as other ports hold
        // its QP, so its response limit counts from the last cycle the QP was
        // locked, and the limit on an offer's wait at the port covers the rest.
        foreach (pending[p][i]) begin
          if (lock_owner[pending[p][i].qp] >= 0) begin
            pending[p][i].free_since = cycle;
          end
        end
        if ((pending[p].size() != 0) && ((cycle - pending[p][0].free_since > RESPONSE_LIMIT) ||
                                         (cycle - pending[p][0].accepted > ACCEPT_LIMIT))) begin
          fail($sformatf("port %0d no response within %0d cycles of its QP's release", p, RESPONSE_LIMIT));
          void'(pending[p].pop_front());
        end
      end
    end
  end

  // White-box cover points, counted only
  always @(posedge clk) begin
    if (rst_n) begin
      if ((dut.state_r == 2'd3) && dut.evb_match) cover_evb_fill++;
      if (dut.evb_displace) cover_evb_displace++;
      if ((dut.state_r == 2'd3) && dut.victim_dirty) cover_dirty_evict++;
      if (dut.s3_fwd_r) cover_forward++;
      if (dut.evb_drain) cover_drain++;
      for (int p = 0; p < PORTS; p++) begin
        if (dut.req_held_r[p] && dut.req_blocked[p]) cover_lock_wait++;
        if (dut.req_held_r[p] && (dut.state_r == 2'd3) && dut.line_valid_r[dut.victim_r] &&
            (dut.victim_qp == dut.req_hold_r[p].qp)) begin
          cover_held_evicted++;
        end
        if (dut.wr_held[p] && dut.req_held_r[p]) cover_behind_own_write++;
      end
      if (dut.req_held_r[CTX_PORT_SCHED] && dut.req_hold_r[CTX_PORT_SCHED].lock &&
          !dut.lock_room[CTX_PORT_SCHED]) begin
        cover_entry_wait++;
      end
      if (int'(dut.wr_count_r[CTX_PORT_SCHED]) > cover_sched_hold_depth) begin
        cover_sched_hold_depth = int'(dut.wr_count_r[CTX_PORT_SCHED]);
      end
      begin
        int held;
        held = 0;
        for (int e = 0; e < $bits(dut.lock_valid_r); e++) begin
          if (dut.lock_valid_r[e] && (dut.entry_port(e) == CTX_PORT_SCHED)) held++;
        end
        if (held > cover_sched_locks_max) cover_sched_locks_max = held;
      end
    end
  end

  // Port stimulus
  task automatic handshake_request(input int p, input qp_t qp, input logic lock);
    req_valid[p] = 1'b1;
    req[p].qp = qp;
    req[p].lock = lock;
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > ACCEPT_LIMIT) begin
          $fatal(1, "port %0d request to qp %0d not taken in %0d cycles", p, qp, ACCEPT_LIMIT);
        end
      end while (!req_ready[p]);
    end
    @(negedge clk);
    req_valid[p] = 1'b0;
  endtask

  task automatic handshake_write(input int p, input qp_t qp, input ctx_mask_t mask, input ctx_t data);
    wr_valid[p] = 1'b1;
    wr[p].qp = qp;
    wr[p].mask = mask;
    wr[p].data = data;
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > ACCEPT_LIMIT) begin
          $fatal(1, "port %0d write to qp %0d not taken in %0d cycles", p, qp, ACCEPT_LIMIT);
        end
      end while (!wr_ready[p]);
    end
    @(negedge clk);
    wr_valid[p] = 1'b0;
  endtask

  // A locked access: read, then write back 1 to LOCK_CYCLES cycles after the
  // response
  task automatic locked_access(input int p, input qp_t qp, input ctx_mask_t mask, input ctx_t data, input int delay);
    int index;
    index = rsp_seen[p] + pending[p].size();
    handshake_request(p, qp, 1'b1);
    while (rsp_seen[p] <= index) begin
      @(negedge clk);
    end
    repeat (delay) @(negedge clk);
    handshake_write(p, qp, mask, data);
  endtask

  task automatic plain_access(input int p, input qp_t qp, input bit wait_response);
    int index;
    index = rsp_seen[p] + pending[p].size();
    handshake_request(p, qp, 1'b0);
    if (wait_response) begin
      while (rsp_seen[p] <= index) begin
        @(negedge clk);
      end
    end
  endtask

  function automatic qp_t random_qp();
    if ($urandom_range(0, 19) == 0) begin
      return qp_t'($urandom_range(0, NUM_QP - 1));
    end
    return pool[$urandom_range(0, POOL - 1)];
  endfunction

  task automatic port_driver(input int p);
    while (traffic_on) begin
      int idle;
      idle = $urandom_range(0, 9);
      if (idle > 5) begin
        repeat (idle - 5) @(negedge clk);
      end
      if ($urandom_range(0, 9) < 4) begin
        locked_access(p, random_qp(), random_mask(p), random_ctx(), $urandom_range(0, LOCK_CYCLES - 1));
      end else begin
        plain_access(p, random_qp(), 1'b0);
      end
    end
    drivers_done++;
  endtask

  // The scheduler's ops: locked and plain requests back to back, some for a
  // QP it still holds, and now and then a fifth lock, which must wait for a
  // lock entry. Write-backs go out 1 to LOCK_CYCLES cycles after their
  // responses, earliest deadline first, so not always in lock order.
  function automatic int sched_outstanding_locks();
    int count;
    count = 0;
    foreach (pending[CTX_PORT_SCHED][i]) begin
      if (pending[CTX_PORT_SCHED][i].lock) count++;
    end
    return count + sched_owed.size();
  endfunction

  task automatic sched_driver();
    while (traffic_on) begin
      int limit;
      qp_t qp;
      limit = ($urandom_range(0, 9) == 0) ? SCHED_LOCKS + 1 : SCHED_LOCKS;
      while (traffic_on && (sched_outstanding_locks() >= limit)) begin
        @(negedge clk);
      end
      if (!traffic_on) break;
      if ((sched_owed.size() != 0) && ($urandom_range(0, 5) == 0)) begin
        qp = qp_t'(sched_owed[$urandom_range(0, sched_owed.size() - 1)].qp);
        cover_own_lock_wait++;
      end else begin
        qp = random_qp();
      end
      handshake_request(CTX_PORT_SCHED, qp, $urandom_range(0, 9) < 8);
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
    end
    drivers_done++;
  endtask

  task automatic sched_writer();
    bit presenting;
    presenting = 1'b0;
    forever begin
      @(negedge clk);
      if (presenting) begin
        wr_valid[CTX_PORT_SCHED] = 1'b0;
        presenting = 1'b0;
      end
      if (!sched_multi || !rst_n) begin
        continue;
      end
      begin
        int pick;
        int ready [$];
        pick = -1;
        foreach (sched_owed[i]) begin
          if (cycle >= sched_owed[i].answered + LOCK_CYCLES) begin
            pick = i;
          end
        end
        if (pick < 0) begin
          foreach (sched_owed[i]) begin
            if (cycle >= sched_owed[i].answered + sched_owed[i].delay) begin
              ready.push_back(i);
            end
          end
          if (ready.size() != 0) begin
            pick = ready[$urandom_range(0, ready.size() - 1)];
          end
        end
        if (pick >= 0) begin
          owed_t owed;
          owed = sched_owed[pick];
          sched_owed.delete(pick);
          if (pick != 0) cover_out_of_order++;
          if (cycle > owed.answered + LOCK_CYCLES) begin
            fail($sformatf("testbench presents qp %0d late", owed.qp));
          end
          presenting = 1'b1;
          wr_valid[CTX_PORT_SCHED] = 1'b1;
          wr[CTX_PORT_SCHED].qp = qp_t'(owed.qp);
          wr[CTX_PORT_SCHED].mask = random_mask(CTX_PORT_SCHED);
          wr[CTX_PORT_SCHED].data = random_ctx();
          @(posedge clk);
          if (!wr_ready[CTX_PORT_SCHED] && rst_n) begin
            fail($sformatf("scheduler write-back of qp %0d not taken when presented", owed.qp));
          end
        end
      end
    end
  endtask

  task automatic start_drivers();
    traffic_on = 1'b1;
    drivers_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          driver_proc[port] = process::self();
          if (sched_multi && (port == CTX_PORT_SCHED)) begin
            sched_driver();
          end else begin
            port_driver(port);
          end
        end
      join_none
    end
  endtask

  task automatic stop_drivers();
    traffic_on = 1'b0;
    while (drivers_done != PORTS) begin
      @(negedge clk);
    end
    while (sched_owed.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic kill_drivers();
    for (int p = 0; p < PORTS; p++) begin
      if (driver_proc[p] != null) begin
        driver_proc[p].kill();
        driver_proc[p] = null;
      end
    end
    traffic_on = 1'b0;
    sched_owed.delete();
    req_valid = '0;
    wr_valid = '0;
  endtask

  // Reset: everything the store held is gone and the sweep zeroes it
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    for (int q = 0; q < NUM_QP; q++) begin
      ref_ctx[q] = '0;
      lock_owner[q] = -1;
    end
    for (int p = 0; p < PORTS; p++) begin
      pending[p].delete();
      rsp_seen[p] = 0;
    end
    first_accept = -1;
    rst_n = 1'b1;
    reset_release = cycle;
  endtask

  // Every request valid from the first cycle after reset; the first is taken
  // only after the sweep and sees a zero context.
  task automatic access_after_reset();
    fork
      plain_access(CTX_PORT_RETX, pool[3], 1'b1);
      locked_access(CTX_PORT_SCHED, pool[4], CTX_MASK_SCHED, random_ctx(), 0);
    join
    if (first_accept - reset_release < SWEEP_CYCLES) begin
      fail($sformatf("request taken %0d cycles after reset, before the sweep ends", first_accept - reset_release));
    end
  endtask

  task automatic wait_idle();
    bit busy;
    do begin
      @(negedge clk);
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (pending[p].size() != 0) busy = 1'b1;
      end
    end while (busy);
    repeat (4) @(negedge clk);
  endtask

  // Directed: latency of a miss and a hit
  int miss_latency;
  int hit_latency;

  task automatic measure_latency();
    plain_access(CTX_PORT_CMPL, qp_t'(1000), 1'b1);
    miss_latency = latency_last[CTX_PORT_CMPL];
    plain_access(CTX_PORT_CMPL, qp_t'(1000), 1'b1);
    hit_latency = latency_last[CTX_PORT_CMPL];
    $display("latency: miss %0d cycles, hit %0d cycles", miss_latency, hit_latency);
  endtask

  // Directed: all ports hammer eight cached contexts; one access a cycle
  task automatic measure_throughput();
    for (int p = 0; p < PORTS; p++) begin
      plain_access(p, pool[p], 1'b1);
    end
    fork
      begin
        @(negedge clk);
        repeat (10) @(negedge clk);
        accepts_in_window = 0;
        count_accepts = 1'b1;
        repeat (THROUGHPUT_WINDOW) @(negedge clk);
        count_accepts = 1'b0;
      end
      for (int p = 0; p < PORTS; p++) begin
        fork
          automatic int port = p;
          repeat (THROUGHPUT_WINDOW / 4 + 10) plain_access(port, pool[(port + 3) % PORTS], 1'b0);
        join_none
      end
    join
    wait fork;
    wait_idle();
    $display("hit throughput: %0d accesses in %0d cycles", accepts_in_window, THROUGHPUT_WINDOW);
    if (accepts_in_window != THROUGHPUT_WINDOW) begin
      fail("hits did not run one a cycle");
    end
  endtask

  // Directed: dirty every line, then miss on new contexts while other ports
  // go straight back to the contexts being thrown out, as an RTO timer would.
  task automatic evict_under_access();
    for (int k = 0; k < 32; k++) begin
      locked_access(CTX_PORT_REGS, pool[k], CTX_MASK_ALL, random_ctx(), 0);
    end
    for (int round = 0; round < 16; round++) begin
      fork
        locked_access(CTX_PORT_SCHED, qp_t'(512 + round), CTX_MASK_SCHED, random_ctx(), 1);
        begin
          @(negedge clk);
          for (int k = 0; k < 4; k++) begin
            locked_access(CTX_PORT_RETX, pool[(round * 4 + k) % 32], CTX_MASK_RETX, random_ctx(), 0);
          end
        end
        begin
          @(negedge clk);
          @(negedge clk);
          for (int k = 0; k < 4; k++) begin
            plain_access(CTX_PORT_ACK, pool[(round * 4 + k) % 32], 1'b0);
          end
        end
        begin
          repeat (3) @(negedge clk);
          plain_access(CTX_PORT_PATH, qp_t'(512 + ((round + 15) % 16)), 1'b0);
        end
      join
    end
    wait_idle();
  endtask

  // Directed: the scheduler takes SCHED_LOCKS locks back to back, a further
  // locked request waits until a write-back frees an entry, write-backs go
  // back out of lock order, and a second op on a QP the port holds waits for
  // the first one's write-back and reads what it wrote.
  task automatic sched_lock_entries();
    qp_t qps [SCHED_LOCKS + 1];
    int answered;
    for (int k = 0; k <= SCHED_LOCKS; k++) begin
      qps[k] = pool[20 + k];
      plain_access(CTX_PORT_SCHED, qps[k], 1'b1);
    end
    answered = rsp_seen[CTX_PORT_SCHED];
    for (int k = 0; k < SCHED_LOCKS; k++) begin
      handshake_request(CTX_PORT_SCHED, qps[k], 1'b1);
    end
    handshake_request(CTX_PORT_SCHED, qps[SCHED_LOCKS], 1'b1);
    while (rsp_seen[CTX_PORT_SCHED] < answered + SCHED_LOCKS) begin
      @(negedge clk);
    end
    for (int k = 0; k < SCHED_LOCKS; k++) begin
      if (lock_owner[qps[k]] != CTX_PORT_SCHED) begin
        fail($sformatf("scheduler lock %0d of %0d not held", k, SCHED_LOCKS));
      end
    end
    @(negedge clk);
    if (rsp_seen[CTX_PORT_SCHED] != answered + SCHED_LOCKS) begin
      fail("a locked request was answered with every lock entry of its port in use");
    end
    for (int k = SCHED_LOCKS - 1; k >= 0; k--) begin
      handshake_write(CTX_PORT_SCHED, qps[k], CTX_MASK_SCHED, random_ctx());
    end
    repeat (4) @(negedge clk);
    if (rsp_seen[CTX_PORT_SCHED] != answered + SCHED_LOCKS + 1) begin
      fail("the waiting locked request was not answered once an entry was free");
    end
    handshake_write(CTX_PORT_SCHED, qps[SCHED_LOCKS], CTX_MASK_SCHED, random_ctx());

    // A second op on a QP the port holds
    answered = rsp_seen[CTX_PORT_SCHED];
    handshake_request(CTX_PORT_SCHED, qps[0], 1'b1);
    handshake_request(CTX_PORT_SCHED, qps[0], 1'b1);
    while (rsp_seen[CTX_PORT_SCHED] < answered + 1) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (rsp_seen[CTX_PORT_SCHED] != answered + 1) begin
      fail("a second op on a QP its port holds was answered before the write-back");
    end
    handshake_write(CTX_PORT_SCHED, qps[0], CTX_MASK_SCHED, random_ctx());
    while (rsp_seen[CTX_PORT_SCHED] < answered + 2) begin
      @(negedge clk);
    end
    handshake_write(CTX_PORT_SCHED, qps[0], CTX_MASK_SCHED, random_ctx());
    wait_idle();
  endtask

  task automatic check_quiet();
    for (int q = 0; q < NUM_QP; q++) begin
      if (lock_owner[q] >= 0) begin
        fail($sformatf("qp %0d still locked by port %0d at the end", q, lock_owner[q]));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (pending[p].size() != 0) begin
        fail($sformatf("port %0d has %0d responses missing", p, pending[p].size()));
      end
    end
  endtask

  // Apart from the main sequence, whose wait fork would wait for it
  initial begin
    sched_writer();
  end

  initial begin
    cycle = 0;
    reset_release = 0;
    first_accept = -1;
    errors = 0;
    checks = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    release_wait_max = 0;
    count_accepts = 1'b0;
    accepts_in_window = 0;
    sched_multi = 1'b0;
    cover_sched_locks_max = 0;
    cover_entry_wait = 0;
    cover_own_lock_wait = 0;
    cover_out_of_order = 0;
    cover_sched_hold_depth = 0;
    cover_lock_wait = 0;
    cover_same_cycle = 0;
    cover_behind_own_write = 0;
    cover_held_evicted = 0;
    cover_evb_fill = 0;
    cover_evb_displace = 0;
    cover_dirty_evict = 0;
    cover_forward = 0;
    cover_drain = 0;
    traffic_on = 1'b0;
    rst_n = 1'b0;
    req_valid = '0;
    wr_valid = '0;
    req = '0;
    wr = '0;
    for (int p = 0; p < PORTS; p++) begin
      rsp_seen[p] = 0;
      latency_last[p] = 0;
    end

    // Power-on reset, then requests from the first cycle
    apply_reset(4);
    access_after_reset();
    wait_idle();

    measure_latency();
    measure_throughput();
    evict_under_access();
    sched_lock_entries();
    sched_multi = 1'b1;

    // Random traffic, a reset in the middle of it, more traffic
    start_drivers();
    repeat (TRAFFIC_CYCLES / 2) @(negedge clk);
    rst_n = 1'b0;
    kill_drivers();
    sched_multi = 1'b0;
    apply_reset(3);
    access_after_reset();
    wait_idle();
    sched_multi = 1'b1;
    start_drivers();
    repeat (TRAFFIC_CYCLES / 2) @(negedge clk);
    stop_drivers();
    wait_idle();
    check_quiet();

    $display("checks %0d, errors %0d, latency %0d..%0d cycles, at most %0d after the QP's release",
             checks, errors, latency_min, latency_max, release_wait_max);
    $display("cover: held lock waits %0d, write-back and request of one QP taken together %0d, request held behind its own write-back %0d, held request's line evicted %0d",
             cover_lock_wait, cover_same_cycle, cover_behind_own_write, cover_held_evicted);
    $display("cover: buffer fills %0d, buffer write-backs %0d and drains %0d, dirty evictions %0d, forwards %0d",
             cover_evb_fill, cover_evb_displace, cover_drain, cover_dirty_evict, cover_forward);
    $display("cover: scheduler locks at once %0d, lock entry waits %0d, own-QP requests %0d, write-backs out of lock order %0d, deepest write-back hold %0d",
             cover_sched_locks_max, cover_entry_wait, cover_own_lock_wait, cover_out_of_order, cover_sched_hold_depth);
    if (cover_sched_locks_max < SCHED_LOCKS || cover_entry_wait == 0 || cover_own_lock_wait == 0 ||
        cover_out_of_order == 0 || cover_sched_hold_depth < 2) begin
      fail("a scheduler lock cover point was not reached");
    end
    if (cover_lock_wait == 0 || cover_same_cycle == 0 || cover_behind_own_write == 0 ||
        cover_held_evicted == 0 || cover_evb_fill == 0 || cover_evb_displace == 0 ||
        cover_dirty_evict == 0 || cover_forward == 0 || cover_drain == 0) begin
      fail("a cover point was not reached");
    end
    if (errors == 0 && checks > 50000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
