// WQE fetch test: random single and burst fetches against a memory model with good,
// malformed and failing WQEs
module tb_tsh_wqe;
  import tsh_pkg::*;

  localparam int NUM_FETCHES = 600;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_IMAGES = 256;
  localparam int NEW_SLOTS = WQE_SLOTS - WQE_SLOTS_RETX;
  localparam logic [ADDR_W-1:0] RING_BASE = 48'h0000_1234_5000;
  localparam int PAGE_WQES = 4096 / WQE_BYTES;

  typedef struct {
    logic [QP_W-1:0] qp;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic urgent;
    logic ahead;
    int image;
    int count;
  } fetch_t;

  // One expected result: a WQE of a burst
  typedef struct {
    logic [QP_W-1:0] qp;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic ahead;
    logic last;
    int image;
    status_e status;
  } result_t;

  logic i_clk;
  logic i_rst_n;
  port_cfg_t cfg;

  logic fetch_valid;
  logic fetch_ready;
  fetch_req_t fetch;
  logic fetched_valid;
  logic fetched_ready;
  fetch_done_t fetched;
  logic slot_rd_valid;
  logic [SLOT_W-1:0] slot_rd_slot;
  wqe_t slot_rd_data;
  logic slot_free_valid;
  logic [SLOT_W-1:0] slot_free_slot;
  logic ar_valid;
  logic ar_ready;
  mem_a_t ar;
  logic r_valid;
  logic r_ready;
  mem_r_t r;
  logic err_valid;
  logic err_ready;
  err_req_t err;
  cnt_vec_t cnt;
  logic ahead_room;

  tsh_wqe u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cfg(cfg),
    .i_fetch_valid(fetch_valid),
    .o_fetch_ready(fetch_ready),
    .i_fetch(fetch),
    .o_fetched_valid(fetched_valid),
    .i_fetched_ready(fetched_ready),
    .o_fetched(fetched),
    .i_slot_rd_valid(slot_rd_valid),
    .i_slot_rd_slot(slot_rd_slot),
    .o_slot_rd_data(slot_rd_data),
    .i_slot_free_valid(slot_free_valid),
    .i_slot_free_slot(slot_free_slot),
    .o_ar_valid(ar_valid),
    .i_ar_ready(ar_ready),
    .o_ar(ar),
    .i_r_valid(r_valid),
    .o_r_ready(r_ready),
    .i_r(r),
    .o_ahead_room(ahead_room),
    .o_err_valid(err_valid),
    .i_err_ready(err_ready),
    .o_err(err),
    .o_cnt(cnt)
  );

  int cycle;
  int errors;
  int checks;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Memory images and their expected parse
  logic [DATA_W-1:0] image_data [NUM_IMAGES];
  logic image_slverr [NUM_IMAGES];
  status_e image_status [NUM_IMAGES];
  wqe_t image_wqe [NUM_IMAGES];

  function automatic logic [7:0] rand_byte();
    return 8'($urandom);
  endfunction

  task automatic build_images();
    for (int i = 0; i < NUM_IMAGES; i++) begin
      logic [7:0] bytes [WQE_BYTES];
      int kind;
      for (int b = 0; b < WQE_BYTES; b++) begin
        bytes[b] = 8'h00;
      end
      bytes[0] = ($urandom_range(0, 1) == 0) ? 8'h00 : 8'h01;
      for (int b = 4; b < 8; b++) bytes[b] = rand_byte();
      for (int b = 8; b < 14; b++) bytes[b] = rand_byte();
      for (int b = 16; b < 28; b++) bytes[b] = rand_byte();
      for (int b = 28; b < 31; b++) bytes[b] = rand_byte();
      bytes[31] = 8'($urandom_range(0, 127));
      image_status[i] = ST_OK;
      image_slverr[i] = 1'b0;

      // One in four images is bad in one way
      kind = (i % 4 == 3) ? (i / 4) % 8 : 0;
      case (kind)
        1: begin
          bytes[0] = 8'($urandom_range(2, 255));
          image_status[i] = ST_MALFORMED_WQE;
        end
        2: begin
          bytes[$urandom_range(1, 3)] = 8'($urandom_range(1, 255));
          image_status[i] = ST_MALFORMED_WQE;
        end
        3: begin
          bytes[$urandom_range(32, 63)] = 8'($urandom_range(1, 255));
          image_status[i] = ST_MALFORMED_WQE;
        end
        4: begin
          bytes[$urandom_range(14, 15)] = 8'($urandom_range(1, 255));
          image_status[i] = ST_MALFORMED_WQE;
        end
        5: begin
          bytes[28] = 8'($urandom_range(1, 255));
          bytes[31] = 8'h80;
          image_status[i] = ST_MALFORMED_WQE;
        end
        6: begin
          image_slverr[i] = 1'b1;
          image_status[i] = ST_LOCAL_READ_ERR;
        end
        7: begin
          bytes[28] = 8'h00;
          bytes[29] = 8'h00;
          bytes[30] = 8'h00;
          bytes[31] = 8'h80;
        end
        default: begin
        end
      endcase

      for (int b = 0; b < WQE_BYTES; b++) begin
        image_data[i][8*b+:8] = bytes[b];
      end
      image_wqe[i].opcode = wr_opcode_e'(bytes[0]);
      image_wqe[i].imm = {bytes[7], bytes[6], bytes[5], bytes[4]};
      image_wqe[i].local_addr = {bytes[13], bytes[12], bytes[11], bytes[10], bytes[9], bytes[8]};
      image_wqe[i].remote_addr = {bytes[23], bytes[22], bytes[21], bytes[20],
                                  bytes[19], bytes[18], bytes[17], bytes[16]};
      image_wqe[i].rkey = {bytes[27], bytes[26], bytes[25], bytes[24]};
      image_wqe[i].length = {bytes[31], bytes[30], bytes[29], bytes[28]};
    end
  endtask

  // Memory model: in-order reads with random latency and backpressure
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int beats;
    int due;
  } mem_req_t;

  mem_req_t mem_q[$];
  int last_due;
  int beat_index;
  fetch_t ar_exp_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready <= 1'b0;
      r_valid <= 1'b0;
      mem_q.delete();
      last_due = 0;
      beat_index = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        mem_req_t req;
        fetch_t f;
        f = ar_exp_q.pop_front();
        check(int'(ar.len) == f.count - 1, $sformatf("WQE read of %0d beats for a burst of %0d", ar.len + 1, f.count));
        check(ar.addr == RING_BASE + ADDR_W'(f.image * WQE_BYTES), "WQE read at the first WQE of its burst");
        check(ar.addr[11:6] + 7'(ar.len) < 7'(PAGE_WQES), "WQE read within one 4 KB page");
        req.addr = ar.addr;
        req.beats = int'(ar.len) + 1;
        req.due = cycle + $urandom_range(3, 40);
        if (req.due < last_due) req.due = last_due;
        last_due = req.due;
        mem_q.push_back(req);
      end
      ar_ready <= ($urandom_range(0, 9) < 7);

      if (r_valid && r_ready) begin
        beat_index++;
        if (beat_index == mem_q[0].beats) begin
          void'(mem_q.pop_front());
          beat_index = 0;
        end
        r_valid <= 1'b0;
      end
      if ((!r_valid || r_ready) && mem_q.size() > 0) begin
        if (mem_q[0].due <= cycle && $urandom_range(0, 9) < 8) begin
          int idx;
          idx = int'((mem_q[0].addr - RING_BASE) >> 6) + beat_index;
          r_valid <= 1'b1;
          r.data <= image_data[idx];
          r.resp <= image_slverr[idx] ? AXI_SLVERR : AXI_OKAY;
          r.last <= (beat_index + 1 == mem_q[0].beats);
        end
      end
    end
  end

  // Fetch driver and expectations
  fetch_t plan_q[$];
  result_t exp_q[$];
  err_req_t exp_err_q[$];
  int accepted;
  int returned;
  int errs_seen;
  bit hold_mode;
  int wqes_accepted;
  int cover_bursts_of_four;
  int cover_flushed;
  int cover_failed_inside;
  int cover_idx_wrap;
  int cover_page_end;

  // Expected results of an accepted fetch, one per WQE in ring order. A WQE
  // that fails is reported; a good one behind a failure in its burst is
  // FLUSHED.
  task automatic expect_fetch(input fetch_t f);
    bit failed;
    failed = 1'b0;
    for (int k = 0; k < f.count; k++) begin
      result_t e;
      int image;
      image = f.image + k;
      e.qp = f.qp;
      e.sq_idx = f.sq_idx + SQ_IDX_W'(k);
      e.retx = f.retx;
      e.ahead = f.ahead;
      e.last = (k == f.count - 1);
      e.image = image;
      if (image_status[image] != ST_OK) begin
        err_req_t r;
        r.qp = f.qp;
        r.status = image_status[image];
        r.sq_idx = e.sq_idx;
        exp_err_q.push_back(r);
        e.status = image_status[image];
        if (k != 0 && k != f.count - 1) cover_failed_inside++;
        failed = 1'b1;
      end else if (failed) begin
        e.status = ST_FLUSHED;
        cover_flushed++;
      end else begin
        e.status = ST_OK;
      end
      exp_q.push_back(e);
    end
    wqes_accepted += f.count;
    if (f.count == WQE_BURST_MAX) cover_bursts_of_four++;
    if (f.sq_idx > f.sq_idx + SQ_IDX_W'(f.count - 1)) cover_idx_wrap++;
    if ((f.image + f.count) % PAGE_WQES == 0) cover_page_end++;
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid <= 1'b0;
    end else begin
      if (fetch_valid && fetch_ready) begin
        fetch_t f;
        f = plan_q.pop_front();
        expect_fetch(f);
        ar_exp_q.push_back(f);
        accepted++;
        fetch_valid <= 1'b0;
      end
      if ((!fetch_valid || fetch_ready) && $urandom_range(0, 3) != 0) begin
        if (plan_q.size() > 0) begin
          fetch_valid <= 1'b1;
          fetch.qp <= plan_q[0].qp;
          fetch.sq_idx <= plan_q[0].sq_idx;
          fetch.retx <= plan_q[0].retx;
          fetch.urgent <= plan_q[0].urgent;
          fetch.ahead <= plan_q[0].ahead;
          fetch.count_m1 <= 2'(plan_q[0].count - 1);
          fetch.addr <= RING_BASE + ADDR_W'(plan_q[0].image * WQE_BYTES);
        end
      end
    end
  end

  // Scheduler model: results, slot reads, slot frees
  logic held [WQE_SLOTS];
  int free_at [WQE_SLOTS];
  wqe_t held_wqe [WQE_SLOTS];
  int read_slot_q[$];
  int pending_read;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched_ready <= 1'b0;
      err_ready <= 1'b0;
      slot_rd_valid <= 1'b0;
      slot_free_valid <= 1'b0;
      pending_read = -1;
      for (int s = 0; s < WQE_SLOTS; s++) begin
        held[s] = 1'b0;
      end
    end else begin
      // Slot read data of last cycle
      if (pending_read >= 0) begin
        check(slot_rd_data == held_wqe[pending_read], $sformatf("slot %0d holds the parsed WQE", pending_read));
        pending_read = -1;
      end
      slot_rd_valid <= 1'b0;
      if (slot_rd_valid) begin
        pending_read = int'(slot_rd_slot);
      end

      if (fetched_valid && fetched_ready) begin
        result_t f;
        returned++;
        if (exp_q.size() == 0) begin
          check(1'b0, "result without a fetch");
        end else begin
          f = exp_q.pop_front();
          check(fetched.qp == f.qp && fetched.sq_idx == f.sq_idx && fetched.retx == f.retx
                && fetched.ahead == f.ahead, "result matches the fetch in ring order");
          check(fetched.last == f.last, "last flag on the last WQE of the burst");
          check(fetched.status == f.status,
                $sformatf("status %0d expected %0d", fetched.status, f.status));
          check(f.retx == (int'(fetched.slot) >= NEW_SLOTS), "slot of the right kind");
          if (fetched.status == ST_OK) begin
            check(!held[fetched.slot], "slot not given twice");
            held[fetched.slot] = 1'b1;
            held_wqe[fetched.slot] = image_wqe[f.image];
            free_at[fetched.slot] = hold_mode ? 32'h7FFF_FFFF : cycle + $urandom_range(5, 300);
            read_slot_q.push_back(int'(fetched.slot));
          end
        end
      end
      fetched_ready <= ($urandom_range(0, 9) < 7);

      if (err_valid && err_ready) begin
        errs_seen++;
        if (exp_err_q.size() == 0) begin
          check(1'b0, "error without a failed fetch");
        end else begin
          err_req_t e;
          e = exp_err_q.pop_front();
          check(err.qp == e.qp && err.status == e.status && err.has_idx && err.sq_idx == e.sq_idx,
                "error report matches");
        end
      end
      err_ready <= ($urandom_range(0, 9) < 5);

      // One slot read or one free per cycle
      slot_free_valid <= 1'b0;
      if (read_slot_q.size() > 0 && $urandom_range(0, 1) == 0) begin
        slot_rd_valid <= 1'b1;
        slot_rd_slot <= SLOT_W'(read_slot_q.pop_front());
      end else begin
        for (int s = 0; s < WQE_SLOTS; s++) begin
          if (held[s] && free_at[s] <= cycle && !slot_free_valid) begin
            slot_free_valid <= 1'b1;
            slot_free_slot <= SLOT_W'(s);
            held[s] = 1'b0;
            break;
          end
        end
      end
    end
  end

  task automatic plan_fetch(input logic retx, input int image, input logic urgent = 1'b0, input int count = 1);
    fetch_t f;
    f.qp = QP_W'($urandom);
    f.sq_idx = ($urandom_range(0, 7) == 0) ? SQ_IDX_W'(16'hFFFF - $urandom_range(0, 2)) : SQ_IDX_W'($urandom);
    f.retx = retx;
    f.urgent = urgent;
    f.ahead = !retx && ($urandom_range(0, 1) == 0);
    f.image = image;
    f.count = count;
    plan_q.push_back(f);
  endtask

  // A new-data burst that stays within its 4 KB page and the images
  task automatic plan_burst(input int image, input int wanted);
    int room;
    room = PAGE_WQES - (image % PAGE_WQES);
    if (room > NUM_IMAGES - image) room = NUM_IMAGES - image;
    plan_fetch(1'b0, image, 1'b0, (wanted < room) ? wanted : room);
  endtask

  task automatic wait_drained();
    while (plan_q.size() > 0 || exp_q.size() > 0 || exp_err_q.size() > 0) begin
      @(posedge i_clk);
    end
  endtask

  function automatic int held_count(input bit retx);
    int n;
    n = 0;
    for (int s = 0; s < WQE_SLOTS; s++) begin
      if (held[s] && ((s >= NEW_SLOTS) == retx)) n++;
    end
    return n;
  endfunction

  initial begin
    int good_images[$];
    cycle = 0;
    errors = 0;
    checks = 0;
    accepted = 0;
    returned = 0;
    wqes_accepted = 0;
    cover_bursts_of_four = 0;
    cover_flushed = 0;
    cover_failed_inside = 0;
    cover_idx_wrap = 0;
    cover_page_end = 0;
    errs_seen = 0;
    hold_mode = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    i_rst_n = 1'b0;
    fetch = '0;
    fetch_valid = 1'b0;
    fetched_ready = 1'b0;
    err_ready = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    slot_rd_valid = 1'b0;
    slot_free_valid = 1'b0;
    r = '0;
    slot_rd_slot = '0;
    slot_free_slot = '0;
    build_images();
    for (int i = 0; i < NUM_IMAGES; i++) begin
      if (image_status[i] == ST_OK) good_images.push_back(i);
    end
    repeat (5) @(posedge i_clk);
    check(!fetch_ready && !fetched_valid && !err_valid && !ar_valid && !r_ready && !ahead_room,
          "outputs idle in reset");
    i_rst_n <= 1'b1;
    repeat (3) @(posedge i_clk);
    check(ahead_room, "read-ahead room with every slot free");

    // Random traffic, single reads and bursts, some ending at a page end
    for (int n = 0; n < NUM_FETCHES; n++) begin
      if ($urandom_range(0, 4) == 0) begin
        plan_fetch(1'b1, $urandom_range(0, NUM_IMAGES - 1), ($urandom_range(0, 15) == 0));
      end else if ($urandom_range(0, 7) == 0) begin
        plan_burst(PAGE_WQES * $urandom_range(1, NUM_IMAGES / PAGE_WQES) - $urandom_range(1, 4), WQE_BURST_MAX);
      end else begin
        plan_burst($urandom_range(0, NUM_IMAGES - 1), $urandom_range(1, WQE_BURST_MAX));
      end
    end
    wait_drained();
    repeat (400) @(posedge i_clk);
    check(held_count(0) == 0 && held_count(1) == 0, "every slot returned after traffic");

    // Credit limit: hold every slot, then release one of each kind. Ordinary
    // retransmit fetches leave the last retransmit slot to an urgent one.
    hold_mode = 1'b1;
    for (int n = 0; n < NEW_SLOTS; n++) plan_fetch(1'b0, good_images[n % good_images.size()]);
    for (int n = 0; n < WQE_SLOTS_RETX - 1; n++) plan_fetch(1'b1, good_images[n]);
    plan_fetch(1'b1, good_images[WQE_SLOTS_RETX - 1], 1'b1);
    plan_fetch(1'b0, good_images[1]);
    plan_fetch(1'b1, good_images[2]);
    repeat (2000) @(posedge i_clk);
    check(held_count(0) == NEW_SLOTS, $sformatf("%0d new-data slots held", held_count(0)));
    check(!ahead_room, "no read-ahead room with every new-data slot held");
    check(held_count(1) == WQE_SLOTS_RETX, $sformatf("%0d retransmit slots held", held_count(1)));
    check(plan_q.size() == 2 && fetch_valid && !fetch_ready && !fetch.retx,
          "new-data fetch held back with no free slot");
    free_at[3] = cycle;
    repeat (500) @(posedge i_clk);
    check(held_count(0) == NEW_SLOTS, "freed new-data slot taken again");
    check(plan_q.size() == 1 && fetch_valid && !fetch_ready && fetch.retx,
          "retransmit fetch held back with no free slot");
    free_at[60] = cycle;
    repeat (500) @(posedge i_clk);
    check(held_count(1) == WQE_SLOTS_RETX - 1 && plan_q.size() == 1 && fetch_valid && !fetch_ready,
          "ordinary retransmit fetch took the last free retransmit slot");
    free_at[61] = cycle;
    wait_drained();
    repeat (200) @(posedge i_clk);
    check(held_count(1) == WQE_SLOTS_RETX - 1, "freed retransmit slot taken again");
    hold_mode = 1'b0;
    for (int s = 0; s < WQE_SLOTS; s++) if (held[s]) free_at[s] = cycle + 10;
    repeat (600) @(posedge i_clk);
    check(held_count(0) == 0 && held_count(1) == 0, "every slot returned after the credit limit");

    // Burst credit: with 3 new-data slots free a burst of 4 waits, and one
    // more free slot lets it in whole
    hold_mode = 1'b1;
    for (int n = 0; n < NEW_SLOTS - WQE_BURST_MAX + 1; n++) plan_fetch(1'b0, good_images[n % good_images.size()]);
    plan_fetch(1'b0, good_images[0], 1'b0, 1);
    plan_q[$].count = WQE_BURST_MAX;
    plan_q[$].image = 8;
    repeat (1500) @(posedge i_clk);
    check(held_count(0) == NEW_SLOTS - WQE_BURST_MAX + 1, $sformatf("%0d new-data slots held", held_count(0)));
    check(plan_q.size() == 1 && fetch_valid && !fetch_ready, "burst of 4 held back with 3 slots free");
    for (int s = 0; s < NEW_SLOTS; s++) begin
      if (held[s]) begin
        free_at[s] = cycle;
        break;
      end
    end
    repeat (500) @(posedge i_clk);
    check(plan_q.size() == 0, "burst taken once its slots are free");
    hold_mode = 1'b0;
    for (int s = 0; s < WQE_SLOTS; s++) if (held[s]) free_at[s] = cycle + 10;
    wait_drained();
    repeat (600) @(posedge i_clk);
    check(held_count(0) == 0 && held_count(1) == 0, "every slot returned at the end");
    check(returned == wqes_accepted && exp_q.size() == 0, $sformatf("%0d results for %0d WQEs", returned, wqes_accepted));
    $display("cover: bursts of four %0d, FLUSHED results %0d, failures inside a burst %0d, index wraps %0d, bursts to a page end %0d",
             cover_bursts_of_four, cover_flushed, cover_failed_inside, cover_idx_wrap, cover_page_end);
    check(cover_bursts_of_four > 0 && cover_flushed > 0 && cover_failed_inside > 0 && cover_idx_wrap > 0
          && cover_page_end > 0, "burst cover points reached");

    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED (%0d checks, %0d fetches, %0d errors reported)", checks, accepted, errs_seen);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
