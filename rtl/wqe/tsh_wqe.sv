// WQE fetch. A fetch request reads 1 to 4 consecutive WQEs of one QP as one
// burst with one of 8 read tags, into free slots of its kind (56 for new data,
// taken from a free list, or 8 for retransmission). Reads return in order, so a
// FIFO of pending bursts pairs each R beat with its slot. Each beat is parsed
// and checked, its slot written and one result returned per WQE; a failed or
// malformed WQE frees its slot and is reported to the path manager, and the
// good WQEs behind it in its burst come back FLUSHED.
module tsh_wqe
  import tsh_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  port_cfg_t         i_cfg,

  input  logic              i_fetch_valid,
  output logic              o_fetch_ready,
  input  fetch_req_t        i_fetch,

  output logic              o_fetched_valid,
  input  logic              i_fetched_ready,
  output fetch_done_t       o_fetched,

  input  logic              i_slot_rd_valid,
  input  logic [SLOT_W-1:0] i_slot_rd_slot,
  output wqe_t              o_slot_rd_data,

  input  logic              i_slot_free_valid,
  input  logic [SLOT_W-1:0] i_slot_free_slot,

  output logic              o_ar_valid,
  input  logic              i_ar_ready,
  output mem_a_t            o_ar,

  input  logic              i_r_valid,
  output logic              o_r_ready,
  input  mem_r_t            i_r,

  output logic              o_ahead_room,

  output logic              o_err_valid,
  input  logic              i_err_ready,
  output err_req_t          o_err,

  output cnt_vec_t          o_cnt,
  output logic              o_idle
);

  localparam int NEW_SLOTS = WQE_SLOTS - WQE_SLOTS_RETX;
  localparam int WQE_W = $bits(wqe_t);
  localparam int OUT_DEPTH = 2;
  localparam logic [LEN_W-1:0] MAX_LENGTH = 32'h8000_0000;
  localparam int AHEAD_RESERVE = 16;
  localparam int AR_DEPTH = 2;
  localparam int PEND_W = $clog2(WQE_READS + 1);
  localparam int AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam int LIST_DEPTH = 64;
  localparam int LIST_W = $clog2(LIST_DEPTH);
  localparam int FREE_W = $clog2(NEW_SLOTS + 1);
  localparam int BEATS_W = $clog2(WQE_READS * WQE_BURST_MAX + 1);
  localparam int PAGE_WQES = 4096 / WQE_BYTES;

  typedef logic [WQE_SLOTS-1:0] slot_vec_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LIST_W-1:0] list_ptr_t;
  typedef logic [FREE_W-1:0] free_cnt_t;
  typedef logic [1:0] beat_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    slot_t [WQE_BURST_MAX-1:0] slots;
    logic [SQ_IDX_W-1:0] sq_idx;
    beat_t count_m1;
    logic retx;
    logic urgent;
    logic ahead;
  } pending_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    slot_t slot;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic urgent;
    logic ahead;
    logic last;
    logic report;
    wqe_t wqe;
    status_e status;
  } parse_t;

  // Slot pools
  slot_vec_t free_r;
  slot_vec_t free_nxt;
  slot_vec_t fetching_r;
  slot_vec_t fetching_nxt;
  slot_vec_t occupied_r;
  slot_vec_t occupied_nxt;
  logic run_r;

  logic retx_found;
  logic retx_spare;
  slot_t retx_slot;
  logic [WQE_SLOTS_RETX-1:0] retx_free;
  logic kind_found;
  slot_t [WQE_BURST_MAX-1:0] alloc_slots;
  beat_t burst_m1;
  logic [2:0] fetch_count;

  // New-data free list
  slot_t [LIST_DEPTH-1:0] list_r;
  list_ptr_t list_head_r;
  list_ptr_t list_tail_r;
  free_cnt_t new_free_r;
  free_cnt_t new_free_nxt;
  logic [2:0] list_pop;
  logic free_parse;
  logic free_sched;
  slot_t [1:0] list_push_slot;
  logic [1:0] list_push;

  // Fetch accept and read issue
  logic fetch_ready_r;
  logic fetch_ready_nxt;
  logic fetch_waits;
  logic [WQE_SLOTS_RETX-1:0] retx_free_nxt;
  logic retx_found_nxt;
  logic retx_spare_nxt;
  logic kind_next;
  logic [PEND_W-1:0] pend_count_nxt;
  logic [AR_CNT_W-1:0] ar_count;
  logic [AR_CNT_W-1:0] ar_count_nxt;
  logic ar_push_ready;
  mem_a_t ar_push_data;
  logic fetch_fire;
  logic ar_fire;

  // Pending reads
  logic pend_push_ready;
  logic pend_pop_valid;
  logic pend_pop;
  pending_t pend_push_data;
  pending_t pend_head;
  logic [$clog2(WQE_READS+1)-1:0] pend_count;

  // Parse stage
  logic r_fire;
  logic parse_in_ready;
  logic parse_valid;
  parse_t parse;
  parse_t beat_parse;
  logic [1:0] parse_count_r;
  wqe_t beat_wqe;
  logic beat_malformed;
  logic beat_failed;
  logic beat_last;
  status_e beat_status;
  beat_t beat_r;
  logic burst_failed_r;
  logic [BEATS_W-1:0] beats_due_r;
  logic parse_advance;
  logic parse_ok;

  // Slot RAM
  logic ram_en;
  logic ram_we;
  slot_t ram_addr;
  logic [WQE_W-1:0] ram_rdata;

  // Outputs
  logic done_push_ready;
  logic err_push_ready;
  fetch_done_t done_push_data;
  err_req_t err_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] done_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] err_count;

  // Retransmit slot search, lowest index first
  always_comb begin
    retx_found = 1'b0;
    retx_slot = '0;
    for (int i = WQE_SLOTS - 1; i >= NEW_SLOTS; i--) begin
      if (free_r[i]) begin
        retx_found = 1'b1;
        retx_slot = SLOT_W'(i);
      end
    end
  end

  // The last free retransmit slot is kept for an urgent fetch (a migration
  // resend), so that fetch never waits for an ordinary piece to finish.
  assign retx_free  = free_r[WQE_SLOTS-1:NEW_SLOTS];
  assign retx_spare = ((retx_free & (retx_free - 1'b1)) != '0);
  assign burst_m1 = i_fetch.retx ? '0 : i_fetch.count_m1;
  assign fetch_count = {1'b0, burst_m1} + 3'd1;
  assign kind_found = !i_fetch.retx ? (new_free_r >= FREE_W'(fetch_count))
                    : i_fetch.urgent ? retx_found : retx_spare;

  // A burst takes its new-data slots from the head of the free list
  always_comb begin
    for (int k = 0; k < WQE_BURST_MAX; k++) begin
      alloc_slots[k] = i_fetch.retx ? retx_slot : list_r[list_head_r + list_ptr_t'(k)];
    end
  end

  // Free list: pops at an accepted burst, pushes from a failed result and
  // from the scheduler's free, both possible in one cycle
  assign list_pop = (fetch_fire && !i_fetch.retx) ? fetch_count : 3'd0;
  assign free_parse = parse_advance && !parse_ok && (int'(parse.slot) < NEW_SLOTS);
  assign free_sched = i_slot_free_valid && occupied_r[i_slot_free_slot] && (int'(i_slot_free_slot) < NEW_SLOTS);

  always_comb begin
    list_push = '0;
    list_push_slot[0] = parse.slot;
    list_push_slot[1] = i_slot_free_slot;
    if (free_parse) begin
      list_push[0] = 1'b1;
      list_push[1] = free_sched;
    end else begin
      list_push[0] = free_sched;
      list_push_slot[0] = i_slot_free_slot;
    end
  end

  assign new_free_nxt = new_free_r - FREE_W'(list_pop) + FREE_W'(free_parse) + FREE_W'(free_sched);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LIST_DEPTH; i++) begin
        list_r[i] <= slot_t'(i % NEW_SLOTS);
      end
      list_head_r <= '0;
      list_tail_r <= list_ptr_t'(NEW_SLOTS);
      new_free_r <= FREE_W'(NEW_SLOTS);
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (list_push[k]) begin
          list_r[list_tail_r + list_ptr_t'(k)] <= list_push_slot[k];
        end
      end
      list_head_r <= list_head_r + list_ptr_t'(list_pop);
      list_tail_r <= list_tail_r + list_ptr_t'(free_parse) + list_ptr_t'(free_sched);
      new_free_r <= new_free_nxt;
    end
  end

  // Fetch accept: a slot of the kind, a read tag and room for the address.
  // The ready is decided a cycle ahead from the next slot state. A fetch that
  // waits is held unchanged, so its own kind decides. A new offer could be of
  // any kind and needs a slot of every kind, which costs it a cycle only while
  // some kind runs short.
  // A new offer may be a whole burst, so it needs WQE_BURST_MAX free slots
  assign retx_free_nxt = free_nxt[WQE_SLOTS-1:NEW_SLOTS];
  assign retx_found_nxt = (retx_free_nxt != '0);
  assign retx_spare_nxt = ((retx_free_nxt & (retx_free_nxt - 1'b1)) != '0);
  assign fetch_waits = i_fetch_valid && !fetch_fire;

  always_comb begin
    if (!fetch_waits) begin
      kind_next = (new_free_nxt >= FREE_W'(WQE_BURST_MAX)) && retx_spare_nxt;
    end else if (!i_fetch.retx) begin
      kind_next = (new_free_nxt >= FREE_W'(fetch_count));
    end else if (i_fetch.urgent) begin
      kind_next = retx_found_nxt;
    end else begin
      kind_next = retx_spare_nxt;
    end
  end

  assign pend_count_nxt = pend_count + PEND_W'(fetch_fire) - PEND_W'(pend_pop);
  assign ar_count_nxt = ar_count + AR_CNT_W'(fetch_fire) - AR_CNT_W'(ar_fire);
  assign fetch_ready_nxt = !i_cfg.quiesce && kind_next && (pend_count_nxt < PEND_W'(WQE_READS))
                        && (ar_count_nxt < AR_CNT_W'(AR_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ready_r <= 1'b0;
    end else begin
      fetch_ready_r <= fetch_ready_nxt;
    end
  end

  assign o_fetch_ready = fetch_ready_r;
  assign fetch_fire = i_fetch_valid && o_fetch_ready;
  assign ar_fire = o_ar_valid && i_ar_ready;

  assign ar_push_data.addr = {i_fetch.addr[ADDR_W-1:6], 6'b0};
  assign ar_push_data.len = 8'(burst_m1);

  tsh_fifo #(
    .WIDTH($bits(mem_a_t)),
    .DEPTH(AR_DEPTH)
  ) u_ar (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(fetch_fire),
    .o_push_ready(ar_push_ready),
    .i_push_data(ar_push_data),
    .o_pop_valid(o_ar_valid),
    .i_pop_ready(i_ar_ready),
    .o_pop_data(o_ar),
    .o_count(ar_count)
  );

  assign pend_push_data.qp = i_fetch.qp;
  assign pend_push_data.slots = alloc_slots;
  assign pend_push_data.sq_idx = i_fetch.sq_idx;
  assign pend_push_data.count_m1 = burst_m1;
  assign pend_push_data.retx = i_fetch.retx;
  assign pend_push_data.urgent = i_fetch.urgent;
  assign pend_push_data.ahead = i_fetch.ahead;

  tsh_fifo #(
    .WIDTH($bits(pending_t)),
    .DEPTH(WQE_READS)
  ) u_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(fetch_fire),
    .o_push_ready(pend_push_ready),
    .i_push_data(pend_push_data),
    .o_pop_valid(pend_pop_valid),
    .i_pop_ready(pend_pop),
    .o_pop_data(pend_head),
    .o_count(pend_count)
  );

  // WQE parse and check
  always_comb begin
    beat_wqe.opcode = wr_opcode_e'(i_r.data[7:0]);
    beat_wqe.imm = i_r.data[63:32];
    beat_wqe.local_addr = i_r.data[64+:ADDR_W];
    beat_wqe.remote_addr = i_r.data[191:128];
    beat_wqe.rkey = i_r.data[223:192];
    beat_wqe.length = i_r.data[255:224];

    beat_malformed = (i_r.data[7:1] != '0)
                  || (i_r.data[31:8] != '0)
                  || (i_r.data[127:112] != '0)
                  || (i_r.data[511:256] != '0)
                  || (i_r.data[255:224] > MAX_LENGTH);

    beat_failed = 1'b1;
    if (i_r.resp != AXI_OKAY) begin
      beat_status = ST_LOCAL_READ_ERR;
    end else if (beat_malformed) begin
      beat_status = ST_MALFORMED_WQE;
    end else if (burst_failed_r) begin
      beat_status = ST_FLUSHED;
      beat_failed = 1'b0;
    end else begin
      beat_status = ST_OK;
      beat_failed = 1'b0;
    end
  end

  // Parsed beats wait in a skid buffer, so R ready comes from flops and not
  // from the slot read that can hold the parse stage.
  assign o_r_ready = run_r && pend_pop_valid && parse_in_ready;
  assign r_fire = i_r_valid && o_r_ready;
  assign beat_last = (beat_r == pend_head.count_m1);
  assign pend_pop = r_fire && beat_last;

  // Beat within the burst, and whether a WQE ahead of it in the burst failed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      burst_failed_r <= 1'b0;
    end else if (r_fire) begin
      beat_r <= beat_last ? '0 : beat_r + 2'd1;
      burst_failed_r <= !beat_last && (burst_failed_r || beat_failed);
    end
  end

  assign beat_parse.qp = pend_head.qp;
  assign beat_parse.slot = pend_head.slots[beat_r];
  assign beat_parse.sq_idx = pend_head.sq_idx + SQ_IDX_W'(beat_r);
  assign beat_parse.retx = pend_head.retx;
  assign beat_parse.urgent = pend_head.urgent;
  assign beat_parse.ahead = pend_head.ahead;
  assign beat_parse.last = beat_last;
  assign beat_parse.report = beat_failed;
  assign beat_parse.wqe = beat_wqe;
  assign beat_parse.status = beat_status;

  tsh_skid #(
    .WIDTH($bits(parse_t))
  ) u_parse (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(r_fire),
    .o_ready(parse_in_ready),
    .i_data(beat_parse),
    .o_valid(parse_valid),
    .i_ready(parse_advance),
    .o_data(parse)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_count_r <= '0;
    end else if (r_fire && !parse_advance) begin
      parse_count_r <= parse_count_r + 2'd1;
    end else if (parse_advance && !r_fire) begin
      parse_count_r <= parse_count_r - 2'd1;
    end
  end

  // Slot write waits for a cycle without a slot read, because the scheduler
  // expects read data exactly one cycle after its request.
  assign parse_ok = (parse.status == ST_OK);
  assign parse_advance = parse_valid && done_push_ready
                      && (parse_ok ? !i_slot_rd_valid : (err_push_ready || !parse.report));

  assign ram_en = i_rst_n && (i_slot_rd_valid || (parse_advance && parse_ok));
  assign ram_we = !i_slot_rd_valid;
  assign ram_addr = i_slot_rd_valid ? i_slot_rd_slot : parse.slot;

  tsh_ram_sp #(
    .WIDTH(WQE_W),
    .DEPTH(WQE_SLOTS)
  ) u_slots (
    .i_clk(i_clk),
    .i_en(ram_en),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(parse.wqe),
    .o_rdata(ram_rdata)
  );

  assign o_slot_rd_data = ram_rdata;

  // Results
  assign done_push_data.qp = parse.qp;
  assign done_push_data.slot = parse.slot;
  assign done_push_data.sq_idx = parse.sq_idx;
  assign done_push_data.retx = parse.retx;
  assign done_push_data.urgent = parse.urgent;
  assign done_push_data.ahead = parse.ahead;
  assign done_push_data.status = parse.status;
  assign done_push_data.last = parse.last;

  assign err_push_data.qp = parse.qp;
  assign err_push_data.status = parse.status;
  assign err_push_data.has_idx = 1'b1;
  assign err_push_data.sq_idx = parse.sq_idx;
  assign err_push_data.resend = 1'b0;
  assign err_push_data.psn = '0;

  tsh_fifo #(
    .WIDTH($bits(fetch_done_t)),
    .DEPTH(OUT_DEPTH)
  ) u_done (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(parse_advance),
    .o_push_ready(done_push_ready),
    .i_push_data(done_push_data),
    .o_pop_valid(o_fetched_valid),
    .i_pop_ready(i_fetched_ready),
    .o_pop_data(o_fetched),
    .o_count(done_count)
  );

  tsh_fifo #(
    .WIDTH($bits(err_req_t)),
    .DEPTH(OUT_DEPTH)
  ) u_err (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(parse_advance && parse.report),
    .o_push_ready(err_push_ready),
    .i_push_data(err_push_data),
    .o_pop_valid(o_err_valid),
    .i_pop_ready(i_err_ready),
    .o_pop_data(o_err),
    .o_count(err_count)
  );

  // Slot state: free, fetching or occupied
  always_comb begin
    free_nxt = free_r;
    fetching_nxt = fetching_r;
    occupied_nxt = occupied_r;
    if (fetch_fire) begin
      for (int k = 0; k < WQE_BURST_MAX; k++) begin
        if (k <= int'(pend_push_data.count_m1)) begin
          free_nxt[alloc_slots[k]] = 1'b0;
          fetching_nxt[alloc_slots[k]] = 1'b1;
        end
      end
    end
    if (parse_advance) begin
      fetching_nxt[parse.slot] = 1'b0;
      if (parse_ok) begin
        occupied_nxt[parse.slot] = 1'b1;
      end else begin
        free_nxt[parse.slot] = 1'b1;
      end
    end
    if (i_slot_free_valid && occupied_r[i_slot_free_slot]) begin
      occupied_nxt[i_slot_free_slot] = 1'b0;
      free_nxt[i_slot_free_slot] = 1'b1;
    end
  end

  // Read-ahead room. The scheduler registers it once more, so it is two
  // cycles late, which the reserve covers.
  logic ahead_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_room_r <= 1'b0;
    end else begin
      ahead_room_r <= (new_free_r >= FREE_W'(AHEAD_RESERVE));
    end
  end

  assign o_ahead_room = ahead_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      free_r <= '1;
      fetching_r <= '0;
      occupied_r <= '0;
    end else begin
      run_r <= 1'b1;
      free_r <= free_nxt;
      fetching_r <= fetching_nxt;
      occupied_r <= occupied_nxt;
    end
  end

  assign o_cnt = '0;

  // Idle: taking no fetch, no read waiting or outstanding, no error report.
  // The fetch ready is off under quiesce.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !fetch_ready_r && (pend_count == '0) && !o_ar_valid && (err_count == '0);
    end
  end

  // Slot credit loop: every slot is in exactly one of the three states
  a_slot_partition : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((free_r | fetching_r | occupied_r) == '1)
    && ((free_r & fetching_r) == '0)
    && ((free_r & occupied_r) == '0)
    && ((fetching_r & occupied_r) == '0));

  // Slot credit loop of each kind: free + fetching + occupied = slots
  a_new_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(new_free_r) == $countones(free_r[NEW_SLOTS-1:0]))
    && ($countones(free_r[NEW_SLOTS-1:0]) + $countones(fetching_r[NEW_SLOTS-1:0])
        + $countones(occupied_r[NEW_SLOTS-1:0]) == NEW_SLOTS));

  a_retx_credit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(free_r[WQE_SLOTS-1:NEW_SLOTS]) + $countones(fetching_r[WQE_SLOTS-1:NEW_SLOTS])
    + $countones(occupied_r[WQE_SLOTS-1:NEW_SLOTS]) == WQE_SLOTS_RETX);

  a_list_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (list_tail_r - list_head_r) == list_ptr_t'(new_free_r));

  for (genvar k = 0; k < WQE_BURST_MAX; k++) begin : g_alloc_checks
    a_slot_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_fire && (k <= int'(pend_push_data.count_m1))) |->
        kind_found && ((int'(alloc_slots[k]) >= NEW_SLOTS) == i_fetch.retx) && free_r[alloc_slots[k]]);

    for (genvar j = k + 1; j < WQE_BURST_MAX; j++) begin : g_pair
      a_slots_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fetch_fire && (j <= int'(pend_push_data.count_m1))) |-> (alloc_slots[j] != alloc_slots[k]));
    end
  end

  a_burst_rules : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_fire |-> (!i_fetch.retx || (i_fetch.count_m1 == '0))
                   && (int'(i_fetch.addr[11:6]) + int'(i_fetch.count_m1) < PAGE_WQES));

  a_fetch_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_fire |-> run_r && pend_push_ready && ar_push_ready);

  a_fetch_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fetch_valid && !o_fetch_ready) |=> (!i_fetch_valid || $stable(i_fetch)));

  a_urgent_slot_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetch_fire && i_fetch.retx && !i_fetch.urgent) |-> ($countones(retx_free) >= 2));

  a_free_occupied : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_free_valid |-> occupied_r[i_slot_free_slot]);

  // Beats still to come, for the read tag check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_due_r <= '0;
    end else begin
      beats_due_r <= beats_due_r + (fetch_fire ? BEATS_W'(fetch_count) : '0) - BEATS_W'(r_fire);
    end
  end

  a_read_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(pend_count) <= WQE_READS)
    && (int'(beats_due_r) + int'(parse_count_r) == $countones(fetching_r)));

  a_r_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_r_valid && o_r_ready) |-> (i_r.last == beat_last));

  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(o_ar)));

  a_out_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(done_count) <= OUT_DEPTH) && (int'(err_count) <= OUT_DEPTH));

endmodule
